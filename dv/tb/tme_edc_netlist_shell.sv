// The synthesized top is renamed tme_edc_netlist, and this shell takes its
// place under the RTL's name and parameters, so that the testbench and the
// port checker bind to it unchanged. The configuration of the netlist comes in
// through the TME_NETLIST_* macros.
`ifndef TME_NETLIST_BUILD
`define TME_NETLIST_BUILD 0
`endif
`ifndef TME_NETLIST_MLSE_BLOCK
`define TME_NETLIST_MLSE_BLOCK tme_pkg::MLSE_BLOCK_DEFAULT
`endif
`ifndef TME_NETLIST_MLSE_ACQ
`define TME_NETLIST_MLSE_ACQ tme_pkg::MLSE_ACQ_DEFAULT
`endif
`ifndef TME_NETLIST_MLSE_TB
`define TME_NETLIST_MLSE_TB tme_pkg::MLSE_TB_DEFAULT
`endif

module tme_edc #(
    parameter int P       = `TME_NETLIST_P,
    parameter int NTAPS   = `TME_NETLIST_NTAPS,
    parameter int ADC_W   = `TME_NETLIST_ADC_W,
    parameter int COEF_W  = `TME_NETLIST_COEF_W,
    parameter int SPS     = `TME_NETLIST_SPS,
    parameter int MAX_POS = `TME_NETLIST_MAX_POS,
    parameter int BUILD   = `TME_NETLIST_BUILD,

    parameter int MLSE_BLOCK = `TME_NETLIST_MLSE_BLOCK,
    parameter int MLSE_ACQ   = `TME_NETLIST_MLSE_ACQ,
    parameter int MLSE_TB    = `TME_NETLIST_MLSE_TB
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,

    output logic [2*P-1:0] rx_bits,
    output logic           rx_valid,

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

    output logic los,
    output logic irq,

    output logic                   obs_early_valid,
    output logic [P*SPS*ADC_W-1:0] obs_early_samples,
    output logic                   obs_valid,
    output logic [P*SPS*ADC_W-1:0] obs_samples,
    output logic [      2*P-1:0]   obs_decisions,
    output logic                   obs_pam4
);

  // CONFIGURATION CHECK
  initial begin
    if (P != `TME_NETLIST_P || NTAPS != `TME_NETLIST_NTAPS || ADC_W !=
        `TME_NETLIST_ADC_W
        || COEF_W != `TME_NETLIST_COEF_W || SPS !=
        `TME_NETLIST_SPS
        || MAX_POS != `TME_NETLIST_MAX_POS || BUILD !=
        `TME_NETLIST_BUILD
        || (BUILD == tme_pkg::BUILD_MLSE && (MLSE_BLOCK !=
        `TME_NETLIST_MLSE_BLOCK
        || MLSE_ACQ !=
        `TME_NETLIST_MLSE_ACQ
        || MLSE_TB != `TME_NETLIST_MLSE_TB))) begin
      $fatal(
          1,
          "the testbench asks for P %0d NTAPS %0d BUILD %0d, which is not the configuration of the netlist",
          P, NTAPS, BUILD);
    end
  end

  // NETLIST
  tme_edc_netlist u_netlist (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .rx_bits  (rx_bits),
      .rx_valid (rx_valid),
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
      .los      (los),
      .irq      (irq),
      .obs_early_valid  (obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (obs_pam4)
  );

endmodule
