// Flat-port shell of tme_rsfec_correct for layout of the unit alone.
module tme_rsfec_correct_layout #(
    parameter int P = 8
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_correct_en,

    input logic                              word_valid,
    input logic [tme_rsfec_pkg::INDEX_W-1:0] word_index,
    input logic [ tme_rsfec_pkg::WORD_W-1:0] word_data,

    input logic result_correctable,
    input logic [tme_rsfec_pkg::ERRORS_W-1:0] result_errors,
    input logic [tme_rsfec_pkg::BIT_ERRORS_W-1:0] result_bit_errors,
    input logic [tme_rsfec_pkg::RS_T-1:0] result_list_valid,
    input logic [tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::POSITION_W-1:0] result_list_position,
    input logic [tme_rsfec_pkg::RS_T-1:0][tme_rsfec_pkg::SYM_W-1:0] result_list_value,

    input logic lock_deliver,

    output logic                               out_valid,
    output logic [  tme_rsfec_pkg::WORD_W-1:0] out_data,
    output logic                               out_first,
    output logic                               out_last,
    output logic [tme_rsfec_pkg::ERRORS_W-1:0] out_errors,
    output logic                               out_uncorrectable,

    output logic                                   status_valid,
    output logic                                   status_uncorrectable,
    output logic [    tme_rsfec_pkg::ERRORS_W-1:0] status_errors,
    output logic [tme_rsfec_pkg::BIT_ERRORS_W-1:0] status_bit_errors
);

  tme_rsfec_cfg_if cfg ();
  tme_rsfec_word_if word ();
  tme_rsfec_result_if result ();
  tme_rsfec_lock_if lock ();
  tme_rsfec_status_if status ();

  // SETTINGS
  // Fields that the unit does not read are tied off.
  assign cfg.correct_en       = cfg_correct_en;
  assign cfg.restart          = 1'b0;
  assign cfg.lock_good        = '0;
  assign cfg.loss_bad         = '0;
  assign cfg.snapshot         = 1'b0;
  assign cfg.clear            = 1'b0;
  assign cfg.window           = '0;
  assign cfg.act_threshold    = '0;
  assign cfg.deact_threshold  = '0;

  // WORDS
  assign word.valid           = word_valid;
  assign word.index           = word_index;
  assign word.data            = word_data;
  assign word.offset          = '0;

  // RESULT
  assign result.valid         = 1'b0;
  assign result.correctable   = result_correctable;
  assign result.errors        = result_errors;
  assign result.bit_errors    = result_bit_errors;
  assign result.zero          = 1'b0;
  assign result.offset        = '0;
  assign result.list_select   = 1'b0;
  assign result.list_valid    = result_list_valid;
  assign result.list_position = result_list_position;
  assign result.list_value    = result_list_value;

  // LOCK
  assign lock.state           = tme_rsfec_pkg::LOCK_HUNT;
  assign lock.target          = '0;
  assign lock.deliver         = lock_deliver;
  assign lock.lock            = 1'b0;
  assign lock.lock_event      = 1'b0;
  assign lock.lost_event      = 1'b0;
  assign lock.status_offset   = '0;

  tme_rsfec_correct #(
      .P(P)
  ) u_correct (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .word             (word),
      .result           (result),
      .lock             (lock),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .status           (status)
  );

  assign status_valid         = status.valid;
  assign status_uncorrectable = status.uncorrectable;
  assign status_errors        = status.errors;
  assign status_bit_errors    = status.bit_errors;

endmodule
