// Error-count minimum of one threshold's labelled or mirrored bins per cycle.
module tme_slicer_search #(
    parameter int EDGE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [1:0] select,  // threshold to search
    input logic [2:0][tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] below,
    input logic [2:0][tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] above,
    input logic [2:0][EDGE_W-1:0] lowest_edge,  // signed, first allowed edge
    input logic [2:0][EDGE_W-1:0] highest_edge,  // signed, last allowed edge
    input logic [15:0] margin,
    output logic done,
    output logic [1:0] done_select,
    output logic found,  // an allowed edge exists
    output logic [$clog2(tme_pkg::HIST_BINS)-1:0] edge_index
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int CENTRE = BINS / 2;
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int SUM_W = COUNT_W + 2;  // a window holds fewer than 2**21 symbols
  localparam int LEVELS = BIN_W;
  localparam int LATENCY = 3 + LEVELS + 4;  // select, difference, prefix, leaves, tree, middle
  localparam int EDGE_MAX = BINS - 1;

  // CONTROL PIPELINE
  logic [LATENCY-1:0]      valid_q;
  logic [LATENCY-1:0][1:0] select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    select_q <= {select_q[LATENCY-2:0], select};
  end

  assign done = valid_q[LATENCY-1];
  assign done_select = select_q[LATENCY-1];

  // SELECT
  // The chosen arrays are registered ahead of any adder, which keeps the select mux out
  // of the difference stage.
  logic [BINS-1:0][COUNT_W-1:0] below_q;
  logic [BINS-1:0][COUNT_W-1:0] above_q;
  logic signed [EDGE_W-1:0] lowest_q[LEVELS+2];
  logic signed [EDGE_W-1:0] highest_q[LEVELS+2];

  always_ff @(posedge clk) begin
    case (select)
      2'd0: begin
        below_q <= below[0];
        above_q <= above[0];
        lowest_q[0] <= lowest_edge[0];
        highest_q[0] <= highest_edge[0];
      end
      2'd1: begin
        below_q <= below[1];
        above_q <= above[1];
        lowest_q[0] <= lowest_edge[1];
        highest_q[0] <= highest_edge[1];
      end
      default: begin
        below_q <= below[2];
        above_q <= above[2];
        lowest_q[0] <= lowest_edge[2];
        highest_q[0] <= highest_edge[2];
      end
    endcase
  end

  for (genvar s = 1; s < LEVELS + 2; s++) begin : g_edge_pipe
    always_ff @(posedge clk) begin
      lowest_q[s]  <= lowest_q[s-1];
      highest_q[s] <= highest_q[s-1];
    end
  end

  // DIFFERENCE PER BIN
  logic [BINS-1:0][SUM_W-1:0] prefix_q[LEVELS+1];

  for (genvar b = 0; b < BINS; b++) begin : g_difference
    always_ff @(posedge clk) begin
      prefix_q[0][b] <= SUM_W'($signed({1'b0, above_q[b]}) - $signed({1'b0, below_q[b]}));
    end
  end

  // PREFIX SUMS
  // One Kogge-Stone level per stage. After the last level entry b holds the sum over bins
  // 0 to b, which is the estimate at edge b + 1.
  for (genvar level = 0; level < LEVELS; level++) begin : g_prefix
    localparam int SPAN = 1 << level;
    for (genvar b = 0; b < BINS; b++) begin : g_entry
      if (b >= SPAN) begin : g_add
        always_ff @(posedge clk) begin
          prefix_q[level+1][b] <= prefix_q[level][b] + prefix_q[level][b-SPAN];
        end
      end else begin : g_keep
        always_ff @(posedge clk) begin
          prefix_q[level+1][b] <= prefix_q[level][b];
        end
      end
    end
  end

  // LEAVES
  // An entry is the key (not allowed, then the estimate with its sign bit flipped so that
  // an unsigned compare orders it), a flag set when the allowed centre reaches it, and the
  // lowest and highest edge that reach it.
  localparam int KEY_W = 1 + SUM_W;
  localparam int ENTRY_W = KEY_W + 1 + 2 * BIN_W;
  localparam int CENTRE_BIT = 2 * BIN_W;

  logic [BINS-1:0][ENTRY_W-1:0] leaf_q;
  logic [15:0] margin_q;
  logic [3:0][BIN_W-1:0] range_first_q;  // allowed edges inside 0 to 63, one per tree stage
  logic [3:0][BIN_W-1:0] range_last_q;

  always_ff @(posedge clk) begin
    margin_q <= margin;
  end

  always_ff @(posedge clk) begin
    range_first_q[0] <= (lowest_q[LEVELS+1] < 0) ? '0 : lowest_q[LEVELS+1][BIN_W-1:0];
    range_last_q[0] <= (highest_q[LEVELS+1] > EDGE_W'(EDGE_MAX)) ?
        BIN_W'(EDGE_MAX) : highest_q[LEVELS+1][BIN_W-1:0];
    range_first_q[3:1] <= range_first_q[2:0];
    range_last_q[3:1] <= range_last_q[2:0];
  end

  for (genvar e = 0; e < BINS; e++) begin : g_leaf
    logic signed [SUM_W-1:0] estimate;
    logic signed [SUM_W-1:0] value;
    logic                    allowed;

    if (e == 0) begin : g_first
      assign estimate = '0;
    end else begin : g_later
      assign estimate = prefix_q[LEVELS][e-1];
    end

    if (e == CENTRE) begin : g_margin
      assign value = estimate - SUM_W'($signed({1'b0, margin_q}));
    end else begin : g_plain
      assign value = estimate;
    end

    assign allowed = (lowest_q[LEVELS+1] <= $signed(
        EDGE_W'(e)
    )) && (highest_q[LEVELS+1] >= $signed(
        EDGE_W'(e)
    ));

    always_ff @(posedge clk) begin
      leaf_q[e] <= {
        !allowed, ~value[SUM_W-1], value[SUM_W-2:0], allowed && (e == CENTRE), BIN_W'(e), BIN_W'(e)
      };
    end
  end

  // COMPARE TREE
  // Entries meet in edge order, four per register stage, 64 to 16 to 4 to 1. Equal keys
  // merge into one span, so the root holds the first and the last edge of the minimum and
  // whether the centre is one of them.
  function automatic logic [ENTRY_W-1:0] lower(input logic [ENTRY_W-1:0] left,
                                               input logic [ENTRY_W-1:0] right);
    logic [KEY_W-1:0] left_key;
    logic [KEY_W-1:0] right_key;
    left_key  = left[ENTRY_W-1:CENTRE_BIT+1];
    right_key = right[ENTRY_W-1:CENTRE_BIT+1];
    if (right_key < left_key) return right;
    else if (left_key < right_key) return left;
    else
      return {
        left_key, left[CENTRE_BIT] || right[CENTRE_BIT], left[2*BIN_W-1:BIN_W], right[BIN_W-1:0]
      };
  endfunction

  function automatic logic [ENTRY_W-1:0] lowest_of_four(input logic [3:0][ENTRY_W-1:0] entry);
    return lower(lower(entry[0], entry[1]), lower(entry[2], entry[3]));
  endfunction

  logic [15:0][ENTRY_W-1:0] quarter_q;
  logic [3:0][ENTRY_W-1:0] sixteenth_q;
  logic [ENTRY_W-1:0] best_q;

  for (genvar j = 0; j < 16; j++) begin : g_quarter
    always_ff @(posedge clk) begin
      quarter_q[j] <= lowest_of_four(leaf_q[4*j+:4]);
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_sixteenth
    always_ff @(posedge clk) begin
      sixteenth_q[j] <= lowest_of_four(quarter_q[4*j+:4]);
    end
  end

  always_ff @(posedge clk) begin
    best_q <= lowest_of_four(sixteenth_q);
  end

  // MIDDLE OF THE MINIMUM
  // An odd span rounds toward the centre edge. A minimum over every allowed edge is flat,
  // and then the centre keeps the threshold.
  logic [BIN_W:0] span_sum;
  logic [BIN_W-1:0] half_down;
  logic [BIN_W-1:0] middle;
  logic flat;
  logic found_q;
  logic [BIN_W-1:0] middle_q;

  assign span_sum = (BIN_W + 1)'(best_q[2*BIN_W-1:BIN_W]) + (BIN_W + 1)'(best_q[BIN_W-1:0]);
  assign half_down = span_sum[BIN_W:1];
  assign middle = (span_sum[0] && (half_down < BIN_W'(CENTRE))) ? half_down + BIN_W'(1) : half_down;
  assign flat = best_q[CENTRE_BIT] && (best_q[2*BIN_W-1:BIN_W] == range_first_q[3])
      && (best_q[BIN_W-1:0] == range_last_q[3]);

  always_ff @(posedge clk) begin
    found_q  <= !best_q[ENTRY_W-1];
    middle_q <= flat ? BIN_W'(CENTRE) : middle;
  end

  assign found = found_q;
  assign edge_index = middle_q;

endmodule
