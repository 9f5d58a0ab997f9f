// FFE gradient products, position sums and step scaling for every tap.
module tme_adapt_gradient #(
    parameter  int NTAPS   = 31,
    parameter  int ADC_W   = 8,
    parameter  int COEF_W  = 12,
    parameter  int MAX_POS = 8,
    localparam int DELTA_W = COEF_W + tme_pkg::AF + 2
) (
    input  logic                                                clk,
    input  logic          [MAX_POS-1:0][  ADC_W+3:0]            factor_21,
    input  logic          [MAX_POS-1:0][  NTAPS-1:0][ADC_W+3:0] regressor_21,
    input  tme_pkg::alg_e                                       alg_24,
    input  logic          [        4:0]                         step_24,
    output logic          [  NTAPS-1:0][DELTA_W-1:0]            delta_25
);

  localparam int Y_W = ADC_W + 4;
  localparam int TREE = tme_pkg::MAX_POS_BUILT;
  localparam int V_W = ADC_W + 4;
  localparam int PRODUCT_W = Y_W + V_W;
  localparam int SUM_W = PRODUCT_W + $clog2(TREE);
  localparam int CF = COEF_W - 2;

  // STEP SCALE PER ALGORITHM
  localparam int SHIFT_LMS = COEF_W + 18 - 2 * ADC_W;
  localparam int SHIFT_LMF = SHIFT_LMS + 1;
  localparam int SHIFT_SIGN_SIGN = CF + tme_pkg::AF;
  localparam int SHIFT_THRESHOLD = CF + tme_pkg::AF - ADC_W + 1;
  localparam int WIDE_W = SUM_W + SHIFT_SIGN_SIGN;

  localparam logic signed [DELTA_W-1:0] DELTA_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam logic signed [DELTA_W-1:0] DELTA_MIN = {1'b1, {(DELTA_W - 1) {1'b0}}};

  for (genvar j = 0; j < NTAPS; j++) begin : g_tap

    logic signed [PRODUCT_W-1:0] product_22[TREE];
    logic signed [    SUM_W-1:0] half_23   [   2];
    logic signed [    SUM_W-1:0] sum_24;
    logic signed [   WIDE_W-1:0] scaled;
    logic signed [   WIDE_W-1:0] stepped;

    // PRODUCTS
    // Positions above MAX_POS enter the tree as zero and are removed in synthesis.
    for (genvar i = 0; i < TREE; i++) begin : g_product
      if (i < MAX_POS) begin : g_built
        always_ff @(posedge clk) begin
          product_22[i] <= PRODUCT_W'($signed(factor_21[i])) *
              PRODUCT_W'($signed(regressor_21[i][j]));
        end
      end else begin : g_unbuilt
        assign product_22[i] = '0;
      end
    end

    // POSITION SUM
    always_ff @(posedge clk) begin
      half_23[0] <= (SUM_W'(product_22[0]) + SUM_W'(product_22[1]))
                  + (SUM_W'(product_22[2]) + SUM_W'(product_22[3]));
      half_23[1] <= (SUM_W'(product_22[4]) + SUM_W'(product_22[5]))
                  + (SUM_W'(product_22[6]) + SUM_W'(product_22[7]));
      sum_24 <= half_23[0] + half_23[1];
    end

    // STEP AND CLAMP
    always_comb begin
      unique case (alg_24)
        tme_pkg::ALG_LMS: scaled = WIDE_W'(sum_24) <<< SHIFT_LMS;
        tme_pkg::ALG_LMF: scaled = WIDE_W'(sum_24) <<< SHIFT_LMF;
        tme_pkg::ALG_SIGN_SIGN: scaled = WIDE_W'(sum_24) <<< SHIFT_SIGN_SIGN;
        default: scaled = WIDE_W'(sum_24) <<< SHIFT_THRESHOLD;
      endcase
      stepped = scaled >>> step_24;
    end

    always_ff @(posedge clk) begin
      if (stepped > WIDE_W'(DELTA_MAX)) begin
        delta_25[j] <= DELTA_MAX;
      end else if (stepped < WIDE_W'(DELTA_MIN)) begin
        delta_25[j] <= DELTA_MIN;
      end else begin
        delta_25[j] <= stepped[DELTA_W-1:0];
      end
    end

  end

endmodule
