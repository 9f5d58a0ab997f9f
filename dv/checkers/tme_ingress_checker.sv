// Assertions on the ingress pipeline, DC register and LOS window.
module tme_ingress_checker #(
    parameter int P     = 100,
    parameter int ADC_W = 8,
    parameter int SPS   = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          adc_valid,
    input logic                          out_valid,
    input logic                          out_freeze,
    input logic        [P*SPS*ADC_W-1:0] out_data,
    input logic                          los,
    input logic                          word_done,
    input logic                          window_close,
    input logic        [           15:0] window_words,
    input logic        [           15:0] los_win,
    input logic                          dc_en,
    input logic signed [     ADC_W+16:0] dc
);

  localparam int LATENCY = tme_pkg::AT_FFE_IN;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PIPELINE
  a_latency :
  assert property (adc_valid |-> ##LATENCY out_valid);
  a_no_extra_word :
  assert property (out_valid |-> $past(adc_valid, LATENCY));
  a_output_known :
  assert property (out_valid |-> !$isunknown(out_data));

  // LOSS OF SIGNAL
  a_los_freezes_word :
  assert property (out_valid && los |-> out_freeze);
  a_los_moves_at_window_close :
  assert property ($changed(los) |-> $past(word_done && window_close) || !$past(rst_n));
  a_window_inside :
  assert property (word_done && los_win != '0 |=> window_words < $past(los_win));

  // DC
  a_dc_cleared_when_off :
  assert property (word_done && !dc_en |=> dc == '0);

  // RESET
  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> !out_valid && !los && dc == '0 && window_words == '0);

endmodule

bind tme_ingress tme_ingress_checker #(
    .P    (P),
    .ADC_W(ADC_W),
    .SPS  (SPS)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .adc_valid   (adc_valid),
    .out_valid   (out.valid),
    .out_freeze  (out.tag.freeze),
    .out_data    (out.data),
    .los         (los),
    .word_done   (sum_valid),
    .window_close(window_close),
    .window_words(window_words_q),
    .los_win     (cfg_q.los_win),
    .dc_en       (cfg_q.dc_en),
    .dc          (dc_q)
);
