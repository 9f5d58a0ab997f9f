// Unit testbench of the key-equation solver against error patterns and a textbook Berlekamp-Massey.
module tb_tme_rsfec_kes;

  localparam int M = 10;
  localparam int FIELD_SIZE = 1 << M;
  localparam int ORDER = FIELD_SIZE - 1;
  localparam int POLY = 'h409;
  localparam int N = 544;
  localparam int T = 15;
  localparam int TWO_T = 2 * T;
  localparam int OFFSET_W = 13;
  localparam int LATENCY = 33;
  localparam int SPACING = 17;  // closest codewords
  localparam int PATTERN_CODEWORDS = 2400;
  localparam int HEAVY_CODEWORDS = 600;
  localparam int RANDOM_CODEWORDS = 600;
  localparam int SPARSE_CODEWORDS = 300;
  localparam int WATCHDOG_CYCLES = 400_000;

  typedef logic [M-1:0] sym_t;

  typedef enum int {
    KIND_PATTERN,
    KIND_HEAVY,
    KIND_RANDOM,
    KIND_SPARSE,
    KIND_DIRECTED,
    KIND_COUNT
  } kind_t;

  typedef struct {
    kind_t               kind;
    sym_t [TWO_T-1:0]    syndrome;
    bit                  zero;
    logic [OFFSET_W-1:0] offset;
    int                  length;
    bit                  check_poly;
    sym_t [T:0]          lambda;      // lambda_0 = 1
    sym_t [T-1:0]        omega;
    int                  solver;
    longint              cycle;
  } expect_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  tme_rsfec_synd_if synd ();
  tme_rsfec_key_if key ();

  tme_rsfec_kes u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .synd (synd),
      .key  (key)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // COUNTS
  int sent[KIND_COUNT];
  int checked[KIND_COUNT];
  int poly_checked = 0;
  int length_seen[TWO_T+1];
  int solver_seen[2];
  int back_to_back = 0;
  int resets = 0;
  int dropped = 0;
  int ignored_in_reset = 0;
  int first_after_reset = 0;
  int failures = 0;
  int reference_failures = 0;
  bit done = 1'b0;

  // FIELD REFERENCE
  // Log and antilog tables, independent of the design's shift-and-add multiply.
  int gf_exp[2*ORDER];
  int gf_log[FIELD_SIZE];

  function automatic void build_tables();
    int value;
    value = 1;
    for (int i = 0; i < ORDER; i++) begin
      gf_exp[i] = value;
      gf_exp[i+ORDER] = value;
      gf_log[value] = i;
      value = value << 1;
      if ((value & FIELD_SIZE) != 0) value = value ^ POLY;
    end
  endfunction

  function automatic sym_t mul(input sym_t a, input sym_t b);
    if (a == 0 || b == 0) return '0;
    return sym_t'(gf_exp[gf_log[a]+gf_log[b]]);
  endfunction

  function automatic sym_t inv(input sym_t a);
    return sym_t'(gf_exp[(ORDER-gf_log[a])%ORDER]);
  endfunction

  function automatic sym_t alpha_pow(input int exponent);
    return sym_t'(gf_exp[exponent%ORDER]);
  endfunction

  // BERLEKAMP-MASSEY WITH INVERSIONS
  function automatic void berlekamp_massey(input sym_t syndrome[TWO_T], output int length,
                                           output sym_t locator[TWO_T+1]);
    sym_t previous[TWO_T+1];
    sym_t saved[TWO_T+1];
    sym_t delta;
    sym_t previous_delta;
    sym_t factor;
    int shift;
    foreach (locator[i]) locator[i] = '0;
    foreach (previous[i]) previous[i] = '0;
    locator[0] = sym_t'(1);
    previous[0] = sym_t'(1);
    length = 0;
    shift = 1;
    previous_delta = sym_t'(1);
    for (int r = 0; r < TWO_T; r++) begin
      delta = syndrome[r];
      for (int i = 1; i <= length; i++) delta = delta ^ mul(locator[i], syndrome[r-i]);
      if (delta == 0) begin
        shift++;
      end else begin
        saved  = locator;
        factor = mul(delta, inv(previous_delta));
        for (int i = 0; i + shift <= TWO_T; i++) begin
          locator[i+shift] = locator[i+shift] ^ mul(factor, previous[i]);
        end
        if (2 * length <= r) begin
          length = r + 1 - length;
          previous = saved;
          previous_delta = delta;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
  endfunction

  function automatic void evaluator(input sym_t syndrome[TWO_T], input sym_t [T:0] lambda,
                                    output sym_t [T-1:0] omega);
    for (int i = 0; i < T; i++) begin
      omega[i] = '0;
      for (int j = 0; j <= i; j++) omega[i] = omega[i] ^ mul(lambda[j], syndrome[i-j]);
    end
  endfunction

  // STIMULUS
  function automatic expect_t from_syndromes(input kind_t kind, input sym_t syndrome[TWO_T]);
    expect_t item;
    sym_t    locator[TWO_T+1];
    item.kind = kind;
    foreach (syndrome[i]) item.syndrome[i] = syndrome[i];
    item.zero   = 1'($urandom_range(1));
    item.offset = OFFSET_W'($urandom_range(5439));
    berlekamp_massey(syndrome, item.length, locator);
    item.check_poly = item.length <= T;
    for (int j = 0; j <= T; j++) item.lambda[j] = locator[j];
    evaluator(syndrome, item.lambda, item.omega);
    return item;
  endfunction

  // Syndromes, locator and evaluator from the errors themselves. Time index k
  // is the coefficient of x^(543-k), so its locator is alpha^(543-k).
  function automatic expect_t from_errors(input kind_t kind, input int count);
    expect_t item;
    sym_t    syndrome  [  TWO_T];
    sym_t    product   [    T+1];
    sym_t    locator   [TWO_T+1];
    int      position  [      $];
    bit      used      [      N];
    int      candidate;
    int      degree;
    sym_t    value;
    sym_t    x;
    int      bm_length;

    foreach (used[k]) used[k] = 1'b0;
    while (position.size() < count) begin
      candidate = $urandom_range(N - 1);
      if (!used[candidate]) begin
        used[candidate] = 1'b1;
        position.push_back(candidate);
      end
    end

    foreach (syndrome[i]) syndrome[i] = '0;
    foreach (product[j]) product[j] = '0;
    product[0] = sym_t'(1);
    foreach (position[e]) begin
      degree = N - 1 - position[e];
      value  = sym_t'($urandom_range(ORDER - 1) + 1);
      for (int i = 0; i < TWO_T; i++) begin
        syndrome[i] = syndrome[i] ^ mul(value, alpha_pow(degree * i));
      end
      if (count <= T) begin
        x = alpha_pow(degree);
        for (int j = T; j > 0; j--) product[j] = product[j] ^ mul(x, product[j-1]);
      end
    end

    if (count > T) return from_syndromes(kind, syndrome);

    item.kind = kind;
    foreach (syndrome[i]) item.syndrome[i] = syndrome[i];
    item.zero = 1'($urandom_range(1));
    item.offset = OFFSET_W'($urandom_range(5439));
    item.length = count;
    item.check_poly = 1'b1;
    for (int j = 0; j <= T; j++) item.lambda[j] = product[j];
    evaluator(syndrome, item.lambda, item.omega);

    // The two references must agree below 16 errors.
    berlekamp_massey(syndrome, bm_length, locator);
    if (bm_length != count) begin
      reference_failures++;
      $error("reference: %0d errors, Berlekamp-Massey length %0d", count, bm_length);
    end
    for (int j = 0; j <= T; j++) begin
      if (locator[j] != product[j]) begin
        reference_failures++;
        $error("reference: locator coefficient %0d differs between the references", j);
        break;
      end
    end
    return item;
  endfunction

  // DRIVER
  expect_t staged[$];
  expect_t pending[$];
  int solver_next = 0;
  longint last_sent = -1000;

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives in the current cycle, so it is called at a falling edge.
  task automatic drive(input expect_t item);
    synd.valid = 1'b1;
    synd.syndrome = item.syndrome;
    synd.zero = item.zero;
    synd.offset = item.offset;
    staged.push_back(item);
    if (cycle - last_sent == SPACING) back_to_back++;
    last_sent = cycle;
    @(negedge clk);
    synd.valid = 1'b0;
    synd.syndrome = '0;
  endtask

  task automatic send(input expect_t item);
    @(negedge clk);
    drive(item);
  endtask

  // Codewords are sent 17 cycles apart or more, so wait out the rest of the
  // spacing after the last one.
  task automatic send_spaced(input expect_t item, input int extra);
    int wait_cycles;
    wait_cycles = SPACING - int'(cycle - last_sent) - 1 + extra;
    if (wait_cycles > 0) idle(wait_cycles);
    send(item);
  endtask

  // Returns at the falling edge that releases the reset.
  task automatic pulse_reset(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    last_sent = -1000;
  endtask

  function automatic int random_gap();
    int pick;
    pick = $urandom_range(99);
    if (pick < 60) return 0;
    if (pick < 90) return $urandom_range(8);
    return $urandom_range(60);
  endfunction

  task automatic maybe_reset();
    expect_t item;
    sym_t    syndrome[TWO_T];
    if ($urandom_range(99) >= 3) return;
    idle($urandom_range(LATENCY + 2));
    pulse_reset($urandom_range(3) + 1);
    if ($urandom_range(1) == 0) begin
      // A codeword in the first cycle after reset.
      first_after_reset++;
      foreach (syndrome[i]) syndrome[i] = sym_t'($urandom_range(ORDER));
      item = from_syndromes(KIND_RANDOM, syndrome);
      sent[KIND_RANDOM]++;
      drive(item);
    end
  endtask

  // MONITOR
  function automatic void check_key(input expect_t item);
    sym_t scale;
    bit   bad;
    bad = 1'b0;
    if (cycle != item.cycle + LATENCY) begin
      $error("key at cycle %0d for syndromes of cycle %0d", cycle, item.cycle);
      bad = 1'b1;
    end
    if (key.offset !== item.offset || key.zero !== item.zero) begin
      $error("key offset %0d zero %0d, expected offset %0d zero %0d", key.offset, key.zero,
             item.offset, item.zero);
      bad = 1'b1;
    end
    if (key.solver !== 1'(item.solver)) begin
      $error("key from solver %0d, expected %0d", key.solver, item.solver);
      bad = 1'b1;
    end
    if (key.synd_zero !== (item.syndrome == '0)) begin
      $error("synd_zero %0d for syndromes %0s zero", key.synd_zero,
             (item.syndrome == '0) ? "all" : "not all");
      bad = 1'b1;
    end
    if (key.length !== 5'(item.length)) begin
      $error("length %0d, expected %0d (kind %0d)", key.length, item.length, item.kind);
      bad = 1'b1;
    end
    if (item.check_poly) begin
      scale = key.lambda[0];
      if (scale == '0 || $isunknown(scale)) begin
        $error("lambda_0 is %h", scale);
        bad = 1'b1;
      end else begin
        for (int j = 0; j <= T; j++) begin
          if (key.lambda[j] !== mul(scale, item.lambda[j])) begin
            $error("lambda_%0d is %h, expected %h at scale %h", j, key.lambda[j], mul(
                   scale, item.lambda[j]), scale);
            bad = 1'b1;
          end
        end
        for (int i = 0; i < T; i++) begin
          if (key.omega[i] !== mul(scale, item.omega[i])) begin
            $error("omega_%0d is %h, expected %h at scale %h", i, key.omega[i], mul(
                   scale, item.omega[i]), scale);
            bad = 1'b1;
          end
        end
      end
      poly_checked++;
    end
    if (bad) failures++;
    checked[item.kind]++;
    length_seen[item.length]++;
    solver_seen[item.solver]++;
  endfunction

  always @(posedge clk) begin
    expect_t item;
    if (synd.valid === 1'b1) begin
      item = staged.pop_front();
      if (rst_n) begin
        item.cycle  = cycle;
        item.solver = solver_next;
        solver_next = 1 - solver_next;
        pending.push_back(item);
      end else begin
        ignored_in_reset++;
      end
    end
    if (!rst_n) begin
      // A reset drops every codeword in flight, and the key shown in a reset
      // cycle is not a transfer.
      dropped += pending.size();
      pending.delete();
      solver_next = 0;
    end else begin
      if (key.valid === 1'b1) begin
        if (pending.size() == 0) begin
          $error("key at cycle %0d with no codeword in flight", cycle);
          failures++;
        end else begin
          check_key(pending.pop_front());
        end
      end else if (key.valid !== 1'b0) begin
        $error("key valid is %b at cycle %0d", key.valid, cycle);
        failures++;
      end
      if (pending.size() != 0 && cycle > pending[0].cycle + LATENCY) begin
        $error("codeword of cycle %0d lost", pending[0].cycle);
        failures++;
        void'(pending.pop_front());
      end
    end
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_tme_rsfec_kes: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // TESTS
  initial begin
    expect_t item;
    sym_t    syndrome[TWO_T];

    build_tables();
    synd.valid = 1'b0;
    synd.syndrome = '0;
    synd.zero = 1'b0;
    synd.offset = '0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    // DIRECTED
    foreach (syndrome[i]) syndrome[i] = '0;
    item = from_syndromes(KIND_DIRECTED, syndrome);
    send_spaced(item, 0);
    sent[KIND_DIRECTED]++;
    for (int i = 0; i < TWO_T; i++) begin
      foreach (syndrome[k]) syndrome[k] = '0;
      syndrome[i] = sym_t'($urandom_range(ORDER - 1) + 1);
      item = from_syndromes(KIND_DIRECTED, syndrome);
      send_spaced(item, 0);
      sent[KIND_DIRECTED]++;
    end
    for (int count = 0; count <= T; count++) begin
      item = from_errors(KIND_DIRECTED, count);
      send_spaced(item, 0);
      sent[KIND_DIRECTED]++;
    end

    // SYNDROMES DURING RESET
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    item = from_errors(KIND_DIRECTED, 3);
    send(item);
    @(negedge clk);
    rst_n = 1'b1;
    last_sent = -1000;

    // RANDOM ERROR PATTERNS
    for (int n = 0; n < PATTERN_CODEWORDS; n++) begin
      maybe_reset();
      item = from_errors(KIND_PATTERN, $urandom_range(T));
      send_spaced(item, random_gap());
      sent[KIND_PATTERN]++;
    end

    // 16 TO 30 ERRORS
    for (int n = 0; n < HEAVY_CODEWORDS; n++) begin
      maybe_reset();
      item = from_errors(KIND_HEAVY, $urandom_range(TWO_T, T + 1));
      send_spaced(item, random_gap());
      sent[KIND_HEAVY]++;
    end

    // RANDOM SYNDROMES
    for (int n = 0; n < RANDOM_CODEWORDS; n++) begin
      maybe_reset();
      foreach (syndrome[i]) syndrome[i] = sym_t'($urandom_range(ORDER));
      item = from_syndromes(KIND_RANDOM, syndrome);
      send_spaced(item, random_gap());
      sent[KIND_RANDOM]++;
    end

    // SPARSE SYNDROMES
    for (int n = 0; n < SPARSE_CODEWORDS; n++) begin
      maybe_reset();
      foreach (syndrome[i]) syndrome[i] = '0;
      repeat ($urandom_range(
          4, 1
      ))
      syndrome[$urandom_range(TWO_T-1)] = sym_t'($urandom_range(ORDER));
      item = from_syndromes(KIND_SPARSE, syndrome);
      send_spaced(item, random_gap());
      sent[KIND_SPARSE]++;
    end

    idle(LATENCY + 4);
    done = 1'b1;
  end

  // REPORT
  initial begin
    int total;
    int total_sent;
    wait (done);
    @(posedge clk);
    total = 0;
    total_sent = 0;
    foreach (checked[k]) total += checked[k];
    foreach (sent[k]) total_sent += sent[k];
    $display("tb_tme_rsfec_kes: %0d keys checked, %0d with lambda and omega", total, poly_checked);
    $display(
        "tb_tme_rsfec_kes: patterns %0d, 16 to 30 errors %0d, random %0d, sparse %0d, directed %0d",
        checked[KIND_PATTERN], checked[KIND_HEAVY], checked[KIND_RANDOM], checked[KIND_SPARSE],
        checked[KIND_DIRECTED]);
    $display("tb_tme_rsfec_kes: solver 0 %0d, solver 1 %0d, 17 cycles apart %0d", solver_seen[0],
             solver_seen[1], back_to_back);
    $display(
        "tb_tme_rsfec_kes: %0d resets, %0d codewords dropped, %0d ignored in reset, %0d sent first after reset",
        resets, dropped, ignored_in_reset, first_after_reset);
    for (int l = 0; l <= TWO_T; l++) begin
      if (length_seen[l] != 0)
        $display("tb_tme_rsfec_kes: length %0d seen %0d times", l, length_seen[l]);
    end
    if (pending.size() != 0) begin
      $error("%0d codewords still in flight at the end", pending.size());
      failures++;
    end
    if (total + dropped != total_sent) begin
      $error("%0d codewords sent, %0d checked and %0d dropped by resets", total_sent, total,
             dropped);
      failures++;
    end
    if (length_seen[T] == 0 || length_seen[T+1] == 0 || length_seen[TWO_T] == 0) begin
      $error("lengths 15, 16 and 30 were not all reached");
      failures++;
    end
    if (failures != 0 || reference_failures != 0) begin
      $fatal(1, "tb_tme_rsfec_kes: FAIL, %0d mismatches, %0d reference disagreements", failures,
             reference_failures);
    end
    $display("tb_tme_rsfec_kes: PASS");
    $finish;
  end

endmodule
