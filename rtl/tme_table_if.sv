// MLSE table publish from adaptation.
interface tme_table_if #(
    parameter int Y_W = 12
);
  logic valid;
  logic [tme_pkg::EPOCH_W-1:0] epoch;
  logic [16*Y_W-1:0] table_entry;  // T[i][j] in [(4*i+j)*Y_W +: Y_W], held between publishes
  logic [2:0] point;  // start point of the latest load

  modport source(output valid, output epoch, output table_entry, output point);
  modport sink(input valid, input epoch, input table_entry, input point);
endinterface
