// Proof harness for bit accounting, word order and codeword offsets of the gearbox.
module tme_rsfec_align_formal
  import tme_rsfec_pkg::*;
#(
    parameter int P = 8,
    parameter bit CODEWORD_COVERS = 1  // off where a codeword is too long for a cover run
) (
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input logic [2*P-1:0] in_bits,

    input logic [         1:0] lock_state,
    input logic [OFFSET_W-1:0] lock_target,

    input logic                   pick,
    input logic [$clog2(2*P)-1:0] pick_lane
);

  localparam int IN_W = 2 * P;
  localparam int REL_W = 16;
  localparam int FILL_W = $clog2(WORD_W - 1 + IN_W + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);
  // A word leaves at most 2P - 1 bits behind, so the next one needs this many cycles.
  localparam int WORD_GAP = WORD_W / IN_W;
  localparam int GAP_W = $clog2(WORD_GAP + 1);
  localparam logic signed [REL_W-1:0] WORD_BITS = REL_W'(WORD_W);
  localparam logic signed [REL_W-1:0] CODEWORD_BITS = REL_W'(CW_BITS);

  // UNIT UNDER PROOF
  tme_rsfec_lock_if lock ();
  tme_rsfec_word_if word ();
  logic slip;

  assign lock.state = lock_state_t'(lock_state);
  assign lock.target = lock_target;
  assign lock.deliver = 1'b0;
  assign lock.lock = 1'b0;
  assign lock.lock_event = 1'b0;
  assign lock.lost_event = 1'b0;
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

  // START FROM RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // LOCK INPUTS IN RANGE
  // The lock unit may change its state and target in any cycle.
  always_comb begin
    assume (lock_state <= 2'd2);
    assume (lock_target < OFFSET_W'(CW_BITS));
  end

  // STREAM MODEL
  // Positions are counted from the first bit of the codeword being assembled,
  // so the model stays bounded. A codeword is presented word by word, each in
  // the cycle after its last bit arrives, and the drop is fixed in the cycle
  // that presents word 16.
  logic signed [   REL_W-1:0] ahead_q;  // bits arrived before this cycle
  logic        [ INDEX_W-1:0] index_m_q;  // next word to be presented
  logic        [OFFSET_W-1:0] offset_m_q;
  logic                       present;
  logic                       boundary;
  logic        [OFFSET_W-1:0] drop_m;
  logic signed [   REL_W-1:0] advance;

  assign present  = ahead_q >= WORD_BITS * (signed'(REL_W'(index_m_q)) + 1);
  assign boundary = present && index_m_q == LAST_INDEX;

  always_comb begin
    if (lock_state == LOCK_HUNT) begin
      drop_m = 1;
    end else if (lock_target >= offset_m_q) begin
      drop_m = lock_target - offset_m_q;
    end else begin
      drop_m = lock_target + OFFSET_W'(CW_BITS) - offset_m_q;
    end
    advance = boundary ? CODEWORD_BITS + signed'(REL_W'(drop_m)) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q <= '0;
      index_m_q <= '0;
      offset_m_q <= '0;
    end else begin
      ahead_q <= ahead_q + (in_valid ? signed'(REL_W'(IN_W)) : '0) - advance;
      if (present) begin
        index_m_q <= boundary ? '0 : index_m_q + 1'b1;
      end
      if (boundary) begin
        offset_m_q <= (REL_W'(offset_m_q) + REL_W'(drop_m) >= REL_W'(CW_BITS)) ?
            offset_m_q + drop_m - OFFSET_W'(CW_BITS) : offset_m_q + drop_m;
      end
    end
  end

  // WATCHED BIT
  // One input bit, chosen freely, is followed to its place in its codeword.
  // It is let go once the codeword start passes it, which happens after its
  // word was presented or when it was dropped.
  logic                    watch_q;
  logic signed [REL_W-1:0] watch_rel_q;  // from the start of the current codeword
  logic                    watch_value_q;
  logic                    take;
  logic signed [REL_W-1:0] rel_now;
  logic signed [REL_W-1:0] rel_next;

  assign take = !watch_q && pick && in_valid && pick_lane < IN_W;
  assign rel_now = take ? ahead_q + signed'(REL_W'(pick_lane)) : watch_rel_q;
  assign rel_next = rel_now - advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else begin
      watch_q <= (watch_q || take) && rel_next >= 0;
    end
    watch_rel_q <= rel_next;
    if (take) begin
      watch_value_q <= in_bits[pick_lane];
    end
  end

  // WORD SPACING
  logic [GAP_W-1:0] since_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n || word.valid) begin
      since_word_q <= '0;
    end else if (since_word_q != GAP_W'(WORD_GAP)) begin
      since_word_q <= since_word_q + 1'b1;
    end
  end

  // PROPERTIES
  logic                      checked;
  logic signed [  REL_W-1:0] word_base;
  logic signed [  REL_W-1:0] word_bit;
  logic signed [  REL_W-1:0] hold_base;
  logic signed [  REL_W-1:0] hold_bit;
  logic        [INDEX_W-1:0] index_after;

  assign checked = started && rst_n;
  assign word_base = WORD_BITS * signed'(REL_W'(index_m_q));
  assign word_bit = watch_rel_q - word_base;
  assign hold_base = ahead_q - signed'(REL_W'(u_align.fill_q));
  assign hold_bit = watch_rel_q - hold_base;
  assign index_after = !word.valid ? index_m_q : (index_m_q == LAST_INDEX) ? '0 : index_m_q + 1'b1;

  always_comb begin
    if (checked) begin
      // words in order, each in the cycle after its last bit
      assert (word.valid == present);
      if (word.valid) begin
        assert (word.index == index_m_q);
        assert (word.offset == offset_m_q);
        assert (since_word_q >= GAP_W'(WORD_GAP - 1));
      end

      // the watched bit leaves in its own word and place
      if (word.valid && watch_q && word_bit >= 0 && word_bit < WORD_BITS) begin
        assert (word.data[word_bit[$clog2(WORD_W)-1:0]] == watch_value_q);
      end

      // drops only between codewords
      assert (slip == (boundary && drop_m != '0));

      // model in range
      assert (index_m_q <= LAST_INDEX);
      assert (offset_m_q < OFFSET_W'(CW_BITS));
      assert (since_word_q <= GAP_W'(WORD_GAP));

      // bit accounting
      if (u_align.skip_q != '0) begin
        assert (u_align.fill_q == '0);
        assert (!u_align.boundary_q && u_align.index_q == '0);
        assert (ahead_q == -signed'(REL_W'(u_align.skip_q)));
      end else begin
        assert (signed'(REL_W'(u_align.fill_q)) == ahead_q - WORD_BITS
            * signed'(REL_W'(u_align.boundary_q ? INDEX_W'(CW_WORDS) : u_align.index_q)));
      end
      assert (u_align.fill_q < FILL_W'(WORD_W));
      assert ((u_align.hold_q >> u_align.fill_q) == '0);
      assert (u_align.index_q == index_after);
      assert (u_align.boundary_q == boundary);
      assert (u_align.offset_q == offset_m_q);
      if (watch_q) begin
        assert (watch_rel_q < ahead_q);
      end
      if (word.valid) begin
        assert (u_align.fill_q < FILL_W'(IN_W));
      end else if (since_word_q != GAP_W'(WORD_GAP)) begin
        assert (u_align.fill_q < FILL_W'(IN_W) * (FILL_W'(since_word_q) + 2'd2));
      end
      if (watch_q && u_align.skip_q == '0 && hold_bit >= 0
          && hold_bit < signed'(REL_W'(u_align.fill_q))) begin
        assert (u_align.hold_q[hold_bit[$clog2(WORD_W)-1:0]] == watch_value_q);
      end
    end
  end

  // REACHABILITY
  // The watched bit leaves in a word, a drop of more than one bit happens in
  // lock, and word 0 of the codeword after such a drop holds the watched bit.
  logic watch_checked;

  assign watch_checked = word.valid && watch_q && word_bit >= 0 && word_bit < WORD_BITS;

  always_comb begin
    if (checked) begin
      cover (watch_checked && index_m_q == 1);
    end
  end

  if (CODEWORD_COVERS) begin : g_codeword_covers
    always_comb begin
      if (checked) begin
        cover (boundary && drop_m > 1 && lock_state == LOCK_LOCKED);
        cover (watch_checked && index_m_q == 0 && offset_m_q > 1);
      end
    end
  end

endmodule
