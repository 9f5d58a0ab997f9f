// Regressor window of each gradient position from the stored words and their history.
module tme_adapt_regressor #(
    parameter  int P       = 100,
    parameter  int NTAPS   = 31,
    parameter  int ADC_W   = 8,
    parameter  int SPS     = 1,
    parameter  int MAX_POS = 8,
    localparam int NS      = P * SPS,
    localparam int V_W     = ADC_W + 4,
    localparam int HIST    = NTAPS - 1 + tme_pkg::decision_delay(NTAPS, SPS),
    localparam int WINDOW  = NS + HIST,
    localparam int BASE_W  = $clog2(WINDOW),
    localparam int PADDED  = (1 << BASE_W) + NTAPS
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     valid_19,
    input  logic [NS*ADC_W-1:0]                      word_19,
    input  logic [  NS*V_W-1:0]                      filtered_19,
    input  logic [ MAX_POS-1:0][BASE_W-1:0]          base_19,
    input  logic                                     valid_20,
    input  logic                                     sign_only_20,
    input  logic                                     filter_20,     // LMS
    output logic [ MAX_POS-1:0][ NTAPS-1:0][V_W-1:0] regressor_21
);

  logic [    NS*ADC_W-1:0]             word_20;
  logic [      NS*V_W-1:0]             filtered_20;
  logic [     MAX_POS-1:0][BASE_W-1:0] base_20;
  logic [  HIST*ADC_W-1:0]             history;
  logic [    HIST*V_W-1:0]             filtered_history;
  logic [WINDOW*ADC_W-1:0]             window;
  logic [  WINDOW*V_W-1:0]             filtered_window;
  logic [  WINDOW*V_W-1:0]             chosen;
  logic [  PADDED*V_W-1:0]             window_padded;

  // WORD CAPTURE
  always_ff @(posedge clk) begin
    if (valid_19) begin
      word_20     <= word_19;
      filtered_20 <= filtered_19;
    end
    base_20 <= base_19;
  end

  // SAMPLE HISTORY
  // Sample i of the window is global sample n*NS - HIST + i of word n, and the
  // history rolls on only with valid words. The filtered words lag by two
  // symbols, so the same sample of the filtered window is f(n*NS - HIST + i -
  // 2*SPS), the regressor of symbol m - 2.
  assign window = {word_20, history};
  assign filtered_window = {filtered_20, filtered_history};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history          <= '0;
      filtered_history <= '0;
    end else if (valid_20) begin
      history          <= window[NS*ADC_W+:HIST*ADC_W];
      filtered_history <= filtered_window[NS*V_W+:HIST*V_W];
    end
  end

  // SOURCE
  // Raw samples are sign-extended, or reduced to their sign for sign-sign.
  for (genvar i = 0; i < WINDOW; i++) begin : g_source
    logic signed [ADC_W-1:0] sample;
    logic signed [  V_W-1:0] sign;

    assign sample = window[i*ADC_W+:ADC_W];
    assign sign   = sample[ADC_W-1] ? '1 : ((sample == '0) ? '0 : V_W'(1));

    always_comb begin
      if (filter_20) begin
        chosen[i*V_W+:V_W] = filtered_window[i*V_W+:V_W];
      end else if (sign_only_20) begin
        chosen[i*V_W+:V_W] = sign;
      end else begin
        chosen[i*V_W+:V_W] = V_W'(sample);
      end
    end
  end

  // TAP SELECT
  // The window is padded to every base code, so no select reads past its end.
  assign window_padded = (PADDED * V_W)'(chosen);

  // Tap j of a position reads window sample base + NTAPS - 1 - j, where base is
  // SPS*pos + cursor.
  for (genvar i = 0; i < MAX_POS; i++) begin : g_position
    logic [NTAPS*V_W-1:0] slice;

    assign slice = window_padded[int'(base_20[i])*V_W+:NTAPS*V_W];

    for (genvar j = 0; j < NTAPS; j++) begin : g_tap
      always_ff @(posedge clk) begin
        regressor_21[i][j] <= slice[(NTAPS-1-j)*V_W+:V_W];
      end
    end
  end

endmodule
