// Syndrome timing, offsets and the zero-codeword count against the word stream.
module tme_rsfec_syndrome_checker
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                word_valid,
    input logic [ INDEX_W-1:0] word_index,
    input logic [  WORD_W-1:0] word_data,
    input logic [OFFSET_W-1:0] word_offset,

    input logic                synd_valid,
    input logic                synd_zero,
    input logic [OFFSET_W-1:0] synd_offset
);

  localparam int DELAY = AT_SYNDROME;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  // The flag starts from its declaration so that a random start state
  // cannot arm the checks before the first reset.
  // verilator lint_off PROCASSINIT
  logic                             started_q = 1'b0;  // a reset has been seen and released
  // verilator lint_on PROCASSINIT

  logic [  DELAY-1:0]               last_m;  // word 16 shown 1 to DELAY cycles ago
  logic [  DELAY-1:0]               zero_m;
  logic [  DELAY-1:0][OFFSET_W-1:0] offset_m;
  logic [INDEX_W-1:0]               index_m;  // index of the next word
  int                               nonzero_m;  // nonzero symbols so far in the codeword
  int                               word_nonzero;
  int                               codeword_nonzero;
  logic                             last;

  // NONZERO SYMBOLS
  always_comb begin
    word_nonzero = 0;
    for (int symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      if (word_data[symbol*SYM_W+:SYM_W] != '0) begin
        word_nonzero = word_nonzero + 1;
      end
    end
  end
  assign codeword_nonzero = ((word_index == '0) ? 0 : nonzero_m) + word_nonzero;
  assign last = word_valid && word_index == LAST_INDEX;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b1;
      last_m <= '0;
      index_m <= '0;
      nonzero_m <= 0;
    end else begin
      last_m   <= {last_m[DELAY-2:0], last};
      zero_m   <= {zero_m[DELAY-2:0], codeword_nonzero <= RS_T};
      offset_m <= {offset_m[DELAY-2:0], word_offset};
      if (word_valid) begin
        index_m   <= (index_m == LAST_INDEX) ? '0 : index_m + 1'b1;
        nonzero_m <= codeword_nonzero;
      end
    end
  end

  // WORDS IN ORDER
  a_word_sequence :
  assert property (@(posedge clk) started_q && rst_n && word_valid |-> word_index == index_m)
  else $error("word %0d arrived, word %0d expected", word_index, index_m);

  // ONE RESULT PER CODEWORD, NO BUBBLE
  // Every codeword gives its syndromes exactly DELAY cycles after word 16,
  // also when the next codeword follows with no gap.
  a_valid_timing :
  assert property (@(posedge clk) started_q && rst_n |-> synd_valid == last_m[DELAY-1])
  else
    $error(
        "syndromes valid %0d, word 16 shown %0d cycles before: %0d",
        synd_valid,
        DELAY,
        last_m[DELAY-1]
    );

  a_offset :
  assert property (@(posedge clk) started_q && rst_n && synd_valid |->
      synd_offset == offset_m[DELAY-1])
  else $error("syndrome offset %0d, word 16 had %0d", synd_offset, offset_m[DELAY-1]);

  a_zero :
  assert property (@(posedge clk) started_q && rst_n && synd_valid |-> synd_zero == zero_m[DELAY-1])
  else $error("zero flag %0d against the nonzero-symbol count", synd_zero);

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !synd_valid)
  else $error("syndromes valid after a reset cycle");

endmodule

bind tme_rsfec_syndrome tme_rsfec_syndrome_checker u_syndrome_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .word_valid (word.valid),
    .word_index (word.index),
    .word_data  (word.data),
    .word_offset(word.offset),
    .synd_valid (synd.valid),
    .synd_zero  (synd.zero),
    .synd_offset(synd.offset)
);
