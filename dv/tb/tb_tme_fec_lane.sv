module tb_tme_fec_lane #(
    parameter int P        = 100,
    parameter int NTAPS    = 31,
    parameter int ADC_W    = 8,
    parameter int COEF_W   = 12,
    parameter int SPS      = 1,
    parameter int MAX_POS  = 8,
    parameter int PI_DELAY = 4,
    parameter int CNT_W    = 48
);

  import tme_tb_pkg::*;
  import tme_lane_tb_pkg::*;
  import tme_fec_lane_tb_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // INTERFACES
  tme_adc_if adc (.clk(clk));
  tme_apb_if apb (.clk(clk));
  tme_cdr_tb_if cdr (.clk(clk));
  tme_lane_tb_if lane (.clk(clk));
  tme_rsfec_tb_if fec (.clk(clk));

  logic [P*SPS*ADC_W-1:0] adc_data;
  logic                   adc_valid;
  logic [        2*P-1:0] tx_symbols;
  real                    offset;
  longint first_symbol, word, slew_errors;
  logic [2*P-1:0] rx_bits;
  logic [P*SPS*ADC_W-1:0] obs_early_samples;
  logic [P*SPS*ADC_W-1:0] obs_samples;
  logic [2*P-1:0] obs_decisions;
  logic [6:0] pi_code;

  // INTERPOLATOR AND ADC
  tme_tb_pi_adc #(
      .P       (P),
      .SPS     (SPS),
      .ADC_W   (ADC_W),
      .PI_DELAY(PI_DELAY)
  ) u_pi_adc (
      .clk         (clk),
      .rst_n       (adc.rst_n),
      .pi_code     (pi_code),
      .drop        (lane.drop),
      .adc_data    (adc_data),
      .adc_valid   (adc_valid),
      .tx_symbols  (tx_symbols),
      .offset      (offset),
      .first_symbol(first_symbol),
      .word        (word),
      .slew_errors (slew_errors)
  );

  // EQUALIZER
  tme_edc #(
      .P      (P),
      .NTAPS  (NTAPS),
      .ADC_W  (ADC_W),
      .COEF_W (COEF_W),
      .SPS    (SPS),
      .MAX_POS(MAX_POS)
  ) u_edc (
      .clk              (clk),
      .rst_n            (adc.rst_n),
      .presetn          (apb.presetn),
      .adc_data         (adc_data),
      .adc_valid        (adc_valid),
      .rx_bits          (rx_bits),
      .rx_valid         (adc.rx_valid),
      .paddr            (apb.paddr),
      .psel             (apb.psel),
      .penable          (apb.penable),
      .pwrite           (apb.pwrite),
      .pwdata           (apb.pwdata),
      .pstrb            (apb.pstrb),
      .pprot            (apb.pprot),
      .prdata           (apb.prdata),
      .pready           (apb.pready),
      .pslverr          (apb.pslverr),
      .los              (adc.los),
      .irq              (adc.irq),
      .obs_early_valid  (adc.obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (adc.obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (adc.obs_pam4)
  );

  // CLOCK RECOVERY
  tme_cdr #(
      .P    (P),
      .SPS  (SPS),
      .ADC_W(ADC_W)
  ) u_cdr (
      .clk              (clk),
      .rst_n            (adc.rst_n),
      .presetn          (cdr.presetn),
      .obs_early_valid  (adc.obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (adc.obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (adc.obs_pam4),
      .los              (adc.los),
      .pi_code          (pi_code),
      .lock             (cdr.lock),
      .paddr            (cdr.paddr),
      .psel             (cdr.psel),
      .penable          (cdr.penable),
      .pwrite           (cdr.pwrite),
      .pwdata           (cdr.pwdata),
      .pstrb            (cdr.pstrb),
      .pprot            (cdr.pprot),
      .prdata           (cdr.prdata),
      .pready           (cdr.pready),
      .pslverr          (cdr.pslverr),
      .irq              (cdr.irq)
  );

  // DECODER
  tme_rsfec #(
      .P    (P),
      .CNT_W(CNT_W)
  ) u_rsfec (
      .clk              (clk),
      .rst_n            (fec.rst_n),
      .presetn          (fec.presetn),
      .in_valid         (adc.rx_valid),
      .in_bits          (rx_bits),
      .out_valid        (fec.out_valid),
      .out_data         (fec.out_data),
      .out_first        (fec.out_first),
      .out_last         (fec.out_last),
      .out_errors       (fec.out_errors),
      .out_uncorrectable(fec.out_uncorrectable),
      .lock             (fec.lock),
      .degraded         (fec.degraded),
      .paddr            (fec.paddr),
      .psel             (fec.psel),
      .penable          (fec.penable),
      .pwrite           (fec.pwrite),
      .pwdata           (fec.pwdata),
      .pstrb            (fec.pstrb),
      .pprot            (fec.pprot),
      .prdata           (fec.prdata),
      .pready           (fec.pready),
      .pslverr          (fec.pslverr),
      .irq              (fec.irq)
  );

  // SCOREBOARD VIEWS
  assign adc.rx_bits = 256'(rx_bits);
  assign adc.obs_early_samples = 2048'(obs_early_samples);
  assign adc.obs_samples = 2048'(obs_samples);
  assign adc.obs_decisions = 256'(obs_decisions);

  assign cdr.rst_n = adc.rst_n;
  assign cdr.obs_early_valid = adc.obs_early_valid;
  assign cdr.obs_early_samples = 2048'(obs_early_samples);
  assign cdr.obs_valid = adc.obs_valid;
  assign cdr.obs_samples = 2048'(obs_samples);
  assign cdr.obs_decisions = 256'(obs_decisions);
  assign cdr.obs_pam4 = adc.obs_pam4;
  assign cdr.los = adc.los;
  assign cdr.pi_code = pi_code;

  assign lane.pi_code = pi_code;
  assign lane.adc_valid = adc_valid;
  assign lane.tx_symbols = 256'(tx_symbols);
  assign lane.offset = offset;
  assign lane.first_symbol = first_symbol;
  assign lane.word = word;
  assign lane.slew_errors = slew_errors;

  assign fec.in_valid = adc.rx_valid;
  assign fec.in_bits = 256'(rx_bits);

  always @* begin
    adc.adc_data = 2048'(adc_data);
    adc.adc_valid = adc_valid;
    for (int k = 0; k < 128; k++) adc.symbol[k] = (k < P) ? int'(tx_symbols[2*k+:2]) : -1;
  end

  // SLEW LIMIT
  logic [6:0] code_before;
  logic rst_before = 1'b0;

  always @(posedge clk) begin
    int step;
    if (rst_before === 1'b1) begin
      step = ((int'(pi_code) - int'(code_before) + 64) & 127) - 64;
      a_slew_limit :
      assert (!$isunknown(pi_code) && step <= slew_max && step >= -slew_max) slew_checks++;
      else $error("pi_code moved from %0d to %0d, beyond MAX_STEP %0d", code_before, pi_code, slew_max);
    end
    rst_before <= adc.rst_n;
    code_before <= pi_code;
  end

  // TEST
  initial begin
    fec_lane_tests tests;
    string path;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("waveform=%s", path)) $fatal(1, "no +waveform record given");
    lane.reopen = 1'b0;
    void'(u_pi_adc.open(path));
    tests = new(adc, apb, cdr, lane, fec, P, NTAPS, ADC_W, COEF_W, SPS, MAX_POS, CNT_W, PI_DELAY, seed, path);
    tests.run();
    $finish;
  end

endmodule
