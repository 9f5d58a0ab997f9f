// FFE coefficient publish from adaptation.
interface tme_coef_if #(
    parameter int NTAPS  = 31,
    parameter int COEF_W = 12
);
  logic                              valid;
  logic [      tme_pkg::EPOCH_W-1:0] epoch;
  logic [          NTAPS*COEF_W-1:0] coef;  // held between publishes
  logic [                       2:0] point;  // start point of the latest load

  logic [tme_pkg::GEAR_STATUS_W-1:0] gear;  // step schedule after the latest publish

  modport source(output valid, output epoch, output coef, output point, output gear);
  modport sink(input valid, input epoch, input coef, input point, input gear);
endinterface
