// Regressor window of each gradient position from the stored word and its history.
module tme_adapt_regressor #(
    parameter  int P       = 100,
    parameter  int NTAPS   = 31,
    parameter  int ADC_W   = 8,
    parameter  int SPS     = 1,
    parameter  int MAX_POS = 8,
    localparam int NS      = P * SPS,
    localparam int HIST    = NTAPS - 1 + tme_pkg::decision_delay(NTAPS, SPS),
    localparam int WINDOW  = NS + HIST,
    localparam int BASE_W  = $clog2(WINDOW),
    localparam int PADDED  = (1 << BASE_W) + NTAPS
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       valid_19,
    input  logic [NS*ADC_W-1:0]                        word_19,
    input  logic [ MAX_POS-1:0][BASE_W-1:0]            base_19,
    input  logic                                       valid_20,
    input  logic                                       sign_only_20,
    output logic [ MAX_POS-1:0][ NTAPS-1:0][ADC_W-1:0] regressor_21
);

  logic [    NS*ADC_W-1:0]             word_20;
  logic [     MAX_POS-1:0][BASE_W-1:0] base_20;
  logic [  HIST*ADC_W-1:0]             history;
  logic [WINDOW*ADC_W-1:0]             window;
  logic [PADDED*ADC_W-1:0]             window_padded;

  // WORD CAPTURE
  always_ff @(posedge clk) begin
    if (valid_19) begin
      word_20 <= word_19;
    end
    base_20 <= base_19;
  end

  // SAMPLE HISTORY
  // Sample i of the window is global sample n*NS - HIST + i of word n, and the
  // history rolls on only with valid words.
  assign window = {word_20, history};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (valid_20) begin
      history <= window[NS*ADC_W+:HIST*ADC_W];
    end
  end

  // TAP SELECT
  // The window is padded to every base code, so no select reads past its end.
  assign window_padded = (PADDED * ADC_W)'(window);

  // Tap j of a position reads window sample base + NTAPS - 1 - j, where base is
  // SPS*pos + cursor.
  for (genvar i = 0; i < MAX_POS; i++) begin : g_position
    logic [NTAPS*ADC_W-1:0] slice;

    assign slice = window_padded[int'(base_20[i])*ADC_W+:NTAPS*ADC_W];

    for (genvar j = 0; j < NTAPS; j++) begin : g_tap
      logic signed [ADC_W-1:0] sample;
      logic signed [ADC_W-1:0] sign;

      assign sample = slice[(NTAPS-1-j)*ADC_W+:ADC_W];
      assign sign   = sample[ADC_W-1] ? '1 : ((sample == '0) ? '0 : ADC_W'(1));

      always_ff @(posedge clk) begin
        regressor_21[i][j] <= sign_only_20 ? sign : sample;
      end
    end
  end

endmodule
