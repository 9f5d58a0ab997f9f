// Proof harness for the data buffer, output order and uncorrected delivery of the correction unit.
module tme_rsfec_buffer_formal
  import tme_rsfec_pkg::*;
#(
    parameter int P = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                word_valid,
    input logic [  WORD_W-1:0] word_data,
    input logic [OFFSET_W-1:0] word_offset,

    input logic                                    correct_en,
    input logic                                    correctable,
    input logic [    ERRORS_W-1:0]                 errors,
    input logic [BIT_ERRORS_W-1:0]                 bit_errors,
    input logic [        RS_T-1:0]                 list_valid,
    input logic [        RS_T-1:0][POSITION_W-1:0] list_position,
    input logic [        RS_T-1:0][     SYM_W-1:0] list_value,
    input logic                                    deliver,

    input logic                      pick,
    input logic [$clog2(WORD_W)-1:0] pick_column
);

  localparam int IN_W = 2 * P;
  localparam int DEPTH = buffer_depth(P);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);
  // A word leaves the gearbox at most 2P - 1 bits behind, so the next one
  // needs this many cycles, and codewords are 17 times that apart.
  localparam int WORD_GAP = WORD_W / IN_W;
  localparam int GAP_W = $clog2(WORD_GAP + 1);
  localparam int CW_GAP = WORD_GAP * CW_WORDS;
  localparam int READ_AT = AT_RESULT - 1;  // cycles from E to the read of word 0
  localparam int FIRST_OUT = AT_OUTPUT;
  localparam int LAST_OUT = AT_OUTPUT + CW_WORDS - 1;
  localparam int STAGE_W = $clog2(LAST_OUT + 1);
  localparam int WIDE_W = 12;

  // UNIT UNDER PROOF
  tme_rsfec_cfg_if cfg ();
  tme_rsfec_word_if word ();
  tme_rsfec_result_if result ();
  tme_rsfec_lock_if lock ();
  tme_rsfec_status_if status ();

  logic                out_valid;
  logic [  WORD_W-1:0] out_data;
  logic                out_first;
  logic                out_last;
  logic [ERRORS_W-1:0] out_errors;
  logic                out_uncorrectable;
  logic [ INDEX_W-1:0] index_q;  // next word of the source

  always_comb begin
    cfg.correct_en = correct_en;
    cfg.restart = 1'b0;
    cfg.lock_good = '0;
    cfg.loss_bad = '0;
    cfg.snapshot = 1'b0;
    cfg.clear = 1'b0;
    cfg.window = '0;
    cfg.act_threshold = '0;
    cfg.deact_threshold = '0;
    word.valid = word_valid;
    word.index = index_q;
    word.data = word_data;
    word.offset = word_offset;
    result.valid = 1'b0;
    result.correctable = correctable;
    result.errors = errors;
    result.bit_errors = bit_errors;
    result.zero = 1'b0;
    result.offset = '0;
    result.list_select = 1'b0;
    result.list_valid = list_valid;
    result.list_position = list_position;
    result.list_value = list_value;
    lock.state = LOCK_LOCKED;
    lock.target = '0;
    lock.deliver = deliver;
    lock.lock = 1'b1;
    lock.lock_event = 1'b0;
    lock.lost_event = 1'b0;
    lock.status_offset = '0;
  end

  tme_rsfec_correct #(
      .P(P)
  ) u_correct (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .word             (word),
      .result           (result),
      .lock             (lock),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .status           (status)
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
  end

  // WORD SOURCE
  // Words come in codeword order, no closer than the gearbox was proved to
  // send them at this P. The result, the list, the delivery and the
  // correction enable are free in every cycle.
  logic [GAP_W-1:0] since_word_q;
  logic             word_end;

  assign word_end = word_valid && index_q == LAST_INDEX;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      since_word_q <= '0;
    end else begin
      if (word_valid) begin
        index_q <= (index_q == LAST_INDEX) ? '0 : index_q + 1'b1;
        since_word_q <= '0;
      end else if (since_word_q != GAP_W'(WORD_GAP)) begin
        since_word_q <= since_word_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && word_valid) begin
      assume (since_word_q >= GAP_W'(WORD_GAP - 1));
    end
  end

  // CODEWORD SCHEDULE
  // Stage k holds E of the codeword k cycles back. The result of a codeword
  // is taken as the interface shows it in R and carried to its last output.
  logic [LAST_OUT:1] ended_q;
  logic [LAST_OUT:AT_OUTPUT] deliver_m_q;
  logic [LAST_OUT:AT_OUTPUT] apply_m_q;
  logic [LAST_OUT:AT_OUTPUT] uncorrectable_m_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      ended_q <= {ended_q[LAST_OUT-1:1], word_end};
    end
    deliver_m_q <= {deliver_m_q[LAST_OUT-1:AT_OUTPUT], deliver};
    apply_m_q <= {apply_m_q[LAST_OUT-1:AT_OUTPUT], correctable && correct_en};
    uncorrectable_m_q <= {uncorrectable_m_q[LAST_OUT-1:AT_OUTPUT], !correctable};
  end

  // Words of the codeword at stage k not yet read
  function automatic logic [WIDE_W-1:0] unread_words(input int stage);
    if (stage <= READ_AT) begin
      return WIDE_W'(CW_WORDS);
    end else if (stage < READ_AT + CW_WORDS) begin
      return WIDE_W'(READ_AT + CW_WORDS - stage);
    end
    return '0;
  endfunction

  // WATCHED WORD
  // One written word, chosen freely, and one of its bits are followed through
  // the buffer to the output.
  logic                      watch_q;
  logic                      watch_ended_q;  // its word 16 has been written
  logic [       STAGE_W-1:0] watch_stage_q;  // cycles since its E
  logic [        ADDR_W-1:0] watch_addr_q;
  logic [       INDEX_W-1:0] watch_index_q;
  logic [$clog2(WORD_W)-1:0] watch_column_q;
  logic                      watch_value_q;
  logic                      take;
  logic [       STAGE_W-1:0] watch_read;

  assign take = !watch_q && pick && word_valid && pick_column < WORD_W;
  assign watch_read = STAGE_W'(READ_AT) + STAGE_W'(watch_index_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
      watch_ended_q <= 1'b0;
    end else if (take) begin
      watch_q <= 1'b1;
      watch_ended_q <= word_end;
      watch_stage_q <= STAGE_W'(1);
    end else if (watch_q && watch_ended_q) begin
      watch_q <= watch_stage_q != STAGE_W'(LAST_OUT);
      watch_stage_q <= watch_stage_q + 1'b1;
    end else if (watch_q && word_end) begin
      watch_ended_q <= 1'b1;
      watch_stage_q <= STAGE_W'(1);
    end
    if (take) begin
      watch_addr_q   <= u_correct.write_addr_q;
      watch_index_q  <= index_q;
      watch_column_q <= pick_column;
      watch_value_q  <= word_data[pick_column];
    end
  end

  // BUFFER OCCUPANCY
  logic [  DEPTH-1:0] unread_q;
  logic [ ADDR_W-1:0] occupancy;
  logic [ WIDE_W-1:0] expected_occupancy;
  logic [ WIDE_W-1:0] older_words;  // unread words of codewords ended before the watched one
  logic [ WIDE_W-1:0] newer_reads;  // words read of codewords ended after it
  logic [ ADDR_W-1:0] distance;
  logic [STAGE_W-1:0] newest;  // stage of the last codeword ended, 0 for none

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      for (int address = 0; address < DEPTH; address++) begin
        if (word_valid && u_correct.write_addr_q == ADDR_W'(address)) begin
          unread_q[address] <= 1'b1;
        end else if (u_correct.read_en && u_correct.read_addr_q == ADDR_W'(address)) begin
          unread_q[address] <= 1'b0;
        end
      end
    end
  end

  assign occupancy = u_correct.write_addr_q - u_correct.read_addr_q;

  always_comb begin
    expected_occupancy = WIDE_W'(index_q);
    older_words = '0;
    newer_reads = '0;
    newest = '0;
    for (int k = LAST_OUT; k >= 1; k--) begin
      if (ended_q[k]) begin
        newest = STAGE_W'(k);
      end
    end
    for (int k = 1; k <= LAST_OUT; k++) begin
      if (ended_q[k]) begin
        expected_occupancy = expected_occupancy + unread_words(k);
        if (STAGE_W'(k) > watch_stage_q) begin
          older_words = older_words + unread_words(k);
        end else if (STAGE_W'(k) < watch_stage_q) begin
          newer_reads = newer_reads + WIDE_W'(CW_WORDS) - unread_words(k);
        end
      end
    end
  end

  // OUTPUT MODEL
  logic in_output;
  logic deliver_now;
  logic apply_now;
  logic uncorrectable_now;
  logic first_now;
  logic last_now;

  always_comb begin
    in_output = 1'b0;
    deliver_now = 1'b0;
    apply_now = 1'b0;
    uncorrectable_now = 1'b0;
    for (int k = FIRST_OUT; k <= LAST_OUT; k++) begin
      if (ended_q[k]) begin
        in_output = 1'b1;
        deliver_now = deliver_m_q[k];
        apply_now = apply_m_q[k];
        uncorrectable_now = uncorrectable_m_q[k];
      end
    end
    first_now = ended_q[FIRST_OUT] && deliver_m_q[FIRST_OUT];
    last_now  = ended_q[LAST_OUT] && deliver_m_q[LAST_OUT];
  end

  // PROPERTIES
  logic checked;
  logic past_checked = 1'b0;
  logic watch_out;
  logic [WORD_W-1:0] ram_data_q;
  logic [ADDR_W-1:0] reads_done;  // words of the watched codeword read so far

  assign checked = started && rst_n;
  assign watch_out = watch_q && watch_ended_q && watch_stage_q == watch_read + STAGE_W'(2);
  assign reads_done = ADDR_W'(CW_WORDS) - ADDR_W'(unread_words(int'(watch_stage_q)));

  always_ff @(posedge clk) begin
    past_checked <= checked;
    ram_data_q   <= u_correct.ram_data;
  end

  always_comb begin
    if (checked) begin
      // every write to a read address, every read of a written one
      if (word_valid) begin
        assert (!unread_q[u_correct.write_addr_q]);
      end
      if (u_correct.read_en) begin
        assert (unread_q[u_correct.read_addr_q]);
      end

      // the watched word is read once, in its own slot of its codeword
      if (watch_q && u_correct.read_en && u_correct.read_addr_q == watch_addr_q) begin
        assert (watch_ended_q && watch_stage_q == watch_read);
      end
      if (watch_q && watch_ended_q && watch_stage_q == watch_read) begin
        assert (u_correct.read_en && u_correct.read_addr_q == watch_addr_q);
      end
      if (watch_q && watch_ended_q && watch_stage_q == watch_read + STAGE_W'(1)) begin
        assert (u_correct.ram_data[watch_column_q] == watch_value_q);
      end

      // 17 consecutive words from O, only for a codeword delivered in R
      assert (out_valid == (in_output && deliver_now));
      assert (out_first == first_now);
      assert (out_last == last_now);
      if (out_valid) begin
        assert (out_uncorrectable == uncorrectable_now);
      end

      // no correction without a correctable result and correction on
      if (watch_out && !apply_m_q[watch_stage_q]) begin
        assert (out_data[watch_column_q] == watch_value_q);
      end
      if (out_valid && !apply_now) begin
        assert (out_data == ram_data_q);
      end

      // invariants of the source and the schedule
      assert (index_q <= LAST_INDEX);
      assert (since_word_q <= GAP_W'(WORD_GAP));
      for (int k = 1; k <= LAST_OUT; k++) begin
        if (ended_q[k]) begin
          for (int j = k + 1; j < k + CW_GAP && j <= LAST_OUT; j++) begin
            assert (!ended_q[j]);
          end
        end
      end

      if (newest != '0) begin
        assert (WIDE_W'(newest) >= WIDE_W'(WORD_GAP) * WIDE_W'(index_q) + WIDE_W'(since_word_q) + 1'b1);
      end

      // invariants of the buffer
      assert (WIDE_W'(occupancy) == expected_occupancy);
      for (int address = 0; address < DEPTH; address++) begin
        distance = ADDR_W'(address) - u_correct.read_addr_q;
        assert (unread_q[address] == (distance < occupancy));
      end
      assert (u_correct.pending_q == ended_q[READ_AT:1]);
      assert (u_correct.read_active_q == |ended_q[READ_AT+CW_WORDS-1:READ_AT+1]);
      assert (u_correct.data_active_q == |ended_q[READ_AT+CW_WORDS:READ_AT+1]);
      for (int k = READ_AT + 1; k <= LAST_OUT; k++) begin
        if (ended_q[k] && k < READ_AT + CW_WORDS) begin
          assert (u_correct.read_index_q == INDEX_W'(k - READ_AT));
        end
        if (ended_q[k] && k <= READ_AT + CW_WORDS) begin
          assert (u_correct.data_index_q == INDEX_W'(k - READ_AT - 1));
        end
        if (ended_q[k] && k > AT_RESULT) begin
          assert (u_correct.deliver_q == deliver_m_q[k] && u_correct.apply_q == apply_m_q[k]);
          assert (u_correct.uncorrectable_q == uncorrectable_m_q[k]);
        end
      end
      if (!u_correct.read_active_q) begin
        assert (u_correct.read_index_q == '0);
      end

      // invariants of the watched word
      if (watch_q) begin
        assert (watch_index_q <= LAST_INDEX && watch_column_q < WORD_W);
        if (!watch_ended_q) begin
          assert (watch_index_q < index_q);
          assert (watch_addr_q == u_correct.write_addr_q - ADDR_W'(index_q - watch_index_q));
        end else begin
          assert (watch_stage_q >= STAGE_W'(1) && watch_stage_q <= STAGE_W'(LAST_OUT));
          assert (ended_q[watch_stage_q]);
          assert (watch_addr_q == u_correct.read_addr_q + ADDR_W'(older_words)
              - ADDR_W'(newer_reads) + ADDR_W'(watch_index_q) - reads_done);
        end
        if (!watch_ended_q || watch_stage_q <= watch_read) begin
          assert (unread_q[watch_addr_q]);
          assert (u_correct.u_buffer.g_model.mem[watch_addr_q][watch_column_q] == watch_value_q);
        end
      end
    end
    if (past_checked && !rst_n) begin
      assert (!out_valid && !out_first && !out_last);
    end
  end

  // REACHABILITY
  // A watched bit leaves uncorrectable or with correction off, a codeword is
  // delivered whole while the next one waits, and a reset cuts one.
  logic cut_q = 1'b0;

  always_ff @(posedge clk) begin
    cut_q <= checked && out_valid && !out_last;
  end

  always_comb begin
    if (checked) begin
      cover (watch_out && deliver_m_q[watch_stage_q] && uncorrectable_m_q[watch_stage_q]);
      cover (watch_out && deliver_m_q[watch_stage_q] && !uncorrectable_m_q[watch_stage_q]
          && !apply_m_q[watch_stage_q]);
      cover (out_last && |ended_q[LAST_OUT-CW_WORDS:1]);
    end
    cover (cut_q && !rst_n);
  end

endmodule
