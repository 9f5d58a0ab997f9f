// Window assembly from the FFE output history and launch of one window per lane and word.
module tme_mlse_launch
  import tme_mlse_pkg::*;
#(
    parameter  int P          = 100,
    parameter  int ADC_W      = 8,
    parameter  int MLSE_BLOCK = 50,
    parameter  int MLSE_ACQ   = 16,
    parameter  int MLSE_TB    = 16,
    localparam int Y_W        = ADC_W + 4,
    localparam int NB         = P / MLSE_BLOCK,
    localparam int WIN        = MLSE_ACQ + MLSE_BLOCK + MLSE_TB
) (
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic [     P-1:0][Y_W-1:0] in_data,
    input logic [BANK_W-1:0]          word_bank,
    input logic                       word_pam4,

    output logic                               launch_valid,
    output logic                               launch_emit,   // the launch completes a word
    output logic [NB-1:0]                      launch_pam4,
    output logic [NB-1:0][BANK_W-1:0]          launch_bank,
    output logic [NB-1:0][   WIN-1:0][Y_W-1:0] launch_window
);

  // The window that ends earliest in a word ends (MLSE_TB - 1) % MLSE_BLOCK
  // symbols into it, so no window reaches further back than HISTORY symbols.
  localparam int HISTORY = WIN - 1 - (MLSE_TB - 1) % MLSE_BLOCK;
  localparam int WL = wait_words(P, MLSE_TB);
  localparam int COUNT_W = $clog2(WL + 1);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic              pam4;
  } attribute_t;

  localparam attribute_t RESET_ATTRIBUTE = '{bank: '0, pam4: 1'b1};

  // SYMBOL HISTORY
  // Symbols before the first word after rst_n read as zero.
  logic [  HISTORY-1:0][Y_W-1:0] history_q;  // oldest in entry 0
  logic [HISTORY+P-1:0][Y_W-1:0] span;

  assign span = {in_data, history_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (in_valid) begin
      history_q <= span[HISTORY+P-1:P];
    end
  end

  // WORD ATTRIBUTES
  // Entry k holds the bank and modulation of the word k words back.
  attribute_t [WL:0] attribute;
  attribute_t [WL:1] attribute_q;

  assign attribute[0] = '{bank: word_bank, pam4: word_pam4};
  assign attribute[WL:1] = attribute_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attribute_q <= {WL{RESET_ATTRIBUTE}};
    end else if (in_valid) begin
      attribute_q <= attribute[WL-1:0];
    end
  end

  // WORDS SINCE RESET
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (in_valid && count_q != COUNT_W'(WL)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // LAUNCH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      launch_emit  <= 1'b0;
    end else begin
      launch_valid <= in_valid;
      launch_emit  <= in_valid && (count_q == COUNT_W'(WL));
    end
  end

  // Lane r decodes block r of the word LAG words back, whose window ends in
  // the arriving word.
  for (genvar r = 0; r < NB; r++) begin : g_lane
    localparam int LAG = lane_lag(r, P, MLSE_BLOCK, MLSE_TB);
    localparam int START = HISTORY + r * MLSE_BLOCK - MLSE_ACQ - LAG * P;

    always_ff @(posedge clk) begin
      launch_window[r] <= span[START+:WIN];
      launch_bank[r]   <= attribute[LAG].bank;
      launch_pam4[r]   <= attribute[LAG].pam4;
    end
  end

endmodule
