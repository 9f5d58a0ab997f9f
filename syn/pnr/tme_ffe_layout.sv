// Flat-port shell of tme_ffe for layout of the unit alone.
module tme_ffe_layout #(
    parameter  int P      = 8,
    parameter  int NTAPS  = 31,
    parameter  int ADC_W  = 8,
    parameter  int COEF_W = 12,
    parameter  int SPS    = 1,
    localparam int Y_W    = ADC_W + 4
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

    input logic                            in_valid,
    input tme_pkg::tag_t                   in_tag,
    input logic          [P*SPS*ADC_W-1:0] in_data,

    input logic                        coef_valid,
    input logic [tme_pkg::EPOCH_W-1:0] coef_epoch,
    input logic [    NTAPS*COEF_W-1:0] coef_coef,
    input logic [                 2:0] coef_point,

    output logic                      out_valid,
    output tme_pkg::tag_t             out_tag,
    output logic          [P*Y_W-1:0] out_data
);

  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P * SPS),
      .LANE_W(ADC_W)
  ) sample_word ();
  tme_coef_if #(
      .NTAPS (NTAPS),
      .COEF_W(COEF_W)
  ) coef_publish ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) ffe_word ();

  // CONFIGURATION
  assign cfg.active = cfg_active;
  assign cfg.freeze = cfg_freeze;
  assign cfg.dd_now = cfg_dd_now;
  assign cfg.take = cfg_take;
  assign cfg.block_start = cfg_block_start;
  assign cfg.block_end = cfg_block_end;
  assign cfg.epoch = cfg_epoch;

  // INPUTS
  assign sample_word.valid = in_valid;
  assign sample_word.tag = in_tag;
  assign sample_word.data = in_data;
  assign coef_publish.valid = coef_valid;
  assign coef_publish.epoch = coef_epoch;
  assign coef_publish.coef = coef_coef;
  assign coef_publish.point = coef_point;

  tme_ffe #(
      .P     (P),
      .NTAPS (NTAPS),
      .ADC_W (ADC_W),
      .COEF_W(COEF_W),
      .SPS   (SPS)
  ) u_ffe (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (sample_word),
      .coef (coef_publish),
      .out  (ffe_word)
  );

  assign out_valid = ffe_word.valid;
  assign out_tag   = ffe_word.tag;
  assign out_data  = ffe_word.data;

endmodule
