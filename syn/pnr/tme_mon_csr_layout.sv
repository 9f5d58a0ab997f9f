// Flat-port shell of tme_mon_csr for layout of the unit alone.
module tme_mon_csr_layout #(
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
    input logic presetn,

    input logic adc_valid,
    input logic los,

    input  logic [tme_csr_pkg::ADDR_W-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [tme_csr_pkg::DATA_W-1:0] pwdata,
    input  logic [tme_csr_pkg::STRB_W-1:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [tme_csr_pkg::DATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq,

    output tme_pkg::cfg_t                        cfg_active,
    output logic                                 cfg_freeze,
    output logic                                 cfg_dd_now,
    output logic                                 cfg_take,
    output logic                                 cfg_block_start,
    output logic                                 cfg_block_end,
    output logic          [tme_pkg::EPOCH_W-1:0] cfg_epoch,

    input logic                        coef_valid,
    input logic [tme_pkg::EPOCH_W-1:0] coef_epoch,
    input logic [    NTAPS*COEF_W-1:0] coef_coef,
    input logic [tme_pkg::GEAR_STATUS_W-1:0] coef_gear,

    input logic                        level_valid,
    input logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    input logic [    tme_pkg::B_W-1:0] level_tap,
    input logic [           4*Y_W-1:0] level_level,
    input logic [                 2:0] level_point,

    input logic                        table_valid,
    input logic [tme_pkg::EPOCH_W-1:0] table_epoch,
    input logic [          16*Y_W-1:0] table_entry,
    input logic [                 2:0] table_point,

    input logic                        thr_valid,
    input logic [tme_pkg::EPOCH_W-1:0] thr_epoch,
    input logic [           3*Y_W-1:0] thr_thr,

    input logic        train_locked,
    input logic        train_training,
    input logic        train_lock_event,
    input logic        train_loss_event,
    input logic [31:0] train_prbs_errors,
    input logic [31:0] train_prbs_bits,
    input logic [ 2:0] train_search_point,
    input logic [ 2:0] train_search_last,
    input logic [ 7:0] train_search_tried,
    input logic        train_search_word,

    input logic                     err_valid,
    input tme_pkg::tag_t            err_tag,
    input logic          [  2*P-1:0] err_decision,
    input logic          [      1:0] err_previous,
    input logic          [P*Y_W-1:0] err_error,
    input logic                     err_load,
    input logic          [      2:0] err_load_point,

    output logic [ 3:0] mon_count_load,
    output logic [31:0] mon_count_value,
    input  logic [31:0] mon_pe_errors,
    input  logic [31:0] mon_pe_bits,

    output logic        hist_hold,
    output logic [ 8:0] hist_addr,
    input  logic        hist_held,
    input  logic [31:0] hist_data,

    input logic                           samples_valid,
    input tme_pkg::tag_t                  samples_tag,
    input logic          [P*SPS*ADC_W-1:0] samples_data
);

  tme_cfg_if cfg ();
  tme_coef_if #(
      .NTAPS (NTAPS),
      .COEF_W(COEF_W)
  ) coef_publish ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_table_if #(.Y_W(Y_W)) table_publish ();
  tme_thr_if #(.Y_W(Y_W)) thr_publish ();
  tme_train_if train_status ();
  tme_error_if #(
      .P  (P),
      .Y_W(Y_W)
  ) error_word ();
  tme_mon_if monitor ();
  tme_hist_if histogram ();
  tme_word_if #(
      .LANES (P * SPS),
      .LANE_W(ADC_W)
  ) sample_word ();

  // INPUTS
  assign coef_publish.valid = coef_valid;
  assign coef_publish.epoch = coef_epoch;
  assign coef_publish.coef = coef_coef;
  assign coef_publish.gear = coef_gear;
  assign level_publish.valid = level_valid;
  assign level_publish.epoch = level_epoch;
  assign level_publish.tap = level_tap;
  assign level_publish.level = level_level;
  assign level_publish.point = level_point;
  assign table_publish.valid = table_valid;
  assign table_publish.epoch = table_epoch;
  assign table_publish.table_entry = table_entry;
  assign table_publish.point = table_point;
  assign thr_publish.valid = thr_valid;
  assign thr_publish.epoch = thr_epoch;
  assign thr_publish.thr = thr_thr;
  assign train_status.locked = train_locked;
  assign train_status.training = train_training;
  assign train_status.lock_event = train_lock_event;
  assign train_status.loss_event = train_loss_event;
  assign train_status.prbs_errors = train_prbs_errors;
  assign train_status.prbs_bits = train_prbs_bits;
  assign train_status.search_point = train_search_point;
  assign train_status.search_last = train_search_last;
  assign train_status.search_tried = train_search_tried;
  assign train_status.search_word = train_search_word;
  assign error_word.valid = err_valid;
  assign error_word.tag = err_tag;
  assign error_word.decision = err_decision;
  assign error_word.previous = err_previous;
  assign error_word.error = err_error;
  assign error_word.load = err_load;
  assign error_word.load_point = err_load_point;
  assign monitor.pe_errors = mon_pe_errors;
  assign monitor.pe_bits = mon_pe_bits;
  assign histogram.held = hist_held;
  assign histogram.data = hist_data;
  assign sample_word.valid = samples_valid;
  assign sample_word.tag = samples_tag;
  assign sample_word.data = samples_data;

  tme_mon_csr #(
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
  ) u_mon_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .adc_valid(adc_valid),
      .los      (los),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .cfg      (cfg),
      .coef     (coef_publish),
      .level    (level_publish),
      .table_bus(table_publish),
      .thr      (thr_publish),
      .train    (train_status),
      .err      (error_word),
      .mon      (monitor),
      .hist     (histogram),
      .samples  (sample_word)
  );

  // OUTPUTS
  assign cfg_active = cfg.active;
  assign cfg_freeze = cfg.freeze;
  assign cfg_dd_now = cfg.dd_now;
  assign cfg_take = cfg.take;
  assign cfg_block_start = cfg.block_start;
  assign cfg_block_end = cfg.block_end;
  assign cfg_epoch = cfg.epoch;
  assign mon_count_load = monitor.count_load;
  assign mon_count_value = monitor.count_value;
  assign hist_hold = histogram.hold;
  assign hist_addr = histogram.addr;

endmodule
