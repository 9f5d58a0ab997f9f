// Flat-port shell of tme_rsfec_kes for layout of the unit alone.
module tme_rsfec_kes_layout (
    input logic clk,
    input logic rst_n,

    input logic                                                          synd_valid,
    input logic [tme_rsfec_pkg::RS_PARITY-1:0][tme_rsfec_pkg::SYM_W-1:0] synd_syndrome,
    input logic                                                          synd_zero,
    input logic [ tme_rsfec_pkg::OFFSET_W-1:0]                           synd_offset,

    output logic                                                         key_valid,
    output logic [      tme_rsfec_pkg::RS_T:0][tme_rsfec_pkg::SYM_W-1:0] key_lambda,
    output logic [    tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::SYM_W-1:0] key_omega,
    output logic [tme_rsfec_pkg::LENGTH_W-1:0]                           key_length,
    output logic                                                         key_synd_zero,
    output logic                                                         key_zero,
    output logic [tme_rsfec_pkg::OFFSET_W-1:0]                           key_offset,
    output logic                                                         key_solver
);

  tme_rsfec_synd_if synd ();
  tme_rsfec_key_if key ();

  // INPUTS
  assign synd.valid    = synd_valid;
  assign synd.syndrome = synd_syndrome;
  assign synd.zero     = synd_zero;
  assign synd.offset   = synd_offset;

  tme_rsfec_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .synd (synd),
      .key  (key)
  );

  assign key_valid     = key.valid;
  assign key_lambda    = key.lambda;
  assign key_omega     = key.omega;
  assign key_length    = key.length;
  assign key_synd_zero = key.synd_zero;
  assign key_zero      = key.zero;
  assign key_offset    = key.offset;
  assign key_solver    = key.solver;

endmodule
