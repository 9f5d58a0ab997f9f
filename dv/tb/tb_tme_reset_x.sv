module tb_tme_reset_x #(
    parameter int P          = 8,
    parameter int NTAPS      = 31,
    parameter int ADC_W      = 8,
    parameter int COEF_W     = 12,
    parameter int SPS        = 1,
    parameter int MAX_POS    = 8,
    parameter int BUILD      = 0,   // 0 DFE, 1 MLSE
    parameter int MLSE_BLOCK = 4,
    parameter int MLSE_ACQ   = 16,
    parameter int MLSE_TB    = 16
);

  import tme_tb_regs_pkg::*;

  localparam int NS = P * SPS;
  localparam int MAX_REPORTS = 20;
  localparam int ACCESS_LIMIT = 20;
  localparam int OUTPUTS = 10;
  localparam string OUTPUT_NAMES[OUTPUTS] = '{
      "rx_valid",
      "pready",
      "pslverr",
      "los",
      "irq",
      "rx_bits",
      "obs_early_valid",
      "obs_valid",
      "obs_early_samples",
      "obs_decided"
  };

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // PORTS
  // Every input is known from time zero, and every register of the design
  // starts unknown.
  logic                rst_n = 1'b0;
  logic                presetn = 1'b0;
  logic [NS*ADC_W-1:0] adc_data = '0;
  logic                adc_valid = 1'b0;
  logic [     2*P-1:0] rx_bits;
  logic                rx_valid;
  logic [        11:0] paddr = '0;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [        31:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                los;
  logic                irq;
  logic                obs_early_valid;
  logic [NS*ADC_W-1:0] obs_early_samples;
  logic                obs_valid;
  logic [NS*ADC_W-1:0] obs_samples;
  logic [     2*P-1:0] obs_decisions;
  logic                obs_pam4;

  // DESIGN
  if (BUILD == 1) begin : g_mlse
    tme_edc #(
        .P         (P),
        .NTAPS     (NTAPS),
        .ADC_W     (ADC_W),
        .COEF_W    (COEF_W),
        .SPS       (SPS),
        .MAX_POS   (MAX_POS),
        .BUILD     (BUILD),
        .MLSE_BLOCK(MLSE_BLOCK),
        .MLSE_ACQ  (MLSE_ACQ),
        .MLSE_TB   (MLSE_TB)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .presetn  (presetn),
        .adc_data (adc_data),
        .adc_valid(adc_valid),
        .rx_bits  (rx_bits),
        .rx_valid (rx_valid),
        .paddr    (paddr),
        .psel     (psel),
        .penable  (penable),
        .pwrite   (pwrite),
        .pwdata   (pwdata),
        .pstrb    (pstrb),
        .pprot    (pprot),
        .prdata   (prdata),
        .pready   (pready),
        .pslverr  (pslverr),
        .los      (los),
        .irq      (irq),
        .obs_early_valid  (obs_early_valid),
        .obs_early_samples(obs_early_samples),
        .obs_valid        (obs_valid),
        .obs_samples      (obs_samples),
        .obs_decisions    (obs_decisions),
        .obs_pam4         (obs_pam4)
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
        .rst_n    (rst_n),
        .presetn  (presetn),
        .adc_data (adc_data),
        .adc_valid(adc_valid),
        .rx_bits  (rx_bits),
        .rx_valid (rx_valid),
        .paddr    (paddr),
        .psel     (psel),
        .penable  (penable),
        .pwrite   (pwrite),
        .pwdata   (pwdata),
        .pstrb    (pstrb),
        .pprot    (pprot),
        .prdata   (prdata),
        .pready   (pready),
        .pslverr  (pslverr),
        .los      (los),
        .irq      (irq),
        .obs_early_valid  (obs_early_valid),
        .obs_early_samples(obs_early_samples),
        .obs_valid        (obs_valid),
        .obs_samples      (obs_samples),
        .obs_decisions    (obs_decisions),
        .obs_pam4         (obs_pam4)
    );
  end

  // MONITOR
  // Outputs are sampled in the middle of each cycle, from the first cycle
  // after the first release on, through the later resets too.
  longint cycle = 0;
  bit checking = 1'b0;
  bit release_cycle = 1'b0;  // set for the first cycle after a reset ends
  longint checked_cycles = 0;
  int releases_checked = 0;
  int unknown_cycles = 0;
  int unknown_by_output[OUTPUTS] = '{default: 0};
  int other_errors = 0;
  int reports = 0;
  longint blocks = 0;
  longint blocks_since_rst = 0;
  int refused = 0;
  int completed = 0;
  string start_unknown = "";

  always @(posedge clk) cycle++;

  function automatic string unknown_outputs(bit count);
    string names = "";
    bit unknown[OUTPUTS];
    unknown = '{
        $isunknown(rx_valid),
        $isunknown(pready),
        $isunknown(pslverr),
        $isunknown(los),
        $isunknown(irq),
        rx_valid === 1'b1 && $isunknown(rx_bits),
        $isunknown(obs_early_valid),
        $isunknown(obs_valid),
        obs_early_valid === 1'b1 && $isunknown(obs_early_samples),
        obs_valid === 1'b1 && $isunknown({obs_samples, obs_decisions, obs_pam4})
    };
    for (int i = 0; i < OUTPUTS; i++) begin
      if (unknown[i]) begin
        names = {names, " ", OUTPUT_NAMES[i]};
        if (count) unknown_by_output[i]++;
      end
    end
    return names;
  endfunction

  function automatic void fail(string what);
    other_errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  always @(negedge clk) begin
    string names;
    if (checking) begin
      names = unknown_outputs(1'b1);
      checked_cycles++;
      if (release_cycle) releases_checked++;
      if (names != "") begin
        unknown_cycles++;
        if (reports < MAX_REPORTS) begin
          reports++;
          $error("cycle %0d%s: unknown%s (rst_n %b, presetn %b)", cycle,
                 release_cycle ? ", the first after a reset ended" : "", names, rst_n, presetn);
        end
      end
      if (rx_valid === 1'b1) begin
        blocks++;
        blocks_since_rst++;
      end
      release_cycle = 1'b0;
    end
  end

  // WORDS
  // Random PAM4 codes on every lane, with a word in nine cycles of ten.
  bit words_on = 1'b0;

  function automatic logic [ADC_W-1:0] pam4_code();
    int level;
    level = 2 * int'($urandom_range(3)) - 3;
    return ADC_W'(level * (1 << (ADC_W - 3)));
  endfunction

  always @(posedge clk) begin
    #1;
    if (words_on && $urandom_range(9) != 0) begin
      adc_valid = 1'b1;
      for (int lane = 0; lane < NS; lane++) adc_data[lane*ADC_W+:ADC_W] = pam4_code();
    end else begin
      adc_valid = 1'b0;
    end
  end

  // REGISTER ACCESS
  // Called in the drive phase of a cycle, which becomes the setup phase.
  task automatic transfer(bit write, int addr, logic [31:0] data);
    int waited = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1 && waited < ACCESS_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) begin
      fail($sformatf(
           "%s 0x%03h did not complete in %0d cycles", write ? "write" : "read", addr, ACCESS_LIMIT
           ));
    end else if (pslverr === 1'b1) begin
      refused++;
    end else begin
      completed++;
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic some_access();
    case ($urandom_range(
        5
    ))
      0: transfer(1'b0, REG_ID, '0);
      1: transfer(1'b0, REG_STATUS, '0);
      2: transfer(1'b0, REG_COEF_RB, '0);
      3: transfer(1'b1, REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      4: transfer(1'b0, 'h002, '0);  // unaligned, so unmapped and refused
      default: transfer(1'b0, REG_IRQ_STATUS, '0);
    endcase
  endtask

  task automatic traffic(int count);
    longint stop;
    stop = cycle + count;
    while (cycle < stop) begin
      some_access();
      repeat ($urandom_range(4)) @(posedge clk);
      #1;
    end
  endtask

  // RESETS
  // Both resets are synchronous and the specification sets no minimum
  // length, so they are held for one cycle unless +reset_cycles says more.
  int reset_cycles = 1;

  task automatic pulse(bit datapath, bit registers);
    if (datapath) rst_n = 1'b0;
    if (registers) presetn = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    presetn = 1'b1;
    release_cycle = 1'b1;
    if (datapath) blocks_since_rst = 0;
  endtask

  task automatic expect_blocks(string after);
    if (blocks_since_rst == 0) fail($sformatf("no block came out after %s", after));
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    string counts;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($urandom(seed));
    $display("reset_x: P %0d NTAPS %0d BUILD %0d, resets held %0d cycle(s)", P, NTAPS, BUILD,
             reset_cycles);

    // before the first edge
    #1;
    start_unknown = unknown_outputs(1'b0);
    if (start_unknown == "") begin
      fail("no control output is unknown before the first edge, so the run did not start from X");
    end else begin
      $display("reset_x: unknown before the first edge:%s", start_unknown);
    end

    // both resets from X
    repeat (reset_cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    presetn = 1'b1;
    release_cycle = 1'b1;
    checking = 1'b1;
    words_on = 1'b1;
    traffic(400);
    expect_blocks("the first release");

    // datapath reset alone
    pulse(1'b1, 1'b0);
    traffic(300);
    expect_blocks("rst_n alone");

    // register reset alone
    pulse(1'b0, 1'b1);
    traffic(200);

    // both again
    pulse(1'b1, 1'b1);
    traffic(300);
    expect_blocks("both resets");
    words_on = 1'b0;
    repeat (10) @(posedge clk);

    if (completed == 0 || refused == 0) begin
      fail($sformatf(
           "%0d transfers completed and %0d refused, and both kinds are needed", completed, refused
           ));
    end
    if (releases_checked != 4) fail($sformatf("%0d of 4 releases checked", releases_checked));

    // summary
    $display(
        "reset_x: %0d cycles checked, %0d of them first after a reset, %0d with an unknown output",
        checked_cycles, releases_checked, unknown_cycles);
    for (int i = 0; i < OUTPUTS; i++) begin
      counts = {counts, $sformatf(" %s %0d", OUTPUT_NAMES[i], unknown_by_output[i])};
    end
    $display("reset_x: unknown cycles by output:%s", counts);
    $display("reset_x: %0d blocks, %0d transfers completed, %0d refused, %0d other errors", blocks,
             completed, refused, other_errors);
    if (unknown_cycles == 0 && other_errors == 0) $display("reset_x: PASS");
    else $display("reset_x: FAIL");
    $finish;
  end

endmodule
