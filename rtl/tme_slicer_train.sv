// PRBS checker, generator, error counters and training state of the slicer.
module tme_slicer_train #(
    parameter int P = 8
) (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic restart,  // flagged word that restarts training
    input logic pam4,  // modulation of the word at the slicer
    input logic [2*P-1:0] decided,  // rx_bits order, NRZ in the low half
    input logic dd_now,
    input logic new_train_en,
    input logic new_hold,
    input logic [7:0] new_lock_run,
    input logic [15:0] new_train_words,
    input logic [30:0] new_poly,
    input logic [15:0] new_relock_win,
    input logic [15:0] new_relock_limit,
    output logic train_word,  // error taken against the reference
    output logic hold_word,  // word goes to adaptation frozen
    output logic [P-1:0][1:0] reference_symbols,
    output logic [1:0] reference_previous,
    input logic [1:0] count_load,  // PRBS_ERRORS, PRBS_BITS
    input logic [31:0] count_value,
    output logic locked_after,  // after the latest word before this cycle
    input logic lock_allowed,  // the word at the slicer may lock, from the start-point search
    output logic reference_valid,  // word uses the reference
    input logic [2:0] search_point,  // start-point search status, passed to the interface
    input logic [2:0] search_last,
    input logic [7:0] search_tried,
    input logic search_word,
    tme_train_if.source train
);

  import tme_pkg::*;

  localparam int N_MAX = 2 * P;
  localparam int STATE_W = 31;
  localparam int COUNT_W = $clog2(N_MAX + 1);
  localparam int INDEX_W = $clog2(N_MAX);
  localparam int STEP_W = $clog2(N_MAX + 1);
  localparam int AGE_W = 10;
  localparam int WINDOW_ERR_W = 17;  // holds any LIMIT + 1
  localparam cfg_t DEFAULTS = cfg_default(P, MAX_NTAPS, 8, 12, MAX_POS_BUILT);

  // The word at the slicer sees an age of t_n - t_r + 17. After rst_n the count starts
  // at zero in the cycle t_r, and the flagged word of a restart sees 17 itself.
  localparam int AGE_LOCK = TRAIN_ENGINE_CYCLES + AT_SLICER_IN;
  localparam logic [AGE_W-1:0] AGE_FLAG = AGE_W'(AT_SLICER_IN);

  // PARITY OF A MASKED STATE
  function automatic logic parity(input logic [STATE_W-1:0] row, input logic [STATE_W-1:0] state);
    return ^(row & state);
  endfunction

  // SETTINGS OF THE STREAM
  logic               pam4_q;
  logic               train_en_q;
  logic               hold_q;
  logic [        7:0] lock_run_q;
  logic [       15:0] train_words_q;
  logic [STATE_W-1:0] poly_q;
  logic [       15:0] relock_win_q;
  logic [       15:0] relock_limit_q;

  logic               train_en;
  logic               hold;
  logic [       15:0] train_words;
  logic [STATE_W-1:0] poly;

  assign train_en = restart ? new_train_en : train_en_q;
  assign hold = restart ? new_hold : hold_q;
  assign train_words = restart ? new_train_words : train_words_q;
  assign poly = restart ? new_poly : poly_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pam4_q         <= DEFAULTS.pam4;
      train_en_q     <= DEFAULTS.train_en;
      hold_q         <= DEFAULTS.train_hold;
      lock_run_q     <= DEFAULTS.lock_run;
      train_words_q  <= DEFAULTS.train_words;
      poly_q         <= DEFAULTS.prbs_poly;
      relock_win_q   <= DEFAULTS.relock_win;
      relock_limit_q <= DEFAULTS.relock_limit;
    end else if (restart) begin
      pam4_q         <= pam4;
      train_en_q     <= new_train_en;
      hold_q         <= new_hold;
      lock_run_q     <= new_lock_run;
      train_words_q  <= new_train_words;
      poly_q         <= new_poly;
      relock_win_q   <= new_relock_win;
      relock_limit_q <= new_relock_limit;
    end
  end

  // JUMP MATRIX ENGINE
  // Each row is a bit of the stream as a linear form of the 31-bit state, where state
  // bit j is the bit j+1 places back. Step i shifts in the form of output bit i.
  logic [STATE_W-1:0][STATE_W-1:0] form_q;
  logic [  N_MAX-1:0][STATE_W-1:0] output_map_q;  // row i gives output bit i of a word
  logic [STATE_W-1:0][STATE_W-1:0] state_map_q;  // row j gives next state bit j
  logic [ STEP_W-1:0]              step_q;
  logic [STATE_W-1:0]              new_form;
  logic [ STEP_W-1:0]              word_bits_q;
  logic                            engine_busy;

  assign engine_busy = (step_q != STEP_W'(N_MAX));
  assign word_bits_q = pam4_q ? STEP_W'(N_MAX) : STEP_W'(P);

  always_comb begin
    new_form = '0;
    for (int k = 0; k < STATE_W; k++) begin
      if (poly_q[k]) begin
        new_form ^= form_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      step_q <= '0;
      for (int j = 0; j < STATE_W; j++) begin
        form_q[j] <= STATE_W'(1) << j;
      end
    end else if (engine_busy) begin
      step_q <= step_q + 1'b1;
      form_q <= {form_q[STATE_W-2:0], new_form};
    end
  end

  always_ff @(posedge clk) begin
    if (engine_busy) begin
      output_map_q <= {new_form, output_map_q[N_MAX-1:1]};
    end
    if (engine_busy && (step_q + 1'b1 == word_bits_q)) begin
      state_map_q <= {form_q[STATE_W-2:0], new_form};
    end
  end

  // CHECKER, FIRST STAGE
  // Bits of the word at the slicer are predicted from the history and from each other.
  logic [      STATE_W-1:0] history_q;
  logic [      STATE_W-1:0] history;
  logic [      STATE_W-1:0] history_next;
  logic [STATE_W+N_MAX-1:0] stream;
  logic [        N_MAX-1:0] predicted;
  logic [        N_MAX-1:0] mismatch;
  logic [        N_MAX-1:0] word_mask;
  logic                     mismatch_found;
  logic [      INDEX_W-1:0] mismatch_index;

  assign history   = restart ? '0 : history_q;
  assign word_mask = pam4 ? '1 : N_MAX'({P{1'b1}});

  // The stream runs oldest first: the history, bit 30 oldest, then the word.
  for (genvar j = 0; j < STATE_W; j++) begin : g_history_bit
    assign stream[j] = history[STATE_W-1-j];
  end
  assign stream[STATE_W+:N_MAX] = decided;

  for (genvar i = 0; i < N_MAX; i++) begin : g_predict
    logic [STATE_W-1:0] earlier;  // bit j is j+1 places back

    for (genvar j = 0; j < STATE_W; j++) begin : g_before
      assign earlier[j] = stream[STATE_W+i-1-j];
    end

    assign predicted[i] = parity(poly, earlier);
  end

  assign mismatch = (predicted ^ decided) & word_mask;

  tme_slicer_prbs_first #(
      .N(N_MAX)
  ) u_first (
      .vector(mismatch),
      .found (mismatch_found),
      .index (mismatch_index)
  );

  for (genvar j = 0; j < STATE_W; j++) begin : g_history_next
    logic pam4_bit;
    logic nrz_bit;

    if (j < N_MAX) begin : g_pam4_word
      assign pam4_bit = decided[N_MAX-1-j];
    end else begin : g_pam4_history
      assign pam4_bit = history[j-N_MAX];
    end

    if (j < P) begin : g_nrz_word
      assign nrz_bit = decided[P-1-j];
    end else begin : g_nrz_history
      assign nrz_bit = history[j-P];
    end

    assign history_next[j] = pam4 ? pam4_bit : nrz_bit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (word_valid) begin
      history_q <= history_next;
    end
  end

  // AGE SINCE RESTART
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] age;

  assign age = restart ? AGE_FLAG : age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age != AGE_W'(AGE_LOCK)) begin
      age_q <= age + 1'b1;
    end else begin
      age_q <= age;
    end
  end

  // REFERENCE USE
  // Word m uses the reference when the generator was locked after word m-2. The lock
  // state before the latest decision is kept for words that arrive after a gap.
  logic locked_q;
  logic locked_before_q;
  logic second_valid_q;
  logic second_restart_q;
  logic locked_before;
  logic locked_after_previous2;
  logic use_reference;

  assign locked_after_previous2 = second_valid_q ? locked_before : locked_before_q;

  assign use_reference = word_valid && !restart && locked_after_previous2;

  // TRAINING STATE
  // A restart word takes the DD_NOW that reaches the slicer in its own cycle from a
  // copy of its own, because ended_q holds it mixed with the end of the old stream.
  logic        dd_now_q;
  logic        ended_q;
  logic        ended;
  logic [15:0] trained_q;
  logic [15:0] trained;
  logic        count_end;
  logic        training_q;

  assign ended = restart ? dd_now_q : ended_q;
  assign trained = restart ? '0 : trained_q;
  assign train_word = use_reference && train_en && !ended;
  assign reference_valid = use_reference;
  assign hold_word = word_valid && !use_reference && train_en && hold && !ended;
  assign count_end = train_word && (train_words != '0) && (trained + 1'b1 == train_words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dd_now_q   <= 1'b0;
      ended_q    <= 1'b0;
      trained_q  <= '0;
      training_q <= 1'b0;
    end else begin
      dd_now_q   <= dd_now;
      ended_q    <= dd_now || ((word_valid ? ended : ended_q) || count_end);
      trained_q  <= trained + 16'(train_word);
      training_q <= train_en_q && !ended_q;
    end
  end

  // GENERATOR
  // Out of lock the generator is loaded every cycle as if the word in the second stage
  // locked, so that a lock needs no second matrix product in its own cycle. After a loss
  // it keeps its state until the word after the last window has taken its reference.
  logic [STATE_W-1:0] seed_q;  // state after the word in the second stage
  logic [STATE_W-1:0] generator_q;  // state after the word the reference belongs to
  logic [  N_MAX-1:0] reference_q;
  logic [        1:0] previous_bits_q;  // last two bits before the reference word
  logic [STATE_W-1:0] source;
  logic [STATE_W-1:0] source_next;
  logic [STATE_W-1:0] seed_next;
  logic [  N_MAX-1:0] source_output;
  logic               follow;

  assign follow = locked_q || (!second_valid_q && locked_before_q);
  assign source = follow ? generator_q : seed_q;

  for (genvar j = 0; j < STATE_W; j++) begin : g_state_map
    assign source_next[j] = parity(state_map_q[j], source);
    assign seed_next[j]   = parity(state_map_q[j], history_next);
  end

  for (genvar i = 0; i < N_MAX; i++) begin : g_output_map
    assign source_output[i] = parity(output_map_q[i], source);
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      seed_q <= seed_next;
    end
    if (!follow || word_valid) begin
      generator_q     <= word_valid ? source_next : source;
      reference_q     <= source_output;
      previous_bits_q <= source[1:0];
    end
  end

  for (genvar k = 0; k < P; k++) begin : g_reference_symbol
    always_comb begin
      if (pam4) begin
        reference_symbols[k] = {reference_q[2*k], reference_q[2*k] ^ reference_q[2*k+1]};
      end else begin
        reference_symbols[k] = {2{reference_q[k]}};
      end
    end
  end

  assign reference_previous = pam4 ? {previous_bits_q[1], ^previous_bits_q} :
      {2{previous_bits_q[0]}};

  // REFERENCE COMPARE
  logic [COUNT_W-1:0] errors_now;

  tme_slicer_sum_tree #(
      .N   (N_MAX),
      .IN_W(1)
  ) u_errors (
      .operand((decided ^ reference_q) & word_mask),
      .sum    (errors_now)
  );

  // SECOND STAGE REGISTERS
  logic               second_pam4_q;
  logic               second_use_q;
  logic               second_old_q;
  logic               second_allowed_q;
  logic               second_found_q;
  logic [INDEX_W-1:0] second_index_q;
  logic [COUNT_W-1:0] second_errors_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    second_restart_q <= restart;
    second_pam4_q    <= pam4;
    second_use_q     <= use_reference;
    second_old_q     <= (age == AGE_W'(AGE_LOCK));
    second_allowed_q <= lock_allowed;
    second_found_q   <= mismatch_found;
    second_index_q   <= mismatch_index;
    second_errors_q  <= errors_now;
  end

  // RUN AND LOCK DECISION
  logic [7:0] run_q;
  logic [7:0] run_before;
  logic [8:0] word_bits;
  logic [9:0] run_sum;
  logic [7:0] trailing;
  logic [7:0] run;
  logic       lock;
  logic       loss;

  assign run_before = second_restart_q ? '0 : run_q;
  assign locked_before = locked_q && !second_restart_q;
  assign word_bits = second_pam4_q ? 9'(N_MAX) : 9'(P);
  assign run_sum = 10'(run_before) + 10'(word_bits);
  assign trailing = 8'(word_bits - 9'd1 - 9'(second_index_q));

  always_comb begin
    if (second_found_q) begin
      run = trailing;
    end else if (run_sum > 10'd255) begin
      run = 8'd255;
    end else begin
      run = run_sum[7:0];
    end
  end

  assign lock = second_valid_q && !locked_before && second_old_q && second_allowed_q
      && (run >= lock_run_q);

  // RELOCK WINDOW
  logic [            15:0] window_words_q;
  logic [WINDOW_ERR_W-1:0] window_errors_q;
  logic [            15:0] window_words;
  logic [  WINDOW_ERR_W:0] window_sum;
  logic [WINDOW_ERR_W-1:0] window_errors;
  logic                    window_word;
  logic                    window_end;

  assign window_word = second_valid_q && second_use_q && locked_before;
  assign window_words = window_words_q + 1'b1;
  assign window_sum = (WINDOW_ERR_W + 1)'(window_errors_q) + (WINDOW_ERR_W + 1)'(second_errors_q);
  assign window_errors = window_sum[WINDOW_ERR_W] ? '1 : window_sum[WINDOW_ERR_W-1:0];
  assign window_end = window_word && (window_words == relock_win_q);
  assign loss = window_end && (window_errors > WINDOW_ERR_W'(relock_limit_q));

  always_ff @(posedge clk) begin
    if (!rst_n || (second_valid_q && (second_restart_q || lock || window_end))) begin
      window_words_q  <= '0;
      window_errors_q <= '0;
    end else if (window_word) begin
      window_words_q  <= window_words;
      window_errors_q <= window_errors;
    end
  end

  // LOCK STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q        <= 1'b0;
      locked_before_q <= 1'b0;
      run_q           <= '0;
    end else if (second_valid_q) begin
      locked_q        <= (locked_before && !loss) || lock;
      locked_before_q <= locked_before;
      run_q           <= loss ? '0 : run;
    end
  end

  // LOCK AFTER THE LATEST WORD
  // The word in the second stage is the latest word before the one at the slicer.
  assign locked_after = second_valid_q ? ((locked_before && !loss) || lock) : locked_q;

  // COUNTERS
  logic [31:0] prbs_errors_q;
  logic [31:0] prbs_bits_q;
  logic [32:0] errors_sum;
  logic [32:0] bits_sum;

  assign errors_sum = 33'(prbs_errors_q) + 33'(second_errors_q);
  assign bits_sum   = 33'(prbs_bits_q) + 33'(word_bits);

  // A host load replaces the increment due in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prbs_errors_q <= '0;
      prbs_bits_q   <= '0;
    end else begin
      if (count_load[0]) begin
        prbs_errors_q <= count_value;
      end else if (second_valid_q && second_use_q) begin
        prbs_errors_q <= errors_sum[32] ? '1 : errors_sum[31:0];
      end
      if (count_load[1]) begin
        prbs_bits_q <= count_value;
      end else if (second_valid_q && second_use_q) begin
        prbs_bits_q <= bits_sum[32] ? '1 : bits_sum[31:0];
      end
    end
  end

  // STATUS
  assign train.locked = locked_q;
  assign train.training = training_q;
  assign train.lock_event = lock;
  assign train.loss_event = loss;
  assign train.prbs_errors = prbs_errors_q;
  assign train.prbs_bits = prbs_bits_q;
  assign train.search_point = search_point;
  assign train.search_last = search_last;
  assign train.search_tried = search_tried;
  assign train.search_word = search_word;

endmodule
