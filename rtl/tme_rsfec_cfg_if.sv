// Decoder settings from the register block, in force from W + 1.
interface tme_rsfec_cfg_if;
  import tme_rsfec_pkg::*;

  logic                   correct_en;
  logic                   restart;  // CTRL.RESTART written the cycle before
  logic [    COUNT_W-1:0] lock_good;
  logic [    COUNT_W-1:0] loss_bad;
  logic                   snapshot;  // MON_CTRL.SNAPSHOT written the cycle before
  logic                   clear;  // with the snapshot
  logic [   WINDOW_W-1:0] window;
  logic [THRESHOLD_W-1:0] act_threshold;
  logic [THRESHOLD_W-1:0] deact_threshold;

  modport source(
      output correct_en,
      output restart,
      output lock_good,
      output loss_bad,
      output snapshot,
      output clear,
      output window,
      output act_threshold,
      output deact_threshold
  );
  modport sink(
      input correct_en,
      input restart,
      input lock_good,
      input loss_bad,
      input snapshot,
      input clear,
      input window,
      input act_threshold,
      input deact_threshold
  );
endinterface
