// Rotational frequency detector of the acquisition aid, with the history of slicer-error sums.
module tme_cdr_freq (
    input logic clk,
    input logic rst_n,

    tme_cdr_cfg_if.sink   cfg,
    tme_cdr_state_if.sink state,
    tme_cdr_sums_if.sink  sums,

    output logic signed [1:0] fd_sign
);

  import tme_cdr_pkg::*;

  // E HISTORY
  // Entry 0 holds the E of the last early word, entry E_HISTORY-1 the oldest.
  logic [E_HISTORY-1:0][E_W-1:0] history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (sums.early_valid) begin
      history_q <= {history_q[E_HISTORY-2:0], sums.e};
    end
  end

  // DETECTOR
  logic signed [1:0] timing_sign;
  logic signed [1:0] error_sign;
  logic              aid_on;

  assign timing_sign = sums.z == '0 ? 2'sd0 : sums.z < 0 ? -2'sd1 : 2'sd1;
  assign error_sign = sums.e == history_q[E_HISTORY-1] ? 2'sd0
      : sums.e < history_q[E_HISTORY-1] ? -2'sd1 : 2'sd1;

  // Only a word that entered in acquisition drives the aid, and that word is always an early word.
  assign aid_on = sums.z_valid && sums.z_acq && cfg.fd_en && !state.held;

  always_comb begin
    fd_sign = '0;
    if (aid_on && timing_sign != '0 && error_sign != '0) begin
      fd_sign = timing_sign == error_sign ? 2'sd1 : -2'sd1;
    end
  end

endmodule
