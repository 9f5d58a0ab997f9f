// Symbol-error counters, histogram, snapshot and degraded window of the decoder.
module tme_rsfec_mon
  import tme_rsfec_pkg::*;
#(
    parameter int CNT_W = 48
) (
    input logic clk,
    input logic presetn,

    tme_rsfec_cfg_if.sink    cfg,
    tme_rsfec_status_if.sink status,
    tme_rsfec_mon_if.source  mon
);

  // COUNTER SLOTS
  localparam int SLOT_CODEWORDS = 0;
  localparam int SLOT_CORRECTED_CW = 1;
  localparam int SLOT_UNCORRECTABLE = 2;
  localparam int SLOT_SYMBOLS = 3;
  localparam int SLOT_BITS = 4;
  localparam int SLOT_HIST = 5;
  localparam int SLOTS = SLOT_HIST + HIST_BINS;

  localparam int INC_W = BIT_ERRORS_W;
  localparam int SUM_W = CNT_W + 1;
  localparam int BIN_W = $clog2(HIST_BINS);
  localparam int WEIGHT_W = $clog2(UNCORRECTABLE_WEIGHT) + 1;
  localparam int WINDOW_COUNT_W = WINDOW_MAX;
  localparam int WINDOW_SUM_W = WINDOW_MAX + WEIGHT_W;  // 2^20 codewords of weight 16

  if (INC_W > CNT_W) begin : g_bad_width
    $error("an increment must fit in a counter");
  end

  logic [         SLOTS-1:0][INC_W-1:0] increment;
  logic [         SLOTS-1:0][CNT_W-1:0] count_q;
  logic [         SLOTS-1:0][CNT_W-1:0] snap_q;
  logic [         SLOTS-1:0][SUM_W-1:0] sum;
  logic [         BIN_W-1:0]            bin;
  logic                                 counted;

  logic [      WEIGHT_W-1:0]            weight;
  logic                                 window_first;
  logic [      WINDOW_W-1:0]            window_size;
  logic [WINDOW_COUNT_W-1:0]            window_last_count;
  logic                                 window_end;
  logic [  WINDOW_SUM_W-1:0]            window_total;
  logic                                 above_act;
  logic                                 below_deact;
  logic [WINDOW_COUNT_W-1:0]            window_count_q;
  logic [  WINDOW_SUM_W-1:0]            window_sum_q;
  logic [      WINDOW_W-1:0]            window_size_q;
  logic [   THRESHOLD_W-1:0]            last_sum_q;
  logic                                 degraded_q;
  logic                                 degraded_set_q;
  logic                                 degraded_cleared_q;

  // INCREMENTS
  assign counted = status.valid;
  assign bin = status.uncorrectable ? BIN_W'(HIST_BINS - 1) : BIN_W'(status.errors);

  always_comb begin
    increment = '0;
    if (counted) begin
      increment[SLOT_CODEWORDS] = INC_W'(1);
      increment[SLOT_CORRECTED_CW] = INC_W'(~status.uncorrectable && (status.errors != '0));
      increment[SLOT_UNCORRECTABLE] = INC_W'(status.uncorrectable);
      increment[SLOT_SYMBOLS] = status.uncorrectable ? '0 : INC_W'(status.errors);
      increment[SLOT_BITS] = status.uncorrectable ? '0 : INC_W'(status.bit_errors);
      for (int index = 0; index < HIST_BINS; index++) begin
        increment[SLOT_HIST+index] = INC_W'(bin == BIN_W'(index));
      end
    end
  end

  // LIVE COUNTERS
  // A clear with the snapshot restarts every counter from the codeword
  // counted in the snapshot cycle, so that codeword is not lost.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sum[slot] = SUM_W'(count_q[slot]) + SUM_W'(increment[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      count_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (cfg.snapshot && cfg.clear) begin
          count_q[slot] <= CNT_W'(increment[slot]);
        end else if (sum[slot][CNT_W]) begin
          count_q[slot] <= '1;
        end else begin
          count_q[slot] <= sum[slot][CNT_W-1:0];
        end
      end
    end
  end

  // SNAPSHOT
  always_ff @(posedge clk) begin
    if (!presetn) begin
      snap_q <= '0;
    end else if (cfg.snapshot) begin
      snap_q <= count_q;
    end
  end

  // DEGRADED WINDOW
  // The window size is taken with its first codeword, which is also its last
  // when WINDOW is 0.
  assign weight = status.uncorrectable ? WEIGHT_W'(UNCORRECTABLE_WEIGHT) : WEIGHT_W'(status.errors);
  assign window_first = window_count_q == '0;
  assign window_size = window_first ? cfg.window : window_size_q;
  assign window_last_count = ~({WINDOW_COUNT_W{1'b1}} << window_size);
  assign window_end = counted & (window_count_q == window_last_count);
  assign window_total = window_sum_q + WINDOW_SUM_W'(weight);
  assign above_act = THRESHOLD_W'(window_total) > cfg.act_threshold;
  assign below_deact = THRESHOLD_W'(window_total) <= cfg.deact_threshold;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      window_count_q <= '0;
      window_sum_q <= '0;
      window_size_q <= '0;
      last_sum_q <= '0;
    end else if (counted) begin
      if (window_first) begin
        window_size_q <= cfg.window;
      end
      if (window_end) begin
        window_count_q <= '0;
        window_sum_q <= '0;
        last_sum_q <= THRESHOLD_W'(window_total);
      end else begin
        window_count_q <= window_count_q + WINDOW_COUNT_W'(1);
        window_sum_q   <= window_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      degraded_q <= 1'b0;
      degraded_set_q <= 1'b0;
      degraded_cleared_q <= 1'b0;
    end else begin
      degraded_set_q <= window_end & above_act & ~degraded_q;
      degraded_cleared_q <= window_end & ~above_act & below_deact & degraded_q;
      if (window_end && above_act) begin
        degraded_q <= 1'b1;
      end else if (window_end && below_deact) begin
        degraded_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign mon.codewords = snap_q[SLOT_CODEWORDS];
  assign mon.corrected_cw = snap_q[SLOT_CORRECTED_CW];
  assign mon.uncorrectable = snap_q[SLOT_UNCORRECTABLE];
  assign mon.symbols = snap_q[SLOT_SYMBOLS];
  assign mon.bit_errors = snap_q[SLOT_BITS];
  assign mon.hist = snap_q[SLOTS-1:SLOT_HIST];
  assign mon.last_sum = last_sum_q;
  // degraded reads low from the first cycle of presetn.
  assign mon.degraded = degraded_q & presetn;
  assign mon.degraded_set = degraded_set_q;
  assign mon.degraded_cleared = degraded_cleared_q;

endmodule
