// Decisions of one word with their slicer inputs.
interface tme_decision_if #(
    parameter int P   = 8,
    parameter int X_W = 13,
    parameter int Y_W = X_W - 1
);
  logic                      valid;
  tme_pkg::tag_t             tag;
  logic          [  2*P-1:0] decision;  // symbol k in [2k+1:2k]
  logic          [      1:0] previous;  // decision before symbol 0
  logic          [P*X_W-1:0] slicer_in;
  logic          [4*Y_W-1:0] level;  // L_l in [l*Y_W +: Y_W]
  logic          [4*X_W-1:0] feedback;  // b*L_h in [h*X_W +: X_W], zero in the MLSE build
  logic          [      2:0] table_point;  // start point of the word's table, zero in the DFE build
  logic                      point_match;  // table and FFE coefficients both of table_point

  modport source(
      output valid,
      output tag,
      output decision,
      output previous,
      output slicer_in,
      output level,
      output feedback,
      output table_point,
      output point_match
  );
  modport sink(
      input valid,
      input tag,
      input decision,
      input previous,
      input slicer_in,
      input level,
      input feedback,
      input table_point,
      input point_match
  );
endinterface
