interface tme_lane_tb_if (
    input logic clk
);
  logic          drop;          // no adc_valid for the next word
  logic [   6:0] pi_code;
  logic          adc_valid;
  logic [ 255:0] tx_symbols;    // symbol k in bits [2k +: 2]
  real           offset;        // UI from the eye centre, first symbol of the word
  longint        first_symbol;  // unwrapped record index of that symbol
  longint        word;
  longint        slew_errors;
  bit            reopen;        // the testbench opens reopen_path at the next falling edge
  string         reopen_path;
endinterface
