// Flat-port shell of tme_slicer for layout of the unit alone.
module tme_slicer_layout #(
    parameter  int P     = 8,
    parameter  int ADC_W = 8,
    parameter  int BUILD = tme_pkg::BUILD_DFE,
    localparam int Y_W   = ADC_W + 4,
    localparam int X_W   = Y_W + 1
) (
    input logic clk,
    input logic rst_n,

    input tme_pkg::cfg_t                        cfg_active,
    input logic                                 cfg_freeze,
    input logic                                 cfg_dd_now,
    input logic                                 cfg_take,
    input logic                                 cfg_block_start,
    input logic                                 cfg_block_end,
    input logic          [tme_pkg::EPOCH_W-1:0] cfg_epoch,

    input logic                     in_valid,
    input tme_pkg::tag_t            in_tag,
    input logic          [  2*P-1:0] in_decision,
    input logic          [      1:0] in_previous,
    input logic          [P*X_W-1:0] in_slicer_in,
    input logic          [4*Y_W-1:0] in_level,
    input logic          [4*X_W-1:0] in_feedback,
    input logic          [      2:0] in_table_point,
    input logic                      in_point_match,

    input logic                        level_valid,
    input logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    input logic [    tme_pkg::B_W-1:0] level_tap,
    input logic [           4*Y_W-1:0] level_level,
    input logic [                 2:0] level_point,

    input  logic [ 3:0] mon_count_load,
    input  logic [31:0] mon_count_value,
    input  logic        hist_hold,
    input  logic [ 8:0] hist_addr,

    output logic                     err_valid,
    output tme_pkg::tag_t            err_tag,
    output logic          [  2*P-1:0] err_decision,
    output logic          [      1:0] err_previous,
    output logic          [P*Y_W-1:0] err_error,
    output logic                     err_load,
    output logic          [      2:0] err_load_point,

    output logic                        thr_valid,
    output logic [tme_pkg::EPOCH_W-1:0] thr_epoch,
    output logic [           3*Y_W-1:0] thr_thr,

    output logic        train_locked,
    output logic        train_training,
    output logic        train_lock_event,
    output logic        train_loss_event,
    output logic [31:0] train_prbs_errors,
    output logic [31:0] train_prbs_bits,
    output logic [ 2:0] train_search_point,
    output logic [ 2:0] train_search_last,
    output logic [ 7:0] train_search_tried,
    output logic        train_search_word,

    output logic [31:0] mon_pe_errors,
    output logic [31:0] mon_pe_bits,
    output logic        hist_held,
    output logic [31:0] hist_data,

    output logic [2*P-1:0] rx_bits,
    output logic           rx_valid
);

  tme_cfg_if cfg ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision_word ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_error_if #(
      .P  (P),
      .Y_W(Y_W)
  ) error_word ();
  tme_thr_if #(.Y_W(Y_W)) thr_publish ();
  tme_train_if train_status ();
  tme_mon_if monitor ();
  tme_hist_if histogram ();

  // CONFIGURATION
  assign cfg.active = cfg_active;
  assign cfg.freeze = cfg_freeze;
  assign cfg.dd_now = cfg_dd_now;
  assign cfg.take = cfg_take;
  assign cfg.block_start = cfg_block_start;
  assign cfg.block_end = cfg_block_end;
  assign cfg.epoch = cfg_epoch;

  // INPUTS
  assign decision_word.valid = in_valid;
  assign decision_word.tag = in_tag;
  assign decision_word.decision = in_decision;
  assign decision_word.previous = in_previous;
  assign decision_word.slicer_in = in_slicer_in;
  assign decision_word.level = in_level;
  assign decision_word.feedback = in_feedback;
  assign decision_word.table_point = in_table_point;
  assign decision_word.point_match = in_point_match;
  assign level_publish.valid = level_valid;
  assign level_publish.epoch = level_epoch;
  assign level_publish.tap = level_tap;
  assign level_publish.level = level_level;
  assign level_publish.point = level_point;
  assign monitor.count_load = mon_count_load;
  assign monitor.count_value = mon_count_value;
  assign histogram.hold = hist_hold;
  assign histogram.addr = hist_addr;

  tme_slicer #(
      .P    (P),
      .ADC_W(ADC_W),
      .BUILD(BUILD)
  ) u_slicer (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in      (decision_word),
      .level   (level_publish),
      .err     (error_word),
      .thr     (thr_publish),
      .train   (train_status),
      .mon     (monitor),
      .hist    (histogram),
      .rx_bits (rx_bits),
      .rx_valid(rx_valid)
  );

  // OUTPUTS
  assign err_valid = error_word.valid;
  assign err_tag = error_word.tag;
  assign err_decision = error_word.decision;
  assign err_previous = error_word.previous;
  assign err_error = error_word.error;
  assign err_load = error_word.load;
  assign err_load_point = error_word.load_point;
  assign thr_valid = thr_publish.valid;
  assign thr_epoch = thr_publish.epoch;
  assign thr_thr = thr_publish.thr;
  assign train_locked = train_status.locked;
  assign train_training = train_status.training;
  assign train_lock_event = train_status.lock_event;
  assign train_loss_event = train_status.loss_event;
  assign train_prbs_errors = train_status.prbs_errors;
  assign train_prbs_bits = train_status.prbs_bits;
  assign train_search_point = train_status.search_point;
  assign train_search_last = train_status.search_last;
  assign train_search_tried = train_status.search_tried;
  assign train_search_word = train_status.search_word;
  assign mon_pe_errors = monitor.pe_errors;
  assign mon_pe_bits = monitor.pe_bits;
  assign hist_held = histogram.held;
  assign hist_data = histogram.data;

endmodule
