// Unit testbench of the Chien search against error patterns and a search over all positions.
module tb_tme_rsfec_chien;
  import tme_rsfec_pkg::*;

  localparam int ORDER = 1023;
  localparam int FIELD_SIZE = ORDER + 1;
  localparam int POLY = 'h409;
  localparam int MAX_ROOTS = 32;
  localparam int LATENCY = AT_RESULT - AT_KEY;
  localparam int MIN_SPACING = CW_WORDS;
  localparam int CODEWORDS = 1200;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int SHOWN_ERRORS = 10;

  typedef enum int {
    KIND_RANDOM,
    KIND_ONE_WORD,
    KIND_EDGES,
    KIND_PARITY,
    KIND_LONG,
    KIND_OUTSIDE,
    KIND_LENGTH_OFF,
    KIND_DEGREE_OVER,
    KIND_REPEATED,
    KIND_JUNK,
    KIND_ZERO_LOCATOR,
    KIND_SYND_ZERO,
    KINDS
  } kind_t;

  typedef struct {
    logic [RS_T:0][SYM_W-1:0]   lambda;
    logic [RS_T-1:0][SYM_W-1:0] omega;
    int                         length;
    bit                         synd_zero;
    bit                         zero;
    int                         offset;
  } key_t;

  typedef struct {
    bit                              correctable;
    int                              errors;
    int                              bit_errors;
    bit                              zero;
    int                              offset;
    int                              entries;
    logic [RS_T-1:0][POSITION_W-1:0] position;
    logic [RS_T-1:0][SYM_W-1:0]      value;
    int                              due;
    kind_t                           kind;
  } result_t;

  logic    clk = 1'b0;
  logic    rst_n;
  int      iteration = 0;
  int      failures = 0;
  int      checked = 0;
  int      correctable_count = 0;
  int      uncorrectable_count = 0;
  int      dropped = 0;
  int      resets = 0;
  int      ignored_keys = 0;
  int      keys_after_reset = 0;
  int      reset_end = -1;
  int      spacing_17 = 0;
  int      spacing_21 = 0;
  int      cut_holds = 0;
  int      most_in_word = 0;
  int      kind_count              [     KINDS];

  int      exp_table               [   2*ORDER];
  int      log_table               [FIELD_SIZE];

  result_t expected                [         $];
  result_t current;
  bit      have_current = 1'b0;
  int      hold_end = 0;
  bit      next_list = 1'b0;

  tme_rsfec_key_if key ();
  tme_rsfec_result_if result ();

  tme_rsfec_chien u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .key   (key),
      .result(result)
  );

  always #1 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_tme_rsfec_chien: watchdog after %0d cycles, %0d results checked",
           WATCHDOG_CYCLES, checked);
  end

  // FIELD
  function automatic void build_tables();
    int element;
    element = 1;
    for (int n = 0; n < ORDER; n++) begin
      exp_table[n] = element;
      exp_table[n+ORDER] = element;
      log_table[element] = n;
      element = element << 1;
      if (element >= FIELD_SIZE) begin
        element = element ^ POLY;
      end
    end
  endfunction

  function automatic int mul(input int left, input int right);
    if (left == 0 || right == 0) return 0;
    return exp_table[log_table[left]+log_table[right]];
  endfunction

  function automatic int inv(input int element);
    if (element == 0) return 0;
    return exp_table[(ORDER-log_table[element])%ORDER];
  endfunction

  function automatic int alpha_pow(input int exponent);
    int reduced;
    reduced = exponent % ORDER;
    if (reduced < 0) reduced += ORDER;
    return exp_table[reduced];
  endfunction

  function automatic int random_nonzero();
    return 1 + int'($urandom_range(ORDER - 1));
  endfunction

  // SEARCH OVER ALL POSITIONS
  // Every position is evaluated directly, and the value comes from a table
  // inverse, so nothing is shared with the design's term registers.
  function automatic int evaluate(input key_t k, input int x, input int part);
    int sum;
    int power;
    sum   = 0;
    power = 1;
    for (int i = 0; i <= RS_T; i++) begin
      if (part == 0 || (part == 1 && i % 2 == 1)) begin
        sum ^= mul(int'(k.lambda[i]), power);
      end else if (part == 2 && i < RS_T) begin
        sum ^= mul(int'(k.omega[i]), power);
      end
      power = mul(power, x);
    end
    return sum;
  endfunction

  function automatic result_t reference(input key_t k, input kind_t kind);
    result_t r;
    int      roots;
    int      degree;
    bit      listed;
    roots = 0;
    degree = -1;
    r.entries = 0;
    r.bit_errors = 0;
    r.position = '0;
    r.value = '0;
    for (int i = 0; i <= RS_T; i++) begin
      if (k.lambda[i] != 0) degree = i;
    end
    for (int position = 0; position < RS_N; position++) begin
      int x;
      x = alpha_pow(-(RS_N - 1 - position));
      if (evaluate(k, x, 0) == 0) begin
        if (roots < RS_T) begin
          r.position[roots] = POSITION_W'(position);
          r.value[roots] = SYM_W'(mul(evaluate(k, x, 2), inv(evaluate(k, x, 1))));
        end
        roots++;
      end
    end
    r.correctable = k.synd_zero || (k.length <= RS_T && degree == k.length && roots == k.length);
    listed = r.correctable && !k.synd_zero;
    r.errors = listed ? roots : 0;
    if (listed) begin
      r.entries = roots;
      for (int s = 0; s < roots; s++) begin
        r.bit_errors += $countones(r.value[s]);
      end
    end else begin
      r.position = '0;
      r.value = '0;
    end
    r.zero   = k.zero;
    r.offset = k.offset;
    r.kind   = kind;
    return r;
  endfunction

  // KEYS FROM ERROR PATTERNS
  // Lambda is scale times the product of (1 - X x) over the given degrees,
  // the syndromes are the error values at alpha^0 to alpha^29, and omega is
  // S lambda mod x^30. Terms of omega from x^15 on must vanish for a pattern
  // of 15 or fewer errors.
  function automatic key_t pattern_key(input int count, input int degree[MAX_ROOTS],
                                       input int value[MAX_ROOTS], input int locator_roots,
                                       input int scale, output bit omega_fits);
    key_t k;
    int locator[RS_T+2];
    int syndrome[RS_PARITY];
    int product;
    for (int i = 0; i < RS_T + 2; i++) locator[i] = 0;
    locator[0] = scale;
    for (int m = 0; m < locator_roots; m++) begin
      int x;
      x = alpha_pow(degree[m]);
      for (int i = RS_T + 1; i > 0; i--) begin
        locator[i] ^= mul(x, locator[i-1]);
      end
    end
    for (int i = 0; i < RS_PARITY; i++) begin
      syndrome[i] = 0;
      for (int m = 0; m < count; m++) begin
        syndrome[i] ^= mul(value[m], alpha_pow(i * degree[m]));
      end
    end
    omega_fits = 1'b1;
    for (int d = 0; d < RS_PARITY; d++) begin
      product = 0;
      for (int i = 0; i <= d && i <= RS_T; i++) begin
        product ^= mul(syndrome[d-i], locator[i]);
      end
      if (d < RS_T) begin
        k.omega[d] = SYM_W'(product);
      end else if (product != 0) begin
        omega_fits = 1'b0;
      end
    end
    for (int i = 0; i <= RS_T; i++) k.lambda[i] = SYM_W'(locator[i]);
    k.length = locator_roots;
    k.synd_zero = 1'b1;
    for (int i = 0; i < RS_PARITY; i++) begin
      if (syndrome[i] != 0) k.synd_zero = 1'b0;
    end
    k.zero   = 1'($urandom_range(1));
    k.offset = int'($urandom_range(5439));
    return k;
  endfunction

  function automatic bit taken(input int degree[MAX_ROOTS], input int count, input int candidate);
    for (int m = 0; m < count; m++) begin
      if (degree[m] == candidate) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Degrees of distinct positions between the given time indices.
  function automatic void pick_positions(input int count, input int first, input int last,
                                         inout int degree[MAX_ROOTS], inout int have);
    while (have < count) begin
      int candidate;
      candidate = RS_N - 1 - (first + int'($urandom_range(last - first)));
      if (!taken(degree, have, candidate)) begin
        degree[have] = candidate;
        have++;
      end
    end
  endfunction

  function automatic key_t make_key(input kind_t kind, output bit is_pattern);
    key_t k;
    int   degree     [MAX_ROOTS];
    int   value      [MAX_ROOTS];
    int   count;
    int   have;
    int   word;
    bit   omega_fits;
    have = 0;
    is_pattern = 1'b0;
    for (int m = 0; m < MAX_ROOTS; m++) begin
      degree[m] = 0;
      value[m]  = random_nonzero();
    end
    case (kind)
      KIND_RANDOM: begin
        count = int'($urandom_range(RS_T));
        pick_positions(count, 0, RS_N - 1, degree, have);
        is_pattern = 1'b1;
      end
      KIND_ONE_WORD: begin
        count = ($urandom_range(1) != 0) ? RS_T : 1 + int'($urandom_range(RS_T - 1));
        word  = int'($urandom_range(CW_WORDS - 1));
        pick_positions(count, WORD_SYMBOLS * word, WORD_SYMBOLS * word + WORD_SYMBOLS - 1, degree,
                       have);
        is_pattern = 1'b1;
      end
      KIND_EDGES: begin
        count = 2 + int'($urandom_range(RS_T - 2));
        degree[0] = RS_N - 1;
        degree[1] = 0;
        have = 2;
        pick_positions(count, 0, RS_N - 1, degree, have);
        is_pattern = 1'b1;
      end
      KIND_PARITY: begin
        count = 1 + int'($urandom_range(RS_T - 1));
        pick_positions(count, RS_K, RS_N - 1, degree, have);
        is_pattern = 1'b1;
      end
      KIND_LONG, KIND_LENGTH_OFF: begin
        count = 1 + int'($urandom_range(RS_T - 1));
        pick_positions(count, 0, RS_N - 1, degree, have);
      end
      KIND_OUTSIDE: begin
        count = 1 + int'($urandom_range(RS_T - 1));
        degree[0] = RS_N + int'($urandom_range(ORDER - 1 - RS_N));
        have = 1;
        pick_positions(count, 0, RS_N - 1, degree, have);
      end
      KIND_DEGREE_OVER: begin
        count = 1 + int'($urandom_range(RS_T - 2));
        pick_positions(count, 0, RS_N - 1, degree, have);
        degree[count] = RS_N + int'($urandom_range(ORDER - 1 - RS_N));
      end
      KIND_REPEATED: begin
        count = 2 + int'($urandom_range(RS_T - 2));
        pick_positions(count - 1, 0, RS_N - 1, degree, have);
        degree[count-1] = degree[0];
      end
      default: begin
        count = 0;
      end
    endcase
    k = pattern_key(
        count,
        degree,
        value,
        (kind == KIND_DEGREE_OVER) ? count + 1 : count,
        random_nonzero(),
        omega_fits
    );
    case (kind)
      KIND_LONG: k.length = RS_T + 1 + int'($urandom_range(RS_PARITY - RS_T - 1));
      KIND_LENGTH_OFF: k.length = ($urandom_range(1) != 0 || count == 1) ? count + 1 : count - 1;
      KIND_DEGREE_OVER: k.length = count;
      KIND_JUNK: begin
        int top;
        top = int'($urandom_range(RS_T));
        for (int i = 0; i <= RS_T; i++) k.lambda[i] = (i <= top) ? SYM_W'($urandom) : '0;
        for (int i = 0; i < RS_T; i++) k.omega[i] = SYM_W'($urandom);
        k.length = ($urandom_range(3) == 0) ? int'($urandom_range(RS_PARITY)) : top;
      end
      KIND_ZERO_LOCATOR: begin
        k.lambda = '0;
        for (int i = 0; i < RS_T; i++) k.omega[i] = SYM_W'($urandom);
        k.length = int'($urandom_range(RS_T));
        k.synd_zero = 1'b0;
      end
      KIND_SYND_ZERO: begin
        if ($urandom_range(1) != 0) begin
          for (int i = 0; i <= RS_T; i++) k.lambda[i] = SYM_W'($urandom);
          for (int i = 0; i < RS_T; i++) k.omega[i] = SYM_W'($urandom);
          k.length = int'($urandom_range(RS_PARITY));
        end
        k.synd_zero = 1'b1;
      end
      default: begin
      end
    endcase
    if (is_pattern && !omega_fits) begin
      fail($sformatf("reference omega of %0d errors has terms above x^14", count));
    end
    if (is_pattern && count > most_in_word && kind == KIND_ONE_WORD) most_in_word = count;
    return k;
  endfunction

  // A pattern must come back as itself, which checks the reference.
  function automatic void check_pattern(input key_t k, input result_t r);
    if (!r.correctable || r.errors != k.length) begin
      fail($sformatf(
           "reference: pattern of %0d errors gives correctable %0d with %0d errors",
           k.length,
           r.correctable,
           r.errors
           ));
    end
  endfunction

  // CHECKS
  function automatic void fail(input string message);
    failures++;
    if (failures <= SHOWN_ERRORS) $error("tb_tme_rsfec_chien: %s", message);
  endfunction

  function automatic bit list_matches(input result_t r);
    bit used  [RS_T];
    int valid;
    for (int s = 0; s < RS_T; s++) used[s] = 1'b0;
    valid = 0;
    for (int s = 0; s < RS_T; s++) begin
      bit found;
      if (!result.list_valid[s]) continue;
      valid++;
      found = 1'b0;
      for (int e = 0; e < r.entries; e++) begin
        if (!used[e] && result.list_position[s] == r.position[e] &&
            result.list_value[s] == r.value[e]) begin
          used[e] = 1'b1;
          found   = 1'b1;
          break;
        end
      end
      if (!found) return 1'b0;
    end
    return valid == r.entries;
  endfunction

  task automatic check_outputs();
    if (result.valid === 1'b1) begin
      if (expected.size() == 0 || expected[0].due != iteration) begin
        fail($sformatf("result at %0d with none due", iteration));
      end else begin
        result_t r;
        r = expected.pop_front();
        checked++;
        if (r.correctable) correctable_count++;
        else uncorrectable_count++;
        if (result.list_select !== next_list) begin
          fail($sformatf(
               "%s at %0d on list %0d, expected list %0d",
               r.kind.name(),
               iteration,
               result.list_select,
               next_list
               ));
        end
        next_list = !next_list;
        if (result.correctable !== r.correctable || int'(result.errors) != r.errors ||
            int'(result.bit_errors) != r.bit_errors || result.zero !== r.zero ||
            int'(result.offset) != r.offset) begin
          fail($sformatf(
               "%s at %0d: correctable %0d errors %0d bits %0d zero %0d offset %0d, expected %0d %0d %0d %0d %0d",
               r.kind.name(),
               iteration,
               result.correctable,
               result.errors,
               result.bit_errors,
               result.zero,
               result.offset,
               r.correctable,
               r.errors,
               r.bit_errors,
               r.zero,
               r.offset
               ));
        end
        if (have_current && iteration <= hold_end) cut_holds++;
        current = r;
        have_current = 1'b1;
        hold_end = iteration + LIST_HOLD;
      end
    end else if (expected.size() != 0 && expected[0].due == iteration) begin
      result_t r;
      r = expected.pop_front();
      fail($sformatf("%s result missing at %0d", r.kind.name(), iteration));
    end
    if (have_current && iteration <= hold_end && !list_matches(current)) begin
      fail($sformatf(
           "%s list at %0d, %0d cycles after its result, differs",
           current.kind.name(),
           iteration,
           iteration + LIST_HOLD - hold_end
           ));
    end
  endtask

  // STIMULUS
  task automatic idle_key();
    key.valid = 1'b0;
    key.lambda = 'x;
    key.omega = 'x;
    key.length = 'x;
    key.synd_zero = 1'bx;
    key.zero = 1'bx;
    key.offset = 'x;
    key.solver = 1'bx;
  endtask

  task automatic drive_key(input key_t k);
    key.valid = 1'b1;
    key.lambda = k.lambda;
    key.omega = k.omega;
    key.length = LENGTH_W'(k.length);
    key.synd_zero = k.synd_zero;
    key.zero = k.zero;
    key.offset = OFFSET_W'(k.offset);
    key.solver = 1'($urandom_range(1));
  endtask

  // Each call is one cycle. The outputs of the last edge are checked, then
  // the inputs for the next edge are set.
  task automatic step(input bit reset, input bit send, input key_t k, input kind_t kind);
    @(negedge clk);
    iteration++;
    check_outputs();
    rst_n = !reset;
    idle_key();
    if (reset) begin
      dropped += expected.size();
      expected.delete();
      have_current = 1'b0;
      next_list = 1'b0;
      reset_end = iteration + 1;
    end
    if (send) begin
      drive_key(k);
      if (reset) begin
        ignored_keys++;
      end else begin
        result_t r;
        if (iteration == reset_end) keys_after_reset++;
        r = reference(k, kind);
        r.due = iteration + LATENCY;
        expected.push_back(r);
      end
    end
  endtask

  function automatic kind_t pick_kind();
    int roll;
    roll = int'($urandom_range(99));
    if (roll < 30) return KIND_RANDOM;
    if (roll < 42) return KIND_ONE_WORD;
    if (roll < 50) return KIND_EDGES;
    if (roll < 58) return KIND_PARITY;
    if (roll < 63) return KIND_LONG;
    if (roll < 70) return KIND_OUTSIDE;
    if (roll < 76) return KIND_LENGTH_OFF;
    if (roll < 81) return KIND_DEGREE_OVER;
    if (roll < 85) return KIND_REPEATED;
    if (roll < 91) return KIND_JUNK;
    if (roll < 95) return KIND_ZERO_LOCATOR;
    return KIND_SYND_ZERO;
  endfunction

  function automatic int pick_spacing();
    int roll;
    roll = int'($urandom_range(9));
    if (roll < 4) return MIN_SPACING;
    if (roll < 7) return 21;
    return MIN_SPACING + 1 + int'($urandom_range(30));
  endfunction

  initial begin
    key_t  k;
    kind_t kind;
    bit    is_pattern;
    int    spacing;
    int    reset_at;
    int    reset_length;
    int    sent;

    build_tables();
    for (int i = 0; i < KINDS; i++) kind_count[i] = 0;
    idle_key();
    rst_n = 1'b0;
    k = make_key(KIND_RANDOM, is_pattern);
    repeat (3) step(1'b1, 1'b0, k, KIND_RANDOM);

    sent = 0;
    while (sent < CODEWORDS) begin
      kind = pick_kind();
      k = make_key(kind, is_pattern);
      if (is_pattern) check_pattern(k, reference(k, kind));
      kind_count[kind]++;
      spacing = pick_spacing();
      if (spacing == MIN_SPACING) spacing_17++;
      if (spacing == 21) spacing_21++;

      // A reset in mid-pass, sometimes on the cycle of the key itself.
      reset_at = -1;
      reset_length = 0;
      if ($urandom_range(29) == 0) begin
        reset_at = int'($urandom_range(LATENCY));
        reset_length = 1 + int'($urandom_range(2));
        resets++;
      end

      step(reset_at == 0, 1'b1, k, kind);
      for (int c = 1; c < spacing || (reset_at >= 0 && c < reset_at + reset_length); c++) begin
        step(reset_at >= 0 && c >= reset_at && c < reset_at + reset_length, 1'b0, k, kind);
      end
      sent++;
    end
    repeat (LATENCY + LIST_HOLD + 2) step(1'b0, 1'b0, k, KIND_RANDOM);
    if (expected.size() != 0) fail($sformatf("%0d results never came", expected.size()));

    $display("tb_tme_rsfec_chien: %0d results checked, %0d correctable, %0d uncorrectable",
             checked, correctable_count, uncorrectable_count);
    $display("tb_tme_rsfec_chien: %0d resets dropped %0d results, %0d keys sent in reset", resets,
             dropped, ignored_keys);
    $display("tb_tme_rsfec_chien: %0d keys in the first cycle after a reset", keys_after_reset);
    $display("tb_tme_rsfec_chien: %0d spacings of 17 cycles, %0d of 21, %0d errors in one word",
             spacing_17, spacing_21, most_in_word);
    $display("tb_tme_rsfec_chien: %0d list holds ended at R + 16 by a result 17 cycles later",
             cut_holds);
    for (int i = 0; i < KINDS; i++) begin
      kind = kind_t'(i);
      $display("tb_tme_rsfec_chien: %0d keys of kind %s", kind_count[i], kind.name());
    end
    if (failures != 0) begin
      $fatal(1, "tb_tme_rsfec_chien: FAIL, %0d mismatches", failures);
    end
    $display("tb_tme_rsfec_chien: PASS");
    $finish;
  end

endmodule
