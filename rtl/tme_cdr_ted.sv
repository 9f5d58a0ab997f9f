// Timing detector of the clock-recovery loop, with the slicer-error and level sums of each word.
module tme_cdr_ted #(
    parameter int P     = 100,
    parameter int SPS   = 1,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                   obs_early_valid,
    input logic [P*SPS*ADC_W-1:0] obs_early_samples,
    input logic                   obs_valid,
    input logic [P*SPS*ADC_W-1:0] obs_samples,
    input logic [        2*P-1:0] obs_decisions,
    input logic                   obs_pam4,

    tme_cdr_cfg_if.sink    cfg,
    tme_cdr_state_if.sink  state,
    tme_cdr_sums_if.source sums,

    output logic pam4
);

  import tme_cdr_pkg::*;

  localparam int MAG_MAX = 1 << (ADC_W - 1);  // largest sample magnitude
  localparam int PRODUCT_W = ADC_W + 2;  // sample times a level value
  localparam int TERM_W = ADC_W + 3;  // timing term of a symbol
  localparam int ERROR_TERM_W = $clog2(5 * P * MAG_MAX + 1);  // slicer error of a symbol
  localparam int DIFF_W = ERROR_TERM_W + 1;
  localparam int LEVEL_W = $clog2(P * MAG_MAX + 1);  // LVI never exceeds the largest A
  localparam int GROUP = 16;  // terms per group sum
  localparam int STAGES = 4;  // registers from the port to the sums

  localparam logic signed [DIFF_W-1:0] SAMPLE_SCALE = DIFF_W'(2 * P);

  typedef logic [P-1:0][ADC_W-1:0] word_t;
  typedef logic [P-1:0][1:0] decisions_t;

  function automatic logic outer_level(input logic [1:0] decision);
    return decision[1] == decision[0];
  endfunction

  // Sample times L(d), with the 3x of the outer levels formed by a shift and an add
  function automatic logic signed [PRODUCT_W-1:0] times_level(input logic [ADC_W-1:0] sample,
                                                              input logic [1:0] decision);
    logic signed [PRODUCT_W-1:0] value;
    logic signed [PRODUCT_W-1:0] magnitude;
    value = PRODUCT_W'(signed'(sample));
    magnitude = outer_level(decision) ? value + (value <<< 1) : value;
    return decision[1] ? magnitude : -magnitude;
  endfunction

  // ON-TIME SAMPLES
  word_t early_sample;
  word_t decided_sample;

  for (genvar k = 0; k < P; k++) begin : g_lane
    assign early_sample[k]   = obs_early_samples[k*SPS*ADC_W+:ADC_W];
    assign decided_sample[k] = obs_samples[k*SPS*ADC_W+:ADC_W];
  end

  if (SPS > 1) begin : g_late_lanes
    // The second sample of each symbol has no use in the detector.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [P*SPS*ADC_W-1:0] unused_early_samples;
    logic [P*SPS*ADC_W-1:0] unused_samples;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_early_samples = obs_early_samples;
    assign unused_samples = obs_samples;
  end

  // LEVEL REGISTER
  logic [ LV_W-1:0] level_q;
  logic [LVI_W-1:0] level_int;

  assign level_int = LVI_W'(level_q >> LV_FRAC);

  // MODULATION
  // Early words take the modulation of the last decided word, and the
  // modulation of the last early word marks the first word after a change.
  logic pam4_q;  // early-word modulation, 1 for PAM4
  logic last_early_pam4_q;
  logic early_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pam4_q <= 1'b1;
      last_early_pam4_q <= 1'b1;
    end else begin
      if (obs_valid) begin
        pam4_q <= obs_pam4;
      end
      if (obs_early_valid) begin
        last_early_pam4_q <= pam4_q;
      end
    end
  end

  assign early_change = pam4_q != last_early_pam4_q;
  assign pam4 = pam4_q;

  // OWN SLICER
  decisions_t early_decision;

  tme_cdr_slicer #(
      .P    (P),
      .ADC_W(ADC_W)
  ) u_slicer (
      .pam4    (pam4_q),
      .lvi     (level_int),
      .sample  (early_sample),
      .decision(early_decision)
  );

  // CARRIES
  logic             take_decided;
  logic [ADC_W-1:0] early_carry_sample;
  logic [      1:0] early_carry_decision;
  logic [ADC_W-1:0] decided_carry_sample;
  logic [      1:0] decided_carry_decision;

  assign take_decided = !state.acq && cfg.src_decided;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_carry_sample     <= '0;
      early_carry_decision   <= '0;
      decided_carry_sample   <= '0;
      decided_carry_decision <= '0;
    end else begin
      if (obs_early_valid) begin
        early_carry_sample   <= early_sample[P-1];
        early_carry_decision <= early_decision[P-1];
      end
      if (obs_valid) begin
        decided_carry_sample   <= decided_sample[P-1];
        decided_carry_decision <= obs_decisions[2*P-1-:2];
      end
    end
  end

  // STAGE 0: WORD OF EACH PATH
  // The active path carries the word of the active source to the timing
  // terms, the early path carries every early word to the error and level sums.
  logic       [ STAGES-1:0] early_valid_q;
  logic       [ STAGES-1:0] early_change_q;
  logic       [ STAGES-1:0] active_valid_q;
  logic       [ STAGES-1:0] active_acq_q;
  logic       [        2:0] active_pam4_q;
  logic                     early_pam4_q;
  word_t                    early_sample_q;
  decisions_t               early_decision_q;
  word_t                    active_sample_q;
  decisions_t               active_decision_q;
  logic       [  ADC_W-1:0] carry_sample_q;
  logic       [        1:0] carry_decision_q;
  logic       [LEVEL_W-1:0] level_int_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid_q  <= '0;
      early_change_q <= '0;
      active_valid_q <= '0;
      active_acq_q   <= '0;
      active_pam4_q  <= '0;
      early_pam4_q   <= 1'b0;
    end else begin
      early_valid_q  <= {early_valid_q[STAGES-2:0], obs_early_valid};
      early_change_q <= {early_change_q[STAGES-2:0], obs_early_valid && early_change};
      active_valid_q <= {active_valid_q[STAGES-2:0], take_decided ? obs_valid : obs_early_valid};
      active_acq_q   <= {active_acq_q[STAGES-2:0], state.acq};
      active_pam4_q  <= {active_pam4_q[1:0], take_decided ? obs_pam4 : pam4_q};
      early_pam4_q   <= pam4_q;
    end
  end

  always_ff @(posedge clk) begin
    early_sample_q    <= early_sample;
    early_decision_q  <= early_decision;
    active_sample_q   <= take_decided ? decided_sample : early_sample;
    active_decision_q <= take_decided ? decisions_t'(obs_decisions) : early_decision;
    carry_sample_q    <= take_decided ? decided_carry_sample : early_carry_sample;
    carry_decision_q  <= take_decided ? decided_carry_decision : early_carry_decision;
    level_int_q       <= LEVEL_W'(level_int);
  end

  // STAGE 1: TERMS
  logic        [     P-1:0][      TERM_W-1:0] timing_term;
  logic        [     P-1:0][ERROR_TERM_W-1:0] error_term;
  logic        [     P-1:0][       ADC_W-1:0] magnitude_term;
  logic signed [DIFF_W-1:0]                   level_one;
  logic signed [DIFF_W-1:0]                   level_two;
  logic signed [DIFF_W-1:0]                   level_three;

  assign level_one   = DIFF_W'(level_int_q);
  assign level_two   = level_one <<< 1;
  assign level_three = level_one + level_two;

  for (genvar k = 0; k < P; k++) begin : g_term
    logic        [    ADC_W-1:0] previous_sample;
    logic        [          1:0] previous_decision;
    logic signed [PRODUCT_W-1:0] leading;  // x(k) L(d(k-1))
    logic signed [PRODUCT_W-1:0] trailing;  // x(k-1) L(d(k))
    logic signed [   TERM_W-1:0] timing;
    logic                        previous_outer;
    logic                        current_outer;
    logic                        counted;
    logic                        early_outer;
    logic signed [   DIFF_W-1:0] scaled;
    logic signed [   DIFF_W-1:0] target_magnitude;
    logic signed [   DIFF_W-1:0] target;
    logic signed [   DIFF_W-1:0] above;
    logic signed [   DIFF_W-1:0] below;
    logic signed [    ADC_W-1:0] early_value;

    // Timing term against the symbol before
    if (k == 0) begin : g_carry
      assign previous_sample   = carry_sample_q;
      assign previous_decision = carry_decision_q;
    end else begin : g_inside
      assign previous_sample   = active_sample_q[k-1];
      assign previous_decision = active_decision_q[k-1];
    end

    assign leading = times_level(active_sample_q[k], previous_decision);
    assign trailing = times_level(previous_sample, active_decision_q[k]);
    assign timing = TERM_W'(leading) - TERM_W'(trailing);

    // Acquisition counts transitions between the two outer levels only
    assign previous_outer = outer_level(previous_decision);
    assign current_outer = outer_level(active_decision_q[k]);
    assign counted = !active_acq_q[0]
        || (previous_outer && current_outer && previous_decision[1] != active_decision_q[k][1]);

    assign timing_term[k] = counted ? timing : '0;

    // Slicer error against the target T(d) * LVI, both scaled by 2P
    assign early_value = signed'(early_sample_q[k]);
    assign early_outer = outer_level(early_decision_q[k]);
    assign scaled = DIFF_W'(early_value) * SAMPLE_SCALE;
    assign target_magnitude = !early_pam4_q ? level_two : early_outer ? level_three : level_one;
    assign target = early_decision_q[k][1] ? target_magnitude : -target_magnitude;
    assign above = scaled - target;
    assign below = target - scaled;

    assign error_term[k] = ERROR_TERM_W'(above[DIFF_W-1] ? below : above);

    // Sample magnitude for the level sum
    assign magnitude_term[k] = ADC_W'(early_value < 0 ? -early_value : early_value);
  end

  logic [P-1:0][      TERM_W-1:0] timing_term_q;
  logic [P-1:0][ERROR_TERM_W-1:0] error_term_q;
  logic [P-1:0][       ADC_W-1:0] magnitude_term_q;

  always_ff @(posedge clk) begin
    timing_term_q    <= timing_term;
    error_term_q     <= error_term;
    magnitude_term_q <= magnitude_term;
  end

  // STAGES 2 AND 3: WORD SUMS
  logic [Z_W-1:0] timing_sum;
  logic [E_W-1:0] error_sum;
  logic [A_W-1:0] level_sum;

  tme_cdr_tree #(
      .N     (P),
      .IN_W  (TERM_W),
      .OUT_W (Z_W),
      .SIGNED(1'b1),
      .GROUP (GROUP)
  ) u_timing_tree (
      .clk    (clk),
      .operand(timing_term_q),
      .sum    (timing_sum)
  );

  tme_cdr_tree #(
      .N     (P),
      .IN_W  (ERROR_TERM_W),
      .OUT_W (E_W),
      .SIGNED(1'b0),
      .GROUP (GROUP)
  ) u_error_tree (
      .clk    (clk),
      .operand(error_term_q),
      .sum    (error_sum)
  );

  tme_cdr_tree #(
      .N     (P),
      .IN_W  (ADC_W),
      .OUT_W (A_W),
      .SIGNED(1'b0),
      .GROUP (GROUP)
  ) u_level_tree (
      .clk    (clk),
      .operand(magnitude_term_q),
      .sum    (level_sum)
  );

  // NRZ SCALING
  // NRZ decisions at +-3 raise the detector gain by 9/5, and 9/16 takes it back.
  logic signed [Z_W-1:0] timing_raw;
  logic signed [Z_W-1:0] timing_word;
  logic signed [Z_W-1:0] timing_q;
  logic        [E_W-1:0] error_q;
  logic        [A_W-1:0] level_sum_q;

  assign timing_raw  = signed'(timing_sum);
  assign timing_word = active_pam4_q[2] ? timing_raw : (timing_raw >>> 1) + (timing_raw >>> 4);

  always_ff @(posedge clk) begin
    timing_q    <= timing_word;
    error_q     <= error_sum;
    level_sum_q <= level_sum;
  end

  // LEVEL UPDATE
  // The level is kept while the loop is held, so a loss of signal does not
  // pull it toward zero.
  logic signed [  LV_W:0] level_diff;
  logic        [LV_W-1:0] level_next;

  assign level_diff = signed'({1'b0, level_sum_q, LV_FRAC'(0)}) - signed'({1'b0, level_q});
  assign level_next = LV_W'(signed'({1'b0, level_q}) + (level_diff >>> LV_SHIFT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (early_valid_q[STAGES-1] && !state.held) begin
      level_q <= level_next;
    end
  end

  // SUMS
  assign sums.z_valid = active_valid_q[STAGES-1];
  assign sums.z_acq = active_acq_q[STAGES-1];
  assign sums.z = timing_q;
  assign sums.early_valid = early_valid_q[STAGES-1];
  assign sums.early_change = early_change_q[STAGES-1];
  assign sums.e = error_q;
  assign sums.lvi = level_int;

endmodule
