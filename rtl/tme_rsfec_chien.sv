// Chien search and Forney error values of the decoder, with its two error lists.
module tme_rsfec_chien
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tme_rsfec_key_if.sink      key,
    tme_rsfec_result_if.source result
);

  localparam int LAST_WORD = CW_WORDS - 1;
  localparam int ROOTS_W = $clog2(RS_T + 2);  // root count, saturated at RS_T + 1
  localparam int LISTS = 2;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic                locator_ok;  // lambda has degree L and L is at most RS_T
    logic                synd_zero;
    logic                zero;
    logic [OFFSET_W-1:0] offset;
  } meta_t;

  logic locator_ok;
  meta_t key_meta;
  meta_t meta_q;
  meta_t pass_meta_q;

  logic pass_valid_q;
  logic [INDEX_W-1:0] pass_word_q;
  logic eval_valid_q;
  logic [INDEX_W-1:0] eval_word_q;
  logic rank_last_q;
  logic done_q;
  logic [2:0] forney_q;

  logic [WORD_SYMBOLS-1:0] root;
  logic [WORD_SYMBOLS-1:0][SYM_W-1:0] odd_value;
  logic [WORD_SYMBOLS-1:0][SYM_W-1:0] omega_value;

  logic [ROOTS_W-1:0] root_count;
  logic [RS_T-1:0] entry_valid;
  logic [RS_T-1:0][POSITION_W-1:0] entry_position;
  logic [RS_T-1:0][SYM_W-1:0] entry_odd;
  logic [RS_T-1:0][SYM_W-1:0] entry_omega;
  logic [RS_T-1:0][SYM_W-1:0] value;

  logic [ROOTS_W-1:0] tail_count_q;
  logic [RS_T-1:0] tail_valid_q;
  logic [RS_T-1:0][POSITION_W-1:0] tail_position_q;

  logic correctable;
  logic listed;
  logic [RS_T-1:0][SYM_W-1:0] listed_values;
  logic [BIT_ERRORS_W-1:0] bit_sum;

  logic [LISTS-1:0][RS_T-1:0] bank_valid_q;
  logic [LISTS-1:0][RS_T-1:0][POSITION_W-1:0] bank_position_q;
  logic [LISTS-1:0][RS_T-1:0][SYM_W-1:0] bank_value_q;
  logic next_list_q;  // list of the next result, list 0 first after rst_n
  logic list_select;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_solver;  // the solver that took a codeword does not change its result
  // verilator lint_on UNUSEDSIGNAL

  logic result_valid_q;
  logic correctable_q;
  logic [ERRORS_W-1:0] errors_q;
  logic [BIT_ERRORS_W-1:0] bit_errors_q;
  logic zero_q;
  logic [OFFSET_W-1:0] offset_q;

  // KEY
  always_comb begin
    locator_ok = key.length <= LENGTH_W'(RS_T);
    for (int i = 0; i <= RS_T; i++) begin
      if (LENGTH_W'(i) > key.length && key.lambda[i] != '0) begin
        locator_ok = 1'b0;
      end
      if (LENGTH_W'(i) == key.length && key.lambda[i] == '0) begin
        locator_ok = 1'b0;
      end
    end
  end

  assign key_meta = '{
          length: key.length,
          locator_ok: locator_ok,
          synd_zero: key.synd_zero,
          zero: key.zero,
          offset: key.offset
      };

  always_ff @(posedge clk) begin
    if (key.valid) begin
      meta_q <= key_meta;
    end
    if (pass_valid_q && pass_word_q == INDEX_W'(LAST_WORD)) begin
      pass_meta_q <= meta_q;
    end
  end

  assign unused_solver = key.solver;

  // PASS CONTROL
  // The pass takes word w of the codeword in its cycle w. The result of a
  // pass ends up 24 cycles after its key, whatever its roots.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_q <= 1'b0;
      pass_word_q <= '0;
      eval_valid_q <= 1'b0;
      eval_word_q <= '0;
      rank_last_q <= 1'b0;
      done_q <= 1'b0;
      forney_q <= '0;
    end else begin
      if (key.valid) begin
        pass_valid_q <= 1'b1;
        pass_word_q  <= '0;
      end else if (pass_valid_q) begin
        pass_valid_q <= pass_word_q != INDEX_W'(LAST_WORD);
        pass_word_q  <= pass_word_q + 1'b1;
      end
      eval_valid_q <= pass_valid_q;
      eval_word_q <= pass_word_q;
      rank_last_q <= eval_valid_q && eval_word_q == INDEX_W'(LAST_WORD);
      done_q <= rank_last_q;
      forney_q <= {forney_q[1:0], done_q};
    end
  end

  // EVALUATION
  tme_rsfec_chien_eval u_eval (
      .clk        (clk),
      .load       (key.valid),
      .step       (pass_valid_q),
      .lambda     (key.lambda),
      .omega      (key.omega),
      .root       (root),
      .odd_value  (odd_value),
      .omega_value(omega_value)
  );

  // WORKING LIST
  tme_rsfec_chien_list u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (eval_valid_q),
      .in_word       (eval_word_q),
      .root          (root),
      .odd_value     (odd_value),
      .omega_value   (omega_value),
      .root_count    (root_count),
      .entry_valid   (entry_valid),
      .entry_position(entry_position),
      .entry_odd     (entry_odd),
      .entry_omega   (entry_omega)
  );

  // ERROR VALUES
  // The working list is complete only in the cycle of done_q, because the
  // next pass may write it from the cycle after. The inversion lanes and the
  // tail registers both take it in that cycle.
  for (genvar s = 0; s < RS_T; s++) begin : g_value
    tme_rsfec_inverse u_inverse (
        .clk     (clk),
        .dividend(entry_omega[s]),
        .divisor (entry_odd[s]),
        .quotient(value[s])
    );
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      tail_count_q <= root_count;
      tail_valid_q <= entry_valid;
      tail_position_q <= entry_position;
    end
  end

  // DECISION
  assign correctable = pass_meta_q.synd_zero
      || (pass_meta_q.locator_ok && tail_count_q == ROOTS_W'(pass_meta_q.length));
  assign listed = correctable && !pass_meta_q.synd_zero;

  always_comb begin
    for (int s = 0; s < RS_T; s++) begin
      listed_values[s] = tail_valid_q[s] ? value[s] : '0;
    end
  end

  assign bit_sum = BIT_ERRORS_W'($countones(listed_values));

  // RESULT AND LISTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      correctable_q <= 1'b0;
      errors_q <= '0;
      bit_errors_q <= '0;
      zero_q <= 1'b0;
      offset_q <= '0;
      bank_valid_q <= '0;
      next_list_q <= 1'b0;
    end else begin
      result_valid_q <= forney_q[2];
      if (forney_q[2]) begin
        correctable_q <= correctable;
        errors_q <= listed ? ERRORS_W'(tail_count_q) : '0;
        bit_errors_q <= listed ? bit_sum : '0;
        zero_q <= pass_meta_q.zero;
        offset_q <= pass_meta_q.offset;
        bank_valid_q[next_list_q] <= listed ? tail_valid_q : '0;
        next_list_q <= ~next_list_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (forney_q[2]) begin
      bank_position_q[next_list_q] <= tail_position_q;
      bank_value_q[next_list_q] <= value;
    end
  end

  assign result.valid = result_valid_q;
  assign result.correctable = correctable_q;
  assign result.errors = errors_q;
  assign result.bit_errors = bit_errors_q;
  assign result.zero = zero_q;
  assign result.offset = offset_q;
  assign list_select = ~next_list_q;
  assign result.list_select = list_select;
  assign result.list_valid = bank_valid_q[list_select];
  assign result.list_position = bank_position_q[list_select];
  assign result.list_value = bank_value_q[list_select];

endmodule
