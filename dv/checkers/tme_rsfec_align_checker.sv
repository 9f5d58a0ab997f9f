// Bit accounting, word order and codeword offsets of the gearbox against a drop model.
module tme_rsfec_align_checker
  import tme_rsfec_pkg::*;
#(
    parameter  int P      = 100,
    localparam int FILL_W = $clog2(WORD_W + 2 * P)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,

    input lock_state_t                lock_state,
    input logic        [OFFSET_W-1:0] lock_target,

    input logic                word_valid,
    input logic [ INDEX_W-1:0] word_index,
    input logic [OFFSET_W-1:0] word_offset,
    input logic                slip,

    input logic [  FILL_W-1:0] fill,
    input logic [OFFSET_W-1:0] skip
);

  localparam int WIDE_W = 64;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  // The flag starts from its declaration so that a random start state
  // cannot arm the checks before the first reset.
  // verilator lint_off PROCASSINIT
  logic                started_q = 1'b0;  // a reset has been seen and released
  // verilator lint_on PROCASSINIT

  logic [  WIDE_W-1:0] in_bits_m;  // bits taken since the reset
  logic [  WIDE_W-1:0] out_bits_m;  // bits of the words shown before this cycle
  logic [  WIDE_W-1:0] dropped_m;  // drops asked for since the reset
  logic [ INDEX_W-1:0] index_m;  // index of the next word
  logic [OFFSET_W-1:0] offset_m;  // offset of the codeword being assembled
  logic [OFFSET_W-1:0] word0_offset_m;

  logic                boundary;
  int                  drop_m;
  logic [  WIDE_W-1:0] out_bits_now;

  // DROP MODEL
  assign boundary = word_valid && word_index == LAST_INDEX;
  always_comb begin
    if (lock_state == LOCK_HUNT) begin
      drop_m = 1;
    end else begin
      drop_m = (int'(lock_target) + CW_BITS - int'(offset_m)) % CW_BITS;
    end
  end
  assign out_bits_now = out_bits_m + (word_valid ? WIDE_W'(WORD_W) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b1;
      in_bits_m <= '0;
      out_bits_m <= '0;
      dropped_m <= '0;
      index_m <= '0;
      offset_m <= '0;
      word0_offset_m <= '0;
    end else begin
      if (in_valid) begin
        in_bits_m <= in_bits_m + WIDE_W'(2 * P);
      end
      out_bits_m <= out_bits_now;
      if (word_valid) begin
        index_m <= (index_m == LAST_INDEX) ? '0 : index_m + 1'b1;
        if (word_index == '0) begin
          word0_offset_m <= word_offset;
        end
      end
      if (boundary) begin
        dropped_m <= dropped_m + WIDE_W'(drop_m);
        offset_m  <= OFFSET_W'((int'(offset_m) + drop_m) % CW_BITS);
      end
    end
  end

  // NO BIT LOST OR DUPLICATED
  // Bits taken equal the drops already made, the bits of the words shown and
  // the bits held, where the drops made are those asked for less the skip
  // still pending.
  a_bits_conserved :
  assert property (@(posedge clk) started_q && rst_n |->
      in_bits_m == dropped_m - WIDE_W'(skip) + out_bits_now + WIDE_W'(fill))
  else
    $error(
        "%0d bits in, %0d dropped with %0d pending, %0d out, %0d held",
        in_bits_m,
        dropped_m,
        skip,
        out_bits_now,
        fill
    );

  a_hold_below_word :
  assert property (@(posedge clk) started_q && rst_n |-> fill < FILL_W'(WORD_W))
  else $error("%0d bits held, a full word was not sent", fill);

  // WORD ORDER
  a_index_sequence :
  assert property (@(posedge clk) started_q && rst_n && word_valid |-> word_index == index_m)
  else $error("word index %0d, expected %0d", word_index, index_m);

  // OFFSETS
  a_offset_model :
  assert property (@(posedge clk) started_q && rst_n && word_valid && word_index == '0 |->
      word_offset == offset_m)
  else $error("codeword offset %0d, the drop model gives %0d", word_offset, offset_m);

  a_offset_position :
  assert property (@(posedge clk) started_q && rst_n && word_valid && word_index == '0 |->
      WIDE_W'(word_offset) == (out_bits_m + dropped_m) % WIDE_W'(CW_BITS))
  else
    $error("codeword offset %0d against stream position %0d", word_offset, out_bits_m + dropped_m);

  a_offset_constant :
  assert property (@(posedge clk) started_q && rst_n && word_valid && word_index != '0 |->
      word_offset == word0_offset_m)
  else $error("offset %0d in word %0d, word 0 had %0d", word_offset, word_index, word0_offset_m);

  // DROPS BETWEEN CODEWORDS
  a_skip_between_codewords :
  assert property (@(posedge clk) started_q && rst_n && skip != '0 |-> index_m == '0 && !word_valid)
  else $error("bits dropped inside a codeword");

  a_slip :
  assert property (@(posedge clk) started_q && rst_n |-> slip == (boundary && drop_m != 0))
  else $error("slip %0d, word 16 shown %0d with a drop of %0d", slip, boundary, drop_m);

  a_no_slip_in_reset :
  assert property (@(posedge clk) !rst_n |-> !slip)
  else $error("slip while rst_n is low");

endmodule

bind tme_rsfec_align tme_rsfec_align_checker #(
    .P(P)
) u_align_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .lock_state (lock.state),
    .lock_target(lock.target),
    .word_valid (word.valid),
    .word_index (word.index),
    .word_offset(word.offset),
    .slip       (slip),
    .fill       (fill_q),
    .skip       (skip_q)
);
