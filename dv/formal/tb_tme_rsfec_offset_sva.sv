// Random stimulus for the syndrome, solver and Chien units, with the properties of their proof as concurrent assertions.
module tb_tme_rsfec_offset_sva;
  import tme_rsfec_pkg::*;

  localparam int CYCLES = 100_000;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tme_rsfec_word_if word ();
  tme_rsfec_synd_if synd ();
  tme_rsfec_key_if key ();
  tme_rsfec_result_if result ();

  always #1 clk = ~clk;

  tme_rsfec_syndrome u_syndrome (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word),
      .synd (synd)
  );

  tme_rsfec_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .synd (synd),
      .key  (key)
  );

  tme_rsfec_chien u_chien (
      .clk   (clk),
      .rst_n (rst_n),
      .key   (key),
      .result(result)
  );

  logic word_end;

  assign word_end = word.valid && word.index == LAST_INDEX;

  // PROPERTIES
  // Checks that look back stay off until the reset is that far behind.
  int unsigned since_reset = 0;

  always @(posedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  a_syndromes_at_e3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_end |-> ##AT_SYNDROME synd.valid && synd.offset == $past(
      word.offset, AT_SYNDROME
  ))
  else $error("no syndromes, or another offset, 3 cycles after word 16");

  a_key_at_e36 :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_end |-> ##AT_KEY key.valid && key.offset == $past(
      word.offset, AT_KEY
  ))
  else $error("no key, or another offset, 36 cycles after word 16");

  a_result_at_r :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_end |-> ##AT_RESULT result.valid && result.offset == $past(
      word.offset, AT_RESULT
  ))
  else $error("no result, or another offset, 60 cycles after word 16");

  a_no_other_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (synd.valid |-> since_reset >= AT_SYNDROME && $past(
      word_end, AT_SYNDROME
  )) and(key.valid |-> since_reset >= AT_KEY && $past(
      word_end, AT_KEY
  )) and(result.valid |-> since_reset >= AT_RESULT && $past(
      word_end, AT_RESULT
  )))
  else $error("syndromes, key or result without a codeword behind it");

  // COUNTS
  int results = 0;
  int close_results = 0;
  int resets = 0;
  int since_result = 1000;

  always @(posedge clk) begin
    if (rst_n && result.valid) begin
      results <= results + 1;
      if (since_result == CW_WORDS) begin
        close_results <= close_results + 1;
      end
      since_result <= 1;
    end else begin
      since_result <= since_result + 1;
    end
  end

  // STIMULUS
  // Bursts of back-to-back codewords, one every 17 cycles, alternate with
  // words at random rates. Offsets are random per codeword.
  initial begin
    int index;
    int offset;
    int percent;
    int cycle;
    word.valid = 1'b0;
    word.index = '0;
    word.data = '0;
    word.offset = '0;
    index = 0;
    offset = 0;
    percent = 100;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if ($urandom_range(0, 499) == 0) begin
        percent = ($urandom_range(0, 1) == 0) ? 100 : $urandom_range(5, 95);
      end
      word.valid = $urandom_range(1, 100) <= percent;
      if (word.valid) begin
        if (index == 0) begin
          offset = $urandom_range(0, CW_BITS - 1);
        end
        word.index = INDEX_W'(index);
        word.offset = OFFSET_W'(offset);
        word.data = {10{$urandom}};
        index = (index + 1) % CW_WORDS;
      end
      if ($urandom_range(0, 19_999) == 0) begin
        rst_n = 1'b0;
        word.valid = 1'b0;
        index = 0;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display(
        "tb_tme_rsfec_offset_sva: %0d cycles, %0d results, %0d of them 17 cycles after the one before, %0d resets",
        cycle, results, close_results, resets);
    if (results == 0 || close_results == 0 || resets == 0) begin
      $error("tb_tme_rsfec_offset_sva: a property had nothing to check");
    end
    $finish;
  end

endmodule
