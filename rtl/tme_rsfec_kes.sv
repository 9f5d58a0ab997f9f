// Key-equation solver with two alternating solvers and a shared evaluator stage.
module tme_rsfec_kes
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tme_rsfec_synd_if.sink  synd,
    tme_rsfec_key_if.source key
);

  localparam int SOLVERS = 2;

  logic                                         next_solver_q;
  logic [ SOLVERS-1:0]                          start;
  // verilator lint_off UNUSEDSIGNAL
  logic [ SOLVERS-1:0]                          busy;  // read by the bound checker only
  // verilator lint_on UNUSEDSIGNAL
  logic [ SOLVERS-1:0]                          done;
  logic [ SOLVERS-1:0][      RS_T:0][SYM_W-1:0] lambda;
  logic [ SOLVERS-1:0][    RS_T-1:0][SYM_W-1:0] low_syndrome;
  logic [ SOLVERS-1:0][LENGTH_W-1:0]            length;
  logic [ SOLVERS-1:0]                          synd_zero;
  logic [ SOLVERS-1:0][OFFSET_W-1:0]            offset_q;
  logic [ SOLVERS-1:0]                          zero_q;
  logic                                         finished;
  logic                                         finished_solver;

  logic                                         pick_valid_q;
  logic                                         pick_solver_q;
  gf_t  [      RS_T:0]                          pick_lambda_q;
  gf_t  [    RS_T-1:0]                          pick_syndrome_q;
  logic [LENGTH_W-1:0]                          pick_length_q;
  logic                                         pick_synd_zero_q;
  logic                                         pick_zero_q;
  logic [OFFSET_W-1:0]                          pick_offset_q;

  gf_t  [    RS_T-1:0]                          omega;

  logic                                         key_valid_q;
  logic                                         key_solver_q;
  gf_t  [      RS_T:0]                          key_lambda_q;
  gf_t  [    RS_T-1:0]                          key_omega_q;
  logic [LENGTH_W-1:0]                          key_length_q;
  logic                                         key_synd_zero_q;
  logic                                         key_zero_q;
  logic [OFFSET_W-1:0]                          key_offset_q;

  // SOLVER SELECT
  assign start[0] = synd.valid && !next_solver_q;
  assign start[1] = synd.valid && next_solver_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_solver_q <= 1'b0;
    end else if (synd.valid) begin
      next_solver_q <= !next_solver_q;
    end
  end

  // SOLVERS
  for (genvar s = 0; s < SOLVERS; s++) begin : g_solver
    tme_rsfec_kes_solver u_solver (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (start[s]),
        .syndrome    (synd.syndrome),
        .busy        (busy[s]),
        .done        (done[s]),
        .lambda      (lambda[s]),
        .low_syndrome(low_syndrome[s]),
        .length      (length[s]),
        .synd_zero   (synd_zero[s])
    );

    always_ff @(posedge clk) begin
      if (start[s]) begin
        offset_q[s] <= synd.offset;
        zero_q[s]   <= synd.zero;
      end
    end
  end

  // PICK THE FINISHED SOLVER
  // Alternate codewords are at least 17 cycles apart, so the solvers never
  // finish in the same cycle and one evaluator stage serves both.
  assign finished = |done;
  assign finished_solver = done[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= finished;
    end
  end

  always_ff @(posedge clk) begin
    if (finished) begin
      pick_solver_q <= finished_solver;
      pick_lambda_q <= lambda[finished_solver];
      pick_syndrome_q <= low_syndrome[finished_solver];
      pick_length_q <= length[finished_solver];
      pick_synd_zero_q <= synd_zero[finished_solver];
      pick_zero_q <= zero_q[finished_solver];
      pick_offset_q <= offset_q[finished_solver];
    end
  end

  // EVALUATOR
  // The solver's own evaluator is not S(x) lambda(x) mod x^30, so omega is
  // formed again from lambda and S_0 to S_14 in one level of multipliers.
  for (genvar i = 0; i < RS_T; i++) begin : g_omega
    always_comb begin
      omega[i] = '0;
      for (int j = 0; j <= i; j++) begin
        omega[i] = omega[i] ^ gf_mul(pick_lambda_q[j], pick_syndrome_q[i-j]);
      end
    end
  end

  // KEY REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      key_solver_q <= pick_solver_q;
      key_lambda_q <= pick_lambda_q;
      key_omega_q <= omega;
      key_length_q <= pick_length_q;
      key_synd_zero_q <= pick_synd_zero_q;
      key_zero_q <= pick_zero_q;
      key_offset_q <= pick_offset_q;
    end
  end

  assign key.valid = key_valid_q;
  assign key.solver = key_solver_q;
  assign key.lambda = key_lambda_q;
  assign key.omega = key_omega_q;
  assign key.length = key_length_q;
  assign key.synd_zero = key_synd_zero_q;
  assign key.zero = key_zero_q;
  assign key.offset = key_offset_q;

endmodule
