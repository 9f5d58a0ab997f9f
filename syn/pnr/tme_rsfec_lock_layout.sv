// Flat-port shell of tme_rsfec_lock for layout of the unit alone.
module tme_rsfec_lock_layout (
    input logic clk,
    input logic rst_n,

    input logic                              cfg_restart,
    input logic [tme_rsfec_pkg::COUNT_W-1:0] cfg_lock_good,
    input logic [tme_rsfec_pkg::COUNT_W-1:0] cfg_loss_bad,

    input logic                               result_valid,
    input logic                               result_correctable,
    input logic                               result_zero,
    input logic [tme_rsfec_pkg::OFFSET_W-1:0] result_offset,

    output tme_rsfec_pkg::lock_state_t                               lock_state,
    output logic                       [tme_rsfec_pkg::OFFSET_W-1:0] lock_target,
    output logic                                                     lock_deliver,
    output logic                                                     lock,
    output logic                                                     lock_event,
    output logic                                                     lost_event,
    output logic                       [tme_rsfec_pkg::OFFSET_W-1:0] status_offset
);

  tme_rsfec_cfg_if cfg ();
  tme_rsfec_result_if result ();
  tme_rsfec_lock_if lock_state_if ();

  // SETTINGS
  // Fields that the unit does not read are tied off.
  assign cfg.correct_en       = 1'b0;
  assign cfg.restart          = cfg_restart;
  assign cfg.lock_good        = cfg_lock_good;
  assign cfg.loss_bad         = cfg_loss_bad;
  assign cfg.snapshot         = 1'b0;
  assign cfg.clear            = 1'b0;
  assign cfg.window           = '0;
  assign cfg.act_threshold    = '0;
  assign cfg.deact_threshold  = '0;

  // RESULT
  assign result.valid         = result_valid;
  assign result.correctable   = result_correctable;
  assign result.errors        = '0;
  assign result.bit_errors    = '0;
  assign result.zero          = result_zero;
  assign result.offset        = result_offset;
  assign result.list_select   = 1'b0;
  assign result.list_valid    = '0;
  assign result.list_position = '0;
  assign result.list_value    = '0;

  tme_rsfec_lock u_lock (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .result(result),
      .lock  (lock_state_if)
  );

  assign lock_state    = lock_state_if.state;
  assign lock_target   = lock_state_if.target;
  assign lock_deliver  = lock_state_if.deliver;
  assign lock          = lock_state_if.lock;
  assign lock_event    = lock_state_if.lock_event;
  assign lost_event    = lock_state_if.lost_event;
  assign status_offset = lock_state_if.status_offset;

endmodule
