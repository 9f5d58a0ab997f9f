// MLSE table adaptation with the gain reference held by T[0][0] and T[0][3].
module tme_adapt_table #(
    parameter  int                                           ADC_W       = 8,
    parameter  int                                           MAX_POS     = 8,
    parameter  logic [tme_pkg::TABLE_ENTRIES-1:0][ADC_W+3:0] RESET_TABLE = '0,
    localparam int                                           Y_W         = ADC_W + 4,
    localparam int                                           ENTRIES     = tme_pkg::TABLE_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic [MAX_POS-1:0][Y_W-1:0] error_19,
    input logic [MAX_POS-1:0][    1:0] decision_19,
    input logic [MAX_POS-1:0][    1:0] previous_19,
    input logic [MAX_POS-1:0]          active_19,

    input logic [4:0] step_21,

    input logic                        update_23,  // valid, not frozen, enabled
    input logic                        reload_23,
    input logic [ENTRIES-1:0][Y_W-1:0] init_table, // read at the flagged word only

    output logic [ENTRIES-1:0][Y_W-1:0] table_25  // T after the word at stage 25
);

  localparam int AF = tme_pkg::AF;
  localparam int TREE = tme_pkg::MAX_POS_BUILT;
  localparam int SUM_W = Y_W + $clog2(TREE) + 1;  // room for g[0][0] + g[0][3]
  localparam int ACC_W = Y_W + AF;
  localparam int DELTA_W = SUM_W + AF;
  localparam int NEXT_W = DELTA_W + 2;
  localparam int GAIN_LOW = 0;  // T[0][0]
  localparam int GAIN_HIGH = 3;  // T[0][3]

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  logic signed [SUM_W-1:0] term   [ENTRIES][TREE];
  logic signed [SUM_W-1:0] half_20[ENTRIES][   2];
  logic signed [SUM_W-1:0] sum_21 [ENTRIES];

  // POSITION TERMS
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < TREE; i++) begin
        term[e][i] = '0;
      end
    end
    for (int i = 0; i < MAX_POS; i++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (active_19[i] && ({previous_19[i], decision_19[i]} == 4'(e))) begin
          term[e][i] = SUM_W'($signed(error_19[i]));
        end
      end
    end
  end

  // POSITION SUMS
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      half_20[e][0] <= (term[e][0] + term[e][1]) + (term[e][2] + term[e][3]);
      half_20[e][1] <= (term[e][4] + term[e][5]) + (term[e][6] + term[e][7]);
      sum_21[e] <= half_20[e][0] + half_20[e][1];
    end
  end

  // STEPS
  // T[0][0] and T[0][3] take one step from their summed gradients, so their
  // difference never moves.
  logic signed [SUM_W-1:0] gradient_21[ENTRIES];
  logic signed [DELTA_W-1:0] delta_22[ENTRIES];
  logic signed [DELTA_W-1:0] delta_23[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      gradient_21[e] = sum_21[e];
    end
    gradient_21[GAIN_LOW]  = sum_21[GAIN_LOW] + sum_21[GAIN_HIGH];
    gradient_21[GAIN_HIGH] = sum_21[GAIN_LOW] + sum_21[GAIN_HIGH];
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      delta_22[e] <= (DELTA_W'(gradient_21[e]) <<< AF) >>> step_21;
    end
    delta_23 <= delta_22;
  end

  // ACCUMULATORS
  logic signed [ACC_W-1:0] accumulator[ENTRIES];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic signed [ ACC_W-1:0] base;
    logic signed [NEXT_W-1:0] sum;
    logic signed [ ACC_W-1:0] next;

    always_comb begin
      base = reload_23 ? {init_table[e], {AF{1'b0}}} : accumulator[e];
      sum  = NEXT_W'(base) - NEXT_W'(delta_23[e]);

      if (!update_23) begin
        next = base;
      end else if (sum > NEXT_W'(ACC_MAX)) begin
        next = ACC_MAX;
      end else if (sum < NEXT_W'(ACC_MIN)) begin
        next = ACC_MIN;
      end else begin
        next = sum[ACC_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accumulator[e] <= {RESET_TABLE[e], {AF{1'b0}}};
      end else begin
        accumulator[e] <= next;
      end
    end

    always_ff @(posedge clk) begin
      table_25[e] <= accumulator[e][AF+:Y_W];
    end
  end

endmodule
