// Random stimulus for the gearbox, with the properties of its proof as concurrent assertions.
module tb_tme_rsfec_align_sva #(
    parameter int P = 8
);
  import tme_rsfec_pkg::*;

  localparam int IN_W = 2 * P;
  localparam int CYCLES = 200_000;
  localparam int WORD_GAP = WORD_W / IN_W;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [IN_W-1:0] in_bits = '0;
  logic slip;

  tme_rsfec_lock_if lock ();
  tme_rsfec_word_if word ();

  always #1 clk = ~clk;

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

  initial begin
    lock.state = LOCK_HUNT;
    lock.target = '0;
    lock.deliver = 1'b0;
    lock.lock = 1'b0;
    lock.lock_event = 1'b0;
    lock.lost_event = 1'b0;
    lock.status_offset = '0;
  end

  // STREAM MODEL
  // Every bit taken since the reset is kept until its codeword has been
  // presented. The next word is read from the stream in the cycle before it
  // is due.
  bit stream[$];
  longint start_m;  // stream position of the current codeword
  longint base_m;  // stream position of stream[0]
  longint arrived_m;  // bits taken before this cycle
  int index_m;
  int offset_m;
  int drop_m;
  logic present;
  logic boundary;
  logic [WORD_W-1:0] expected_q;

  always_comb begin
    present  = arrived_m >= start_m + WORD_W * (index_m + 1);
    boundary = present && index_m == CW_WORDS - 1;
    if (lock.state == LOCK_HUNT) begin
      drop_m = 1;
    end else begin
      drop_m = (int'(lock.target) - offset_m + CW_BITS) % CW_BITS;
    end
  end

  always @(posedge clk) begin
    longint start_next;
    int index_next;
    if (!rst_n) begin
      stream.delete();
      start_m <= 0;
      base_m <= 0;
      arrived_m <= 0;
      index_m <= 0;
      offset_m <= 0;
    end else begin
      start_next = start_m;
      index_next = index_m;
      if (in_valid) begin
        for (int b = 0; b < IN_W; b++) begin
          stream.push_back(in_bits[b]);
        end
      end
      if (present) begin
        index_next = boundary ? 0 : index_m + 1;
      end
      if (boundary) begin
        start_next = start_m + CW_BITS + drop_m;
        offset_m <= (offset_m + drop_m) % CW_BITS;
        while (base_m < start_m + CW_BITS) begin
          void'(stream.pop_front());
          base_m++;
        end
      end
      for (int b = 0; b < WORD_W; b++) begin
        longint position;
        position = start_next + WORD_W * index_next + b - base_m;
        expected_q[b] <= (position >= 0 && position < stream.size()) ? stream[position] : 1'bx;
      end
      start_m   <= start_next;
      index_m   <= index_next;
      arrived_m <= arrived_m + (in_valid ? IN_W : 0);
    end
  end

  // PROPERTIES
  a_word_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid == present)
  else $error("word valid %0d, the stream model gives %0d", word.valid, present);

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> word.index == INDEX_W'(index_m) && word.offset == OFFSET_W'(offset_m))
  else
    $error(
        "word %0d at offset %0d, expected %0d at %0d", word.index, word.offset, index_m, offset_m
    );

  a_word_bits :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid |-> word.data === expected_q)
  else $error("word %0d does not hold the stream bits of its place", word.index);

  a_word_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid |=> !word.valid [* WORD_GAP - 1])
  else $error("two words closer than %0d cycles", WORD_GAP);

  a_drop_between_codewords :
  assert property (@(posedge clk) disable iff (!rst_n) slip == (boundary && drop_m != 0))
  else $error("slip %0d at word %0d with a drop of %0d", slip, index_m, drop_m);

  // COUNTS
  // Cycles in which each property had work to do, so that a pass is not empty.
  int   words = 0;
  int   codewords = 0;
  int   drops_in_lock = 0;
  int   after_drop = 0;
  int   resets = 0;
  logic dropped_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && word.valid) begin
      words <= words + 1;
      if (word.index == LAST_INDEX) begin
        codewords <= codewords + 1;
      end
      if (word.index == '0 && dropped_q) begin
        after_drop <= after_drop + 1;
        dropped_q  <= 1'b0;
      end
    end
    if (rst_n && slip && lock.state != LOCK_HUNT) begin
      drops_in_lock <= drops_in_lock + 1;
      dropped_q <= 1'b1;
    end
  end

  // STIMULUS
  // The lock state walks through the hunt, a confirmation at a new target and
  // lock, and the input has gaps of random length.
  initial begin
    int cycle;
    int gap_percent;
    cycle = 0;
    gap_percent = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if ($urandom_range(0, 999) == 0) begin
        gap_percent = $urandom_range(0, 3) * 20;
      end
      in_valid = $urandom_range(0, 99) >= gap_percent;
      in_bits  = IN_W'({$urandom, $urandom});
      if ($urandom_range(0, 1999) == 0) begin
        lock.state = lock_state_t'($urandom_range(0, 2));
        if ($urandom_range(0, 1) == 0) begin
          lock.target = OFFSET_W'($urandom_range(0, CW_BITS - 1));
        end
      end
      if ($urandom_range(0, 49_999) == 0) begin
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display(
        "tb_tme_rsfec_align_sva: %0d cycles at P = %0d, %0d words, %0d codewords, %0d drops in lock, %0d codewords after a drop, %0d resets",
        cycle, P, words, codewords, drops_in_lock, after_drop, resets);
    if (codewords == 0 || drops_in_lock == 0 || after_drop == 0 || resets == 0) begin
      $error("tb_tme_rsfec_align_sva: a property had nothing to check");
    end
    $finish;
  end

endmodule
