// Saturated squared-distance branch metrics of one stage, two cycles ahead.
module tme_mlse_metric
  import tme_mlse_pkg::*;
#(
    parameter  int ADC_W = 8,
    localparam int Y_W   = ADC_W + 4
) (
    input  logic                                           clk,
    input  logic        [   Y_W-1:0]                       symbol,
    input  logic                                           pam4,
    input  logic        [BANK_W-1:0]                       bank,
    input  logic        [ BANKS-1:0][ENTRIES-1:0][Y_W-1:0] banks,
    output branch_set_t                                    branch
);

  localparam int DIFF_W = Y_W + 1;
  localparam int SHIFT = 2 * ADC_W - 10;  // BMS

  // A distance of 2**ADC_W or more saturates the metric, so only the low
  // ADC_W bits of the magnitude are squared. NRZ halves the distance first,
  // which puts its saturation at 2**(ADC_W+1) and outside the decision region
  // of the outer levels.
  if (2 * ADC_W - SHIFT != BM_W) begin : g_bad_shift
    $error("the metric shift must leave BM_W bits");
  end

  // STAGE 1: DISTANCE
  logic [ENTRIES-1:0][  Y_W-1:0] entry;
  logic [ENTRIES-1:0][ADC_W-1:0] magnitude_d;
  logic [ENTRIES-1:0]            far_d;

  always_comb begin
    unique case (bank)
      2'd1: entry = banks[1];
      2'd2: entry = banks[2];
      default: entry = banks[0];
    endcase
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic signed [DIFF_W-1:0] difference;
    logic        [   Y_W-1:0] magnitude;

    assign difference = DIFF_W'(signed'(symbol)) - DIFF_W'(signed'(entry[e]));
    assign magnitude  = difference[DIFF_W-1] ? Y_W'(-difference) : Y_W'(difference);

    always_ff @(posedge clk) begin
      if (pam4) begin
        magnitude_d[e] <= magnitude[ADC_W-1:0];
        far_d[e] <= |magnitude[Y_W-1:ADC_W];
      end else begin
        magnitude_d[e] <= magnitude[ADC_W:1];
        far_d[e] <= |magnitude[Y_W-1:ADC_W+1];
      end
    end
  end

  // STAGE 2: SQUARE AND SATURATE
  for (genvar e = 0; e < ENTRIES; e++) begin : g_square
    logic [2*ADC_W-1:0] square;

    assign square = magnitude_d[e] * magnitude_d[e];

    always_ff @(posedge clk) begin
      branch[e] <= far_d[e] ? BM_MAX : BM_W'(square >> SHIFT);
    end
  end

endmodule
