// Port-level assertions on the equalizer top: APB4 handshake and known outputs.
module tme_edc_checker #(
    parameter int P       = 100,
    parameter int NTAPS   = 31,
    parameter int ADC_W   = 8,
    parameter int COEF_W  = 12,
    parameter int SPS     = 1,
    parameter int MAX_POS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   presetn,
    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,
    input logic [2*P-1:0]         rx_bits,
    input logic                   rx_valid,
    input logic [11:0]            paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [31:0]            pwdata,
    input logic [3:0]             pstrb,
    input logic [2:0]             pprot,
    input logic [31:0]            prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   los,
    input logic                   irq
);

  // RESET HISTORY
  // Outputs are checked from the cycle after the first cycle of each reset, so
  // the unknown state before any reset is not reported.
  logic rst_seen = 1'b0;
  logic presetn_seen = 1'b0;
  logic presetn_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) rst_seen <= 1'b1;
    if (!presetn) presetn_seen <= 1'b1;
    presetn_seen_q <= presetn_seen;
  end

  logic access;
  logic access_done;
  assign access = psel && penable;
  assign access_done = psel && penable && pready;

  // DATAPATH OUTPUTS
  a_rx_valid_known : assert property (@(posedge clk) rst_seen |-> !$isunknown(rx_valid))
    else $error("rx_valid is unknown");
  a_rx_bits_known : assert property (@(posedge clk) rst_seen && rx_valid |-> !$isunknown(rx_bits))
    else $error("rx_bits is unknown while rx_valid is high");
  a_no_valid_in_reset : assert property (@(posedge clk) rst_seen && !rst_n |-> !rx_valid)
    else $error("rx_valid is high while rst_n is low");
  a_los_known : assert property (@(posedge clk) rst_seen |-> !$isunknown(los))
    else $error("los is unknown");
  a_irq_known : assert property (@(posedge clk) presetn_seen_q |-> !$isunknown(irq))
    else $error("irq is unknown");

  // APB4 REQUESTER
  a_penable_needs_psel : assert property (@(posedge clk) penable |-> psel)
    else $error("penable without psel");
  a_setup_then_access : assert property (@(posedge clk) psel && !penable |=> psel && penable)
    else $error("setup phase not followed by an access phase");
  a_request_stable : assert property (@(posedge clk)
      psel && !access_done |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata)
                               && $stable(pstrb) && $stable(pprot))
    else $error("request changed before the transfer completed");
  a_access_held : assert property (@(posedge clk) access && !pready |=> access)
    else $error("access phase dropped before pready");

  // APB4 COMPLETER
  a_no_ready_in_reset : assert property (@(posedge clk) presetn_seen && !presetn |-> !pready)
    else $error("pready is high while presetn is low");
  a_pready_known : assert property (@(posedge clk) presetn_seen && access |-> !$isunknown(pready))
    else $error("pready is unknown in an access phase");
  a_pslverr_known : assert property (@(posedge clk) presetn_seen && access_done |-> !$isunknown(pslverr))
    else $error("pslverr is unknown at completion");
  a_prdata_known : assert property (@(posedge clk)
      presetn_seen && access_done && !pwrite |-> !$isunknown(prdata))
    else $error("prdata is unknown at read completion");
  a_refused_read_zero : assert property (@(posedge clk)
      access_done && !pwrite && pslverr |-> prdata == '0)
    else $error("refused read returned nonzero data");

  // Every transfer completes in its second access cycle, for a transfer whose
  // setup and access phases see presetn high.
  a_transfer_timing : assert property (@(posedge clk)
      presetn && psel && !penable ##1 presetn && access |-> !pready ##1 (!presetn || pready))
    else $error("transfer did not complete in its second access cycle");

endmodule

bind tme_edc tme_edc_checker #(
    .P      (P),
    .NTAPS  (NTAPS),
    .ADC_W  (ADC_W),
    .COEF_W (COEF_W),
    .SPS    (SPS),
    .MAX_POS(MAX_POS)
) u_tme_edc_checker (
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
    .irq      (irq)
);
