package tme_cdr_tb_tests_pkg;

  import tme_cdr_tb_pkg::*;

  class cdr_tests;
    cdr_env env;
    cdr_params prm;
    cdr_rng rng;
    cdr_scoreboard sb;
    cdr_word_driver words;
    cdr_signal signal;

    string name;
    int cycles_arg;
    int unsigned gain_arg;
    bit traffic_on;
    bit traffic_done;
    int traffic_left;

    // Loop figures (lock time, slips, eye centre) fail the test only with
    // +strict=1. Otherwise they are printed as notes, so that a test that
    // compares the design with the model is not lost to a loop figure.
    bit strict;
    longint notes;

    // phase monitor
    bit watch_slip;
    real slip_centre;
    real worst_offset;
    longint slips;

    // random mix
    int unsigned stress_gain;
    int unsigned stress_ctrl;
    int stress_min_step;  // MAX_STEP above 200 ppm of this P
    real stress_worst;
    longint stress_hold_end;

    localparam int REGISTERS[REG_COUNT] = '{
        REG_ID, REG_PARAM, REG_CTRL, REG_GAIN, REG_SLEW, REG_PHASE_OFFSET, REG_OVERRIDE_CODE,
        REG_CODE_INIT, REG_LOCK_CFG, REG_ACQ_CFG, REG_STATUS, REG_FREQ, REG_PHASE, REG_LEVEL,
        REG_WINDOW_ERROR, REG_LOCK_LOST, REG_IRQ_STATUS, REG_IRQ_ENABLE
    };

    function new(cdr_env env);
      this.env = env;
      prm = env.prm;
      rng = env.rng;
      sb = env.sb;
      words = env.words;
      signal = env.signal;
      if (!$value$plusargs("test=%s", name)) name = "cdr_smoke";
      if (!$value$plusargs("cycles=%d", cycles_arg)) cycles_arg = 0;
      void'($value$plusargs("max_cycles=%d", sb.max_cycles));
      void'($value$plusargs("max_mismatch=%d", sb.max_errors));
      void'($value$plusargs("strict=%d", strict));
    endfunction

    function void loop_figure(string what);
      if (strict) begin
        sb.fail(what);
      end else begin
        notes++;
        if (notes <= 20) $display("note: cycle %0d: %s", sb.cycle, what);
      end
    endfunction

    task run();
      $display("%s: P %0d SPS %0d ADC_W %0d seed %0d", name, prm.p, prm.sps, prm.adc_w, env.seed);
      env.start();
      fork
        monitor();
      join_none
      case (name)
        "cdr_smoke": smoke();
        "cdr_regs": regs();
        "cdr_resets": resets();
        "cdr_random_init": random_init();
        "cdr_track_ppm": track_ppm();
        "cdr_acquire": acquire();
        "cdr_nrz": nrz();
        "cdr_override_freeze_gap": override_freeze_gap();
        "cdr_p8": small_word();
        "cdr_p16_sps2": small_word();
        "cdr_events": events();
        "cdr_reset_settings": reset_settings();
        "cdr_override_release": override_release();
        "cdr_offset_change": offset_change();
        "cdr_override_drift": override_drift();
        "cdr_slew_lowered": slew_lowered();
        "cdr_kp_limit": kp_limit();
        "cdr_modulation": modulation();
        "cdr_stress": stress();
        "cdr_random_writes": random_writes();
        default: $fatal(1, "unknown test %s", name);
      endcase
      $display("%s: %0d slips, %0d loop notes%s", name, slips, notes, strict ? ", loop figures checked" : "");
      env.finish(name);
    endtask

    // PHASE MONITOR
    // While watch_slip is set, the sampling offset of every word must stay
    // within half a UI of the eye centre it had when the watch began.
    task monitor();
      real offset;
      int trace;
      int ph, f, lvi;
      bit track;
      if (!$value$plusargs("trace=%d", trace)) trace = 0;
      forever begin
        @(posedge env.vif.clk);
        #3;
        if (trace > 0 && words.cycle % trace == 0) begin
          env.loop_state(ph, f, track, lvi);
          $display("trace %0d: tau %.3f offset %.3f code %0d F %0d PH %0d track %0d LVI %0d", words.cycle,
                   words.tau_now, eye_offset(), env.vif.pi_code, f, ph, track, lvi);
        end
        if (!watch_slip) continue;
        offset = words.tau_now - slip_centre;
        if (offset < 0) offset = -offset;
        if (offset > worst_offset) worst_offset = offset;
        if (offset >= 0.5) begin
          slips++;
          loop_figure($sformatf("cycle slip: sampling offset %.3f UI from the eye centre %.0f",
                                words.tau_now - slip_centre, slip_centre));
          slip_centre = $floor(words.tau_now + 0.5);
        end
      end
    endtask

    // Sampling offset from now on at a new frequency offset
    function void set_offset(real phase, real ppm);
      signal.ppm = ppm;
      signal.tau0 = phase - real'(words.cycle * prm.p) * ppm * 1.0e-6 + words.theta / 128.0;
    endfunction

    function real eye_offset();
      return words.tau_now - $floor(words.tau_now + 0.5);
    endfunction

    task watch(bit on);
      watch_slip = on;
      slip_centre = $floor(words.tau_now + 0.5);
      worst_offset = 0.0;
    endtask

    // Waits for lock at most limit cycles and returns the cycles waited, or -1.
    task wait_lock(int limit, output int waited);
      waited = 0;
      while (env.vif.lock !== 1'b1 && waited < limit) begin
        env.cycles(1);
        waited++;
      end
      if (env.vif.lock !== 1'b1) waited = -1;
    endtask

    task expect_lock(string what, int limit);
      int waited;
      wait_lock(limit, waited);
      if (waited < 0) loop_figure($sformatf("%s: no lock within %0d cycles", what, limit));
      else $display("%s: lock after %0d cycles, %0d symbols, offset %.3f UI", what, waited, waited * prm.p,
                    eye_offset());
    endtask

    // Eye centre check some cycles after lock
    task expect_centred(string what, real limit);
      real offset;
      offset = eye_offset();
      if (offset < 0) offset = -offset;
      if (offset > limit) loop_figure($sformatf("%s: sampling %.3f UI from the eye centre, limit %.2f", what,
                                                eye_offset(), limit));
    endtask

    // REGISTER TRAFFIC
    function int unsigned legal_value(int addr);
      int unsigned win, lock, lost;
      case (addr)
        REG_CTRL: return CTRL_ENABLE | CTRL_RESERVED * rng.range(0, 1) | CTRL_FD_EN * rng.range(0, 1)
                         | CTRL_SRC * int'(rng.chance(30));
        REG_GAIN: return 32'(rng.range(7, 11)) | 32'(rng.range(5, 9)) << 4 | 32'(rng.range(9, 12)) << 8
                         | 32'(rng.range(7, 10)) << 12 | 32'(rng.range(12, 18)) << 16 | rng.next() & 32'hFFE0_0000;
        REG_SLEW: return 32'(rng.range(3, 4));
        REG_LOCK_CFG: begin
          win = rng.range(2, 7);
          lock = rng.range(60, 110);
          lost = lock + rng.range(0, 40);
          return win | lock << 8 | lost << 16 | 32'(rng.range(1, 15)) << 24 | rng.next() & 32'hF000_0000;
        end
        REG_ACQ_CFG: return 32'(rng.range(1, 255));
        default: return rng.next();
      endcase
    endfunction

    function int unsigned illegal_value(int addr);
      int unsigned value;
      case (addr)
        REG_GAIN: begin
          if (prm.kp_limit() < 15 && rng.chance(50)) begin
            value = 32'(rng.range(prm.kp_limit() + 1, 15));
            return rng.chance(50) ? GAIN_RESET & ~32'hF | value : GAIN_RESET & ~32'hF00 | value << 8;
          end
          return GAIN_RESET & ~32'h1F_0000 | 32'(rng.range(25, 31)) << 16;
        end
        REG_SLEW: return rng.chance(50) ? 32'h0 : 32'(rng.range(5, 7));
        REG_LOCK_CFG: begin
          case (rng.range(0, 3))
            0: return LOCK_CFG_RESET & ~32'hF | 32'(rng.range(0, 1));
            1: return LOCK_CFG_RESET & ~32'hF | 32'(rng.range(11, 15));
            2: return LOCK_CFG_RESET & ~32'h0F00_0000;
            default: begin
              value = rng.range(1, 255);
              return 5 | value << 8 | 32'(rng.range(0, int'(value) - 1)) << 16;
            end
          endcase
        end
        REG_ACQ_CFG: return rng.next() & 32'hFFFF_FF00;
        default: return rng.next();
      endcase
    endfunction

    // One random transfer: any register, unmapped and unaligned addresses,
    // legal and illegal values, and byte strobes.
    task random_transfer(bit gentle);
      int addr;
      int unsigned data;
      int strb;
      int unsigned rdata;
      bit err;
      bit write;
      addr = REGISTERS[rng.range(0, REG_COUNT - 1)];
      if (rng.chance(6)) addr = 12'h048 + 4 * rng.range(0, 1000);
      else if (rng.chance(5)) addr = addr + rng.range(1, 3);
      write = rng.chance(45);
      strb = 'hF;
      if (write) begin
        data = rng.chance(gentle ? 15 : 30) ? illegal_value(addr) : legal_value(addr);
        if (rng.chance(25)) strb = rng.range(0, 15);
        if (gentle && (addr == REG_CTRL || addr == REG_OVERRIDE_CODE || addr == REG_CODE_INIT
                       || addr == REG_PHASE_OFFSET || addr == REG_GAIN || addr == REG_SLEW
                       || addr == REG_LOCK_CFG)) begin
          write = 1'b0;
        end
      end
      env.bus.transfer(write, addr, data, strb, rdata, err);
    endtask

    task traffic(int count, bit gentle);
      repeat (count) random_transfer(gentle);
    endtask

    task read_all();
      int unsigned data;
      foreach (REGISTERS[i]) env.read(REGISTERS[i], data);
    endtask

    // RESETS WITH AN ACCESS IN THE FIRST CYCLE AFTER
    // The setup phase is driven in the last cycle of the reset, so the first
    // access cycle is the first cycle with the reset released.
    task reset_with_access(bit loop_reset, int length);
      int unsigned rdata;
      bit err;
      int addr;
      bit write;
      addr = REGISTERS[rng.range(0, REG_COUNT - 1)];
      write = rng.chance(40) && addr != REG_CTRL && addr != REG_CODE_INIT;
      if (loop_reset) env.vif.rst_n = 1'b0;
      else env.vif.presetn = 1'b0;
      fork
        begin
          env.cycles(length);
          if (loop_reset) env.vif.rst_n = 1'b1;
          else env.vif.presetn = 1'b1;
        end
        begin
          env.cycles(length - 1);
          env.bus.transfer(write, addr, write ? legal_value(addr) : 0, 'hF, rdata, err, 0);
        end
      join
    endtask

    // presetn low in the completion cycle of a transfer
    task presetn_in_transfer(int length);
      int unsigned rdata;
      bit err;
      fork
        env.bus.transfer(1'b1, REG_ACQ_CFG, legal_value(REG_ACQ_CFG), 'hF, rdata, err, 0);
        begin
          env.cycles(2);
          env.vif.presetn = 1'b0;
          env.cycles(length);
          env.vif.presetn = 1'b1;
        end
      join
    endtask

    // The tests at large offsets use windows of 128 words. +gain=HEX gives
    // the whole GAIN register, and +reset_lock=1 keeps LOCK_CFG at reset.
    task fast_acquisition();
      int unsigned gain;
      bit reset_lock;
      if (!$value$plusargs("gain=%h", gain)) gain = GAIN_RESET;
      if (!$value$plusargs("reset_lock=%d", reset_lock)) reset_lock = 1'b0;
      env.write_ok(REG_GAIN, gain);
      if (!reset_lock) env.write_ok(REG_LOCK_CFG, LOCK_CFG_WIDE);
      loop_reset(1);
    endtask

    task loop_reset(int length);
      env.vif.rst_n = 1'b0;
      env.cycles(length);
      env.vif.rst_n = 1'b1;
    endtask

    // TESTS
    task smoke();
      int run_cycles;
      run_cycles = cycles_arg > 0 ? cycles_arg : 3000;
      signal.tau0 = 0.2;
      words.gap_percent = 3;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      expect_lock("smoke", 4000);
      watch(1'b1);
      fork
        env.cycles(run_cycles);
        traffic(20, 1'b1);
      join
      expect_centred("smoke", 0.15);
      read_all();

      // los pulses in lock with the samples gone
      words.los_quiet = 1'b1;
      words.los_max = 16;
      words.los_permille = 20;
      env.cycles(1500);
      words.los_permille = 0;
      env.cycles(20);
      if (env.vif.lock !== 1'b1) loop_figure("smoke: lock lost over los pulses");
      expect_centred("smoke after los", 0.15);
      read_all();
      watch(1'b0);
    endtask

    task regs();
      int unsigned data;
      int runs[3] = '{1, 15, 4};
      signal.tau0 = 0.1;
      words.gap_percent = 5;
      words.decided_drop_percent = 5;

      // reads in acquisition
      read_all();
      expect_lock("regs", 4000);
      read_all();

      // held, overridden and frozen
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
      read_all();
      env.write_ok(REG_OVERRIDE_CODE, 32'(rng.range(0, 127)));
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE);
      env.cycles(40);
      read_all();
      env.write_ok(REG_CTRL, CTRL_RESET & ~CTRL_ENABLE);
      read_all();
      env.write_ok(REG_CTRL, CTRL_RESET);
      words.los_permille = 200;
      env.cycles(20);
      read_all();
      words.los_permille = 0;

      // reads while rst_n is low
      env.vif.rst_n = 1'b0;
      env.read(REG_STATUS, data);
      env.read(REG_PHASE, data);
      env.read(REG_FREQ, data);
      env.read(REG_LEVEL, data);
      env.vif.rst_n = 1'b1;

      // every register with random values, illegal ones and strobes
      traffic(cycles_arg > 0 ? cycles_arg : 600, 1'b0);
      read_all();

      // half-UI escapes: THR_LOCK 0 never locks
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      env.write_ok(REG_LOCK_CFG, 2 | 32'd1 << 24);
      env.write_ok(REG_ACQ_CFG, 2);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
      env.cycles(120);
      read_all();
      env.read(REG_IRQ_STATUS, data);
      env.write(REG_IRQ_STATUS, data);

      // F at its limit: 200 ppm needs more than FMAX at MAX_STEP 1
      set_offset(eye_offset(), 200.0);
      env.write_ok(REG_SLEW, 1);
      env.write_ok(REG_GAIN, GAIN_RESET & ~32'h1F_0000 | 32'd20 << 16);
      env.cycles(1500);
      read_all();
      env.write_ok(REG_SLEW, 4);
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
      env.cycles(300);
      read_all();

      // lock on runs of one and of fifteen good windows, then a run of two
      // cut by restarts
      set_offset(eye_offset(), 0.0);
      foreach (runs[i]) begin
        env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET & ~32'h0F00_000F | 32'd3 | 32'(runs[i]) << 24);
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
        env.cycles(2);
        expect_lock($sformatf("regs LOCK_RUN %0d", runs[i]), 4000);
        read_all();
      end
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET & ~32'h0F00_000F | 32'd2 | 32'd2 << 24);
      repeat (6) begin
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
        env.cycles(rng.range(3, 12));
      end
      expect_lock("regs LOCK_RUN 2 after restarts", 4000);
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);

      // writes that set and clear interrupt bits
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
      env.cycles(200);
      env.read(REG_IRQ_STATUS, data);
      env.write(REG_IRQ_STATUS, data);
      env.write(REG_LOCK_LOST, rng.next());
      read_all();
    endtask

    task resets();
      signal.tau0 = -0.15;
      signal.ppm = 100;
      words.gap_percent = 5;
      expect_lock("resets", 4000);
      for (int i = 0; i < 16; i++) begin
        traffic(rng.range(1, 6), 1'b1);
        env.cycles(rng.range(20, 300));
        if (i % 4 == 3) presetn_in_transfer(rng.range(1, 3));
        else reset_with_access(i % 2 == 0, rng.range(1, 3));
        env.cycles(rng.range(0, 3));
        traffic(rng.range(1, 4), 1'b1);
      end
      // both resets at once, then again the loop alone with new settings
      env.vif.rst_n = 1'b0;
      env.vif.presetn = 1'b0;
      env.cycles(2);
      env.vif.presetn = 1'b1;
      env.write_ok(REG_CODE_INIT, 32'(rng.range(0, 127)));
      env.write_ok(REG_PHASE_OFFSET, 32'(rng.range(0, 127)));
      env.vif.rst_n = 1'b1;
      expect_lock("resets after both", 6000);
      env.cycles(200);
      read_all();
    endtask

    task random_init();
      signal.tau0 = 0.3;
      words.gap_percent = 5;
      env.cycles(600);
      reset_with_access(1'b1, 2);
      env.cycles(300);
      reset_with_access(1'b0, 1);
      traffic(30, 1'b1);
      env.cycles(300);
    endtask

    task track_ppm();
      real offsets[2] = '{200.0, -200.0};
      int run_cycles;
      // 2^20 symbols at each offset
      run_cycles = cycles_arg > 0 ? cycles_arg : (1 << 20) / prm.p;
      words.gap_percent = 2;
      fast_acquisition();
      foreach (offsets[i]) begin
        if (i > 0) loop_reset(2);
        set_offset(0.25 - 0.5 * i, offsets[i]);
        expect_lock($sformatf("track %.0f ppm", signal.ppm), 6000);
        env.cycles(200);
        watch(1'b1);
        fork
          env.cycles(run_cycles);
          traffic(10, 1'b1);
        join
        expect_centred($sformatf("track %.0f ppm", signal.ppm), 0.2);
        $display("track %.0f ppm: worst offset %.3f UI over %0d cycles, code step at most %0d", signal.ppm,
                 worst_offset, run_cycles, sb.max_step_seen);
        if (env.vif.lock !== 1'b1) loop_figure($sformatf("track %.0f ppm: lock lost", signal.ppm));
        watch(1'b0);
      end
    endtask

    task acquire();
      real phases[6] = '{0.5, -0.42, 0.3, 0.45, -0.2, 0.1};
      real offsets[6] = '{0.0, 0.0, 100.0, -100.0, 200.0, -200.0};
      words.gap_percent = 2;
      fast_acquisition();
      foreach (phases[i]) begin
        loop_reset(2);
        set_offset(phases[i], offsets[i]);
        // 2^18 symbols
        expect_lock($sformatf("acquire from %.2f UI at %.0f ppm", phases[i], offsets[i]), (1 << 18) / prm.p);
        env.cycles(300);
        expect_centred($sformatf("acquire from %.2f UI at %.0f ppm", phases[i], offsets[i]), 0.15);
      end
    endtask

    task nrz();
      int unsigned data;
      signal.pam4 = 1'b0;
      signal.ppm = -100;
      signal.tau0 = 0.35;
      words.gap_percent = 4;
      words.decision_error_permille = 5;
      words.los_permille = 2;
      env.write_ok(REG_CTRL, CTRL_RESET);
      loop_reset(1);
      expect_lock("nrz", 6000);
      watch(1'b1);
      env.cycles(1500);
      expect_centred("nrz", 0.15);

      // tracking on the decided port, with wrong decisions
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
      env.cycles(1500);
      expect_centred("nrz decided", 0.15);

      // change of modulation under traffic
      signal.pam4 = 1'b1;
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
      env.cycles(2000);
      expect_centred("nrz to pam4", 0.2);
      env.read(REG_STATUS, data);
      watch(1'b0);
    endtask

    task override_freeze_gap();
      int unsigned data;
      signal.ppm = 200;
      signal.tau0 = -0.3;
      words.gap_percent = 3;
      fast_acquisition();
      expect_lock("holdover", 6000);
      env.cycles(500);
      watch(1'b1);

      // freeze: F keeps moving the phase
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
      env.cycles(64);
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(300);
      expect_centred("after freeze", 0.2);

      // an observation gap of 64 cycles
      words.pause = 1'b1;
      env.cycles(64);
      words.pause = 1'b0;
      env.cycles(300);
      expect_centred("after a gap", 0.2);

      // loss of signal
      words.los_quiet = 1'b1;
      words.los_permille = 1000;
      words.los_max = 8;
      env.cycles(40);
      words.los_permille = 0;
      env.cycles(300);
      expect_centred("after los", 0.2);

      // override at the current code, then released
      // The phase moves about 2.6 steps a cycle at 200 ppm from the read of
      // PHASE to the release, which must stay below 64 steps, so the override
      // lasts 4 cycles.
      env.read(REG_PHASE, data);
      env.write_ok(REG_OVERRIDE_CODE, (data >> 24) & 'h7F);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE);
      env.cycles(4);
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(400);
      expect_centred("after override", 0.2);
      if (env.vif.lock !== 1'b1) loop_figure("holdover: lock lost");
      watch(1'b0);

      // override far away with the slew limit, then a hold through freeze and override together
      env.write_ok(REG_SLEW, 2);
      env.write_ok(REG_OVERRIDE_CODE, 32'(rng.range(0, 127)));
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE | CTRL_FREEZE);
      env.cycles(100);
      env.write_ok(REG_SLEW, 4);
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(2000);
      read_all();
      if (env.vif.lock !== 1'b1) loop_figure("holdover: no lock 2000 cycles after a far override");
    endtask

    // STATUS and FREQ read every few cycles
    task poll_status(int count);
      int unsigned data;
      repeat (count) begin
        env.read(REG_STATUS, data);
        env.read(REG_FREQ, data);
        env.cycles(rng.range(4, 40));
      end
    endtask

    // Freezes the loop with F at the lower limit of MAX_STEP 1
    task freeze_at_lower_limit();
      int ph, f, lvi;
      bit track;
      for (int attempt = 0; attempt < 20; attempt++) begin
        for (int waited = 0; waited < 2000; waited++) begin
          env.loop_state(ph, f, track, lvi);
          if (f == -(1 << 25) + 1) break;
          env.cycles(1);
        end
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
        env.cycles(6);
        env.loop_state(ph, f, track, lvi);
        if (f == -(1 << 25) + 1) return;
        env.write_ok(REG_CTRL, CTRL_RESET);
      end
      sb.fail("F was never frozen at the lower limit of MAX_STEP 1");
    endtask

    // Events of the loop, each with its interrupt enabled
    task events();
      int bad_windows[7] = '{0, 1, 11, 12, 13, 14, 15};
      int unsigned data;
      int ph, f, lvi;
      bit track;
      longint locks, losses, escapes, limits, windows, active;
      signal.tau0 = 0.2;
      words.gap_percent = 3;
      env.write_ok(REG_IRQ_ENABLE, 'hF);

      // lock at the reset settings, then lose it with THR_LOST 1 on windows of
      // 32 words
      expect_lock("events", 4000);
      env.cycles(100);
      env.write_ok(REG_LOCK_CFG, 32'h0101_0105);
      env.cycles(300);
      read_all();
      env.loop_state(ph, f, track, lvi);
      if (track) sb.fail("the model kept lock with THR_LOST 1");

      // relock and track NRZ on both sources
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
      expect_lock("events relock", 4000);

      // LOCK_WIN out of its range with every other field legal
      foreach (bad_windows[i]) env.write(REG_LOCK_CFG, LOCK_CFG_RESET & ~32'hF | 32'(bad_windows[i]));

      // presetn alone in lock: the registers return to their reset values,
      // which the loop already uses, and the lock stays
      env.cycles(50);
      env.vif.presetn = 1'b0;
      env.cycles(2);
      env.vif.presetn = 1'b1;
      env.cycles(100);
      env.loop_state(ph, f, track, lvi);
      if (!track) sb.fail("the model left lock over presetn");
      env.write_ok(REG_IRQ_ENABLE, 'hF);

      signal.pam4 = 1'b0;
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(600);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
      env.cycles(600);
      signal.pam4 = 1'b1;
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(300);

      // F to its limit at each MAX_STEP, alternately down and up, with a
      // large aid step in an acquisition that never locks. The offset is a
      // quarter above the one that FMAX follows, 2^-7 UI per cycle per step.
      // F stays frozen at the lower limit of MAX_STEP 1 across the write of
      // MAX_STEP 2. It is then inside the new range with its low 25 bits at 1,
      // so no limit is reached, and with the interrupt bits cleared a wrong
      // limit event shows on irq.
      env.write_ok(REG_GAIN, GAIN_RESET & ~32'h1F_0000 | 32'd22 << 16);
      env.write_ok(REG_LOCK_CFG, 32'h0100_0005);
      for (int step = 1; step <= 4; step++) begin
        if (step == 2) begin
          freeze_at_lower_limit();
          env.write_ok(REG_IRQ_STATUS, 'hF);
        end
        env.write_ok(REG_SLEW, step);
        if (step == 2) begin
          env.cycles(8);
          env.write_ok(REG_CTRL, CTRL_RESET);
        end
        set_offset(eye_offset(), (step % 2 ? -1.25 : 1.25) * step * 1.0e6 / (128.0 * prm.p));
        poll_status(40);
      end
      env.read(REG_IRQ_STATUS, data);
      env.write(REG_IRQ_STATUS, data);

      // back to lock at the reset settings, from F at 0
      set_offset(eye_offset(), 0.0);
      env.write_ok(REG_GAIN, GAIN_RESET);
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
      loop_reset(1);
      expect_lock("events after the limits", 6000);
      read_all();
      env.events(locks, losses, escapes, limits, windows, active);
      if (losses == 0) sb.fail("no lock was lost");
      if (escapes == 0) sb.fail("no half-UI escape");
      if (limits < 4) sb.fail($sformatf("F reached its limit %0d times, expected one at each MAX_STEP", limits));
    endtask

    // CHECKS AGAINST THE SPECIFICATION
    // These expectations come from the register map, not from the model, so
    // that a reading shared by the model and the design is still caught.
    task expect_read(int addr, int unsigned mask, int unsigned expected, string what);
      int unsigned data;
      env.read(addr, data);
      if ((data & mask) != expected) begin
        sb.fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data, expected,
                          mask));
      end
    endtask

    task expect_write(int addr, int unsigned data, int strb, bit refused, string what);
      int unsigned rdata;
      bit err;
      env.bus.transfer(1'b1, addr, data, strb, rdata, err);
      if (err != refused) begin
        sb.fail($sformatf("%s: write 0x%08h strobes %b to 0x%03h was %s", what, data, strb, addr,
                          err ? "refused" : "accepted"));
      end
    endtask

    // Steps between the target and the code, from a read of PHASE with the
    // applied offset settled
    task pending_steps(int offset, output int pending);
      int unsigned data;
      env.read(REG_PHASE, data);
      pending = wrap7(int'((data >> 17) & 'h7F) + offset - int'((data >> 24) & 'h7F));
    endtask

    task settle_lock(string what, real ppm, real phase);
      set_offset(phase, ppm);
      expect_lock(what, (1 << 18) / prm.p);
      env.cycles(400);
    endtask

    // RESET SETTINGS
    // Nothing is written before the loop acquires: the reset values must be
    // the product settings, and they must lock and track at +-200 ppm.
    task reset_settings();
      real offsets[2] = '{200.0, -200.0};
      int run_cycles;
      run_cycles = cycles_arg > 0 ? cycles_arg : (1 << 16) / prm.p;
      words.gap_percent = 2;
      expect_read(REG_ID, '1, 'h544D_4303, "reset settings");
      expect_read(REG_PARAM, '1, prm.p | prm.sps << 8 | prm.adc_w << 10 | prm.build << 14 | prm.kp_limit() << 16,
                  "reset settings");
      expect_read(REG_CTRL, '1, CTRL_RESET, "reset settings");
      expect_read(REG_GAIN, '1, GAIN_RESET, "reset settings");
      expect_read(REG_SLEW, '1, 4, "reset settings");
      expect_read(REG_PHASE_OFFSET, '1, 0, "reset settings");
      expect_read(REG_OVERRIDE_CODE, '1, 0, "reset settings");
      expect_read(REG_CODE_INIT, '1, 0, "reset settings");
      expect_read(REG_LOCK_CFG, '1, LOCK_CFG_RESET, "reset settings");
      expect_read(REG_ACQ_CFG, '1, 16, "reset settings");
      expect_read(REG_IRQ_ENABLE, '1, 0, "reset settings");
      expect_read(REG_STATUS, STATUS_PAM4 | STATUS_OFFSET_MOVING, STATUS_PAM4, "reset settings");
      foreach (offsets[i]) begin
        loop_reset(2);
        set_offset(0.3 - 0.6 * i, offsets[i]);
        expect_lock($sformatf("reset settings at %.0f ppm", offsets[i]), (1 << 18) / prm.p);
        env.cycles(300);
        expect_centred($sformatf("reset settings at %.0f ppm", offsets[i]), 0.15);
        watch(1'b1);
        env.cycles(run_cycles);
        $display("reset settings at %.0f ppm: worst offset %.3f UI over %0d cycles", offsets[i], worst_offset,
                 run_cycles);
        if (env.vif.lock !== 1'b1) loop_figure($sformatf("reset settings at %.0f ppm: lock lost", offsets[i]));
        watch(1'b0);
      end
    endtask

    // OVERRIDE RELEASE
    // While the override is set PH follows the override code, so at the
    // release the target is the code and nothing is pending. At 0 ppm an
    // override at the current code holds the sampling instant, so no release
    // may slip. At +200 ppm the far end drifts while the code is held, past
    // half a UI in the longer overrides, so a release that took up the drift
    // would jump the code the short way round. There only the pending steps
    // are checked, because the drift itself is the host's.
    task override_release();
      int lengths[5] = '{4, 20, 40, 80, 160};
      real ppms[2] = '{0.0, 200.0};
      int unsigned data;
      int pending;
      words.gap_percent = 3;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      foreach (ppms[p]) begin
        loop_reset(2);
        settle_lock($sformatf("override release at %.0f ppm", ppms[p]), ppms[p], -0.2);
        foreach (lengths[i]) begin
          watch(ppms[p] == 0.0);
          env.read(REG_PHASE, data);
          env.write_ok(REG_OVERRIDE_CODE, (data >> 24) & 'h7F);
          env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE);
          env.cycles(lengths[i]);
          expect_read(REG_STATUS, 'h0C, 'h0C, "override release");
          pending_steps(0, pending);
          if (pending != 0) begin
            sb.fail($sformatf("override of %0d cycles: %0d steps pending while held", lengths[i], pending));
          end
          env.write_ok(REG_CTRL, CTRL_RESET);
          pending_steps(0, pending);
          $display("override release at %.0f ppm after %0d cycles: %0d steps pending after the release, offset %.3f UI",
                   ppms[p], lengths[i], pending, eye_offset());
          if (pending > 7 || pending < -7) begin
            sb.fail($sformatf("override of %0d cycles: %0d steps pending after the release", lengths[i], pending));
          end
          expect_lock($sformatf("override release after %0d cycles", lengths[i]), (1 << 18) / prm.p);
          env.cycles(600);
          watch(1'b0);
        end
      end

      // a far override code, then presetn alone as the release
      env.write_ok(REG_PHASE_OFFSET, 20);
      env.write_ok(REG_OVERRIDE_CODE, 32'(rng.range(0, 127)));
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE);
      env.cycles(100);
      env.vif.presetn = 1'b0;
      env.cycles(1);
      env.vif.presetn = 1'b1;
      expect_read(REG_CTRL, '1, CTRL_RESET, "override release by presetn");
      env.cycles(60);
      pending_steps(0, pending);
      if (pending > 7 || pending < -7) sb.fail($sformatf("%0d steps pending after presetn released the override", pending));
      expect_lock("override release by presetn", (1 << 18) / prm.p);
      env.cycles(300);
      read_all();
    endtask

    // OVERRIDE WITH DRIFT
    // At +120 ppm an override at the current code holds the sampling instant
    // while the far end drifts 0.012 UI a cycle. Each override lasts from the
    // read of PHASE until that drift reaches its share of a UI. Every share is
    // below half a UI, so the loop must return to the same eye centre.
    task override_drift();
      real drifts[6] = '{0.1, 0.2, 0.3, 0.35, 0.4, 0.45};
      int unsigned data;
      bit err;
      longint start_cycle;
      real start_offset;
      longint slips_before;
      words.gap_percent = 3;
      foreach (drifts[i]) begin
        loop_reset(2);
        settle_lock($sformatf("override drift %.2f UI", drifts[i]), 120.0, 0.0);
        env.cycles(600);
        watch(1'b1);
        slips_before = slips;
        start_offset = eye_offset();
        env.bus.transfer(1'b0, REG_PHASE, 0, 0, data, err, 0);
        start_cycle = sb.cycle;
        env.bus.transfer(1'b1, REG_OVERRIDE_CODE, (data >> 24) & 'h7F, 'hF, data, err, 0);
        env.bus.transfer(1'b1, REG_CTRL, CTRL_RESET | CTRL_OVERRIDE, 'hF, data, err, 0);
        while (real'(sb.cycle - start_cycle + 2) * 120.0e-6 * prm.p < drifts[i]) env.cycles(1);
        env.bus.transfer(1'b1, REG_CTRL, CTRL_RESET, 'hF, data, err, 0);
        env.cycles(2000);
        $display("override drift %.2f UI: from %.3f UI, worst offset %.3f UI, %0d slips, %.3f UI 2000 cycles after",
                 drifts[i], start_offset, worst_offset, slips - slips_before, eye_offset());
        watch(1'b0);
      end
    endtask

    // PHASE_OFFSET CHANGES
    // While the loop runs, each step of the applied offset is taken out of PH,
    // so no change of PHASE_OFFSET, however large, may move the sampling
    // instant or slip a symbol. While held, the offset moves the sampling
    // instant.
    task offset_change();
      int offsets[8] = '{10, 74, 74, 10, 127, 63, 0, 64};
      real ppms[3] = '{0.0, 200.0, -200.0};
      int unsigned status;
      bit moving_seen;
      words.gap_percent = 3;
      foreach (ppms[p]) begin
        loop_reset(2);
        settle_lock($sformatf("offset change at %.0f ppm", ppms[p]), ppms[p], 0.2);
        // short los pulses at 0 ppm, whose held cycles pass offset steps to the target
        words.los_permille = ppms[p] == 0.0 ? 20 : 0;
        words.los_max = 4;
        watch(1'b1);
        foreach (offsets[i]) begin
          env.write_ok(REG_PHASE_OFFSET, offsets[i]);
          env.read(REG_STATUS, status);
          moving_seen = (status & STATUS_OFFSET_MOVING) != 0;
          env.cycles(150);
          expect_read(REG_STATUS, STATUS_OFFSET_MOVING, 0, "offset change settled");
          if (!moving_seen && i > 0 && offsets[i] != offsets[i-1] && wrap7(offsets[i] - offsets[i-1]) != 1
              && wrap7(offsets[i] - offsets[i-1]) != -1) begin
            sb.fail($sformatf("no offset movement seen after PHASE_OFFSET %0d", offsets[i]));
          end
          if (env.vif.lock !== 1'b1) loop_figure($sformatf("offset change to %0d at %.0f ppm: lock lost", offsets[i], ppms[p]));
        end
        words.los_permille = 0;
        $display("offset change at %.0f ppm: worst offset %.3f UI, %0d slips", ppms[p], worst_offset, slips);
        if (worst_offset > 0.2) loop_figure($sformatf("offset changes in lock moved the sampling %.3f UI", worst_offset));
        watch(1'b0);
      end

      // held: the offset moves the sampling instant by its steps
      env.write_ok(REG_PHASE_OFFSET, 0);
      loop_reset(2);
      settle_lock("offset change before the freeze", 0.0, 0.1);
      env.cycles(2000);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
      begin
        real start_tau;
        start_tau = words.tau_now;
        env.write_ok(REG_PHASE_OFFSET, 16);
        env.cycles(80);
        $display("offset change while frozen: sampling moved %.4f UI for 16 steps", words.tau_now - start_tau);
        if (words.tau_now - start_tau > -0.1 || words.tau_now - start_tau < -0.16) begin
          sb.fail($sformatf("16 steps of PHASE_OFFSET while frozen moved the sampling %.4f UI, expected -0.125",
                            words.tau_now - start_tau));
        end
      end
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(300);

      // changes during rst_n and under an override
      env.vif.rst_n = 1'b0;
      env.write_ok(REG_PHASE_OFFSET, 90);
      env.vif.rst_n = 1'b1;
      env.cycles(20);
      env.write_ok(REG_OVERRIDE_CODE, 30);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_OVERRIDE);
      env.write_ok(REG_PHASE_OFFSET, 5);
      env.cycles(200);
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(400);
      read_all();
    endtask

    // MAX_STEP LOWERED
    // F at +-200 ppm and P = 100 is about 2.56 steps a cycle. A MAX_STEP
    // below it clips F and must set the frequency-limit interrupt.
    task slew_lowered();
      real ppms[2] = '{200.0, -200.0};
      int lower[2] = '{2, 1};
      int unsigned data;
      words.gap_percent = 2;
      env.write_ok(REG_IRQ_ENABLE, IRQ_F_LIMIT);
      foreach (ppms[i]) begin
        loop_reset(2);
        settle_lock($sformatf("slew lowered at %.0f ppm", ppms[i]), ppms[i], 0.1);
        env.write(REG_IRQ_STATUS, 'hF);
        expect_read(REG_IRQ_STATUS, IRQ_F_LIMIT, 0, "slew lowered, before");
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);

        // above the frequency in use: no event
        env.write_ok(REG_SLEW, 3);
        env.cycles(50);
        expect_read(REG_IRQ_STATUS, IRQ_F_LIMIT, 0, "MAX_STEP 3 above the frequency");
        if (env.vif.irq !== 1'b0) sb.fail("irq with MAX_STEP above the frequency");

        // below it: F clipped and the interrupt set
        env.write_ok(REG_SLEW, lower[i]);
        env.cycles(4);
        expect_read(REG_IRQ_STATUS, IRQ_F_LIMIT, IRQ_F_LIMIT, $sformatf("MAX_STEP %0d below the frequency", lower[i]));
        expect_read(REG_STATUS, STATUS_F_LIMIT, STATUS_F_LIMIT, "F at its limit");
        if (env.vif.irq !== 1'b1) sb.fail($sformatf("no irq after MAX_STEP %0d", lower[i]));
        env.read(REG_FREQ, data);
        if (data != (ppms[i] > 0 ? lower[i] * (1 << 25) - 1 : -(lower[i] * (1 << 25) - 1))) begin
          sb.fail($sformatf("FREQ 0x%08h after MAX_STEP %0d, expected the limit", data, lower[i]));
        end

        // frozen at the limit no event follows the clear, and released the
        // loop may take F off the limit and back
        env.write(REG_IRQ_STATUS, IRQ_F_LIMIT);
        env.cycles(30);
        expect_read(REG_IRQ_STATUS, IRQ_F_LIMIT, 0, "F held at its limit");
        env.write_ok(REG_CTRL, CTRL_RESET);
        env.cycles(300);
        env.read(REG_IRQ_STATUS, data);
        $display("slew lowered at %.0f ppm: IRQ_STATUS 0x%0h 300 cycles after the release at MAX_STEP %0d", ppms[i],
                 data, lower[i]);

        // back to 4, where the loop pulls F in again
        env.write_ok(REG_SLEW, 4);
        env.write(REG_IRQ_STATUS, 'hF);
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
        expect_lock($sformatf("slew restored at %.0f ppm", ppms[i]), (1 << 18) / prm.p);
        env.cycles(200);
        read_all();
      end
    endtask

    // KP LIMIT
    // KP and KP_ACQ above KP_LIMIT are refused, by any strobes, and the loop
    // runs at KP_LIMIT, where the phase term is largest, in both states.
    task kp_limit();
      int limit;
      int largest_z, largest_pt;
      limit = prm.kp_limit();
      expect_read(REG_PARAM, 'hF_0000, limit << 16, "KP_LIMIT");
      for (int kp = 0; kp <= 15; kp++) begin
        expect_write(REG_GAIN, GAIN_RESET & ~32'hF | kp, 'hF, kp > limit, $sformatf("KP %0d", kp));
        expect_write(REG_GAIN, GAIN_RESET & ~32'hF00 | kp << 8, 'hF, kp > limit, $sformatf("KP_ACQ %0d", kp));
      end
      env.write_ok(REG_GAIN, GAIN_RESET);
      if (limit < 15) begin
        expect_write(REG_GAIN, 32'hF, 'h1, 1'b1, "KP 15 by strobe");
        expect_write(REG_GAIN, 32'hF00, 'h2, 1'b1, "KP_ACQ 15 by strobe");
        expect_write(REG_GAIN, 32'hFFFF_FFFF, 'h0, 1'b0, "no strobes");
      end
      expect_read(REG_GAIN, '1, GAIN_RESET, "GAIN after the refusals");

      // the loop at KP_LIMIT, acquisition then tracking, with large errors
      words.gap_percent = 3;
      signal.tau0 = 0.45;
      signal.ppm = 200;
      env.write_ok(REG_GAIN, GAIN_RESET & ~32'hF0F | limit | limit << 8);
      loop_reset(2);
      env.cycles(3000);
      env.write_ok(REG_GAIN, GAIN_RESET & ~32'hF | limit);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
      env.cycles(3000);
      read_all();
      env.write_ok(REG_GAIN, GAIN_RESET);

      // decided words of the largest |Z| in TRACK at KP_LIMIT, each sign,
      // from a new acquisition at 0 ppm because F may sit at its limit here
      for (int sign = -1; sign <= 1; sign += 2) begin
        loop_reset(2);
        set_offset(0.1, 0.0);
        expect_lock("before the full-scale words", (1 << 18) / prm.p);
        env.cycles(100);
        env.write_ok(REG_GAIN, GAIN_RESET & ~32'hF | limit);
        env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
        words.full_scale = sign;
        largest_z = 0;
        largest_pt = 0;
        repeat (40) begin
          int z, e, pt, it, ft;
          env.cycles(1);
          tme_cdr_model_terms(env.model, z, e, pt, it, ft);
          if (z * sign > largest_z) largest_z = z * sign;
          if (pt * sign > largest_pt) largest_pt = pt * sign;
        end
        words.full_scale = 0;
        $display("full-scale words of sign %0d at KP %0d: |Z| up to %0d of %0d, |PT| up to %0d of 2^23", sign, limit,
                 largest_z, 3 * prm.p * (1 << prm.adc_w), largest_pt);
        if (largest_z < 3 * prm.p * (1 << prm.adc_w) * 9 / 10) sb.fail("the full-scale words did not reach 90% of the largest |Z|");
        env.write_ok(REG_CTRL, CTRL_RESET);
        env.write_ok(REG_GAIN, GAIN_RESET);
        env.cycles(300);
      end
      read_all();
    endtask

    // WINDOW_ERROR and STATUS read over a number of cycles, so that a window
    // that ends at another word shows in the comparison
    task poll_window_error(int count);
      int unsigned data;
      longint stop_cycle;
      stop_cycle = sb.cycle + count;
      while (sb.cycle < stop_cycle) begin
        env.read(REG_WINDOW_ERROR, data);
        env.read(REG_STATUS, data);
        env.cycles(rng.range(0, 20));
      end
    endtask

    // MODULATION UNDER TRAFFIC
    // The far end changes its modulation while the loop tracks, with no
    // freeze and no write of CTRL. The host writes the LOCK_CFG of the new
    // modulation first, as the bring-up asks. Lock must hold with no slip,
    // and STATUS must show the modulation of the decided words.
    task modulation();
      bit to_pam4;
      int unsigned status;
      words.gap_percent = 4;
      words.decided_drop_percent = 3;
      words.decision_error_permille = 3;
      signal.ppm = 100;
      signal.tau0 = 0.25;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      expect_lock("modulation", (1 << 18) / prm.p);
      env.cycles(400);
      watch(1'b1);
      for (int i = 0; i < 8; i++) begin
        to_pam4 = i % 2 == 1;
        if (i == 4) env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
        env.write_ok(REG_LOCK_CFG, to_pam4 ? LOCK_CFG_RESET : LOCK_CFG_NRZ);
        env.cycles(rng.range(0, 300));
        signal.pam4 = to_pam4;
        env.cycles(words.decided_delay + 8);
        expect_read(REG_STATUS, STATUS_PAM4, to_pam4 ? STATUS_PAM4 : 0, "modulation followed");
        poll_window_error(rng.range(600, 1200));
        if (env.vif.lock !== 1'b1) loop_figure($sformatf("modulation change %0d to %s: lock lost", i,
                                                         to_pam4 ? "PAM4" : "NRZ"));
        expect_centred($sformatf("modulation change %0d", i), 0.2);
      end
      $display("modulation: 8 changes, worst offset %.3f UI, %0d slips", worst_offset, slips);
      watch(1'b0);

      // change words against restarts and freezes a few cycles apart, for
      // the comparison with the model
      for (int i = 0; i < 40; i++) begin
        signal.pam4 = !signal.pam4;
        env.cycles(words.decided_delay + rng.range(0, 8));
        if (rng.chance(60)) env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
        else begin
          env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
          env.cycles(rng.range(0, 6));
          env.write_ok(REG_CTRL, CTRL_RESET);
        end
        poll_window_error(rng.range(0, 60));
      end
      signal.pam4 = 1'b1;
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_RESTART);
      env.cycles(2);
      expect_lock("modulation after the restarts", (1 << 18) / prm.p);

      // a change while frozen, and one across rst_n
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_FREEZE);
      signal.pam4 = 1'b0;
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_NRZ);
      env.cycles(100);
      env.write_ok(REG_CTRL, CTRL_RESET);
      env.cycles(600);
      signal.pam4 = 1'b1;
      env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
      loop_reset(2);
      words.flush();
      expect_lock("modulation after rst_n", (1 << 18) / prm.p);
      env.read(REG_STATUS, status);
      read_all();
      begin
        longint changes, with_restart, held;
        tme_cdr_model_change_words(env.model, changes, with_restart, held);
        $display("modulation: %0d change words, %0d in a restart cycle, %0d in a held cycle", changes, with_restart,
                 held);
      end
    endtask

    // RANDOM WRITES
    // Every setting that moves the code, also in the forms that can slip,
    // the modulation of the far end, los, gaps, both resets and frequency
    // steps of up to 400 ppm in random order, for the comparison with the
    // model alone.
    task random_writes();
      int unsigned data;
      int rounds;
      rounds = cycles_arg > 0 ? cycles_arg : 1500;
      words.gap_percent = 5;
      words.decided_drop_percent = 3;
      words.decision_error_permille = 5;
      words.los_permille = 3;
      words.los_max = 6;
      env.write_ok(REG_IRQ_ENABLE, 'hF);
      for (int i = 0; i < rounds; i++) begin
        case (rng.range(0, 15))
          0: env.write(REG_CTRL, CTRL_ENABLE | CTRL_FD_EN * rng.range(0, 1) | CTRL_FREEZE * int'(rng.chance(20))
                                 | CTRL_OVERRIDE * int'(rng.chance(20)) | CTRL_SRC * int'(rng.chance(30))
                                 | CTRL_RESERVED * rng.range(0, 1) | CTRL_RESTART * int'(rng.chance(15)),
                       rng.chance(85) ? 'hF : rng.range(0, 15));
          1: env.write(REG_PHASE_OFFSET, rng.next(), rng.chance(90) ? 'hF : rng.range(0, 15));
          2: env.write(REG_OVERRIDE_CODE, rng.next());
          3: env.write(REG_SLEW, rng.chance(90) ? rng.range(1, 4) : rng.range(0, 7));
          4: env.write(REG_GAIN, rng.chance(80) ? GAIN_RESET & ~32'hF0F | rng.range(6, prm.kp_limit())
                                                  | rng.range(8, prm.kp_limit()) << 8 : illegal_value(REG_GAIN));
          5: env.write(REG_LOCK_CFG, rng.chance(70) ? (signal.pam4 ? LOCK_CFG_RESET : LOCK_CFG_NRZ)
                                                     : legal_value(REG_LOCK_CFG));
          6: env.write(REG_CODE_INIT, rng.next());
          7: env.write(REG_IRQ_STATUS, rng.next());
          8: signal.pam4 = !signal.pam4;
          9: set_offset(eye_offset(), real'(rng.range(-200, 200)));
          10: begin
            if (rng.chance(50)) reset_with_access(1'b1, rng.range(1, 3));
            else if (rng.chance(50)) reset_with_access(1'b0, rng.range(1, 3));
            else presetn_in_transfer(rng.range(1, 3));
            env.write_ok(REG_IRQ_ENABLE, 'hF);
          end
          11: begin
            words.pause = 1'b1;
            env.cycles(rng.range(1, 80));
            words.pause = 1'b0;
          end
          default: env.read(REGISTERS[rng.range(0, REG_COUNT - 1)], data);
        endcase
        env.cycles(rng.range(0, 40));
      end
      read_all();
    endtask

    // RANDOM MIX
    // Writes that move the code, in the forms the operating rules allow,
    // mixed with modulation changes, frequency steps of up to 5 ppm, los,
    // gaps and both resets. The slip monitor runs from the first lock to the
    // end. Only an rst_n, after which the loop starts again from CODE_INIT,
    // stops it until the next lock.

    // The run's settings, written again after every reset
    task stress_settings();
      env.write_ok(REG_GAIN, stress_gain);
      env.write_ok(REG_SLEW, 4);
      env.write_ok(REG_LOCK_CFG, signal.pam4 ? LOCK_CFG_RESET : LOCK_CFG_NRZ);
      env.write_ok(REG_ACQ_CFG, 16);
      env.write_ok(REG_CTRL, stress_ctrl);
      env.write_ok(REG_IRQ_ENABLE, 'hF);
    endtask

    // A frequency step with the sampling phase kept
    function void step_frequency(real ppm);
      signal.tau0 += real'(words.cycle * prm.p) * (signal.ppm - ppm) * 1.0e-6;
      signal.ppm = ppm;
    endfunction

    task stress_relock(string what);
      expect_lock(what, (1 << 18) / prm.p);
      env.cycles(300);
      watch(1'b1);
    endtask

    // A hold starts only in lock, some time after the last one ended, and
    // once the applied offset has settled, because offset steps taken while
    // held move the sampling instant.
    task hold_allowed(output bit allowed);
      int unsigned status;
      bit err;
      allowed = 1'b0;
      if (sb.cycle < stress_hold_end + 300) return;
      repeat (40) begin
        env.bus.transfer(1'b0, REG_STATUS, 0, 0, status, err, 0);
        if (!status[0]) return;
        if ((status & STATUS_OFFSET_MOVING) == 0) begin
          allowed = 1'b1;
          return;
        end
        env.cycles(4);
      end
    endtask

    // Override at the current code. The sampling instant stays with the code
    // while the far end drifts, so the time from the read of PHASE to the
    // release is kept within a quarter UI of drift.
    task stress_override();
      int unsigned data;
      bit err;
      real drift;
      int hold;
      drift = (signal.ppm < 0 ? -signal.ppm : signal.ppm) * 1.0e-6 * prm.p;
      hold = drift > 0.0 ? int'($floor(0.25 / drift)) - 10 : 200;
      if (hold < 0) hold = 0;
      if (hold > 200) hold = 200;
      env.bus.transfer(1'b0, REG_PHASE, 0, 0, data, err, 0);
      env.bus.transfer(1'b1, REG_OVERRIDE_CODE, (data >> 24) & 'h7F, 'hF, data, err, 0);
      env.bus.transfer(1'b1, REG_CTRL, stress_ctrl | CTRL_OVERRIDE, 'hF, data, err, 0);
      env.cycles(rng.range(0, hold));
      env.bus.transfer(1'b1, REG_CTRL, stress_ctrl, 'hF, data, err, 0);
    endtask

    task stress();
      int unsigned data;
      int rounds;
      bit allowed;
      longint locks, losses, escapes, limits, windows, active;
      longint relocks;
      rounds = cycles_arg > 0 ? cycles_arg : 1500;

      // product settings of this P: the gains from +gain, and the frequency
      // aid off below P = 64
      if (!$value$plusargs("gain=%h", stress_gain)) stress_gain = GAIN_RESET;
      stress_ctrl = prm.p < 64 ? CTRL_ENABLE : CTRL_RESET;
      stress_min_step = int'($floor(200.0e-6 * 128.0 * prm.p)) + 1;
      words.gap_percent = 5;
      words.decided_drop_percent = 3;
      words.decision_error_permille = 5;
      words.los_permille = 3;
      words.los_max = 6;
      stress_settings();
      loop_reset(2);
      set_offset(rng.uniform() - 0.5, real'(rng.range(-200, 200)));
      stress_relock("stress");

      for (int i = 0; i < rounds; i++) begin
        case (rng.range(0, 17))
          // source and restart, with any strobes
          0: begin
            stress_ctrl = stress_ctrl & ~CTRL_SRC | CTRL_SRC * int'(rng.chance(40));
            env.write(REG_CTRL, stress_ctrl | CTRL_RESERVED * rng.range(0, 1) | CTRL_RESTART * int'(rng.chance(30)),
                      rng.chance(85) ? 'hF : rng.range(0, 15));
            env.read(REG_CTRL, data);
            stress_ctrl = data & ~CTRL_RESERVED;
          end
          1, 2: env.write(REG_PHASE_OFFSET, rng.next(), rng.chance(90) ? 'hF : rng.range(0, 15));
          3: begin
            hold_allowed(allowed);
            if (allowed) begin
              env.write_ok(REG_CTRL, rng.chance(70) ? stress_ctrl | CTRL_FREEZE : stress_ctrl & ~CTRL_ENABLE);
              env.cycles(rng.range(0, 64));
              env.write_ok(REG_CTRL, stress_ctrl);
              stress_hold_end = sb.cycle;
            end
          end
          4: begin
            hold_allowed(allowed);
            if (allowed) begin
              stress_override();
              stress_hold_end = sb.cycle;
            end
          end
          5: env.write(REG_OVERRIDE_CODE, rng.next());
          6: env.write(REG_SLEW, rng.chance(85) ? rng.range(stress_min_step, 4) : illegal_value(REG_SLEW),
                       rng.chance(90) ? 'hF : rng.range(0, 15));
          7: env.write(REG_GAIN, rng.chance(70) ? stress_gain : illegal_value(REG_GAIN));
          8: env.write(REG_LOCK_CFG, rng.chance(70) ? (signal.pam4 ? LOCK_CFG_RESET : LOCK_CFG_NRZ)
                                                     : illegal_value(REG_LOCK_CFG));
          9: env.write(REG_CODE_INIT, rng.next());
          10: env.write(REG_IRQ_STATUS, rng.next());

          // far end: modulation after its LOCK_CFG, and frequency steps
          11: begin
            if (signal.pam4) begin
              env.write_ok(REG_LOCK_CFG, LOCK_CFG_NRZ);
              env.cycles(rng.range(0, 300));
              signal.pam4 = 1'b0;
            end else begin
              signal.pam4 = 1'b1;
              env.cycles(words.decided_delay + rng.range(8, 300));
              env.write_ok(REG_LOCK_CFG, LOCK_CFG_RESET);
            end
          end
          12: begin
            real ppm;
            ppm = signal.ppm + real'(rng.range(-5, 5));
            if (ppm > 200.0) ppm = 200.0;
            if (ppm < -200.0) ppm = -200.0;
            step_frequency(ppm);
          end

          // resets
          13: begin
            if (worst_offset > stress_worst) stress_worst = worst_offset;
            watch(1'b0);
            reset_with_access(1'b1, rng.range(1, 3));
            stress_settings();
            relocks++;
            stress_relock("stress after rst_n");
          end
          14: begin
            if (rng.chance(50)) reset_with_access(1'b0, rng.range(1, 3));
            else presetn_in_transfer(rng.range(1, 3));
            stress_ctrl = prm.p < 64 ? CTRL_ENABLE : CTRL_RESET;
            stress_settings();
          end
          15: begin
            words.pause = 1'b1;
            env.cycles(rng.range(1, 80));
            words.pause = 1'b0;
          end
          default: env.read(REGISTERS[rng.range(0, REG_COUNT - 1)], data);
        endcase
        env.cycles(rng.range(0, 40));
      end
      if (worst_offset > stress_worst) stress_worst = worst_offset;
      watch(1'b0);
      read_all();
      env.events(locks, losses, escapes, limits, windows, active);
      $display("stress: %0d rounds at %.0f ppm at the end, worst offset %.3f UI, %0d slips, %0d relocks after rst_n, %0d lock losses, %0d escapes",
               rounds, signal.ppm, stress_worst, slips, relocks, losses, escapes);
    endtask

    // P = 8 and P = 16 with two samples per symbol
    task small_word();
      signal.ppm = 200;
      signal.tau0 = 0.4;
      words.gap_percent = 10;
      words.gap_max = 4;
      words.decided_drop_percent = 5;
      words.decision_error_permille = 10;
      words.los_permille = 2;
      fast_acquisition();
      expect_lock("small word", 20000);
      watch(1'b1);
      fork
        env.cycles(4000);
        traffic(40, 1'b1);
      join
      expect_centred("small word", 0.2);
      env.write_ok(REG_CTRL, CTRL_RESET | CTRL_SRC);
      env.cycles(4000);
      expect_centred("small word decided", 0.2);
      reset_with_access(1'b1, 2);
      watch(1'b0);
      expect_lock("small word after reset", 20000);
      env.cycles(500);
    endtask
  endclass

endpackage
