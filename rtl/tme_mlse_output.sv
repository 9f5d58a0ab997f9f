// Reorder of completed MLSE blocks into words, previous decision and slicer inputs.
module tme_mlse_output
  import tme_mlse_pkg::*;
#(
    parameter  int P           = 100,
    parameter  int ADC_W       = 8,
    parameter  int MLSE_BLOCK  = 50,
    parameter  int MLSE_ACQ    = 16,
    parameter  int MLSE_TB     = 16,
    localparam int Y_W         = ADC_W + 4,
    localparam int X_W         = Y_W + 1,
    localparam int NB          = P / MLSE_BLOCK,
    localparam int WIN         = MLSE_ACQ + MLSE_BLOCK + MLSE_TB,
    localparam int WL          = 1 + (MLSE_TB - 1) / P,
    // Word n is written on arrival and read when word n + WL has been in for
    // WIN + 3 cycles, and at most one word arrives per cycle.
    localparam int FIFO_DEPTH  = 1 << $clog2(WL + WIN + 5),
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                                in_valid,
    input tme_pkg::tag_t                       in_tag,
    input logic          [     P-1:0][Y_W-1:0] in_data,
    input logic          [BANK_W-1:0]          word_bank,
    input logic                                word_clear,

    input logic                                         launch_emit,
    // A lane whose block leaves as soon as it completes needs no valid.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [   NB-1:0]                          done_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input symbol_t [   NB-1:0][MLSE_BLOCK-1:0]          done_decision,
    input logic    [BANKS-1:0][   ENTRIES-1:0][Y_W-1:0] banks,
    input logic    [BANKS-1:0][           2:0]          bank_point,
    input logic    [BANKS-1:0]                          bank_published,

    output logic                                out_valid,
    output tme_pkg::tag_t                       out_tag,
    output symbol_t       [     P-1:0]          out_decision,
    output symbol_t                             out_previous,
    output logic          [     P-1:0][X_W-1:0] out_slicer_in,
    output logic          [STATES-1:0][Y_W-1:0] out_level,
    output logic          [       2:0]          out_table_point,
    output logic                                out_point_match,
    output logic          [BANK_W-1:0]          out_bank
);

  localparam int DELTA_W = Y_W + 1;
  localparam int SUM_W = Y_W + 2;
  localparam int EMIT_DELAY = WIN + 2;

  localparam logic signed [SUM_W-1:0] X_MAX = SUM_W'((1 << (X_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] X_MIN = -SUM_W'(1 << (X_W - 1));

  typedef struct packed {
    tme_pkg::tag_t         tag;
    logic [BANK_W-1:0]     bank;
    logic                  clear;  // modulation change: previous decision is 0
    logic [P-1:0][Y_W-1:0] data;
  } entry_t;

  // WORD FIFO
  // The FFE outputs of every valid word wait here for their decisions.
  entry_t                   write_entry;
  entry_t                   read_entry;
  logic   [FIFO_ADDR_W-1:0] write_pointer;
  logic   [FIFO_ADDR_W-1:0] read_pointer;
  logic                     read_enable;

  assign write_entry = '{tag: in_tag, bank: word_bank, clear: word_clear, data: in_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (in_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (read_enable) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  tme_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_fifo (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(write_pointer),
      .wr_data(write_entry),
      .rd_en  (read_enable),
      .rd_addr(read_pointer),
      .rd_data(read_entry)
  );

  // EMIT TIMING
  // A launch that completes word n - WL reads that word two cycles preceding
  // its blocks are all decided.
  logic [EMIT_DELAY-1:0] emit_q;
  logic                  reorder_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_q <= '0;
      reorder_valid <= 1'b0;
    end else begin
      emit_q <= {emit_q[EMIT_DELAY-2:0], launch_emit};
      reorder_valid <= read_enable;
    end
  end

  assign read_enable = emit_q[EMIT_DELAY-1];

  // REORDER
  // Every launch completes one block per lane. Lane r's block of the word now
  // leaving was completed WL - LAG launches ago.
  symbol_t [P-1:0] decision;

  for (genvar r = 0; r < NB; r++) begin : g_lane
    localparam int LAG = tme_mlse_pkg::lane_lag(r, P, MLSE_BLOCK, MLSE_TB);
    localparam int DEPTH = WL - LAG;

    if (DEPTH == 0) begin : g_direct
      assign decision[r*MLSE_BLOCK+:MLSE_BLOCK] = done_decision[r];
    end else begin : g_chain
      symbol_t [DEPTH-1:0][MLSE_BLOCK-1:0] chain_q;

      always_ff @(posedge clk) begin
        if (done_valid[r]) begin
          chain_q[0] <= done_decision[r];
          for (int k = 1; k < DEPTH; k++) begin
            chain_q[k] <= chain_q[k-1];
          end
        end
      end

      assign decision[r*MLSE_BLOCK+:MLSE_BLOCK] = chain_q[DEPTH-1];
    end
  end

  // PREVIOUS DECISION AND TABLE OF THE WORD
  symbol_t                            carry_q;
  symbol_t                            previous;
  logic    [ENTRIES-1:0][    Y_W-1:0] word_table;
  logic    [        2:0]              word_point;
  logic                               word_published;
  logic    [ENTRIES-1:0][DELTA_W-1:0] delta;

  assign previous = read_entry.clear ? '0 : carry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (reorder_valid) begin
      carry_q <= decision[P-1];
    end
  end

  // A bank is never written while a word holds it, so its point is read as the word leaves.
  always_comb begin
    unique case (read_entry.bank)
      2'd1: begin
        word_table = banks[1];
        word_point = bank_point[1];
        word_published = bank_published[1];
      end
      2'd2: begin
        word_table = banks[2];
        word_point = bank_point[2];
        word_published = bank_published[2];
      end
      default: begin
        word_table = banks[0];
        word_point = bank_point[0];
        word_published = bank_published[0];
      end
    endcase
  end

  // delta[4i+j] = T[j][j] - T[i][j] moves the slicer input onto the level grid
  always_comb begin
    for (int i = 0; i < STATES; i++) begin
      for (int j = 0; j < STATES; j++) begin
        delta[i*STATES+j] = DELTA_W'(signed'(word_table[j*STATES+j]))
            - DELTA_W'(signed'(word_table[i*STATES+j]));
      end
    end
  end

  logic                                     slice_valid;
  tme_pkg::tag_t                            slice_tag;
  logic          [ BANK_W-1:0]              slice_bank;
  logic          [      P-1:0][    Y_W-1:0] slice_data;
  symbol_t       [      P-1:0]              slice_decision;
  symbol_t                                  slice_previous;
  logic          [ENTRIES-1:0][DELTA_W-1:0] slice_delta;
  logic          [ STATES-1:0][    Y_W-1:0] slice_level;
  logic          [        2:0]              slice_table_point;
  logic                                     slice_point_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_valid <= 1'b0;
    end else begin
      slice_valid <= reorder_valid;
    end
  end

  always_ff @(posedge clk) begin
    slice_tag <= read_entry.tag;
    slice_bank <= read_entry.bank;
    slice_data <= read_entry.data;
    slice_decision <= decision;
    slice_previous <= previous;
    slice_delta <= delta;
    slice_table_point <= word_point;
    slice_point_match <= word_published && (word_point == read_entry.tag.point);
    for (int l = 0; l < STATES; l++) begin
      slice_level[l] <= word_table[l*STATES+l];
    end
  end

  // SLICER INPUTS
  logic [P-1:0][X_W-1:0] slicer_in;

  for (genvar k = 0; k < P; k++) begin : g_symbol
    symbol_t                 preceding;
    logic signed [SUM_W-1:0] sum;

    if (k == 0) begin : g_first
      assign preceding = slice_previous;
    end else begin : g_next
      assign preceding = slice_decision[k-1];
    end

    assign sum = SUM_W'(signed'(slice_data[k]))
        + SUM_W'(signed'(slice_delta[{preceding, slice_decision[k]}]));

    always_comb begin
      if (sum > X_MAX) begin
        slicer_in[k] = X_MAX[X_W-1:0];
      end else if (sum < X_MIN) begin
        slicer_in[k] = X_MIN[X_W-1:0];
      end else begin
        slicer_in[k] = sum[X_W-1:0];
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= slice_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_tag         <= slice_tag;
    out_bank        <= slice_bank;
    out_decision    <= slice_decision;
    out_previous    <= slice_previous;
    out_slicer_in   <= slicer_in;
    out_level       <= slice_level;
    out_table_point <= slice_table_point;
    out_point_match <= slice_point_match;
  end

endmodule
