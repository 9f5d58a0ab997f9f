// The synthesized decoder top is renamed tme_rsfec_netlist, and this shell
// takes the RTL's name and parameters, so that the testbenches bind to it
// unchanged. The configuration of the netlist comes in through the
// TME_NETLIST_* macros.
module tme_rsfec #(
    parameter int P     = `TME_NETLIST_P,
    parameter int CNT_W = `TME_NETLIST_CNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic           in_valid,
    input logic [2*P-1:0] in_bits,

    output logic                               out_valid,
    output logic [  tme_rsfec_pkg::WORD_W-1:0] out_data,
    output logic                               out_first,
    output logic                               out_last,
    output logic [tme_rsfec_pkg::ERRORS_W-1:0] out_errors,
    output logic                               out_uncorrectable,
    output logic                               lock,
    output logic                               degraded,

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

    output logic irq
);

  // CONFIGURATION CHECK
  initial begin
    if (P != `TME_NETLIST_P || CNT_W != `TME_NETLIST_CNT_W) begin
      $fatal(
          1,
          "the testbench asks for P %0d CNT_W %0d, which is not the configuration of the netlist",
          P, CNT_W);
    end
  end

  // NETLIST
  tme_rsfec_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .in_valid         (in_valid),
      .in_bits          (in_bits),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .lock             (lock),
      .degraded         (degraded),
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
