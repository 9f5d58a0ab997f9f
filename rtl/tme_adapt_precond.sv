// Input correlation windows and the filtered sample stream of the preconditioned LMS.
module tme_adapt_precond #(
    parameter  int P     = 100,
    parameter  int ADC_W = 8,
    parameter  int SPS   = 1,
    localparam int NS    = P * SPS,
    localparam int V_W   = ADC_W + 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid_3,
    input logic restart_3,  // frozen or flagged word
    input logic [NS*ADC_W-1:0] word_3,
    output logic valid_7,
    output logic [NS*V_W-1:0] filtered_7  // f(i) for i = n*NS - 2*SPS .. n*NS + NS - 1 - 2*SPS
);

  localparam int H_W = tme_pkg::PRECOND_W;
  localparam int HF = tme_pkg::PRECOND_FRAC;
  localparam int LAG = tme_pkg::PRECOND_LAG * SPS;  // samples
  localparam int TAIL = 2 * LAG;  // samples of the previous word
  localparam int SPAN = NS + TAIL;
  localparam int COUNTED = tme_pkg::PRECOND_SAMPLES;
  localparam int COUNT_W = $clog2(tme_pkg::PRECOND_WINDOW);
  localparam int PAIR_W = ADC_W + 1;
  localparam int PRODUCT_W = H_W + PAIR_W;
  localparam int FILTER_W = PRODUCT_W + 2;
  localparam int SQUARE_W = 2 * ADC_W;
  localparam int WORD_SUM_W = SQUARE_W + $clog2(COUNTED);
  localparam int SUM_W = 2 * ADC_W + 11;

  localparam logic signed [V_W-1:0] V_MAX = {1'b0, {(V_W - 1) {1'b1}}};
  localparam logic signed [V_W-1:0] V_MIN = {1'b1, {(V_W - 1) {1'b0}}};
  localparam logic [2:0][H_W-1:0] UNITY = {H_W'(0), H_W'(0), H_W'(tme_pkg::PRECOND_ONE)};

  // WINDOW COUNT
  // The coefficients of window w reach the words of window w + 2: the last word
  // of window w + 1 moves the solver's result to pending, and the first word
  // of window w + 2 makes pending active. A restart word returns all three to
  // unity here, and its sums and any solve in progress are dropped when it
  // reaches stage 7, after the words ahead of it have been summed.
  logic                        restart_5;
  logic                        restart_6;
  logic                        restart_7;
  logic [COUNT_W-1:0]          count;
  logic                        first_3;
  logic                        last_3;
  logic [        2:0][H_W-1:0] coefficients;  // active after the latest word at stage 3
  logic [        2:0][H_W-1:0] computed;
  logic [        2:0][H_W-1:0] pending;
  logic                        solve_done;
  logic [        2:0][H_W-1:0] solve_coefficients;

  assign first_3 = count == '0;
  assign last_3  = count == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count        <= '0;
      computed     <= UNITY;
      pending      <= UNITY;
      coefficients <= UNITY;
    end else begin
      if (valid_3 && restart_3) begin
        count        <= '0;
        pending      <= UNITY;
        coefficients <= UNITY;
      end else if (valid_3) begin
        count <= count + 1'b1;
        if (last_3) begin
          pending <= computed;
        end
        if (first_3) begin
          coefficients <= pending;
        end
      end
      if (valid_7 && restart_7) begin
        computed <= UNITY;
      end else if (solve_done) begin
        computed <= solve_coefficients;
      end
    end
  end

  // SAMPLE SPAN
  // Span sample x is u(n*NS - TAIL + x).
  logic [TAIL*ADC_W-1:0]          tail;
  logic [SPAN*ADC_W-1:0]          span_4;
  logic                           valid_4;
  logic                           last_4;
  logic                           restart_4;
  logic [           2:0][H_W-1:0] coefficients_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail    <= '0;
      valid_4 <= 1'b0;
    end else begin
      valid_4 <= valid_3;
      if (valid_3) begin
        tail <= word_3[(NS-TAIL)*ADC_W+:TAIL*ADC_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_3) begin
      span_4    <= {word_3, tail};
      last_4    <= last_3 && !restart_3;
      restart_4 <= restart_3;
    end
    if (valid_3 && restart_3) begin
      coefficients_4 <= UNITY;
    end else begin
      coefficients_4 <= (valid_3 && first_3) ? pending : coefficients;
    end
  end

  function automatic logic signed [ADC_W-1:0] span_sample(input int x);
    return span_4[x*ADC_W+:ADC_W];
  endfunction

  // FILTER
  // Output sample t is f(n*NS - LAG + t), centred on span sample t + LAG.
  logic                                 valid_5;
  logic                                 valid_6;
  logic        [          2:0][H_W-1:0] coefficients_5;
  logic signed [    ADC_W-1:0]          centre_5       [NS];
  logic signed [   PAIR_W-1:0]          near_5         [NS];
  logic signed [   PAIR_W-1:0]          far_5          [NS];
  logic signed [PRODUCT_W-1:0]          product_6      [NS] [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_5 <= 1'b0;
      valid_6 <= 1'b0;
      valid_7 <= 1'b0;
    end else begin
      valid_5 <= valid_4;
      valid_6 <= valid_5;
      valid_7 <= valid_6;
    end
  end

  always_ff @(posedge clk) begin
    coefficients_5 <= coefficients_4;
    for (int t = 0; t < NS; t++) begin
      centre_5[t] <= span_sample(t + LAG);
      near_5[t] <= PAIR_W'(span_sample(t + LAG - SPS)) + PAIR_W'(span_sample(t + LAG + SPS));
      far_5[t] <= PAIR_W'(span_sample(t)) + PAIR_W'(span_sample(t + 2 * LAG));
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NS; t++) begin
      product_6[t][0] <= PRODUCT_W'($signed(coefficients_5[0])) * PRODUCT_W'(centre_5[t]);
      product_6[t][1] <= PRODUCT_W'($signed(coefficients_5[1])) * PRODUCT_W'(near_5[t]);
      product_6[t][2] <= PRODUCT_W'($signed(coefficients_5[2])) * PRODUCT_W'(far_5[t]);
    end
  end

  for (genvar t = 0; t < NS; t++) begin : g_output
    logic signed [FILTER_W-1:0] total;
    logic signed [FILTER_W-1:0] rounded;

    assign total = FILTER_W'(product_6[t][0]) + FILTER_W'(product_6[t][1]) + FILTER_W'(product_6[t][2])
        + FILTER_W'(1 << (HF - 1));
    assign rounded = total >>> HF;

    always_ff @(posedge clk) begin
      if (rounded > FILTER_W'(V_MAX)) begin
        filtered_7[t*V_W+:V_W] <= V_MAX;
      end else if (rounded < FILTER_W'(V_MIN)) begin
        filtered_7[t*V_W+:V_W] <= V_MIN;
      end else begin
        filtered_7[t*V_W+:V_W] <= rounded[V_W-1:0];
      end
    end
  end

  // CORRELATION SUMS
  // Sample t of the word is span sample TAIL + t.
  logic signed [  SQUARE_W-1:0]            square_5    [COUNTED] [3];
  logic signed [WORD_SUM_W-1:0]            half_6      [      2] [3];
  logic signed [WORD_SUM_W-1:0]            word_sum_7  [      3];
  logic signed [     SUM_W-1:0]            sum         [      3];
  logic                                    last_5;
  logic                                    last_6;
  logic                                    last_7;
  logic                                    solve_start;
  logic        [           2:0][SUM_W-1:0] solve_sums;

  always_ff @(posedge clk) begin
    last_5 <= last_4;
    last_6 <= last_5;
    last_7 <= last_6;
    restart_5 <= restart_4;
    restart_6 <= restart_5;
    restart_7 <= restart_6;
    for (int k = 0; k < COUNTED; k++) begin
      for (int l = 0; l < 3; l++) begin
        square_5[k][l] <= SQUARE_W'(span_sample(TAIL + k)) *
            SQUARE_W'(span_sample(TAIL + k - SPS * l));
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < 3; l++) begin
        half_6[h][l] <= (WORD_SUM_W'(square_5[4*h][l]) + WORD_SUM_W'(square_5[4*h+1][l]))
                      + (WORD_SUM_W'(square_5[4*h+2][l]) + WORD_SUM_W'(square_5[4*h+3][l]));
      end
    end
    for (int l = 0; l < 3; l++) begin
      word_sum_7[l] <= half_6[0][l] + half_6[1][l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < 3; l++) begin
        sum[l] <= '0;
      end
      solve_start <= 1'b0;
    end else begin
      solve_start <= 1'b0;
      if (valid_7 && restart_7) begin
        for (int l = 0; l < 3; l++) begin
          sum[l] <= '0;
        end
      end else if (valid_7) begin
        for (int l = 0; l < 3; l++) begin
          if (last_7) begin
            sum[l] <= '0;
            solve_sums[l] <= sum[l] + SUM_W'(word_sum_7[l]);
          end else begin
            sum[l] <= sum[l] + SUM_W'(word_sum_7[l]);
          end
        end
        solve_start <= last_7;
      end
    end
  end

  tme_adapt_precond_solve #(
      .ADC_W(ADC_W)
  ) u_solve (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (solve_start),
      .cancel      (valid_7 && restart_7),
      .sums        (solve_sums),
      .done        (solve_done),
      .coefficients(solve_coefficients)
  );

endmodule
