// Unit testbench of the SNR monitor against the integer rule of the interface document.
module tb_tme_mon_snr;

  localparam int P = 8;
  localparam int Y_W = 12;
  localparam int WORDS = 40000;
  localparam int LATENCY = 9;  // error word at t_n + 18, results at the end of t_n + 27
  localparam logic [3:0][Y_W-1:0] RESET_LEVEL = {12'sd384, 12'sd128, -12'sd128, -12'sd384};
  localparam int TABLE[32] = '{
      23,
      68,
      111,
      153,
      194,
      234,
      273,
      311,
      348,
      384,
      419,
      454,
      487,
      520,
      552,
      584,
      614,
      644,
      674,
      703,
      731,
      759,
      787,
      813,
      840,
      866,
      891,
      916,
      941,
      965,
      989,
      1012
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic word_valid = 1'b0;
  logic word_flag = 1'b0;
  logic [2*P-1:0] decision = '0;
  logic [P*Y_W-1:0] error = '0;
  logic new_en = 1'b0;
  logic [4:0] new_win = '0;
  logic [3:0][Y_W-1:0] new_level = RESET_LEVEL;
  logic done;
  logic result_valid;
  logic [15:0] snr_db;
  logic [31:0] signal_sum;
  logic [31:0] error_sum;

  int passed = 0;
  int failed = 0;
  int dropped = 0;
  longint cycle = 0;

  tme_mon_snr #(
      .P          (P),
      .Y_W        (Y_W),
      .RESET_LEVEL(RESET_LEVEL),
      .RESET_WIN  (5'd2),
      .RESET_EN   (1'b1)
  ) u_snr (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (word_valid),
      .word_flag   (word_flag),
      .decision    (decision),
      .error       (error),
      .new_en      (new_en),
      .new_win     (new_win),
      .new_level   (new_level),
      .done        (done),
      .result_valid(result_valid),
      .snr_db      (snr_db),
      .signal_sum  (signal_sum),
      .error_sum   (error_sum)
  );

  always #1 clk = ~clk;

  // REFERENCE
  typedef struct {
    longint cycle;
    int db;
    longint signal_total;
    longint error_total;
  } result_t;

  result_t expected[$];

  function automatic longint lg(input longint value);
    int k = 0;
    longint index;
    for (int b = 0; b < 63; b++) if (value[b]) k = b;
    index = ((value << 5) >> k) - 32;
    return 1024 * k + TABLE[index];
  endfunction

  function automatic int snr_of(input longint signal_total, input longint error_total);
    longint difference;
    longint scaled;
    if (error_total == 0) return 32767;
    if (signal_total == 0) return -32768;
    difference = lg(signal_total) - lg(error_total);
    scaled = (difference * 49321 + 32768) >>> 16;
    if (scaled > 32767) return 32767;
    if (scaled < -32768) return -32768;
    return int'(scaled);
  endfunction

  bit model_en;
  int model_win;
  longint model_level[4];
  longint model_count;
  longint model_signal;
  longint model_error;

  function automatic void model_reset();
    model_en  = 1'b1;
    model_win = 2;
    for (int l = 0; l < 4; l++) model_level[l] = longint'($signed(RESET_LEVEL[l]));
    model_count  = 0;
    model_signal = 0;
    model_error  = 0;
  endfunction

  function automatic void model_word();
    result_t result;
    if (word_flag) begin
      model_en  = new_en;
      model_win = new_win;
      for (int l = 0; l < 4; l++) model_level[l] = longint'($signed(new_level[l]));
      model_count = 0;
    end
    if (!model_en) begin
      model_count = 0;
      return;
    end
    if (model_count == 0) begin
      model_signal = 0;
      model_error  = 0;
    end
    for (int k = 0; k < P; k++) begin
      longint e = longint'($signed(error[k*Y_W+:Y_W]));
      longint level = model_level[decision[2*k+:2]];
      model_signal += level * level;
      model_error += e * e;
    end
    model_count++;
    if (model_count == (longint'(1) << model_win)) begin
      result.cycle = cycle + LATENCY;
      result.db = snr_of(model_signal, model_error);
      result.signal_total = model_signal;
      result.error_total = model_error;
      expected.push_back(result);
      model_count = 0;
    end
  endfunction

  // CHECK
  // A result is compared in the cycle after its done pulse, once it is in the registers.
  result_t last_result;
  bit check_next = 1'b0;

  function automatic void compare(input result_t result);
    real ideal;
    if ($signed(
            snr_db
        ) != result.db || signal_sum != 32'(result.signal_total >> 16) ||
            error_sum != 32'(result.error_total >> 16) || !result_valid) begin
      failed++;
      $error("SNR %0d sums 0x%08h 0x%08h, expected %0d 0x%08h 0x%08h", $signed(snr_db), signal_sum,
             error_sum, result.db, 32'(result.signal_total >> 16), 32'(result.error_total >> 16));
      return;
    end
    // The rule itself is checked against the exact ratio away from the clamps. Each
    // table entry is within half of log2(33/32) of the truth, so the figure is within
    // 0.14 dB with the rounding.
    if (result.signal_total != 0 && result.error_total != 0) begin
      ideal = 10.0 * $log10(real'(result.signal_total) / real'(result.error_total));
      if (ideal > -127.0 && ideal < 127.0 && (real'(result.db) / 256.0 - ideal > 0.14
                                              || ideal - real'(result.db) / 256.0 > 0.14)) begin
        failed++;
        $error("SNR %f dB, exact ratio gives %f dB", real'(result.db) / 256.0, ideal);
        return;
      end
    end
    passed++;
  endfunction

  always @(posedge clk) begin
    if (check_next) compare(last_result);
    check_next = 1'b0;
    if (!rst_n && u_snr.i_valid_q) dropped++;
    if (!rst_n && done) begin
      failed++;
      $error("cycle %0d: result during rst_n", cycle);
    end
    if (rst_n && done) begin
      if (expected.size() == 0) begin
        failed++;
        $error("cycle %0d: result without a closed window", cycle);
      end else begin
        last_result = expected.pop_front();
        check_next  = 1'b1;
        if (last_result.cycle != cycle) begin
          failed++;
          $error("cycle %0d: result expected at cycle %0d", cycle, last_result.cycle);
        end
      end
    end
  end

  // STIMULUS
  function automatic logic [Y_W-1:0] draw_error(input int scale);
    int value;
    case ($urandom_range(
        0, 9
    ))
      0: value = -(1 << (Y_W - 1));
      1: value = (1 << (Y_W - 1)) - 1;
      2: value = 0;
      default: value = $signed($urandom_range(0, 2 * scale)) - scale;
    endcase
    return Y_W'(value);
  endfunction

  int scale;
  int since_flag;
  int resets = 0;

  initial begin
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    scale = 64;
    since_flag = 100;
    for (int n = 0; n < WORDS; n++) begin
      @(negedge clk);
      word_flag  = 1'b0;
      word_valid = ($urandom_range(0, 9) != 0);
      if (word_valid) begin
        since_flag++;
        if (since_flag > 27 && $urandom_range(0, 99) == 0) begin
          word_flag = 1'b1;
          since_flag = 0;
          new_en = ($urandom_range(0, 5) != 0);
          new_win = ($urandom_range(0, 9) == 0) ? 5'd8 : 5'($urandom_range(0, 4));
          for (int l = 0; l < 4; l++) begin
            new_level[l] = ($urandom_range(0, 19) == 0) ? '0 : Y_W'($urandom);
          end
          if ($urandom_range(0, 9) == 0) new_level = '0;
          scale = (1 << $urandom_range(0, 11));
        end
        decision = (2 * P)'($urandom);
        for (int k = 0; k < P; k++) error[k*Y_W+:Y_W] = (scale == 1) ? '0 : draw_error(scale);
        model_word();
      end
      // A datapath reset now and then drops every window and result in flight. It
      // takes the place of the word drawn above, which is removed from the model too.
      if (n % 997 == 996) begin
        word_valid = 1'b0;
        rst_n = 1'b0;
        expected.delete();
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        since_flag = 100;
        resets++;
        if (result_valid !== 1'b0) begin
          failed++;
          $error("results not cleared by rst_n");
        end
      end
    end
    @(negedge clk);
    word_valid = 1'b0;
    repeat (LATENCY + 4) @(negedge clk);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d windows gave no result, the first due at cycle %0d, now %0d", expected.size(),
             expected[0].cycle, cycle);
    end
    $display("tb_tme_mon_snr: %0d resets, %0d results dropped by a reset", resets, dropped);
    $display("tb_tme_mon_snr: %0d passed, %0d failed", passed, failed);
    if (dropped == 0) begin
      failed++;
      $error("no reset met a result in flight");
    end
    if (failed != 0 || passed < 1000) $fatal(1, "SNR monitor mismatches");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
