// APB4 slave protocol with one read wait state.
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

    output logic              write_enable,  // write completes this cycle
    input  logic              write_error,
    input  logic [DATA_W-1:0] read_data,     // read mux, sampled in the first access cycle
    input  logic              read_error
);

  logic              access;
  logic              read_access;
  logic              read_sample;
  logic              read_complete;
  logic              read_wait_q;
  logic [DATA_W-1:0] read_data_q;

  // ACCESS PHASE
  assign access = psel & penable & presetn;
  assign read_access = access & ~pwrite;
  assign write_enable = access & pwrite;
  assign read_sample = read_access & ~read_wait_q;
  assign read_complete = read_access & read_wait_q;

  // READ PIPELINE
  always_ff @(posedge clk) begin
    if (!presetn) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= read_sample;
    end
  end

  always_ff @(posedge clk) begin
    if (read_sample) begin
      read_data_q <= read_data;
    end
  end

  // RESPONSE
  // The read error is taken in the completion cycle, so a datapath reset
  // that starts during the wait state still refuses the read.
  assign pready  = write_enable | read_complete;
  assign pslverr = (write_enable & write_error) | (read_complete & read_error);
  assign prdata  = (read_complete & ~read_error) ? read_data_q : '0;

endmodule
