// Word sums from the detector, ready at cycle c + 4 of the word.
interface tme_cdr_sums_if;
  import tme_cdr_pkg::*;

  logic                    z_valid;  // a word of the active source
  logic                    z_acq;  // that word entered in acquisition
  logic signed [  Z_W-1:0] z;
  logic                    early_valid;  // an early word
  logic                    early_change;  // its modulation differs from the early word before
  logic        [  E_W-1:0] e;
  logic        [LVI_W-1:0] lvi;  // level in force, LV >> LV_FRAC

  modport source(
      output z_valid,
      output z_acq,
      output z,
      output early_valid,
      output early_change,
      output e,
      output lvi
  );
  modport sink(
      input z_valid,
      input z_acq,
      input z,
      input early_valid,
      input early_change,
      input e,
      input lvi
  );
endinterface
