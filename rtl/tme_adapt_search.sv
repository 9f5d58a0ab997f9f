// Start-point values for a search load, from the table of the loading word's epoch.
module tme_adapt_search #(
    parameter int NTAPS   = 31,
    parameter int COEF_W  = 12,
    parameter int ADC_W   = 8,
    parameter int P       = 100,
    parameter int MAX_POS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic take_24,  // flagged word leaves stage 24
    input logic [tme_pkg::SEARCH_POINTS-1:0][4:0][tme_pkg::FIELD_W-1:0] active_coef,
    input logic [tme_pkg::SEARCH_POINTS-1:0][tme_pkg::FIELD_W-1:0] active_tap,
    input logic [4:0] active_cursor,
    input logic load_25,
    input logic [2:0] load_point_25,
    output logic [NTAPS-1:0][COEF_W-1:0] coef,
    output logic [tme_pkg::B_W-1:0] tap,
    output logic [2:0] point  // latest load, for the publish
);

  localparam int POINTS = tme_pkg::SEARCH_POINTS;
  localparam int B_W = tme_pkg::B_W;
  localparam tme_pkg::cfg_t DEFAULTS = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);

  // TABLE OF THE EPOCH
  // Taken when the flagged word passes, so older words in the pipeline keep their table.
  logic [POINTS-1:0][    4:0][COEF_W-1:0] coef_table_q;
  logic [POINTS-1:0][B_W-1:0]             tap_table_q;
  logic [       4:0]                      cursor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_q <= DEFAULTS.cursor;
      for (int q = 0; q < POINTS; q++) begin
        for (int d = 0; d < 5; d++) begin
          coef_table_q[q][d] <= DEFAULTS.search_coef[q][d][COEF_W-1:0];
        end
        tap_table_q[q] <= DEFAULTS.search_tap[q][B_W-1:0];
      end
    end else if (take_24) begin
      cursor_q <= active_cursor;
      for (int q = 0; q < POINTS; q++) begin
        for (int d = 0; d < 5; d++) begin
          coef_table_q[q][d] <= active_coef[q][d][COEF_W-1:0];
        end
        tap_table_q[q] <= active_tap[q][B_W-1:0];
      end
    end
  end

  // COEFFICIENTS AROUND THE CURSOR
  always_comb begin
    for (int j = 0; j < NTAPS; j++) begin
      coef[j] = '0;
      for (int d = 0; d < 5; d++) begin
        if (j == int'(cursor_q) + d - 2) begin
          coef[j] = coef_table_q[load_point_25][d];
        end
      end
    end
  end

  assign tap = tap_table_q[load_point_25];

  // POINT OF THE PUBLISH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point <= '0;
    end else if (load_25) begin
      point <= load_point_25;
    end
  end

endmodule
