// DC removal, digital gain and loss-of-signal detection on the ADC words.
module tme_ingress #(
    parameter int P     = 100,
    parameter int ADC_W = 8,
    parameter int SPS   = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,

           tme_cfg_if.sink    cfg,
           tme_word_if.source out,
    output logic              los
);

  localparam int NS = P * SPS;
  localparam int DC_FRAC = 16;
  localparam int DC_W = ADC_W + 1 + DC_FRAC;  // integer part one bit wider than a sample
  localparam int SUM_W = ADC_W + $clog2(NS);
  localparam int UPDATE_W = DC_W + $clog2(NS) + 2;
  localparam int COUNT_W = $clog2(NS + 1);
  localparam int DC_INT_W = ADC_W + 2;
  localparam int CENTRED_W = ADC_W + 3;
  localparam int GAIN_W = 8;
  localparam int GAIN_FRAC = 6;
  localparam int SCALED_W = CENTRED_W + GAIN_W + 1;
  localparam int MAG_W = ADC_W + 1;
  localparam int LOS_CMP_W = 9;
  localparam int WINDOW_W = 16;
  localparam int LOS_COUNT_W = 24;

  localparam logic signed [DC_W-1:0] DC_MAX = {1'b0, {(DC_W - 1) {1'b1}}};
  localparam logic signed [DC_W-1:0] DC_MIN = {1'b1, {(DC_W - 1) {1'b0}}};
  localparam logic signed [ADC_W-1:0] SAMPLE_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] SAMPLE_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};

  typedef struct packed {
    logic                   dc_en;
    logic [4:0]             dc_shift;
    logic [GAIN_W-1:0]      gain;
    logic [7:0]             los_mag;
    logic [WINDOW_W-1:0]    los_win;
    logic [LOS_COUNT_W-1:0] los_assert;
    logic [LOS_COUNT_W-1:0] los_deassert;
  } ingress_cfg_t;

  // The ingress fields of the defaults do not depend on the tap count, the
  // coefficient width or the number of positions, so any legal values serve.
  localparam tme_pkg::cfg_t DEFAULTS = tme_pkg::cfg_default(P, tme_pkg::MAX_NTAPS, ADC_W, 12, 1);
  localparam ingress_cfg_t RESET_CFG = '{
      dc_en: DEFAULTS.dc_en,
      dc_shift: DEFAULTS.dc_shift,
      gain: DEFAULTS.gain,
      los_mag: DEFAULTS.los_mag,
      los_win: DEFAULTS.los_win,
      los_assert: DEFAULTS.los_assert,
      los_deassert: DEFAULTS.los_deassert
  };

  // STAGE 1: SAMPLE AND TAG
  logic                         raw_valid;
  logic          [NS*ADC_W-1:0] raw_data;
  tme_pkg::tag_t                raw_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      raw_tag   <= '0;
    end else begin
      raw_valid <= adc_valid;
      raw_tag.block_start <= cfg.block_start;
      raw_tag.block_end <= cfg.block_end;
      raw_tag.flag <= cfg.take;
      raw_tag.epoch <= cfg.epoch;
      raw_tag.freeze <= cfg.freeze;
    end
  end

  always_ff @(posedge clk) begin
    raw_data <= adc_data;
  end

  // LOCAL CONFIGURATION
  // The flagged word reaches stage 2 one cycle after the commit, when the
  // active copy already holds the new values, so the copy is taken there.
  ingress_cfg_t cfg_q;
  ingress_cfg_t cfg_new;
  ingress_cfg_t cfg_stage2;
  logic         take_cfg;

  assign cfg_new = '{
          dc_en: cfg.active.dc_en,
          dc_shift: cfg.active.dc_shift,
          gain: cfg.active.gain,
          los_mag: cfg.active.los_mag,
          los_win: cfg.active.los_win,
          los_assert: cfg.active.los_assert,
          los_deassert: cfg.active.los_deassert
      };

  assign take_cfg = raw_valid && raw_tag.flag;
  assign cfg_stage2 = take_cfg ? cfg_new : cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= RESET_CFG;
    end else if (take_cfg) begin
      cfg_q <= cfg_stage2;
    end
  end

  // STAGE 2: WORD SUM AND LOS COUNT
  logic signed   [   SUM_W-1:0] word_sum;
  logic          [ COUNT_W-1:0] word_count;
  logic                         sum_valid;
  tme_pkg::tag_t                sum_tag;
  logic          [NS*ADC_W-1:0] sum_data;
  logic signed   [   SUM_W-1:0] sum_q;
  logic          [ COUNT_W-1:0] count_q;

  always_comb begin
    word_sum   = '0;
    word_count = '0;
    for (int i = 0; i < NS; i++) begin
      logic signed [ADC_W-1:0] sample;
      logic        [MAG_W-1:0] magnitude;
      sample = raw_data[i*ADC_W+:ADC_W];
      magnitude = sample[ADC_W-1] ? -MAG_W'(sample) : MAG_W'(sample);
      word_sum = word_sum + SUM_W'(sample);
      word_count = word_count + COUNT_W'(LOS_CMP_W'(magnitude) >= LOS_CMP_W'(cfg_stage2.los_mag));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_tag   <= '0;
    end else begin
      sum_valid <= raw_valid;
      sum_tag   <= raw_tag;
    end
  end

  always_ff @(posedge clk) begin
    sum_data <= raw_data;
    sum_q    <= word_sum;
    count_q  <= word_count;
  end

  // STAGE 3: DC, GAIN AND SATURATION
  logic signed [DC_W-1:0] dc_q;
  logic signed [DC_INT_W-1:0] dc_int;
  logic [NS*ADC_W-1:0] gained;

  // Rounded DC, zero when DC removal is off for this word
  assign dc_int = cfg_q.dc_en ? DC_INT_W'(dc_q >>> DC_FRAC) + DC_INT_W'(dc_q[DC_FRAC-1]) : '0;

  always_comb begin
    for (int i = 0; i < NS; i++) begin
      logic signed [CENTRED_W-1:0] centred;
      logic signed [ SCALED_W-1:0] scaled;
      logic signed [ SCALED_W-1:0] shifted;
      centred = CENTRED_W'(signed'(sum_data[i*ADC_W+:ADC_W])) - CENTRED_W'(dc_int);
      scaled  = SCALED_W'(centred) * signed'({1'b0, cfg_q.gain});
      shifted = (scaled + SCALED_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC;
      if (shifted > SCALED_W'(SAMPLE_MAX)) begin
        gained[i*ADC_W+:ADC_W] = SAMPLE_MAX;
      end else if (shifted < SCALED_W'(SAMPLE_MIN)) begin
        gained[i*ADC_W+:ADC_W] = SAMPLE_MIN;
      end else begin
        gained[i*ADC_W+:ADC_W] = shifted[ADC_W-1:0];
      end
    end
  end

  // DC TRACKING
  logic signed [UPDATE_W-1:0] dc_error;
  logic signed [UPDATE_W-1:0] dc_sum;
  logic signed [    DC_W-1:0] dc_next;

  always_comb begin
    dc_error = (UPDATE_W'(sum_q) <<< DC_FRAC) - UPDATE_W'(NS) * UPDATE_W'(dc_q);
    dc_sum   = UPDATE_W'(dc_q) + (dc_error >>> cfg_q.dc_shift);
    if (!cfg_q.dc_en) begin
      dc_next = '0;
    end else if (dc_sum > UPDATE_W'(DC_MAX)) begin
      dc_next = DC_MAX;
    end else if (dc_sum < UPDATE_W'(DC_MIN)) begin
      dc_next = DC_MIN;
    end else begin
      dc_next = dc_sum[DC_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_q <= '0;
    end else if (sum_valid) begin
      dc_q <= dc_next;
    end
  end

  // LOS WINDOW
  // A flagged word opens a new window, so the window state it sees is empty.
  logic [   WINDOW_W-1:0] window_words_q;
  logic [LOS_COUNT_W-1:0] window_count_q;
  logic [   WINDOW_W-1:0] words_before;
  logic [LOS_COUNT_W-1:0] count_before;
  logic [LOS_COUNT_W-1:0] count_total;
  logic                   window_close;
  logic                   los_q;
  logic                   los_next;

  assign words_before = sum_tag.flag ? '0 : window_words_q;
  assign count_before = sum_tag.flag ? '0 : window_count_q;
  assign count_total  = count_before + LOS_COUNT_W'(count_q);
  assign window_close = (words_before + WINDOW_W'(1)) == cfg_q.los_win;

  always_comb begin
    los_next = los_q;
    if (window_close) begin
      if (count_total < cfg_q.los_assert) begin
        los_next = 1'b1;
      end else if (count_total >= cfg_q.los_deassert) begin
        los_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_words_q <= '0;
      window_count_q <= '0;
      los_q <= 1'b0;
    end else if (sum_valid) begin
      window_words_q <= window_close ? '0 : words_before + WINDOW_W'(1);
      window_count_q <= window_close ? '0 : count_total;
      los_q <= los_next;
    end
  end

  assign los = los_q;

  // OUTPUT REGISTER
  tme_pkg::tag_t out_tag;

  always_comb begin
    out_tag = sum_tag;
    out_tag.freeze = sum_tag.freeze || los_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
      out.tag   <= '0;
    end else begin
      out.valid <= sum_valid;
      out.tag   <= out_tag;
    end
  end

  always_ff @(posedge clk) begin
    out.data <= gained;
  end

endmodule
