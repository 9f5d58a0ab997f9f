// Bin counters of one threshold, fed with every symbol of a counted word.
module tme_slicer_histogram #(
    parameter int P   = 8,
    parameter int X_W = 13,
    parameter int Y_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic count,  // word enters the window
    input logic first,  // word opens the window
    input logic [P*X_W-1:0] slicer_in,
    input logic signed [Y_W-1:0] centre,
    input logic [2:0] bin_shift,
    output logic [tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] bin_count
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int OFFSET_W = X_W + 1;
  localparam int GROUP = 32;  // symbols per first-stage population count
  localparam int GROUP_SIZE = (P < GROUP) ? P : GROUP;
  localparam int GROUPS = (P + GROUP - 1) / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP_SIZE + 1);
  localparam int WORD_COUNT_W = $clog2(P + 1);
  localparam int STAGES = 3;

  // CONTROL PIPELINE
  logic [STAGES-1:0] count_q;
  logic [STAGES-1:0] first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      first_q <= '0;
    end else begin
      count_q <= {count_q[STAGES-2:0], count};
      first_q <= {first_q[STAGES-2:0], first};
    end
  end

  // BIN INDEX PER SYMBOL
  logic [P-1:0][BIN_W-1:0] index_q;
  logic [P-1:0]            hit_q;

  for (genvar k = 0; k < P; k++) begin : g_symbol
    logic signed [         X_W-1:0] sample;
    logic signed [    OFFSET_W-1:0] offset;
    logic signed [    OFFSET_W-1:0] scaled;
    logic        [OFFSET_W-BIN_W:0] upper;

    assign sample = slicer_in[k*X_W+:X_W];
    assign offset = OFFSET_W'(sample) - OFFSET_W'(centre);
    assign scaled = offset >>> bin_shift;
    assign upper  = scaled[OFFSET_W-1:BIN_W-1];

    always_ff @(posedge clk) begin
      index_q[k] <= {~scaled[BIN_W-1], scaled[BIN_W-2:0]};
      hit_q[k]   <= (upper == '0) || (upper == '1);
    end
  end

  // DECODE AND GROUP COUNTS
  logic [BINS-1:0][GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;

  for (genvar b = 0; b < BINS; b++) begin : g_bin
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int FIRST = g * GROUP;
      localparam int SIZE = (P - FIRST < GROUP) ? P - FIRST : GROUP;

      logic [SIZE-1:0] match;
      logic [$clog2(SIZE+1)-1:0] total;

      for (genvar k = 0; k < SIZE; k++) begin : g_match
        assign match[k] = hit_q[FIRST+k] && (index_q[FIRST+k] == BIN_W'(b));
      end

      tme_slicer_sum_tree #(
          .N   (SIZE),
          .IN_W(1)
      ) u_count (
          .operand(match),
          .sum    (total)
      );

      always_ff @(posedge clk) begin
        group_count_q[b][g] <= GROUP_COUNT_W'(total);
      end
    end
  end

  // WORD COUNTS
  logic [BINS-1:0][WORD_COUNT_W-1:0] word_count_q;

  for (genvar b = 0; b < BINS; b++) begin : g_word
    logic [WORD_COUNT_W-1:0] total;

    tme_slicer_sum_tree #(
        .N    (GROUPS),
        .IN_W (GROUP_COUNT_W),
        .OUT_W(WORD_COUNT_W)
    ) u_sum (
        .operand(group_count_q[b]),
        .sum    (total)
    );

    always_ff @(posedge clk) begin
      word_count_q[b] <= total;
    end
  end

  // SATURATING BINS
  for (genvar b = 0; b < BINS; b++) begin : g_counter
    logic [COUNT_W:0] sum;

    assign sum = {1'b0, bin_count[b]} + (COUNT_W + 1)'(word_count_q[b]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bin_count[b] <= '0;
      end else if (count_q[STAGES-1]) begin
        if (first_q[STAGES-1]) begin
          bin_count[b] <= COUNT_W'(word_count_q[b]);
        end else if (sum[COUNT_W]) begin
          bin_count[b] <= '1;
        end else begin
          bin_count[b] <= sum[COUNT_W-1:0];
        end
      end
    end
  end

endmodule
