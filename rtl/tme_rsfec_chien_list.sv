// Working error list of the Chien pass, filled in codeword order by a prefix count of the roots.
module tme_rsfec_chien_list
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
#(
    localparam int ROOTS_W = $clog2(RS_T + 2)  // root count, saturated at RS_T + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                               in_valid,
    input logic [     INDEX_W-1:0]            in_word,
    input logic [WORD_SYMBOLS-1:0]            root,
    input logic [WORD_SYMBOLS-1:0][SYM_W-1:0] odd_value,
    input logic [WORD_SYMBOLS-1:0][SYM_W-1:0] omega_value,

    output logic [ROOTS_W-1:0]                 root_count,
    output logic [   RS_T-1:0]                 entry_valid,
    output logic [   RS_T-1:0][POSITION_W-1:0] entry_position,
    output logic [   RS_T-1:0][     SYM_W-1:0] entry_odd,
    output logic [   RS_T-1:0][     SYM_W-1:0] entry_omega
);

  localparam int LEVELS = $clog2(WORD_SYMBOLS);
  localparam int RANK_W = LEVELS + 1;  // 0 to 32 roots in a word
  localparam int INDEX_SUM_W = RANK_W + 1;
  localparam int LANE_W = $clog2(WORD_SYMBOLS);
  localparam logic [ROOTS_W-1:0] OVERFLOW = ROOTS_W'(RS_T + 1);

  logic [WORD_SYMBOLS-1:0][RANK_W-1:0] level_sum[LEVELS+1];

  logic rank_valid_q;
  logic [INDEX_W-1:0] rank_word_q;
  logic [WORD_SYMBOLS-1:0] rank_root_q;
  logic [WORD_SYMBOLS-1:0][RANK_W-1:0] rank_q;  // roots up to and including the position
  logic [WORD_SYMBOLS-1:0][SYM_W-1:0] rank_odd_q;
  logic [WORD_SYMBOLS-1:0][SYM_W-1:0] rank_omega_q;

  logic [ROOTS_W-1:0] base;
  logic [ROOTS_W-1:0] count_q;
  logic [RANK_W:0] count_sum;
  logic [WORD_SYMBOLS-1:0][INDEX_SUM_W-1:0] slot_index;
  logic [RS_T-1:0] slot_hit;
  logic [RS_T-1:0][POSITION_W-1:0] slot_position;
  logic [RS_T-1:0][SYM_W-1:0] slot_odd;
  logic [RS_T-1:0][SYM_W-1:0] slot_omega;

  // PREFIX COUNT
  // Sklansky tree of the root flags, five adder levels for 32 positions.
  for (genvar j = 0; j < WORD_SYMBOLS; j++) begin : g_flag
    assign level_sum[0][j] = RANK_W'(root[j]);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar j = 0; j < WORD_SYMBOLS; j++) begin : g_sum
      if (((j >> level) & 1) != 0) begin : g_add
        assign level_sum[level+1][j] = level_sum[level][j] + level_sum[level][((j>>level)<<level)-1];
      end else begin : g_keep
        assign level_sum[level+1][j] = level_sum[level][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    rank_word_q  <= in_word;
    rank_root_q  <= root;
    rank_q       <= level_sum[LEVELS];
    rank_odd_q   <= odd_value;
    rank_omega_q <= omega_value;
  end

  // COMPACTION
  // Position j of the word goes to slot base + rank - 1. Ranks rise with j,
  // so each slot takes at most one position, and roots past slot 14 are
  // only counted.
  assign base = (rank_word_q == '0) ? '0 : count_q;

  always_comb begin
    slot_hit = '0;
    slot_position = '0;
    slot_odd = '0;
    slot_omega = '0;
    for (int j = 0; j < WORD_SYMBOLS; j++) begin
      slot_index[j] = INDEX_SUM_W'(base) + INDEX_SUM_W'(rank_q[j]) - INDEX_SUM_W'(1);
      for (int s = 0; s < RS_T; s++) begin
        if (rank_root_q[j] && slot_index[j] == INDEX_SUM_W'(s)) begin
          slot_hit[s] = 1'b1;
          slot_position[s] = slot_position[s] | {rank_word_q, LANE_W'(j)};
          slot_odd[s] = slot_odd[s] | rank_odd_q[j];
          slot_omega[s] = slot_omega[s] | rank_omega_q[j];
        end
      end
    end
  end

  assign count_sum = (RANK_W + 1)'(base) + (RANK_W + 1)'(rank_q[WORD_SYMBOLS-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      entry_valid <= '0;
    end else if (rank_valid_q) begin
      count_q <= (count_sum > (RANK_W + 1)'(OVERFLOW)) ? OVERFLOW : ROOTS_W'(count_sum);
      for (int s = 0; s < RS_T; s++) begin
        if (slot_hit[s]) begin
          entry_valid[s] <= 1'b1;
        end else if (rank_word_q == '0) begin
          entry_valid[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid_q) begin
      for (int s = 0; s < RS_T; s++) begin
        if (slot_hit[s]) begin
          entry_position[s] <= slot_position[s];
          entry_odd[s] <= slot_odd[s];
          entry_omega[s] <= slot_omega[s];
        end
      end
    end
  end

  assign root_count = count_q;

endmodule
