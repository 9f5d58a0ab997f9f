// Error-variance SNR over a window of words, in fixed-point dB.
module tme_mon_snr #(
    parameter int                  P           = 8,
    parameter int                  Y_W         = 12,
    parameter logic [3:0][Y_W-1:0] RESET_LEVEL = '0,
    parameter logic [4:0]          RESET_WIN   = 5'd10,
    parameter logic                RESET_EN    = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                      word_valid,  // error word at t_n + 18
    input logic                      word_flag,
    input logic [  2*P-1:0]          decision,
    input logic [P*Y_W-1:0]          error,
    input logic                      new_en,      // active copy at the flagged word
    input logic [      4:0]          new_win,
    input logic [      3:0][Y_W-1:0] new_level,

    output logic        done,          // results change at the end of this cycle
    output logic        result_valid,
    output logic [15:0] snr_db,
    output logic [31:0] signal_sum,    // window sums above bit 15
    output logic [31:0] error_sum
);

  localparam int ACC_W = 48;
  localparam int SQ_W = 2 * Y_W - 1;
  localparam int CNT_W = $clog2(P + 1);
  localparam int WORD_W = SQ_W + CNT_W;
  localparam int GROUP = 4;
  localparam int G1 = (P + GROUP - 1) / GROUP;
  localparam int G2 = (G1 + GROUP - 1) / GROUP;
  localparam int G1_W = SQ_W + 2;
  localparam int G2_W = SQ_W + 4;
  localparam int WIN_COUNT_W = 17;
  localparam int K_W = 6;
  localparam int INDEX_W = 5;
  localparam int LG_W = K_W + 10 + 1;
  localparam int D_W = LG_W + 1;
  localparam int SCALE = 49321;  // 10*log10(2) with 14 fraction bits
  localparam int PRODUCT_W = D_W + 17;
  localparam logic [31:0][9:0] LOG_TABLE = {
    10'd1012,
    10'd989,
    10'd965,
    10'd941,
    10'd916,
    10'd891,
    10'd866,
    10'd840,
    10'd813,
    10'd787,
    10'd759,
    10'd731,
    10'd703,
    10'd674,
    10'd644,
    10'd614,
    10'd584,
    10'd552,
    10'd520,
    10'd487,
    10'd454,
    10'd419,
    10'd384,
    10'd348,
    10'd311,
    10'd273,
    10'd234,
    10'd194,
    10'd153,
    10'd111,
    10'd68,
    10'd23
  };

  // WINDOW CONTROL
  logic                   en_q;
  logic [            4:0] win_q;
  logic [WIN_COUNT_W-1:0] count_q;
  logic                   en;
  logic [            4:0] win;
  logic                   first;
  logic [WIN_COUNT_W-1:0] count;
  logic                   last;

  assign en = word_flag ? new_en : en_q;
  assign win = word_flag ? new_win : win_q;
  assign first = word_flag || (count_q == '0);
  assign count = first ? WIN_COUNT_W'(1) : count_q + 1'b1;
  assign last = (count == (WIN_COUNT_W'(1) << win));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q    <= RESET_EN;
      win_q   <= RESET_WIN;
      count_q <= '0;
    end else if (word_valid) begin
      if (word_flag) begin
        en_q  <= new_en;
        win_q <= new_win;
      end
      count_q <= (!en || last) ? '0 : count;
    end
  end

  // LEVEL POWER OF THE EPOCH
  // The flagged word reaches the products one cycle later, so it already sees its own squares.
  function automatic logic [SQ_W-1:0] square_of(input logic [Y_W-1:0] value);
    logic signed [SQ_W-1:0] wide;
    wide = SQ_W'($signed(value));
    return wide * wide;
  endfunction

  logic [3:0][SQ_W-1:0] level_square_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < 4; l++) begin
        level_square_q[l] <= square_of(RESET_LEVEL[l]);
      end
    end else if (word_valid && word_flag) begin
      for (int l = 0; l < 4; l++) begin
        level_square_q[l] <= square_of(new_level[l]);
      end
    end
  end

  // SQUARES AND SYMBOL COUNTS
  logic [P-1:0][ SQ_W-1:0] square;
  logic [  3:0][CNT_W-1:0] symbols;

  for (genvar k = 0; k < P; k++) begin : g_square
    assign square[k] = square_of(error[k*Y_W+:Y_W]);
  end

  for (genvar l = 0; l < 4; l++) begin : g_symbols
    logic [P-1:0] match;

    for (genvar k = 0; k < P; k++) begin : g_match
      assign match[k] = (decision[2*k+:2] == 2'(l));
    end

    tme_slicer_sum_tree #(
        .N    (P),
        .IN_W (1),
        .OUT_W(CNT_W)
    ) u_count (
        .operand(match),
        .sum    (symbols[l])
    );
  end

  logic                    a_valid_q;
  logic                    a_first_q;
  logic                    a_last_q;
  logic [P-1:0][ SQ_W-1:0] a_square_q;
  logic [  3:0][CNT_W-1:0] a_symbols_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= word_valid && en;
    end
  end

  always_ff @(posedge clk) begin
    a_first_q   <= first;
    a_last_q    <= last;
    a_square_q  <= square;
    a_symbols_q <= symbols;
  end

  // ERROR TREE, FIRST LEVEL, AND LEVEL PRODUCTS
  logic [G1-1:0][  G1_W-1:0] group1;
  logic [   3:0][WORD_W-1:0] product;

  for (genvar g = 0; g < G1; g++) begin : g_group1
    logic [GROUP-1:0][SQ_W-1:0] operand;

    for (genvar m = 0; m < GROUP; m++) begin : g_operand
      assign operand[m] = (GROUP * g + m < P) ? a_square_q[GROUP*g+m] : '0;
    end

    tme_slicer_sum_tree #(
        .N    (GROUP),
        .IN_W (SQ_W),
        .OUT_W(G1_W)
    ) u_sum (
        .operand(operand),
        .sum    (group1[g])
    );
  end

  for (genvar l = 0; l < 4; l++) begin : g_product
    assign product[l] = WORD_W'(a_symbols_q[l]) * WORD_W'(level_square_q[l]);
  end

  logic                      b_valid_q;
  logic                      b_first_q;
  logic                      b_last_q;
  logic [G1-1:0][  G1_W-1:0] b_group_q;
  logic [   3:0][WORD_W-1:0] b_product_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    b_first_q   <= a_first_q;
    b_last_q    <= a_last_q;
    b_group_q   <= group1;
    b_product_q <= product;
  end

  // ERROR TREE, SECOND LEVEL, AND SIGNAL SUM
  logic [    G2-1:0][G2_W-1:0] group2;
  logic [WORD_W-1:0]           word_signal;

  for (genvar g = 0; g < G2; g++) begin : g_group2
    logic [GROUP-1:0][G1_W-1:0] operand;

    for (genvar m = 0; m < GROUP; m++) begin : g_operand
      assign operand[m] = (GROUP * g + m < G1) ? b_group_q[GROUP*g+m] : '0;
    end

    tme_slicer_sum_tree #(
        .N    (GROUP),
        .IN_W (G1_W),
        .OUT_W(G2_W)
    ) u_sum (
        .operand(operand),
        .sum    (group2[g])
    );
  end

  assign word_signal = (b_product_q[0] + b_product_q[1]) + (b_product_q[2] + b_product_q[3]);

  logic                        c_valid_q;
  logic                        c_first_q;
  logic                        c_last_q;
  logic [    G2-1:0][G2_W-1:0] c_group_q;
  logic [WORD_W-1:0]           c_signal_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c_first_q  <= b_first_q;
    c_last_q   <= b_last_q;
    c_group_q  <= group2;
    c_signal_q <= word_signal;
  end

  // ERROR TREE, LAST LEVEL
  logic [WORD_W-1:0] word_error;

  tme_slicer_sum_tree #(
      .N    (G2),
      .IN_W (G2_W),
      .OUT_W(WORD_W)
  ) u_word_error (
      .operand(c_group_q),
      .sum    (word_error)
  );

  logic              d_valid_q;
  logic              d_first_q;
  logic              d_last_q;
  logic [WORD_W-1:0] d_signal_q;
  logic [WORD_W-1:0] d_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    d_first_q  <= c_first_q;
    d_last_q   <= c_last_q;
    d_signal_q <= c_signal_q;
    d_error_q  <= word_error;
  end

  // WINDOW SUMS
  logic [ACC_W-1:0] signal_total;
  logic [ACC_W-1:0] error_total;
  logic [ACC_W-1:0] signal_acc_q;
  logic [ACC_W-1:0] error_acc_q;

  assign signal_total = (d_first_q ? '0 : signal_acc_q) + ACC_W'(d_signal_q);
  assign error_total  = (d_first_q ? '0 : error_acc_q) + ACC_W'(d_error_q);

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      signal_acc_q <= signal_total;
      error_acc_q  <= error_total;
    end
  end

  logic             e_valid_q;
  logic [ACC_W-1:0] e_signal_q;
  logic [ACC_W-1:0] e_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q && d_last_q;
    end
  end

  always_ff @(posedge clk) begin
    e_signal_q <= signal_total;
    e_error_q  <= error_total;
  end

  // LEADING ONE AND TABLE INDEX
  // Leading zeros are found by halving shifts, so the normalized value comes with
  // them and the index is its five bits under the leading one.
  localparam int NORM_W = 64;

  function automatic logic [K_W+INDEX_W-1:0] normalize(input logic [ACC_W-1:0] value);
    logic [NORM_W-1:0] norm;
    logic [     K_W:0] zeros;
    norm  = NORM_W'(value);
    zeros = '0;
    if (norm[63:32] == '0) begin
      norm  = norm << 32;
      zeros = zeros + 7'd32;
    end
    if (norm[63:48] == '0) begin
      norm  = norm << 16;
      zeros = zeros + 7'd16;
    end
    if (norm[63:56] == '0) begin
      norm  = norm << 8;
      zeros = zeros + 7'd8;
    end
    if (norm[63:60] == '0) begin
      norm  = norm << 4;
      zeros = zeros + 7'd4;
    end
    if (norm[63:62] == '0) begin
      norm  = norm << 2;
      zeros = zeros + 7'd2;
    end
    if (!norm[63]) begin
      norm  = norm << 1;
      zeros = zeros + 7'd1;
    end
    return {K_W'(7'd63 - zeros), norm[NORM_W-2-:INDEX_W]};
  endfunction

  logic [K_W-1:0] signal_k;
  logic [K_W-1:0] error_k;
  logic [INDEX_W-1:0] signal_index;
  logic [INDEX_W-1:0] error_index;

  assign {signal_k, signal_index} = normalize(e_signal_q);
  assign {error_k, error_index}   = normalize(e_error_q);

  logic               f_valid_q;
  logic               f_signal_zero_q;
  logic               f_error_zero_q;
  logic [    K_W-1:0] f_signal_k_q;
  logic [    K_W-1:0] f_error_k_q;
  logic [INDEX_W-1:0] f_signal_index_q;
  logic [INDEX_W-1:0] f_error_index_q;
  logic [       31:0] f_signal_high_q;
  logic [       31:0] f_error_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    f_signal_zero_q  <= (e_signal_q == '0);
    f_error_zero_q   <= (e_error_q == '0);
    f_signal_k_q     <= signal_k;
    f_error_k_q      <= error_k;
    f_signal_index_q <= signal_index;
    f_error_index_q  <= error_index;
    f_signal_high_q  <= e_signal_q[ACC_W-1:16];
    f_error_high_q   <= e_error_q[ACC_W-1:16];
  end

  // LOG DIFFERENCE
  logic signed [D_W-1:0] log_signal;
  logic signed [D_W-1:0] log_error;

  assign log_signal = D_W'({f_signal_k_q, LOG_TABLE[f_signal_index_q]});
  assign log_error  = D_W'({f_error_k_q, LOG_TABLE[f_error_index_q]});

  logic                  g_valid_q;
  logic                  g_signal_zero_q;
  logic                  g_error_zero_q;
  logic signed [D_W-1:0] g_difference_q;
  logic        [   31:0] g_signal_high_q;
  logic        [   31:0] g_error_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    g_signal_zero_q <= f_signal_zero_q;
    g_error_zero_q  <= f_error_zero_q;
    g_difference_q  <= log_signal - log_error;
    g_signal_high_q <= f_signal_high_q;
    g_error_high_q  <= f_error_high_q;
  end

  // SCALE TO DB
  logic signed [PRODUCT_W-1:0] scaled;

  assign scaled = PRODUCT_W'(g_difference_q) * $signed(
      PRODUCT_W'(SCALE)
  ) + $signed(
      PRODUCT_W'(1 << 15)
  );

  logic                        h_valid_q;
  logic                        h_signal_zero_q;
  logic                        h_error_zero_q;
  logic signed [PRODUCT_W-1:0] h_scaled_q;
  logic        [         31:0] h_signal_high_q;
  logic        [         31:0] h_error_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= g_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    h_signal_zero_q <= g_signal_zero_q;
    h_error_zero_q  <= g_error_zero_q;
    h_scaled_q      <= scaled;
    h_signal_high_q <= g_signal_high_q;
    h_error_high_q  <= g_error_high_q;
  end

  // ROUND, SATURATE AND SPECIAL CASES
  localparam int SHIFTED_W = PRODUCT_W - 16;
  localparam logic signed [SHIFTED_W-1:0] DB_MAX = SHIFTED_W'(32767);
  localparam logic signed [SHIFTED_W-1:0] DB_MIN = -SHIFTED_W'(32768);

  logic signed [SHIFTED_W-1:0] shifted;
  logic        [         15:0] db;

  assign shifted = SHIFTED_W'(h_scaled_q >>> 16);

  always_comb begin
    if (h_error_zero_q) begin
      db = 16'h7FFF;
    end else if (h_signal_zero_q) begin
      db = 16'h8000;
    end else if (shifted > DB_MAX) begin
      db = 16'h7FFF;
    end else if (shifted < DB_MIN) begin
      db = 16'h8000;
    end else begin
      db = shifted[15:0];
    end
  end

  logic        i_valid_q;
  logic [15:0] i_db_q;
  logic [31:0] i_signal_high_q;
  logic [31:0] i_error_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_valid_q <= 1'b0;
    end else begin
      i_valid_q <= h_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    i_db_q          <= db;
    i_signal_high_q <= h_signal_high_q;
    i_error_high_q  <= h_error_high_q;
  end

  // RESULTS
  logic        result_valid_q;
  logic [15:0] snr_db_q;
  logic [31:0] signal_sum_q;
  logic [31:0] error_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      snr_db_q       <= '0;
      signal_sum_q   <= '0;
      error_sum_q    <= '0;
    end else if (i_valid_q) begin
      result_valid_q <= 1'b1;
      snr_db_q       <= i_db_q;
      signal_sum_q   <= i_signal_high_q;
      error_sum_q    <= i_error_high_q;
    end
  end

  // A result that meets rst_n is dropped, and so is its interrupt.
  assign done = i_valid_q && rst_n;
  assign result_valid = result_valid_q;
  assign snr_db = snr_db_q;
  assign signal_sum = signal_sum_q;
  assign error_sum = error_sum_q;

endmodule
