// Flat-port shell of tme_mlse for lint and synthesis of the unit alone.
module tme_mlse_flat #(
    parameter int P          = 100,
    parameter int ADC_W      = 8,
    parameter int MLSE_BLOCK = 50,
    parameter int MLSE_ACQ   = 16,
    parameter int MLSE_TB    = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                              cfg_pam4,
    input logic                              cfg_reload_lvl,
    input logic                              cfg_mod_change,
    input logic [15:0][tme_pkg::FIELD_W-1:0] cfg_table_init,

    input logic                            in_valid,
    input tme_pkg::tag_t                   in_tag,
    input logic          [P*(ADC_W+4)-1:0] in_data,

    input logic                        table_valid,
    input logic [tme_pkg::EPOCH_W-1:0] table_epoch,
    input logic [    16*(ADC_W+4)-1:0] table_entry,
    input logic [                 2:0] table_point,

    output logic                            out_valid,
    output tme_pkg::tag_t                   out_tag,
    output logic          [        2*P-1:0] out_decision,
    output logic          [            1:0] out_previous,
    output logic          [P*(ADC_W+5)-1:0] out_slicer_in,
    output logic          [4*(ADC_W+4)-1:0] out_level,
    output logic          [4*(ADC_W+5)-1:0] out_feedback,
    output logic          [            2:0] out_table_point,
    output logic                            out_point_match
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;

  tme_cfg_if cfg ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) word ();
  tme_table_if #(.Y_W(Y_W)) table_publish ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision_word ();

  // CONFIGURATION
  // Only the fields that the detector reads come from ports.
  always_comb begin
    cfg.active = tme_pkg::cfg_default(P, tme_pkg::MAX_NTAPS, ADC_W, 12, tme_pkg::MAX_POS_BUILT);
    cfg.active.pam4 = cfg_pam4;
    cfg.active.reload_lvl = cfg_reload_lvl;
    cfg.active.mod_change = cfg_mod_change;
    cfg.active.table_init = cfg_table_init;
  end

  assign cfg.freeze = 1'b0;
  assign cfg.dd_now = 1'b0;
  assign cfg.take = 1'b0;
  assign cfg.block_start = 1'b0;
  assign cfg.block_end = 1'b0;
  assign cfg.epoch = '0;

  assign word.valid = in_valid;
  assign word.tag = in_tag;
  assign word.data = in_data;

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
      .in           (word),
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
