// Lock detector on the slicer-error windows, loop state and half-UI escape.
module tme_cdr_lock
  import tme_cdr_pkg::*;
#(
    parameter int P = 100
) (
    input logic clk,
    input logic rst_n,
    input logic los,

    tme_cdr_cfg_if.sink     cfg,
    tme_cdr_sums_if.sink    sums,
    tme_cdr_state_if.source state,

    output logic           lock_event,
    output logic           lost_event,
    output logic [S_W-1:0] window_error
);

  localparam int COUNT_W = LOCK_WIN_MAX;
  localparam int THR_P_W = THR_W + $clog2(MAX_P);  // 255 * 128 < 2**15
  localparam int K_W = THR_P_W + LVI_W;
  localparam int LIMIT_W = K_W + LOCK_WIN_MAX;  // N * K
  localparam int ERROR_W = S_W + THR_W;  // 256 * S
  localparam int DIFF_W = ((ERROR_W > LIMIT_W) ? ERROR_W : LIMIT_W) + 2;

  logic                            held;
  logic                            word;
  logic                            change;
  logic                            first;
  logic                            last;
  logic                            drop;
  logic                            below;
  logic                            good;
  logic                            run_done;
  logic                            escape;
  logic        [        THR_W-1:0] thr;
  logic        [          S_W-1:0] s_next;
  logic        [      LIMIT_W-1:0] limit;
  logic signed [       DIFF_W-1:0] diff;
  logic        [ACQ_WINDOWS_W-1:0] misses_next;
  logic        [        RUN_W-1:0] run_next;

  logic                            acq_q;
  logic        [      COUNT_W-1:0] count_q;
  logic        [      COUNT_W-1:0] last_count_q;
  logic        [        WIN_W-1:0] lock_win_q;
  logic        [        RUN_W-1:0] lock_run_q;
  logic        [      THR_P_W-1:0] thr_p_q;
  logic        [          K_W-1:0] k_q;
  logic        [          S_W-1:0] s_q;
  logic        [ACQ_WINDOWS_W-1:0] misses_q;
  logic        [        RUN_W-1:0] run_q;  // good windows in a row
  logic        [          S_W-1:0] window_error_q;

  // HOLD AND WORDS
  assign held = cfg.freeze | cfg.override | los | ~cfg.enable;
  assign word = sums.early_valid & ~held;
  assign change = sums.early_valid & sums.early_change;
  assign first = word & ((count_q == '0) | change);
  assign last = word & ~change & (count_q == last_count_q);
  assign drop = cfg.restart;

  // WINDOW SETTINGS
  // LOCK_CFG is taken with the first word of a window, so the threshold and
  // its product with P are constant over the window.
  assign thr = acq_q ? cfg.thr_lock : cfg.thr_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_win_q <= WIN_W'(LOCK_WIN_MAX);
      lock_run_q <= RUN_W'(LOCK_RUN_RESET);
      last_count_q <= '1;
      thr_p_q <= '0;
    end else if (first) begin
      lock_win_q <= cfg.lock_win;
      lock_run_q <= cfg.lock_run;
      last_count_q <= COUNT_W'((1 << cfg.lock_win) - 1);
      thr_p_q <= THR_P_W'(thr * P);
    end
  end

  // The product takes LVI of the cycle before, a whole cycle for the multiply.
  always_ff @(posedge clk) begin
    k_q <= K_W'(thr_p_q * sums.lvi);
  end

  // WINDOW DECISION
  // 256 * S < N * K is decided on the sign of one three-input sum.
  assign s_next = s_q + S_W'(sums.e);
  assign limit = LIMIT_W'(k_q) << lock_win_q;
  assign diff = DIFF_W'({s_q, THR_W'(0)}) + DIFF_W'({sums.e, THR_W'(0)}) - DIFF_W'(limit);
  assign below = diff[DIFF_W-1];

  // RUN OF GOOD WINDOWS
  // The run is compared with at least, not equal, because a LOCK_RUN lowered
  // between windows must not leave a longer run waiting for a wrap.
  assign good = acq_q & below;
  assign run_next = run_q + RUN_W'(1);
  assign run_done = run_next >= lock_run_q;

  // EVENTS
  assign misses_next = misses_q + ACQ_WINDOWS_W'(1);
  assign lock_event = rst_n & last & ~drop & good & run_done;
  assign lost_event = rst_n & last & ~drop & ~acq_q & ~below;
  assign escape = rst_n & last & ~drop & acq_q & ~below & (misses_next >= cfg.acq_windows);

  // STATE AND WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_q <= 1'b1;
      count_q <= '0;
      s_q <= '0;
      misses_q <= '0;
      run_q <= '0;
      window_error_q <= '0;
    end else if (drop) begin
      acq_q <= 1'b1;
      count_q <= '0;
      s_q <= '0;
      misses_q <= '0;
      run_q <= '0;
    end else if (last) begin
      count_q <= '0;
      s_q <= '0;
      window_error_q <= s_next;
      if (lock_event || lost_event) begin
        acq_q <= ~acq_q;
        misses_q <= '0;
        run_q <= '0;
      end else if (good) begin
        run_q <= run_next;
      end else if (acq_q) begin
        misses_q <= escape ? '0 : misses_next;
        run_q <= '0;
      end
    end else if (change) begin
      // A modulation change discards the window, and an unheld word opens the next.
      count_q <= word ? COUNT_W'(1) : '0;
      s_q <= word ? S_W'(sums.e) : '0;
    end else if (word) begin
      count_q <= count_q + COUNT_W'(1);
      s_q <= s_next;
    end
  end

  // OUTPUTS
  assign state.acq = acq_q;
  assign state.held = held;
  assign state.escape = escape;
  assign window_error = window_error_q;

endmodule
