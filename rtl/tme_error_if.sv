// Decisions and errors of one word for adaptation.
interface tme_error_if #(
    parameter int P   = 8,
    parameter int Y_W = 12
);
  logic                      valid;
  // The block fields of the tag are carried for the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  tme_pkg::tag_t             tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  2*P-1:0] decision;
  logic          [      1:0] previous;
  logic          [P*Y_W-1:0] error;
  logic                      load;  // start point to load with this word
  logic          [      2:0] load_point;

  modport source(
      output valid,
      output tag,
      output decision,
      output previous,
      output error,
      output load,
      output load_point
  );
  modport sink(
      input valid,
      input tag,
      input decision,
      input previous,
      input error,
      input load,
      input load_point
  );
endinterface
