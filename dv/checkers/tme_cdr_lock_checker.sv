// Lock windows, state changes and escapes of the clock-recovery loop against a window model.
module tme_cdr_lock_checker
  import tme_cdr_pkg::*;
#(
    parameter int P = 100
) (
    input logic clk,
    input logic rst_n,
    input logic los,

    input logic                     enable,
    input logic                     freeze,
    input logic                     override,
    input logic                     restart,
    input logic [        WIN_W-1:0] lock_win,
    input logic [        THR_W-1:0] thr_lock,
    input logic [        THR_W-1:0] thr_lost,
    input logic [        RUN_W-1:0] lock_run,
    input logic [ACQ_WINDOWS_W-1:0] acq_windows,

    input logic             early_valid,
    input logic             early_change,
    input logic [  E_W-1:0] e,
    input logic [LVI_W-1:0] lvi,

    input logic           acq,
    input logic           held,
    input logic           escape,
    input logic           lock_event,
    input logic           lost_event,
    input logic [S_W-1:0] window_error
);

  localparam int WIDE_W = 64;

  logic              started_q = 1'b0;  // a reset has been seen
  logic              acq_m;
  logic [      31:0] count_m;
  logic [ WIN_W-1:0] win_m;
  logic [ THR_W-1:0] thr_m;
  logic [ RUN_W-1:0] run_setting_m;
  logic [      31:0] run_m;  // good windows in a row
  logic [WIDE_W-1:0] s_m;
  logic [      31:0] misses_m;
  logic [ LVI_W-1:0] lvi_q;
  logic [WIDE_W-1:0] window_error_m;

  logic              word;
  logic              change;
  logic              opens;
  logic [ WIN_W-1:0] win_now;
  logic [ THR_W-1:0] thr_now;
  logic [ RUN_W-1:0] run_setting_now;
  logic              window_end;
  logic [WIDE_W-1:0] s_total;
  logic [WIDE_W-1:0] limit;
  logic              below;
  logic              good_m;
  logic              lock_m;
  logic              lost_m;
  logic              escape_m;

  // WINDOW MODEL
  assign word = rst_n && early_valid && enable && !freeze && !override && !los;
  assign change = rst_n && early_valid && early_change;
  assign opens = count_m == 0 || change;
  assign win_now = opens ? lock_win : win_m;
  assign thr_now = opens ? (acq_m ? thr_lock : thr_lost) : thr_m;
  assign run_setting_now = opens ? lock_run : run_setting_m;
  assign window_end = word && !change && (count_m == (32'(1) << win_now) - 1) && !restart;
  assign s_total = s_m + WIDE_W'(e);
  assign limit = (WIDE_W'(thr_now) * WIDE_W'(P) * WIDE_W'(lvi_q)) << win_now;
  assign below = (s_total << 8) < limit;
  assign good_m = window_end && acq_m && below;
  assign lock_m = good_m && (run_m + 1 >= 32'(run_setting_now));
  assign lost_m = window_end && !acq_m && !below;
  assign escape_m = window_end && acq_m && !below && (misses_m + 1 >= 32'(acq_windows));

  always_ff @(posedge clk) begin
    started_q <= started_q | ~rst_n;
    lvi_q <= lvi;
    if (!rst_n || restart) begin
      acq_m <= 1'b1;
      count_m <= 0;
      s_m <= '0;
      misses_m <= 0;
      run_m <= 0;
      if (!rst_n) window_error_m <= '0;
    end else if (change) begin
      count_m <= word ? 1 : 0;
      s_m <= word ? WIDE_W'(e) : '0;
      if (word) begin
        win_m <= win_now;
        thr_m <= thr_now;
        run_setting_m <= run_setting_now;
      end
    end else if (word) begin
      if (count_m == 0) begin
        win_m <= win_now;
        thr_m <= thr_now;
        run_setting_m <= run_setting_now;
      end
      if (window_end) begin
        count_m <= 0;
        s_m <= '0;
        window_error_m <= s_total;
        if (lock_m || lost_m) begin
          acq_m <= !acq_m;
          misses_m <= 0;
          run_m <= 0;
        end else if (good_m) begin
          run_m <= run_m + 1;
        end else if (acq_m) begin
          misses_m <= escape_m ? 0 : misses_m + 1;
          run_m <= 0;
        end
      end else begin
        count_m <= count_m + 1;
        s_m <= s_total;
      end
    end
  end

  // HOLD
  a_held :
  assert property (@(posedge clk) started_q |-> held == (!enable || freeze || override || los))
  else $error("held is %0d against the hold settings", held);

  // EVENTS AGAINST THE MODEL
  a_lock_event :
  assert property (@(posedge clk) started_q |-> lock_event == lock_m)
  else $error("lock event %0d, the window model gives %0d", lock_event, lock_m);

  a_lock_after_run :
  assert property (@(posedge clk) started_q && lock_event |-> good_m && run_m + 1 >= 32'(run_setting_now))
  else $error("lock event after %0d good windows in a row", run_m + (good_m ? 1 : 0));

  a_run_in_acq_only :
  assert property (@(posedge clk) started_q && !acq_m |-> run_m == 0)
  else $error("good-window run of %0d kept outside ACQ", run_m);

  a_lost_event :
  assert property (@(posedge clk) started_q |-> lost_event == lost_m)
  else $error("lock-lost event %0d, the window model gives %0d", lost_event, lost_m);

  a_escape :
  assert property (@(posedge clk) started_q |-> escape == escape_m)
  else $error("escape %0d, the window model gives %0d", escape, escape_m);

  a_state :
  assert property (@(posedge clk) started_q && $past(started_q) |-> acq == acq_m)
  else $error("state ACQ %0d, the window model gives %0d", acq, acq_m);

  a_window_error :
  assert property (@(posedge clk) started_q && $past(
      started_q
  ) |-> WIDE_W'(window_error) == window_error_m)
  else $error("window error %0d, the window model gives %0d", window_error, window_error_m);

  // STATE CHANGES
  a_change_by_event :
  assert property (@(posedge clk) started_q && rst_n && acq != $past(
      acq
  ) |-> $past(
      lock_event || lost_event || (restart && !acq) || !rst_n
  ))
  else $error("state changed without a window decision, a restart or a reset");

  a_restart_to_acq :
  assert property (@(posedge clk) rst_n && restart |=> acq)
  else $error("restart did not return the state to ACQ");

  a_events_exclusive :
  assert property (@(posedge clk) !(lock_event && lost_event) && !(escape && (lock_event || lost_event)))
  else $error("more than one window decision in a cycle");

  a_no_event_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lock_event && !lost_event && !escape)
  else $error("window decision while rst_n is low");

endmodule

bind tme_cdr_lock tme_cdr_lock_checker #(
    .P(P)
) u_lock_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .los         (los),
    .enable      (cfg.enable),
    .freeze      (cfg.freeze),
    .override    (cfg.override),
    .restart     (cfg.restart),
    .lock_win    (cfg.lock_win),
    .thr_lock    (cfg.thr_lock),
    .thr_lost    (cfg.thr_lost),
    .lock_run    (cfg.lock_run),
    .acq_windows (cfg.acq_windows),
    .early_valid (sums.early_valid),
    .early_change(sums.early_change),
    .e           (sums.e),
    .lvi         (sums.lvi),
    .acq         (state.acq),
    .held        (state.held),
    .escape      (state.escape),
    .lock_event  (lock_event),
    .lost_event  (lost_event),
    .window_error(window_error)
);
