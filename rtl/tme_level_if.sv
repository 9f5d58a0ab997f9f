// DFE tap and level publish from adaptation.
interface tme_level_if #(
    parameter int Y_W = 12
);
  logic                        valid;
  logic [tme_pkg::EPOCH_W-1:0] epoch;
  logic [    tme_pkg::B_W-1:0] tap;  // held between publishes
  logic [           4*Y_W-1:0] level;

  modport source(output valid, output epoch, output tap, output level);
  modport sink(input valid, input epoch, input tap, input level);
endinterface
