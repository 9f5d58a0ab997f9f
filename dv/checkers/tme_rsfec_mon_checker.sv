// Saturation, snapshot copies and degraded pulses of the decoder's monitor.
module tme_rsfec_mon_checker
  import tme_rsfec_pkg::*;
#(
    parameter  int CNT_W = 48,
    localparam int SLOTS = 5 + HIST_BINS
) (
    input logic clk,
    input logic presetn,

    input logic snapshot,
    input logic clear,
    input logic status_valid,

    input logic [SLOTS-1:0][CNT_W-1:0] count,
    input logic [SLOTS-1:0][CNT_W-1:0] snap,

    input logic degraded,
    input logic degraded_set,
    input logic degraded_cleared
);

  // The flag starts from its declaration so that a random start state
  // cannot arm the past-value checks before the first edge.
  // verilator lint_off PROCASSINIT
  logic past_valid = 1'b0;  // a previous edge has been sampled
  // verilator lint_on PROCASSINIT

  // INPUT SPACING
  a_status_apart :
  assert property (@(posedge clk) status_valid |=> !status_valid)
  else $error("codeword status published in two cycles in a row");

  // COUNTERS NEVER WRAP
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_no_wrap :
    assert property (@(posedge clk) presetn && $past(
        presetn && !(snapshot && clear)
    ) |-> count[slot] >= $past(
        count[slot]
    ))
    else $error("counter %0d wrapped from %0d to %0d", slot, $past(count[slot]), count[slot]);

    a_hold_when_idle :
    assert property (@(posedge clk) presetn && $past(
        presetn && !status_valid && !snapshot
    ) |-> count[slot] == $past(
        count[slot]
    ))
    else $error("counter %0d moved without a codeword", slot);

    a_saturated_stays :
    assert property (@(posedge clk) presetn && $past(
        presetn && !(snapshot && clear) && (&count[slot])
    ) |-> &count[slot])
    else $error("counter %0d left saturation without a clear", slot);

    a_snapshot_copy :
    assert property (@(posedge clk) presetn && $past(
        presetn && snapshot
    ) |-> snap[slot] == $past(
        count[slot]
    ))
    else $error("snapshot of counter %0d is not its value in the snapshot cycle", slot);

    a_snapshot_held :
    assert property (@(posedge clk) presetn && $past(
        presetn && !snapshot
    ) |-> snap[slot] == $past(
        snap[slot]
    ))
    else $error("snapshot of counter %0d changed without a snapshot", slot);
  end

  // DEGRADED PULSES
  a_set_pulse :
  assert property (@(posedge clk) disable iff (!presetn) past_valid && $past(
      presetn
  ) |-> (degraded && !$past(
      degraded
  )) == degraded_set)
  else $error("degraded_set is not the first cycle of degraded high");

  a_cleared_pulse :
  assert property (@(posedge clk) disable iff (!presetn) past_valid && $past(
      presetn
  ) |-> (!degraded && $past(
      degraded
  )) == degraded_cleared)
  else $error("degraded_cleared is not the first cycle of degraded low");

  a_degraded_low_in_reset :
  assert property (@(posedge clk) !presetn |-> !degraded)
  else $error("degraded high while presetn is low");

  always_ff @(posedge clk) past_valid <= 1'b1;

endmodule

bind tme_rsfec_mon tme_rsfec_mon_checker #(
    .CNT_W(CNT_W)
) u_mon_checker (
    .clk             (clk),
    .presetn         (presetn),
    .snapshot        (cfg.snapshot),
    .clear           (cfg.clear),
    .status_valid    (status.valid),
    .count           (count_q),
    .snap            (snap_q),
    .degraded        (mon.degraded),
    .degraded_set    (mon.degraded_set),
    .degraded_cleared(mon.degraded_cleared)
);
