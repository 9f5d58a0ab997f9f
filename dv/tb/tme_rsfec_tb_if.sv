interface tme_rsfec_tb_if (
    input logic clk
);
  // Sized for the largest build, P = 128
  logic         rst_n;
  logic         presetn;
  logic         in_valid;
  logic [255:0] in_bits;
  logic         out_valid;
  logic [319:0] out_data;
  logic         out_first;
  logic         out_last;
  logic [  3:0] out_errors;
  logic         out_uncorrectable;
  logic         lock;
  logic         degraded;
  logic         irq;
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
endinterface
