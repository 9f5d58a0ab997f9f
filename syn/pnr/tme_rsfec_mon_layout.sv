// Flat-port shell of tme_rsfec_mon for layout of the unit alone.
module tme_rsfec_mon_layout #(
    parameter int CNT_W = 48
) (
    input logic clk,
    input logic presetn,

    input logic                                  cfg_snapshot,
    input logic                                  cfg_clear,
    input logic [   tme_rsfec_pkg::WINDOW_W-1:0] cfg_window,
    input logic [tme_rsfec_pkg::THRESHOLD_W-1:0] cfg_act_threshold,
    input logic [tme_rsfec_pkg::THRESHOLD_W-1:0] cfg_deact_threshold,

    input logic                                   status_valid,
    input logic                                   status_uncorrectable,
    input logic [    tme_rsfec_pkg::ERRORS_W-1:0] status_errors,
    input logic [tme_rsfec_pkg::BIT_ERRORS_W-1:0] status_bit_errors,

    output logic [                     CNT_W-1:0]            mon_codewords,
    output logic [                     CNT_W-1:0]            mon_corrected_cw,
    output logic [                     CNT_W-1:0]            mon_uncorrectable,
    output logic [                     CNT_W-1:0]            mon_symbols,
    output logic [                     CNT_W-1:0]            mon_bit_errors,
    output logic [  tme_rsfec_pkg::HIST_BINS-1:0][CNT_W-1:0] mon_hist,
    output logic                                             mon_degraded,
    output logic                                             mon_degraded_set,
    output logic                                             mon_degraded_cleared,
    output logic [tme_rsfec_pkg::THRESHOLD_W-1:0]            mon_last_sum
);

  tme_rsfec_cfg_if cfg ();
  tme_rsfec_status_if status ();
  tme_rsfec_mon_if #(.CNT_W(CNT_W)) mon ();

  // SETTINGS
  // Fields that the unit does not read are tied off.
  assign cfg.correct_en       = 1'b0;
  assign cfg.restart          = 1'b0;
  assign cfg.lock_good        = '0;
  assign cfg.loss_bad         = '0;
  assign cfg.snapshot         = cfg_snapshot;
  assign cfg.clear            = cfg_clear;
  assign cfg.window           = cfg_window;
  assign cfg.act_threshold    = cfg_act_threshold;
  assign cfg.deact_threshold  = cfg_deact_threshold;

  // STATUS
  assign status.valid         = status_valid;
  assign status.uncorrectable = status_uncorrectable;
  assign status.errors        = status_errors;
  assign status.bit_errors    = status_bit_errors;

  tme_rsfec_mon #(
      .CNT_W(CNT_W)
  ) u_mon (
      .clk    (clk),
      .presetn(presetn),
      .cfg    (cfg),
      .status (status),
      .mon    (mon)
  );

  assign mon_codewords        = mon.codewords;
  assign mon_corrected_cw     = mon.corrected_cw;
  assign mon_uncorrectable    = mon.uncorrectable;
  assign mon_symbols          = mon.symbols;
  assign mon_bit_errors       = mon.bit_errors;
  assign mon_hist             = mon.hist;
  assign mon_degraded         = mon.degraded;
  assign mon_degraded_set     = mon.degraded_set;
  assign mon_degraded_cleared = mon.degraded_cleared;
  assign mon_last_sum         = mon.last_sum;

endmodule
