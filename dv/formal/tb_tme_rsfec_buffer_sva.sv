// Random stimulus for the correction unit, with the properties of its proof as concurrent assertions.
module tb_tme_rsfec_buffer_sva #(
    parameter int P = 8
);
  import tme_rsfec_pkg::*;

  localparam int IN_W = 2 * P;
  localparam int CYCLES = 300_000;
  localparam int DEPTH = buffer_depth(P);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_GAP = WORD_W / IN_W;
  localparam int MIDDLE_WORDS = CW_WORDS - 2;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tme_rsfec_cfg_if cfg ();
  tme_rsfec_word_if word ();
  tme_rsfec_result_if result ();
  tme_rsfec_lock_if lock ();
  tme_rsfec_status_if status ();

  logic                out_valid;
  logic [  WORD_W-1:0] out_data;
  logic                out_first;
  logic                out_last;
  logic [ERRORS_W-1:0] out_errors;
  logic                out_uncorrectable;

  always #1 clk = ~clk;

  tme_rsfec_correct #(
      .P(P)
  ) u_correct (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .word             (word),
      .result           (result),
      .lock             (lock),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .status           (status)
  );

  initial begin
    cfg.correct_en = 1'b1;
    cfg.restart = 1'b0;
    cfg.lock_good = '0;
    cfg.loss_bad = '0;
    cfg.snapshot = 1'b0;
    cfg.clear = 1'b0;
    cfg.window = '0;
    cfg.act_threshold = '0;
    cfg.deact_threshold = '0;
    word.valid = 1'b0;
    word.index = '0;
    word.data = '0;
    word.offset = '0;
    result.valid = 1'b0;
    result.correctable = 1'b0;
    result.errors = '0;
    result.bit_errors = '0;
    result.zero = 1'b0;
    result.offset = '0;
    result.list_select = 1'b0;
    result.list_valid = '0;
    result.list_position = '0;
    result.list_value = '0;
    lock.state = LOCK_LOCKED;
    lock.target = '0;
    lock.deliver = 1'b0;
    lock.lock = 1'b1;
    lock.lock_event = 1'b0;
    lock.lost_event = 1'b0;
    lock.status_offset = '0;
  end

  // SCHEDULE MODEL
  // Each codeword keeps its 17 written words, and its read and output cycles
  // follow from its E. The result is taken as the interface shows it in R.
  typedef logic [WORD_W-1:0] words_t[CW_WORDS];

  words_t filling;
  words_t ended_words[$];
  int ended_at[$];  // cycle of E
  int cycle = 0;
  int since_end;
  logic [WORD_W-1:0] written_word;  // the word of the codeword in output
  logic in_output;
  logic at_first;
  logic at_last;
  logic apply_m_q = 1'b0;
  logic deliver_m_q = 1'b0;
  logic uncorrectable_m_q = 1'b0;
  logic [DEPTH-1:0] unread_q = '0;

  always_comb begin
    since_end = (ended_at.size() > 0) ? cycle - ended_at[0] : -1;
    in_output = since_end >= AT_OUTPUT && since_end < AT_OUTPUT + CW_WORDS;
    at_first = since_end == AT_OUTPUT;
    at_last = since_end == AT_OUTPUT + CW_WORDS - 1;
    written_word = in_output ? ended_words[0][since_end-AT_OUTPUT] : 'x;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ended_words.delete();
      ended_at.delete();
      unread_q <= '0;
    end else begin
      if (word.valid) begin
        filling[word.index] = word.data;
        if (word.index == LAST_INDEX) begin
          ended_words.push_back(filling);
          ended_at.push_back(cycle);
        end
      end
      if (since_end == AT_RESULT) begin
        deliver_m_q <= lock.deliver;
        apply_m_q <= result.correctable && cfg.correct_en;
        uncorrectable_m_q <= !result.correctable;
      end
      if (since_end == AT_OUTPUT + CW_WORDS - 1) begin
        void'(ended_words.pop_front());
        void'(ended_at.pop_front());
      end
      for (int address = 0; address < DEPTH; address++) begin
        if (word.valid && u_correct.write_addr_q == ADDR_W'(address)) begin
          unread_q[address] <= 1'b1;
        end else if (u_correct.read_en && u_correct.read_addr_q == ADDR_W'(address)) begin
          unread_q[address] <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  a_write_to_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> !unread_q[u_correct.write_addr_q])
  else $error("buffer address %0d written before it was read", u_correct.write_addr_q);

  a_read_of_written_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_correct.read_en |-> unread_q[u_correct.read_addr_q])
  else $error("buffer address %0d read twice", u_correct.read_addr_q);

  a_codeword_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_first |-> ##1 (out_valid && !out_first && !out_last) [* MIDDLE_WORDS] ##1
      (out_valid && out_last && !out_first))
  else $error("a delivered codeword is not 17 consecutive words");

  a_output_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (in_output && deliver_m_q) && out_first == (at_first && deliver_m_q)
      && out_last == (at_last && deliver_m_q))
  else $error("output %0d %0d %0d, %0d cycles after E", out_valid, out_first, out_last, since_end);

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_uncorrectable == uncorrectable_m_q)
  else $error("status of an output word does not follow its result");

  a_uncorrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !apply_m_q |-> out_data == written_word)
  else $error("a word of an uncorrected codeword left changed, %0d cycles after E", since_end);

  a_reset_cuts :
  assert property (@(posedge clk) !rst_n |-> !out_valid && !out_first && !out_last)
  else $error("output flags while rst_n is low");

  // COUNTS
  int delivered = 0;
  int uncorrected = 0;
  int disabled = 0;
  int cuts = 0;
  int waiting = 0;  // codewords delivered while the next one waited in the buffer

  always @(posedge clk) begin
    if (rst_n && out_last) begin
      delivered <= delivered + 1;
      if (ended_at.size() > 1) begin
        waiting <= waiting + 1;
      end
      if (uncorrectable_m_q) begin
        uncorrected <= uncorrected + 1;
      end else if (!apply_m_q) begin
        disabled <= disabled + 1;
      end
    end
  end

  // STIMULUS
  // Words come no closer than the gearbox sends them at P = 8. The result,
  // the list, the delivery and the enable change in every cycle.
  initial begin
    int gap;
    int index;
    int offset;
    int rate;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    gap = 0;
    index = 0;
    offset = 0;
    rate = 1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      if ($urandom_range(0, 999) == 0) begin
        rate = $urandom_range(1, 4);
      end
      word.valid = 1'b0;
      if (gap > 0) begin
        gap--;
      end else if ($urandom_range(0, 3) < rate) begin
        word.valid = 1'b1;
        word.index = INDEX_W'(index);
        word.data  = {10{$urandom}};
        if (index == 0) begin
          offset = $urandom_range(0, CW_BITS - 1);
        end
        word.offset = OFFSET_W'(offset);
        index = (index + 1) % CW_WORDS;
        gap = WORD_GAP - 1;
      end
      // The result shows in R and its list is held to R + 16, as the Chien unit does.
      cfg.correct_en = $urandom_range(0, 3) != 0;
      lock.deliver = $urandom_range(0, 3) != 0;
      result.valid = since_end == AT_RESULT;
      result.correctable = $urandom_range(0, 1);
      result.errors = result.correctable ? ERRORS_W'($urandom) : '0;
      result.bit_errors = result.correctable ? BIT_ERRORS_W'($urandom) : '0;
      if (since_end < AT_RESULT || since_end >= AT_RESULT + CW_WORDS) begin
        result.list_valid = RS_T'($urandom);
        for (int entry = 0; entry < RS_T; entry++) begin
          result.list_position[entry] = POSITION_W'($urandom_range(0, RS_N - 1));
          result.list_value[entry] = SYM_W'($urandom_range(1, (1 << SYM_W) - 1));
        end
      end
      if ($urandom_range(0, 29_999) == 0 || (in_output && $urandom_range(0, 999) == 0)) begin
        if (out_valid && !out_last) begin
          cuts++;
        end
        rst_n = 1'b0;
        word.valid = 1'b0;
        index = 0;
        gap = WORD_GAP - 1;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display(
        "tb_tme_rsfec_buffer_sva: %0d cycles at P = %0d, %0d codewords delivered, %0d with the next one waiting, %0d uncorrectable, %0d with correction off, %0d cut by rst_n",
        cycle, P, delivered, waiting, uncorrected, disabled, cuts);
    // At small P a codeword has left before the next one ends.
    if (delivered == 0 || uncorrected == 0 || disabled == 0 || cuts == 0
        || (waiting == 0 && WORD_GAP * CW_WORDS <= AT_OUTPUT + CW_WORDS)) begin
      $error("tb_tme_rsfec_buffer_sva: a property had nothing to check");
    end
    $finish;
  end

endmodule
