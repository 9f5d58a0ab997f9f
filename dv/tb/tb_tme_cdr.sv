module tb_tme_cdr #(
    parameter int P     = 100,
    parameter int SPS   = 1,
    parameter int ADC_W = 8,
    parameter int BUILD = 0
);

  import tme_cdr_tb_pkg::*;
  import tme_cdr_tb_tests_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  tme_cdr_tb_if bus (.clk(clk));

  // The DFE build leaves BUILD at its default, so that the netlist shell,
  // which has no BUILD parameter, binds here too.
  if (BUILD == 0) begin : g_cdr_dfe
    tme_cdr #(
        .P    (P),
        .SPS  (SPS),
        .ADC_W(ADC_W)
    ) u_dut (
        .clk              (clk),
        .rst_n            (bus.rst_n),
        .presetn          (bus.presetn),
        .obs_early_valid  (bus.obs_early_valid),
        .obs_early_samples(bus.obs_early_samples[P*SPS*ADC_W-1:0]),
        .obs_valid        (bus.obs_valid),
        .obs_samples      (bus.obs_samples[P*SPS*ADC_W-1:0]),
        .obs_decisions    (bus.obs_decisions[2*P-1:0]),
        .obs_pam4         (bus.obs_pam4),
        .los              (bus.los),
        .pi_code          (bus.pi_code),
        .lock             (bus.lock),
        .paddr            (bus.paddr),
        .psel             (bus.psel),
        .penable          (bus.penable),
        .pwrite           (bus.pwrite),
        .pwdata           (bus.pwdata),
        .pstrb            (bus.pstrb),
        .pprot            (bus.pprot),
        .prdata           (bus.prdata),
        .pready           (bus.pready),
        .pslverr          (bus.pslverr),
        .irq              (bus.irq)
    );
  end else begin : g_cdr_mlse
    tme_cdr #(
        .P    (P),
        .SPS  (SPS),
        .ADC_W(ADC_W),
        .BUILD(BUILD)
    ) u_dut (
        .clk              (clk),
        .rst_n            (bus.rst_n),
        .presetn          (bus.presetn),
        .obs_early_valid  (bus.obs_early_valid),
        .obs_early_samples(bus.obs_early_samples[P*SPS*ADC_W-1:0]),
        .obs_valid        (bus.obs_valid),
        .obs_samples      (bus.obs_samples[P*SPS*ADC_W-1:0]),
        .obs_decisions    (bus.obs_decisions[2*P-1:0]),
        .obs_pam4         (bus.obs_pam4),
        .los              (bus.los),
        .pi_code          (bus.pi_code),
        .lock             (bus.lock),
        .paddr            (bus.paddr),
        .psel             (bus.psel),
        .penable          (bus.penable),
        .pwrite           (bus.pwrite),
        .pwdata           (bus.pwdata),
        .pstrb            (bus.pstrb),
        .pprot            (bus.pprot),
        .prdata           (bus.prdata),
        .pready           (bus.pready),
        .pslverr          (bus.pslverr),
        .irq              (bus.irq)
    );
  end

  // TEST
  initial begin
    cdr_params params;
    cdr_env env;
    cdr_tests tests;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    params = new(P, SPS, ADC_W, BUILD);
    env = new(bus, params, seed);
    tests = new(env);
    tests.run();
    $finish;
  end

endmodule
