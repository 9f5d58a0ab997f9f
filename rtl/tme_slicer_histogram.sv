// Labelled or mirrored bin counters of one threshold, fed with every symbol of a counted word.
module tme_slicer_histogram #(
    parameter int P     = 8,
    parameter int X_W   = 13,
    parameter int Y_W   = 12,
    parameter int INDEX = 0    // threshold number, a label above it counts as above
) (
    input logic clk,
    input logic rst_n,
    input logic count,  // word enters the window
    input logic first,  // word opens the window
    input logic labelled,
    input logic [P*X_W-1:0] slicer_in,
    input logic [2*P-1:0] decision,
    input logic [2*P-1:0] label,
    input logic [1:0] lower_symbol,
    input logic [1:0] upper_symbol,
    input logic signed [Y_W-1:0] centre,
    input logic signed [Y_W+1:0] lower_mirror,  // 2*L_lo - t
    input logic signed [Y_W+1:0] upper_mirror,  // 2*L_hi - t
    input logic [2:0] bin_shift,
    output logic [tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] below,
    output logic [tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] above,
    output logic occupied
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int OFFSET_W = X_W + 2;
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
  logic [P-1:0]            side_q;  // 1 for above
  logic [P-1:0]            own_q;  // inside the threshold's own 64 bins

  // The scaled offset lands in a bin when it fits six signed bits.
  function automatic logic in_range(input logic [OFFSET_W-BIN_W:0] upper);
    return (upper == '0) || (upper == '1);
  endfunction

  for (genvar k = 0; k < P; k++) begin : g_symbol
    logic signed [X_W-1:0] sample;
    logic [1:0] symbol;
    logic [1:0] reference;
    logic signed [OFFSET_W-1:0] own_offset;
    logic [OFFSET_W-BIN_W:0] own_upper;
    logic signed [OFFSET_W-1:0] offset;
    logic signed [OFFSET_W-1:0] scaled;
    logic take;
    logic side;

    assign sample = slicer_in[k*X_W+:X_W];
    assign symbol = decision[2*k+:2];
    assign reference = label[2*k+:2];
    assign own_offset = OFFSET_W'(sample) - OFFSET_W'(centre);
    assign own_upper = (OFFSET_W - BIN_W + 1)'((own_offset >>> bin_shift) >>> (BIN_W - 1));

    // Decision-directed symbols are mirrored about their own level target.
    always_comb begin
      offset = own_offset;
      side   = (reference > 2'(INDEX));
      take   = 1'b1;
      if (!labelled) begin
        if (symbol == lower_symbol) begin
          offset = OFFSET_W'(lower_mirror) - OFFSET_W'(sample);
          side   = 1'b0;
        end else begin
          offset = OFFSET_W'(upper_mirror) - OFFSET_W'(sample);
          side   = 1'b1;
          take   = (symbol == upper_symbol);
        end
      end
    end

    assign scaled = offset >>> bin_shift;

    always_ff @(posedge clk) begin
      index_q[k] <= {~scaled[BIN_W-1], scaled[BIN_W-2:0]};
      hit_q[k]   <= take && in_range(scaled[OFFSET_W-1:BIN_W-1]);
      side_q[k]  <= side;
      own_q[k]   <= in_range(own_upper);
    end
  end

  // DECODE AND GROUP COUNTS
  logic [1:0][BINS-1:0][GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic occupied_word_q;
  logic occupied_pipe_q;

  always_ff @(posedge clk) begin
    occupied_word_q <= |own_q;
    occupied_pipe_q <= occupied_word_q;
  end

  for (genvar a = 0; a < 2; a++) begin : g_array
    for (genvar b = 0; b < BINS; b++) begin : g_bin
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        localparam int FIRST = g * GROUP;
        localparam int SIZE = (P - FIRST < GROUP) ? P - FIRST : GROUP;

        logic [SIZE-1:0] match;
        logic [$clog2(SIZE+1)-1:0] total;

        for (genvar k = 0; k < SIZE; k++) begin : g_match
          assign match[k] = hit_q[FIRST+k] && (side_q[FIRST+k] == 1'(a))
              && (index_q[FIRST+k] == BIN_W'(b));
        end

        tme_slicer_sum_tree #(
            .N   (SIZE),
            .IN_W(1)
        ) u_count (
            .operand(match),
            .sum    (total)
        );

        always_ff @(posedge clk) begin
          group_count_q[a][b][g] <= GROUP_COUNT_W'(total);
        end
      end
    end
  end

  // WORD COUNTS
  logic [1:0][BINS-1:0][WORD_COUNT_W-1:0] word_count_q;

  for (genvar a = 0; a < 2; a++) begin : g_word_array
    for (genvar b = 0; b < BINS; b++) begin : g_word
      logic [WORD_COUNT_W-1:0] total;

      tme_slicer_sum_tree #(
          .N    (GROUPS),
          .IN_W (GROUP_COUNT_W),
          .OUT_W(WORD_COUNT_W)
      ) u_sum (
          .operand(group_count_q[a][b]),
          .sum    (total)
      );

      always_ff @(posedge clk) begin
        word_count_q[a][b] <= total;
      end
    end
  end

  // SATURATING BINS
  logic [1:0][BINS-1:0][COUNT_W-1:0] bin_count_q;

  for (genvar a = 0; a < 2; a++) begin : g_counter_array
    for (genvar b = 0; b < BINS; b++) begin : g_counter
      logic [COUNT_W:0] sum;

      assign sum = {1'b0, bin_count_q[a][b]} + (COUNT_W + 1)'(word_count_q[a][b]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          bin_count_q[a][b] <= '0;
        end else if (count_q[STAGES-1]) begin
          if (first_q[STAGES-1]) begin
            bin_count_q[a][b] <= COUNT_W'(word_count_q[a][b]);
          end else if (sum[COUNT_W]) begin
            bin_count_q[a][b] <= '1;
          end else begin
            bin_count_q[a][b] <= sum[COUNT_W-1:0];
          end
        end
      end
    end
  end

  assign below = bin_count_q[0];
  assign above = bin_count_q[1];

  // OCCUPIED FLAG
  logic occupied_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= 1'b0;
    end else if (count_q[STAGES-1]) begin
      occupied_q <= occupied_pipe_q || (occupied_q && !first_q[STAGES-1]);
    end
  end

  assign occupied = occupied_q;

endmodule
