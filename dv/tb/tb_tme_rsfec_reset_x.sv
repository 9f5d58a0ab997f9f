module tb_tme_rsfec_reset_x #(
    parameter int P     = 8,
    parameter int CNT_W = 48
);

  localparam int MAX_REPORTS = 20;
  localparam int ACCESS_LIMIT = 20;
  localparam int MAX_STREAM_BITS = 1 << 20;
  localparam int OUTPUTS = 9;
  localparam string OUTPUT_NAMES[OUTPUTS] = '{
      "out_valid",
      "out_first",
      "out_last",
      "lock",
      "degraded",
      "pready",
      "pslverr",
      "irq",
      "prdata"
  };

  // REGISTER MAP
  localparam int REG_ID = 'h000;
  localparam int REG_PARAM = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_LOCK_CFG = 'h00C;
  localparam int REG_STATUS = 'h010;
  localparam int REG_LOCK_LOST = 'h014;
  localparam int REG_SLIPS = 'h018;
  localparam int REG_IRQ_STATUS = 'h01C;
  localparam int REG_IRQ_ENABLE = 'h020;
  localparam int REG_MON_CTRL = 'h024;
  localparam int REG_DEGRADE_CFG = 'h028;
  localparam int REG_DEGRADE_ACT = 'h02C;
  localparam int REG_DEGRADE_DEACT = 'h030;
  localparam int REG_DEGRADE_LAST = 'h034;
  localparam int REG_CODEWORDS = 'h100;
  localparam int REG_HIST = 'h140;
  localparam logic [31:0] CTRL_CORRECT_EN = 32'h1;
  localparam logic [31:0] CTRL_RESTART = 32'h100;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // PORTS
  // Every input is known from time zero, and every register of the design
  // starts unknown. The resets are gated into the outputs, so they are held
  // high until the outputs have been seen unknown and fall before the first
  // edge.
  logic           rst_n = 1'b1;
  logic           presetn = 1'b1;
  logic           in_valid = 1'b0;
  logic [2*P-1:0] in_bits = '0;
  logic           out_valid;
  logic [  319:0] out_data;
  logic           out_first;
  logic           out_last;
  logic [    3:0] out_errors;
  logic           out_uncorrectable;
  logic           lock;
  logic           degraded;
  logic [   11:0] paddr = '0;
  logic           psel = 1'b0;
  logic           penable = 1'b0;
  logic           pwrite = 1'b0;
  logic [   31:0] pwdata = '0;
  logic [    3:0] pstrb = '0;
  logic [    2:0] pprot = '0;
  logic [   31:0] prdata;
  logic           pready;
  logic           pslverr;
  logic           irq;

  // DESIGN
  tme_rsfec #(
      .P    (P),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .in_valid         (in_valid),
      .in_bits          (in_bits),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .lock             (lock),
      .degraded         (degraded),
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
  bit release_datapath = 1'b0;  // that reset included rst_n
  bit release_registers = 1'b0;  // that reset included presetn
  longint checked_cycles = 0;
  int releases_checked = 0;
  int unknown_cycles = 0;
  int unknown_by_output[OUTPUTS] = '{default: 0};
  int other_errors = 0;
  int reports = 0;
  int refused = 0;
  int completed = 0;
  int release_accesses = 0;
  longint lock_cycles = 0;
  longint output_cycles = 0;
  longint degraded_cycles = 0;
  longint irq_cycles = 0;
  string start_unknown = "";

  always @(posedge clk) cycle++;

  function automatic string unknown_outputs(bit count);
    string names = "";
    bit unknown[OUTPUTS];
    unknown = '{
        $isunknown(out_valid),
        $isunknown(out_first),
        $isunknown(out_last),
        $isunknown(lock),
        $isunknown(degraded),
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
      if (lock === 1'b1) lock_cycles++;
      if (out_valid === 1'b1) output_cycles++;
      if (degraded === 1'b1) degraded_cycles++;
      if (irq === 1'b1) irq_cycles++;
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
        if (release_datapath && (lock !== 1'b0 || out_valid !== 1'b0)) begin
          fail($sformatf("lock %b, out_valid %b in the first cycle after rst_n", lock, out_valid));
        end
        if (release_registers && (irq !== 1'b0 || degraded !== 1'b0)) begin
          fail($sformatf("irq %b, degraded %b in the first cycle after presetn", irq, degraded));
        end
      end
      release_cycle = 1'b0;
    end
  end

  // STREAM
  // The received bits of a stream file, codewords with their errors and the
  // runs between them, are played in a loop.
  bit stream_bits[];
  int stream_length = 0;
  int stream_position = 0;
  bit words_on = 1'b0;

  function automatic void read_stream(string path);
    int fd;
    string tag;
    string kind;
    longint number;
    int bits;
    int errors;
    int symbol;
    bit [5439:0] value;
    bit [5439:0] other;
    bit [9:0] pattern;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open the stream file %s", path);
    stream_bits = new[MAX_STREAM_BITS];
    for (int i = 0; i < 6; i++) begin
      if ($fscanf(fd, " %s", tag) != 1) $fatal(1, "%s: header ends early", path);
      if (tag == "CASE") void'($fscanf(fd, " %s", kind));
      else if ($fscanf(fd, " %d", number) != 1) $fatal(1, "%s: no number after %s", path, tag);
      if (tag == "P" && number != P) $fatal(1, "%s: made for P %0d, not %0d", path, number, P);
    end
    forever begin
      if ($fscanf(fd, " %s", tag) != 1) $fatal(1, "%s: no END line", path);
      if (tag == "END") break;
      if (tag != "S" || $fscanf(fd, " %s %d %d %h", kind, bits, errors, value) != 4) begin
        $fatal(1, "%s: bad segment line", path);
      end
      for (int i = 0; i < errors; i++) begin
        if ($fscanf(fd, " %s %d %h", tag, symbol, pattern) != 3 || tag != "E") begin
          $fatal(1, "%s: bad error line", path);
        end
        value[10*symbol+:10] ^= pattern;
      end
      if (kind == "M" && ($fscanf(fd, " %s %h", tag, other) != 2 || tag != "O")) begin
        $fatal(1, "%s: no other codeword", path);
      end
      if (stream_length + bits > MAX_STREAM_BITS)
        $fatal(1, "%s: longer than the bench holds", path);
      for (int i = 0; i < bits; i++) stream_bits[stream_length+i] = value[i];
      stream_length += bits;
    end
    $fclose(fd);
    if (stream_length < 2 * P) $fatal(1, "%s: too short", path);
  endfunction

  // Nine words in ten carry stream bits. While rst_n is low the words are
  // random, and the stream starts again from its first bit after the release,
  // because the decoder then counts its position from 0. The words are driven
  // after the reset task's drive phase so that they see its rst_n.
  always @(posedge clk) begin
    #2;
    if (words_on && $urandom_range(9) != 0) begin
      in_valid = 1'b1;
      if (rst_n !== 1'b1) begin
        for (int i = 0; i < 2 * P; i++) in_bits[i] = 1'($urandom_range(1));
        stream_position = 0;
      end else begin
        for (int i = 0; i < 2 * P; i++) begin
          in_bits[i] = stream_bits[stream_position];
          stream_position = (stream_position + 1) % stream_length;
        end
      end
    end else begin
      in_valid = 1'b0;
      if (rst_n !== 1'b1) stream_position = 0;
    end
  end

  // REGISTER ACCESS
  function automatic void setup(bit write, int addr, logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
  endfunction

  // From the drive phase of the first access cycle to the drive phase after
  // completion. Every transfer takes exactly one wait state.
  task automatic access ();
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
      if (pslverr === 1'b1) refused++;
      else completed++;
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

  // A window of one codeword and thresholds of zero, so that degraded follows
  // every codeword with or without errors. The deactivation threshold goes
  // first, because the activation threshold may not fall below it.
  task automatic settings();
    transfer(1'b1, REG_IRQ_ENABLE, 32'hF);
    transfer(1'b1, REG_DEGRADE_CFG, 32'd0);
    transfer(1'b1, REG_DEGRADE_DEACT, 32'd0);
    transfer(1'b1, REG_DEGRADE_ACT, 32'd0);
  endtask

  task automatic some_access();
    case ($urandom_range(
        15
    ))
      0: transfer(1'b0, REG_ID, '0);
      1: transfer(1'b0, REG_PARAM, '0);
      2: transfer(1'b0, REG_STATUS, '0);
      3: transfer(1'b0, REG_LOCK_LOST, '0);
      4: transfer(1'b0, REG_SLIPS, '0);
      5: transfer(1'b0, REG_IRQ_STATUS, '0);
      6: transfer(1'b1, REG_IRQ_STATUS, 32'hF);
      7: transfer(1'b1, REG_MON_CTRL, 32'($urandom_range(3)));
      8: transfer(1'b0, REG_DEGRADE_LAST, '0);
      9: transfer(1'b0, REG_CODEWORDS, '0);
      10: transfer(1'b0, REG_HIST + 4 * $urandom_range(33), '0);
      11: transfer(1'b1, REG_CTRL, CTRL_CORRECT_EN | ($urandom_range(7) == 0 ? CTRL_RESTART : '0));
      12: transfer(1'b1, REG_LOCK_CFG, 32'h0000_0302);
      13: transfer(1'b1, REG_ID, 32'h1);  // read-only, so refused
      default: transfer(1'b0, 'h002, '0);  // unaligned, so refused
    endcase
  endtask

  task automatic traffic(int count);
    longint stop;
    stop = cycle + count;
    while (cycle < stop) begin
      some_access();
      repeat ($urandom_range(20)) @(posedge clk);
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

  task automatic pulse(bit datapath_reset, bit register_reset);
    if (datapath_reset) rst_n = 1'b0;
    if (register_reset) presetn = 1'b0;
    repeat (reset_cycles - 1) begin
      @(posedge clk);
      #1;
    end
    case (release_count % 3)
      0: setup(1'b0, REG_STATUS, '0);
      1: setup(1'b0, REG_CODEWORDS, '0);
      default: setup(1'b1, REG_IRQ_ENABLE, 32'hF);
    endcase
    release_count++;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    presetn = 1'b1;
    release_cycle = 1'b1;
    release_datapath = datapath_reset;
    release_registers = register_reset;
    checking = 1'b1;
    words_on = 1'b1;
    release_accesses++;
    access ();
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    int run_cycles;
    string stream_path;
    string counts;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stream=%s", stream_path)) $fatal(1, "no +stream= given");
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 8000;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($urandom(seed));
    read_stream(stream_path);
    $display(
        "rsfec_reset_x: P %0d CNT_W %0d, resets held %0d cycle(s), %0d cycles of traffic after each",
        P, CNT_W, reset_cycles, run_cycles);

    // before the first edge
    #1;
    start_unknown = unknown_outputs(1'b0);
    if (start_unknown == "") begin
      fail("no control output is unknown before the first edge, so the run did not start from X");
    end else begin
      $display("rsfec_reset_x: unknown before the first edge:%s", start_unknown);
    end
    #1;
    rst_n = 1'b0;
    presetn = 1'b0;
    words_on = 1'b1;

    // both resets from X
    pulse(1'b1, 1'b1);
    settings();
    traffic(run_cycles);

    // datapath reset alone
    pulse(1'b1, 1'b0);
    traffic(run_cycles);

    // register reset alone
    pulse(1'b0, 1'b1);
    settings();
    traffic(run_cycles);

    // both again
    pulse(1'b1, 1'b1);
    settings();
    traffic(run_cycles);
    words_on = 1'b0;
    repeat (10) @(posedge clk);

    if (completed == 0 || refused == 0) begin
      fail($sformatf(
           "%0d transfers completed and %0d refused, and both kinds are needed", completed, refused
           ));
    end
    if (releases_checked != 4) fail($sformatf("%0d of 4 releases checked", releases_checked));
    if (release_accesses != 4) fail($sformatf("%0d of 4 releases had an access", release_accesses));

    // The outputs must have moved, or their being known shows little.
    if (lock_cycles == 0 || output_cycles == 0 || degraded_cycles == 0 || irq_cycles == 0) begin
      fail($sformatf(
           "lock high %0d cycles, out_valid %0d, degraded %0d, irq %0d, and each must be seen high",
           lock_cycles,
           output_cycles,
           degraded_cycles,
           irq_cycles
           ));
    end

    // summary
    $display(
        "rsfec_reset_x: %0d cycles checked, %0d of them first after a reset, %0d with an unknown output",
        checked_cycles, releases_checked, unknown_cycles);
    $display("rsfec_reset_x: high cycles: lock %0d out_valid %0d degraded %0d irq %0d",
             lock_cycles, output_cycles, degraded_cycles, irq_cycles);
    for (int i = 0; i < OUTPUTS; i++) begin
      counts = {counts, $sformatf(" %s %0d", OUTPUT_NAMES[i], unknown_by_output[i])};
    end
    $display("rsfec_reset_x: unknown cycles by output:%s", counts);
    $display("rsfec_reset_x: %0d transfers completed, %0d refused, %0d other errors", completed,
             refused, other_errors);
    if (unknown_cycles == 0 && other_errors == 0) $display("rsfec_reset_x: PASS");
    else $display("rsfec_reset_x: FAIL");
    $finish;
  end

endmodule
