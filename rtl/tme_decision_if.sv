// Decisions of one word with their slicer inputs.
interface tme_decision_if #(
    parameter int P   = 8,
    parameter int X_W = 13
);
  logic                      valid;
  tme_pkg::tag_t             tag;
  logic          [  2*P-1:0] decision;  // symbol k in [2k+1:2k]
  logic          [      1:0] previous;  // decision before symbol 0
  logic          [P*X_W-1:0] slicer_in;

  modport source(output valid, output tag, output decision, output previous, output slicer_in);
  modport sink(input valid, input tag, input decision, input previous, input slicer_in);
endinterface
