// Flat-port shell of tme_cdr_freq for lint and synthesis of the unit alone.
module tme_cdr_freq_flat (
    input logic clk,
    input logic rst_n,

    input logic cfg_fd_en,
    input logic state_held,

    input logic                                 sums_z_valid,
    input logic                                 sums_z_acq,
    input logic signed [  tme_cdr_pkg::Z_W-1:0] sums_z,
    input logic                                 sums_early_valid,
    input logic                                 sums_early_change,
    input logic        [  tme_cdr_pkg::E_W-1:0] sums_e,
    input logic        [tme_cdr_pkg::LVI_W-1:0] sums_lvi,

    output logic signed [1:0] fd_sign
);

  tme_cdr_cfg_if cfg ();
  tme_cdr_state_if state ();
  tme_cdr_sums_if sums ();

  assign cfg.fd_en = cfg_fd_en;
  assign state.held = state_held;
  assign sums.z_valid = sums_z_valid;
  assign sums.z_acq = sums_z_acq;
  assign sums.z = sums_z;
  assign sums.early_valid = sums_early_valid;
  assign sums.early_change = sums_early_change;
  assign sums.e = sums_e;
  assign sums.lvi = sums_lvi;

  tme_cdr_freq u_freq (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .state  (state),
      .sums   (sums),
      .fd_sign(fd_sign)
  );

endmodule
