// Mean error of each level over the last closed window, for the mirrored bins.
module tme_slicer_centre #(
    parameter int P   = 8,
    parameter int Y_W = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      count,      // word enters the window
    input  logic                      first,      // word opens the window
    input  logic                      close,      // word closes the window
    input  logic                      pam4,
    input  logic [      4:0]          window,     // log2 symbols
    input  logic [P*Y_W-1:0]          error,      // errors sent to adaptation
    input  logic [  2*P-1:0]          symbol,     // their symbols
    output logic [      3:0][Y_W-1:0] mean_error
);

  localparam int GROUP = 16;  // symbols per first-stage sum
  localparam int GROUP_SIZE = (P < GROUP) ? P : GROUP;
  localparam int GROUPS = (P + GROUP - 1) / GROUP;
  localparam int GROUP_W = Y_W + $clog2(GROUP_SIZE);
  localparam int WORD_W = Y_W + $clog2(P);
  localparam int SUM_W = Y_W + 22;  // 2**20 symbols and a word beyond
  localparam int STAGES = 3;
  localparam logic signed [SUM_W-1:0] D_MAX = SUM_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] D_MIN = -SUM_W'(1 << (Y_W - 1));

  // CONTROL PIPELINE
  logic [STAGES-1:0] count_q;
  logic [STAGES-1:0] first_q;
  logic [  STAGES:0] close_q;
  logic              close_pam4_q;
  logic [       4:0] close_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      first_q <= '0;
      close_q <= '0;
    end else begin
      count_q <= {count_q[STAGES-2:0], count};
      first_q <= {first_q[STAGES-2:0], first};
      close_q <= {close_q[STAGES-1:0], close};
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      close_pam4_q   <= pam4;
      close_window_q <= window;
    end
  end

  // SYMBOLS
  logic [P*Y_W-1:0] error_q;
  logic [  2*P-1:0] symbol_q;

  always_ff @(posedge clk) begin
    error_q  <= error;
    symbol_q <= symbol;
  end

  // GROUP AND WORD SUMS PER LEVEL
  logic [3:0][GROUPS-1:0][GROUP_W-1:0] group_sum_q;
  logic [3:0][WORD_W-1:0] word_sum_q;

  for (genvar l = 0; l < 4; l++) begin : g_level
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int FIRST = g * GROUP;
      localparam int SIZE = (P - FIRST < GROUP) ? P - FIRST : GROUP;

      logic [SIZE-1:0][Y_W-1:0] masked;
      logic [GROUP_W-1:0] total;

      for (genvar k = 0; k < SIZE; k++) begin : g_mask
        assign masked[k] = (symbol_q[2*(FIRST+k)+:2] == 2'(l)) ? error_q[(FIRST+k)*Y_W+:Y_W] : '0;
      end

      tme_slicer_sum_tree #(
          .N     (SIZE),
          .IN_W  (Y_W),
          .SIGNED(1'b1),
          .OUT_W (GROUP_W)
      ) u_group (
          .operand(masked),
          .sum    (total)
      );

      always_ff @(posedge clk) begin
        group_sum_q[l][g] <= total;
      end
    end

    logic [WORD_W-1:0] total;

    tme_slicer_sum_tree #(
        .N     (GROUPS),
        .IN_W  (GROUP_W),
        .SIGNED(1'b1),
        .OUT_W (WORD_W)
    ) u_word (
        .operand(group_sum_q[l]),
        .sum    (total)
    );

    always_ff @(posedge clk) begin
      word_sum_q[l] <= total;
    end
  end

  // WINDOW SUMS AND MEAN ERRORS
  // The shift stands for a division by the expected count per level, a quarter of the
  // window in PAM4 and a half in NRZ.
  logic [3:0][SUM_W-1:0] window_sum_q;
  logic [3:0][  Y_W-1:0] mean_q;
  logic [4:0]            shift;

  assign shift = close_pam4_q ? close_window_q - 5'd2 : close_window_q - 5'd1;

  for (genvar l = 0; l < 4; l++) begin : g_mean
    logic signed [SUM_W-1:0] word_sum;
    logic signed [SUM_W-1:0] mean;

    assign word_sum = SUM_W'($signed(word_sum_q[l]));
    assign mean = $signed(window_sum_q[l]) >>> shift;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_sum_q[l] <= '0;
        mean_q[l]       <= '0;
      end else begin
        if (count_q[STAGES-1]) begin
          window_sum_q[l] <= first_q[STAGES-1] ? word_sum : window_sum_q[l] + word_sum;
        end
        if (close_q[STAGES]) begin
          if (mean > D_MAX) begin
            mean_q[l] <= D_MAX[Y_W-1:0];
          end else if (mean < D_MIN) begin
            mean_q[l] <= D_MIN[Y_W-1:0];
          end else begin
            mean_q[l] <= mean[Y_W-1:0];
          end
        end
      end
    end

  end

  assign mean_error = mean_q;

endmodule
