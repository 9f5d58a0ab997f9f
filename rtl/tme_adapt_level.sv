// DFE tap and inner level adaptation.
module tme_adapt_level #(
    parameter  int                                 ADC_W       = 8,
    parameter  int                                 MAX_POS     = 8,
    parameter  logic [tme_pkg::B_W-1:0]            RESET_TAP   = '0,
    parameter  logic [             1:0][ADC_W+3:0] RESET_INNER = '0,
    localparam int                                 Y_W         = ADC_W + 4
) (
    input logic clk,
    input logic rst_n,

    input logic [MAX_POS-1:0][Y_W-1:0] error_19,
    input logic [MAX_POS-1:0][    1:0] decision_19,
    input logic [MAX_POS-1:0][    1:0] previous_19,
    input logic [MAX_POS-1:0]          active_19,

    input logic [Y_W-1:0] outer_low_21,   // L0
    input logic [Y_W-1:0] outer_high_21,  // L3
    input logic [    4:0] step_level_21,

    input logic                update_level_23,  // valid, not frozen, PAM4, enabled
    input logic                reload_23,
    input logic [1:0][Y_W-1:0] init_inner,       // read at the flagged word only

    input logic [4:0] step_tap_24,

    input logic                    update_tap_25,  // valid, not frozen, enabled
    input logic                    reload_25,
    input logic [tme_pkg::B_W-1:0] init_tap,       // read at a reload or a load only

    output logic [             1:0][Y_W-1:0] inner_25,  // L1, L2 after the word at stage 25
    output logic [tme_pkg::B_W-1:0]          tap
);

  localparam int AF = tme_pkg::AF;
  localparam int TREE = tme_pkg::MAX_POS_BUILT;
  localparam int SUM_W = Y_W + $clog2(TREE);
  localparam int PRODUCT_W = Y_W + SUM_W;
  localparam int TERM_W = PRODUCT_W + 2;
  localparam int BSH = tme_pkg::BF + AF - 2 * ADC_W - 3;  // half the FFE step, see the tap update
  localparam int LEVEL_ACC_W = Y_W + AF;
  localparam int LEVEL_DELTA_W = SUM_W + AF;
  localparam int LEVEL_SUM_W = LEVEL_DELTA_W + 2;
  localparam int TAP_ACC_W = tme_pkg::B_W + AF;
  localparam int TAP_DELTA_W = TERM_W + BSH;
  localparam int TAP_SUM_W = TAP_DELTA_W + 2;

  localparam logic signed [LEVEL_ACC_W-1:0] LEVEL_MAX = {1'b0, {(LEVEL_ACC_W - 1) {1'b1}}};
  localparam logic signed [LEVEL_ACC_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_ACC_W - 1) {1'b0}}};
  localparam logic signed [TAP_ACC_W-1:0] TAP_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] TAP_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};

  // Sums 0 to 3 gather e_p by the previous decision (tap), 4 and 5 by the
  // decision being 1 or 2 (levels).
  localparam int SUMS = 6;

  logic signed [SUM_W-1:0] term[SUMS][TREE];
  logic signed [SUM_W-1:0] half_20[SUMS][2];
  logic signed [SUM_W-1:0] sum_21[SUMS];

  // POSITION TERMS
  always_comb begin
    for (int s = 0; s < SUMS; s++) begin
      for (int i = 0; i < TREE; i++) begin
        term[s][i] = '0;
      end
    end
    for (int i = 0; i < MAX_POS; i++) begin
      for (int l = 0; l < 4; l++) begin
        if (active_19[i] && (previous_19[i] == 2'(l))) begin
          term[l][i] = SUM_W'($signed(error_19[i]));
        end
      end
      if (active_19[i] && (decision_19[i] == 2'd1)) begin
        term[4][i] = SUM_W'($signed(error_19[i]));
      end
      if (active_19[i] && (decision_19[i] == 2'd2)) begin
        term[5][i] = SUM_W'($signed(error_19[i]));
      end
    end
  end

  // POSITION SUMS
  always_ff @(posedge clk) begin
    for (int s = 0; s < SUMS; s++) begin
      half_20[s][0] <= (term[s][0] + term[s][1]) + (term[s][2] + term[s][3]);
      half_20[s][1] <= (term[s][4] + term[s][5]) + (term[s][6] + term[s][7]);
      sum_21[s] <= half_20[s][0] + half_20[s][1];
    end
  end

  // OUTER LEVEL TERMS AND LEVEL STEPS
  logic signed [    PRODUCT_W-1:0] outer_product_22[2];
  logic signed [        SUM_W-1:0] inner_sum_22    [2];
  logic signed [        SUM_W-1:0] inner_sum_23    [2];
  logic signed [       TERM_W-1:0] outer_term_23;
  logic signed [       TERM_W-1:0] outer_term_24;
  logic signed [LEVEL_DELTA_W-1:0] level_delta_22  [2];
  logic signed [LEVEL_DELTA_W-1:0] level_delta_23  [2];

  always_ff @(posedge clk) begin
    outer_product_22[0] <= PRODUCT_W'($signed(outer_low_21)) * PRODUCT_W'(sum_21[0]);
    outer_product_22[1] <= PRODUCT_W'($signed(outer_high_21)) * PRODUCT_W'(sum_21[3]);
    inner_sum_22[0] <= sum_21[1];
    inner_sum_22[1] <= sum_21[2];
    for (int l = 0; l < 2; l++) begin
      level_delta_22[l] <= (LEVEL_DELTA_W'(sum_21[4+l]) <<< AF) >>> step_level_21;
    end
  end

  always_ff @(posedge clk) begin
    outer_term_23  <= TERM_W'(outer_product_22[0]) + TERM_W'(outer_product_22[1]);
    inner_sum_23   <= inner_sum_22;
    level_delta_23 <= level_delta_22;
  end

  // INNER LEVEL ACCUMULATORS
  // The levels close their loop at stage 23 so that the tap products of the
  // next word, one cycle behind, already see the levels after this word.
  logic signed [LEVEL_ACC_W-1:0]          level_acc       [2];
  logic signed [        Y_W-1:0]          level_before    [2];
  logic signed [  PRODUCT_W-1:0]          inner_product_24[2];
  logic        [            1:0][Y_W-1:0] inner_level_25;

  for (genvar l = 0; l < 2; l++) begin : g_inner
    logic signed [LEVEL_ACC_W-1:0] base;
    logic signed [LEVEL_SUM_W-1:0] sum;
    logic signed [LEVEL_ACC_W-1:0] next;

    always_comb begin
      base = reload_23 ? {init_inner[l], {AF{1'b0}}} : level_acc[l];
      level_before[l] = base[AF+:Y_W];
      sum = LEVEL_SUM_W'(base) - LEVEL_SUM_W'(level_delta_23[l]);

      if (!update_level_23) begin
        next = base;
      end else if (sum > LEVEL_SUM_W'(LEVEL_MAX)) begin
        next = LEVEL_MAX;
      end else if (sum < LEVEL_SUM_W'(LEVEL_MIN)) begin
        next = LEVEL_MIN;
      end else begin
        next = sum[LEVEL_ACC_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_acc[l] <= {RESET_INNER[l], {AF{1'b0}}};
      end else begin
        level_acc[l] <= next;
      end
    end

    always_ff @(posedge clk) begin
      inner_product_24[l] <= PRODUCT_W'(level_before[l]) * PRODUCT_W'(inner_sum_23[l]);
    end
  end

  assign inner_25 = inner_level_25;

  // TAP STEP
  logic signed [     TERM_W-1:0] tap_term;
  logic signed [TAP_DELTA_W-1:0] tap_delta_25;

  always_ff @(posedge clk) begin
    outer_term_24 <= outer_term_23;
  end

  assign tap_term = TERM_W'(inner_product_24[0]) + TERM_W'(inner_product_24[1]) + outer_term_24;

  always_ff @(posedge clk) begin
    tap_delta_25 <= (TAP_DELTA_W'(tap_term) <<< BSH) >>> step_tap_24;
    for (int l = 0; l < 2; l++) begin
      inner_level_25[l] <= level_acc[l][AF+:Y_W];
    end
  end

  // TAP ACCUMULATOR
  logic signed [TAP_ACC_W-1:0] tap_acc;
  logic signed [TAP_ACC_W-1:0] tap_base;
  logic signed [TAP_SUM_W-1:0] tap_sum;
  logic signed [TAP_ACC_W-1:0] tap_next;

  always_comb begin
    tap_base = reload_25 ? {init_tap, {AF{1'b0}}} : tap_acc;
    tap_sum  = TAP_SUM_W'(tap_base) - TAP_SUM_W'(tap_delta_25);

    if (!update_tap_25) begin
      tap_next = tap_base;
    end else if (tap_sum > TAP_SUM_W'(TAP_MAX)) begin
      tap_next = TAP_MAX;
    end else if (tap_sum < TAP_SUM_W'(TAP_MIN)) begin
      tap_next = TAP_MIN;
    end else begin
      tap_next = tap_sum[TAP_ACC_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_acc <= {RESET_TAP, {AF{1'b0}}};
    end else begin
      tap_acc <= tap_next;
    end
  end

  assign tap = tap_acc[AF+:tme_pkg::B_W];

endmodule
