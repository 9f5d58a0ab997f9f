module tb_tme_edc #(
    parameter int P       = 100,
    parameter int NTAPS   = 31,
    parameter int ADC_W   = 8,
    parameter int COEF_W  = 12,
    parameter int SPS     = 1,
    parameter int MAX_POS = 8,
    parameter int BUILD   = 0,  // 0 DFE, 1 MLSE
    parameter int MLSE_BLOCK = 50,
    parameter int MLSE_ACQ   = 16,
    parameter int MLSE_TB    = 16
);

  import tme_tb_pkg::*;
  import tme_tb_tests_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  tme_adc_if adc (.clk(clk));
  tme_apb_if apb (.clk(clk));

  logic [2*P-1:0] rx_bits;
  logic [P*SPS*ADC_W-1:0] obs_early_samples;
  logic [P*SPS*ADC_W-1:0] obs_samples;
  logic [2*P-1:0] obs_decisions;

  // The DFE build's top has no MLSE parameters.
  if (BUILD == 1) begin : g_mlse
    tme_edc #(
        .P      (P),
        .NTAPS  (NTAPS),
        .ADC_W  (ADC_W),
        .COEF_W (COEF_W),
        .SPS    (SPS),
        .MAX_POS(MAX_POS),
        .BUILD  (BUILD),
        .MLSE_BLOCK(MLSE_BLOCK),
        .MLSE_ACQ  (MLSE_ACQ),
        .MLSE_TB   (MLSE_TB)
    ) u_dut (
        .clk      (clk),
        .rst_n    (adc.rst_n),
        .presetn  (apb.presetn),
        .adc_data (adc.adc_data[P*SPS*ADC_W-1:0]),
        .adc_valid(adc.adc_valid),
        .rx_bits  (rx_bits),
        .rx_valid (adc.rx_valid),
        .paddr    (apb.paddr),
        .psel     (apb.psel),
        .penable  (apb.penable),
        .pwrite   (apb.pwrite),
        .pwdata   (apb.pwdata),
        .pstrb    (apb.pstrb),
        .pprot    (apb.pprot),
        .prdata   (apb.prdata),
        .pready   (apb.pready),
        .pslverr  (apb.pslverr),
        .los      (adc.los),
        .irq      (adc.irq),
        .obs_early_valid  (adc.obs_early_valid),
        .obs_early_samples(obs_early_samples),
        .obs_valid        (adc.obs_valid),
        .obs_samples      (obs_samples),
        .obs_decisions    (obs_decisions),
        .obs_pam4         (adc.obs_pam4)
    );
  end else begin : g_dfe
    tme_edc #(
        .P      (P),
        .NTAPS  (NTAPS),
        .ADC_W  (ADC_W),
        .COEF_W (COEF_W),
        .SPS    (SPS),
        .MAX_POS(MAX_POS)
    ) u_dut (
        .clk      (clk),
        .rst_n    (adc.rst_n),
        .presetn  (apb.presetn),
        .adc_data (adc.adc_data[P*SPS*ADC_W-1:0]),
        .adc_valid(adc.adc_valid),
        .rx_bits  (rx_bits),
        .rx_valid (adc.rx_valid),
        .paddr    (apb.paddr),
        .psel     (apb.psel),
        .penable  (apb.penable),
        .pwrite   (apb.pwrite),
        .pwdata   (apb.pwdata),
        .pstrb    (apb.pstrb),
        .pprot    (apb.pprot),
        .prdata   (apb.prdata),
        .pready   (apb.pready),
        .pslverr  (apb.pslverr),
        .los      (adc.los),
        .irq      (adc.irq),
        .obs_early_valid  (adc.obs_early_valid),
        .obs_early_samples(obs_early_samples),
        .obs_valid        (adc.obs_valid),
        .obs_samples      (obs_samples),
        .obs_decisions    (obs_decisions),
        .obs_pam4         (adc.obs_pam4)
    );
  end

  assign adc.rx_bits = 256'(rx_bits);
  assign adc.obs_early_samples = 2048'(obs_early_samples);
  assign adc.obs_samples = 2048'(obs_samples);
  assign adc.obs_decisions = 256'(obs_decisions);

  // TEST
  initial begin
    tme_tb_params params;
    tme_env env;
    tme_tests tests;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    params = new(P, NTAPS, ADC_W, COEF_W, SPS, MAX_POS);
    if (BUILD == 1) params.set_mlse(MLSE_BLOCK, MLSE_ACQ, MLSE_TB);
    env = new(adc, apb, params, seed);
    tests = new(env);
    tests.run();
    $finish;
  end

endmodule
