// Flat-port shell of tme_dfe for layout of the unit alone.
module tme_dfe_layout #(
    parameter  int P     = 8,
    parameter  int ADC_W = 8,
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
    input logic          [P*Y_W-1:0] in_data,

    input logic                        level_valid,
    input logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    input logic [    tme_pkg::B_W-1:0] level_tap,
    input logic [           4*Y_W-1:0] level_level,
    input logic [                 2:0] level_point,

    input logic                        thr_valid,
    input logic [tme_pkg::EPOCH_W-1:0] thr_epoch,
    input logic [           3*Y_W-1:0] thr_thr,

    output logic                     out_valid,
    output tme_pkg::tag_t            out_tag,
    output logic          [  2*P-1:0] out_decision,
    output logic          [      1:0] out_previous,
    output logic          [P*X_W-1:0] out_slicer_in,
    output logic          [4*Y_W-1:0] out_level,
    output logic          [4*X_W-1:0] out_feedback,
    output logic          [      2:0] out_table_point,
    output logic                      out_point_match
);

  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) ffe_word ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_thr_if #(.Y_W(Y_W)) thr_publish ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision_word ();

  // CONFIGURATION
  assign cfg.active = cfg_active;
  assign cfg.freeze = cfg_freeze;
  assign cfg.dd_now = cfg_dd_now;
  assign cfg.take = cfg_take;
  assign cfg.block_start = cfg_block_start;
  assign cfg.block_end = cfg_block_end;
  assign cfg.epoch = cfg_epoch;

  // INPUTS
  assign ffe_word.valid = in_valid;
  assign ffe_word.tag = in_tag;
  assign ffe_word.data = in_data;
  assign level_publish.valid = level_valid;
  assign level_publish.epoch = level_epoch;
  assign level_publish.tap = level_tap;
  assign level_publish.level = level_level;
  assign level_publish.point = level_point;
  assign thr_publish.valid = thr_valid;
  assign thr_publish.epoch = thr_epoch;
  assign thr_publish.thr = thr_thr;

  tme_dfe #(
      .P    (P),
      .ADC_W(ADC_W)
  ) u_dfe (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (ffe_word),
      .level(level_publish),
      .thr  (thr_publish),
      .out  (decision_word)
  );

  assign out_valid = decision_word.valid;
  assign out_tag = decision_word.tag;
  assign out_decision = decision_word.decision;
  assign out_previous = decision_word.previous;
  assign out_slicer_in = decision_word.slicer_in;
  assign out_level = decision_word.level;
  assign out_feedback = decision_word.feedback;
  assign out_table_point = decision_word.table_point;
  assign out_point_match = decision_word.point_match;

endmodule
