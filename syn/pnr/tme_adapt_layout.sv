// Flat-port shell of tme_adapt for layout of the unit alone.
module tme_adapt_layout #(
    parameter  int P          = 8,
    parameter  int NTAPS      = 31,
    parameter  int ADC_W      = 8,
    parameter  int COEF_W     = 12,
    parameter  int SPS        = 1,
    parameter  int MAX_POS    = 8,
    parameter  int BUILD      = tme_pkg::BUILD_DFE,
    parameter  int MLSE_BLOCK = 4,
    parameter  int MLSE_ACQ   = tme_pkg::MLSE_ACQ_DEFAULT,
    parameter  int MLSE_TB    = tme_pkg::MLSE_TB_DEFAULT,
    localparam int Y_W        = ADC_W + 4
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

    input logic                            samples_valid,
    input tme_pkg::tag_t                   samples_tag,
    input logic          [P*SPS*ADC_W-1:0] samples_data,

    input logic                     err_valid,
    input tme_pkg::tag_t            err_tag,
    input logic          [  2*P-1:0] err_decision,
    input logic          [      1:0] err_previous,
    input logic          [P*Y_W-1:0] err_error,
    input logic                     err_load,
    input logic          [      2:0] err_load_point,

    output logic                        coef_valid,
    output logic [tme_pkg::EPOCH_W-1:0] coef_epoch,
    output logic [    NTAPS*COEF_W-1:0] coef_coef,
    output logic [tme_pkg::GEAR_STATUS_W-1:0] coef_gear,

    output logic                        level_valid,
    output logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    output logic [    tme_pkg::B_W-1:0] level_tap,
    output logic [           4*Y_W-1:0] level_level,
    output logic [                 2:0] level_point,

    output logic                        table_valid,
    output logic [tme_pkg::EPOCH_W-1:0] table_epoch,
    output logic [          16*Y_W-1:0] table_entry,
    output logic [                 2:0] table_point,

    output logic                   obs_valid,
    output logic [P*SPS*ADC_W-1:0] obs_samples,
    output logic [        2*P-1:0] obs_decisions,
    output logic                   obs_pam4
);

  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P * SPS),
      .LANE_W(ADC_W)
  ) sample_word ();
  tme_error_if #(
      .P  (P),
      .Y_W(Y_W)
  ) error_word ();
  tme_coef_if #(
      .NTAPS (NTAPS),
      .COEF_W(COEF_W)
  ) coef_publish ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_table_if #(.Y_W(Y_W)) table_publish ();

  // CONFIGURATION
  assign cfg.active = cfg_active;
  assign cfg.freeze = cfg_freeze;
  assign cfg.dd_now = cfg_dd_now;
  assign cfg.take = cfg_take;
  assign cfg.block_start = cfg_block_start;
  assign cfg.block_end = cfg_block_end;
  assign cfg.epoch = cfg_epoch;

  // INPUTS
  assign sample_word.valid = samples_valid;
  assign sample_word.tag = samples_tag;
  assign sample_word.data = samples_data;
  assign error_word.valid = err_valid;
  assign error_word.tag = err_tag;
  assign error_word.decision = err_decision;
  assign error_word.previous = err_previous;
  assign error_word.error = err_error;
  assign error_word.load = err_load;
  assign error_word.load_point = err_load_point;

  tme_adapt #(
      .P         (P),
      .NTAPS     (NTAPS),
      .ADC_W     (ADC_W),
      .COEF_W    (COEF_W),
      .SPS       (SPS),
      .MAX_POS   (MAX_POS),
      .BUILD     (BUILD),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_adapt (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .samples      (sample_word),
      .err          (error_word),
      .coef         (coef_publish),
      .level        (level_publish),
      .table_publish(table_publish),
      .obs_valid    (obs_valid),
      .obs_samples  (obs_samples),
      .obs_decisions(obs_decisions),
      .obs_pam4     (obs_pam4)
  );

  // OUTPUTS
  assign coef_valid = coef_publish.valid;
  assign coef_epoch = coef_publish.epoch;
  assign coef_coef = coef_publish.coef;
  assign coef_gear = coef_publish.gear;
  assign level_valid = level_publish.valid;
  assign level_epoch = level_publish.epoch;
  assign level_tap   = level_publish.tap;
  assign level_level = level_publish.level;
  assign level_point = level_publish.point;
  assign table_valid = table_publish.valid;
  assign table_epoch = table_publish.epoch;
  assign table_entry = table_publish.table_entry;
  assign table_point = table_publish.point;

endmodule
