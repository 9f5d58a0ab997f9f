// Smoothed minimum of one histogram per cycle through a pipelined compare tree.
module tme_slicer_valley (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [1:0] select,  // histogram to search
    input logic [2:0][tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] histogram,
    input logic [1:0] smooth,
    output logic done,
    output logic [1:0] done_select,
    output logic [$clog2(tme_pkg::HIST_BINS)-1:0] valley
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int CENTRE = BINS / 2;
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int TRIPLE_W = COUNT_W + 2;
  localparam int SMOOTH_W = COUNT_W + 3;
  localparam int MAX_SMOOTH = 3;
  localparam int LATENCY = 5;  // sums of three, leaves, then three stages of four

  // Leaves are placed in tie order, centre first and then by distance with the lower bin
  // ahead, so a compare that keeps the left child on a tie settles every tie rule.
  function automatic int bin_of_rank(input int rank);
    int distance;
    distance = (rank + 1) / 2;
    if (rank == 0) return CENTRE;
    else if (rank % 2 == 1) return CENTRE - distance;
    else return CENTRE + distance;
  endfunction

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

  // SUMS OF THREE
  // Both smoothing stages read the bins directly. They hold still until the next window's
  // first word lands, some 27 cycles after the last read, and a flag drops the search.
  logic [BINS+2*MAX_SMOOTH-1:0][COUNT_W-1:0] first_padded;
  logic [BINS+2*MAX_SMOOTH-1:0][COUNT_W-1:0] second_padded;
  logic [BINS-1:0][TRIPLE_W-1:0] triple_q;
  logic [BINS+3:0][TRIPLE_W-1:0] triple_padded;

  logic [BINS-1:0][COUNT_W-1:0] first_histogram;
  logic [BINS-1:0][COUNT_W-1:0] second_histogram;

  // Select codes above 2 take the last histogram, to keep the mux free of undefined entries.
  assign first_histogram = (select == 2'd0) ? histogram[0] :
      (select == 2'd1) ? histogram[1] : histogram[2];
  assign second_histogram = (select_q[0] == 2'd0) ? histogram[0] :
      (select_q[0] == 2'd1) ? histogram[1] : histogram[2];
  assign first_padded = {
    {MAX_SMOOTH * COUNT_W{1'b0}}, first_histogram, {MAX_SMOOTH * COUNT_W{1'b0}}
  };
  assign second_padded = {
    {MAX_SMOOTH * COUNT_W{1'b0}}, second_histogram, {MAX_SMOOTH * COUNT_W{1'b0}}
  };
  assign triple_padded = {{2 * TRIPLE_W{1'b0}}, triple_q, {2 * TRIPLE_W{1'b0}}};

  for (genvar b = 0; b < BINS; b++) begin : g_triple
    localparam int AT = b + MAX_SMOOTH;
    always_ff @(posedge clk) begin
      triple_q[b] <= TRIPLE_W'(first_padded[AT-1]) + TRIPLE_W'(first_padded[AT]) +
          TRIPLE_W'(first_padded[AT+1]);
    end
  end

  // SMOOTHED LEAVES
  localparam int ENTRY_W = 1 + SMOOTH_W + BIN_W;

  logic [BINS-1:0][SMOOTH_W-1:0] leaf_q;
  logic [BINS-1:0][ ENTRY_W-1:0] leaf_entry;
  logic [     1:0]               smooth_q;

  always_ff @(posedge clk) begin
    smooth_q <= smooth;
  end

  for (genvar rank = 0; rank < BINS; rank++) begin : g_leaf
    localparam int B = bin_of_rank(rank);
    localparam int AT = B + MAX_SMOOTH;
    localparam int TRIPLE_AT = B + 2;

    logic [SMOOTH_W-1:0] middle;
    logic [SMOOTH_W-1:0] lower;
    logic [SMOOTH_W-1:0] upper;

    always_comb begin
      middle = SMOOTH_W'(triple_padded[TRIPLE_AT]);
      lower  = '0;
      upper  = '0;
      unique case (smooth)
        2'd0: middle = SMOOTH_W'(second_padded[AT]);
        2'd1: ;
        2'd2: begin
          lower = SMOOTH_W'(second_padded[AT-2]);
          upper = SMOOTH_W'(second_padded[AT+2]);
        end
        default: begin
          middle = SMOOTH_W'(second_padded[AT]);
          lower  = SMOOTH_W'(triple_padded[TRIPLE_AT-2]);
          upper  = SMOOTH_W'(triple_padded[TRIPLE_AT+2]);
        end
      endcase
    end

    always_ff @(posedge clk) begin
      leaf_q[rank] <= middle + lower + upper;
    end

    // Bins whose smoothing span leaves the histogram rank last.
    assign leaf_entry[rank] = {
      !((B >= int'(smooth_q)) && (B <= BINS - 1 - int'(smooth_q))), leaf_q[rank], BIN_W'(B)
    };
  end

  // COMPARE TREE
  // Minimum of four per register stage, 64 to 16 to 4 to 1. Neighbours in rank order meet
  // first and the right entry wins only when strictly smaller.
  function automatic logic [ENTRY_W-1:0] lower(input logic [ENTRY_W-1:0] left,
                                               input logic [ENTRY_W-1:0] right);
    return (right[ENTRY_W-1:BIN_W] < left[ENTRY_W-1:BIN_W]) ? right : left;
  endfunction

  function automatic logic [ENTRY_W-1:0] lowest_of_four(input logic [3:0][ENTRY_W-1:0] entry);
    return lower(lower(entry[0], entry[1]), lower(entry[2], entry[3]));
  endfunction

  logic [  15:0][ENTRY_W-1:0] quarter_q;
  logic [   3:0][ENTRY_W-1:0] sixteenth_q;
  logic [  BIN_W-1:0] valley_q;

  for (genvar j = 0; j < 16; j++) begin : g_quarter
    always_ff @(posedge clk) begin
      quarter_q[j] <= lowest_of_four(leaf_entry[4*j+:4]);
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_sixteenth
    always_ff @(posedge clk) begin
      sixteenth_q[j] <= lowest_of_four(quarter_q[4*j+:4]);
    end
  end

  always_ff @(posedge clk) begin
    valley_q <= BIN_W'(lowest_of_four(sixteenth_q));
  end

  assign valley = valley_q;

endmodule
