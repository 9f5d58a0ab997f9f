// Flat-port shell of tme_rsfec_align for layout of the unit alone.
module tme_rsfec_align_layout #(
    parameter int P = 8
) (
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input logic [2*P-1:0] in_bits,

    input tme_rsfec_pkg::lock_state_t                               lock_state,
    input logic                       [tme_rsfec_pkg::OFFSET_W-1:0] lock_target,

    output logic                               word_valid,
    output logic [ tme_rsfec_pkg::INDEX_W-1:0] word_index,
    output logic [  tme_rsfec_pkg::WORD_W-1:0] word_data,
    output logic [tme_rsfec_pkg::OFFSET_W-1:0] word_offset,
    output logic                               slip
);

  tme_rsfec_lock_if lock ();
  tme_rsfec_word_if word ();

  // LOCK STATE
  // Fields that the unit does not read are tied off.
  assign lock.state         = lock_state;
  assign lock.target        = lock_target;
  assign lock.deliver       = 1'b0;
  assign lock.lock          = 1'b0;
  assign lock.lock_event    = 1'b0;
  assign lock.lost_event    = 1'b0;
  assign lock.status_offset = '0;

  tme_rsfec_align #(
      .P(P)
  ) u_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_bits (in_bits),
      .lock    (lock),
      .word    (word),
      .slip    (slip)
  );

  assign word_valid  = word.valid;
  assign word_index  = word.index;
  assign word_data   = word.data;
  assign word_offset = word.offset;

endmodule
