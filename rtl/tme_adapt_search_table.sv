// MLSE table of a start point, g*(L_j + b*L_i) with b the point's DFE tap field.
module tme_adapt_search_table #(
    parameter  int ADC_W   = 8,
    parameter  int P       = 100,
    parameter  int NTAPS   = 31,
    parameter  int COEF_W  = 12,
    parameter  int MAX_POS = 8,
    localparam int Y_W     = ADC_W + 4
) (
    input logic clk,
    input logic rst_n,
    input logic take_18,  // flagged word enters stage 19
    input logic [tme_pkg::TABLE_ENTRIES-1:0][tme_pkg::FIELD_W-1:0] active_table,
    input logic [tme_pkg::SEARCH_POINTS-1:0][tme_pkg::FIELD_W-1:0] active_tap,
    input logic [2:0] point_19,
    output logic [tme_pkg::TABLE_ENTRIES-1:0][Y_W-1:0] table_23
);

  localparam int POINTS = tme_pkg::SEARCH_POINTS;
  localparam int ENTRIES = tme_pkg::TABLE_ENTRIES;
  localparam int B_W = tme_pkg::B_W;
  localparam int BF = tme_pkg::BF;
  localparam int SUM_W = Y_W + 2;
  localparam int PRODUCT_W = Y_W + B_W;
  localparam tme_pkg::cfg_t DEFAULTS = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);

  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] Y_MIN = -SUM_W'(1 << (Y_W - 1));

  function automatic logic [Y_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > Y_MAX) return Y_MAX[Y_W-1:0];
    else if (value < Y_MIN) return Y_MIN[Y_W-1:0];
    else return value[Y_W-1:0];
  endfunction

  // SCALED LEVELS
  // Row 0 of TABLE_INIT about the mean of its outer entries is g*L_l. The
  // post-cursor of a bring-up table is the same along the row, so it drops out.
  function automatic logic [3:0][Y_W-1:0] centre_row(
      input logic [ENTRIES-1:0][tme_pkg::FIELD_W-1:0] init);
    logic signed [SUM_W-1:0] outer;
    logic [3:0][Y_W-1:0] centre;
    outer = (SUM_W'(signed'(init[0][Y_W-1:0])) + SUM_W'(signed'(init[3][Y_W-1:0]))) >>> 1;
    for (int l = 0; l < 4; l++) begin
      centre[l] = saturate(SUM_W'(signed'(init[l][Y_W-1:0])) - outer);
    end
    return centre;
  endfunction

  function automatic logic [POINTS-1:0][B_W-1:0] tap_fields(
      input logic [POINTS-1:0][tme_pkg::FIELD_W-1:0] field);
    logic [POINTS-1:0][B_W-1:0] tap;
    for (int q = 0; q < POINTS; q++) begin
      tap[q] = field[q][B_W-1:0];
    end
    return tap;
  endfunction

  // EPOCH COPY
  logic [3:0][Y_W-1:0] centre_q;
  logic [POINTS-1:0][B_W-1:0] tap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      centre_q <= centre_row(DEFAULTS.table_init);
      tap_q <= tap_fields(DEFAULTS.search_tap);
    end else if (take_18) begin
      centre_q <= centre_row(active_table);
      tap_q <= tap_fields(active_tap);
    end
  end

  // POINT SELECT
  logic [3:0][Y_W-1:0] centre_20;
  logic [B_W-1:0] tap_20;

  always_ff @(posedge clk) begin
    centre_20 <= centre_q;
    tap_20 <= tap_q[point_19];
  end

  // POST-CURSOR
  logic [3:0][Y_W-1:0] centre_21;
  logic signed [PRODUCT_W-1:0] post_21[4];

  always_ff @(posedge clk) begin
    centre_21 <= centre_20;
    for (int i = 0; i < 4; i++) begin
      post_21[i] <= (PRODUCT_W'(signed'(tap_20)) * PRODUCT_W'(signed'(centre_20[i]))) >>> BF;
    end
  end

  // ENTRIES
  logic [ENTRIES-1:0][Y_W-1:0] table_22;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        table_22[4*i+j] <= saturate(SUM_W'(signed'(centre_21[j])) + SUM_W'(post_21[i]));
      end
    end
    table_23 <= table_22;
  end

endmodule
