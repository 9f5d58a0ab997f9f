// Chien search terms of the locator and the evaluator over 32 positions per cycle.
module tme_rsfec_chien_eval
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
(
    input logic clk,

    input logic                       load,
    input logic                       step,
    input logic [  RS_T:0][SYM_W-1:0] lambda,
    input logic [RS_T-1:0][SYM_W-1:0] omega,

    output logic [WORD_SYMBOLS-1:0]            root,
    output logic [WORD_SYMBOLS-1:0][SYM_W-1:0] odd_value,
    output logic [WORD_SYMBOLS-1:0][SYM_W-1:0] omega_value
);

  localparam int FIRST_DEGREE = RS_N - 1;  // degree of time index 0

  typedef gf_t [RS_T:0] factors_t;

  // Factor i is alpha^(scale * i), reduced at elaboration.
  function automatic factors_t power_factors(input int scale);
    factors_t factors;
    for (int i = 0; i <= RS_T; i++) begin
      factors[i] = gf_alpha_pow(scale * i);
    end
    return factors;
  endfunction

  localparam factors_t LOAD_FACTOR = power_factors(-FIRST_DEGREE);
  localparam factors_t STEP_FACTOR = power_factors(WORD_SYMBOLS);

  gf_t [  RS_T:0] lambda_term_q;
  gf_t [RS_T-1:0] omega_term_q;

  // TERM REGISTERS
  // Term i holds the coefficient times alpha^(-i e) for the first position
  // of the word, so position j of the word only adds alpha^(i j).
  always_ff @(posedge clk) begin
    if (load) begin
      for (int i = 0; i <= RS_T; i++) begin
        lambda_term_q[i] <= gf_mul(lambda[i], LOAD_FACTOR[i]);
      end
      for (int i = 0; i < RS_T; i++) begin
        omega_term_q[i] <= gf_mul(omega[i], LOAD_FACTOR[i]);
      end
    end else if (step) begin
      for (int i = 0; i <= RS_T; i++) begin
        lambda_term_q[i] <= gf_mul(lambda_term_q[i], STEP_FACTOR[i]);
      end
      for (int i = 0; i < RS_T; i++) begin
        omega_term_q[i] <= gf_mul(omega_term_q[i], STEP_FACTOR[i]);
      end
    end
  end

  // POSITION SUMS
  for (genvar j = 0; j < WORD_SYMBOLS; j++) begin : g_position
    localparam factors_t POSITION_FACTOR = power_factors(j);

    gf_t even_sum;
    gf_t odd_sum;
    gf_t omega_sum;

    always_comb begin
      even_sum = '0;
      for (int i = 0; i <= RS_T; i += 2) begin
        even_sum = even_sum ^ gf_mul(lambda_term_q[i], POSITION_FACTOR[i]);
      end
      odd_sum = '0;
      for (int i = 1; i <= RS_T; i += 2) begin
        odd_sum = odd_sum ^ gf_mul(lambda_term_q[i], POSITION_FACTOR[i]);
      end
      omega_sum = '0;
      for (int i = 0; i < RS_T; i++) begin
        omega_sum = omega_sum ^ gf_mul(omega_term_q[i], POSITION_FACTOR[i]);
      end
    end

    always_ff @(posedge clk) begin
      root[j] <= (even_sum ^ odd_sum) == '0;
      odd_value[j] <= odd_sum;
      omega_value[j] <= omega_sum;
    end
  end

endmodule
