module tme_regfile_model #(
    parameter  int    DEPTH  = 64,
    parameter  int    WIDTH  = 64,
    parameter  string NAME   = "fakeregfile",
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];
  longint writes = 0;
  longint reads = 0;
  longint same_address_reads = 0;

  // WRITE PORT
  // An unknown enable or address spoils every word it could have written, so
  // that an X reaching the macro is not lost by the simulator's if.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      writes++;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (wmask_in[bit_index] === 1'b1) mem[waddr_in][bit_index] <= wdata_in[bit_index];
        else if (wmask_in[bit_index] !== 1'b0) mem[waddr_in][bit_index] <= 1'bx;
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) begin
        if ($isunknown(waddr_in) || waddr_in == ADDR_W'(word)) begin
          for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
            if (wmask_in[bit_index] !== 1'b0) mem[word][bit_index] <= 1'bx;
          end
        end
      end
    end
  end

  // READ PORT
  // Registered read of the word held before this edge's write. This matches
  // the behavioural array of the RAM wrapper. The Liberty model says nothing
  // about a read of the address being written, so such reads are counted.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
      reads++;
      if (wclk === 1'b1 && wen_in === 1'b1 && waddr_in === raddr_in) same_address_reads++;
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

  final begin
    $display("%m (%s): %0d writes, %0d reads, %0d of them of the address written in the same cycle",
             NAME, writes, reads, same_address_reads);
  end

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  tme_regfile_model #(
      .DEPTH(32),
      .WIDTH(46),
      .NAME ("fakeregfile_32x46")
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  tme_regfile_model #(
      .DEPTH(64),
      .WIDTH(64),
      .NAME ("fakeregfile_64x64")
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  tme_regfile_model #(
      .DEPTH(128),
      .WIDTH(64),
      .NAME ("fakeregfile_128x64")
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
