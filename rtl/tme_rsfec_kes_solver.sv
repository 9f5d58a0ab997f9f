// Reformulated inversionless Berlekamp-Massey solver, one iteration per cycle.
module tme_rsfec_kes_solver
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            start,
    input logic [RS_PARITY-1:0][SYM_W-1:0] syndrome,

    output logic                           busy,
    output logic                           done,
    output logic [      RS_T:0][SYM_W-1:0] lambda,
    output logic [    RS_T-1:0][SYM_W-1:0] low_syndrome,  // S_0 to S_14 for the evaluator
    output logic [LENGTH_W-1:0]            length,
    output logic                           synd_zero
);

  localparam int PES = 3 * RS_T + 1;
  localparam int LAMBDA_BASE = RS_T;  // lambda_j ends in element t + j
  localparam int STEP_W = 5;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(RS_PARITY - 1);

  gf_t  [     PES-1:0] delta_q;
  gf_t  [     PES-1:0] theta_q;
  gf_t                 gamma_q;
  gf_t  [    RS_T-1:0] low_syndrome_q;
  logic                synd_zero_q;
  logic [LENGTH_W-1:0] length_q;
  logic [  STEP_W-1:0] step_q;
  logic                busy_q;
  logic                done_q;

  gf_t  [     PES-1:0] shifted;
  gf_t  [     PES-1:0] delta_next;
  gf_t                 discrepancy;
  logic                update;

  // PROCESSING ELEMENTS
  // Element i takes delta_(i+1), so the whole array shifts down one place per
  // iteration and the discrepancy is always delta_0. The discrepancy and gamma
  // each drive 46 multipliers from one register, because their buffer tree and
  // one multiply leave most of the cycle spare.
  assign discrepancy = delta_q[0];

  for (genvar i = 0; i < PES; i++) begin : g_pe
    if (i == PES - 1) begin : g_top
      assign shifted[i] = '0;
    end else begin : g_inner
      assign shifted[i] = delta_q[i+1];
    end
    assign delta_next[i] = gf_mul(gamma_q, shifted[i]) ^ gf_mul(discrepancy, theta_q[i]);
  end

  // LENGTH CHANGE
  // The test 2L <= r is the classic one, so length_q is the register length
  // of the Berlekamp-Massey algorithm.
  assign update = (discrepancy != '0) && ({1'b0, length_q, 1'b0} <= {2'b00, step_q});

  // ARRAY
  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < PES; i++) begin
        if (i < RS_PARITY) begin
          delta_q[i] <= syndrome[i];
          theta_q[i] <= syndrome[i];
        end else begin
          delta_q[i] <= (i == PES - 1) ? gf_t'(1) : '0;
          theta_q[i] <= (i == PES - 1) ? gf_t'(1) : '0;
        end
      end
      gamma_q <= gf_t'(1);
      low_syndrome_q <= syndrome[RS_T-1:0];
      synd_zero_q <= ~|syndrome;
    end else if (busy_q) begin
      delta_q <= delta_next;
      if (update) begin
        theta_q <= shifted;
        gamma_q <= discrepancy;
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      step_q   <= '0;
      length_q <= '0;
    end else if (start) begin
      busy_q   <= 1'b1;
      done_q   <= 1'b0;
      step_q   <= '0;
      length_q <= '0;
    end else begin
      done_q <= busy_q && (step_q == LAST_STEP);
      if (busy_q) begin
        busy_q <= step_q != LAST_STEP;
        step_q <= step_q + STEP_W'(1);
        if (update) begin
          length_q <= LENGTH_W'(step_q) + LENGTH_W'(1) - length_q;
        end
      end
    end
  end

  // OUTPUTS
  assign busy = busy_q;
  assign done = done_q;
  assign length = length_q;
  assign synd_zero = synd_zero_q;
  assign low_syndrome = low_syndrome_q;

  for (genvar j = 0; j <= RS_T; j++) begin : g_lambda
    assign lambda[j] = delta_q[LAMBDA_BASE+j];
  end

endmodule
