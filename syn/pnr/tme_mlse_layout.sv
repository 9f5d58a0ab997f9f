// Flat-port shell of tme_mlse for layout of the unit alone.
module tme_mlse_layout #(
    parameter  int P          = 8,
    parameter  int ADC_W      = 8,
    parameter  int MLSE_BLOCK = 4,
    parameter  int MLSE_ACQ   = 16,
    parameter  int MLSE_TB    = 16,
    localparam int Y_W        = ADC_W + 4,
    localparam int X_W        = Y_W + 1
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

    input logic                        table_valid,
    input logic [tme_pkg::EPOCH_W-1:0] table_epoch,
    input logic [          16*Y_W-1:0] table_entry,
    input logic [                 2:0] table_point,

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
  tme_table_if #(.Y_W(Y_W)) table_publish ();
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
  assign table_publish.valid = table_valid;
  assign table_publish.epoch = table_epoch;
  assign table_publish.table_entry = table_entry;
  assign table_publish.point = table_point;

  tme_mlse #(
      .P         (P),
      .ADC_W     (ADC_W),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_mlse (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (ffe_word),
      .table_publish(table_publish),
      .out          (decision_word)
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
