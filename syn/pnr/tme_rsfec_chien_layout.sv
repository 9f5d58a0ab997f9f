// Flat-port shell of tme_rsfec_chien for layout of the unit alone.
module tme_rsfec_chien_layout (
    input logic clk,
    input logic rst_n,

    input logic                                                         key_valid,
    input logic [      tme_rsfec_pkg::RS_T:0][tme_rsfec_pkg::SYM_W-1:0] key_lambda,
    input logic [    tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::SYM_W-1:0] key_omega,
    input logic [tme_rsfec_pkg::LENGTH_W-1:0]                           key_length,
    input logic                                                         key_synd_zero,
    input logic                                                         key_zero,
    input logic [tme_rsfec_pkg::OFFSET_W-1:0]                           key_offset,
    input logic                                                         key_solver,

    output logic result_valid,
    output logic result_correctable,
    output logic [tme_rsfec_pkg::ERRORS_W-1:0] result_errors,
    output logic [tme_rsfec_pkg::BIT_ERRORS_W-1:0] result_bit_errors,
    output logic result_zero,
    output logic [tme_rsfec_pkg::OFFSET_W-1:0] result_offset,
    output logic result_list_select,
    output logic [tme_rsfec_pkg::RS_T-1:0] result_list_valid,
    output logic [tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::POSITION_W-1:0] result_list_position,
    output logic [tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::SYM_W-1:0] result_list_value
);

  tme_rsfec_key_if key ();
  tme_rsfec_result_if result ();

  // INPUTS
  assign key.valid     = key_valid;
  assign key.lambda    = key_lambda;
  assign key.omega     = key_omega;
  assign key.length    = key_length;
  assign key.synd_zero = key_synd_zero;
  assign key.zero      = key_zero;
  assign key.offset    = key_offset;
  assign key.solver    = key_solver;

  tme_rsfec_chien u_chien (
      .clk   (clk),
      .rst_n (rst_n),
      .key   (key),
      .result(result)
  );

  assign result_valid         = result.valid;
  assign result_correctable   = result.correctable;
  assign result_errors        = result.errors;
  assign result_bit_errors    = result.bit_errors;
  assign result_zero          = result.zero;
  assign result_offset        = result.offset;
  assign result_list_select   = result.list_select;
  assign result_list_valid    = result.list_valid;
  assign result_list_position = result.list_position;
  assign result_list_value    = result.list_value;

endmodule
