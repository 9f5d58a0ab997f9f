// Unit testbench of the error-count search against a direct count over the same bins.
module tb_tme_slicer_search;

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int CENTRE = BINS / 2;
  localparam int EDGE_W = 8;
  localparam int CASES = 2000;
  localparam int WINDOW_MAX = (1 << 20) + 127;  // symbols a window can hold

  typedef logic [BINS-1:0][COUNT_W-1:0] bins_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [1:0] select = '0;
  logic [2:0][BINS-1:0][COUNT_W-1:0] below = '0;
  logic [2:0][BINS-1:0][COUNT_W-1:0] above = '0;
  logic [2:0][EDGE_W-1:0] lowest_edge = '0;
  logic [2:0][EDGE_W-1:0] highest_edge = '0;
  logic [15:0] margin = '0;
  logic done;
  logic [1:0] done_select;
  logic found;
  logic [$clog2(BINS)-1:0] edge_index;

  int passed = 0;
  int failed = 0;
  int not_found = 0;
  int off_centre = 0;
  int wide_span = 0;
  int centre_tie = 0;

  tme_slicer_search #(
      .EDGE_W(EDGE_W)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .select      (select),
      .below       (below),
      .above       (above),
      .lowest_edge (lowest_edge),
      .highest_edge(highest_edge),
      .margin      (margin),
      .done        (done),
      .done_select (done_select),
      .found       (found),
      .edge_index  (edge_index)
  );

  always #1 clk = ~clk;

  // REFERENCE
  // Errors at edge e are the above-labelled symbols left of it plus the below-labelled
  // symbols right of it. Of the allowed edges with the fewest errors, the result is the
  // middle of the first and the last, an odd span rounding toward the centre. When the
  // fewest are at every allowed edge, including the first, the last and the centre, the
  // result is the centre. Returns -1 when no edge is allowed.
  function automatic int expected_edge(input bins_t low_side, input bins_t high_side,
                                       input int lowest, input int highest, input int slack);
    longint errors[BINS];
    longint fewest = 0;
    int first = -1;
    int last = -1;
    for (int e = 0; e < BINS; e++) begin
      errors[e] = 0;
      for (int b = 0; b < e; b++) errors[e] += longint'(high_side[b]);
      for (int b = e; b < BINS; b++) errors[e] += longint'(low_side[b]);
      if (e == CENTRE) errors[e] -= slack;
    end
    for (int e = 0; e < BINS; e++) begin
      if (e < lowest || e > highest) continue;
      if (first < 0 || errors[e] < fewest) begin
        fewest = errors[e];
        first  = e;
      end
    end
    if (first < 0) return -1;
    for (int e = first; e < BINS; e++) begin
      if (e >= lowest && e <= highest && errors[e] == fewest) last = e;
    end
    if (last != first) wide_span++;
    if (CENTRE >= lowest && CENTRE <= highest && errors[CENTRE] == fewest &&
        first == ((lowest < 0) ? 0 : lowest) && last == ((highest >= BINS) ? BINS - 1 : highest)) begin
      if (last != first) centre_tie++;
      return CENTRE;
    end
    if ((first + last) % 2 == 0) return (first + last) / 2;
    else if ((first + last) / 2 >= CENTRE) return (first + last) / 2;
    else return (first + last) / 2 + 1;
  endfunction

  // STIMULUS
  // Shapes: empty, flat, two level tails that crossing at a drawn bin, a single spike, random
  // small counts, and a few large bins that fill a whole window of 2**20 symbols.
  function automatic void make_bins(input int shape, output bins_t low_side,
                                    output bins_t high_side);
    int crossing = $urandom_range(BINS - 1);
    int spread = 1 + $urandom_range(12);
    int left = WINDOW_MAX;
    for (int b = 0; b < BINS; b++) begin
      int below_count = 0;
      int above_count = 0;
      int distance = b - crossing;
      case (shape)
        0: ;
        1: begin
          below_count = 40;
          above_count = 40;
        end
        2: begin
          below_count = (distance < 0) ?
              200 + $urandom_range(20) : (200 >> ((distance / spread) > 8 ? 8 : distance / spread));
          above_count = (distance >= 0) ? 200 +
              $urandom_range(20) : (200 >> ((-distance / spread) > 8 ? 8 : -distance / spread));
        end
        3: begin
          below_count = (b == crossing) ? 1000 : 0;
          above_count = (b == (crossing + spread) % BINS) ? 999 + $urandom_range(2) : 0;
        end
        4: begin
          below_count = $urandom_range(6);
          above_count = $urandom_range(6);
        end
        default: begin
          if ($urandom_range(7) == 0 && left > 0) begin
            below_count = $urandom_range(left);
            left -= below_count;
          end
          if ($urandom_range(7) == 0 && left > 0) begin
            above_count = $urandom_range(left);
            left -= above_count;
          end
        end
      endcase
      low_side[b]  = COUNT_W'(below_count);
      high_side[b] = COUNT_W'(above_count);
    end
  endfunction

  // Bounds cover full, empty and partial ranges, and ones beyond either edge.
  function automatic void draw_bounds(output int lowest, output int highest);
    case ($urandom_range(
        7
    ))
      0: begin
        lowest  = -1;
        highest = BINS;
      end
      1: begin
        lowest  = 1 + $urandom_range(BINS - 1);
        highest = lowest - 1 - $urandom_range(1);
      end
      default: begin
        lowest  = $urandom_range(BINS / 2 + 8) - 1;
        highest = BINS / 2 - 8 + $urandom_range(BINS / 2 + 8);
      end
    endcase
  endfunction

  int want [3];
  int order[3];

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < CASES; n++) begin
      bins_t low_side;
      bins_t high_side;
      int lowest;
      int highest;
      @(posedge clk);
      margin <= ($urandom_range(3) == 0) ? 16'($urandom()) : 16'($urandom_range(3));
      for (int h = 0; h < 3; h++) begin
        make_bins($urandom_range(6), low_side, high_side);
        below[h] <= low_side;
        above[h] <= high_side;
        draw_bounds(lowest, highest);
        lowest_edge[h]  <= EDGE_W'(lowest);
        highest_edge[h] <= EDGE_W'(highest);
      end
      @(posedge clk);
      for (int h = 0; h < 3; h++) begin
        order[h] = (h + n) % 3;
        want[h] = expected_edge(
            below[order[h]],
            above[order[h]],
            int'($signed(
                lowest_edge[order[h]]
            )),
            int'($signed(
                highest_edge[order[h]]
            )),
            int'(margin)
        );
      end

      // Three searches start back to back, and the bins change behind each start.
      for (int h = 0; h < 3; h++) begin
        select <= 2'(order[h]);
        start  <= 1'b1;
        @(posedge clk);
        below[order[h]] <= '0;
        above[order[h]] <= {BINS{COUNT_W'(7)}};
      end
      start <= 1'b0;

      for (int h = 0; h < 3; h++) begin
        while (!done) @(posedge clk);
        if (want[h] < 0) not_found++;
        else if (want[h] != CENTRE) off_centre++;
        if (int'(done_select) == order[h] && (found == (want[h] >= 0)) &&
            (want[h] < 0 || int'(edge_index) == want[h])) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) begin
            $error("case %0d: threshold %0d, margin %0d: found %0d edge %0d, expected %0d", n,
                   order[h], margin, found, edge_index, want[h]);
          end
        end
        @(posedge clk);
      end
    end
    $display("tb_tme_slicer_search: %0d with no allowed edge, %0d off the centre, %0d tied spans, %0d flat spans kept at the centre",
             not_found, off_centre, wide_span, centre_tie);
    $display("tb_tme_slicer_search: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tme_slicer_search: %0d searches differ", failed);
    if (not_found == 0 || off_centre < CASES || wide_span < CASES / 4 || centre_tie < CASES / 40)
      $fatal(1, "tb_tme_slicer_search: corners not reached");
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "tb_tme_slicer_search: watchdog");
  end

endmodule
