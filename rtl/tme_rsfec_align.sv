// Gearbox from equalizer words to 32-symbol words aligned to codewords.
module tme_rsfec_align
  import tme_rsfec_pkg::*;
#(
    parameter int P = 100
) (
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input logic [2*P-1:0] in_bits,

    tme_rsfec_lock_if.align  lock,
    tme_rsfec_word_if.source word,

    output logic slip
);

  localparam int IN_W = 2 * P;
  localparam int HOLD_W = WORD_W - 1;  // a full word always leaves at once
  localparam int JOIN_W = HOLD_W + IN_W;
  localparam int FILL_W = $clog2(JOIN_W + 1);
  localparam int SKIP_W = OFFSET_W;
  localparam int DISTANCE_W = OFFSET_W + 1;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(CW_BITS - 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  logic        [    HOLD_W-1:0] hold_q;  // bit 0 is the oldest
  logic        [    FILL_W-1:0] fill_q;
  logic        [    SKIP_W-1:0] skip_q;  // bits still to drop before the next codeword
  logic        [   INDEX_W-1:0] index_q;  // index of the next word
  logic        [  OFFSET_W-1:0] offset_q;  // offset of the codeword being assembled
  logic                         boundary_q;  // word 16 is on the word interface

  logic        [    JOIN_W-1:0] joined;
  logic        [    FILL_W-1:0] available;
  logic        [    SKIP_W-1:0] drop;
  logic        [    SKIP_W-1:0] skip;
  logic                         drop_all;
  logic        [    JOIN_W-1:0] kept_bits;
  logic        [    FILL_W-1:0] kept;
  logic                         emit;
  logic        [  OFFSET_W-1:0] next_offset;

  logic signed [DISTANCE_W-1:0] distance;
  logic        [  OFFSET_W-1:0] wrapped;

  // NEW BITS ABOVE THE HELD ONES
  assign joined = JOIN_W'(hold_q) | (in_valid ? (JOIN_W'(in_bits) << fill_q) : '0);
  assign available = fill_q + (in_valid ? FILL_W'(IN_W) : '0);

  // DROP BEFORE THE NEXT CODEWORD
  // The drop is taken from the lock state in the cycle that shows word 16,
  // and it applies at once to the bits held and arriving in that cycle,
  // because word 0 of the next codeword can complete in the same cycle.
  assign distance = DISTANCE_W'(lock.target) - DISTANCE_W'(offset_q);
  assign wrapped = OFFSET_W'(distance) + OFFSET_W'(CW_BITS);
  always_comb begin
    if (lock.state == LOCK_HUNT) begin
      drop = SKIP_W'(1);
      next_offset = (offset_q == LAST_OFFSET) ? '0 : offset_q + 1'b1;
    end else begin
      drop = (distance < 0) ? wrapped : SKIP_W'(distance);
      next_offset = lock.target;
    end
  end

  assign skip = boundary_q ? drop : skip_q;
  assign drop_all = skip >= SKIP_W'(available);

  // REMAINING BITS
  // Past the drop_all test the skip is below the bits available, so its low
  // bits are the whole shift.
  assign kept_bits = joined >> skip[FILL_W-1:0];
  assign kept = available - skip[FILL_W-1:0];
  assign emit = !drop_all && kept >= FILL_W'(WORD_W);

  // HELD BITS
  // Bits above the fill must stay zero, because the next word is ORed in
  // above them, so the drops and the reset clear the whole register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
      fill_q <= '0;
      skip_q <= '0;
    end else if (drop_all) begin
      hold_q <= '0;
      fill_q <= '0;
      skip_q <= skip - SKIP_W'(available);
    end else if (emit) begin
      hold_q <= HOLD_W'(kept_bits >> WORD_W);
      fill_q <= kept - FILL_W'(WORD_W);
      skip_q <= '0;
    end else begin
      hold_q <= HOLD_W'(kept_bits);
      fill_q <= kept;
      skip_q <= '0;
    end
  end

  // WORD INDEX AND OFFSET
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      offset_q <= '0;
      boundary_q <= 1'b0;
    end else begin
      if (emit) begin
        index_q <= (index_q == LAST_INDEX) ? '0 : index_q + 1'b1;
      end
      if (boundary_q) begin
        offset_q <= next_offset;
      end
      boundary_q <= emit && index_q == LAST_INDEX;
    end
  end

  // WORD OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word.valid <= 1'b0;
    end else begin
      word.valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      word.index  <= index_q;
      word.data   <= kept_bits[WORD_W-1:0];
      word.offset <= boundary_q ? next_offset : offset_q;
    end
  end

  assign slip = rst_n && boundary_q && drop != '0;

endmodule
