// DFE tap and level publish from adaptation.
interface tme_level_if #(
    parameter int Y_W = 12
);
  logic                        valid;
  logic [tme_pkg::EPOCH_W-1:0] epoch;
  logic [    tme_pkg::B_W-1:0] tap;  // held between publishes
  logic [           4*Y_W-1:0] level;
  logic [                 2:0] point;  // start point of the latest load

  modport source(output valid, output epoch, output tap, output level, output point);
  modport sink(input valid, input epoch, input tap, input level, input point);
endinterface
