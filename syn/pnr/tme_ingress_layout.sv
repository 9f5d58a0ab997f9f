// Flat-port shell of tme_ingress for layout of the unit alone.
module tme_ingress_layout #(
    parameter int P     = 8,
    parameter int ADC_W = 8,
    parameter int SPS   = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,

    input tme_pkg::cfg_t                        cfg_active,
    input logic                                 cfg_freeze,
    input logic                                 cfg_dd_now,
    input logic                                 cfg_take,
    input logic                                 cfg_block_start,
    input logic                                 cfg_block_end,
    input logic          [tme_pkg::EPOCH_W-1:0] cfg_epoch,

    output logic                           out_valid,
    output tme_pkg::tag_t                  out_tag,
    output logic          [P*SPS*ADC_W-1:0] out_data,
    output logic                           los
);

  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P * SPS),
      .LANE_W(ADC_W)
  ) word ();

  // CONFIGURATION
  assign cfg.active = cfg_active;
  assign cfg.freeze = cfg_freeze;
  assign cfg.dd_now = cfg_dd_now;
  assign cfg.take = cfg_take;
  assign cfg.block_start = cfg_block_start;
  assign cfg.block_end = cfg_block_end;
  assign cfg.epoch = cfg_epoch;

  tme_ingress #(
      .P    (P),
      .ADC_W(ADC_W),
      .SPS  (SPS)
  ) u_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .cfg      (cfg),
      .out      (word),
      .los      (los)
  );

  assign out_valid = word.valid;
  assign out_tag = word.tag;
  assign out_data = word.data;

endmodule
