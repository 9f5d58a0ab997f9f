// Timing, order and solver use of the key-equation solver against a delay-line model.
module tme_rsfec_kes_checker
  import tme_rsfec_pkg::*;
#(
    parameter int SOLVERS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                synd_valid,
    input logic                synd_zero,
    input logic [OFFSET_W-1:0] synd_offset,

    input logic                           key_valid,
    input logic [      RS_T:0][SYM_W-1:0] key_lambda,
    input logic [    RS_T-1:0][SYM_W-1:0] key_omega,
    input logic [LENGTH_W-1:0]            key_length,
    input logic                           key_synd_zero,
    input logic                           key_zero,
    input logic [OFFSET_W-1:0]            key_offset,
    input logic                           key_solver,

    input logic [SOLVERS-1:0] start,
    input logic [SOLVERS-1:0] busy,
    input logic [SOLVERS-1:0] done
);

  localparam int DELAY = AT_KEY - AT_SYNDROME;

  logic                             started_q = 1'b0;  // a reset has been seen
  logic                             solver_m;  // solver of the next codeword
  logic [    DELAY:1]               flight_valid_m;
  logic [    DELAY:1]               flight_solver_m;
  logic [    DELAY:1]               flight_zero_m;
  logic [    DELAY:1][OFFSET_W-1:0] flight_offset_m;

  logic                             accepted;
  logic [SOLVERS-1:0]               start_m;

  // DELAY-LINE MODEL
  // Every accepted codeword walks down the line, and a reset empties it.
  assign accepted = rst_n && synd_valid;
  assign start_m  = accepted ? (SOLVERS'(1) << solver_m) : '0;

  always_ff @(posedge clk) begin
    started_q <= started_q | ~rst_n;
    if (!rst_n) begin
      solver_m <= 1'b0;
      flight_valid_m <= '0;
    end else begin
      if (accepted) begin
        solver_m <= !solver_m;
      end
      flight_valid_m <= {flight_valid_m[DELAY-1:1], accepted};
    end
    flight_solver_m <= {flight_solver_m[DELAY-1:1], solver_m};
    flight_zero_m   <= {flight_zero_m[DELAY-1:1], synd_zero};
    flight_offset_m <= {flight_offset_m[DELAY-1:1], synd_offset};
  end

  // KNOWN VALUES
  a_valid_known :
  assert property (@(posedge clk) started_q |-> !$isunknown(key_valid))
  else $error("key valid is unknown after reset");

  a_fields_known :
  assert property (@(posedge clk) started_q && rst_n && key_valid |-> !$isunknown(
      {key_lambda, key_omega, key_length, key_synd_zero, key_zero, key_offset, key_solver}
  ))
  else $error("key fields are unknown with valid");

  // TIMING
  a_key_after_synd :
  assert property (@(posedge clk) started_q && synd_valid && rst_n ##1 rst_n [* DELAY] |-> key_valid)
  else $error("no key %0d cycles after the syndromes", DELAY);

  a_key_valid :
  assert property (@(posedge clk) started_q && rst_n |-> key_valid == flight_valid_m[DELAY])
  else
    $error(
        "key valid %0d, the delay line gives %0d",
        $sampled(
            key_valid
        ),
        $sampled(
            flight_valid_m[DELAY]
        )
    );

  // ORDER AND SOLVERS
  a_key_order :
  assert property (@(posedge clk) started_q && rst_n && key_valid |->
      key_offset == flight_offset_m[DELAY] && key_zero == flight_zero_m[DELAY])
  else
    $error(
        "key offset %0d zero %0d out of order, expected offset %0d zero %0d",
        $sampled(
            key_offset
        ),
        $sampled(
            key_zero
        ),
        $sampled(
            flight_offset_m[DELAY]
        ),
        $sampled(
            flight_zero_m[DELAY]
        )
    );

  a_key_solver :
  assert property (@(posedge clk) started_q && rst_n && key_valid |->
      key_solver == flight_solver_m[DELAY])
  else
    $error(
        "key from solver %0d, expected solver %0d",
        $sampled(
            key_solver
        ),
        $sampled(
            flight_solver_m[DELAY]
        )
    );

  a_start :
  assert property (@(posedge clk) started_q && rst_n |-> start == start_m)
  else $error("solver starts %b, expected %b", $sampled(start), $sampled(start_m));

  a_start_idle :
  assert property (@(posedge clk) started_q && rst_n |-> (start & (busy | done)) == '0)
  else
    $error(
        "a codeword started solver %b while it was busy %b or done %b",
        $sampled(
            start
        ),
        $sampled(
            busy
        ),
        $sampled(
            done
        )
    );

  a_done_alone :
  assert property (@(posedge clk) started_q |-> $onehot0(done))
  else $error("solvers %b finished in the same cycle", $sampled(done));

  // ALL-ZERO SYNDROMES
  a_synd_zero :
  assert property (@(posedge clk) started_q && rst_n && key_valid && key_synd_zero |->
      key_length == '0 && key_omega == '0)
  else $error("all-zero syndromes with length %0d", $sampled(key_length));

endmodule

bind tme_rsfec_kes tme_rsfec_kes_checker #(
    .SOLVERS(SOLVERS)
) u_kes_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .synd_valid   (synd.valid),
    .synd_zero    (synd.zero),
    .synd_offset  (synd.offset),
    .key_valid    (key.valid),
    .key_lambda   (key.lambda),
    .key_omega    (key.omega),
    .key_length   (key.length),
    .key_synd_zero(key.synd_zero),
    .key_zero     (key.zero),
    .key_offset   (key.offset),
    .key_solver   (key.solver),
    .start        (start),
    .busy         (busy),
    .done         (done)
);
