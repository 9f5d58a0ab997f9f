module tb_tme_rsfec #(
    parameter int P     = 100,
    parameter int CNT_W = 48
);

  import tme_rsfec_tb_pkg::*;
  import tme_rsfec_tb_tests_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  tme_rsfec_tb_if bus (.clk(clk));

  tme_rsfec #(
      .P    (P),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .presetn          (bus.presetn),
      .in_valid         (bus.in_valid),
      .in_bits          (bus.in_bits[2*P-1:0]),
      .out_valid        (bus.out_valid),
      .out_data         (bus.out_data),
      .out_first        (bus.out_first),
      .out_last         (bus.out_last),
      .out_errors       (bus.out_errors),
      .out_uncorrectable(bus.out_uncorrectable),
      .lock             (bus.lock),
      .degraded         (bus.degraded),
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

  // TEST
  initial begin
    rsfec_params params;
    rsfec_env env;
    rsfec_tests tests;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    params = new(P, CNT_W);
    env = new(bus, params, seed);
    tests = new(env);
    tests.run();
    $finish;
  end

endmodule
