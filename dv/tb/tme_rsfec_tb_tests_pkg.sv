package tme_rsfec_tb_tests_pkg;

  import tme_rsfec_tb_pkg::*;

  class rsfec_tests;
    rsfec_env env;
    rsfec_params prm;
    rsfec_rng rng;
    rsfec_scoreboard sb;
    rsfec_driver words;

    string name;
    string stream_path;
    int lock_limit;
    int min_delivered;
    int loss_bad;
    int expect_losses;
    int reset_after;
    string which;

    localparam int REGISTERS[REG_COUNT] = '{
        REG_ID, REG_PARAM, REG_CTRL, REG_LOCK_CFG, REG_STATUS, REG_LOCK_LOST, REG_SLIPS,
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_MON_CTRL, REG_DEGRADE_CFG, REG_DEGRADE_ACT,
        REG_DEGRADE_DEACT, REG_DEGRADE_LAST
    };

    function new(rsfec_env env);
      int gaps;
      this.env = env;
      prm = env.prm;
      rng = env.rng;
      sb = env.sb;
      words = env.words;
      if (!$value$plusargs("test=%s", name)) name = "rsfec_stream";
      if (!$value$plusargs("stream=%s", stream_path)) stream_path = "";
      if ($value$plusargs("gaps=%d", gaps)) words.gap_mode = gaps;
      if (!$value$plusargs("lock_limit=%d", lock_limit)) lock_limit = 0;
      if (!$value$plusargs("min_delivered=%d", min_delivered)) min_delivered = -1;
      if (!$value$plusargs("loss_bad=%d", loss_bad)) loss_bad = 3;
      if (!$value$plusargs("expect_losses=%d", expect_losses)) expect_losses = 1;
      if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 1;
      if (!$value$plusargs("which=%s", which)) which = "rst_n";
      void'($value$plusargs("max_cycles=%d", sb.max_cycles));
      void'($value$plusargs("max_mismatch=%d", sb.max_errors));
    endfunction

    task run();
      $display("%s: P %0d CNT_W %0d seed %0d gaps %0d stream %s", name, prm.p, prm.cnt_w, env.seed,
               words.gap_mode, stream_path == "" ? "none" : stream_path);
      if (stream_path != "") begin
        words.file = new(stream_path);
        if (words.file.p != prm.p) $fatal(1, "stream made for P %0d, bench built for P %0d", words.file.p, prm.p);
      end
      env.start();
      case (name)
        "rsfec_stream": stream();
        "rsfec_hunt": hunt();
        "rsfec_no_lock": no_lock();
        "rsfec_slips": slips();
        "rsfec_loss": loss();
        "rsfec_loss_reset": loss_reset();
        "rsfec_cut": cut();
        "rsfec_snapshot": snapshot();
        "rsfec_control": control();
        "rsfec_saturate": saturate();
        "rsfec_resets": resets();
        "rsfec_restart_presetn": restart_presetn();
        "rsfec_regs": regs();
        "rsfec_random_traffic": random_traffic();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.finish(name);
    endtask

    // HELPERS
    task need_stream();
      if (words.file == null) $fatal(1, "%s needs +stream", name);
    endtask

    // Waits for lock at most limit cycles and returns the cycles waited, or -1.
    task wait_lock(longint limit, output longint waited);
      waited = 0;
      while (env.vif.lock !== 1'b1 && waited < limit) begin
        env.cycles(1);
        waited++;
      end
      if (env.vif.lock !== 1'b1) waited = -1;
    endtask

    task expect_lock(string what, longint limit);
      longint waited;
      wait_lock(limit, waited);
      if (waited < 0) sb.fail($sformatf("%s: no lock within %0d cycles", what, limit));
      else $display("%s: lock after %0d cycles", what, waited);
    endtask

    // Runs until the stream has ended and its last codeword could have left.
    task drain();
      while (!words.ended) env.cycles(64);
      env.run_until(words.last_bit_cycle + L_OUT + WORDS + 8);
    endtask

    // Waits for out_first and returns its cycle.
    task next_output(output longint at);
      longint start;
      start = sb.cycle;
      do begin
        env.cycles(1);
        if (sb.cycle - start > 200000) begin
          sb.fail("no codeword was delivered");
          at = -1;
          return;
        end
      end while (!(env.vif.out_valid === 1'b1 && env.vif.out_first === 1'b1));
      at = sb.cycle;
    endtask

    // Waits until a stream codeword has had its last bit and returns its
    // cycle T, so that its result is due in T + 61 and its output in T + 62.
    task next_codeword_end(output longint at);
      longint count;
      count = sb.pushed;
      while (sb.pushed == count) env.cycles(1);
      at = sb.records[$].last_cycle;
    endtask

    // A write that completes in cycle at: the setup phase is two cycles before.
    task write_at(longint at, int addr, int unsigned data);
      if (sb.cycle > at - 2) sb.fail($sformatf("write to 0x%03h for cycle %0d was planned too late", addr, at));
      env.run_until(at - 2);
      env.write_ok(addr, data, 0);
      if (env.bus.last_complete != at)
        sb.fail($sformatf("write to 0x%03h completed in cycle %0d, not %0d", addr, env.bus.last_complete, at));
    endtask

    task status(output int state, output int offset, output bit locked);
      int unsigned value;
      env.read(REG_STATUS, value);
      state = int'(value[3:2]);
      offset = int'(value[28:16]);
      locked = value[0];
    endtask

    // STATUS against the offset of the last delivered stream codeword
    task expect_locked_at_stream_offset(string what);
      int state, offset;
      bit locked;
      int expected;
      status(state, offset, locked);
      if (sb.last_delivered == null) begin
        sb.fail($sformatf("%s: no stream codeword was delivered", what));
        return;
      end
      expected = int'(sb.last_delivered.start % CODEWORD_BITS);
      if (!locked || state != STATE_LOCKED)
        sb.fail($sformatf("%s: STATUS shows state %0d lock %0d", what, state, locked));
      if (offset != expected) mismatch_offset(what, expected, offset);
      else $display("%s: STATUS.OFFSET %0d is the stream offset", what, offset);
    endtask

    function void mismatch_offset(string what, int expected, int got);
      sb.fail($sformatf("%s: STATUS.OFFSET %0d, the stream codewords are at offset %0d", what, got, expected));
    endfunction

    // Every snapshot copy against the bench's own counts
    task read_counters(string what = "counters");
      int unsigned low, high;
      longint unsigned value;
      longint unsigned expected[22];
      bit known[22];
      int address;
      string names[5] = '{"CODEWORDS", "CORRECTED_CW", "UNCORRECTABLE", "SYMBOLS", "BITS"};
      for (int i = 0; i < 22; i++) begin
        address = i < 5 ? REG_CODEWORDS + 8 * i : REG_HIST + 8 * (i - 5);
        env.read(address, low);
        env.read(address + 4, high);
        value = {32'(high), 32'(low)};
        sb.expected_counts(expected, known);
        if (!known[i]) continue;
        if (value != expected[i])
          sb.fail($sformatf("%s: %s reads %0d, the bench counted %0d", what,
                            i < 5 ? names[i] : $sformatf("HIST[%0d]", i - 5), value, expected[i]));
      end
      $display("%s: CODEWORDS %0d, SYMBOLS %0d, BITS %0d%s", what, expected[0], expected[3], expected[4],
               known[4] ? "" : " (bits not known to the bench)");
    endtask

    function longint unsigned counted(int which);
      longint unsigned expected[22];
      bit known[22];
      sb.expected_counts(expected, known);
      return expected[which];
    endfunction

    // Register reads while traffic runs
    bit reading;

    task background_reads(longint until_cycle);
      int unsigned value;
      reading = 1'b1;
      while (sb.cycle < until_cycle) begin
        env.read(REGISTERS[rng.range(0, REG_COUNT - 1)], value, rng.range(0, 60));
      end
      reading = 1'b0;
    endtask

    // TESTS
    // Lock, then every later codeword delivered and checked. With
    // +min_delivered the number delivered is checked too.
    task stream();
      longint waited;
      int wanted;
      need_stream();
      sb.expect_all = 1'b1;
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 3 + 20000;
      void'($value$plusargs("max_cycles=%d", sb.max_cycles));
      expect_lock("stream", 64 * CODEWORD_BITS / (2 * prm.p) * 4 + 4000);
      drain();
      wanted = min_delivered >= 0 ? min_delivered : words.file.codewords - 10;
      if (sb.delivered < wanted)
        sb.fail($sformatf("%0d of %0d codewords delivered, at least %0d expected", sb.delivered,
                          words.file.codewords, wanted));
      $display("stream: %0d of %0d codewords delivered, %0d missed", sb.delivered, words.file.codewords,
               sb.missed);
      if (sb.latency_min != L_OUT || sb.latency_max != L_OUT)
        sb.fail($sformatf("latency %0d to %0d cycles", sb.latency_min, sb.latency_max));
      expect_locked_at_stream_offset("stream");
    endtask

    // Hunt from the stream's first offset: lock within +lock_limit cycles of the
    // first stream bit, at the true offset.
    task hunt();
      longint waited;
      longint start;
      int delivered;
      need_stream();
      if (lock_limit <= 0) $fatal(1, "rsfec_hunt needs +lock_limit");
      sb.expect_all = 1'b1;
      sb.max_cycles = longint'(lock_limit) + 40 * CODEWORD_BITS / (2 * prm.p) + 20000;
      start = sb.cycle;
      wait_lock(lock_limit, waited);
      if (waited < 0) begin
        sb.fail($sformatf("hunt: no lock within %0d cycles", lock_limit));
        return;
      end
      $display("hunt: lock after %0d cycles (limit %0d), stream offset %0d", sb.cycle - start, lock_limit,
               words.file.offset);
      delivered = int'(sb.delivered);
      while (sb.delivered < delivered + 20) env.cycles(32);
      expect_locked_at_stream_offset("hunt");
      if (sb.last_delivered.start % CODEWORD_BITS != words.file.offset)
        sb.fail($sformatf("hunt: locked at %0d, the stream was made at offset %0d",
                          sb.last_delivered.start % CODEWORD_BITS, words.file.offset));
    endtask

    // No lock and no output over the whole stream
    task no_lock();
      int state, offset;
      bit locked;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) + 10000;
      reading = 1'b1;
      fork
        background_reads(words.file.total_bits / (2 * prm.p));
      join_none
      drain();
      wait (!reading);
      status(state, offset, locked);
      if (sb.lock_rises != 0 || sb.delivered != 0)
        sb.fail($sformatf("false lock: %0d lock rises, %0d codewords delivered", sb.lock_rises, sb.delivered));
      else $display("no_lock: no lock over %0d stream bits", words.file.total_bits);
    endtask

    // Bits inserted between codewords: loss, hunt and relock at each new offset
    task slips();
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      reading = 1'b1;
      fork
        background_reads(words.file.total_bits / (2 * prm.p));
      join_none
      drain();
      wait (!reading);
      if (sb.lock_rises != 4 || sb.lock_falls != 3)
        sb.fail($sformatf("slips: %0d lock rises and %0d falls, 4 and 3 expected", sb.lock_rises, sb.lock_falls));
      env.read(REG_LOCK_LOST, value);
      if (value != 3) sb.fail($sformatf("slips: LOCK_LOST reads %0d, 3 expected", value));
      env.read(REG_SLIPS, value);
      $display("slips: SLIPS reads %0d", value);
      expect_locked_at_stream_offset("slips");
    endtask

    // Runs of 1 to 4 uncorrectable codewords in lock against LOSS_BAD
    task loss();
      int unsigned value;
      need_stream();
      env.write_ok(REG_LOCK_CFG, 3 | loss_bad << 8, 0);
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      drain();
      if (sb.lock_falls != expect_losses)
        sb.fail($sformatf("loss: LOSS_BAD %0d gave %0d losses of lock, %0d expected", loss_bad, sb.lock_falls,
                          expect_losses));
      env.read(REG_LOCK_LOST, value);
      if (value != expect_losses) sb.fail($sformatf("loss: LOCK_LOST reads %0d", value));
      env.read(REG_IRQ_STATUS, value);
      if (value[1] != (expect_losses > 0)) sb.fail($sformatf("loss: IRQ_STATUS reads 0x%0h", value));
      env.write_ok(REG_IRQ_STATUS, value);
      env.read(REG_IRQ_STATUS, value);
      env.write_ok(REG_LOCK_LOST, 0);
      env.read(REG_LOCK_LOST, value);
      read_counters();
    endtask

    // rst_n low for one cycle, +reset_after cycles after the result cycle R of
    // the LOSS_BAD-th uncorrectable codeword of a run in lock. From
    // reset_after 1 on lock falls in R + 1, and it is a loss only with rst_n
    // high in that cycle.
    task loss_reset();
      rsfec_segment segment;
      longint end_at;
      longint result_at;
      longint uncorrectable_before;
      longint falls_before;
      int run;
      bit lost;
      int unsigned count;
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      env.write_ok(REG_LOCK_CFG, 3 | loss_bad << 8, 0);
      env.write_ok(REG_IRQ_ENABLE, IRQ_LOCK_LOST);
      expect_lock("loss_reset", 40000);

      // the run, from the stream
      run = 0;
      while (run < loss_bad) begin
        next_codeword_end(end_at);
        segment = sb.records[$];
        if (segment.kind == "X" && segment.errors > 15) begin
          if (run == 0) uncorrectable_before = sb.uncorrectable_seen;
          run++;
        end else begin
          run = 0;
        end
      end
      result_at = end_at + L_OUT - 1;
      lost = reset_after >= 2;
      $display("loss_reset: codeword %0d ends in cycle %0d, result in %0d, rst_n low in %0d", segment.index,
               end_at, result_at, result_at + reset_after);

      // locked in R with LOSS_BAD - 1 of the run delivered as uncorrectable
      env.run_until(result_at);
      if (env.vif.lock !== 1'b1) sb.fail($sformatf("loss_reset: no lock in the result cycle %0d", result_at));
      if (sb.uncorrectable_seen - uncorrectable_before != loss_bad - 1)
        sb.fail($sformatf("loss_reset: %0d codewords of the run delivered as uncorrectable, %0d expected",
                          sb.uncorrectable_seen - uncorrectable_before, loss_bad - 1));

      env.run_until(result_at + reset_after);
      pulse_rst_n(1);
      if (sb.lock_fall_cycle != result_at + (reset_after == 0 ? 0 : 1))
        sb.fail($sformatf("loss_reset: lock fell in cycle %0d", sb.lock_fall_cycle));

      // loss counted only with rst_n high in R + 1
      env.cycles(4);
      env.read(REG_LOCK_LOST, count);
      if (count != 32'(lost)) sb.fail($sformatf("loss_reset: LOCK_LOST reads %0d, %0d expected", count, lost));
      env.read(REG_IRQ_STATUS, value);
      if (value[1] != lost) sb.fail($sformatf("loss_reset: IRQ_STATUS reads 0x%0h, LOCK_LOST bit %0d expected",
                                              value, lost));
      if (env.vif.irq !== lost) sb.fail($sformatf("loss_reset: irq is %b, %0d expected", env.vif.irq, lost));
      $display("loss_reset: rst_n low %0d cycles after the result, LOCK_LOST %0d, IRQ_STATUS 0x%0h", reset_after,
               count, value);

      // later losses counted as usual
      env.write_ok(REG_IRQ_STATUS, value);
      env.write_ok(REG_LOCK_LOST, 0);
      falls_before = sb.lock_falls;
      drain();
      env.read(REG_LOCK_LOST, value);
      if (value != sb.lock_falls - falls_before)
        sb.fail($sformatf("loss_reset: LOCK_LOST reads %0d after %0d later losses", value,
                          sb.lock_falls - falls_before));
      $display("loss_reset: %0d later losses counted", value);
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters();
    endtask

    // Restart in mid-output and in a result cycle, and rst_n in mid-output
    task cut();
      longint out_at;
      longint end_at;
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      expect_lock("cut", 40000);

      // restart five words into an output
      next_output(out_at);
      write_at(out_at + 5, REG_CTRL, CTRL_CORRECT_EN | CTRL_RESTART);
      env.cycles(40);
      if (sb.lock_fall_cycle != out_at + 5 + 2)
        sb.fail($sformatf("cut: lock fell in cycle %0d after a restart in cycle %0d", sb.lock_fall_cycle, out_at + 5));
      pulse_rst_n(2);
      expect_lock("cut after rst_n", 40000);

      // restart whose first judged result is that of a codeword
      next_codeword_end(end_at);
      write_at(end_at + 60, REG_CTRL, CTRL_CORRECT_EN | CTRL_RESTART);
      env.cycles(80);
      pulse_rst_n(3);
      expect_lock("cut after rst_n", 40000);

      // rst_n for one cycle seven words into an output
      next_output(out_at);
      env.run_until(out_at + 7);
      pulse_rst_n(1);
      expect_lock("cut after rst_n in mid-output", 40000);
      next_output(out_at);
      env.cycles(WORDS + 2);
      env.read(REG_LOCK_LOST, value);
      if (value != 0) sb.fail($sformatf("cut: LOCK_LOST reads %0d after restarts and resets", value));
      env.read(REG_IRQ_STATUS, value);
    endtask

    // rst_n low for some cycles from the drive phase of this cycle, then an
    // access that starts in the first cycle after
    task pulse_rst_n(int length);
      int unsigned value;
      env.vif.rst_n = 1'b0;
      env.cycles(length);
      env.vif.rst_n = 1'b1;
      env.read(REG_STATUS, value, 0);
    endtask

    // A read is held in its access phase while presetn is low, where pready
    // must stay low, and dropped when presetn rises.
    task pulse_presetn(int length);
      int unsigned value;
      env.vif.presetn = 1'b0;
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = 1'b0;
      env.vif.paddr = 12'(REG_STATUS);
      env.cycles(1);
      env.vif.penable = 1'b1;
      env.cycles(length);
      env.bus.put_idle();
      env.vif.presetn = 1'b1;
      env.read(REG_CODEWORDS, value, 0);
      if (value != 0) sb.fail($sformatf("CODEWORDS reads %0d after presetn", value));
    endtask

    // Snapshots and clears in the cycle that counts a codeword
    task snapshot();
      longint out_at;
      longint end_at;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      expect_lock("snapshot", 40000);
      repeat (3) next_output(out_at);

      // snapshot in the cycle O of a codeword
      next_codeword_end(end_at);
      write_at(end_at + L_OUT - 1, REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("snapshot at O");

      // snapshot and clear at O
      next_codeword_end(end_at);
      write_at(end_at + L_OUT - 1, REG_MON_CTRL, MON_SNAPSHOT | MON_CLEAR);
      read_counters("snapshot and clear at O");

      // the next interval starts with the codeword counted at O
      env.cycles(rng.range(100, 400));
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("snapshot after the clear");

      // snapshot and clear one cycle before and one after O
      next_codeword_end(end_at);
      write_at(end_at + L_OUT - 2, REG_MON_CTRL, MON_SNAPSHOT | MON_CLEAR);
      read_counters("snapshot and clear before O");
      next_codeword_end(end_at);
      write_at(end_at + L_OUT, REG_MON_CTRL, MON_SNAPSHOT | MON_CLEAR);
      read_counters("snapshot and clear after O");
      env.cycles(rng.range(100, 400));
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("last snapshot");
      read_counters();
    endtask

    // Controls written in mid-codeword
    task control();
      longint out_at;
      longint end_at;
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      env.write_ok(REG_DEGRADE_DEACT, 6);
      env.write_ok(REG_DEGRADE_ACT, 12);
      env.write_ok(REG_DEGRADE_CFG, 1);
      expect_lock("control", 40000);

      // correction off from the middle of an output, on again in a result cycle
      next_output(out_at);
      write_at(out_at + 8, REG_CTRL, 0);
      repeat (2) next_output(out_at);
      next_codeword_end(end_at);
      write_at(end_at + 60, REG_CTRL, CTRL_CORRECT_EN);
      repeat (2) next_output(out_at);

      // lock limits and the window in mid-codeword
      next_output(out_at);
      write_at(out_at + 3, REG_LOCK_CFG, 2 | 1 << 8);
      next_output(out_at);
      write_at(out_at + 11, REG_DEGRADE_CFG, 2);
      next_output(out_at);
      write_at(out_at + 16, REG_DEGRADE_ACT, 30);
      write_at(out_at + 20, REG_DEGRADE_DEACT, 20);
      repeat (12) next_output(out_at);
      env.read(REG_DEGRADE_LAST, value);
      env.read(REG_IRQ_STATUS, value);
      $display("control: IRQ_STATUS 0x%0h, degraded %b, %0d losses", value, env.vif.degraded, sb.lock_falls);
      env.write_ok(REG_IRQ_STATUS, value);
      env.write_ok(REG_LOCK_CFG, 3 | 3 << 8);
      env.write_ok(REG_DEGRADE_ACT, 2048);
      env.write_ok(REG_DEGRADE_DEACT, 1024);
      env.write_ok(REG_DEGRADE_CFG, 10);
      drain();
      env.read(REG_IRQ_STATUS, value);
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters();
    endtask

    // Counters at CNT_W = 8
    task saturate();
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      expect_lock("saturate", 40000);
      while (sb.delivered < 300 && !words.ended) env.cycles(64);
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("saturate");
      if (counted(0) != (64'd1 << prm.cnt_w) - 1)
        sb.fail($sformatf("saturate: %0d codewords do not reach the limit", counted(0)));
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT | MON_CLEAR);
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("saturate after clear");
      read_counters();
    endtask

    // Each reset alone in mid-traffic and in mid-output, with an access in
    // the first cycle after it
    task resets();
      longint out_at;
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      env.write_ok(REG_DEGRADE_DEACT, 6);
      env.write_ok(REG_DEGRADE_ACT, 12);
      env.write_ok(REG_DEGRADE_CFG, 1);
      expect_lock("resets", 40000);
      repeat (2) next_output(out_at);
      if (which == "rst_n") begin
        env.cycles(rng.range(20, 40));
        pulse_rst_n(rng.range(1, 6));
        expect_lock("resets after rst_n in mid-traffic", 40000);
        next_output(out_at);
        env.run_until(out_at + rng.range(1, 15));
        pulse_rst_n(rng.range(1, 4));
        expect_lock("resets after rst_n in mid-output", 40000);
        repeat (3) next_output(out_at);
      end else begin
        env.cycles(rng.range(20, 40));
        pulse_presetn(rng.range(1, 6));
        if (env.vif.lock !== 1'b1) sb.fail("lock fell over presetn");
        repeat (2) next_output(out_at);
        env.run_until(out_at + rng.range(1, 15));
        pulse_presetn(rng.range(1, 4));
        repeat (5) next_output(out_at);
        env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
        read_counters("resets after presetn");
      end
      env.read(REG_LOCK_LOST, value);
      env.read(REG_IRQ_STATUS, value);
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters();
    endtask

    // A restart written in W, then presetn low for one cycle from W + delay.
    // W is the result cycle of a codeword, so no result is judged in W + 1
    // and the unit must stay in HUNT until the next one, at least 21 cycles
    // on. Lock cannot return before LOCK_GOOD + 1 more results, so it must
    // stay low for three codeword intervals after W + 2.
    task restart_under_presetn(string what, int delay);
      longint end_at;
      longint written;
      longint quiet_until;
      int falls, rises;
      bit was_locked;
      int state, offset;
      bit locked;
      next_codeword_end(end_at);
      written = end_at + L_OUT - 1;
      was_locked = env.vif.lock === 1'b1;
      falls = sb.lock_falls;
      rises = sb.lock_rises;
      write_at(written, REG_CTRL, CTRL_CORRECT_EN | CTRL_RESTART);
      env.run_until(written + delay);
      env.vif.presetn = 1'b0;
      env.cycles(1);
      env.vif.presetn = 1'b1;
      status(state, offset, locked);
      if (state != STATE_HUNT || locked)
        sb.fail($sformatf("%s: STATUS shows state %0d lock %0d after the restart", what, state, locked));

      quiet_until = written + 2 + 3 * CODEWORD_BITS / (2 * prm.p);
      env.run_until(quiet_until);
      if (sb.lock_rises != rises || env.vif.lock === 1'b1)
        sb.fail($sformatf("%s: lock high again before cycle %0d", what, quiet_until));
      if (was_locked && (sb.lock_falls != falls + 1 || sb.lock_fall_cycle != written + 2))
        sb.fail($sformatf("%s: restart written in cycle %0d, lock fell %0d times, last in cycle %0d", what, written,
                          sb.lock_falls - falls, sb.lock_fall_cycle));
      $display("%s: restart written in cycle %0d, presetn low in cycle %0d, STATUS state %0d", what, written,
               written + delay, state);
    endtask

    // Waits for STATUS.STATE CONFIRM at most limit cycles.
    task wait_confirm(string what, longint limit);
      int state, offset;
      bit locked;
      longint start;
      start = sb.cycle;
      do begin
        status(state, offset, locked);
      end while (state != STATE_CONFIRM && sb.cycle - start < limit);
      if (state != STATE_CONFIRM) sb.fail($sformatf("%s: no CONFIRM within %0d cycles", what, limit));
    endtask

    // RESTART from LOCKED and from CONFIRM with presetn low in W + 1, W + 2
    // or later. presetn leaves LOCK_GOOD at its reset value for the relock.
    task restart_presetn();
      longint out_at;
      int unsigned value;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 2 + 20000;
      expect_lock("restart_presetn", 40000);
      repeat (2) next_output(out_at);

      // from LOCKED
      restart_under_presetn("LOCKED, presetn in W + 1", 1);
      expect_lock("relock after the restart", 40000);
      repeat (2) next_output(out_at);
      restart_under_presetn("LOCKED, presetn in W + 2", 2);
      expect_lock("relock after the restart", 40000);
      repeat (2) next_output(out_at);
      restart_under_presetn("LOCKED, presetn later", rng.range(3, 8));
      expect_lock("relock after the restart", 40000);

      // from CONFIRM with LOCK_GOOD 15
      for (int delay = 1; delay <= 2; delay++) begin
        repeat (2) next_output(out_at);
        env.write_ok(REG_LOCK_CFG, 15 | 3 << 8);
        env.write_ok(REG_CTRL, CTRL_CORRECT_EN | CTRL_RESTART);
        wait_confirm("restart_presetn", 4000);
        restart_under_presetn($sformatf("CONFIRM, presetn in W + %0d", delay), delay);
        env.read(REG_LOCK_CFG, value);
        if (value != (3 | 3 << 8)) sb.fail($sformatf("LOCK_CFG reads 0x%0h after presetn", value));
        expect_lock("relock after the restart", 40000);
      end
      drain();
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters();
    endtask

    // Random events under traffic: snapshots and clears, controls, interrupt
    // clears, restarts, and each reset alone, until the stream ends
    task random_traffic();
      int unsigned value;
      longint out_at;
      int relocks;
      need_stream();
      sb.max_cycles = words.file.total_bits / (2 * prm.p) * 3 + 40000;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      env.write_ok(REG_DEGRADE_DEACT, 8);
      env.write_ok(REG_DEGRADE_ACT, 14);
      env.write_ok(REG_DEGRADE_CFG, 1);
      expect_lock("random_traffic", 40000);
      while (!words.ended) begin
        env.cycles(rng.range(0, 30 * CODEWORD_BITS / (2 * prm.p)) / 10);
        if (words.ended) break;
        case (rng.range(0, 11))
          0: env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
          1: env.write_ok(REG_MON_CTRL, MON_SNAPSHOT | MON_CLEAR);
          2: read_counters("random_traffic");
          3: env.write_ok(REG_CTRL, rng.range(0, 1));
          4: env.write_ok(REG_LOCK_CFG, rng.range(1, 4) | rng.range(1, 4) << 8);
          5: env.write_ok(REG_DEGRADE_CFG, rng.range(0, 3));
          6: begin
            env.read(REG_IRQ_STATUS, value);
            env.write_ok(REG_IRQ_STATUS, value);
          end
          7: begin
            if (env.vif.lock === 1'b1) begin
              next_output(out_at);
              env.run_until(out_at + rng.range(0, 20));
            end
            env.write_ok(REG_CTRL, CTRL_CORRECT_EN | CTRL_RESTART, 0);
            env.cycles(rng.range(0, 60));
            pulse_rst_n(rng.range(1, 3));
            relocks++;
          end
          8: begin
            if (env.vif.lock === 1'b1 && rng.chance(50)) begin
              next_output(out_at);
              env.run_until(out_at + rng.range(0, 18));
            end
            pulse_rst_n(rng.range(1, 4));
            relocks++;
          end
          9: begin
            if (env.vif.lock === 1'b1 && rng.chance(50)) begin
              next_output(out_at);
              env.run_until(out_at + rng.range(0, 18));
            end
            pulse_presetn(rng.range(1, 4));
            env.write_ok(REG_IRQ_ENABLE, 'hF);
            env.write_ok(REG_DEGRADE_DEACT, 8);
            env.write_ok(REG_DEGRADE_ACT, 14);
            env.write_ok(REG_DEGRADE_CFG, 1);
          end
          default: env.read(REGISTERS[rng.range(0, REG_COUNT - 1)], value);
        endcase
      end
      drain();
      env.write_ok(REG_MON_CTRL, MON_SNAPSHOT);
      read_counters("random_traffic end");
      $display("random_traffic: %0d restarts and rst_n pulses, %0d lock rises, %0d of %0d codewords delivered",
               relocks, sb.lock_rises, sb.delivered, words.file.codewords);
    endtask

    // REGISTER MAP
    function int unsigned legal_value(int addr);
      case (addr)
        REG_CTRL: return rng.next() & ~CTRL_RESTART;
        REG_LOCK_CFG: return rng.next() & ~32'h0F0F | 32'(rng.range(1, 15)) | 32'(rng.range(1, 15)) << 8;
        REG_DEGRADE_CFG: return rng.next() & ~32'h1F | 32'(rng.range(0, 20));
        REG_DEGRADE_ACT: return 32'h8000_0000 | rng.next();
        REG_DEGRADE_DEACT: return 0;
        REG_IRQ_STATUS: return rng.next();
        REG_MON_CTRL: return rng.next();
        default: return rng.next();
      endcase
    endfunction

    function int unsigned illegal_value(int addr);
      case (addr)
        REG_LOCK_CFG: return rng.chance(50) ? 32'h0300 : 32'h0003;
        REG_DEGRADE_CFG: return 32'(rng.range(21, 31));
        default: return rng.next();
      endcase
    endfunction

    function int random_address();
      case (rng.range(0, 9))
        0: return rng.range('h38, 'hFC) & ~3;
        1: return rng.range('h128, 'h13C) & ~3;
        2: return rng.range('h1C8, 'hFFC) & ~3;
        3: return rng.range(0, 'h1C7) | rng.range(1, 3);
        4, 5: return REG_CODEWORDS + 4 * rng.range(0, 9);
        6: return REG_HIST + 4 * rng.range(0, 33);
        default: return REGISTERS[rng.range(0, REG_COUNT - 1)];
      endcase
    endfunction

    task regs();
      int unsigned value;
      int unsigned data;
      bit err;
      int addr;

      // reset values, then every address of the map
      for (int i = 0; i < REG_COUNT; i++) env.read(REGISTERS[i], value);
      env.read(REG_ID, value);
      if (value != ID_VALUE) sb.fail($sformatf("ID reads 0x%08h", value));
      env.read(REG_PARAM, value);
      if (value[7:0] != 8'(prm.p) || value[13:8] != 6'(prm.cnt_w))
        sb.fail($sformatf("PARAM reads 0x%08h", value));
      read_counters();

      // refused accesses
      env.bus.transfer(1'b1, REG_ID, 0, 'hF, value, err);
      if (!err) sb.fail("a write to ID was taken");
      env.bus.transfer(1'b0, 'h038, 0, 0, value, err);
      if (!err) sb.fail("a read of 0x038 was taken");
      env.bus.transfer(1'b0, 'h1C8, 0, 0, value, err);
      if (!err) sb.fail("a read of 0x1C8 was taken");
      env.bus.transfer(1'b0, 'h00A, 0, 0, value, err);
      if (!err) sb.fail("an unaligned read was taken");
      env.bus.transfer(1'b1, REG_LOCK_CFG, 'h0300, 'hF, value, err);
      if (!err) sb.fail("LOCK_GOOD 0 was taken");
      env.bus.transfer(1'b1, REG_DEGRADE_ACT, 5, 'hF, value, err);
      if (!err) sb.fail("DEGRADE_ACT below DEGRADE_DEACT was taken");
      env.bus.transfer(1'b1, REG_DEGRADE_CFG, 21, 'hF, value, err);
      if (!err) sb.fail("WINDOW 21 was taken");
      env.bus.transfer(1'b1, REG_CODEWORDS, 0, 'hF, value, err);
      if (!err) sb.fail("a write to CODEWORDS was taken");

      // byte strobes
      env.write_ok(REG_DEGRADE_ACT, 'h1234_5678);
      env.write(REG_DEGRADE_ACT, 'hAAAA_AAAA, 'b0101);
      env.read(REG_DEGRADE_ACT, value);
      if (value != 'h12AA_56AA) sb.fail($sformatf("DEGRADE_ACT reads 0x%08h after a strobed write", value));
      env.write(REG_LOCK_CFG, 'h0000_0500, 'b0010);
      env.read(REG_LOCK_CFG, value);

      // random transfers
      for (int i = 0; i < 600; i++) begin
        addr = random_address();
        if (rng.chance(40)) begin
          env.bus.transfer(1'b0, addr, 0, 0, value, err);
        end else begin
          data = rng.chance(25) ? illegal_value(addr) : legal_value(addr);
          env.bus.transfer(1'b1, addr, data, rng.chance(70) ? 'hF : rng.range(0, 15), value, err);
        end
      end
      for (int i = 0; i < REG_COUNT; i++) env.read(REGISTERS[i], value);
    endtask
  endclass

endpackage
