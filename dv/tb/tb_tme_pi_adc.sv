module tb_tme_pi_adc #(
    parameter int P        = 8,
    parameter int SPS      = 2,
    parameter int ADC_W    = 8,
    parameter int PI_DELAY = 4
);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic [6:0] pi_code = '0;
  logic drop = 1'b0;
  logic [P*SPS*ADC_W-1:0] adc_data;
  logic adc_valid;
  logic [2*P-1:0] tx_symbols;
  real offset;
  longint first_symbol, word, slew_errors;

  tme_tb_pi_adc #(
      .P       (P),
      .SPS     (SPS),
      .ADC_W   (ADC_W),
      .PI_DELAY(PI_DELAY)
  ) u_pi_adc (
      .clk         (clk),
      .rst_n       (rst_n),
      .pi_code     (pi_code),
      .drop        (drop),
      .adc_data    (adc_data),
      .adc_valid   (adc_valid),
      .tx_symbols  (tx_symbols),
      .offset      (offset),
      .first_symbol(first_symbol),
      .word        (word),
      .slew_errors (slew_errors)
  );

  int failures = 0;
  int checks = 0;

  task automatic expect_true(bit condition, string label);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", label);
    end
  endtask

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic int sample_at(int k, int s);
    return int'($signed(adc_data[(SPS*k+s)*ADC_W+:ADC_W]));
  endfunction

  initial begin
    string path;
    int centre_code, code;
    real centre, previous;
    longint last_word, lag;
    int lowest[4], highest[4];
    bit separated, steady, moved, gap_seen;

    if (!$value$plusargs("record=%s", path)) $fatal(1, "give +record=PATH");
    void'(u_pi_adc.open(path));
    centre = u_pi_adc.header("centre_phase");
    centre_code = (128 - int'($floor(centre + 0.5)) % 128) % 128;
    u_pi_adc.set_initial_code(centre_code);
    pi_code = 7'(centre_code);

    // reset, with jumps that only reset allows
    repeat (3) @(negedge clk);
    pi_code = 7'(centre_code + 40);
    @(negedge clk);
    pi_code = 7'(centre_code);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (PI_DELAY + 2) @(negedge clk);

    // levels at the eye centre sort by the symbols they carry
    foreach (lowest[s]) begin
      lowest[s]  = 1 << 20;
      highest[s] = -(1 << 20);
    end
    steady = 1'b1;
    last_word = word;
    lag = first_symbol - word * P;
    repeat (2000) begin
      @(negedge clk);
      for (int k = 0; k < P; k++) begin
        automatic int symbol = int'(tx_symbols[2*k+:2]);
        lowest[symbol]  = sample_at(k, 0) < lowest[symbol] ? sample_at(k, 0) : lowest[symbol];
        highest[symbol] = sample_at(k, 0) > highest[symbol] ? sample_at(k, 0) : highest[symbol];
      end
      steady &= magnitude(offset) <= 1.0 / 256 + 1e-9 && first_symbol - word * P == lag && adc_valid;
      steady &= word == last_word + 1 || word == last_word;
      last_word = word;
    end
    separated = 1'b1;
    for (int s = 0; s < 3; s++) separated &= highest[s] < lowest[s+1];
    expect_true(separated, $sformatf("levels overlap at the centre: %p to %p", lowest, highest));
    expect_true(steady, "offset, symbol index or valid wrong at the centre code");
    expect_true(lag == 0 || lag == -1, $sformatf("the centre code samples %0d symbols away", lag));

    // a ramp of 3 steps a cycle moves the sampling 3/128 UI earlier every word
    code = centre_code;
    moved = 1'b1;
    repeat (PI_DELAY + 1) @(negedge clk);
    previous = offset;
    for (int cycle = 0; cycle < 200; cycle++) begin
      code = (code + 3) % 128;
      pi_code = 7'(code);
      @(negedge clk);
      if (cycle >= PI_DELAY) begin
        automatic real step = offset - previous;
        if (step > 0.5) step -= 1.0;
        moved &= magnitude(step + 3.0 / 128) < 1e-9;
      end
      previous = offset;
    end
    expect_true(moved, "a code ramp did not move the phase by 3 steps a word after the delay");
    expect_true(slew_errors == 0, $sformatf("%0d slew errors on a legal ramp", slew_errors));

    // a dropped word
    gap_seen = 1'b0;
    drop = 1'b1;
    @(negedge clk);
    gap_seen = !adc_valid;
    drop = 1'b0;
    @(negedge clk);
    expect_true(gap_seen && adc_valid, "drop does not remove exactly one word");

    $display("tb_tme_pi_adc: %0d checks, %0d failed, %0d words, levels %0d..%0d, %0d..%0d, %0d..%0d, %0d..%0d",
             checks, failures, word + 1, lowest[0], highest[0], lowest[1], highest[1], lowest[2],
             highest[2], lowest[3], highest[3]);
    if (failures == 0) $display("tb_tme_pi_adc: PASS");
    $finish;
  end

endmodule
