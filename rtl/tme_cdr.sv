// Digital clock recovery that drives the phase interpolator of one lane.
module tme_cdr #(
    parameter int P     = 100,
    parameter int SPS   = 1,
    parameter int ADC_W = 8,
    parameter int BUILD = tme_cdr_pkg::BUILD_DFE
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic                   obs_early_valid,
    input logic [P*SPS*ADC_W-1:0] obs_early_samples,
    input logic                   obs_valid,
    input logic [P*SPS*ADC_W-1:0] obs_samples,
    input logic [        2*P-1:0] obs_decisions,
    input logic                   obs_pam4,
    input logic                   los,

    output logic [tme_cdr_pkg::CODE_W-1:0] pi_code,
    output logic                           lock,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] pprot,    // protection is not checked by this slave
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  import tme_cdr_pkg::*;

  // PARAMETER CHECKS
  if (P < 8 || P > MAX_P || (P % 2) != 0) begin : g_bad_p
    $error("P must be even and in 8 to 128");
  end
  if (ADC_W < 6 || ADC_W > 8) begin : g_bad_adc_w
    $error("ADC_W must be in 6 to 8");
  end
  if (SPS < 1 || SPS > 2) begin : g_bad_sps
    $error("SPS must be 1 or 2");
  end
  if (BUILD != BUILD_DFE && BUILD != BUILD_MLSE) begin : g_bad_build
    $error("BUILD must be 0 (DFE) or 1 (MLSE)");
  end

  // UNIT CONNECTIONS
  tme_cdr_cfg_if cfg ();
  tme_cdr_sums_if sums ();
  tme_cdr_state_if state ();

  logic signed [   F_W-1:0] freq;
  logic        [  PH_W-1:0] phase;
  logic signed [       1:0] fd_sign;
  logic                     f_limit_event;
  logic                     lock_event;
  logic                     lost_event;
  logic        [   S_W-1:0] window_error;
  logic                     early_pam4;
  logic        [CODE_W-1:0] offset_applied;

  // DETECTOR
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
      .pam4             (early_pam4)
  );

  // FREQUENCY AID
  tme_cdr_freq u_freq (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .state  (state),
      .sums   (sums),
      .fd_sign(fd_sign)
  );

  // LOCK DETECTOR
  tme_cdr_lock #(
      .P(P)
  ) u_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .los         (los),
      .cfg         (cfg),
      .sums        (sums),
      .state       (state),
      .lock_event  (lock_event),
      .lost_event  (lost_event),
      .window_error(window_error)
  );

  // LOOP FILTER AND CODE
  tme_cdr_loop u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .state         (state),
      .sums          (sums),
      .fd_sign       (fd_sign),
      .pi_code       (pi_code),
      .phase         (phase),
      .freq          (freq),
      .f_limit_event (f_limit_event),
      .offset_applied(offset_applied)
  );

  // REGISTERS
  tme_cdr_csr #(
      .P    (P),
      .SPS  (SPS),
      .ADC_W(ADC_W),
      .BUILD(BUILD)
  ) u_csr (
      .clk           (clk),
      .presetn       (presetn),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg),
      .state         (state),
      .level         (sums.lvi),
      .pi_code       (pi_code),
      .phase         (phase),
      .freq          (freq),
      .window_error  (window_error),
      .pam4          (early_pam4),
      .offset_applied(offset_applied),
      .lock_event    (lock_event),
      .lost_event    (lost_event),
      .f_limit_event (f_limit_event)
  );

  assign lock = ~state.acq;

endmodule
