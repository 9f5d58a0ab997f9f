// Snapshot counters and degraded state from the monitor.
interface tme_rsfec_mon_if #(
    parameter int CNT_W = 48
);
  import tme_rsfec_pkg::*;

  logic [      CNT_W-1:0]            codewords;
  logic [      CNT_W-1:0]            corrected_cw;
  logic [      CNT_W-1:0]            uncorrectable;
  logic [      CNT_W-1:0]            symbols;
  logic [      CNT_W-1:0]            bit_errors;
  logic [  HIST_BINS-1:0][CNT_W-1:0] hist;
  logic                              degraded;
  logic                              degraded_set;  // first cycle of degraded high
  logic                              degraded_cleared;  // first cycle of degraded low
  logic [THRESHOLD_W-1:0]            last_sum;

  modport source(
      output codewords,
      output corrected_cw,
      output uncorrectable,
      output symbols,
      output bit_errors,
      output hist,
      output degraded,
      output degraded_set,
      output degraded_cleared,
      output last_sum
  );
  modport sink(
      input codewords,
      input corrected_cw,
      input uncorrectable,
      input symbols,
      input bit_errors,
      input hist,
      input degraded,
      input degraded_set,
      input degraded_cleared,
      input last_sum
  );
endinterface
