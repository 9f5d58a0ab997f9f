// Assertions of the MLSE detector on word timing, the word FIFO and the table banks.
module tme_mlse_checker #(
    parameter  int P           = 100,
    parameter  int ADC_W       = 8,
    parameter  int MLSE_BLOCK  = 50,
    parameter  int MLSE_ACQ    = 16,
    parameter  int MLSE_TB     = 16,
    localparam int Y_W         = ADC_W + 4,
    localparam int X_W         = Y_W + 1,
    localparam int WIN         = MLSE_ACQ + MLSE_BLOCK + MLSE_TB,
    localparam int WL          = 1 + (MLSE_TB - 1) / P,
    localparam int FIFO_DEPTH  = 1 << $clog2(WL + WIN + 5),
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH),
    localparam int HOLD_W      = FIFO_ADDR_W + 1,
    localparam int NB          = P / MLSE_BLOCK
) (
    input logic clk,
    input logic rst_n,

    input logic          in_valid,
    input tme_pkg::tag_t in_tag,
    input logic          reload_request, // the flagged word reloads the table

    input logic                      out_valid,
    input tme_pkg::tag_t             out_tag,
    input logic          [  2*P-1:0] out_decision,
    input logic          [      1:0] out_previous,
    input logic          [P*X_W-1:0] out_slicer_in,
    input logic          [4*Y_W-1:0] out_level,
    input logic          [      1:0] out_bank,

    input logic                   fifo_write,
    input logic [FIFO_ADDR_W-1:0] write_pointer,
    input logic [FIFO_ADDR_W-1:0] read_pointer,
    input logic                   read_enable,

    input logic                                    bank_write,
    input logic [                 2:0]             bank_target,    // one-hot
    input logic [                 2:0][HOLD_W-1:0] hold,
    input logic [                 1:0]             current,
    input logic [                 2:0]             free,
    input logic                                    table_valid,
    input logic [tme_pkg::EPOCH_W-1:0]             table_epoch,
    input logic [tme_pkg::EPOCH_W-1:0]             detector_epoch,

    input logic [         1:0]         word_bank,
    input logic                        launch_valid,
    input logic [      NB-1:0][   1:0] launch_bank
);

  localparam int OUT_LAG = WIN + 6;
  localparam int COUNT_W = $clog2(WL + 1);
  // Words from an arrival to the cycle it leaves, and so the most holders of a bank
  localparam int IN_FLIGHT = WL + WIN + 7;
  localparam int SHADOW_DEPTH = 1 << $clog2(IN_FLIGHT + 1);
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);

  // WORD TIMING
  // Every valid word after the first WL completes the word WL back, whose
  // decisions reach the slicer OUT_LAG cycles later.
  logic [COUNT_W-1:0] seen;
  logic [OUT_LAG-1:0] leaving;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
      leaving <= '0;
    end else begin
      if (in_valid && seen != COUNT_W'(WL)) seen <= seen + 1'b1;
      leaving <= {leaving[OUT_LAG-2:0], in_valid && seen == COUNT_W'(WL)};
    end
  end

  a_out_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == leaving[OUT_LAG-1])
  else $error("MLSE word left at the wrong cycle");

  // WORD ORDER
  tme_pkg::tag_t                   tag_shadow [SHADOW_DEPTH];
  logic          [   SHADOW_W-1:0] tag_write;
  logic          [   SHADOW_W-1:0] tag_read;
  logic          [FIFO_ADDR_W-1:0] fifo_count;
  logic          [  FIFO_ADDR_W:0] fill;
  logic          [     SHADOW_W:0] out_fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_write  <= '0;
      tag_read   <= '0;
      fifo_count <= '0;
      fill       <= '0;
      out_fill   <= '0;
    end else begin
      tag_write  <= tag_write + SHADOW_W'(in_valid);
      tag_read   <= tag_read + SHADOW_W'(out_valid);
      fifo_count <= fifo_count + FIFO_ADDR_W'(fifo_write);
      fill       <= fill + (FIFO_ADDR_W + 1)'(fifo_write) - (FIFO_ADDR_W + 1)'(read_enable);
      out_fill   <= out_fill + (SHADOW_W + 1)'(in_valid) - (SHADOW_W + 1)'(out_valid);
    end
    if (in_valid) begin
      tag_shadow[tag_write] <= in_tag;
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == tag_shadow[tag_read])
  else $error("MLSE word left out of order");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_tag, out_decision, out_previous, out_slicer_in, out_level, out_bank}
  ))
  else $error("MLSE output has unknown bits on a valid word");

  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_fill != '0)
  else $error("MLSE word left that never arrived");

  // WORD FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_write && !read_enable |-> fill < (FIFO_ADDR_W + 1)'(FIFO_DEPTH))
  else $error("MLSE word FIFO overflow");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> fill != '0)
  else $error("MLSE word FIFO underflow");

  a_fifo_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_pointer == fifo_count)
  else $error("MLSE word FIFO written out of order");

  a_fifo_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_write && read_enable |-> write_pointer != read_pointer)
  else $error("MLSE word FIFO read and written at one address");

  // TABLE BANKS
  a_bank_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> $onehot(bank_target))
  else $error("MLSE table written to more than one bank");

  for (genvar k = 0; k < 3; k++) begin : g_bank
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_write && bank_target[k] |-> hold[k] == '0 && current != 2'(k))
    else $error("MLSE table bank %0d written while held or current", k);

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid && out_bank == 2'(k) |-> hold[k] != '0)
    else $error("MLSE table bank %0d released more often than taken", k);

    a_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(hold[k]) <= IN_FLIGHT)
    else $error("MLSE table bank %0d hold count out of range", k);
  end

  a_current_range :
  assert property (@(posedge clk) disable iff (!rst_n) current != 2'd3)
  else $error("MLSE current bank out of range");

  a_reload_finds_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_tag.flag && reload_request |-> free != '0)
  else $error("MLSE flagged word found no free bank for its reload");

  a_publish_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_write && table_valid && !(in_valid && in_tag.flag)
                   |-> table_epoch == detector_epoch)
  else $error("MLSE table publish of an older epoch taken");

  // BANKS OF WORDS IN FLIGHT
  // Each word holds the bank it took on arrival until it leaves. The counts
  // here follow the words, not the detector's own counters.
  logic [SHADOW_DEPTH-1:0][1:0]          bank_shadow;
  logic [             2:0][SHADOW_W:0]   holders;
  logic [             1:0]               block_bank;
  logic [             1:0]               leaving_bank;
  logic [       COUNT_W-1:0]             launched;

  assign leaving_bank = bank_shadow[tag_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holders    <= '0;
      block_bank <= '0;
      launched   <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        holders[k] <= holders[k] + (SHADOW_W + 1)'(in_valid && word_bank == 2'(k))
            - (SHADOW_W + 1)'(out_valid && leaving_bank == 2'(k));
      end
      if (in_valid && in_tag.block_start) block_bank <= word_bank;
      if (launch_valid && launched != COUNT_W'(WL)) launched <= launched + 1'b1;
    end
    if (in_valid) begin
      bank_shadow[tag_write] <= word_bank;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_owner
    a_write_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_write && bank_target[k] |-> holders[k] == '0 && current != 2'(k))
    else $error("MLSE table bank %0d written while a word holds it", k);

    a_hold_count :
    assert property (@(posedge clk) disable iff (!rst_n) HOLD_W'(holders[k]) == hold[k])
    else $error("MLSE table bank %0d hold count differs from the words in flight", k);
  end

  a_start_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_tag.block_start && !(in_tag.flag && reload_request)
                   |-> word_bank == current)
  else $error("MLSE block-start word did not take the current bank");

  a_reload_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_tag.flag && reload_request |-> bank_write && bank_target[word_bank])
  else $error("MLSE reloading word did not take the bank it wrote");

  a_end_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_tag.block_start |-> word_bank == block_bank)
  else $error("MLSE block-end word did not take the bank of its block start");

  a_out_bank :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_bank == leaving_bank)
  else $error("MLSE word left with another word's bank");

  // Lane r decodes a block of the word LAG words before the launching one.
  for (genvar r = 0; r < NB; r++) begin : g_lane_bank
    localparam int LAG = tme_mlse_pkg::lane_lag(r, P, MLSE_BLOCK, MLSE_TB);

    a_lane_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     launch_valid && launched >= COUNT_W'(LAG)
                     |-> launch_bank[r] == bank_shadow[tag_write-SHADOW_W'(LAG+1)])
    else $error("MLSE lane %0d decoded with another word's bank", r);
  end

endmodule

bind tme_mlse tme_mlse_checker #(
    .P         (P),
    .ADC_W     (ADC_W),
    .MLSE_BLOCK(MLSE_BLOCK),
    .MLSE_ACQ  (MLSE_ACQ),
    .MLSE_TB   (MLSE_TB)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in.valid),
    .in_tag        (in.tag),
    .reload_request(cfg.active.reload_lvl || cfg.active.mod_change),
    .out_valid     (out.valid),
    .out_tag       (out.tag),
    .out_decision  (out.decision),
    .out_previous  (out.previous),
    .out_slicer_in (out.slicer_in),
    .out_level     (out.level),
    .out_bank      (out_bank),
    .fifo_write    (in.valid),
    .write_pointer (u_output.write_pointer),
    .read_pointer  (u_output.read_pointer),
    .read_enable   (u_output.read_enable),
    .bank_write    (u_bank.write),
    .bank_target   (u_bank.lowest_free),
    .hold          (u_bank.hold_q),
    .current       (u_bank.current_q),
    .free          (u_bank.free),
    .table_valid   (table_publish.valid),
    .table_epoch   (table_publish.epoch),
    .detector_epoch(u_bank.epoch_q),
    .word_bank     (u_bank.word_bank),
    .launch_valid  (u_launch.launch_valid),
    .launch_bank   (u_launch.launch_bank)
);
