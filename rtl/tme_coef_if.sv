// FFE coefficient publish from adaptation.
interface tme_coef_if #(
    parameter int NTAPS  = 31,
    parameter int COEF_W = 12
);
  logic                        valid;
  logic [tme_pkg::EPOCH_W-1:0] epoch;
  logic [    NTAPS*COEF_W-1:0] coef;  // held between publishes

  modport source(output valid, output epoch, output coef);
  modport sink(input valid, input epoch, input coef);
endinterface
