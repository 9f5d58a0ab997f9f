// Mean absolute on-time sample of the ingress output over a window of words.
module tme_ingress_level #(
    parameter int P       = 100,
    parameter int ADC_W   = 8,
    parameter int SPS     = 1,
    parameter int WIN_W   = 4,
    parameter int WIN_MAX = 12,
    parameter int MEAN_W  = 17
) (
    input logic clk,
    input logic rst_n,

    tme_word_if.sink in,

    input logic             enable,  // LEVEL_MON_CFG.EN in this cycle
    input logic [WIN_W-1:0] win,     // LEVEL_MON_CFG.WIN in this cycle
    input logic             restart, // a write or presetn drops the window and the result

    output logic              valid,
    output logic [MEAN_W-1:0] mean
);

  localparam int MAG_W = ADC_W;
  localparam int GROUP = 16;
  localparam int GROUPS = (P + GROUP - 1) / GROUP;
  localparam int GROUP_SUM_W = MAG_W + $clog2(GROUP);
  localparam int WORD_W = $clog2(P * (1 << (ADC_W - 1)) + 1);
  localparam int COUNT_W = WIN_MAX;
  localparam int TOTAL_W = WORD_W + WIN_MAX;
  localparam int YF = 2;

  // STAGE 1: MAGNITUDES AND GROUP SUMS
  // Only the on-time sample of each symbol is taken, lane SPS*p.
  logic [P-1:0][MAG_W-1:0] magnitude;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_q;
  logic group_valid;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      logic signed [ADC_W-1:0] sample;
      sample = in.data[SPS*p*ADC_W+:ADC_W];
      magnitude[p] = sample[ADC_W-1] ? MAG_W'(-sample) : MAG_W'(sample);
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP;
    localparam int COUNT = (P - FIRST < GROUP) ? P - FIRST : GROUP;

    tme_slicer_sum_tree #(
        .N    (COUNT),
        .IN_W (MAG_W),
        .OUT_W(GROUP_SUM_W)
    ) u_group (
        .operand(magnitude[FIRST+:COUNT]),
        .sum    (group_sum[g])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    group_q <= group_sum;
  end

  // STAGE 2: WORD SUM
  logic [WORD_W-1:0] word_sum;
  logic [WORD_W-1:0] word_q;
  logic word_valid;

  tme_slicer_sum_tree #(
      .N    (GROUPS),
      .IN_W (GROUP_SUM_W),
      .OUT_W(WORD_W)
  ) u_word (
      .operand(group_q),
      .sum    (word_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= group_valid;
    end
    word_q <= word_sum;
  end

  // STAGE 3: WINDOW
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] sum_q;
  logic [COUNT_W-1:0] count_q;
  logic [TOTAL_W-1:0] total_q;
  logic [  WIN_W-1:0] shift_q;
  logic               counted;
  logic               closing;
  logic               close_q;

  assign counted = word_valid && enable;
  assign total   = sum_q + TOTAL_W'(word_q);
  assign closing = counted && (((COUNT_W + 1)'(count_q) + 1'b1) == ((COUNT_W + 1)'(1) << win));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q   <= '0;
      count_q <= '0;
      close_q <= 1'b0;
    end else begin
      close_q <= closing && !restart;
      if (restart || !enable || closing) begin
        sum_q   <= '0;
        count_q <= '0;
      end else if (counted) begin
        sum_q   <= total;
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (closing) begin
      total_q <= total;
      shift_q <= win;
    end
  end

  // STAGE 4: RESULT
  // The bits above the mean stay zero, because a window holds exactly 2**WIN words.
  // verilator lint_off UNUSEDSIGNAL
  logic [TOTAL_W+YF-1:0] scaled;
  // verilator lint_on UNUSEDSIGNAL
  logic [MEAN_W-1:0] mean_q;
  logic valid_q;

  assign scaled = {total_q, YF'(0)} >> shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_q <= 1'b0;
      mean_q  <= '0;
    end else if (close_q) begin
      valid_q <= 1'b1;
      mean_q  <= MEAN_W'(scaled);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  tme_pkg::tag_t unused_tag;  // the monitor counts every valid word, frozen or flagged
  // verilator lint_on UNUSEDSIGNAL

  assign unused_tag = in.tag;

  assign valid = valid_q;
  assign mean = mean_q;

endmodule
