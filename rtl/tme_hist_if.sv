// Histogram readback between the slicer and the register block.
interface tme_hist_if;
  logic        hold;  // host asks the bins to hold after the current window
  logic        held;  // bins are held
  logic [ 8:0] addr;  // word index, driven from paddr every cycle
  logic [31:0] data;  // word at the previous cycle's addr

  modport source(input hold, output held, input addr, output data);
  modport sink(output hold, input held, output addr, input data);
endinterface
