interface tme_adc_if (
    input logic clk
);
  logic          rst_n;
  logic [2047:0] adc_data;
  logic          adc_valid;
  int            symbol[128];  // transmitted symbols of the word on adc_data, -1 where unknown
  logic [255:0]  rx_bits;
  logic          rx_valid;
  logic          los;
  logic          irq;
  logic          obs_early_valid;
  logic [2047:0] obs_early_samples;
  logic          obs_valid;
  logic [2047:0] obs_samples;
  logic [ 255:0] obs_decisions;
  logic          obs_pam4;
endinterface

interface tme_apb_if (
    input logic clk
);
  logic        presetn;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
