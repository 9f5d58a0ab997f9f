// Proof harness for the offset and timing that each codeword carries from its words to its result.
module tme_rsfec_offset_formal
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                word_valid,
    input logic [  WORD_W-1:0] word_data,
    input logic [OFFSET_W-1:0] word_offset
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  // UNITS UNDER PROOF
  // Only valid flags and offsets are asserted, so the syndrome trees, the
  // solver arithmetic and the Chien evaluation fall outside the cone of the
  // properties and are removed before the proof. Their control stays.
  tme_rsfec_word_if word ();
  tme_rsfec_synd_if synd ();
  tme_rsfec_key_if key ();
  tme_rsfec_result_if result ();
  logic [INDEX_W-1:0] index_q;  // next word of the source

  assign word.valid  = word_valid;
  assign word.index  = index_q;
  assign word.data   = word_data;
  assign word.offset = word_offset;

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

  // WORD SOURCE
  // At most one word a cycle, in codeword order, with one offset for all 17
  // words of a codeword, which is what the gearbox was proved to send at any P.
  logic [OFFSET_W-1:0] offset_q;  // offset of the codeword being sent
  logic                word_end;

  assign word_end = word_valid && index_q == LAST_INDEX;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (word_valid) begin
      index_q <= (index_q == LAST_INDEX) ? '0 : index_q + 1'b1;
    end
    if (word_valid) begin
      offset_q <= word_offset;
    end
  end

  always_comb begin
    if (rst_n && word_valid && index_q != '0) begin
      assume (word_offset == offset_q);
    end
  end

  // CODEWORD SCHEDULE
  // Stage k holds E and the offset of the codeword k cycles back.
  logic [AT_RESULT:1] ended_q;
  logic [AT_RESULT:1][OFFSET_W-1:0] ended_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      ended_q <= {ended_q[AT_RESULT-1:1], word_end};
    end
    ended_offset_q <= {ended_offset_q[AT_RESULT-1:1], word_offset};
  end

  // PROPERTIES
  logic checked;

  assign checked = started && rst_n;

  always_comb begin
    if (checked) begin
      assert (index_q <= LAST_INDEX);

      // every codeword has syndromes at E + 3, a key at E + 36 and a result
      // at R = E + 60, and nothing else is presented
      assert (synd.valid == ended_q[AT_SYNDROME]);
      assert (key.valid == ended_q[AT_KEY]);
      assert (result.valid == ended_q[AT_RESULT]);

      // each carries the offset of the codeword's words
      if (synd.valid) begin
        assert (synd.offset == ended_offset_q[AT_SYNDROME]);
      end
      if (key.valid) begin
        assert (key.offset == ended_offset_q[AT_KEY]);
      end
      if (result.valid) begin
        assert (result.offset == ended_offset_q[AT_RESULT]);
      end
    end
  end

  // PIPELINE INVARIANTS
  // The stage of every codeword in flight follows from its E. The solver that
  // took a codeword is noted when its syndromes arrive.
  localparam int BUSY_FIRST = AT_SYNDROME + 1;
  localparam int BUSY_LAST = AT_KEY - 3;
  localparam int PASS_FIRST = AT_KEY + 1;
  localparam int PASS_LAST = AT_KEY + CW_WORDS;

  logic [AT_RESULT:AT_SYNDROME] solver_q;
  logic [AT_RESULT:AT_SYNDROME] solver_tag;
  logic [1:0] busy_m;
  logic pass_m;
  logic eval_m;
  logic order;

  assign solver_tag = {solver_q[AT_RESULT:AT_SYNDROME+1], u_kes.next_solver_q};

  always_ff @(posedge clk) begin
    solver_q <= {solver_tag[AT_RESULT-1:AT_SYNDROME], 1'b0};
  end

  always_comb begin
    busy_m = '0;
    pass_m = 1'b0;
    eval_m = 1'b0;
    for (int k = BUSY_FIRST; k <= BUSY_LAST; k++) begin
      if (ended_q[k]) begin
        busy_m[solver_tag[k]] = 1'b1;
      end
    end
    for (int k = PASS_FIRST; k <= PASS_LAST; k++) begin
      pass_m = pass_m | ended_q[k];
      eval_m = eval_m | ended_q[k+1];
    end
  end

  always_comb begin
    if (checked) begin
      // codewords at least 17 cycles apart, and the one being sent after the last E
      for (int k = 1; k <= AT_RESULT; k++) begin
        if (ended_q[k]) begin
          for (int j = k + 1; j < k + CW_WORDS && j <= AT_RESULT; j++) begin
            assert (!ended_q[j]);
          end
          if (k < CW_WORDS) begin
            assert (5'(index_q) < 5'(k));
          end
        end
      end

      // syndromes
      assert ((u_syndrome.part_valid_q && u_syndrome.part_last_q) == ended_q[1]);
      assert (u_syndrome.acc_last_q == ended_q[2]);
      if (ended_q[1]) begin
        assert (u_syndrome.part_offset_q == ended_offset_q[1]);
      end
      if (ended_q[2]) begin
        assert (u_syndrome.acc_offset_q == ended_offset_q[2]);
      end

      // solvers
      assert (u_kes.busy == busy_m);
      assert (u_kes.done[0] == (ended_q[BUSY_LAST+1] && !solver_tag[BUSY_LAST+1]));
      assert (u_kes.done[1] == (ended_q[BUSY_LAST+1] && solver_tag[BUSY_LAST+1]));
      assert (u_kes.pick_valid_q == ended_q[AT_KEY-1]);
      order = u_kes.next_solver_q;
      for (int k = BUSY_FIRST; k <= AT_RESULT; k++) begin
        if (ended_q[k]) begin
          assert (solver_tag[k] == !order);
          order = !order;
        end
      end
      for (int k = BUSY_FIRST; k <= BUSY_LAST + 1; k++) begin
        if (ended_q[k]) begin
          assert (u_kes.offset_q[solver_tag[k]] == ended_offset_q[k]);
        end
      end
      for (int k = BUSY_FIRST; k <= BUSY_LAST; k++) begin
        if (ended_q[k]) begin
          assert (u_kes.g_solver[0].u_solver.step_q == 5'(k - BUSY_FIRST) || solver_tag[k]);
          assert (u_kes.g_solver[1].u_solver.step_q == 5'(k - BUSY_FIRST) || !solver_tag[k]);
        end
      end
      if (ended_q[AT_KEY-1]) begin
        assert (u_kes.pick_offset_q == ended_offset_q[AT_KEY-1]);
      end

      // Chien pass
      assert (u_chien.pass_valid_q == pass_m);
      assert (u_chien.eval_valid_q == eval_m);
      assert (u_chien.rank_last_q == ended_q[PASS_LAST+2]);
      assert (u_chien.done_q == ended_q[PASS_LAST+3]);
      assert (u_chien.forney_q == {ended_q[PASS_LAST+6], ended_q[PASS_LAST+5], ended_q[PASS_LAST+4]});
      for (int k = PASS_FIRST; k <= PASS_LAST; k++) begin
        if (ended_q[k]) begin
          assert (u_chien.pass_word_q == INDEX_W'(k - PASS_FIRST));
          assert (u_chien.meta_q.offset == ended_offset_q[k]);
        end
        if (ended_q[k+1]) begin
          assert (u_chien.eval_word_q == INDEX_W'(k - PASS_FIRST));
        end
      end
      for (int k = PASS_LAST + 1; k < AT_RESULT; k++) begin
        if (ended_q[k]) begin
          assert (u_chien.pass_meta_q.offset == ended_offset_q[k]);
        end
      end
    end
  end

  // REACHABILITY
  // Two results of different offsets 17 cycles apart, the fastest rate.
  logic [OFFSET_W-1:0] last_offset_q;
  logic [         5:0] since_result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_result_q <= '1;
    end else if (result.valid) begin
      since_result_q <= 6'd1;
      last_offset_q  <= result.offset;
    end else if (since_result_q != '1) begin
      since_result_q <= since_result_q + 1'b1;
    end
  end

  always_comb begin
    if (checked) begin
      cover (result.valid && since_result_q == 6'(CW_WORDS) && result.offset != last_offset_q);
    end
  end

endmodule
