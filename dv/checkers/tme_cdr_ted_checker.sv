// Assertions of the timing detector: word timing, slicer rules, the acquisition filter and the level register.
module tme_cdr_ted_checker #(
    parameter int P     = 100,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic obs_early_valid,
    input logic obs_valid,
    input logic state_acq,
    input logic state_held,
    input logic src_decided,
    input logic obs_pam4,
    input logic pam4,
    input logic early_change,

    input logic [                 P-1:0][ADC_W-1:0] early_sample,
    input logic [                 P-1:0][      1:0] early_decision,
    input logic [tme_cdr_pkg::LVI_W-1:0]            level_int,
    input logic [ tme_cdr_pkg::LV_W-1:0]            level_q,
    input logic [             ADC_W-1:0]            early_carry_sample,
    input logic [                   1:0]            early_carry_decision,
    input logic [             ADC_W-1:0]            decided_carry_sample,
    input logic [                   1:0]            decided_carry_decision,

    input logic                                          active_valid,
    input logic                                          active_acq,
    input logic        [               P-1:0][ADC_W-1:0] active_sample,
    input logic        [               P-1:0][      1:0] active_decision,
    input logic        [           ADC_W-1:0]            carry_sample,
    input logic        [                 1:0]            carry_decision,
    input logic        [               P-1:0][ADC_W+2:0] timing_term,
    input logic signed [tme_cdr_pkg::Z_W-1:0]            timing_raw,

    input logic                                 sums_z_valid,
    input logic                                 sums_z_acq,
    input logic signed [  tme_cdr_pkg::Z_W-1:0] sums_z,
    input logic                                 sums_early_valid,
    input logic                                 sums_early_change,
    input logic        [  tme_cdr_pkg::E_W-1:0] sums_e,
    input logic        [tme_cdr_pkg::LVI_W-1:0] sums_lvi
);

  import tme_cdr_pkg::*;

  localparam int MAG_MAX = 1 << (ADC_W - 1);
  localparam int LEVEL_MAX = (P * MAG_MAX) << LV_FRAC;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic take_decided;
  logic active_word;

  assign take_decided = !state_acq && src_decided;
  assign active_word  = take_decided ? obs_valid : obs_early_valid;

  // WORD TIMING
  a_early_latency :
  assert property (obs_early_valid |-> ##(AT_SUMS) sums_early_valid);
  a_early_source :
  assert property (sums_early_valid |-> $past(obs_early_valid && rst_n, AT_SUMS));
  a_active_latency :
  assert property (active_word |-> ##(AT_SUMS) sums_z_valid && sums_z_acq == $past(
      state_acq, AT_SUMS
  ));
  a_active_source :
  assert property (sums_z_valid |-> $past(active_word && rst_n, AT_SUMS));
  a_acquisition_word_is_early :
  assert property (sums_z_valid && sums_z_acq |-> sums_early_valid);

  // KNOWN VALUES
  a_valid_known :
  assert property (!$isunknown({sums_z_valid, sums_early_valid, sums_lvi}));
  a_z_known :
  assert property (sums_z_valid |-> !$isunknown({sums_z_acq, sums_z}));
  a_e_known :
  assert property (sums_early_valid |-> !$isunknown(sums_e));

  // OWN SLICER
  // The decision takes the sign of its sample, and in PAM4 it is outer exactly
  // when P|x| reaches LVI. In NRZ every decision is outer.
  logic [P-1:0] slicer_wrong;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      int   value;
      int   magnitude;
      logic outer;
      value = int'(signed'(early_sample[k]));
      magnitude = value < 0 ? -value : value;
      outer = early_decision[k][1] == early_decision[k][0];
      slicer_wrong[k] = (early_decision[k][1] != (value >= 0))
          || (outer != (!pam4 || P * magnitude >= int'(level_int)));
    end
  end

  a_slicer_rules :
  assert property (obs_early_valid |-> slicer_wrong == '0);

  // MODULATION
  // Early words take the modulation of the last decided word, and a change
  // is flagged on the first early word after it, at its sums.
  logic last_early_pam4_m = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_early_pam4_m <= 1'b1;
    end else if (obs_early_valid) begin
      last_early_pam4_m <= pam4;
    end
  end

  a_modulation_follows_decided :
  assert property (obs_valid |=> pam4 == $past(obs_pam4));
  a_modulation_kept :
  assert property (!obs_valid |=> $stable(pam4));
  a_change_flag :
  assert property (early_change == (pam4 != last_early_pam4_m));
  a_change_at_sums :
  assert property (obs_early_valid |-> ##(AT_SUMS) sums_early_change == $past(
      early_change, AT_SUMS
  ));
  a_change_only_with_word :
  assert property (sums_early_change |-> sums_early_valid);

  // ACQUISITION FILTER AND DETECTOR SIGNS
  // In acquisition only transitions between the outer levels count. On such a
  // transition the term is 3(x(k-1) + x(k)) falling and its negative rising, so
  // a late sample on a rising edge gives a negative term.
  logic [P-1:0] filter_wrong;
  logic [P-1:0] sign_wrong;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      logic [1:0] earlier;
      logic [1:0] later;
      int         pair;
      int         term;
      logic       outer_transition;
      earlier = k == 0 ? carry_decision : active_decision[k-1];
      later = active_decision[k];
      pair = k == 0 ? int'(signed'(carry_sample)) : int'(signed'(active_sample[k-1]));
      pair = pair + int'(signed'(active_sample[k]));
      term = int'(signed'(timing_term[k]));
      outer_transition = (earlier == 2'd0 && later == 2'd3) || (earlier == 2'd3 && later == 2'd0);
      filter_wrong[k] = active_acq && !outer_transition && term != 0;
      sign_wrong[k] = (earlier == 2'd0 && later == 2'd3 && term != -3 * pair)
          || (earlier == 2'd3 && later == 2'd0 && term != 3 * pair);
    end
  end

  a_acquisition_filter :
  assert property (active_valid |-> filter_wrong == '0);
  a_outer_transition_sign :
  assert property (active_valid |-> sign_wrong == '0);

  // NRZ SCALING
  // The scaled sum keeps the sign of the raw sum and grows by at most one,
  // which happens at a raw sum of -1.
  logic signed [Z_W-1:0] raw_q;

  always_ff @(posedge clk) begin
    raw_q <= timing_raw;
  end

  a_scaling_keeps_sign :
  assert property (sums_z_valid |-> (sums_z >= 0) == (raw_q >= 0));
  a_scaling_not_larger :
  assert property (sums_z_valid |-> (sums_z < 0 ? -sums_z : sums_z) <= (raw_q < 0 ? 1 - raw_q : raw_q));

  // LEVEL REGISTER
  a_level_after_early_sums :
  assert property ($changed(level_q) |-> $past(sums_early_valid || !rst_n));
  a_level_kept_while_held :
  assert property ($past(rst_n) && $past(state_held) |-> $stable(level_q));
  a_level_bound :
  assert property (int'(level_q) <= LEVEL_MAX);
  a_level_published :
  assert property (sums_lvi == LVI_W'(level_q >> LV_FRAC));

  // CARRIES
  a_early_carry_held :
  assert property (!obs_early_valid |=> $stable({early_carry_sample, early_carry_decision}));
  a_decided_carry_held :
  assert property (!obs_valid |=> $stable({decided_carry_sample, decided_carry_decision}));

  // RESET
  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> !sums_z_valid && !sums_early_valid && level_q == '0 && pam4
      && early_carry_sample == '0 && early_carry_decision == '0
      && decided_carry_sample == '0 && decided_carry_decision == '0);

endmodule

bind tme_cdr_ted tme_cdr_ted_checker #(
    .P    (P),
    .ADC_W(ADC_W)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .obs_early_valid       (obs_early_valid),
    .obs_valid             (obs_valid),
    .state_acq             (state.acq),
    .state_held            (state.held),
    .src_decided           (cfg.src_decided),
    .obs_pam4              (obs_pam4),
    .pam4                  (pam4_q),
    .early_change          (early_change),
    .early_sample          (early_sample),
    .early_decision        (early_decision),
    .level_int             (level_int),
    .level_q               (level_q),
    .early_carry_sample    (early_carry_sample),
    .early_carry_decision  (early_carry_decision),
    .decided_carry_sample  (decided_carry_sample),
    .decided_carry_decision(decided_carry_decision),
    .active_valid          (active_valid_q[0]),
    .active_acq            (active_acq_q[0]),
    .active_sample         (active_sample_q),
    .active_decision       (active_decision_q),
    .carry_sample          (carry_sample_q),
    .carry_decision        (carry_decision_q),
    .timing_term           (timing_term),
    .timing_raw            (timing_raw),
    .sums_z_valid          (sums.z_valid),
    .sums_z_acq            (sums.z_acq),
    .sums_z                (sums.z),
    .sums_early_valid      (sums.early_valid),
    .sums_early_change     (sums.early_change),
    .sums_e                (sums.e),
    .sums_lvi              (sums.lvi)
);
