// Snapshot of the adaptive state for register readback.
module tme_csr_snapshot #(
    parameter int NTAPS  = 31,
    parameter int COEF_W = 12,
    parameter int Y_W    = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                    request,    // SNAP write completes this cycle
    input logic [NTAPS*COEF_W-1:0] coef_bus,
    input logic [tme_pkg::B_W-1:0] tap_bus,
    input logic [       4*Y_W-1:0] level_bus,
    input logic [       3*Y_W-1:0] thr_bus,
    input logic [      16*Y_W-1:0] table_bus,

    output logic                    taken,
    output logic [NTAPS*COEF_W-1:0] coef,
    output logic [tme_pkg::B_W-1:0] tap,
    output logic [       4*Y_W-1:0] level,
    output logic [       3*Y_W-1:0] thr,
    output logic [      16*Y_W-1:0] table_rb
);

  logic capture_q;
  logic taken_q;

  // CAPTURE ONE CYCLE AFTER THE WRITE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      capture_q <= request;
      if (capture_q) begin
        taken_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q) begin
      coef  <= coef_bus;
      tap   <= tap_bus;
      level <= level_bus;
      thr   <= thr_bus;
    end
  end

  // MLSE TABLE
  // Only the MLSE build reads the table, so synthesis removes it from the DFE build.
  always_ff @(posedge clk) begin
    if (capture_q) begin
      table_rb <= table_bus;
    end
  end

  assign taken = taken_q;

endmodule
