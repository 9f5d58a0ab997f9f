// FFE coefficient accumulators with leakage, tap mask and reload.
module tme_adapt_ffe_acc #(
    parameter  int                           NTAPS      = 31,
    parameter  int                           COEF_W     = 12,
    parameter  logic [NTAPS-1:0][COEF_W-1:0] RESET_COEF = '0,
    localparam int                           ACC_W      = COEF_W + tme_pkg::AF,
    localparam int                           DELTA_W    = ACC_W + 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          update_25,   // valid, not frozen, FFE enabled
    input  logic                          reload_25,
    input  logic [NTAPS-1:0][ COEF_W-1:0] init,        // read at a reload or a load only
    input  logic [      4:0]              nact_25,
    input  logic [      4:0]              leak_25,
    input  logic [NTAPS-1:0][DELTA_W-1:0] delta_25,
    output logic [NTAPS-1:0][  ACC_W-1:0] accumulator
);

  localparam int SUM_W = DELTA_W + 2;

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  for (genvar j = 0; j < NTAPS; j++) begin : g_tap

    logic signed [ACC_W-1:0] current;
    logic signed [ACC_W-1:0] base;
    logic signed [ACC_W-1:0] leakage;
    logic signed [SUM_W-1:0] sum;
    logic signed [ACC_W-1:0] next;

    assign current = accumulator[j];

    // RELOAD, LEAK, STEP, SATURATE
    always_comb begin
      base = reload_25 ? {init[j], {tme_pkg::AF{1'b0}}} : current;
      if (leak_25 == '0) begin
        leakage = '0;
      end else begin
        leakage = base >>> leak_25;
      end
      sum = SUM_W'(base) - SUM_W'(leakage) + SUM_W'($signed(delta_25[j]));

      if (5'(j) >= nact_25) begin
        next = '0;
      end else if (!update_25) begin
        next = base;
      end else if (sum > SUM_W'(ACC_MAX)) begin
        next = ACC_MAX;
      end else if (sum < SUM_W'(ACC_MIN)) begin
        next = ACC_MIN;
      end else begin
        next = sum[ACC_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accumulator[j] <= {RESET_COEF[j], {tme_pkg::AF{1'b0}}};
      end else begin
        accumulator[j] <= next;
      end
    end

  end

endmodule
