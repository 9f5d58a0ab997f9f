// The synthesized clock-recovery top is renamed tme_cdr_netlist, and this
// shell takes the RTL's name and parameters, so that the testbenches bind to it
// unchanged. The configuration of the netlist comes in through the
// TME_NETLIST_* macros.
module tme_cdr #(
    parameter int P     = `TME_NETLIST_P,
    parameter int SPS   = `TME_NETLIST_SPS,
    parameter int ADC_W = `TME_NETLIST_ADC_W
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

    output logic [6:0] pi_code,
    output logic       lock,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  // CONFIGURATION CHECK
  initial begin
    if (P != `TME_NETLIST_P || SPS != `TME_NETLIST_SPS || ADC_W != `TME_NETLIST_ADC_W) begin
      $fatal(
          1,
          "the testbench asks for P %0d SPS %0d ADC_W %0d, which is not the configuration of the netlist",
          P, SPS, ADC_W);
    end
  end

  // NETLIST
  tme_cdr_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .obs_early_valid  (obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (obs_pam4),
      .los              (los),
      .pi_code          (pi_code),
      .lock             (lock),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

endmodule
