// Flat-port shell of tme_cdr_ted for lint and synthesis of the unit alone.
module tme_cdr_ted_flat #(
    parameter int P     = 100,
    parameter int SPS   = 1,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                   obs_early_valid,
    input logic [P*SPS*ADC_W-1:0] obs_early_samples,
    input logic                   obs_valid,
    input logic [P*SPS*ADC_W-1:0] obs_samples,
    input logic [        2*P-1:0] obs_decisions,
    input logic                   obs_pam4,

    input logic cfg_src_decided,
    input logic state_acq,

    output logic                                 sums_z_valid,
    output logic                                 sums_z_acq,
    output logic signed [  tme_cdr_pkg::Z_W-1:0] sums_z,
    output logic                                 sums_early_valid,
    output logic                                 sums_early_change,
    output logic        [  tme_cdr_pkg::E_W-1:0] sums_e,
    output logic        [tme_cdr_pkg::LVI_W-1:0] sums_lvi,
    output logic                                 pam4
);

  tme_cdr_cfg_if cfg ();
  tme_cdr_state_if state ();
  tme_cdr_sums_if sums ();

  assign cfg.src_decided = cfg_src_decided;
  assign state.acq = state_acq;

  tme_cdr_ted #(
      .P    (P),
      .SPS  (SPS),
      .ADC_W(ADC_W)
  ) u_ted (
      .clk              (clk),
      .rst_n            (rst_n),
      .obs_early_valid  (obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (obs_pam4),
      .cfg              (cfg),
      .state            (state),
      .sums             (sums),
      .pam4             (pam4)
  );

  assign sums_z_valid = sums.z_valid;
  assign sums_z_acq = sums.z_acq;
  assign sums_z = sums.z;
  assign sums_early_valid = sums.early_valid;
  assign sums_early_change = sums.early_change;
  assign sums_e = sums.e;
  assign sums_lvi = sums.lvi;

endmodule
