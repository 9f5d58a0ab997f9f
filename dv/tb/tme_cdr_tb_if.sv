interface tme_cdr_tb_if (
    input logic clk
);
  // Sized for the largest build: P = 128, SPS = 2, ADC_W = 8
  logic          rst_n;
  logic          presetn;
  logic          obs_early_valid;
  logic [2047:0] obs_early_samples;
  logic          obs_valid;
  logic [2047:0] obs_samples;
  logic [ 255:0] obs_decisions;
  logic          obs_pam4;
  logic          los;
  logic [   6:0] pi_code;
  logic          lock;
  logic          irq;
  logic [  11:0] paddr;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
endinterface
