// Assertions of the frequency aid: sign rules, the conditions that stop it and the E history order.
module tme_cdr_freq_checker (
    input logic clk,
    input logic rst_n,

    input logic fd_en,
    input logic held,

    input logic                               sums_z_valid,
    input logic                               sums_z_acq,
    input logic signed [tme_cdr_pkg::Z_W-1:0] sums_z,
    input logic                               sums_early_valid,
    input logic        [tme_cdr_pkg::E_W-1:0] sums_e,

    input logic        [tme_cdr_pkg::E_HISTORY-1:0][tme_cdr_pkg::E_W-1:0] history_q,
    input logic signed [                       1:0]                       fd_sign
);

  import tme_cdr_pkg::*;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [E_W-1:0] oldest;
  logic           aid_on;

  assign oldest = history_q[E_HISTORY-1];
  assign aid_on = sums_z_valid && sums_z_acq && fd_en && !held;

  // SIGN RULES
  a_sign_known :
  assert property (!$isunknown(fd_sign));
  a_sign_range :
  assert property (fd_sign != -2'sd2);
  a_sign_only_when_on :
  assert property (fd_sign != '0 |-> aid_on);
  a_zero_factor_gives_zero :
  assert property (sums_z == '0 || sums_e == oldest |-> fd_sign == '0);
  a_rising_error_follows_timing :
  assert property (aid_on && sums_e > oldest && sums_z != '0 |-> fd_sign == (sums_z > 0 ? 2'sd1 : -2'sd1));
  a_falling_error_opposes_timing :
  assert property (aid_on && sums_e < oldest && sums_z != '0 |-> fd_sign == (sums_z > 0 ? -2'sd1 : 2'sd1));
  a_acquisition_word_is_early :
  assert property (sums_z_valid && sums_z_acq |-> sums_early_valid);

  // E HISTORY
  a_history_shift :
  assert property (sums_early_valid |=> history_q == {$past(
      history_q[E_HISTORY-2:0]
  ), $past(
      sums_e
  )});
  a_history_held :
  assert property (!sums_early_valid |=> $stable(history_q));
  a_history_known :
  assert property (!$isunknown(history_q));

  // RESET
  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> history_q == '0);

endmodule

bind tme_cdr_freq tme_cdr_freq_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fd_en           (cfg.fd_en),
    .held            (state.held),
    .sums_z_valid    (sums.z_valid),
    .sums_z_acq      (sums.z_acq),
    .sums_z          (sums.z),
    .sums_early_valid(sums.early_valid),
    .sums_e          (sums.e),
    .history_q       (history_q),
    .fd_sign         (fd_sign)
);
