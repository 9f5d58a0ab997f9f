// Proof harness that holds the parallel DFE against a serial DFE across words.
module tme_dfe_formal #(
    parameter int P     = 4,
    parameter int ADC_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                            in_valid,
    input tme_pkg::tag_t                   in_tag,
    input logic          [P*(ADC_W+4)-1:0] in_data,

    input logic                                              pam4,
    input logic                                              reload_lvl,
    input logic                                              mod_change,
    input logic [tme_pkg::FIELD_W-1:0]                       tap_init,
    input logic [                 3:0][tme_pkg::FIELD_W-1:0] level_init,
    input logic [                 2:0][tme_pkg::FIELD_W-1:0] thr_init,

    input logic                        level_valid,
    input logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    input logic [    tme_pkg::B_W-1:0] level_tap,
    input logic [     4*(ADC_W+4)-1:0] level_level,
    input logic                        thr_valid,
    input logic [tme_pkg::EPOCH_W-1:0] thr_epoch,
    input logic [     3*(ADC_W+4)-1:0] thr_thr,

    input logic [ADC_W+3:0]            lemma_y,
    input logic [      2:0][ADC_W+3:0] lemma_threshold,
    input logic [ADC_W+4:0]            lemma_feedback,
    input logic                        lemma_pam4
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam int LATENCY = tme_pkg::AT_SLICER_IN - tme_pkg::AT_DFE_IN;

  // UNIT UNDER PROOF
  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) word ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_thr_if #(.Y_W(Y_W)) thr_publish ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision ();

  always_comb begin
    cfg.active = '0;
    cfg.active.pam4 = pam4;
    cfg.active.reload_lvl = reload_lvl;
    cfg.active.mod_change = mod_change;
    cfg.active.tap_init = tap_init;
    cfg.active.level = level_init;
    cfg.active.thr = thr_init;
  end

  assign cfg.freeze = 1'b0;
  assign cfg.take = 1'b0;
  assign cfg.block_start = 1'b0;
  assign cfg.block_end = 1'b0;
  assign cfg.epoch = '0;
  assign word.valid = in_valid;
  assign word.tag = in_tag;
  assign word.data = in_data;
  assign level_publish.valid = level_valid;
  assign level_publish.epoch = level_epoch;
  assign level_publish.tap = level_tap;
  assign level_publish.level = level_level;
  assign thr_publish.valid = thr_valid;
  assign thr_publish.epoch = thr_epoch;
  assign thr_publish.thr = thr_thr;

  tme_dfe #(
      .P    (P),
      .ADC_W(ADC_W)
  ) u_dfe (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (word),
      .level(level_publish),
      .thr  (thr_publish),
      .out  (decision)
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

  // WORDS IN FLIGHT
  // The serial DFE takes the settings the unit picked for each word, so the
  // proof covers the maps, the prefix and the carry, not the publish timing.
  typedef struct packed {
    logic                valid;
    logic [P*Y_W-1:0]    data;
    logic [3:0][Y_W:0]   feedback;
    logic [2:0][Y_W-1:0] threshold;
    logic                pam4;
    logic                clear;
  } word_t;

  word_t [LATENCY-1:0] flight;
  word_t               arriving;
  word_t               leaving;

  always_comb begin
    arriving.valid = in_valid;
    arriving.data = in_data;
    arriving.feedback = u_dfe.word_feedback;
    arriving.threshold = u_dfe.word_threshold;
    arriving.pam4 = u_dfe.word_pam4;
    arriving.clear = in_valid && in_tag.flag && mod_change;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight <= {flight[LATENCY-2:0], arriving};
    end
  end

  assign leaving = flight[LATENCY-1];

  // SERIAL DFE
  // Each decision compares y_k with t_i + bL(d_(k-1)). The lemma further
  // down shows that this equals the slice of x_k = y_k - bL(d_(k-1)) for
  // every feedback in range. Solvers stall on that identity when it is
  // repeated across a word, so it is proved once on free values.
  function automatic logic [1:0] slice(input logic [Y_W-1:0] y,
                                       input logic [2:0][Y_W-1:0] threshold,
                                       input logic [Y_W:0] feedback, input logic pam4_word);
    logic [2:0] above;
    for (int i = 0; i < 3; i++) begin
      above[i] = X_W'(signed'(y)) >= X_W'(signed'(threshold[i])) + signed'(feedback);
    end
    if (pam4_word) begin
      return 2'(above[0]) + 2'(above[1]) + 2'(above[2]);
    end
    return above[1] ? 2'd3 : 2'd0;
  endfunction

  logic [  1:0]          serial_carry;
  logic [  1:0]          serial_carry_next;
  logic [  1:0]          serial_previous;
  logic [P-1:0][    1:0] serial_decision;
  logic [P-1:0][X_W-1:0] serial_slicer_in;

  always_comb begin
    logic [1:0] previous;
    serial_previous = leaving.clear ? 2'd0 : serial_carry;
    previous = serial_previous;
    for (int k = 0; k < P; k++) begin
      serial_slicer_in[k] = X_W'(signed'(leaving.data[k*Y_W+:Y_W]))
          - signed'(leaving.feedback[previous]);
      previous = slice(leaving.data[k*Y_W+:Y_W], leaving.threshold, leaving.feedback[previous],
                       leaving.pam4);
      serial_decision[k] = previous;
    end
  end

  assign serial_carry_next = leaving.valid ? serial_decision[P-1] : serial_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_carry <= '0;
    end else begin
      serial_carry <= serial_carry_next;
    end
  end

  // PARALLEL EQUALS SERIAL
  always_comb begin
    if (started && rst_n) begin
      assert (decision.valid == leaving.valid);
      if (decision.valid) begin
        assert (decision.decision == serial_decision);
        assert (decision.slicer_in == serial_slicer_in);
        assert (decision.previous == serial_previous);
      end
    end
  end

  // FEEDBACK RANGE
  // b * L_h lies in -2**(Y_W-1)+1 to 2**(Y_W-1). Stating it for every held
  // set keeps induction away from sums that overflow X_W bits, which no
  // reachable state has.
  function automatic logic in_range(input logic [3:0][Y_W:0] feedback);
    logic result;
    result = 1'b1;
    for (int h = 0; h < 4; h++) begin
      result &= signed'(feedback[h]) <= (Y_W + 1)'(1 << (Y_W - 1))
          && signed'(feedback[h]) > -(Y_W + 1)'(1 << (Y_W - 1));
    end
    return result;
  endfunction

  // PRODUCT CUT
  // The script cuts the rounded products of the reload and publish paths to
  // free values, because the solvers stall on the multiply and the rounding.
  // Any b * L_h in range is allowed, so the proof holds for every tap and
  // level set the unit can hold. The rounding itself is left to simulation.
  always_comb begin
    assume (in_range(u_dfe.reload_feedback));
    for (int j = 1; j < tme_pkg::AT_DFE_IN - tme_pkg::AT_FFE_IN; j++) begin
      assume (in_range(u_dfe.publish_feedback[j]));
    end
  end

  always_comb begin
    if (started) begin
      assert (in_range(u_dfe.feedback_active));
      assert (in_range(u_dfe.feedback_pending));
    end
  end

  // SLICE IDENTITY
  // For a feedback in range, t_i + bL and y - bL both fit X_W bits, so
  // y >= t_i + bL exactly when x = y - bL >= t_i.
  always_comb begin
    logic signed [X_W-1:0] x;
    logic [1:0] spec_slice;
    if (in_range({4{lemma_feedback}})) begin
      x = X_W'(signed'(lemma_y)) - signed'(lemma_feedback);
      spec_slice = 2'd0;
      for (int i = 0; i < 3; i++) begin
        if (x >= X_W'(signed'(lemma_threshold[i]))) spec_slice = spec_slice + 2'd1;
      end
      if (!lemma_pam4) begin
        spec_slice = (x >= X_W'(signed'(lemma_threshold[1]))) ? 2'd3 : 2'd0;
      end
      assert (slice(lemma_y, lemma_threshold, lemma_feedback, lemma_pam4) == spec_slice);
    end
  end

  // The unit resolves a word one cycle before it leaves, so its carry leads
  // the serial carry by that word. This makes the proof inductive.
  always_comb begin
    if (started) begin
      assert (u_dfe.carry == serial_carry_next);
    end
  end

endmodule
