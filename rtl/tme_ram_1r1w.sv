// One-read, one-write RAM with one cycle of read latency.
module tme_ram_1r1w #(
    parameter  int DEPTH  = 16,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef TME_USE_MACROS
  localparam int MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_model

    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

`ifdef TME_USE_MACROS
  if (USE_MACRO) begin : g_macro

    // MACRO SHAPE
    // The shallowest register file that holds the depth is used, and deeper
    // arrays stack rows of the 128-word macro.
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_W-1:0]               padded_wr_data;
    logic [        ROWS-1:0][PADDED_W-1:0] row_rd_data;
    logic [       ROW_W-1:0]               wr_row;
    logic [       ROW_W-1:0]               rd_row;
    logic [MACRO_ADDR_W-1:0]               macro_wr_addr;
    logic [MACRO_ADDR_W-1:0]               macro_rd_addr;

    assign padded_wr_data = PADDED_W'(wr_data);

    // ROW AND WORD ADDRESS
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_q;

      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);

      // A single row is read directly. A row register would hold no value
      // before the first read and could then index past the row.
      assign rd_data = row_rd_data[0][WIDTH-1:0];
    end

    // MACRO ARRAY
    // Mask bits are held high so that every bit of the word is written.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_rd_addr),
              .ren_in   (row_rd_en),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_wr_addr),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_rd_addr),
              .ren_in   (row_rd_en),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_wr_addr),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_rd_addr),
              .ren_in   (row_rd_en),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_wr_addr),
              .wen_in   (row_wr_en),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end

  end
`endif

endmodule
