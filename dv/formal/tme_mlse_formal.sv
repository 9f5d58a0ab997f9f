// Proof harness for bank ownership, word order and output timing of the MLSE detector.
module tme_mlse_formal #(
    parameter int P          = 8,
    parameter int ADC_W      = 6,
    parameter int MLSE_BLOCK = 4,
    parameter int MLSE_ACQ   = 1,
    parameter int MLSE_TB    = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input logic                   flag_request,
    input logic                   in_freeze,
    input logic [P*(ADC_W+4)-1:0] in_data,

    input logic                                    pam4,
    input logic                                    reload_lvl,
    input logic                                    mod_change,
    input logic [15:0][tme_pkg::FIELD_W-1:0]       table_init,
    input logic                                    table_valid,
    input logic [tme_pkg::EPOCH_W-1:0]             table_epoch,
    input logic [16*(ADC_W+4)-1:0]                 table_entry,
    input logic [2:0]                              table_point,

    input logic pick
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam int WIN = MLSE_ACQ + MLSE_BLOCK + MLSE_TB;
  localparam int WL = 1 + (MLSE_TB - 1) / P;
  localparam int OUT_LAG = WIN + 6;
  localparam int IN_FLIGHT = WL + WIN + 7;
  localparam int SHADOW_DEPTH = 1 << $clog2(WL + WIN + 5);  // the detector's word FIFO depth
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam int COUNT_W = SHADOW_W + 1;
  localparam int TIMER_W = $clog2(OUT_LAG + 1);
  localparam int HISTORY = WIN - 1 - (MLSE_TB - 1) % MLSE_BLOCK;
  localparam int DATA_W = P * Y_W;

  // The invariants below follow a waiting word through the launch history,
  // which holds for one word of look-ahead only.
  if (WL != 1 || HISTORY < MLSE_BLOCK) begin : g_bad_size
    $error("the proof harness needs MLSE_TB <= P and a history of one block or more");
  end

  // UNIT UNDER PROOF
  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) word ();
  tme_table_if #(.Y_W(Y_W)) table_publish ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision ();

  tme_pkg::tag_t in_tag;

  always_comb begin
    cfg.active = '0;
    cfg.active.pam4 = pam4;
    cfg.active.reload_lvl = reload_lvl;
    cfg.active.mod_change = mod_change;
    cfg.active.table_init = table_init;
  end

  assign cfg.freeze = 1'b0;
  assign cfg.dd_now = 1'b0;
  assign cfg.take = 1'b0;
  assign cfg.block_start = 1'b0;
  assign cfg.block_end = 1'b0;
  assign cfg.epoch = '0;
  assign word.valid = in_valid;
  assign word.tag = in_tag;
  assign word.data = in_data;
  assign table_publish.valid = table_valid;
  assign table_publish.epoch = table_epoch;
  assign table_publish.table_entry = table_entry;
  assign table_publish.point = table_point;

  tme_mlse #(
      .P         (P),
      .ADC_W     (ADC_W),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_mlse (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (word),
      .table_publish(table_publish),
      .out          (decision)
  );

  // START FROM RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!in_valid);
    end
  end

  // WORD TAGS
  // Blocks start at the first word after rst_n and at every flagged word, and
  // NRZ words alternate between block start and block end. A commit is taken
  // only once the previous flagged word has left the detector, which keeps a
  // free bank for the reload.
  logic                        expect_start_q;
  logic                        pam4_q;
  logic [tme_pkg::EPOCH_W-1:0] epoch_q;
  logic [        COUNT_W-1:0]  flags_in_flight;
  logic                        flag;
  logic                        word_pam4;

  assign flag = flag_request && expect_start_q && flags_in_flight == '0;
  assign word_pam4 = flag ? pam4 : pam4_q;

  always_comb begin
    in_tag = '0;
    in_tag.flag = flag;
    in_tag.block_start = expect_start_q;
    in_tag.block_end = word_pam4 || !expect_start_q;
    in_tag.epoch = flag ? epoch_q + 1'b1 : epoch_q;
    in_tag.freeze = in_freeze;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_start_q <= 1'b1;
      pam4_q <= 1'b1;
      epoch_q <= '0;
    end else if (in_valid) begin
      expect_start_q <= word_pam4 || !expect_start_q;
      pam4_q <= word_pam4;
      epoch_q <= in_tag.epoch;
    end
  end

  // WORDS IN FLIGHT
  // Each word holds the bank it took on arrival until its decisions leave.
  typedef struct packed {
    tme_pkg::tag_t tag;
    logic [1:0]    bank;
  } shadow_t;

  shadow_t [SHADOW_DEPTH-1:0]              shadow;
  logic    [    SHADOW_W-1:0]              shadow_write;
  logic    [    SHADOW_W-1:0]              shadow_read;
  logic    [     COUNT_W-1:0]              in_flight;
  logic    [             2:0][COUNT_W-1:0] holders;
  shadow_t                                 leaving;
  logic    [             1:0]              word_bank;
  logic    [             1:0]              current;
  logic    [             2:0]              target;
  logic    [             2:0]              free;
  logic                                    out_valid;

  assign word_bank = u_mlse.u_bank.word_bank;
  assign current = u_mlse.u_bank.current_q;
  assign target = u_mlse.u_bank.write ? u_mlse.u_bank.lowest_free : 3'b000;
  assign out_valid = decision.valid;
  assign leaving = shadow[shadow_read];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      free[k] = holders[k] == '0 && current != 2'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read <= '0;
      in_flight <= '0;
      holders <= '0;
      flags_in_flight <= '0;
    end else begin
      shadow_write <= shadow_write + SHADOW_W'(in_valid);
      shadow_read <= shadow_read + SHADOW_W'(out_valid);
      in_flight <= in_flight + COUNT_W'(in_valid) - COUNT_W'(out_valid);
      flags_in_flight <= flags_in_flight + COUNT_W'(in_valid && flag)
          - COUNT_W'(out_valid && leaving.tag.flag);
      for (int k = 0; k < 3; k++) begin
        holders[k] <= holders[k] + COUNT_W'(in_valid && word_bank == 2'(k))
            - COUNT_W'(out_valid && leaving.bank == 2'(k));
      end
    end
    if (in_valid) begin
      shadow[shadow_write] <= '{tag: in_tag, bank: word_bank};
    end
  end

  // BLOCK BANKS
  logic [1:0] block_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_bank_q <= '0;
    end else if (in_valid && in_tag.block_start) begin
      block_bank_q <= word_bank;
    end
  end

  // TRACKED WORD
  // One word, picked freely, is followed from arrival to output. Every word
  // can be the one picked, so what holds for it holds for all.
  logic                    tracked_q;
  logic                    left_q;
  logic                    recorded_q;
  logic [    SHADOW_W-1:0] tracked_address;
  logic [$clog2(WL+1)-1:0] after_q;
  logic                    timing_q;
  logic [     TIMER_W-1:0] timer_q;
  logic [     TIMER_W-1:0] age_q;
  logic [             1:0] tracked_bank;
  logic [       2*P-1:0]   tracked_label;
  logic [             1:0] tracked_entry;
  logic                    take;
  logic                    due;
  logic                    tracked_out;
  logic [       2*P-1:0]   expected;

  assign take = in_valid && pick && !tracked_q;
  assign due = timing_q && timer_q == '0;
  assign tracked_out = tracked_q && !left_q && out_valid && shadow_read == tracked_address;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      expected[2*k+:2] = tracked_label[2*k+:2] ^ tracked_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      left_q <= 1'b0;
      recorded_q <= 1'b0;
      after_q <= '0;
      timing_q <= 1'b0;
      timer_q <= '0;
      age_q <= '0;
    end else begin
      if (take) begin
        tracked_q <= 1'b1;
      end
      if (tracked_out) begin
        left_q <= 1'b1;
      end
      recorded_q <= tracked_q;
      if (tracked_q && age_q < TIMER_W'(OUT_LAG)) begin
        age_q <= age_q + 1'b1;
      end
      if (tracked_q && in_valid && after_q != ($clog2(WL + 1))'(WL)) begin
        after_q <= after_q + 1'b1;
        if (after_q == ($clog2(WL + 1))'(WL - 1)) begin
          timing_q <= 1'b1;
          timer_q  <= TIMER_W'(OUT_LAG - 1);
        end
      end else if (timing_q && timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tracked_address <= shadow_write;
      tracked_bank <= word_bank;
      for (int k = 0; k < P; k++) begin
        tracked_label[2*k+:2] <= in_data[k*Y_W+:2];
      end
    end
    // Entry 0 of the bank as the word found it, after a reload of its own
    if (tracked_q && !recorded_q) begin
      tracked_entry <= u_mlse.banks[tracked_bank][0][1:0];
    end
  end

  // BANK OWNERSHIP
  always_comb begin
    if (started && rst_n) begin
      assert ((target & ~free) == '0);
      assert (current != 2'd3);
      if (in_valid && flag && (reload_lvl || mod_change)) begin
        assert (u_mlse.u_bank.free != '0);
      end
      if (u_mlse.u_bank.reload) begin
        assert (u_mlse.u_bank.write && word_bank == u_mlse.u_bank.lowest_index);
      end else if (in_valid && in_tag.block_start) begin
        assert (word_bank == current);
      end else if (in_valid) begin
        assert (word_bank == block_bank_q);
      end
      if (tracked_q && recorded_q && !left_q) begin
        assert (u_mlse.banks[tracked_bank][0][1:0] == tracked_entry);
      end
    end
  end

  // ORDER AND TIMING
  always_comb begin
    if (started && rst_n) begin
      if (out_valid) begin
        assert (in_flight != '0);
        assert (decision.tag == leaving.tag);
        assert (u_mlse.u_output.out_bank == leaving.bank);
      end
      if (tracked_q && !left_q) begin
        assert (tracked_out == due);
        if (tracked_out) begin
          assert (decision.decision == expected);
          assert (decision.level[1:0] == tracked_entry);
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // Words can wait in the detector for any number of idle cycles, so the
  // state that they wait in is tied to the shadow here.
  logic    [  SHADOW_W-1:0] stored;
  logic    [  SHADOW_W-1:0] occupancy;
  logic    [   COUNT_W-1:0] emits;
  logic    [   COUNT_W-1:0] read_out;
  shadow_t [SHADOW_DEPTH-1:0] memory;

  always_comb begin
    stored = u_mlse.u_output.write_pointer - u_mlse.u_output.read_pointer;
    occupancy = shadow_write - shadow_read;
    read_out = COUNT_W'(u_mlse.u_output.reorder_valid) + COUNT_W'(u_mlse.u_output.slice_valid)
        + COUNT_W'(out_valid);
    emits = COUNT_W'(u_mlse.u_launch.count_q) + COUNT_W'(u_mlse.u_launch.launch_emit);
    for (int i = 0; i < WIN + 2; i++) begin
      emits += COUNT_W'(u_mlse.u_output.emit_q[i]);
    end
    for (int a = 0; a < SHADOW_DEPTH; a++) begin
      memory[a] = u_mlse.u_output.u_fifo.g_model.mem[a][DATA_W+1+:$bits(shadow_t)];
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (u_mlse.u_output.write_pointer == shadow_write);
      assert (u_mlse.u_output.read_pointer == shadow_read + SHADOW_W'(read_out));
      assert (in_flight == COUNT_W'(occupancy));
      assert (in_flight <= COUNT_W'(IN_FLIGHT));
      assert (in_flight == emits + read_out);
      assert (u_mlse.u_bank.block_bank_q == block_bank_q);
      assert (block_bank_q != 2'd3);
      assert (u_mlse.u_bank.hold_q[0] == 5'(holders[0]));
      assert (u_mlse.u_bank.hold_q[1] == 5'(holders[1]));
      assert (u_mlse.u_bank.hold_q[2] == 5'(holders[2]));
      if (!expect_start_q) begin
        assert (holders[block_bank_q] != '0);
      end
    end
  end

  // Banks and flags counted over the words in flight
  always_comb begin
    logic [2:0][COUNT_W-1:0] count;
    logic [COUNT_W-1:0] flags;
    count = '0;
    flags = '0;
    for (int a = 0; a < SHADOW_DEPTH; a++) begin
      if (SHADOW_W'(a) - shadow_read < SHADOW_W'(in_flight)) begin
        count[shadow[a].bank] += 1'b1;
        flags += COUNT_W'(shadow[a].tag.flag);
        if (started && rst_n) begin
          assert (shadow[a].bank != 2'd3);
        end
      end
    end
    if (started && rst_n) begin
      assert (count[0] == holders[0] && count[1] == holders[1] && count[2] == holders[2]);
      assert (flags == flags_in_flight);
      for (int a = 0; a < SHADOW_DEPTH; a++) begin
        if (SHADOW_W'(a) - u_mlse.u_output.read_pointer < stored) begin
          assert (memory[a] == shadow[a]);
        end
      end
    end
  end

  // The tracked word while it waits for the next word
  always_comb begin
    if (started && rst_n) begin
      assert (tracked_q || (!left_q && !timing_q && after_q == '0 && age_q == '0));
      assert (timing_q == (after_q == ($clog2(WL + 1))'(WL)));
      assert (timer_q < TIMER_W'(OUT_LAG));
      assert (age_q <= TIMER_W'(OUT_LAG));
      assert (!left_q || (timing_q && timer_q == '0));
      assert (!recorded_q || tracked_q);
      assert (recorded_q || age_q == '0);
    end
    if (started && rst_n && tracked_q && !left_q) begin
      assert (SHADOW_W'(tracked_address - shadow_read) < SHADOW_W'(in_flight));
      assert (shadow[tracked_address].bank == tracked_bank);
      if (after_q == '0) begin
        assert (shadow_write == tracked_address + 1'b1);
        assert (u_mlse.u_launch.attribute_q[1].bank == tracked_bank);
        for (int i = 0; i < HISTORY && i < P; i++) begin
          assert (u_mlse.u_launch.history_q[HISTORY-1-i][1:0] == tracked_label[2*(P-1-i)+:2]);
        end
      end
    end
  end

  // A block decided at the word's own arrival waits in the reorder chain
  // until the next word's block of that lane replaces it.
  for (genvar r = 0; r < P / MLSE_BLOCK; r++) begin : g_chain
    if (tme_mlse_pkg::lane_lag(r, P, MLSE_BLOCK, MLSE_TB) == 0) begin : g_waiting
      always_comb begin
        if (started && rst_n && tracked_q && !left_q && recorded_q && age_q >= TIMER_W'(WIN + 5)
            && (after_q == '0 || timer_q >= 2)) begin
          assert (u_mlse.u_output.g_lane[r].g_chain.chain_q[0]
              == expected[2*r*MLSE_BLOCK+:2*MLSE_BLOCK]);
        end
      end
    end
  end

endmodule
