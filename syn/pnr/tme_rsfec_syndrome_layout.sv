// Flat-port shell of tme_rsfec_syndrome for layout of the unit alone.
module tme_rsfec_syndrome_layout (
    input logic clk,
    input logic rst_n,

    input logic                               word_valid,
    input logic [ tme_rsfec_pkg::INDEX_W-1:0] word_index,
    input logic [  tme_rsfec_pkg::WORD_W-1:0] word_data,
    input logic [tme_rsfec_pkg::OFFSET_W-1:0] word_offset,

    output logic                                                          synd_valid,
    output logic [tme_rsfec_pkg::RS_PARITY-1:0][tme_rsfec_pkg::SYM_W-1:0] synd_syndrome,
    output logic                                                          synd_zero,
    output logic [ tme_rsfec_pkg::OFFSET_W-1:0]                           synd_offset
);

  tme_rsfec_word_if word ();
  tme_rsfec_synd_if synd ();

  // INPUTS
  assign word.valid  = word_valid;
  assign word.index  = word_index;
  assign word.data   = word_data;
  assign word.offset = word_offset;

  tme_rsfec_syndrome u_syndrome (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word),
      .synd (synd)
  );

  assign synd_valid    = synd.valid;
  assign synd_syndrome = synd.syndrome;
  assign synd_zero     = synd.zero;
  assign synd_offset   = synd.offset;

endmodule
