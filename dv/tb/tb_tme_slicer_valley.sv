// Unit testbench of the valley search against a direct search of the same histogram.
module tb_tme_slicer_valley;

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int CENTRE = BINS / 2;
  localparam int CASES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [1:0] select = '0;
  logic [2:0][BINS-1:0][COUNT_W-1:0] histogram = '0;
  logic [1:0] smooth = '0;
  logic done;
  logic [1:0] done_select;
  logic [$clog2(BINS)-1:0] valley;

  int passed = 0;
  int failed = 0;

  tme_slicer_valley u_valley (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .select     (select),
      .histogram  (histogram),
      .smooth     (smooth),
      .done       (done),
      .done_select(done_select),
      .valley     (valley)
  );

  always #1 clk = ~clk;

  // REFERENCE
  // Smoothed sums over [W, BINS-1-W], minimum first, then nearest the centre,
  // then the lower bin.
  function automatic int expected_valley(input logic [BINS-1:0][COUNT_W-1:0] counts, input int width);
    longint best_sum = -1;
    int best = CENTRE;
    for (int b = width; b <= BINS - 1 - width; b++) begin
      longint sum = 0;
      int distance = (b > CENTRE) ? b - CENTRE : CENTRE - b;
      int best_distance = (best > CENTRE) ? best - CENTRE : CENTRE - best;
      for (int k = -width; k <= width; k++) sum += counts[b+k];
      if (best_sum < 0 || sum < best_sum ||
          (sum == best_sum && (distance < best_distance ||
                               (distance == best_distance && b < best)))) begin
        best_sum = sum;
        best = b;
      end
    end
    return best;
  endfunction

  // STIMULUS
  // Shapes that reach the corners: flat, empty, a single low bin anywhere
  // (edges included), a slope down to either edge, random counts and saturated counts.
  function automatic logic [BINS-1:0][COUNT_W-1:0] make_histogram(input int shape);
    logic [BINS-1:0][COUNT_W-1:0] counts;
    automatic int low = $urandom_range(BINS - 1);
    for (int b = 0; b < BINS; b++) begin
      case (shape)
        0: counts[b] = COUNT_W'(100);
        1: counts[b] = '0;
        2: counts[b] = (b == low) ? COUNT_W'(3) : COUNT_W'(50 + $urandom_range(3));
        3: counts[b] = COUNT_W'(10 + 2 * b);
        4: counts[b] = COUNT_W'(10 + 2 * (BINS - 1 - b));
        5: counts[b] = COUNT_W'($urandom_range(8));
        6: counts[b] = {COUNT_W{1'b1}} - COUNT_W'($urandom_range(2));
        default: counts[b] = COUNT_W'($urandom_range(1 << 20));
      endcase
    end
    return counts;
  endfunction

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < CASES; n++) begin
      automatic int which = $urandom_range(2);
      automatic int want;
      for (int h = 0; h < 3; h++) histogram[h] = make_histogram($urandom_range(7));
      @(posedge clk);
      select <= 2'(which);
      smooth <= 2'($urandom_range(3));
      start  <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      while (!done) @(posedge clk);
      want = expected_valley(histogram[which], int'(smooth));
      if (int'(valley) == want && int'(done_select) == which) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 5) begin
          $error("case %0d: histogram %0d, smooth %0d: valley %0d, expected %0d", n, which,
                 smooth, valley, want);
        end
      end
    end
    $display("tb_tme_slicer_valley: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tme_slicer_valley: %0d searches differ", failed);
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "tb_tme_slicer_valley: watchdog");
  end

endmodule
