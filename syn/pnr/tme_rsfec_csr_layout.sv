// Flat-port shell of tme_rsfec_csr for layout of the unit alone.
module tme_rsfec_csr_layout #(
    parameter int P     = 8,
    parameter int CNT_W = 48
) (
    input logic clk,
    input logic presetn,
    input logic rst_n,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    output logic                                  cfg_correct_en,
    output logic                                  cfg_restart,
    output logic [    tme_rsfec_pkg::COUNT_W-1:0] cfg_lock_good,
    output logic [    tme_rsfec_pkg::COUNT_W-1:0] cfg_loss_bad,
    output logic                                  cfg_snapshot,
    output logic                                  cfg_clear,
    output logic [   tme_rsfec_pkg::WINDOW_W-1:0] cfg_window,
    output logic [tme_rsfec_pkg::THRESHOLD_W-1:0] cfg_act_threshold,
    output logic [tme_rsfec_pkg::THRESHOLD_W-1:0] cfg_deact_threshold,

    input tme_rsfec_pkg::lock_state_t                               lock_state,
    input logic                                                     lock,
    input logic                                                     lock_event,
    input logic                                                     lost_event,
    input logic                       [tme_rsfec_pkg::OFFSET_W-1:0] status_offset,

    input logic [                     CNT_W-1:0]            mon_codewords,
    input logic [                     CNT_W-1:0]            mon_corrected_cw,
    input logic [                     CNT_W-1:0]            mon_uncorrectable,
    input logic [                     CNT_W-1:0]            mon_symbols,
    input logic [                     CNT_W-1:0]            mon_bit_errors,
    input logic [  tme_rsfec_pkg::HIST_BINS-1:0][CNT_W-1:0] mon_hist,
    input logic                                             mon_degraded,
    input logic                                             mon_degraded_set,
    input logic                                             mon_degraded_cleared,
    input logic [tme_rsfec_pkg::THRESHOLD_W-1:0]            mon_last_sum,

    input logic slip
);

  tme_rsfec_cfg_if cfg ();
  tme_rsfec_lock_if lock_state_if ();
  tme_rsfec_mon_if #(.CNT_W(CNT_W)) mon ();

  // LOCK STATE
  // Fields that the unit does not read are tied off.
  assign lock_state_if.state         = lock_state;
  assign lock_state_if.target        = '0;
  assign lock_state_if.deliver       = 1'b0;
  assign lock_state_if.lock          = lock;
  assign lock_state_if.lock_event    = lock_event;
  assign lock_state_if.lost_event    = lost_event;
  assign lock_state_if.status_offset = status_offset;

  // MONITOR
  assign mon.codewords               = mon_codewords;
  assign mon.corrected_cw            = mon_corrected_cw;
  assign mon.uncorrectable           = mon_uncorrectable;
  assign mon.symbols                 = mon_symbols;
  assign mon.bit_errors              = mon_bit_errors;
  assign mon.hist                    = mon_hist;
  assign mon.degraded                = mon_degraded;
  assign mon.degraded_set            = mon_degraded_set;
  assign mon.degraded_cleared        = mon_degraded_cleared;
  assign mon.last_sum                = mon_last_sum;

  tme_rsfec_csr #(
      .P    (P),
      .CNT_W(CNT_W)
  ) u_csr (
      .clk    (clk),
      .presetn(presetn),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg),
      .lock   (lock_state_if),
      .mon    (mon),
      .slip   (slip)
  );

  assign cfg_correct_en      = cfg.correct_en;
  assign cfg_restart         = cfg.restart;
  assign cfg_lock_good       = cfg.lock_good;
  assign cfg_loss_bad        = cfg.loss_bad;
  assign cfg_snapshot        = cfg.snapshot;
  assign cfg_clear           = cfg.clear;
  assign cfg_window          = cfg.window;
  assign cfg_act_threshold   = cfg.act_threshold;
  assign cfg_deact_threshold = cfg.deact_threshold;

endmodule
