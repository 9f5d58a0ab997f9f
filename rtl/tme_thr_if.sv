// Threshold publish from the slicer.
interface tme_thr_if #(
    parameter int Y_W = 12
);
  logic                        valid;
  logic [tme_pkg::EPOCH_W-1:0] epoch;
  logic [           3*Y_W-1:0] thr;  // always the slicer's current thresholds

  modport source(output valid, output epoch, output thr);
  modport sink(input valid, input epoch, input thr);
endinterface
