module tb_tme_cdr_reset_x #(
    parameter int P     = 8,
    parameter int SPS   = 1,
    parameter int ADC_W = 8
);

  localparam int NS = P * SPS;
  localparam int MAX_REPORTS = 20;
  localparam int ACCESS_LIMIT = 20;
  localparam int RUN_CYCLES = 300;  // traffic after each release
  localparam int OUTPUTS = 6;
  localparam string OUTPUT_NAMES[OUTPUTS] = '{
      "pi_code",
      "lock",
      "pready",
      "pslverr",
      "irq",
      "prdata"
  };

  // REGISTER MAP
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h008;
  localparam int REG_SLEW = 'h010;
  localparam int REG_PHASE_OFFSET = 'h014;
  localparam int REG_CODE_INIT = 'h01C;
  localparam int REG_STATUS = 'h028;
  localparam int REG_FREQ = 'h02C;
  localparam int REG_PHASE = 'h030;
  localparam int REG_LEVEL = 'h034;
  localparam int REG_WINDOW_ERROR = 'h038;
  localparam int REG_LOCK_LOST = 'h03C;
  localparam int REG_IRQ_STATUS = 'h040;
  localparam int REG_IRQ_ENABLE = 'h044;
  localparam logic [31:0] CTRL_RUN = 32'h21;  // ENABLE, FD_EN
  localparam logic [31:0] CTRL_RESTART = 32'h100;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // PORTS
  // Every input is known from time zero, and every register of the design
  // starts unknown.
  logic                rst_n = 1'b0;
  logic                presetn = 1'b0;
  logic                obs_early_valid = 1'b0;
  logic [NS*ADC_W-1:0] obs_early_samples = '0;
  logic                obs_valid = 1'b0;
  logic [NS*ADC_W-1:0] obs_samples = '0;
  logic [     2*P-1:0] obs_decisions = '0;
  logic                obs_pam4 = 1'b1;
  logic                los = 1'b0;
  logic [         6:0] pi_code;
  logic                lock;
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
  logic                irq;

  // DESIGN
  tme_cdr #(
      .P    (P),
      .SPS  (SPS),
      .ADC_W(ADC_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .obs_early_valid  (obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (obs_pam4),
      .los              (los),
      .pi_code          (pi_code),
      .lock             (lock),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // MONITOR
  // Outputs are sampled in the middle of each cycle, from the first cycle
  // after the first release on, through the later resets too. prdata counts
  // only in the completion cycle of a read.
  longint cycle = 0;
  bit checking = 1'b0;
  bit release_cycle = 1'b0;  // set for the first cycle after a reset ends
  bit release_loop = 1'b0;  // that reset included rst_n
  logic [6:0] release_code;  // pi_code expected in that cycle
  longint checked_cycles = 0;
  int releases_checked = 0;
  int unknown_cycles = 0;
  int unknown_by_output[OUTPUTS] = '{default: 0};
  int other_errors = 0;
  int reports = 0;
  int refused = 0;
  int completed = 0;
  int release_accesses = 0;
  string start_unknown = "";

  always @(posedge clk) cycle++;

  function automatic string unknown_outputs(bit count);
    string names = "";
    bit unknown[OUTPUTS];
    unknown = '{
        $isunknown(pi_code),
        $isunknown(lock),
        $isunknown(pready),
        $isunknown(pslverr),
        $isunknown(irq),
        psel && penable && !pwrite && pready === 1'b1 && $isunknown(prdata)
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
      if (names != "") begin
        unknown_cycles++;
        if (reports < MAX_REPORTS) begin
          reports++;
          $error("cycle %0d%s: unknown%s (rst_n %b, presetn %b)", cycle,
                 release_cycle ? ", the first after a reset ended" : "", names, rst_n, presetn);
        end
      end
      if (release_cycle) begin
        releases_checked++;
        if (release_loop && pi_code !== release_code) begin
          fail($sformatf(
               "pi_code %b in the first cycle after rst_n, expected %0d", pi_code, release_code));
        end
      end
      release_cycle = 1'b0;
    end
  end

  // WORDS
  // Random PAM4 words with noise on both ports, nine cycles in ten, and short
  // los pulses.
  bit words_on = 1'b0;
  int los_left = 0;

  function automatic logic [ADC_W-1:0] noisy_sample(int level);
    int value;
    value = level * (1 << (ADC_W - 3)) + int'($urandom_range(6)) - 3;
    return ADC_W'(value);
  endfunction

  always @(posedge clk) begin
    int level;
    #1;
    if (words_on && $urandom_range(9) != 0) begin
      obs_early_valid = 1'b1;
      for (int lane = 0; lane < NS; lane++) begin
        obs_early_samples[lane*ADC_W+:ADC_W] = noisy_sample(2 * int'($urandom_range(3)) - 3);
      end
    end else begin
      obs_early_valid = 1'b0;
    end
    if (words_on && $urandom_range(9) != 0) begin
      obs_valid = 1'b1;
      obs_pam4  = $urandom_range(15) != 0;
      for (int k = 0; k < P; k++) begin
        level = $urandom_range(3);
        obs_decisions[2*k+:2] = 2'(level);
        for (int s = 0; s < SPS; s++) begin
          obs_samples[(k*SPS+s)*ADC_W+:ADC_W] = noisy_sample(2 * level - 3);
        end
      end
    end else begin
      obs_valid = 1'b0;
    end
    if (los_left > 0) los_left--;
    else if (words_on && $urandom_range(199) == 0) los_left = $urandom_range(1, 4);
    los = los_left > 0;
  end

  // REGISTER ACCESS
  // The settings that decide the code after rst_n, as the last completed
  // writes left them
  logic [6:0] code_init = '0;
  logic [6:0] phase_offset = '0;

  function automatic void setup(bit write, int addr, logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
  endfunction

  // From the drive phase of the first access cycle to the drive phase after
  // completion. Every transfer takes exactly one wait state. A read of PHASE
  // right after rst_n is compared with the reset phase and code.
  task automatic access (bit after_loop_reset = 1'b0, logic [31:0] expected = '0);
    int waited = 0;
    penable = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1 && waited < ACCESS_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) begin
      fail(
          $sformatf(
          "%s 0x%03h did not complete in %0d cycles", pwrite ? "write" : "read", paddr, ACCESS_LIMIT
          ));
    end else begin
      if (waited != 1)
        fail($sformatf("0x%03h completed after %0d wait states, not 1", paddr, waited));
      if (pslverr === 1'b1) begin
        refused++;
      end else begin
        completed++;
        if (pwrite && paddr == REG_CODE_INIT) code_init = pwdata[6:0];
        if (pwrite && paddr == REG_PHASE_OFFSET) phase_offset = pwdata[6:0];
        if (!pwrite && after_loop_reset && paddr == REG_PHASE && prdata !== expected) begin
          fail($sformatf(
               "PHASE read 0x%08h in the first cycle after rst_n, expected 0x%08h", prdata, expected
               ));
        end
      end
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic transfer(bit write, int addr, logic [31:0] data);
    setup(write, addr, data);
    @(posedge clk);
    #1;
    access ();
  endtask

  task automatic some_access();
    case ($urandom_range(
        13
    ))
      0: transfer(1'b0, REG_ID, '0);
      1: transfer(1'b0, REG_STATUS, '0);
      2: transfer(1'b0, REG_FREQ, '0);
      3: transfer(1'b0, REG_PHASE, '0);
      4: transfer(1'b0, REG_LEVEL, '0);
      5: transfer(1'b0, REG_WINDOW_ERROR, '0);
      6: transfer(1'b0, REG_LOCK_LOST, '0);
      7: transfer(1'b1, REG_IRQ_ENABLE, 32'hF);
      8: transfer(1'b1, REG_IRQ_STATUS, 32'hF);
      9: transfer(1'b1, REG_CODE_INIT, 32'($urandom_range(127)));
      10: transfer(1'b1, REG_PHASE_OFFSET, 32'($urandom_range(15)));
      11: transfer(1'b1, REG_CTRL, CTRL_RUN | ($urandom_range(3) == 0 ? CTRL_RESTART : '0));
      12: transfer(1'b1, REG_SLEW, 32'd0);  // MAX_STEP 0 is illegal, so refused
      default: transfer(1'b0, 'h002, '0);  // unaligned, so refused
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
  // Both resets are synchronous and one cycle is enough, so they are held for
  // one cycle unless +reset_cycles says more. The setup phase of a transfer is
  // driven in the last reset cycle, so that the first cycle after the reset is
  // an access cycle. It is called at a drive phase, and the resets of the
  // first release are already low from time zero.
  int reset_cycles = 1;
  int release_count = 0;

  task automatic pulse(bit loop_reset, bit register_reset);
    bit read_phase;
    logic [6:0] code;
    logic [31:0] expected;
    if (loop_reset) rst_n = 1'b0;
    if (register_reset) presetn = 1'b0;
    repeat (reset_cycles - 1) begin
      @(posedge clk);
      #1;
    end

    // code and phase that rst_n loads, with the reset values under presetn
    code = register_reset ? 7'd0 : code_init;
    expected = {1'b0, code, 7'(code - (register_reset ? 7'd0 : phase_offset)), 17'd0};

    // access that follows the reset
    case (release_count % 4)
      0, 1: setup(1'b0, REG_PHASE, '0);
      2: setup(1'b0, REG_STATUS, '0);
      default: setup(1'b1, REG_IRQ_ENABLE, 32'hF);
    endcase
    read_phase = loop_reset && paddr == REG_PHASE;
    release_count++;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    presetn = 1'b1;
    if (register_reset) begin
      code_init = '0;
      phase_offset = '0;
    end
    release_cycle = 1'b1;
    release_loop = loop_reset;
    release_code = code;
    checking = 1'b1;
    words_on = 1'b1;
    release_accesses++;
    access (read_phase, expected);
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    string counts;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($urandom(seed));
    $display(
        "cdr_reset_x: P %0d SPS %0d ADC_W %0d, resets held %0d cycle(s), %0d cycles of traffic after each",
        P, SPS, ADC_W, reset_cycles, RUN_CYCLES);

    // before the first edge
    #1;
    start_unknown = unknown_outputs(1'b0);
    if (start_unknown == "") begin
      fail("no control output is unknown before the first edge, so the run did not start from X");
    end else begin
      $display("cdr_reset_x: unknown before the first edge:%s", start_unknown);
    end

    // both resets from X
    pulse(1'b1, 1'b1);
    traffic(RUN_CYCLES);

    // loop reset alone
    pulse(1'b1, 1'b0);
    traffic(RUN_CYCLES);

    // register reset alone
    pulse(1'b0, 1'b1);
    traffic(RUN_CYCLES);

    // both again
    pulse(1'b1, 1'b1);
    traffic(RUN_CYCLES);
    words_on = 1'b0;
    repeat (10) @(posedge clk);

    if (completed == 0 || refused == 0) begin
      fail($sformatf(
           "%0d transfers completed and %0d refused, and both kinds are needed", completed, refused
           ));
    end
    if (releases_checked != 4) fail($sformatf("%0d of 4 releases checked", releases_checked));
    if (release_accesses != 4) fail($sformatf("%0d of 4 releases had an access", release_accesses));

    // summary
    $display(
        "cdr_reset_x: %0d cycles checked, %0d of them first after a reset, %0d with an unknown output",
        checked_cycles, releases_checked, unknown_cycles);
    for (int i = 0; i < OUTPUTS; i++) begin
      counts = {counts, $sformatf(" %s %0d", OUTPUT_NAMES[i], unknown_by_output[i])};
    end
    $display("cdr_reset_x: unknown cycles by output:%s", counts);
    $display("cdr_reset_x: %0d transfers completed, %0d refused, %0d other errors", completed,
             refused, other_errors);
    if (unknown_cycles == 0 && other_errors == 0) $display("cdr_reset_x: PASS");
    else $display("cdr_reset_x: FAIL");
    $finish;
  end

endmodule
