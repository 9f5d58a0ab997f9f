// Histogram readback between the slicer and the monitors.
interface tme_hist_if;
  logic        hold;  // level, hold the bins after the open window
  logic [ 8:0] addr;  // word index, (paddr - 0x800) / 4
  // A build without the readback registers leaves these open
  /* verilator lint_off UNUSEDSIGNAL */
  logic        held;
  logic [31:0] data;  // value of the previous cycle's addr
  /* verilator lint_on UNUSEDSIGNAL */

  modport slicer(input hold, input addr, output held, output data);
  modport monitor(output hold, output addr, input held, input data);
endinterface
