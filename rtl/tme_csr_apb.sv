// APB4 slave protocol with one wait state.
module tme_csr_apb
  import tme_csr_pkg::*;
(
    input logic clk,
    input logic presetn,

    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    output logic [DATA_W-1:0] prdata,
    output logic              pready,
    output logic              pslverr,

    output logic              write_enable,  // accepted write completes this cycle
    input  logic              write_error,
    input  logic [DATA_W-1:0] read_data,     // read mux, sampled in the first access cycle
    input  logic              read_error
);

  logic              access;
  logic              first_access;
  logic              complete;
  logic              wait_q;
  logic              error_q;
  logic [DATA_W-1:0] read_data_q;

  // ACCESS PHASE
  // Every access is judged in its first access cycle and completes in the
  // next, so that no response depends on the address decode combinationally.
  assign access = psel & penable & presetn;
  assign first_access = access & ~wait_q;
  assign complete = access & wait_q;
  assign write_enable = complete & pwrite & ~error_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= first_access;
    end
  end

  always_ff @(posedge clk) begin
    if (first_access) begin
      error_q <= pwrite ? write_error : read_error;
      read_data_q <= read_data;
    end
  end

  // RESPONSE
  assign pready  = complete;
  assign pslverr = complete & error_q;
  assign prdata  = (complete & ~pwrite & ~error_q) ? read_data_q : '0;

endmodule
