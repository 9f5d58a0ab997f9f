package tme_tb_tests_pkg;

  import tme_tb_regs_pkg::*;
  import tme_tb_pkg::*;

  import "DPI-C" function longint tme_model_level_windows();
  import "DPI-C" function real tme_model_wiener_ber(input longint skip, output real thresholds[3],
                                                    output longint bit_errors, output longint bits);

  class tme_tests;
    tme_env env;
    tme_tb_params prm;
    tme_rng rng;
    tme_scoreboard sb;

    string name;
    string record;
    longint words;
    bit traffic_done;

    function new(tme_env env);
      int gap;
      this.env = env;
      prm = env.prm;
      rng = env.rng;
      sb = env.sb;
      if (!$value$plusargs("test=%s", name)) name = "smoke";
      if (!$value$plusargs("record=%s", record)) record = "";
      if (!$value$plusargs("words=%d", words)) words = 0;
      if ($value$plusargs("gap=%d", gap)) env.words.gap_percent = gap;
      void'($value$plusargs("watchdog=%d", sb.watchdog_limit));
      void'($value$plusargs("max_mismatch=%d", sb.max_errors));
    endfunction

    task run();
      $display("%s: P %0d NTAPS %0d ADC_W %0d COEF_W %0d SPS %0d MAX_POS %0d seed %0d gap %0d%%",
               name, prm.p, prm.ntaps, prm.adc_w, prm.coef_w, prm.sps, prm.max_pos, env.seed,
               env.words.gap_percent);
      env.start();
      case (name)
        "smoke": smoke();
        "play_pam4": play(1'b1);
        "play_nrz": play(1'b0);
        "converge": converge();
        "algorithm": algorithm();
        "reconfig": reconfig();
        "commit_cases": commit_cases();
        "reset_datapath": reset_datapath();
        "reset_register": reset_register();
        "reset_both": reset_both();
        "irq_power_up": irq_power_up();
        "zero_input": zero_input();
        "full_scale": full_scale();
        "forced_error": forced_error();
        "step_change": step_change();
        "atc_flat": atc_flat();
        "atc_asym": atc_asym();
        "atc_label_switch": atc_label_switch();
        "atc_empty": atc_empty();
        "atc_flat_labelled": atc_flat_labelled();
        "atc_track": atc_track();
        "atc_approach": atc_approach();
        "atc_edge": atc_edge();
        "snap_reset": snap_reset();
        "atc_nrz": atc_nrz();
        "atc_commit": atc_commit();
        "atc_freeze": atc_freeze();
        "regs_reset": regs_reset();
        "regs_access": regs_access();
        "regs_pending": regs_pending();
        "train_lock": train_lock();
        "train_burst": train_burst();
        "train_relock": train_relock();
        "train_dd_now": train_dd_now();
        "train_nrz": train_nrz();
        "train_restart": train_restart();
        "train_restart_errors": train_restart_errors();
        "train_dd_now_restart": train_dd_now_restart();
        "train_counter_loads": train_counter_loads();
        "train_regs": train_regs();
        "converge_train": converge_train();
        "converge_optimum": converge_optimum();
        "search_last_point": search_last_point();
        "search_none": search_none();
        "search_short_hold": search_short_hold();
        "search_relock": search_relock();
        "search_commit": search_commit();
        "search_reset_datapath": search_reset_datapath();
        "search_reset_register": search_reset_register();
        "search_thresholds": search_thresholds();
        "search_regs": search_regs();
        "search_hold_limit": search_hold_limit();
        "search_clamp": search_clamp();
        "search_post_cursor": search_post_cursor();
        "gear_halving": gear_halving();
        "gear_train": gear_train();
        "gear_commit": gear_commit();
        "gear_los": gear_los();
        "gear_reset": gear_reset();
        "gear_illegal": gear_illegal();
        "monitor_snr": monitor_snr();
        "monitor_counters": monitor_counters();
        "monitor_counter_merge": monitor_counter_merge();
        "monitor_prbs_counters": monitor_prbs_counters();
        "monitor_hist_hold": monitor_hist_hold();
        "monitor_hist_atc": monitor_hist_atc();
        "reconfig_mix": reconfig_mix();
        "reset_monitors_datapath": reset_monitors_datapath();
        "reset_monitors_register": reset_monitors_register();
        "reset_monitors_both": reset_monitors_both();
        "mlse_accept": mlse_accept();
        "mlse_play": mlse_play();
        "mlse_table": mlse_table();
        "mlse_commit": mlse_commit();
        "mlse_vs_dfe": mlse_vs_dfe();
        "obs_ports": obs_ports();
        "level_monitor": level_monitor();
        "precond_edges": precond_edges();
        "precond_restart": precond_restart();
        default: $fatal(1, "unknown test %s", name);
      endcase
      env.finish(name);
    endtask

    // SHARED STEPS
    function longint words_or(longint fallback);
      return (words > 0) ? words : fallback;
    endfunction

    function void use_source(string fallback);
      if (record != "") env.words.source.use_record(record);
      else env.words.source.use_pattern(fallback);
    endfunction

    function longint record_words();
      return (env.words.source.record_symbols + prm.p - 1) / prm.p;
    endfunction

    task play_words(longint count);
      traffic_done = 1'b0;
      env.words.drive_words(count);
      traffic_done = 1'b1;
    endtask

    // Reads harmless registers at random times until the traffic ends.
    task register_traffic();
      int unsigned data;
      int list[] = '{REG_ID, REG_BUILD, REG_STATUS, REG_MODE, REG_STEP, REG_IRQ_STATUS};
      while (!traffic_done) begin
        env.read(list[rng.range(0, list.size() - 1)], data);
        env.cycles(rng.range(0, 20));
      end
    endtask

    // Readback fields are 16 bits wide and hold a sign extension of their own
    // width, so nothing that saturates can show a wrapped value.
    function void check_readback_widths(int unsigned values[$]);
      if (!fits_signed(values[0], 10)) begin
        sb.fail($sformatf("TAP_RB 0x%08h is not a 10-bit signed value", values[0]));
      end
      for (int i = 1; i <= 4; i++) begin
        if (!fits_signed(values[i] & 'hFFFF, prm.y_w) || !fits_signed(values[i] >> 16, prm.y_w)) begin
          sb.fail($sformatf("level or threshold readback 0x%08h exceeds %0d bits", values[i], prm.y_w));
        end
      end
      for (int j = 0; j < prm.ntaps; j++) begin
        if (!fits_signed(values[5 + j], prm.coef_w)) begin
          sb.fail($sformatf("COEF_RB_%0d 0x%08h is not a %0d-bit signed value", j, values[5 + j],
                            prm.coef_w));
        end
      end
      if (prm.mlse) begin
        for (int e = 0; e < 16; e++) begin
          if (!fits_signed(values[5 + prm.ntaps + e], prm.y_w)) begin
            sb.fail($sformatf("TABLE_RB_%0d%0d 0x%08h is not a %0d-bit signed value", e / 4, e % 4,
                              values[5 + prm.ntaps + e], prm.y_w));
          end
        end
      end
    endfunction

    function bit fits_signed(int unsigned value, int width);
      int field;
      if (value[31:16] != 0) return 1'b0;
      field = int'(signed'(value[15:0]));
      return field >= -(1 << (width - 1)) && field < (1 << (width - 1));
    endfunction

    task checkpoint(output int unsigned values[$]);
      env.snapshot(values);
      check_readback_widths(values);
    endtask

    // The commit is written before the traffic starts, so it is taken at the
    // first word and every block belongs to the new epoch.
    task commit_with_traffic(int unsigned bits, longint count);
      env.wait_not_pending();
      env.write_ok(REG_COMMIT, bits | COMMIT_GO);
      fork
        play_words(count);
        env.wait_not_pending();
      join
    endtask

    task model_mse(longint from_symbol, output real mse, output longint count);
      longint symbol_errors;
      env.model_stats(from_symbol, mse, symbol_errors, count);
      $display("%s: model from symbol %0d: MSE %g over %0d symbols, %0d symbol errors", name,
               from_symbol, mse, count, symbol_errors);
    endtask

    // Waits until the model has seen at least the given number of words.
    task wait_words(longint count);
      while (sb.words < count && !traffic_done) env.cycles(1);
    endtask

    // In the MLSE build the model decides a word well before the word's slicer
    // cycle, where STATUS and the counters show it. Waits that long.
    task slicer_catch_up();
      if (prm.mlse) env.cycles(prm.output_lag() + 4 * prm.mlse_wl + 10);
    endtask

    function void print_decisions();
      $display("%s: %0d of %0d decisions differ from the transmitted symbols", name,
               sb.decision_errors, sb.decided);
    endfunction

    // SMOKE
    task smoke();
      use_source("pam4");
      sb.measure_latency = 1'b1;
      sb.count_errors = 1'b1;
      fork
        play_words(words_or(400));
        register_traffic();
      join
      env.drain();
      print_decisions();
      if (sb.latency_max < 0) begin
        sb.fail("no block came out, latency not measured");
      end else begin
        $display("%s: latency %0d to %0d cycles (specified 20, limit 32)", name, sb.latency_min,
                 sb.latency_max);
        if (sb.latency_max > 32) sb.fail($sformatf("latency %0d exceeds 32 cycles", sb.latency_max));
      end
    endtask

    // OBSERVATION PORTS
    // Random gaps in adc_valid (+gap) and an rst_n pulse in the middle of the traffic,
    // first in PAM4 and then in NRZ, with the scoreboard checking every port
    // word against the model and its cycle against the specified latency.
    task obs_traffic(longint count, inout int resets);
      fork
        play_words(count);
        begin
          env.cycles(rng.range(100, 300));
          env.datapath_reset(rng.range(1, 3));
          resets++;
        end
      join
    endtask

    task obs_ports();
      int resets = 0;
      longint lost_early;
      longint lost_decided;
      use_source("pam4");
      env.words.gap_max = 6;
      obs_traffic(words_or(300), resets);
      env.write_ok(REG_MODE, mode_value(0, ALG_LMS, 1, 1, 1, 0));
      env.wait_not_pending();
      env.write_ok(REG_COMMIT, COMMIT_GO);
      obs_traffic(words_or(300), resets);

      // rst_n returned the active modulation to PAM4, so NRZ is committed again
      env.wait_not_pending();
      env.write_ok(REG_COMMIT, COMMIT_GO);
      play_words(words_or(300) / 2);
      env.close_block();
      env.drain();

      lost_early = sb.obs_lost_early;
      lost_decided = sb.obs_lost_decided;
      $display("%s: %0d rst_n pulses under traffic, %0d words lost from the early port and %0d from the decided port",
               name, resets, lost_early, lost_decided);
      $display("%s: early port %0d to %0d cycles after the input word (specified 4)", name,
               sb.early_latency_min, sb.early_latency_max);
      $display("%s: decided port, PAM4 %0d to %0d cycles, NRZ %0d to %0d cycles after the input word", name,
               sb.obs_latency_min[1], sb.obs_latency_max[1], sb.obs_latency_min[0], sb.obs_latency_max[0]);
      if (resets < 2) sb.fail("fewer than two rst_n pulses were applied");
      if (sb.obs_words - sb.obs_nrz_words == 0 || sb.obs_nrz_words == 0) begin
        sb.fail("the decided port was not checked in both modulations");
      end
      if (sb.early_latency_max < 0 || sb.obs_latency_max[0] < 0 || sb.obs_latency_max[1] < 0) begin
        sb.fail("a port latency was not measured");
      end
    endtask

    // A snapshot taken before rst_n must not show through the readback after it.
    task snap_reset();
      int list[$];
      int unsigned data;
      use_source("pam4");
      play_words(words_or(200));
      env.drain();
      env.write_ok(REG_SNAP, 1);
      env.readback_list(list);
      foreach (list[i]) env.read(list[i], data);
      env.read(REG_LEVEL01_RB, data);
      if (data == 0) sb.fail("the snapshot before the reset holds zero levels, the check would be empty");
      env.datapath_reset(4);
      env.read(REG_SNAP, data);
      if (data != 0) sb.fail("SNAP still reads 1 after rst_n");
      env.readback_list(list);
      foreach (list[i]) begin
        env.read(list[i], data);
        if (data != 0) sb.fail($sformatf("0x%03h shows the old snapshot after rst_n", list[i]));
      end
    endtask

    // RECORD PLAYBACK
    task play(bit pam4);
      longint count;
      use_source(pam4 ? "pam4" : "nrz");
      count = (record != "") ? words_or(record_words()) : words_or(600);
      sb.count_errors = 1'b1;
      sb.pam4 = pam4;
      if (!pam4) begin
        env.write_ok(REG_MODE, mode_value(0, ALG_LMS, 1, 1, 1, 0));
        commit_with_traffic(COMMIT_GO, count);
      end else begin
        fork
          play_words(count);
          register_traffic();
        join
      end
      env.drain();
      print_decisions();
    endtask

    // CONVERGENCE
    // The model's MSE over the last quarter of 2^18 symbols against its Wiener MMSE
    // at the same taps and delay, from the reset state (unity centre tap).
    task converge();
      longint total_words;
      longint total;
      longint count;
      real mse_first;
      real mse_last;
      real mmse;
      real coef[31];
      real tap;
      real gap_db;
      int operating_point = 0;
      void'($value$plusargs("operating_point=%d", operating_point));
      use_source("pam4");
      total_words = words_or(((1 << 18) + prm.p - 1) / prm.p);
      total = total_words * prm.p;
      sb.count_errors = 1'b1;
      fork
        play_words(total_words);
        begin
          wait_words(total_words / 4);
          model_mse(0, mse_first, count);
        end
      join
      env.drain();
      model_mse(total * 3 / 4, mse_last, count);
      mmse = env.wiener(coef, tap);
      print_decisions();
      wiener_ber_check(operating_point != 0);
      if (count <= 0 || mmse <= 0.0 || mse_last <= 0.0) begin
        sb.fail($sformatf("model gave no MSE (count %0d, MSE %g, MMSE %g)", count, mse_last, mmse));
        return;
      end
      gap_db = 10.0 * $log10(mse_last / mmse);
      $display("%s: MSE first quarter %g, last quarter %g over %0d symbols, Wiener MMSE %g, gap %.2f dB (limit 1 dB)",
               name, mse_first, mse_last, count, mmse, gap_db);
      if (mse_last >= mse_first) sb.fail("MSE did not fall during the run");
      if (gap_db > 1.0) sb.fail($sformatf("MSE is %.2f dB above the Wiener MMSE, limit 1 dB", gap_db));
    endtask

    // ALGORITHMS
    // +alg and +step select the FFE update. The MSE must fall toward the Wiener
    // value, which an update of the wrong sign would not do.
    task algorithm();
      string alg_name;
      int alg;
      int step = 10;
      longint total;
      longint count;
      real mse_first;
      real mse_last;
      real mmse;
      real coef[31];
      real tap;
      if (!$value$plusargs("alg=%s", alg_name)) alg_name = "lms";
      void'($value$plusargs("step=%d", step));
      case (alg_name)
        "lms": alg = ALG_LMS;
        "lmf": alg = ALG_LMF;
        "sign_sign": alg = ALG_SIGN_SIGN;
        "error_threshold": alg = ALG_ERROR_THRESHOLD;
        default: $fatal(1, "unknown +alg=%s", alg_name);
      endcase
      use_source("pam4");
      total = ((record != "") ? words_or(record_words()) : words_or(600)) * prm.p;
      env.write_ok(REG_MODE, mode_value(1, alg, 1, 1, 1, 0));
      env.write_ok(REG_STEP, step_value(step, 10, 10, 0));
      fork
        commit_with_traffic(COMMIT_GO, total / prm.p);
        begin
          wait_words(total / 4 / prm.p);
          model_mse(0, mse_first, count);
        end
      join
      env.drain();
      model_mse(total * 3 / 4, mse_last, count);
      mmse = env.wiener(coef, tap);
      if (count <= 0 || mmse <= 0.0) begin
        sb.fail($sformatf("model gave no MSE (count %0d, MMSE %g)", count, mmse));
        return;
      end
      $display("%s: %s step %0d, MSE first quarter %g (%.2f dB over MMSE), last quarter %g (%.2f dB), Wiener MMSE %g",
               name, alg_name, step, mse_first, 10.0 * $log10(mse_first / mmse), mse_last,
               10.0 * $log10(mse_last / mmse), mmse);
      if (mse_last >= mse_first) sb.fail("MSE did not fall toward the Wiener value");
    endtask

    // RECONFIGURATION UNDER TRAFFIC
    int nact;
    int cursor;

    task random_settings();
      bit pam4;
      pam4 = rng.chance(70);
      if (rng.chance(60)) begin
        env.write_ok(REG_MODE, mode_value(pam4, rng.range(0, 3), rng.chance(85), rng.chance(85),
                                          rng.chance(85), rng.chance(20)));
      end
      if (rng.chance(50)) begin
        env.write_ok(REG_STEP, step_value(rng.range(6, 18), rng.range(6, 18), rng.range(6, 18),
                                          rng.chance(20) ? rng.range(8, 31) : 0));
      end
      if (rng.chance(50)) begin
        nact = rng.range(5, prm.ntaps);
        cursor = rng.range(0, prm.max_cursor(nact));
        env.write_ok(REG_FFE, ffe_value(nact, cursor));
      end
      if (rng.chance(30)) begin
        int unsigned positions = 0;
        env.write_ok(REG_NPOS, rng.range(1, prm.max_pos));
        for (int i = 0; i < 4; i++) positions |= rng.range(0, prm.p - 1) << (8 * i);
        env.write_ok(rng.chance(50) ? REG_POS0 : REG_POS1, positions);
      end
      if (rng.chance(20)) env.write_ok(REG_ETH, rng.range(0, 1 << (prm.y_w - 2)));
    endtask

    task reconfig();
      int unsigned values[$];
      int unsigned status;
      int in_flight_commits = 0;
      int commits = 0;
      int epoch_errors = 0;
      int unsigned epoch_before;
      use_source("pam4");
      nact = prm.ntaps;
      cursor = (prm.ntaps - 1) / 2;
      fork
        env.words.drive_words(-1);
        begin
          while (sb.words < words_or(1500)) begin
            env.cycles(rng.range(0, 150));
            random_settings();
            env.read(REG_STATUS, epoch_before);
            env.commit(rng.chance(25) ? rng.range(0, 3) << 1 : 0);
            commits++;
            env.read(REG_STATUS, status);
            if (((status >> 4) & 3) != (((epoch_before >> 4) + 1) & 3)) epoch_errors++;

            // a second commit while the first flag is still in flight
            if ((status & STATUS_IN_FLIGHT) != 0 && (commits == 1 || rng.chance(50))) begin
              env.write_ok(REG_COMMIT, COMMIT_GO);
              in_flight_commits++;
              env.wait_not_pending();
              commits++;
            end
            if (rng.chance(40)) checkpoint(values);
          end
          env.words.stop();
        end
      join
      env.drain();
      checkpoint(values);
      $display("%s: %0d commits, %0d of them while a flag was in flight", name, commits,
               in_flight_commits);
      if (commits == 0) sb.fail("no commit was taken");
      if (epoch_errors != 0) sb.fail($sformatf("%0d commits did not advance STATUS epoch by one", epoch_errors));
    endtask

    // Directed commit cases: no traffic, GO while pending, reload bits.
    task commit_cases();
      int unsigned values[$];
      int unsigned data;
      int unsigned status;
      bit err;
      use_source("pam4");
      fork
        env.words.drive_words(-1);
        begin
          env.cycles(200);

          // commit with no traffic waits for the next word
          env.words.paused = 1'b1;
          env.cycles(30);
          env.write_ok(REG_STEP, step_value(12, 11, 9, 0));
          env.write_ok(REG_COMMIT, COMMIT_GO);
          env.cycles(100);
          env.read(REG_STATUS, status);
          if ((status & STATUS_PENDING) == 0) sb.fail("commit was taken without a word");
          env.write_err(REG_COMMIT, COMMIT_GO, 'hF, err);
          if (!err) sb.fail("GO while a commit is pending was accepted");
          env.write_err(REG_MODE, mode_value(0, ALG_LMF, 1, 1, 1, 0), 'hF, err);
          if (!err) sb.fail("shadow write while a commit is pending was accepted");
          env.words.paused = 1'b0;
          env.wait_not_pending();
          env.read(REG_MODE, data);
          if (data != mode_value(1, ALG_LMS, 1, 1, 1, 0)) sb.fail("refused MODE write changed MODE");
          env.cycles(100);

          // Reload with adaptation off brings back the initial values exactly.
          env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 0, 0, 0, 0));
          env.write_ok(REG_TAP_INIT, 'h020);
          env.commit(COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL);
          env.cycles(80);
          checkpoint(values);
          check_reload(values);

          // adaptation back on, reload of the FFE only
          env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 0));
          env.commit();
          env.cycles(300);
          env.commit(COMMIT_RELOAD_FFE);
          env.cycles(10);
          checkpoint(values);
          env.cycles(200);
          env.commit(COMMIT_RELOAD_LVL);
          checkpoint(values);
          env.cycles(100);
          env.words.stop();
        end
      join
    endtask

    function void check_reload(int unsigned values[$]);
      int centre;
      int unsigned expect_coef;
      centre = (prm.ntaps - 1) / 2;
      if (values[0] != 'h020) sb.fail($sformatf("TAP_RB 0x%08h after reload, TAP_INIT 0x020", values[0]));
      if (values[1] != reset_field(REG_LEVEL01) || values[2] != reset_field(REG_LEVEL23)) begin
        sb.fail($sformatf("levels 0x%08h 0x%08h after reload differ from LEVEL01 and LEVEL23",
                          values[1], values[2]));
      end
      if (values[3] != reset_field(REG_THR01) || values[4] != reset_field(REG_THR2)) begin
        sb.fail($sformatf("thresholds 0x%08h 0x%08h after reload differ from THR01 and THR2",
                          values[3], values[4]));
      end
      for (int j = 0; j < prm.ntaps; j++) begin
        expect_coef = (j == centre) ? 1 << (prm.coef_w - 2) : 0;
        if (values[5 + j] != expect_coef) begin
          sb.fail($sformatf("COEF_RB_%0d 0x%08h after reload, COEF_INIT 0x%08h", j, values[5 + j],
                            expect_coef));
        end
      end
    endfunction

    function int unsigned reset_field(int addr);
      bit known;
      return reset_value(addr, prm.p, prm.ntaps, prm.adc_w, prm.coef_w, prm.sps, prm.max_pos, known);
    endfunction

    // RESETS
    // One register access chosen at random, used around resets.
    task some_access(int idle);
      int unsigned data;
      bit err;
      if (monitor_accesses) begin
        monitor_access(idle);
        return;
      end
      case (rng.range(0, 4))
        0: env.bus.transfer(1'b0, REG_STATUS, 0, 0, data, err, idle);
        1: env.bus.transfer(1'b1, REG_SNAP, 1, 'hF, data, err, idle);
        2: env.bus.transfer(1'b0, REG_COEF_RB + 4 * rng.range(0, prm.ntaps - 1), 0, 0, data, err, idle);
        3: env.bus.transfer(1'b1, REG_COMMIT, COMMIT_GO, 'hF, data, err, idle);
        default: env.bus.transfer(1'b0, REG_MODE, 0, 0, data, err, idle);
      endcase
    endtask

    // Asserts the chosen resets for their lengths. A word is driven in the first
    // cycle after the last one ends, and a register access either begins in that
    // cycle or began in the last reset cycle, so that its access phase is that cycle.
    task reset_pulse(bit datapath, bit registers);
      longint start;
      int datapath_length;
      int register_length;
      int last;
      int unsigned data;
      bit err;
      start = sb.cycle;
      datapath_length = datapath ? rng.range(1, 20) : 0;
      register_length = registers ? rng.range(1, 20) : 0;
      last = (datapath_length > register_length) ? datapath_length : register_length;
      env.words.force_cycle = start + (datapath ? datapath_length : last);
      if (datapath) env.adc.rst_n = 1'b0;
      if (registers) env.apb.presetn = 1'b0;

      // datapath windows refuse access during rst_n
      if (datapath && !registers && datapath_length >= 6) begin
        env.bus.transfer(1'b0, REG_TAP_RB, 0, 0, data, err, 0);
        if (!err) sb.fail("TAP_RB read during rst_n completed without PSLVERR");
      end
      while (sb.cycle < start + last - 1) begin
        env.cycles(1);
        release_resets(start, datapath_length, register_length);
      end
      if (rng.chance(50)) begin
        fork
          some_access(0);
          begin
            env.cycles(1);
            release_resets(start, datapath_length, register_length);
          end
        join
      end else begin
        env.cycles(1);
        release_resets(start, datapath_length, register_length);
        some_access(0);
      end
    endtask

    function void release_resets(longint start, int datapath_length, int register_length);
      if (datapath_length > 0 && sb.cycle >= start + datapath_length) env.adc.rst_n = 1'b1;
      if (register_length > 0 && sb.cycle >= start + register_length) env.apb.presetn = 1'b1;
    endfunction

    task reset_test(bit datapath, bit registers);
      int unsigned values[$];
      int resets = 0;
      use_source("pam4");
      fork
        env.words.drive_words(-1);
        begin
          while (sb.words < words_or(2000)) begin
            repeat (rng.range(1, 6)) begin
              case (rng.range(0, 3))
                0: checkpoint(values);
                1: begin
                  env.wait_not_pending();
                  random_settings();
                  env.commit();
                end
                default: some_access(-1);
              endcase
            end
            reset_pulse(datapath, registers);
            resets++;
            env.wait_not_pending();
          end
          env.words.stop();
        end
      join
      env.drain();
      $display("%s: %0d resets under traffic, %0d words and %0d register accesses in the first cycle after one",
               name, resets, sb.words_after_reset, sb.accesses_after_reset);
      if (resets == 0) sb.fail("no reset was applied");
      if (datapath && sb.words_after_reset < resets) sb.fail("a reset was not followed by a word at once");
      if (sb.accesses_after_reset < resets) sb.fail("a reset was not followed by a register access at once");
    endtask

    task reset_datapath();
      reset_test(1'b1, 1'b0);
    endtask

    task reset_register();
      reset_test(1'b0, 1'b1);
    endtask

    task reset_both();
      reset_test(1'b1, 1'b1);
    endtask

    // Run with +reset_cycles=1, so that both resets end after one cycle from
    // the power-up state. Every interrupt is enabled at once, and the scoreboard
    // compares irq in every cycle and each IRQ_STATUS read with the model
    // through a loss of signal and its recovery.
    task irq_power_up();
      int unsigned data;
      int reset_cycles;
      if (!$value$plusargs("reset_cycles=%d", reset_cycles) || reset_cycles != 1) begin
        sb.fail("irq_power_up needs +reset_cycles=1");
        return;
      end
      env.write_ok(REG_IRQ_ENABLE, IRQ_ALL_MONITORS);
      env.read(REG_IRQ_STATUS, data);
      if ((data & (IRQ_LOS_SET | IRQ_LOS_CLEAR)) != 0) begin
        sb.fail($sformatf("IRQ_STATUS 0x%08h shows a los event after the reset", data));
      end

      env.words.source.use_pattern("pam4");
      fork
        play_words(200);
        register_traffic();
      join
      if (sb.los_now) sb.fail("los is set on a clean PAM4 signal");

      env.words.source.use_pattern("zero");
      play_words(600);
      if (!sb.los_now) sb.fail("los is not set after 600 all-zero words");
      env.read(REG_IRQ_STATUS, data);
      if ((data & IRQ_LOS_SET) == 0) sb.fail("IRQ_STATUS shows no los set event");
      if ((data & IRQ_LOS_CLEAR) != 0) sb.fail("IRQ_STATUS shows a los cleared event before los fell");

      env.words.source.use_pattern("pam4");
      play_words(200);
      if (sb.los_now) sb.fail("los is still set 200 words after the signal returned");
      env.read(REG_IRQ_STATUS, data);
      if ((data & IRQ_LOS_CLEAR) == 0) sb.fail("IRQ_STATUS shows no los cleared event");
      env.write_ok(REG_IRQ_STATUS, IRQ_ALL_MONITORS);
      env.read(REG_IRQ_STATUS, data);
      env.drain();
      $display("%s: los high for %0d cycles, %0d transfers", name, sb.los_high_cycles, sb.transfers);
    endtask

    // CORNER CASES
    task zero_input();
      int unsigned frozen_a[$];
      int unsigned frozen_b[$];
      int unsigned data;
      env.write_ok(REG_IRQ_ENABLE, IRQ_LOS_SET | IRQ_LOS_CLEAR);
      env.words.source.use_pattern("pam4");
      play_words(200);
      if (sb.los_now) sb.fail("los is set on a clean PAM4 signal");

      env.words.source.use_pattern("zero");
      fork
        play_words(600);
        begin
          wait_words(sb.words + 60);
          checkpoint(frozen_a);
          wait_words(sb.words + 150);
          checkpoint(frozen_b);
        end
      join
      if (!sb.los_now) sb.fail("los is not set after 600 all-zero words");
      foreach (frozen_a[i]) begin
        if (i != 3 && i != 4 && frozen_a[i] != frozen_b[i]) begin
          sb.fail($sformatf("readback %0d changed from 0x%08h to 0x%08h while los was set", i,
                            frozen_a[i], frozen_b[i]));
        end
      end
      env.read(REG_IRQ_STATUS, data);
      if ((data & IRQ_LOS_SET) == 0) sb.fail("IRQ_STATUS shows no los set event");

      env.words.source.use_pattern("pam4");
      play_words(200);
      if (sb.los_now) sb.fail("los is still set 200 words after the signal returned");
      env.read(REG_IRQ_STATUS, data);
      if ((data & IRQ_LOS_CLEAR) == 0) sb.fail("IRQ_STATUS shows no los cleared event");
      env.write_ok(REG_IRQ_STATUS, 'hF);
      $display("%s: los high for %0d cycles", name, sb.los_high_cycles);
    endtask

    task full_scale();
      int unsigned values[$];
      env.words.source.use_pattern("fullscale");
      env.write_ok(REG_STEP, step_value(4, 4, 4, 0));
      env.write_ok(REG_GAIN, 255);
      commit_with_traffic(COMMIT_GO, words_or(600) / 2);
      checkpoint(values);
      env.words.source.use_pattern("random");
      env.write_ok(REG_MODE, mode_value(1, ALG_LMF, 1, 1, 1, 1));
      commit_with_traffic(COMMIT_GO, words_or(600) / 2);
      checkpoint(values);
    endtask

    // One sample is moved to the opposite rail after the equalizer has settled.
    // The model sees the same input, so the burst must match bit for bit.
    task forced_error();
      longint forced_word;
      longint forced_symbol;
      int position;
      longint burst_first = -1;
      longint burst_last = -1;
      longint burst_count = 0;
      longint earlier = 0;
      bit hit = 1'b0;
      use_source("pam4");
      sb.count_errors = 1'b1;
      play_words(words_or(400));
      position = rng.range(0, prm.p - 1);
      forced_word = env.words.words_driven + 2;
      env.words.corrupt_word = forced_word;
      env.words.corrupt_symbol = position;
      play_words(6);
      forced_symbol = forced_word * prm.p + position;
      play_words(200);
      env.drain();
      foreach (sb.error_symbols[i]) begin
        longint m = sb.error_symbols[i];
        if (m < forced_symbol) earlier++;
        else if (m <= forced_symbol + 20 * prm.p) begin
          if (burst_first < 0) burst_first = m;
          burst_last = m;
          burst_count++;
          if (m == forced_symbol) hit = 1'b1;
        end
      end
      $display("%s: symbol %0d forced; %0d errors before it, burst of %0d errors from symbol %0d to %0d",
               name, forced_symbol, earlier, burst_count, burst_first, burst_last);
      print_decisions();
      if (!hit) sb.fail("the forced symbol was decided correctly, no wrong decision was made");
    endtask

    // Step changes while the FFE is still converging. After the second change the
    // MSE over the last quarter of 2^18 symbols must come within 1 dB of the
    // Wiener MMSE of the record, the convergence limit from a unity centre tap.
    task step_change();
      longint total_words;
      longint count;
      longint second_symbol;
      real mse_before;
      real mse_middle;
      real mse_after;
      real mmse;
      real coef[31];
      real tap;
      real gap_db;
      int unsigned status;
      use_source("pam4");
      total_words = words_or(((1 << 18) + prm.p - 1) / prm.p);
      fork
        play_words(total_words);
        begin
          wait_words(sb.words + 300);
          model_mse(0, mse_before, count);
          env.write_ok(REG_STEP, step_value(13, 10, 10, 0));
          env.commit();
          env.read(REG_STATUS, status);
          if (((status >> 4) & 3) != 1) sb.fail($sformatf("epoch %0d after the first commit", (status >> 4) & 3));
          wait_words(sb.words + 300);
          model_mse(0, mse_middle, count);
          env.write_ok(REG_STEP, step_value(8, 9, 11, 0));
          env.commit();
          second_symbol = sb.words * prm.p;
        end
      join
      env.drain();
      model_mse(sb.words * prm.p * 3 / 4, mse_after, count);
      mmse = env.wiener(coef, tap);
      if (count <= 0 || mmse <= 0.0 || mse_after <= 0.0) begin
        sb.fail($sformatf("model gave no MSE (count %0d, MSE %g, MMSE %g)", count, mse_after, mmse));
        return;
      end
      if (second_symbol > sb.words * prm.p * 3 / 4) begin
        sb.fail($sformatf("the second change at symbol %0d falls inside the measured quarter", second_symbol));
      end
      gap_db = 10.0 * $log10(mse_after / mmse);
      $display("%s: model MSE %g before the first step change, %g before the second, %g over the last quarter",
               name, mse_before, mse_middle, mse_after);
      $display("%s: Wiener MMSE %g, gap %.2f dB after the second change (limit 1 dB)", name, mmse, gap_db);
      if (gap_db > 1.0) sb.fail($sformatf("MSE after the second change is %.2f dB above the Wiener MMSE, limit 1 dB",
                                          gap_db));
    endtask

    // THRESHOLD CONTROL
    int thr_history[$][3];
    longint window_words[$];

    function void split_thresholds(int unsigned pair, int unsigned single, output int thr[3]);
      thr[0] = low_field(pair);
      thr[1] = high_field(pair);
      thr[2] = low_field(single);
    endfunction

    // The scoreboard checks both reads against the model.
    task read_thresholds(output int thr[3]);
      int unsigned pair;
      int unsigned single;
      env.write_ok(REG_SNAP, 1);
      env.read(REG_THR01_RB, pair);
      env.read(REG_THR2_RB, single);
      split_thresholds(pair, single, thr);
    endtask

    task take_window(output bit done);
      int unsigned data;
      env.read(REG_IRQ_STATUS, data);
      done = (data & IRQ_WINDOW) != 0;
      if (done) env.write_ok(REG_IRQ_STATUS, IRQ_WINDOW);
    endtask

    function int bins_apart(int value, int ideal, int bin);
      int distance;
      distance = value - ideal;
      if (distance < 0) distance = -distance;
      return (distance + (1 << bin) - 1) >> bin;
    endfunction

    function int threshold_reset(int i);
      int thr[3];
      split_thresholds(reset_field(REG_THR01), reset_field(REG_THR2), thr);
      return thr[i];
    endfunction

    // Plays the source with threshold control on and reads the thresholds after
    // each window, up to the given number of windows or exactly total_words
    // words when that is positive. A move beyond ATC.STEP fails, and so does an
    // inactive NRZ threshold that moves.
    task atc_windows(bit pam4, bit adapt, int win, int bin, int smooth, int step, int windows,
                     int offset = 0, longint total_words = 0, longint lead_words = 0, bit label = 1'b1,
                     bit dd = 1'b1);
      int thr[3];
      int start[3];
      int previous[3];
      int moved[3];
      int wide = 0;
      longint last_cycle;
      longint limit;
      bit done;
      env.write_ok(REG_MODE, mode_value(pam4, ALG_LMS, adapt, adapt, adapt, 1));
      env.write_ok(REG_ATC, atc_value(win, bin, smooth, step, label, dd));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW);
      if (offset != 0) begin
        env.write_ok(REG_THR01, (((threshold_reset(1) + offset) & 'hFFFF) << 16) |
                                ((threshold_reset(0) - offset) & 'hFFFF));
        env.write_ok(REG_THR2, (threshold_reset(2) - offset) & 'hFFFF);
      end
      for (int i = 0; i < 3; i++) begin
        start[i] = threshold_reset(i) + ((i == 1) ? offset : -offset);
        previous[i] = start[i];
        moved[i] = 0;
      end
      thr_history.delete();
      window_words.delete();
      limit = 4 * ((longint'(1) << win) / prm.p + 200);
      traffic_done = 1'b0;
      fork
        begin
          env.words.drive_words((total_words > 0) ? total_words : -1);
          traffic_done = 1'b1;
        end
        begin
          // Lead words adapt under the reset settings, so their commit reloads.
          wait_words(lead_words);
          env.write_ok(REG_COMMIT, COMMIT_GO | ((offset != 0 || !pam4 || lead_words > 0) ? COMMIT_RELOAD_LVL : 0) |
                                   ((lead_words > 0) ? COMMIT_RELOAD_FFE : 0));
          env.wait_not_pending();
          last_cycle = sb.cycle;
          while (thr_history.size() < windows && !traffic_done) begin
            env.cycles(rng.range(0, 6));
            take_window(done);
            if (!done) begin
              if (sb.cycle - last_cycle > limit) begin
                sb.fail($sformatf("no threshold window closed in %0d cycles", limit));
                break;
              end
              continue;
            end
            last_cycle = sb.cycle;
            window_words.push_back(sb.words);
            read_thresholds(thr);
            thr_history.push_back(thr);
            if (hist_reads()) begin
              hist_check(win);
              last_cycle = sb.cycle;
            end
            for (int i = 0; i < 3; i++) begin
              int move;
              move = thr[i] - previous[i];
              if (move != 0) moved[i]++;
              if (move > step || move < -step) begin
                wide++;
                sb.fail($sformatf("window %0d: t_%0d moved by %0d, ATC.STEP %0d", thr_history.size(), i,
                                  move, step));
              end
              previous[i] = thr[i];
            end
            if (!pam4 && (thr[0] != start[0] || thr[2] != start[2])) begin
              sb.fail($sformatf("window %0d: NRZ moved an inactive threshold (%0d, %0d)",
                                thr_history.size(), thr[0], thr[2]));
            end
          end
          if (total_words <= 0) env.words.stop();
        end
      join
      env.drain();
      if (thr_history.size() < windows) begin
        sb.fail($sformatf("%0d of %0d threshold windows closed", thr_history.size(), windows));
      end
      $display("%s: %0d windows, moves t_0 %0d t_1 %0d t_2 %0d, %0d beyond ATC.STEP", name,
               thr_history.size(), moved[0], moved[1], moved[2], wide);
      hold_report(win);
    endtask

    function void print_distances(int bin, int ideal[3]);
      foreach (thr_history[w]) begin
        $display("%s: window %0d t_0 %0d t_1 %0d t_2 %0d, ideal %0d %0d %0d, bins %0d %0d %0d", name, w + 1,
                 thr_history[w][0], thr_history[w][1], thr_history[w][2], ideal[0], ideal[1], ideal[2],
                 bins_apart(thr_history[w][0], ideal[0], bin), bins_apart(thr_history[w][1], ideal[1], bin),
                 bins_apart(thr_history[w][2], ideal[2], bin));
      end
    endfunction

    // HISTOGRAM READBACK
    // +hist=1 reads the histogram after each window. The scoreboard checks every
    // word against the model.
    function bit hist_reads();
      int value = 0;
      void'($value$plusargs("hist=%d", value));
      return value != 0;
    endfunction

    // HOLD REQUEST
    // A HOLD write that completes in cycle t_w must show HELD to every read of
    // HIST_CTRL whose first access cycle is t_w + N + 24 or later, where N is
    // the words of a window of 2**win symbols. The bound takes N for a window
    // open at the request even when none is, so it is the bound of the worst
    // case for the test's P and window length.
    int hold_requests;
    longint hold_cycles_min = -1;
    longint hold_cycles_max = -1;

    function longint hold_bound(int win);
      return ((longint'(1) << win) + prm.p - 1) / prm.p + 24;
    endfunction

    task request_hold(int win, output bit held);
      int unsigned data;
      longint request;
      longint access;
      longint bound;
      env.write_ok(REG_HIST_CTRL, HIST_CTRL_HOLD);
      request = sb.cycle - 1;
      bound = hold_bound(win);
      held = 1'b0;
      forever begin
        env.read(REG_HIST_CTRL, data);
        access = sb.cycle - 2;
        if ((data & HIST_CTRL_HELD) != 0) break;
        if (access - request >= bound) begin
          sb.fail($sformatf("HIST_CTRL.HELD clear %0d cycles after the hold request of cycle %0d, bound %0d",
                            access - request, request, bound));
          return;
        end
      end
      held = 1'b1;
      hold_requests++;
      if (hold_cycles_min < 0 || access - request < hold_cycles_min) hold_cycles_min = access - request;
      if (access - request > hold_cycles_max) hold_cycles_max = access - request;
    endtask

    function void hold_report(int win);
      if (hold_requests == 0) return;
      $display("%s: HELD seen %0d to %0d cycles after %0d hold requests, bound %0d", name, hold_cycles_min,
               hold_cycles_max, hold_requests, hold_bound(win));
    endfunction

    // Holds the bins after the open window, reads the status, the thresholds
    // and levels of the last close and a draw of bins, and releases the hold.
    task hist_check(int win, int bin_reads = 24);
      int unsigned data;
      bit held;
      request_hold(win, held);
      for (int i = 384; i < 392; i++) env.read(REG_HIST + 4 * i, data);
      env.read(REG_HIST + 4 * 384, data);
      if ((data & 1) == 0) sb.fail($sformatf("histogram status 0x%08h does not show held", data));
      repeat (bin_reads) env.read(REG_HIST + 4 * rng.range(0, 383), data);
      env.read(REG_HIST + 4 * rng.range(392, 511), data);
      env.write_ok(REG_HIST_CTRL, 0);
    endtask

    // Every word of the histogram, read while held.
    task hist_dump(int win);
      int unsigned data;
      bit held;
      request_hold(win, held);
      for (int i = 0; i < 512; i++) env.read(REG_HIST + 4 * i, data);
      env.write_ok(REG_HIST_CTRL, 0);
    endtask

    // Flat histogram around t_1. Its mirrored arrays are empty except one bin,
    // so the error estimate is flat over the edges between L_1 and L_2 and its
    // middle is the current threshold, which must stay. The mirrored estimates
    // of t_0 and t_2 see one side of the pattern only and move as the model
    // says, which the scoreboard checks at every read.
    task atc_flat();
      int unsigned values[$];
      int unsigned data;
      int windows = 0;
      env.words.source.use_pattern("flat");
      env.write_ok(REG_DC, dc_value(0, 12));
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 0, 0, 0, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW);
      fork
        play_words(words_or(400));
        begin
          // The commit lands once the FFE history holds the pattern, so the first
          // window sees no zeros from before the first word.
          wait_words(60);
          env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL);
          env.wait_not_pending();
          while (!traffic_done) begin
            env.read(REG_IRQ_STATUS, data);
            if ((data & IRQ_WINDOW) != 0) begin
              windows++;
              env.write_ok(REG_IRQ_STATUS, IRQ_WINDOW);
            end
            env.cycles(20);
          end
        end
      join
      checkpoint(values);
      $display("%s: %0d windows seen, thresholds 0x%08h 0x%08h", name, windows, values[3], values[4]);
      if (windows < 3) sb.fail($sformatf("only %0d threshold windows closed", windows));
      if (high_field(values[3]) != high_field(reset_field(REG_THR01))) begin
        sb.fail($sformatf("the flat estimate moved t_1 to %0d", high_field(values[3])));
      end
    endtask

    // Labelled windows of noiseless PRBS symbols on the level codes, with the
    // thresholds 40 y units off the eye centres. Every symbol sits on its level,
    // so each estimate is flat over the edges between the two levels, and no
    // threshold may move. The labels come from the locked PRBS generator in the
    // DFE build and from the decisions in the MLSE build.
    task atc_flat_labelled();
      longint closes;
      longint labelled_closes;
      longint switches;
      longint counted;
      int kind;
      int start[3];
      int offset = 40;
      env.words.source.use_pattern("prbs");
      env.write_ok(REG_DC, dc_value(0, 12));
      atc_windows(1'b1, 1'b0, 12, 2, 1, 8, 4, offset, 0, 0, 1'b1, 1'b0);
      env.atc_stats(closes, labelled_closes, switches, counted, kind);
      $display("%s: %0d windows closed in the model, %0d labelled", name, closes, labelled_closes);
      if (closes == 0 || labelled_closes != closes) sb.fail("the windows were not all labelled");
      for (int i = 0; i < 3; i++) start[i] = threshold_reset(i) + ((i == 1) ? offset : -offset);
      foreach (thr_history[w]) begin
        for (int i = 0; i < 3; i++) begin
          if (thr_history[w][i] != start[i]) begin
            sb.fail($sformatf("window %0d: a flat labelled estimate moved t_%0d from %0d to %0d", w + 1, i,
                              start[i], thr_history[w][i]));
          end
        end
      end
    endtask

    // Every sample sits on a rail, outside all three histograms, so every window
    // is empty. The commit waits until the FFE history holds no zeros. Words of
    // one rail lock the PRBS checker on a run of zeros, so labels are ignored to
    // keep every window decision-directed.
    task atc_empty();
      env.words.source.use_pattern("fullscale");
      env.write_ok(REG_DC, dc_value(0, 12));
      atc_windows(1'b1, 1'b0, 12, 2, 1, 8, words_or(6), 0, 0, 60, 1'b0, 1'b1);
      foreach (thr_history[w]) begin
        for (int i = 0; i < 3; i++) begin
          if (thr_history[w][i] != threshold_reset(i)) begin
            sb.fail($sformatf("window %0d: an empty window moved t_%0d to %0d", w + 1, i, thr_history[w][i]));
          end
        end
      end
    endtask

    // Bit-exact thresholds and decisions over +windows windows of 2^+win symbols.
    // +label=0 sets ATC.NO_LABEL, so that the MLSE build bins mirrored spreads.
    task atc_track();
      int win = 12;
      int windows = 12;
      int label = 1;
      int ideal[3];
      longint closes;
      longint labelled_closes;
      longint switches;
      longint counted;
      int kind;
      void'($value$plusargs("win=%d", win));
      void'($value$plusargs("windows=%d", windows));
      void'($value$plusargs("label=%d", label));
      use_source("pam4");
      atc_windows(1'b1, 1'b1, win, 2, 1, 8, windows, 0, 0, 0, label != 0);
      env.atc_stats(closes, labelled_closes, switches, counted, kind);
      $display("%s: %0d windows closed in the model, %0d labelled", name, closes, labelled_closes);
      if (label == 0 && labelled_closes != 0) sb.fail("a labelled window closed with ATC.NO_LABEL set");
      env.ideal_thresholds(0, ideal);
      print_distances(2, ideal);
    endtask

    // Thresholds start 96 y units off, inside the spread of a neighbouring level,
    // with adaptation held, so x is y and the ideal does not depend on them. Each
    // window may move ATC.STEP at most, and the last must be within two bins of
    // the ideal. The first moves are printed only, because the mirrored estimate
    // of a threshold this far off is biased by the wrong decisions (t_1 first
    // moves 4 y units away from the ideal on this pattern).
    // SMOOTH 0 with the thresholds started outside their valleys puts the
    // minimum on an edge bin, and STEP 255 lets that bin's whole move through.
    task atc_edge();
      env.words.source.use_pattern("spread");
      env.write_ok(REG_DC, dc_value(0, 12));
      atc_windows(1'b1, 1'b0, 12, 2, 0, 255, words_or(6), 160, 0, 60);
    endtask

    task atc_approach();
      int ideal[3];
      int start[3];
      int first;
      env.words.source.use_pattern("spread");
      env.write_ok(REG_DC, dc_value(0, 12));
      atc_windows(1'b1, 1'b0, 12, 2, 2, 8, words_or(20), 96, 0, 60);
      env.ideal_thresholds(0, ideal);
      print_distances(2, ideal);
      if (thr_history.size() == 0) return;
      for (int i = 0; i < 3; i++) begin
        start[i] = threshold_reset(i) + ((i == 1) ? 96 : -96);
        first = thr_history[0][i] - start[i];
        $display("%s: first window moved t_%0d by %0d from %0d, ideal %0d, ATC.STEP 8", name, i, first, start[i],
                 ideal[i]);
        if (bins_apart(thr_history[thr_history.size() - 1][i], ideal[i], 2) > 2) begin
          sb.fail($sformatf("t_%0d did not converge: %0d after %0d windows, ideal %0d", i,
                            thr_history[thr_history.size() - 1][i], thr_history.size(), ideal[i]));
        end
      end
    endtask

    // Only t_1 is active in NRZ. It starts 200 y units up, inside the upper
    // level's spread, and must move back, while t_0 and t_2 never move. BIN 4
    // spans the 64 bins over the NRZ level spacing, where BIN 2 would leave
    // every histogram empty.
    task atc_nrz();
      int ideal[3];
      use_source("nrz");
      atc_windows(1'b0, 1'b1, 12, 4, 1, 16, words_or(12), 200);
      env.ideal_thresholds(0, ideal);
      print_distances(4, ideal);
      if (thr_history.size() > 0 && thr_history[thr_history.size() - 1][1] >= threshold_reset(1) + 200) begin
        sb.fail("t_1 did not move in NRZ");
      end
    endtask

    // Acceptance on an asymmetric record: after eight windows every threshold
    // must be within two bins of the exhaustive error-count search over every
    // symbol of the record. +mode=label counts only words labelled by
    // the locked PRBS generator (TRAIN_EN clear, so adaptation runs on), and
    // +mode=dd only decision-directed words. +win, +bin, +step and +smooth set ATC.
    task atc_asym();
      int win = 16;
      int bin = 2;
      int step = 8;
      int smooth = 1;
      string mode = "label";
      int ideal[3];
      int distance;
      int misses = 0;
      string miss_list = "";
      longint symbols;
      longint first_symbol;
      longint closes;
      longint labelled_closes;
      longint switches;
      longint counted;
      int kind;
      void'($value$plusargs("win=%d", win));
      void'($value$plusargs("bin=%d", bin));
      void'($value$plusargs("step=%d", step));
      void'($value$plusargs("smooth=%d", smooth));
      void'($value$plusargs("mode=%s", mode));
      use_source("pam4");
      symbols = env.words.source.record_symbols;
      $display("%s: %s windows of 2^%0d symbols, BIN %0d (%0d y units), STEP %0d y units (%0d bins), record of %0d symbols",
               name, mode, win, bin, 1 << bin, step, step >> bin, symbols);
      if (record == "" || (longint'(1) << win) * 8 > symbols) begin
        sb.fail($sformatf("record of %0d symbols holds fewer than eight windows of 2^%0d", symbols, win));
        return;
      end
      sb.count_errors = 1'b1;
      first_symbol = 0;
      atc_windows(1'b1, 1'b1, win, bin, smooth, step, 8, 0, record_words(), 0, mode == "label", mode != "label");
      env.atc_stats(closes, labelled_closes, switches, counted, kind);
      $display("%s: %0d windows closed in the model, %0d labelled, %0d words counted", name, closes, labelled_closes,
               counted);
      if (mode == "label" && labelled_closes != closes) sb.fail("a window without labels closed in labelled mode");
      if (mode != "label" && labelled_closes != 0) sb.fail("a labelled window closed in decision-directed mode");
      if (thr_history.size() < 8) return;
      if (window_words[7] > record_words()) begin
        sb.fail($sformatf("the eighth window closed after word %0d, past the record", window_words[7]));
      end
      env.ideal_thresholds(first_symbol, ideal);
      print_distances(bin, ideal);
      print_decisions();
      for (int i = 0; i < 3; i++) begin
        distance = bins_apart(thr_history[7][i], ideal[i], bin);
        $display("%s: after 8 windows t_%0d %0d, ideal %0d, %0d bins (limit 2), %0d against %0d symbols wrong over the record",
                 name, i, thr_history[7][i], ideal[i], distance, env.threshold_errors(first_symbol, i, thr_history[7][i]),
                 env.threshold_errors(first_symbol, i, ideal[i]));
        if (distance > 2) begin
          misses++;
          miss_list = {miss_list, $sformatf(" t_%0d by %0d bins (%0d y units);", i, distance, thr_history[7][i] - ideal[i])};
        end
      end
      $display("%s: misses:%s", name, (misses > 0) ? miss_list : " none");
      if (misses > 0) sb.fail($sformatf("%0d of 3 thresholds more than two bins from the ideal after 8 windows of 2^%0d (%s, STEP %0d)",
                                        misses, win, mode, step));
    endtask

    // The label source changes in the middle of a window: a burst loses the PRBS
    // lock, so the words after it carry no label, and the relock brings the
    // labels back. With ATC.DD set a word of the other kind opens a new window
    // each time, and with it clear the unlabelled words pass uncounted and the
    // labelled window stays open across the gap.
    task atc_label_switch();
      int dd = 1;
      int thr[3];
      longint closes;
      longint labelled_closes;
      longint switches;
      longint counted;
      longint counted_before;
      longint switches_before;
      int kind;
      int kind_before;
      longint losses_before;
      bit locked;
      void'($value$plusargs("dd=%d", dd));
      use_source("pam4");
      sb.count_errors = 1'b1;
      env.write_ok(REG_RELOCK, relock_value(4, 50));
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8, 1, dd));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW | IRQ_LOCK | IRQ_LOCK_LOST);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(2400));
        begin
          env.wait_not_pending();
          wait_locked(1500);
          // a labelled window well under way
          do begin
            env.cycles(1);
            env.atc_stats(closes, labelled_closes, switches, counted, kind);
          end while (!traffic_done && !(kind == 2 && labelled_closes >= 1));
          wait_words(sb.words + rng.range(20, 80));
          env.atc_stats(closes, labelled_closes, switches_before, counted_before, kind_before);
          train_update();
          losses_before = train_losses;
          env.words.corrupt_symbol = rng.range(0, prm.p - 1);
          env.words.corrupt_count = rng.range(8 * prm.p, 10 * prm.p);
          env.words.corrupt_word = env.words.words_driven + 2;
          $display("%s: %0d samples forced from symbol %0d of word %0d, labelled window open (%0d)", name,
                   env.words.corrupt_count, env.words.corrupt_symbol, env.words.corrupt_word, kind_before);
          while (train_losses == losses_before && !traffic_done) begin
            env.cycles(1);
            train_update();
          end
          read_thresholds(thr);
          wait_locked(600);
          env.cycles(40);
          env.atc_stats(closes, labelled_closes, switches, counted, kind);
          $display("%s: after the relock: window kind %0d, %0d windows left for the other kind, %0d before the burst",
                   name, kind, switches, switches_before);
          if (kind != 2) sb.fail("no labelled window after the relock");
          if (dd != 0 && switches < switches_before + 2) begin
            sb.fail("the window did not change kind at the loss and at the relock");
          end
          if (dd == 0 && switches != switches_before) sb.fail("a window changed kind with ATC.LABEL_ONLY set");
          if (hist_reads()) begin
            hist_dump(12);
            hold_report(12);
          end
          wait_words(sb.words + 300);
          read_thresholds(thr);
        end
      join
      env.drain();
      env.atc_stats(closes, labelled_closes, switches, counted, kind);
      train_report();
      $display("%s: %0d windows, %0d labelled, %0d opened for a word of the other kind, ATC.DD %0d", name, closes,
               labelled_closes, switches, dd);
      if (train_losses == 0 || train_locks < 2) sb.fail("the label source did not change twice");

    endtask

    // Commits at a drawn distance after a window close cover the three cases:
    // dropped (t_f - t_j <= 22), published in the skip period (23 to 29) and
    // after it. Some commits change the modulation in the middle of a window.
    task atc_commit();
      longint closed;
      longint seen = -1;
      longint taken;
      longint distance;
      bit open;
      bit pam4 = 1'b1;
      int dropped = 0;
      int skip_period = 0;
      int later = 0;
      int mid_window = 0;
      int rounds = 0;
      int thr[3];
      int unsigned bits;
      int unsigned rdata;
      bit err;
      int win = 12;
      int span;  // words in a window
      use_source("pam4");
      // The MLSE build takes a commit only after the last flag's publish, so
      // there a longer window lets a commit follow a close closely.
      void'($value$plusargs("atc_win=%d", win));
      span = ((1 << win) + prm.p - 1) / prm.p;
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(win, 2, 1, 8));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW | IRQ_COMMIT);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        env.words.drive_words(-1);
        begin
          env.wait_not_pending();
          env.atc_times(seen, taken, open);
          while (rounds < words_or(40)) begin
            rounds++;
            if (rng.chance(30)) pam4 = !pam4;
            env.write_ok(REG_MODE, mode_value(pam4, ALG_LMS, 1, 1, 1, 1));
            if (rng.chance(30)) begin
              // Windows one size longer now and then reach every commit distance in the MLSE build.
              int size = win + (prm.mlse ? rng.range(0, 1) : 0);
              env.write_ok(REG_ATC, atc_value(size, rng.range(1, 2), rng.range(0, 2), rng.range(4, 16)));
            end
            bits = COMMIT_GO | (rng.chance(40) ? COMMIT_RELOAD_LVL : 0);

            // The model decides a close when the word reaches the slicer, so the
            // distance is taken from the latest close before the commit, read
            // once that word has passed the slicer.
            // A commit restarts the window, so where a window spans more words than
            // the usual wait the commit is drawn around the window's end instead.
            if (span > 120) env.cycles(rng.range(span - 60, span + 40));
            else env.cycles(rng.range(0, 80));
            env.atc_times(closed, taken, open);
            env.bus.transfer(1'b1, REG_COMMIT, bits, 'hF, rdata, err, 0);
            env.wait_not_pending();
            if (open) mid_window++;
            // The MLSE build compares the slicer cycles of the two words.
            if (prm.mlse) begin
              while (tme_model_mlse_flag_cycle() < 0) env.cycles(1);
              while (sb.cycle < tme_model_mlse_flag_cycle() + 41) env.cycles(1);
            end else begin
              env.cycles(24);
            end
            env.atc_times(closed, taken, open);
            if (prm.mlse) taken = tme_model_mlse_flag_cycle();
            if (closed >= 0 && closed < taken && closed > seen) begin
              distance = taken - closed;
              if (distance <= 22) dropped++;
              else if (distance < 30) skip_period++;
              else later++;
            end
            seen = taken;
            if (err) sb.fail("commit refused");
            if (rng.chance(50)) read_thresholds(thr);
          end
          env.words.stop();
        end
      join
      env.drain();
      $display("%s: commits after a close: %0d dropped, %0d in the skip period, %0d later; %0d inside a window",
               name, dropped, skip_period, later, mid_window);
      if (dropped == 0 || skip_period == 0 || later == 0 || mid_window == 0) begin
        sb.fail("a commit case was not reached");
      end
    endtask

    // FREEZE and a burst of zero words (los) during windows. Neither kind of word
    // is counted.
    task atc_freeze();
      longint closed;
      longint taken;
      bit open;
      int frozen_open = 0;
      int los_bursts = 0;
      int thr[3];
      use_source("pam4");
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        env.words.drive_words(-1);
        begin
          env.wait_not_pending();
          for (int round = 0; round < words_or(30); round++) begin
            env.cycles(rng.range(5, 60));
            if (round % 10 == 5) begin
              env.words.source.use_pattern("zero");
              env.cycles(rng.range(40, 60));
              if (sb.los_now) los_bursts++;
              use_source("pam4");
            end else begin
              env.atc_times(closed, taken, open);
              env.write_ok(REG_CTRL, 1);
              if (open) frozen_open++;
              env.cycles(rng.range(1, 30));
              env.write_ok(REG_CTRL, 0);
            end
            if (rng.chance(40)) read_thresholds(thr);
          end
          env.words.stop();
        end
      join
      env.drain();
      $display("%s: FREEZE set %0d times inside a window, %0d los bursts", name, frozen_open, los_bursts);
      if (frozen_open == 0) sb.fail("FREEZE was never set inside a window");
      if (los_bursts == 0) sb.fail("los was never set");
    endtask

    // REGISTERS
    task read_all_documented();
      int list[$];
      int unsigned data;
      bit known;
      int unsigned expect_value;
      mapped_registers(prm.ntaps, list);
      foreach (list[i]) begin
        env.read(list[i], data);
        expect_value = reset_value(list[i], prm.p, prm.ntaps, prm.adc_w, prm.coef_w, prm.sps,
                                   prm.max_pos, known);
        if (known && data != expect_value) begin
          sb.fail($sformatf("register 0x%03h reads 0x%08h, documented reset 0x%08h", list[i], data,
                            expect_value));
        end
      end
    endtask

    task regs_reset();
      read_all_documented();
      for (int i = 0; i < 20; i++) regs_write_one_legal();
      env.register_reset(rng.range(1, 10));
      read_all_documented();
    endtask

    // A legal value for a register, reserved bits clear.
    function int unsigned legal_value(int addr);
      int n;
      int unsigned value;
      int half = 1 << (prm.y_w - 1);
      if (addr >= REG_COEF_INIT && addr < REG_COEF_INIT + 4 * prm.ntaps) begin
        return pair_value(rng.range(-(1 << (prm.coef_w - 1)), (1 << (prm.coef_w - 1)) - 1), 0);
      end
      case (addr)
        REG_CTRL: return rng.range(0, 1);
        REG_IRQ_ENABLE: return rng.range(0, IRQ_ALL);
        REG_MODE: return mode_value(rng.range(0, 1), rng.range(0, 3), rng.range(0, 1),
                                    rng.range(0, 1), rng.range(0, 1), rng.range(0, 1));
        REG_STEP: return step_value(rng.range(4, 20), rng.range(4, 20), rng.range(4, 20),
                                    rng.chance(50) ? 0 : rng.range(8, 31));
        REG_FFE: begin
          n = rng.range(5, prm.ntaps);
          return ffe_value(n, rng.range(0, prm.max_cursor(n)));
        end
        REG_NPOS: return rng.range(1, prm.max_pos);
        REG_POS0, REG_POS1: begin
          value = 0;
          for (int i = 0; i < 4; i++) begin
            if (((addr == REG_POS1) ? i + 4 : i) < prm.max_pos) value |= rng.range(0, prm.p - 1) << (8 * i);
          end
          return value;
        end
        REG_ETH: return rng.range(0, half - 1);
        REG_LEVEL01, REG_LEVEL23: return pair_value(rng.range(-half, half - 1), rng.range(-half, half - 1));
        REG_THR01: begin
          n = rng.range(-half, half - 2);
          return pair_value(n, rng.range(n + 1, half - 1));
        end
        REG_THR2: return pair_value(rng.range(1, half - 1), 0);
        REG_TAP_INIT: return pair_value(rng.range(-512, 511), 0);
        REG_DC: return dc_value(rng.range(0, 1), rng.range(9, 24));
        REG_GAIN: return rng.range(0, 255);
        REG_LOS_CFG: return los_cfg_value(rng.range(0, 255), rng.range(1, 65535));
        REG_LOS_ASSERT: return rng.range(0, 64);
        REG_LOS_DEASSERT: return rng.range(64, (1 << 24) - 1);
        REG_ATC: return atc_value(rng.range(12, 20), rng.range(0, 4), rng.range(0, 3), rng.range(1, 255),
                                  rng.range(0, 1), rng.range(0, 1));
        REG_ATC_MARGIN: return rng.range(0, 65535);
        REG_TRAIN: return train_value(rng.range(0, 1), rng.range(0, 1), rng.range(8, 255), rng.range(0, 65535));
        REG_PRBS_POLY: return rng.range(1, 'h7FFF_FFFF);
        REG_RELOCK: return relock_value(rng.range(1, 65535), rng.range(0, 65535));
        REG_SNR_CFG: return snr_cfg_value(rng.range(0, 1), rng.range(0, 16));
        REG_LEVEL_MON_CFG: return level_cfg_value(rng.range(0, 1), rng.range(0, LEVEL_WIN_MAX));
        REG_PE_MARGIN: return rng.range(0, half - 1);
        REG_GEAR: return gear_value(rng.range(0, 1), rng.range(0, GEAR_START_MAX), rng.range(1, 65535));
        REG_SEARCH: return search_value(rng.range(0, 1), rng.range(1, 8), rng.range(hold_min(255, prm.p), 65535));
        default: begin
          if (addr >= REG_SP && addr < REG_SP + 16 * SEARCH_ENTRIES) begin
            int coef_half = 1 << (prm.coef_w - 1);
            return pair_value(rng.range(-coef_half, coef_half - 1),
                              ((addr & 'hF) == 8) ? rng.range(-512, 511) : rng.range(-coef_half, coef_half - 1));
          end
          return 0;
        end
      endcase
    endfunction

    function void writable_registers(ref int list[$]);
      int fixed[] = '{REG_CTRL, REG_IRQ_ENABLE, REG_MODE, REG_STEP, REG_FFE, REG_NPOS, REG_POS0,
                      REG_POS1, REG_ETH, REG_LEVEL01, REG_LEVEL23, REG_THR01, REG_THR2,
                      REG_TAP_INIT, REG_DC, REG_GAIN, REG_LOS_CFG, REG_LOS_ASSERT,
                      REG_LOS_DEASSERT, REG_ATC, REG_TRAIN, REG_PRBS_POLY, REG_RELOCK,
                      REG_SNR_CFG, REG_PE_MARGIN, REG_LEVEL_MON_CFG, REG_GEAR};
      list.delete();
      foreach (fixed[i]) list.push_back(fixed[i]);
      for (int j = 0; j < prm.ntaps; j++) list.push_back(REG_COEF_INIT + 4 * j);
      list.push_back(REG_SEARCH);
      list.push_back(REG_ATC_MARGIN);
      for (int q = 0; q < SEARCH_ENTRIES; q++) begin
        for (int k = 0; k < 3; k++) list.push_back(REG_SP + 16 * q + 4 * k);
      end
    endfunction

    task regs_write_one_legal();
      int list[$];
      int addr;
      writable_registers(list);
      addr = list[rng.range(0, list.size() - 1)];
      env.write_ok(addr, legal_value(addr));
    endtask

    task regs_access();
      int list[$];
      int unsigned value;
      int unsigned data;
      int unsigned old_value;
      int unsigned merged;
      bit [3:0] strb;
      bit err;
      int half = 1 << (prm.y_w - 1);
      int dsym_cursor;

      // read and write every writable register
      writable_registers(list);
      foreach (list[i]) begin
        repeat (2) begin
          value = legal_value(list[i]);
          env.write_ok(list[i], value);
          env.read(list[i], data);
          if (data != value) sb.fail($sformatf("0x%03h wrote 0x%08h, read 0x%08h", list[i], value, data));
        end
      end

      // only a SNAP write takes a snapshot
      env.read(REG_SNAP, data);
      if (data != 0) sb.fail("a write to another register took a snapshot");
      env.read(REG_TAP_RB, data);
      if (data != 0) sb.fail("readback is not zero before the first snapshot");

      // byte strobes merge into the old value before the check
      foreach (list[i]) begin
        env.read(list[i], old_value);
        value = legal_value(list[i]);
        strb = rng.range(1, 14);
        merged = old_value;
        for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b +: 8] = value[8*b +: 8];
        env.write_err(list[i], value, strb, err);
        env.read(list[i], data);
        if (!err && data != merged) begin
          sb.fail($sformatf("0x%03h strobes %b over 0x%08h with 0x%08h read 0x%08h", list[i], strb,
                            old_value, value, data));
        end
        if (err && data != old_value) sb.fail($sformatf("refused write changed 0x%03h", list[i]));
      end

      // illegal values are refused and change nothing
      dsym_cursor = prm.max_cursor(prm.ntaps) + 1;
      illegal(REG_STEP, step_value(3, 10, 10, 0));
      illegal(REG_STEP, step_value(10, 21, 10, 0));
      illegal(REG_STEP, step_value(10, 10, 31, 0));
      illegal(REG_STEP, step_value(10, 10, 10, 7));
      illegal(REG_STEP, step_value(10, 10, 10, 1));
      illegal(REG_FFE, ffe_value(4, 0));
      if (prm.ntaps < 31) illegal(REG_FFE, ffe_value(prm.ntaps + 1, 0));
      illegal(REG_FFE, ffe_value(prm.ntaps, dsym_cursor));
      illegal(REG_FFE, ffe_value(5, 5));
      illegal(REG_NPOS, 0);
      if (prm.max_pos < 8) illegal(REG_NPOS, prm.max_pos + 1);
      if (prm.p < 128) illegal(REG_POS0, prm.p);
      illegal(REG_ETH, half);
      illegal(REG_LEVEL01, pair_value(0, half));
      illegal(REG_THR2, pair_value(-half - 1, 0));
      illegal(REG_TAP_INIT, pair_value(512, 0));
      illegal(REG_COEF_INIT, pair_value(1 << (prm.coef_w - 1), 0));
      illegal(REG_DC, dc_value(1, 8));
      illegal(REG_DC, dc_value(1, 25));
      illegal(REG_LOS_CFG, los_cfg_value(16, 0));
      illegal(REG_ATC, atc_value(11, 2, 1, 8));
      illegal(REG_ATC, atc_value(21, 2, 1, 8));
      illegal(REG_ATC, atc_value(16, 5, 1, 8));
      illegal(REG_ATC, atc_value(16, 2, 1, 0));
      env.write_ok(REG_LOS_DEASSERT, 64);
      illegal(REG_LOS_ASSERT, 65);
      illegal(REG_SNR_CFG, snr_cfg_value(1, 17));
      illegal(REG_SNR_CFG, snr_cfg_value(0, 31));
      illegal(REG_PE_MARGIN, half);
      illegal(REG_SNR_DB, 1);
      illegal(REG_SNR_SIGNAL, 1);
      illegal(REG_SNR_ERROR, 1);
      illegal(REG_LEVEL_MON_CFG, level_cfg_value(1, LEVEL_WIN_MAX + 1));
      illegal(REG_LEVEL_MON_CFG, level_cfg_value(0, 15));
      illegal(REG_LEVEL_MON, 1);
      illegal(REG_HIST, 1);
      illegal(REG_HIST + 4 * (HIST_WORDS - 1), 1);

      // read-only registers and unmapped addresses
      illegal(REG_ID, 0);
      illegal(REG_BUILD, 0);
      illegal(REG_STATUS, 'hFF);
      illegal(REG_TAP_RB, 1);
      illegal(REG_COEF_RB, 1);
      unmapped(list);
      foreach (list[i]) begin
        env.write_err(list[i], rng.next(), 'hF, err);
        if (!err) sb.fail($sformatf("write to unmapped 0x%03h was accepted", list[i]));
        env.read_err(list[i], data, err);
        if (!err || data != 0) begin
          sb.fail($sformatf("read of unmapped 0x%03h: pslverr %0d, data 0x%08h", list[i], err, data));
        end
      end

      // position fields from MAX_POS up are reserved
      if (prm.max_pos < 8) begin
        env.write(REG_POS1, {4{8'(prm.p - 1)}});
        env.read(REG_POS1, data);
        env.write(REG_POS1, 'h7F7F7F7F);
        env.read(REG_POS1, data);
      end

      // interrupt status clears by writing ones
      env.write_ok(REG_IRQ_STATUS, IRQ_ALL);
      env.read(REG_IRQ_STATUS, data);
      if (data != 0) sb.fail($sformatf("IRQ_STATUS 0x%08h after clearing", data));
    endtask

    function void unmapped(ref int list[$]);
      list = '{'h01C, 'h03C, 'h40C, 'h0FC, 'h17C, 'h21C, 'h27C, 'h4FC, 'h7F0, 'h1FC, 'h7FC, 'h094,
               'h328, 'h802, 'hFFE};
      if (prm.ntaps < 31) begin
        list.push_back(REG_COEF_INIT + 4 * prm.ntaps);
        list.push_back(REG_COEF_RB + 4 * prm.ntaps);
      end
    endfunction

    task illegal(int addr, int unsigned value);
      int unsigned old_value;
      int unsigned after;
      bit err;
      env.read(addr, old_value);
      env.write_err(addr, value, 'hF, err);
      env.read(addr, after);
      if (!err) sb.fail($sformatf("illegal write 0x%08h to 0x%03h was accepted", value, addr));
      if (after != old_value) sb.fail($sformatf("refused write to 0x%03h changed it", addr));
    endtask

    // Shadow writes and GO while a commit is pending, up to the cycle it is taken.
    task regs_pending();
      int list[$];
      int unsigned data;
      int unsigned old_value;
      bit err;
      use_source("pam4");
      writable_registers(list);
      fork
        env.words.drive_words(-1);
        begin
          env.cycles(100);
          env.words.paused = 1'b1;
          env.cycles(40);
          env.write_ok(REG_COMMIT, COMMIT_GO);
          env.read(REG_COMMIT, data);
          if ((data & 1) == 0) sb.fail("COMMIT does not read pending");
          foreach (list[i]) begin
            if (!is_shadow(list[i])) continue;
            env.write_err(list[i], legal_value(list[i]), 'hF, err);
            if (!err) sb.fail($sformatf("shadow write to 0x%03h while pending was accepted", list[i]));
          end
          env.write_err(REG_COMMIT, COMMIT_GO, 'hF, err);
          if (!err) sb.fail("GO while pending was accepted");
          env.write_ok(REG_CTRL, 0);
          env.write_ok(REG_IRQ_ENABLE, 1);

          // a shadow write judged in the cycle the commit is taken
          env.read(REG_STEP, old_value);
          // No idle cycles before the setup phase, so the access phase meets the forced word.
          env.words.force_cycle = sb.cycle + 1;
          env.bus.transfer(1'b1, REG_STEP, step_value(14, 10, 10, 0), 'hF, data, err, 0);
          env.read(REG_STEP, data);
          if (!err) sb.fail("shadow write in the cycle the commit was taken was accepted");
          if (data != old_value) sb.fail("refused STEP write changed STEP");
          env.read(REG_STATUS, data);
          if ((data & STATUS_PENDING) != 0) sb.fail("commit still pending after its word");

          // presetn cancels a pending commit
          env.cycles(40);
          env.write_ok(REG_COMMIT, COMMIT_GO);
          env.register_reset(3);
          env.read(REG_STATUS, data);
          if ((data & STATUS_PENDING) != 0) sb.fail("presetn did not cancel the pending commit");
          env.words.paused = 1'b0;
          env.cycles(200);
          env.words.stop();
        end
      join
    endtask

    // TRAINING
    // The model answers every read below through the scoreboard, so STATUS,
    // IRQ_STATUS and the PRBS counters are compared bit for bit wherever they
    // are read. The checks here come from the design's own reads and the record.
    longint train_locks;
    longint train_losses;
    longint train_words_done;
    bit train_locked;
    bit train_active;

    task train_setup(bit pam4, int unsigned train, int unsigned relock = relock_value(16, 400),
                     int unsigned poly = PRBS31_POLY);
      env.write_ok(REG_MODE, mode_value(pam4, ALG_LMS, 1, 1, 1, 0));
      env.write_ok(REG_TRAIN, train);
      env.write_ok(REG_RELOCK, relock);
      env.write_ok(REG_PRBS_POLY, poly);
      env.write_ok(REG_IRQ_ENABLE, IRQ_LOCK | IRQ_LOCK_LOST);
    endtask

    function void train_update();
      longint errors;
      longint bits;
      env.train_state(train_locked, train_active, train_locks, train_losses, train_words_done, errors, bits);
    endfunction

    function void train_report();
      longint errors;
      longint bits;
      env.train_state(train_locked, train_active, train_locks, train_losses, train_words_done, errors, bits);
      $display("%s: model %0s, %0d locks, %0d losses, %0d words trained, %0d PRBS errors in %0d bits", name,
               train_locked ? "locked" : "not locked", train_locks, train_losses, train_words_done, errors,
               bits);
    endfunction

    // Reads the training registers and now and then takes a snapshot, until the traffic ends.
    task train_traffic();
      int unsigned data;
      int unsigned values[$];
      int list[] = '{REG_STATUS, REG_IRQ_STATUS, REG_PRBS_ERRORS, REG_PRBS_BITS, REG_STATUS, REG_CTRL};
      while (!traffic_done) begin
        if (rng.chance(4)) checkpoint(values);
        else env.read(list[rng.range(0, list.size() - 1)], data);
        env.cycles(rng.range(0, 30));
      end
    endtask

    // Back-to-back STATUS reads with drawn idle cycles, so that the first access
    // cycles land on both sides of a change that is a few cycles away.
    task poll_status(int count);
      int unsigned data;
      bit err;
      repeat (count) env.bus.transfer(1'b0, REG_STATUS, 0, 0, data, err, rng.range(0, 2));
    endtask

    // A commit, then STATUS reads whose first access cycles fall from t_f + 16 on.
    task commit_and_poll();
      longint closed;
      longint taken;
      longint previous_take;
      bit open;
      env.wait_not_pending();
      env.atc_times(closed, previous_take, open);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      do begin
        env.cycles(1);
        env.atc_times(closed, taken, open);
      end while (taken == previous_take);
      env.cycles(int'(taken + 13 - sb.cycle) + rng.range(0, 2));
      poll_status(3);
    endtask

    task wait_locked(longint limit_words);
      longint start = sb.words;
      slicer_catch_up();
      train_update();
      while (!train_locked && !traffic_done && sb.words < start + limit_words) begin
        env.cycles(1);
        train_update();
      end
      slicer_catch_up();
    endtask

    // Closing reads. PRBS_ERRORS and PRBS_BITS must equal the testbench's own
    // count of rx_bits against the generator over the words that the model says
    // used the reference, with the loads and resets of the run.
    task train_close(output int unsigned status, output int unsigned irq,
                     output int unsigned errors, output int unsigned bits);
      longint unsigned expect_errors;
      longint unsigned expect_bits;
      longint read_at;
      env.drain();
      env.close_block();
      read_at = sb.cycle;
      env.read(REG_STATUS, status);
      env.read(REG_IRQ_STATUS, irq);
      env.read(REG_PRBS_ERRORS, errors);
      env.read(REG_PRBS_BITS, bits);
      train_report();
      $display("%s: STATUS 0x%02h, IRQ_STATUS 0x%02h, PRBS_ERRORS %0d, PRBS_BITS %0d", name, status, irq, errors,
               bits);

      // The reads above start after the drain, so every counted word is in them.
      expect_errors = sb.prbs_counter(0, read_at);
      expect_bits = sb.prbs_counter(1, read_at);
      $display("%s: rx_bits against the generator over %0d reference words: %0d bit errors in %0d bits", name,
               sb.prbs_words, expect_errors, expect_bits);
      if (errors != expect_errors || bits != expect_bits) begin
        sb.fail($sformatf("PRBS_ERRORS %0d and PRBS_BITS %0d, rx_bits hold %0d bit errors in %0d reference bits",
                          errors, bits, expect_errors, expect_bits));
      end
    endtask

    // TRAIN_EN and HOLD on a PAM4 record: no adaptation before the reference is
    // used, then TRAIN_WORDS trained words, then decision-directed adaptation.
    task train_lock();
      int unsigned early[$];
      int unsigned held[$];
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int train_words = 100;
      void'($value$plusargs("train_words=%d", train_words));
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, train_words));
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(640));
        begin
          env.wait_not_pending();
          wait_words(100);
          checkpoint(early);
          wait_words(380);
          train_update();
          checkpoint(held);
          if (train_locked) sb.fail("the model locked before 512 cycles after the restart");
          foreach (early[i]) begin
            if (i >= 5 && early[i] != held[i]) begin
              sb.fail($sformatf("readback %0d moved from 0x%08h to 0x%08h under HOLD before the lock", i,
                                early[i], held[i]));
            end
          end
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      if (train_locks == 0) sb.fail("no lock on a PRBS31 record");
      if (train_words_done != train_words) begin
        sb.fail($sformatf("%0d words trained, TRAIN_WORDS %0d", train_words_done, train_words));
      end
      if ((status & STATUS_LOCKED) == 0 || (status & STATUS_TRAINING) != 0) begin
        sb.fail("STATUS does not show locked and decision-directed at the end");
      end
      if ((irq & IRQ_LOCK) == 0) sb.fail("IRQ_STATUS shows no lock");
      if (bits == 0) sb.fail("PRBS_BITS is zero after the lock");
    endtask

    // The commit that starts training. With +tap_init the DFE tap starts off
    // zero, so wrong decisions of a trained word reach its error through the feedback.
    // With +centre_init the centre tap starts above unity, so that a forced burst
    // takes the slicer input well beyond the outer levels.
    task train_go(bit pam4);
      int tap_init = 0;
      int centre_init = 0;
      int unsigned reload = 0;
      void'($value$plusargs("tap_init=%d", tap_init));
      void'($value$plusargs("centre_init=%d", centre_init));
      if (centre_init != 0) begin
        env.write_ok(REG_COEF_INIT + 4 * ((prm.ntaps - 1) / 2), pair_value(centre_init, 0));
        reload |= COMMIT_RELOAD_FFE;
      end
      if (tap_init != 0 || !pam4) begin
        env.write_ok(REG_TAP_INIT, pair_value(tap_init, 0));
        reload |= COMMIT_RELOAD_LVL;
      end
      env.write_ok(REG_COMMIT, COMMIT_GO | reload);
    endtask

    // Consecutive samples forced to the opposite rail while locked and training.
    task train_burst();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int unsigned values[$];
      longint losses_before;
      bit pam4 = !$test$plusargs("nrz");
      use_source(pam4 ? "pam4" : "nrz");
      sb.count_errors = 1'b1;
      sb.pam4 = pam4;
      train_setup(pam4, train_value(1, 1, 64, 0));
      train_go(pam4);
      fork
        play_words(words_or(620));
        begin
          wait_locked(600);
          poll_status(8);
          wait_words(sb.words + rng.range(4, 30));
          train_update();
          losses_before = train_losses;
          env.words.corrupt_symbol = rng.range(0, prm.p - 1);
          env.words.corrupt_count = rng.range(8, 3 * prm.p);
          env.words.corrupt_word = env.words.words_driven + 2;
          $display("%s: %0d samples forced from symbol %0d of word %0d", name, env.words.corrupt_count,
                   env.words.corrupt_symbol, env.words.corrupt_word);
          checkpoint(values);
          wait_words(env.words.corrupt_word + 8);
          checkpoint(values);
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      $display("%s: the lock was %0s by the burst", name, (train_losses > losses_before) ? "lost" : "kept");
      if (train_locks == 0) sb.fail("no lock before the burst");
      if (errors == 0) sb.fail("the forced burst made no PRBS error");
    endtask

    // A burst over several words against a short relock window loses the lock,
    // and the clean words after it lock again.
    task train_relock();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 32, 0), relock_value(4, 50));
      train_go(1'b1);
      fork
        play_words(words_or(900));
        begin
          wait_locked(900);
          poll_status(8);
          wait_words(sb.words + rng.range(2, 20));
          env.words.corrupt_symbol = rng.range(0, prm.p - 1);
          // Eight words cover at least one whole window of four.
          env.words.corrupt_count = rng.range(8 * prm.p, 10 * prm.p);
          env.words.corrupt_word = env.words.words_driven + 2;
          $display("%s: %0d samples forced from symbol %0d of word %0d", name, env.words.corrupt_count,
                   env.words.corrupt_symbol, env.words.corrupt_word);
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      if (train_losses == 0) sb.fail("the burst did not lose the lock");
      if (train_locks < 2) sb.fail("no relock after the burst");
      if ((irq & (IRQ_LOCK | IRQ_LOCK_LOST)) != (IRQ_LOCK | IRQ_LOCK_LOST)) begin
        sb.fail($sformatf("IRQ_STATUS 0x%02h lacks the lock or the loss bit", irq));
      end
      if ((status & STATUS_LOCKED) == 0) sb.fail("STATUS does not show the relock");
    endtask

    // DD_NOW at a random time while training, twice, with a restart between.
    task train_dd_now();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int unsigned values[$];
      longint trained_at_write;
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, 0));
      train_go(1'b1);
      fork
        play_words(words_or(1300));
        begin
          for (int round = 0; round < 2; round++) begin
            wait_locked(700);
            wait_words(sb.words + rng.range(20, 80));
            // a write without byte lane 0 has no DD_NOW
            env.write(REG_CTRL, CTRL_DD_NOW, 'hE);
            env.read(REG_STATUS, status);
            if ((status & STATUS_TRAINING) == 0) sb.fail("training ended without a DD_NOW on byte lane 0");
            train_update();
            trained_at_write = train_words_done;
            env.write_ok(REG_CTRL, CTRL_DD_NOW);
            poll_status(3);
            checkpoint(values);
            env.read(REG_CTRL, status);
            if (status != 0) sb.fail($sformatf("CTRL reads 0x%08h after DD_NOW", status));
            wait_words(sb.words + 20);
            slicer_catch_up();
            train_update();
            env.read(REG_STATUS, status);
            $display("%s: round %0d, %0d words trained at the DD_NOW write, %0d in the end", name, round,
                     trained_at_write, train_words_done);
            if (train_active || (status & STATUS_TRAINING) != 0) sb.fail("DD_NOW did not end training");
            // Words that reached the slicer before the write can still train, at most one a cycle.
            if (train_words_done > trained_at_write + 16) sb.fail("training went on after DD_NOW");
            if (train_words_done == 0) sb.fail("no word was trained before DD_NOW");
            checkpoint(values);
            if (round == 0) begin
              env.write_ok(REG_TRAIN, train_value(1, 1, 48, 0));
              env.commit();
            end
          end
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
    endtask

    task train_nrz();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      use_source("nrz");
      sb.count_errors = 1'b1;
      sb.pam4 = 1'b0;
      train_setup(1'b0, train_value(1, 1, 64, 80));
      env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_LVL);
      fork
        play_words(words_or(640));
        begin
          env.wait_not_pending();
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      if (train_locks == 0) sb.fail("no lock on an NRZ PRBS31 record");
      if (bits % prm.p != 0) sb.fail($sformatf("PRBS_BITS %0d is not a whole number of NRZ words", bits));
      if (train_words_done != 80) sb.fail($sformatf("%0d NRZ words trained, TRAIN_WORDS 80", train_words_done));
    endtask

    // Commits under traffic: one that changes no training register keeps the
    // lock, and ones that change RELOCK or TRAIN restart it.
    task train_restart();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      longint locks_before;
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, 0));
      train_go(1'b1);
      fork
        play_words(words_or(1800));
        begin
          wait_locked(700);
          wait_words(sb.words + rng.range(5, 40));
          env.write_ok(REG_STEP, step_value(12, 11, 11, 0));
          env.commit();
          wait_words(sb.words + 30);
          train_update();
          if (!train_locked) sb.fail("a commit of STEP alone restarted training");
          locks_before = train_locks;

          env.write_ok(REG_RELOCK, relock_value(8, 300));
          commit_and_poll();
          env.cycles(25);
          slicer_catch_up();
          env.read(REG_STATUS, status);
          if ((status & STATUS_LOCKED) != 0) sb.fail("STATUS still locked after a restarting commit");
          wait_locked(700);
          if (train_locks != locks_before + 1) sb.fail("no lock after the RELOCK restart");
          wait_words(sb.words + rng.range(5, 40));

          env.write_ok(REG_TRAIN, train_value(0, 1, 64, 0));
          commit_and_poll();
          env.cycles(25);
          slicer_catch_up();
          env.read(REG_STATUS, status);
          if ((status & (STATUS_LOCKED | STATUS_TRAINING)) != 0) begin
            sb.fail($sformatf("STATUS 0x%02h after the commit that clears TRAIN_EN", status));
          end
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      if (train_locks < 3) sb.fail($sformatf("%0d locks, three expected", train_locks));
    endtask

    // The restarts above on a record with decision errors. Reference words of an
    // earlier lock that hold bit errors must stay in the counters.
    task train_restart_errors();
      train_restart();
      $display("%s: %0d reference bit errors before the last lock, %0d decision errors against the record", name,
               sb.prbs_errors_at_lock, sb.decision_errors);
      if (sb.prbs_errors_at_lock == 0) begin
        sb.fail("no reference word of an earlier lock holds a bit error, so the record does not reach the case");
      end
    endtask

    // DD_NOW AT A RESTART
    // Words on the decided port, paired with their rx_bits block one cycle later.
    // A word counts the symbols whose obs_decisions differ from its rx_bits.
    longint paired_slicer[$];  // slicer cycle, two cycles before the decided port
    int paired_differ[$];

    task watch_decisions();
      logic [255:0] held_decisions;
      bit held;
      longint now;
      int differ;
      int decision;
      while (!traffic_done) begin
        @(negedge env.adc.clk);
        #4;
        now = sb.cycle - 1;
        if (held) begin
          if (env.adc.rx_valid !== 1'b1) begin
            sb.fail("no rx_bits block in the cycle after a decided word");
          end else begin
            differ = 0;
            for (int k = 0; k < prm.p; k++) begin
              case ({env.adc.rx_bits[2*k], env.adc.rx_bits[2*k+1]})
                2'b00: decision = 0;
                2'b01: decision = 1;
                2'b11: decision = 2;
                default: decision = 3;
              endcase
              if (held_decisions[2*k +: 2] !== 2'(decision)) differ++;
            end
            paired_slicer.push_back(now - 3);
            paired_differ.push_back(differ);
          end
        end
        held = (env.adc.obs_valid === 1'b1 && env.adc.rst_n === 1'b1);
        held_decisions = env.adc.obs_decisions;
      end
    endtask

    // Symbols on the decided port that differ from rx_bits, over the words that
    // reach the slicer from cycle first on, and the number of such words.
    function void paired_count(longint first, output longint symbols, output longint count);
      symbols = 0;
      count = 0;
      foreach (paired_slicer[i]) begin
        if (paired_slicer[i] >= first) begin
          symbols += paired_differ[i];
          count++;
        end
      end
    endfunction

    // A commit that restarts training, and DD_NOW written so that it reaches the
    // slicer one cycle before (offset -1), with (0) or one cycle after (1) the
    // flagged word f. Traffic is continuous, so f is the word after the commit
    // write and its slicer cycle follows from the specified timing. Training ends
    // for the new stream only when DD_NOW reaches the slicer with f or later.
    task train_dd_now_restart();
      int offsets[3] = '{-1, 1, 0};
      int window = 200;
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int unsigned data;
      bit err;
      void'($value$plusargs("window=%d", window));
      if (env.words.gap_percent != 0) $fatal(1, "%s needs continuous traffic, +gap=0", name);
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, 0));
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(-1);
        watch_decisions();
        begin
          wait_words(sb.words + 150);
          foreach (offsets[round]) begin
            longint written;
            longint first_word;
            longint flag_slicer;
            longint dd_now_at;
            longint access;
            longint locked_from;
            longint errors_from;
            longint differ;
            longint counted;
            int offset = offsets[round];
            bit ended = (offset >= 0);

            wait_words(sb.words + rng.range(20, 60));
            env.write_ok(REG_TRAIN, train_value(1, 1, (round % 2 == 0) ? 65 : 64, 0));

            // The commit is taken by the first word after the write.
            env.bus.transfer(1'b1, REG_COMMIT, COMMIT_GO, 'hF, data, err, 0);
            written = sb.cycle - 1;
            if (err) sb.fail("COMMIT.GO was refused");
            first_word = written + 1;
            env.bus.transfer(1'b0, REG_STATUS, 0, 0, status, err, 0);
            if ((status & (STATUS_PENDING | STATUS_IN_FLIGHT)) != STATUS_IN_FLIGHT) begin
              sb.fail($sformatf("STATUS 0x%02h at t_f + 1, the commit was not taken by the word at %0d", status,
                                first_word));
            end
            flag_slicer = prm.mlse ? first_word + prm.mlse_wl + prm.mlse_win + 17 : first_word + 17;

            // DD_NOW completing at t_c reaches the slicer at t_c + 2.
            dd_now_at = flag_slicer - 2 + offset;
            env.cycles(int'(dd_now_at - 2 - sb.cycle));
            env.bus.transfer(1'b1, REG_CTRL, CTRL_DD_NOW, 'hF, data, err, 0);
            if (sb.cycle - 1 != dd_now_at) begin
              sb.fail($sformatf("DD_NOW completed at %0d, not at %0d", sb.cycle - 1, dd_now_at));
            end
            $display("%s: restart by the word at %0d, slicer cycle %0d, DD_NOW at %0d (offset %0d)", name,
                     first_word, flag_slicer, dd_now_at, offset);

            // STATUS bit 7 from t_c + 3, with first access cycles of both parities
            for (int i = 0; i < 12; i++) begin
              int idle = (i == 0 || i == 6) ? 1 : 0;
              bit expect_training;
              access = sb.cycle + idle + 1;
              env.bus.transfer(1'b0, REG_STATUS, 0, 0, status, err, idle);
              expect_training = !ended && access >= flag_slicer + 2;
              if (((status & STATUS_TRAINING) != 0) != expect_training) begin
                sb.fail($sformatf("STATUS 0x%02h read at t_c + %0d with DD_NOW offset %0d, training bit %0d expected",
                                  status, access - dd_now_at, offset, expect_training));
              end
            end

            // After the lock, words that use the reference show whether they train.
            wait_locked(700);
            if (!train_locked) sb.fail("no lock after the restart");
            wait_words(sb.words + 30);
            locked_from = sb.cycle;
            errors_from = sb.decision_errors;
            wait_words(sb.words + window);
            slicer_catch_up();
            env.cycles(40);
            train_update();
            paired_count(ended ? dd_now_at + 2 : locked_from, differ, counted);
            $display("%s: offset %0d, %0d decision errors after the lock, %0d symbols of %0d words trained", name,
                     offset, sb.decision_errors - errors_from, differ, counted);
            if (counted == 0) sb.fail("no decided word was paired with its rx_bits");
            if (sb.decision_errors == errors_from) begin
              sb.fail("no decision error after the lock, so trained and decision-directed words cannot be told apart");
            end
            if (ended) begin
              if (differ != 0) sb.fail($sformatf("%0d symbols trained after DD_NOW at offset %0d", differ, offset));
              if (train_active) sb.fail("the model still trains after DD_NOW");
            end else begin
              if (differ == 0) sb.fail("no word trained after the restart that followed DD_NOW");
              if (!train_active) sb.fail("the model ended training at the restart after DD_NOW");
            end
          end
          env.words.stop();
        end
      join
      train_close(status, irq, errors, bits);
    endtask

    // Loads of the PRBS counters while locked: PRBS_BITS brought to saturation,
    // a CNT_CLEAR, a forced burst, a load through two byte lanes and a second
    // saturation. Each load also drops the increment due in its own cycle.
    task train_counter_loads();
      int unsigned status;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int per_word = 2 * prm.p;
      use_source("pam4");
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, 0));
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(1200));
        begin
          wait_locked(700);
          wait_words(sb.words + rng.range(5, 30));
          env.write_ok(REG_PRBS_BITS, 32'hFFFF_FFFF - rng.range(per_word, 10 * per_word));
          wait_words(sb.words + 20);
          env.read(REG_PRBS_BITS, bits);
          if (bits != 32'hFFFF_FFFF) sb.fail($sformatf("PRBS_BITS 0x%08h did not saturate", bits));

          env.write(REG_CTRL, CTRL_CNT_CLEAR, 'h1);
          wait_words(sb.words + rng.range(5, 30));
          env.words.corrupt_symbol = rng.range(0, prm.p - 1);
          env.words.corrupt_count = rng.range(8, 2 * prm.p);
          env.words.corrupt_word = env.words.words_driven + 2;
          wait_words(env.words.corrupt_word + 30);
          slicer_catch_up();
          env.read(REG_PRBS_ERRORS, errors);
          if (errors == 0) sb.fail("the forced burst made no PRBS error");

          env.write(REG_PRBS_ERRORS, 32'h00A5_5A00, 'h6);
          wait_words(sb.words + rng.range(5, 30));
          env.write(REG_PRBS_BITS, 32'hFF00_0000 | rng.range(0, 'hFF), 'h9);
          wait_words(sb.words + rng.range(5, 30));
          env.write_ok(REG_PRBS_BITS, 32'hFFFF_FFFF - rng.range(0, 5 * per_word));
          train_traffic();
        end
      join
      train_close(status, irq, errors, bits);
      if (bits != 32'hFFFF_FFFF) sb.fail($sformatf("PRBS_BITS 0x%08h at the end, saturation expected", bits));
    endtask

    task train_regs();
      int unsigned data;
      bit err;
      read_all_documented();

      // field ranges and reserved bits
      illegal(REG_TRAIN, train_value(1, 1, 7, 100));
      illegal(REG_TRAIN, train_value(1, 1, 0, 100));
      illegal(REG_PRBS_POLY, 0);
      illegal(REG_PRBS_POLY, 'h8000_0000);
      illegal(REG_RELOCK, relock_value(0, 10));
      env.write_ok(REG_TRAIN, train_value(1, 0, 8, 0) | 'hFC);
      env.read(REG_TRAIN, data);
      if (data != train_value(1, 0, 8, 0)) sb.fail($sformatf("TRAIN reads 0x%08h, reserved bits kept", data));
      env.write_ok(REG_TRAIN, train_value(0, 1, 255, 65535));
      env.write_ok(REG_PRBS_POLY, 'hFFFF_FFFF);
      env.read(REG_PRBS_POLY, data);
      if (data != 'h7FFF_FFFF) sb.fail($sformatf("PRBS_POLY reads 0x%08h after 0xFFFFFFFF", data));
      env.write_ok(REG_PRBS_POLY, 'h0000_0001);
      env.write_ok(REG_RELOCK, relock_value(65535, 65535));
      env.write_ok(REG_RELOCK, relock_value(1, 0));

      // byte strobes merge before the check
      env.write_err(REG_TRAIN, 'h0000_0300, 'h2, err);
      if (!err) sb.fail("LOCK_RUN 3 through byte lane 1 was accepted");
      env.write_err(REG_PRBS_POLY, 'h0000_0000, 'h1, err);
      if (!err) sb.fail("a PRBS_POLY of zero after the merge was accepted");

      // a write loads a counter, status is read-only, DD_NOW reads 0
      env.write_ok(REG_PRBS_ERRORS, 1);
      env.write_ok(REG_PRBS_BITS, 2);
      env.write_ok(REG_CTRL, CTRL_DD_NOW | CTRL_FREEZE);
      env.read(REG_CTRL, data);
      if (data != CTRL_FREEZE) sb.fail($sformatf("CTRL reads 0x%08h after DD_NOW with FREEZE", data));
      env.write_ok(REG_CTRL, 0);
      env.write_ok(REG_IRQ_ENABLE, IRQ_ALL);
      env.read(REG_IRQ_ENABLE, data);
      if (data != IRQ_ALL) sb.fail($sformatf("IRQ_ENABLE reads 0x%08h after 0x3F", data));
      env.write_ok(REG_IRQ_ENABLE, 0);

      // pending commit refuses the new shadow registers
      env.write_ok(REG_COMMIT, COMMIT_GO);
      env.write_err(REG_TRAIN, train_value(1, 1, 64, 10), 'hF, err);
      if (!err) sb.fail("TRAIN write while a commit is pending was accepted");
      env.write_err(REG_PRBS_POLY, 'h41, 'hF, err);
      if (!err) sb.fail("PRBS_POLY write while a commit is pending was accepted");
      env.write_err(REG_RELOCK, relock_value(3, 3), 'hF, err);
      if (!err) sb.fail("RELOCK write while a commit is pending was accepted");

      // counters are datapath windows
      env.adc.rst_n = 1'b0;
      env.cycles(4);
      env.read_err(REG_PRBS_ERRORS, data, err);
      if (!err || data != 0) sb.fail("PRBS_ERRORS read during rst_n was not refused with zero");
      env.adc.rst_n = 1'b1;
      env.register_reset(3);
      read_all_documented();
    endtask

    // Convergence on a record with training and the start-point search from the
    // reset table (+search=0 leaves the search off, +pointQ=c0,c1,c2,c3,c4,tap
    // writes entry Q first). The MSE over the last quarter against the Wiener
    // MMSE, whether the checker locked and where.
    task converge_train();
      longint total_words;
      longint total;
      longint count;
      real mse_last;
      real mmse;
      real coef[31];
      real tap;
      real gap_db;
      int train_words = 1500;
      int search = 1;
      int relock_win = 16;
      int relock_limit = 400;
      int hold = 64;
      int step_ffe = 10;
      int step_tap = 10;
      int step_lvl = 10;
      int operating_point = 0;
      int points = 6;
      int gear_start = 0;
      int gear_words = 0;
      int gain = 64;
      int unsigned status;
      longint lock_symbol = -1;
      longint symbol_errors;
      void'($value$plusargs("train_words=%d", train_words));
      void'($value$plusargs("operating_point=%d", operating_point));
      void'($value$plusargs("search=%d", search));
      void'($value$plusargs("relock_win=%d", relock_win));
      void'($value$plusargs("relock_limit=%d", relock_limit));
      void'($value$plusargs("hold=%d", hold));
      void'($value$plusargs("step_ffe=%d", step_ffe));
      void'($value$plusargs("step_tap=%d", step_tap));
      void'($value$plusargs("step_lvl=%d", step_lvl));
      void'($value$plusargs("points=%d", points));
      void'($value$plusargs("gear_start=%d", gear_start));
      void'($value$plusargs("gear_words=%d", gear_words));
      void'($value$plusargs("gain=%d", gain));
      use_source("pam4");
      total_words = words_or(((1 << 18) + prm.p - 1) / prm.p);
      total = total_words * prm.p;
      sb.count_errors = 1'b1;
      train_setup(1'b1, train_value(1, 1, 64, train_words), relock_value(relock_win, relock_limit));
      if (search != 0) env.write_ok(REG_SEARCH, search_value(1, points, hold));
      for (int q = 0; q < 8; q++) begin
        string text;
        int coef[5];
        int tap;
        if (!$value$plusargs($sformatf("point%0d=%%s", q), text)) continue;
        if ($sscanf(text, "%d,%d,%d,%d,%d,%d", coef[0], coef[1], coef[2], coef[3], coef[4], tap) != 6) begin
          sb.fail($sformatf("+point%0d=%s is not five coefficients and a DFE tap", q, text));
          continue;
        end
        write_point(q, coef, tap);
        $display("%s: start point %0d written: %0d %0d %0d %0d %0d, DFE tap %0d", name, q, coef[0], coef[1], coef[2],
                 coef[3], coef[4], tap);
      end
      env.write_ok(REG_STEP, step_value(step_ffe, step_tap, step_lvl, 0));
      if (gear_words > 0) env.write_ok(REG_GEAR, gear_value(1, gear_start, gear_words));
      if (gain != 64) env.write_ok(REG_GAIN, gain);
      $display("%s: TRAIN_WORDS %0d, RELOCK %0d words %0d bits, SEARCH %0d POINTS %0d HOLD %0d, STEP %0d %0d %0d, GEAR %0s start %0d words %0d, GAIN %0d",
               name, train_words, relock_win, relock_limit, search, points, hold, step_ffe, step_tap, step_lvl,
               (gear_words > 0) ? "on" : "off", gear_start, gear_words, gain);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(total_words);
        begin
          wait_locked(total_words);
          if (train_locked) lock_symbol = sb.words * prm.p;
          while (!traffic_done) begin
            env.read(REG_SEARCH_STATUS, status);
            env.cycles(rng.range(50, 200));
          end
        end
      join
      env.drain();
      train_report();
      search_report(status);
      $display("%s: first lock seen by symbol %0d of %0d", name, lock_symbol, total);
      env.model_stats(total * 3 / 4, mse_last, symbol_errors, count);
      mmse = env.wiener(coef, tap);
      print_decisions();
      wiener_ber_check(operating_point != 0);
      if (count <= 0 || mmse <= 0.0 || mse_last <= 0.0) begin
        sb.fail($sformatf("model gave no MSE (count %0d, MSE %g, MMSE %g)", count, mse_last, mmse));
        return;
      end
      gap_db = 10.0 * $log10(mse_last / mmse);
      $display("%s: %0s at start point %0d, MSE last quarter %g over %0d symbols, Wiener MMSE %g, %.2f dB %0s (limit 1 dB above)",
               name, (train_locks > 0) ? "locked" : "never locked", (status >> 4) & 7, mse_last, count, mmse,
               (gap_db < 0.0) ? -gap_db : gap_db, (gap_db < 0.0) ? "below" : "above");
      $display("%s: symbol error ratio last quarter %.3e (%0d of %0d)", name, real'(symbol_errors) / count,
               symbol_errors, count);
      $display("%s: the final coefficients and DFE tap with ideal feedback are %.2f dB above the Wiener MMSE", name,
               10.0 * $log10(env.wiener_state_mse() / mmse));
      if (train_locks == 0) sb.fail("the PRBS checker never locked");
      // At the operating point a lost lock is a dropped link.
      if (operating_point != 0 && train_losses > 0) begin
        sb.fail($sformatf("the PRBS checker lost the lock after it first locked (%0d losses)", train_losses));
      end
      if (gap_db > 1.0) sb.fail($sformatf("MSE is %.2f dB above the Wiener MMSE, limit 1 dB", gap_db));
    endtask

    // PRECONDITIONER
    // Each segment starts with a commit, whose flagged word restarts the
    // estimation, and runs three windows of LMS so that the coefficients of its
    // own input are in effect for its last window. The scoreboard compares every
    // word with the model, and the readback after each segment compares the
    // adaptive state. The checks below confirm that each segment reached the
    // branch of the coefficient computation it is meant for.
    int precond_h[3];

    task precond_segment(string label, int gain, bit dc, longint count);
      int unsigned values[$];
      env.write_ok(REG_GAIN, gain);
      env.write_ok(REG_DC, dc_value(dc, 12));
      commit_with_traffic(COMMIT_GO, count);
      env.drain();
      tme_model_precond_state(precond_h);
      $display("%s: %s, coefficients %0d %0d %0d", name, label, precond_h[0], precond_h[1], precond_h[2]);
      checkpoint(values);
    endtask

    // Frequency response of the filter at 0, a quarter and a half of the sample
    // rate of its lag, which must never be negative.
    function void precond_check_shape(string label);
      int at_zero = precond_h[0] + 2 * precond_h[1] + 2 * precond_h[2];
      int at_quarter = precond_h[0] - 2 * precond_h[2];
      int at_half = precond_h[0] - 2 * precond_h[1] + 2 * precond_h[2];
      if (at_zero < 0 || at_quarter < 0 || at_half < 0) begin
        sb.fail($sformatf("%s: the filter is negative (%0d, %0d, %0d at 0, 1/4, 1/2)", label, at_zero, at_quarter,
                          at_half));
      end
    endfunction

    task precond_edges();
      longint segment = words_or(800);
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 0));
      env.words.source.use_pattern("zero");
      precond_segment("all-zero input", 64, 1'b1, segment);
      if (precond_h[0] != 256 || precond_h[1] != 0 || precond_h[2] != 0) sb.fail("all-zero input: not unity");

      env.words.source.use_pattern("constant");
      precond_segment("constant input, DC removal off", 64, 1'b0, segment);
      if (precond_h[0] != 256 || precond_h[1] != 0 || precond_h[2] != 0) sb.fail("constant input: not unity");

      env.words.source.use_pattern("pam4");
      precond_segment("white PAM4", 64, 1'b1, segment);
      if (precond_h[0] < 64 || precond_h[0] > 512 || precond_h[1] < -32 || precond_h[1] > 32) begin
        sb.fail("white PAM4: coefficients far from a scaled identity");
      end
      precond_check_shape("white PAM4");

      if (record == "") begin
        sb.fail("precond_edges needs a record with a spectral null");
        return;
      end
      env.words.source.use_record(record);
      precond_segment("record at an eighth of the gain", 8, 1'b1, segment);
      if (precond_h[0] != 8191) sb.fail("record at an eighth of the gain: h0 did not reach its range");
      precond_check_shape("record at an eighth of the gain");

      env.words.source.use_record(record);
      precond_segment("record at unity gain", 64, 1'b1, segment);
      if (precond_h[0] <= 512 || precond_h[0] >= 8191 || precond_h[1] >= 0) begin
        sb.fail("record at unity gain: no boost of the null");
      end
      precond_check_shape("record at unity gain");
    endtask

    // A level step after the estimate: freeze, then a commit that raises the
    // gain. Both restart the estimation, so the words after them use unity until
    // two windows of the new level have been seen, and the loop stays stable.
    task precond_restart();
      longint lead_words = words_or(1500);
      int unsigned values[$];
      longint mse_count;
      longint errors;
      real mse_before;
      real mse;
      env.words.source.use_pattern("spread");
      env.write_ok(REG_GAIN, 48);
      env.write_ok(REG_STEP, step_value(8, 8, 8, 0));
      commit_with_traffic(COMMIT_GO, lead_words);
      env.drain();
      env.model_stats(sb.words * prm.p - 300 * prm.p, mse_before, errors, mse_count);
      $display("%s: before the step, MSE %g, %0d symbol errors in %0d", name, mse_before, errors, mse_count);
      if (errors != 0) sb.fail("the loop had not settled before the step");
      tme_model_precond_state(precond_h);
      $display("%s: before the step, coefficients %0d %0d %0d", name, precond_h[0], precond_h[1], precond_h[2]);
      if (precond_h[0] == 256 && precond_h[1] == 0) sb.fail("no estimate was in effect before the step");

      env.write_ok(REG_CTRL, CTRL_FREEZE);
      play_words(20);
      env.drain();
      tme_model_precond_state(precond_h);
      if (precond_h[0] != 256 || precond_h[1] != 0 || precond_h[2] != 0) sb.fail("a frozen word did not restart");
      env.write_ok(REG_CTRL, 0);

      env.write_ok(REG_GAIN, 64);
      commit_with_traffic(COMMIT_GO, 300);
      env.drain();
      tme_model_precond_state(precond_h);
      if (precond_h[0] != 256 || precond_h[1] != 0 || precond_h[2] != 0) begin
        sb.fail("the gain commit did not restart the estimation");
      end
      play_words(1000);
      env.drain();
      tme_model_precond_state(precond_h);
      $display("%s: after the step, coefficients %0d %0d %0d", name, precond_h[0], precond_h[1], precond_h[2]);
      checkpoint(values);
      env.model_stats(sb.words * prm.p - 300 * prm.p, mse, errors, mse_count);
      $display("%s: after the step, MSE %g, %0d symbol errors in %0d", name, mse, errors, mse_count);
      // The FFE takes the gain step back out, so the noise at the slicer returns
      // to its level before the step.
      if (mse <= 0.0 || mse_before <= 0.0) sb.fail("the model gave no MSE around the step");
      else if (mse > 1.5 * mse_before || errors != 0) begin
        sb.fail($sformatf("MSE %g and %0d symbol errors after the step against %g before it", mse, errors, mse_before));
      end
    endtask

    // From the Wiener point. A first pass of the record gives the Wiener solution
    // with every coefficient inside the coefficient range. rst_n then restarts the
    // record, which plays again from that point with decision-directed adaptation
    // at the reset steps, and the last quarter must stay within 1 dB of the MMSE.
    task converge_optimum();
      longint total_words;
      longint total;
      longint count;
      longint symbol_errors;
      real coef[31];
      real tap;
      real limited_mse;
      real start_mmse;
      real mse_last;
      real mmse;
      real gap_db;
      int tap_init;
      use_source("pam4");
      total_words = words_or(((1 << 18) + prm.p - 1) / prm.p);
      total = total_words * prm.p;
      play_words(total_words);
      env.drain();
      start_mmse = env.wiener(coef, tap);
      limited_mse = env.wiener_limited(coef, tap);
      if (start_mmse <= 0.0 || limited_mse <= 0.0) begin
        sb.fail($sformatf("first pass gave no Wiener solution (MMSE %g, limited %g)", start_mmse, limited_mse));
        return;
      end
      $display("%s: first pass, Wiener MMSE %g, within the coefficient range %g (%.2f dB above)", name, start_mmse,
               limited_mse, 10.0 * $log10(limited_mse / start_mmse));

      // second pass from the limited Wiener point
      env.datapath_reset(2);
      env.words.source.use_record(env.words.source.path);
      sb.count_errors = 1'b1;
      for (int j = 0; j < prm.ntaps; j++) begin
        int value = $rtoi(coef[j] + ((coef[j] < 0.0) ? -0.5 : 0.5));
        env.write_ok(REG_COEF_INIT + 4 * j, pair_value(value, 0));
      end
      tap_init = $rtoi(tap + ((tap < 0.0) ? -0.5 : 0.5));
      env.write_ok(REG_TAP_INIT, pair_value(tap_init, 0));
      $display("%s: start point written, centre taps %0d %0d %0d %0d %0d, DFE tap %0d", name,
               $rtoi(coef[prm.ntaps / 2 - 2]), $rtoi(coef[prm.ntaps / 2 - 1]), $rtoi(coef[prm.ntaps / 2]),
               $rtoi(coef[prm.ntaps / 2 + 1]), $rtoi(coef[prm.ntaps / 2 + 2]), tap_init);
      commit_with_traffic(COMMIT_GO | COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL, total_words);
      env.drain();

      env.model_stats(total * 3 / 4, mse_last, symbol_errors, count);
      mmse = env.wiener(coef, tap);
      print_decisions();
      if (count <= 0 || mmse <= 0.0 || mse_last <= 0.0) begin
        sb.fail($sformatf("model gave no MSE (count %0d, MSE %g, MMSE %g)", count, mse_last, mmse));
        return;
      end
      gap_db = 10.0 * $log10(mse_last / mmse);
      $display("%s: MSE last quarter %g over %0d symbols, Wiener MMSE %g, %.2f dB above (limit 1 dB)", name,
               mse_last, count, mmse, gap_db);
      $display("%s: symbol error ratio last quarter %.3e (%0d of %0d)", name, real'(symbol_errors) / count,
               symbol_errors, count);
      $display("%s: the final coefficients and DFE tap with ideal feedback are %.2f dB above the Wiener MMSE", name,
               10.0 * $log10(env.wiener_state_mse() / mmse));
      if (gap_db > 1.0) sb.fail($sformatf("MSE is %.2f dB above the Wiener MMSE, limit 1 dB", gap_db));
    endtask

    // Bit error ratio of the Wiener equalizer with ideal feedback over the record just run,
    // counted as the record generator counts it when it chooses the OSNR. At an operating
    // point it must lie in [1e-4, 5e-4].
    task wiener_ber_check(bit operating_point);
      longint start_up = 1 << 13;  // symbols, as START_UP_SYMBOLS of tme_channel.py
      real thresholds[3];
      longint bit_errors;
      longint bits;
      real ber;
      ber = tme_model_wiener_ber(start_up, thresholds, bit_errors, bits);
      $display("%s: Wiener BER %.3e (%0d of %0d bits from symbol %0d), thresholds %.1f %.1f %.1f", name, ber,
               bit_errors, bits, start_up, thresholds[0], thresholds[1], thresholds[2]);
      if (!operating_point) return;
      if (bits <= 0) sb.fail("the Wiener path counted no bits");
      else if (ber < 1.0e-4 || ber > 5.0e-4)
        sb.fail($sformatf("Wiener BER %.3e lies outside the operating-point window 1e-4 to 5e-4", ber));
    endtask

    // START-POINT SEARCH
    // The scoreboard checks every SEARCH_STATUS read against the model. The
    // tests below add checks on the fields of the design's own reads.
    int search_point;
    int search_cur;
    int search_last;
    int search_tried;
    int search_cur_at_lock;
    longint search_loads;

    function void search_update();
      env.search_state(search_point, search_cur, search_last, search_tried, search_cur_at_lock, search_loads);
    endfunction

    // Closing lines of the search.
    function void search_report(int unsigned status);
      search_update();
      $display("%s: SEARCH_STATUS 0x%05h: point %0d, last locked %0d, %0d tried, search word %0d, locked %0d", name,
               status, status & 7, (status >> 4) & 7, (status >> 8) & 'hFF, (status >> 16) & 1, (status >> 17) & 1);
      $display("%s: model point %0d, current %0d, last locked %0d, %0d tried, %0d loads", name, search_point,
               search_cur, search_last, search_tried, search_loads);
    endfunction

    // Entry q of the table from five coefficients and a DFE tap.
    task write_point(int q, int coef[5], int tap);
      int unsigned words[3];
      start_point_words(coef, tap, words);
      for (int k = 0; k < 3; k++) env.write_ok(REG_SP + 16 * q + 4 * k, words[k]);
    endtask

    // A unity point or a point of zero taps, which decides every symbol as 2 and
    // never locks a PRBS checker.
    task write_simple_point(int q, bit unity, int tap = 0);
      int coef[5] = '{0, 0, 0, 0, 0};
      if (unity) coef[2] = 1 << (prm.coef_w - 2);
      write_point(q, coef, tap);
    endtask

    task search_setup(bit pam4, int points, int hold, int lock_run, int train_words = 0,
                      int unsigned relock = relock_value(16, 400));
      train_setup(pam4, train_value(1, 1, lock_run, train_words), relock);
      env.write_ok(REG_SEARCH, search_value(1, points, hold));
    endtask

    task read_search(output int unsigned status);
      env.read(REG_SEARCH_STATUS, status);
    endtask

    // Plays words until the model locks or the limit, reading SEARCH_STATUS now
    // and then. The model takes the search rules of a word by the time it
    // reaches the slicer, so the state is read 20 cycles after the lock. It
    // returns the point that locked and the current point just before the
    // lock load, or -1 for a lock that loaded no point.
    task search_until_locked(longint limit_words, output bit locked, output int cur_at_lock,
                             output int last_at_lock);
      int unsigned status;
      longint start = sb.words;
      longint locks_before;
      train_update();
      locks_before = train_locks;
      locked = 1'b0;
      cur_at_lock = -1;
      last_at_lock = -1;
      while (!traffic_done && sb.words < start + limit_words) begin
        env.cycles(1);
        train_update();
        if (train_locks > locks_before) begin
          // The MLSE model counts a lock when the decisions are complete, a
          // window and the slicer delay before the search state takes it.
          env.cycles(prm.mlse ? 20 + prm.mlse_win + 17 : 20);
          search_update();
          locked = 1'b1;
          cur_at_lock = search_cur_at_lock;
          last_at_lock = search_last;
          return;
        end
        if (rng.chance(3)) read_search(status);
      end
    endtask

    // Only the last of four points locks. The search steps through the three
    // before it, wrapping as often as the 512 cycles after the restart take.
    // The first lock and every later one must be at point 3.
    task search_last_point();
      int unsigned status;
      int unsigned values[$];
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      use_source("pam4");
      sb.count_errors = 1'b1;
      search_setup(1'b1, 4, 40, 64);
      for (int q = 0; q < 3; q++) write_simple_point(q, 1'b0, 10 * q);
      write_simple_point(3, 1'b1);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(1200));
        begin
          env.wait_not_pending();
          search_until_locked(1100, locked, cur_at_lock, last_at_lock);
          poll_status(4);
          checkpoint(values);
          train_traffic();
        end
      join
      env.drain();
      read_search(status);
      train_report();
      search_report(status);
      if (!locked) sb.fail("no lock within the run");
      if (last_at_lock != 3) sb.fail($sformatf("the lock took point %0d, only point 3 can lock", last_at_lock));
      // The record wraps after 655 words, which loses the lock, and the relock
      // starts from the point that last locked.
      if (train_locks == 0) sb.fail("no lock");
      if (((status >> 4) & 7) != 3) sb.fail($sformatf("SEARCH_STATUS shows point %0d as locked", (status >> 4) & 7));
      if (((status >> 8) & 'hFF) < 4) sb.fail($sformatf("%0d points tried, at least four", (status >> 8) & 'hFF));
      if ((status & (1 << 17)) == 0) sb.fail("SEARCH_STATUS does not show the lock");
    endtask

    // No point locks: the search wraps, adaptation stays held and threshold
    // control opens no window. Every snapshot shows a table entry and the
    // level registers.
    task search_none();
      int unsigned status;
      int unsigned values[$];
      int unsigned irq;
      int points_seen[8];
      int wraps = 0;
      int previous_point = -1;
      int tap;
      use_source("pam4");
      search_setup(1'b1, 3, 30, 64);
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW | IRQ_LOCK);
      for (int q = 0; q < 3; q++) write_simple_point(q, 1'b0, 40 * q - 40);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(1500));
        begin
          env.wait_not_pending();
          while (!traffic_done) begin
            env.cycles(rng.range(5, 40));
            read_search(status);
            if (int'(status & 7) != previous_point) begin
              if (previous_point >= 0 && int'(status & 7) < previous_point) wraps++;
              previous_point = status & 7;
            end
            if (rng.chance(25)) begin
              checkpoint(values);
              tap = int'(signed'(values[0][15:0]));
              if (tap != -40 && tap != 0 && tap != 40) sb.fail($sformatf("DFE tap %0d is no table entry", tap));
              if (values[1] != reset_field(REG_LEVEL01) || values[2] != reset_field(REG_LEVEL23)) begin
                sb.fail($sformatf("levels 0x%08h 0x%08h moved while held", values[1], values[2]));
              end
              if (values[3] != reset_field(REG_THR01) || values[4] != reset_field(REG_THR2)) begin
                sb.fail($sformatf("thresholds 0x%08h 0x%08h moved while held", values[3], values[4]));
              end
              for (int j = 0; j < prm.ntaps; j++) begin
                if (values[5 + j] != 0 && sb.words > 40) sb.fail($sformatf("COEF_RB_%0d 0x%08h, every entry is zero", j,
                                                                            values[5 + j]));
              end
            end
          end
        end
      join
      env.drain();
      read_search(status);
      env.read(REG_IRQ_STATUS, irq);
      train_report();
      search_report(status);
      $display("%s: the point in use wrapped %0d times in the reads", name, wraps);
      if (train_locks != 0) sb.fail("a checker lock on points of zero taps");
      if ((irq & (IRQ_WINDOW | IRQ_LOCK)) != 0) sb.fail($sformatf("IRQ_STATUS 0x%02h shows a window or a lock", irq));
      if (wraps == 0) sb.fail("the search never wrapped");
      if (((status >> 8) & 'hFF) <= 3) sb.fail($sformatf("%0d points tried, the search did not wrap",
                                                         (status >> 8) & 'hFF));
      if ((status & (1 << 16)) == 0) sb.fail("the last word was no search word");
    endtask

    // The shortest legal hold in NRZ at P = 8 with the longest lock run, where
    // the lock run ends after the next point has been loaded. The lock must
    // load the point whose decisions locked, and the equalizer then trains
    // from it. In the MLSE build a search word locks only with the point that
    // is current after it, so there the lock must come before the next load.
    task search_short_hold();
      int unsigned status;
      int unsigned values[$];
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      int hold;
      int centre;
      hold = hold_min(255, prm.p);
      use_source("nrz");
      sb.count_errors = 1'b1;
      sb.pam4 = 1'b0;
      search_setup(1'b0, 3, hold, 255);
      write_simple_point(0, 1'b0);
      write_simple_point(1, 1'b1);
      write_simple_point(2, 1'b0);
      $display("%s: HOLD %0d words, LOCK_RUN 255, P %0d", name, hold, prm.p);
      env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_LVL);
      fork
        play_words(words_or(2500));
        begin
          env.wait_not_pending();
          search_until_locked(2400, locked, cur_at_lock, last_at_lock);
          $display("%s: lock with point %0d locked and point %0d current", name, last_at_lock, cur_at_lock);
          wait_words(sb.words + 60);
          checkpoint(values);
          train_traffic();
        end
      join
      env.drain();
      read_search(status);
      train_report();
      search_report(status);
      if (!locked) begin
        sb.fail("no lock within the run");
        return;
      end
      if (last_at_lock != 1) sb.fail($sformatf("the lock took point %0d, only point 1 can lock", last_at_lock));
      if (prm.mlse) begin
        if (cur_at_lock != last_at_lock) begin
          sb.fail($sformatf("the lock took point %0d with point %0d current", last_at_lock, cur_at_lock));
        end
      end else if (cur_at_lock == last_at_lock) begin
        sb.fail("the lock came before the next point was loaded, the case was not reached");
      end
      centre = (prm.ntaps - 1) / 2;
      if (int'(signed'(values[5 + centre][15:0])) < (1 << (prm.coef_w - 3))) begin
        sb.fail($sformatf("cursor tap 0x%08h after the lock, point 1 is unity", values[5 + centre]));
      end
    endtask

    // A burst loses the lock, and the search then loads the point that last
    // locked before any other.
    task search_relock();
      int unsigned status;
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      int tried_at_loss;
      longint losses_before;
      use_source("pam4");
      sb.count_errors = 1'b1;
      search_setup(1'b1, 4, 40, 32, 0, relock_value(4, 50));
      write_simple_point(0, 1'b0);
      write_simple_point(1, 1'b0, 30);
      write_simple_point(2, 1'b1);
      write_simple_point(3, 1'b0, -30);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(1400));
        begin
          env.wait_not_pending();
          search_until_locked(1000, locked, cur_at_lock, last_at_lock);
          if (!locked || last_at_lock != 2) sb.fail($sformatf("first lock %0d at point %0d, point 2 expected", locked,
                                                              last_at_lock));
          wait_words(sb.words + rng.range(2, 20));
          train_update();
          losses_before = train_losses;
          env.words.corrupt_symbol = rng.range(0, prm.p - 1);
          env.words.corrupt_count = rng.range(8 * prm.p, 10 * prm.p);
          env.words.corrupt_word = env.words.words_driven + 2;
          $display("%s: %0d samples forced from symbol %0d of word %0d", name, env.words.corrupt_count,
                   env.words.corrupt_symbol, env.words.corrupt_word);
          while (train_losses == losses_before && !traffic_done) begin
            env.cycles(1);
            train_update();
          end
          search_update();
          tried_at_loss = search_tried;
          search_until_locked(1000, locked, cur_at_lock, last_at_lock);
          $display("%s: %0d points tried at the loss, %0d at the relock", name, tried_at_loss, search_tried);
          if (!locked) sb.fail("no relock after the loss");
          else begin
            if (last_at_lock != 2) sb.fail($sformatf("relock at point %0d, point 2 last locked", last_at_lock));
            if (search_tried != tried_at_loss + 1) begin
              sb.fail($sformatf("%0d loads between the loss and the relock, the first must be point 2",
                                search_tried - tried_at_loss));
            end
          end
          train_traffic();
        end
      join
      env.drain();
      read_search(status);
      train_report();
      search_report(status);
      if (train_losses == 0) sb.fail("the burst did not lose the lock");
      if (((status >> 4) & 7) != 2) sb.fail($sformatf("SEARCH_STATUS shows point %0d as locked", (status >> 4) & 7));
    endtask

    // Commits in the middle of a search. One changes the table and reloads
    // the FFE, which the point overwrites, and keeps the search. The next
    // changes SEARCH, which starts it again from entry 0.
    task search_commit();
      int unsigned status;
      int unsigned values[$];
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      int tried_before;
      int cur_before;
      int coef[5] = '{0, 0, 0, 0, 0};
      use_source("pam4");
      sb.count_errors = 1'b1;
      search_setup(1'b1, 5, 40, 64);
      for (int q = 0; q < 4; q++) write_simple_point(q, 1'b0, 8 * q);
      write_simple_point(4, 1'b1);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(2200));
        begin
          env.wait_not_pending();
          wait_words(sb.words + rng.range(90, 130));
          search_update();
          tried_before = search_tried;
          cur_before = search_cur;
          coef[0] = 3;
          for (int q = 0; q < 4; q++) write_point(q, coef, -8 * q);
          env.commit(COMMIT_RELOAD_FFE);
          poll_status(2);
          read_search(status);
          wait_words(sb.words + 30);
          checkpoint(values);
          search_update();
          $display("%s: table commit with %0d tried and point %0d current, now %0d tried and point %0d", name,
                   tried_before, cur_before, search_tried, search_cur);
          if (search_tried < tried_before) sb.fail("a commit of the table alone restarted the search");
          if (values[5 + (prm.ntaps - 1) / 2] == (1 << (prm.coef_w - 2)) && search_cur != 4) begin
            sb.fail("the FFE reload of the commit was not overwritten by the point");
          end

          wait_words(sb.words + rng.range(20, 60));
          env.write_ok(REG_SEARCH, search_value(1, 5, 41));
          env.commit();
          env.cycles(20);
          read_search(status);
          search_update();
          $display("%s: after the SEARCH commit %0d tried, point %0d current", name, search_tried, search_cur);
          if (search_tried > 1 || search_cur != 0) sb.fail("a commit of SEARCH did not restart the search at entry 0");
          search_until_locked(1800, locked, cur_at_lock, last_at_lock);
          if (!locked || last_at_lock != 4) sb.fail($sformatf("lock %0d at point %0d, point 4 expected", locked,
                                                              last_at_lock));
          train_traffic();
        end
      join
      env.drain();
      read_search(status);
      train_report();
      search_report(status);
    endtask

    // An access in the first cycle after a reset, to the search registers.
    task search_access(int idle);
      int unsigned data;
      bit err;
      case (rng.range(0, 3))
        0: env.bus.transfer(1'b0, REG_SEARCH_STATUS, 0, 0, data, err, idle);
        1: env.bus.transfer(1'b0, REG_SEARCH, 0, 0, data, err, idle);
        2: env.bus.transfer(1'b0, REG_SP + 16 * rng.range(0, 7) + 4 * rng.range(0, 2), 0, 0, data, err, idle);
        default: env.bus.transfer(1'b0, REG_STATUS, 0, 0, data, err, idle);
      endcase
    endtask

    // One reset in the middle of a search, with the access phase of a transfer
    // in the first cycle after it ends.
    task search_reset_pulse(bit datapath);
      longint start;
      int length;
      int unsigned data;
      bit err;
      start = sb.cycle;
      length = rng.range(2, 12);
      env.words.force_cycle = start + length;
      if (datapath) env.adc.rst_n = 1'b0;
      else env.apb.presetn = 1'b0;
      if (datapath) begin
        env.bus.transfer(1'b0, REG_SEARCH_STATUS, 0, 0, data, err, 0);
        if (!err || data != 0) sb.fail("SEARCH_STATUS read during rst_n was not refused with zero");
      end
      while (sb.cycle < start + length - 1) env.cycles(1);
      if (rng.chance(50)) begin
        fork
          search_access(0);
          begin
            env.cycles(1);
            env.adc.rst_n = 1'b1;
            env.apb.presetn = 1'b1;
          end
        join
      end else begin
        env.cycles(1);
        env.adc.rst_n = 1'b1;
        env.apb.presetn = 1'b1;
        search_access(0);
      end
    endtask

    // rst_n or presetn alone in the middle of a search. After rst_n the active
    // configuration is the default, so no search runs until a commit restores
    // the shadow registers. After presetn the shadow registers are at their
    // reset values and the search runs on with its active table.
    task search_reset(bit datapath);
      int unsigned status;
      int unsigned data;
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      int tried_before;
      use_source("pam4");
      sb.count_errors = 1'b0;
      search_setup(1'b1, 4, 40, 64);
      for (int q = 0; q < 3; q++) write_simple_point(q, 1'b0, 5 * q);
      write_simple_point(3, 1'b1);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(2000));
        begin
          env.wait_not_pending();
          wait_words(sb.words + rng.range(60, 200));
          search_update();
          tried_before = search_tried;
          search_reset_pulse(datapath);
          wait_words(sb.words + 40);
          read_search(status);
          env.read(REG_SEARCH, data);
          search_update();
          $display("%s: %0d tried before the reset, %0d after, SEARCH reads 0x%08h", name, tried_before,
                   search_tried, data);
          if (datapath) begin
            if (data != search_value(1, 4, 40)) sb.fail("rst_n changed the SEARCH shadow register");
            if ((status & (1 << 16)) != 0 || search_tried != 0) sb.fail("a search ran after rst_n without a commit");
            env.commit();
          end else begin
            if (data != search_value(0, 6, 64)) sb.fail("presetn left the SEARCH shadow register");
            env.read(REG_SP + 16 * 3 + 4, data);
            if (data != reset_field(REG_SP + 16 * 3 + 4)) sb.fail("presetn left the start-point table");
            if (search_tried < tried_before) sb.fail("presetn restarted the search");
          end
          search_until_locked(1700, locked, cur_at_lock, last_at_lock);
          if (!locked || last_at_lock != 3) sb.fail($sformatf("lock %0d at point %0d, point 3 expected", locked,
                                                              last_at_lock));
          train_traffic();
        end
      join
      env.drain();
      read_search(status);
      train_report();
      search_report(status);
      $display("%s: %0d words and %0d register accesses in the first cycle after a reset", name,
               sb.words_after_reset, sb.accesses_after_reset);
      if (sb.accesses_after_reset == 0) sb.fail("no register access in the first cycle after the reset");
      if (datapath && sb.words_after_reset == 0) sb.fail("no word in the first cycle after rst_n");
    endtask

    task search_reset_datapath();
      search_reset(1'b1);
    endtask

    task search_reset_register();
      search_reset(1'b0);
    endtask

    // Threshold control during and after a search from the reset table on a
    // record that locks only at a later point. t_2 starts above L_3, so the
    // first window result must clamp it. Every snapshot after the first window
    // must keep the thresholds ordered, at least one bin apart and strictly
    // between the level targets of the same snapshot.
    task search_thresholds();
      int unsigned values[$];
      int unsigned status;
      int thr[3];
      int level[4];
      int checked = 0;
      int unsigned irq;
      bit locked;
      int cur_at_lock;
      int last_at_lock;
      use_source("pam4");
      search_setup(1'b1, 6, 64, 64, 1500);
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW | IRQ_LOCK);
      env.write_ok(REG_THR2, pair_value(scaled(400, prm.adc_w), 0));
      env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_LVL);
      fork
        play_words(words_or(2600));
        begin
          env.wait_not_pending();
          search_until_locked(2000, locked, cur_at_lock, last_at_lock);
          do begin
            env.cycles(10);
            env.read(REG_IRQ_STATUS, irq);
          end while (!traffic_done && (irq & IRQ_WINDOW) == 0);
          env.cycles(2);
          while (!traffic_done) begin
            checkpoint(values);
            level[0] = low_field(values[1]);
            level[1] = high_field(values[1]);
            level[2] = low_field(values[2]);
            level[3] = high_field(values[2]);
            split_thresholds(values[3], values[4], thr);
            checked++;
            for (int i = 0; i < 3; i++) begin
              if (thr[i] <= level[i] || thr[i] >= level[i + 1]) begin
                sb.fail($sformatf("t_%0d %0d outside its levels %0d and %0d", i, thr[i], level[i], level[i + 1]));
              end
            end
            if (thr[1] - thr[0] < 4 || thr[2] - thr[1] < 4) begin
              sb.fail($sformatf("thresholds %0d %0d %0d closer than one bin", thr[0], thr[1], thr[2]));
            end
            env.cycles(rng.range(20, 120));
          end
        end
      join
      env.drain();
      env.read(REG_IRQ_STATUS, irq);
      read_search(status);
      train_report();
      search_report(status);
      $display("%s: lock at point %0d, %0d snapshots checked, IRQ_STATUS 0x%02h", name, last_at_lock, checked, irq);
      if (!locked) sb.fail("no lock within the run");
      if ((irq & IRQ_WINDOW) == 0) sb.fail("no threshold window closed");
    endtask

    // With SEARCH.EN held by the slicer every active threshold of a window's
    // result is clamped between its levels, whatever their order. The first
    // publish must equal min(max(t_i + m_i, L_i + 1), L_(i+1) - 1) for moves
    // m_i within ATC.STEP, and the run then goes on to its end. +levels=equal
    // gives L_1 = L_2, and +levels=crossed gives L_1 above L_2.
    task search_clamp();
      int level[4] = '{-384, 100, 100, 384};
      int start[3] = '{200, 210, 256};
      int step = 1;
      int thr[3];
      int low, high;
      int unsigned data;
      int unsigned pair;
      int unsigned single;
      bit err;
      longint limit;
      longint begun;
      string levels;
      if (!$value$plusargs("levels=%s", levels)) levels = "equal";
      if (levels == "crossed") begin
        level[1] = 300;
        start[0] = 150;
        start[1] = 200;
      end else if (levels != "equal") begin
        $fatal(1, "unknown +levels=%s", levels);
      end
      use_source("pam4");
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 0, 0, 0, 1));
      env.write_ok(REG_LEVEL01, pair_value(level[0], level[1]));
      env.write_ok(REG_LEVEL23, pair_value(level[2], level[3]));
      env.write_ok(REG_THR01, pair_value(start[0], start[1]));
      env.write_ok(REG_THR2, pair_value(start[2], 0));
      env.write_ok(REG_ATC, atc_value(12, 0, 0, step));
      env.write_ok(REG_SEARCH, search_value(1, 6, 64));
      env.write_ok(REG_IRQ_ENABLE, IRQ_WINDOW);
      env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_LVL);
      limit = 4 * ((longint'(1) << 12) / prm.p + 200);
      fork
        play_words(words_or(1200));
        begin
          env.wait_not_pending();

          // The next window cannot publish within 70 cycles of this one, so a
          // snapshot taken at once holds the first result.
          begun = sb.cycle;
          do begin
            env.bus.transfer(1'b0, REG_IRQ_STATUS, 0, 0, data, err, 0);
          end while ((data & IRQ_WINDOW) == 0 && sb.cycle - begun < limit && !traffic_done);
          if ((data & IRQ_WINDOW) == 0) begin
            sb.fail($sformatf("no threshold window closed in %0d cycles", limit));
          end else begin
            env.bus.transfer(1'b1, REG_SNAP, 1, 'hF, data, err, 0);
            if (err) sb.fail("the snapshot write was refused");
            env.read(REG_THR01_RB, pair);
            env.read(REG_THR2_RB, single);
            split_thresholds(pair, single, thr);
            for (int i = 0; i < 3; i++) begin
              low = clamp_between(start[i] - step, level[i], level[i + 1]);
              high = clamp_between(start[i] + step, level[i], level[i + 1]);
              if (thr[i] < low || thr[i] > high) begin
                sb.fail($sformatf("first publish t_%0d %0d, the clamp between %0d and %0d gives %0d to %0d", i,
                                  thr[i], level[i], level[i + 1], low, high));
              end
            end
            $display("%s: levels %0d %0d %0d %0d, thresholds %0d %0d %0d, first publish %0d %0d %0d", name,
                     level[0], level[1], level[2], level[3], start[0], start[1], start[2], thr[0], thr[1],
                     thr[2]);
          end
        end
      join
      env.drain();
      env.read(REG_IRQ_STATUS, data);
      $display("%s: IRQ_STATUS 0x%02h at the end", name, data);
    endtask

    function int clamp_between(int value, int low_level, int high_level);
      if (value < low_level + 1) value = low_level + 1;
      if (value > high_level - 1) value = high_level - 1;
      return value;
    endfunction

    // Field ranges of the search registers and the cross check of HOLD and LOCK_RUN.
    task search_regs();
      int unsigned data;
      bit err;
      int minimum;
      int unmapped_table[] = '{'h40C, 'h47C, 'h480, 'h4FC};
      read_all_documented();
      minimum = hold_min(64, prm.p);
      illegal(REG_SEARCH, search_value(1, 0, 64));
      illegal(REG_SEARCH, search_value(1, 9, 64));
      illegal(REG_SEARCH, search_value(1, 6, minimum - 1));
      env.write_ok(REG_SEARCH, search_value(1, 8, minimum) | 'hF0FE);
      env.read(REG_SEARCH, data);
      if (data != search_value(1, 8, minimum)) sb.fail($sformatf("SEARCH reads 0x%08h, reserved bits kept", data));
      illegal(REG_TRAIN, train_value(1, 1, 64 + prm.p, 100));
      env.write_ok(REG_TRAIN, train_value(1, 1, 64 - prm.p + 1 > 8 ? 64 - prm.p + 1 : 8, 100));
      env.write_ok(REG_SEARCH, search_value(0, 1, 65535));
      env.write_ok(REG_TRAIN, train_value(1, 1, 255, 100));
      illegal(REG_SEARCH, search_value(0, 1, hold_min(255, prm.p) - 1));

      // table fields
      illegal(REG_SP, pair_value(1 << (prm.coef_w - 1), 0));
      illegal(REG_SP + 4, pair_value(0, -(1 << (prm.coef_w - 1)) - 1));
      illegal(REG_SP + 8, pair_value(0, 512));
      env.write_ok(REG_SP + 16 * 7 + 8, pair_value(-(1 << (prm.coef_w - 1)), -512));
      env.write_err(REG_SP + 8, 'h0200_0000, 'h8, err);
      if (!err) sb.fail("a DFE tap of 512 through byte lane 3 was accepted");
      illegal(REG_SEARCH_STATUS, 0);
      foreach (unmapped_table[i]) begin
        env.read_err(unmapped_table[i], data, err);
        if (!err) sb.fail($sformatf("read of unmapped 0x%03h completed", unmapped_table[i]));
      end

      // pending commit refuses the table
      env.write_ok(REG_COMMIT, COMMIT_GO);
      env.write_err(REG_SP + 16 * 2, 0, 'hF, err);
      if (!err) sb.fail("a table write while a commit is pending was accepted");
      env.write_err(REG_SEARCH, search_value(1, 3, 100), 'hF, err);
      if (!err) sb.fail("a SEARCH write while a commit is pending was accepted");

      // no word comes, so rst_n cancels the pending commit

      env.adc.rst_n = 1'b0;
      env.cycles(4);
      env.read_err(REG_SEARCH_STATUS, data, err);
      if (!err || data != 0) sb.fail("SEARCH_STATUS read during rst_n was not refused with zero");
      env.read_err(REG_SP, data, err);
      if (err) sb.fail("a table read during rst_n was refused, the table is a shadow array");
      env.adc.rst_n = 1'b1;
      env.register_reset(3);
      read_all_documented();
    endtask

    // HOLD against LOCK_RUN at the edge of the refusal, for lock runs on and off
    // a multiple of P and at the ends of the field. The minimum comes from the
    // rule HOLD_MIN = 26 + ceil(LOCK_RUN / P).
    task search_hold_limit();
      int candidates[] = '{LOCK_RUN_MIN, prm.p - 1, prm.p, prm.p + 1, 2 * prm.p, 2 * prm.p + 1,
                           LOCK_RUN_MAX - 1, LOCK_RUN_MAX};
      int runs[$];
      int unsigned data;
      int minimum;
      int longest;
      foreach (candidates[i]) begin
        if (candidates[i] >= LOCK_RUN_MIN && candidates[i] <= LOCK_RUN_MAX
            && !(candidates[i] inside {runs})) begin
          runs.push_back(candidates[i]);
        end
      end

      foreach (runs[i]) begin
        minimum = hold_min(runs[i], prm.p);
        longest = LOCK_RUN_MIN;
        for (int run = LOCK_RUN_MIN; run <= LOCK_RUN_MAX; run++) begin
          if (hold_min(run, prm.p) <= minimum) longest = run;
        end
        $display("%s: LOCK_RUN %0d, HOLD_MIN %0d, longest LOCK_RUN under it %0d", name, runs[i], minimum,
                 longest);

        // hold one below and at the minimum
        env.write_ok(REG_SEARCH, search_value(0, 1, 65535));
        env.write_ok(REG_TRAIN, train_value(0, 1, runs[i], 100));
        illegal(REG_SEARCH, search_value(1, 1, minimum - 1));
        env.write_ok(REG_SEARCH, search_value(1, 1, minimum));
        env.read(REG_SEARCH, data);
        if (data != search_value(1, 1, minimum)) sb.fail($sformatf("SEARCH reads 0x%08h after HOLD %0d", data, minimum));

        // lock run lowered and raised under that hold
        env.write_ok(REG_TRAIN, train_value(0, 1, LOCK_RUN_MIN, 100));
        env.write_ok(REG_TRAIN, train_value(0, 1, longest, 100));
        if (longest < LOCK_RUN_MAX) illegal(REG_TRAIN, train_value(0, 1, longest + 1, 100));
        env.read(REG_TRAIN, data);
        if (data != train_value(0, 1, longest, 100)) sb.fail($sformatf("TRAIN reads 0x%08h after LOCK_RUN %0d", data, longest));
      end
      env.write_ok(REG_TRAIN, train_value(0, 1, 64, 4096));
      env.write_ok(REG_SEARCH, search_value(0, 6, 64));
      read_all_documented();
    endtask

    // START POINTS ON A POST-CURSOR
    // The record's post-cursor of 0.45 closes the eye of the unity equalizer
    // without feedback. Every entry has the unity taps, and only the good one
    // has the post-cursor in its DFE-tap field (230 of 512), which is the DFE
    // tap in the DFE build and the table's post-cursor in the MLSE build.
    // Words come in every cycle, and the commit that restarts training is taken
    // at word 0. +commit_word adds a commit without a restart at that word.
    localparam int POST_CURSOR_TAP = 230;
    localparam int POST_CURSOR_LOCK_RUN = 58;
    localparam int POST_CURSOR_TRAIN_WORDS = 276;
    localparam int POST_CURSOR_GATE = 512;  // words after the restart before a lock, one word per cycle

    longint irq_rise_words[$];  // word whose decided port came just before irq rose

    // The interrupt bit of a lock or a loss by word n is set from the cycle of
    // word n's decided port, and irq follows one cycle later.
    task watch_irq_rises();
      bit last_irq = 1'b0;
      longint previous_index = 0;
      while (!traffic_done) begin
        env.cycles(1);
        if (sb.irq_now && !last_irq) irq_rise_words.push_back(previous_index - 1);
        last_irq = sb.irq_now;
        previous_index = sb.obs_index;
      end
    endtask

    task search_post_cursor();
      int points = 3;
      int hold = 30;
      int good = 1;
      int commit_word = -1;
      int others[8] = '{-5, 12, -18, -30, 20, -12, 6, -24};
      int levels[4] = '{-288, -96, 96, 288};
      int unit[5];
      longint total;
      longint gate;
      longint bound;
      longint first_lock = -1;
      longint lock_words[$];
      longint loss_words[$];
      longint commit_taken = -1;
      int handled = 0;
      int unsigned status;
      int unsigned search_status;
      int unsigned search_after_lock;
      int unsigned status_after_lock;
      int unsigned irq;
      int unsigned errors;
      int unsigned bits;
      int unsigned values[$];
      bit after_lock_read;
      void'($value$plusargs("points=%d", points));
      void'($value$plusargs("hold=%d", hold));
      void'($value$plusargs("good=%d", good));
      void'($value$plusargs("commit_word=%d", commit_word));
      if (record == "") $fatal(1, "%s needs a record", name);
      if (good >= points) $fatal(1, "%s: good entry %0d outside %0d points", name, good, points);
      use_source("pam4");
      // From the gate on, the points reach the datapath in a fixed order for
      // HOLD words each, so any POINTS * HOLD words hold the good one. In the
      // MLSE build a point's hold starts only with the first word decided with
      // its own table, at most 2*(WL + WIN) + 22 words after its load.
      gate = POST_CURSOR_GATE;
      bound = gate + points * (hold + (prm.mlse ? 2 * (prm.mlse_wl + prm.mlse_win) + 22 : 0));
      total = words_or(bound + POST_CURSOR_TRAIN_WORDS + 400);
      // A wrap of the record breaks the PRBS and would lose the lock.
      if (total + prm.mlse_wl + 1 > env.words.source.record_symbols / prm.p) begin
        $fatal(1, "%s: %0d words do not fit the record of %0d symbols", name, total,
               env.words.source.record_symbols);
      end
      env.words.gap_percent = 0;
      sb.count_errors = 1'b1;

      // settings
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_SEARCH, search_value(1, points, hold));
      env.write_ok(REG_TRAIN, train_value(1, 1, POST_CURSOR_LOCK_RUN, POST_CURSOR_TRAIN_WORDS));
      env.write_ok(REG_GEAR, gear_value(1, 2, 22));
      env.write_ok(REG_RELOCK, relock_value(16, 400));
      env.write_ok(REG_LEVEL01, pair_value(levels[0], levels[1]));
      env.write_ok(REG_LEVEL23, pair_value(levels[2], levels[3]));
      env.write_ok(REG_THR01, pair_value(-192, 0));
      env.write_ok(REG_THR2, pair_value(192, 0));
      if (prm.mlse) begin
        for (int e = 0; e < 16; e++) env.write_ok(REG_TABLE_INIT + 4 * e, 32'(levels[e % 4]) & 'hFFFF);
      end
      env.write_ok(REG_ATC, atc_value(16, 2, 1, 8, 1'b0));
      env.write_ok(REG_IRQ_ENABLE, IRQ_LOCK | IRQ_LOCK_LOST);
      unit = '{0, 0, 1024 >>> (12 - prm.coef_w), 0, 0};
      for (int q = 0; q < points; q++) write_point(q, unit, (q == good) ? POST_CURSOR_TAP : others[q]);
      $display("%s: POINTS %0d HOLD %0d, good entry %0d, LOCK_RUN %0d, TRAIN_WORDS %0d, %0d words%0s", name, points,
               hold, good, POST_CURSOR_LOCK_RUN, POST_CURSOR_TRAIN_WORDS, total,
               (commit_word >= 0) ? $sformatf(", commit without a restart at word %0d", commit_word) : "");
      $display("%s: first lock allowed from word %0d, due before word %0d (one pass of %0d words)", name, gate,
               bound, bound - gate);

      env.write_ok(REG_COMMIT, COMMIT_GO | COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL);
      fork
        play_words(total);
        watch_irq_rises();
        begin
          env.wait_not_pending();
          while (!traffic_done) begin
            longint word;
            if (sb.irq_now) begin
              // A lock and a loss in the same read are both kept.
              word = (irq_rise_words.size() > handled) ? irq_rise_words[$] : sb.obs_index - 1;
              handled = irq_rise_words.size();
              env.read(REG_IRQ_STATUS, irq);
              if ((irq & IRQ_LOCK) != 0) lock_words.push_back(word);
              if ((irq & IRQ_LOCK_LOST) != 0) loss_words.push_back(word);
              if (first_lock < 0 && lock_words.size() > 0) first_lock = lock_words[0];
              env.write_ok(REG_IRQ_STATUS, irq & (IRQ_LOCK | IRQ_LOCK_LOST));
              env.cycles(3);
            end else if (commit_word >= 0 && commit_taken < 0 && sb.words >= commit_word - 40) begin
              // A write started in the cycle of word w completes two cycles
              // later, so the commit is taken at word w + 3.
              bit err;
              int unsigned data;
              longint closed;
              longint taken;
              bit open;
              while (sb.words < commit_word - 3) env.cycles(1);
              env.bus.transfer(1'b1, REG_COMMIT, COMMIT_GO, 'hF, data, err, 0);
              if (err) sb.fail("the commit without a restart was refused");
              env.cycles(4);
              env.atc_times(closed, taken, open);
              commit_taken = sb.word_at(taken);
              $display("%s: commit without a restart taken at word %0d", name, commit_taken);
              if (commit_taken != commit_word) begin
                sb.fail($sformatf("the commit was taken at word %0d, not at word %0d", commit_taken, commit_word));
              end
            end else if (first_lock >= 0 && !after_lock_read && sb.obs_index > first_lock + 20) begin
              read_search(search_after_lock);
              env.read(REG_STATUS, status_after_lock);
              after_lock_read = 1'b1;
            end else begin
              env.cycles(rng.range(2, 12));
              if (rng.chance(20)) read_search(search_status);
            end
          end
        end
      join
      train_close(status, irq, errors, bits);
      if ((irq & IRQ_LOCK) != 0) lock_words.push_back(sb.obs_index - 1);
      if ((irq & IRQ_LOCK_LOST) != 0) loss_words.push_back(sb.obs_index - 1);
      read_search(search_status);
      checkpoint(values);
      search_report(search_status);
      $display("%s: locks by words%0s, losses by words%0s", name, word_list(lock_words), word_list(loss_words));
      print_decisions();

      // lock within one pass after the gate
      if (first_lock < 0) begin
        sb.fail($sformatf("the checker never locked in %0d words, the good entry %0d was due to lock before word %0d",
                          total, good, bound));
      end else begin
        $display("%s: first lock by word %0d, allowed from word %0d, due before word %0d", name, first_lock, gate,
                 bound);
        if (first_lock < gate) sb.fail($sformatf("lock by word %0d, before the %0d words after the restart", first_lock,
                                                 gate));
        if (first_lock >= bound) begin
          sb.fail($sformatf("first lock by word %0d, not within one pass of %0d words after word %0d", first_lock,
                            bound - gate, gate));
        end
      end

      // the good entry locked and stays loaded
      if (after_lock_read) begin
        if (((search_after_lock >> 4) & 7) != good) begin
          sb.fail($sformatf("SEARCH_STATUS 0x%05h after the first lock: entry %0d locked, entry %0d is the good one",
                            search_after_lock, (search_after_lock >> 4) & 7, good));
        end
        if ((status_after_lock & STATUS_TRAINING) == 0) sb.fail("STATUS shows no training after the lock");
      end else if (first_lock >= 0) begin
        sb.fail("SEARCH_STATUS was not read after the lock");
      end
      if ((search_status & 7) != good || ((search_status >> 4) & 7) != good || (search_status & (1 << 17)) == 0) begin
        sb.fail($sformatf("SEARCH_STATUS 0x%05h at the end, entry %0d in use and locked expected", search_status,
                          good));
      end
      if (prm.mlse) begin
        int table_entry[16];
        real post;
        foreach (table_entry[e]) table_entry[e] = int'(signed'(values[5 + prm.ntaps + e][15:0]));
        post = real'(table_entry[12] - table_entry[0]) / real'(table_entry[3] - table_entry[0]);
        $display("%s: table post-cursor at the end %.3f (T[3][0] %0d, T[0][0] %0d, T[0][3] %0d)", name, post,
                 table_entry[12], table_entry[0], table_entry[3]);
        if (post < 0.35 || post > 0.55) begin
          sb.fail($sformatf("table post-cursor %.3f at the end, the channel's is 0.45", post));
        end
      end else begin
        int tap;
        tap = int'(signed'(values[0][15:0]));
        $display("%s: DFE tap at the end %0d", name, tap);
        if (tap < POST_CURSOR_TAP - 50 || tap > POST_CURSOR_TAP + 50) begin
          sb.fail($sformatf("DFE tap %0d at the end, the channel's post-cursor is %0d", tap, POST_CURSOR_TAP));
        end
      end

      // lock kept, and training ran to its end
      if (loss_words.size() > 0) begin
        sb.fail($sformatf("the lock was lost %0d times after the first lock", loss_words.size()));
      end
      if (lock_words.size() > 1) sb.fail($sformatf("%0d locks, the first must hold", lock_words.size()));
      if (train_words_done != POST_CURSOR_TRAIN_WORDS) begin
        sb.fail($sformatf("%0d words trained, TRAIN_WORDS %0d", train_words_done, POST_CURSOR_TRAIN_WORDS));
      end
      if ((status & STATUS_LOCKED) == 0 || (status & STATUS_TRAINING) != 0) begin
        sb.fail($sformatf("STATUS 0x%02h at the end, locked and decision-directed expected", status));
      end
    endtask

    function string word_list(longint list[$]);
      string text = "";
      foreach (list[i]) text = {text, $sformatf(" %0d", list[i])};
      return (text == "") ? " none" : text;
    endfunction

    // STEP SCHEDULE
    // The scoreboard checks every GEAR_STATUS read and every coefficient against
    // the model. The checks below come from the design's own reads.
    int unsigned gear_trace[$];
    bit gear_trace_los[$];

    task gear_watch();
      int unsigned status;
      while (!traffic_done) begin
        env.read(REG_GEAR_STATUS, status);
        gear_trace.push_back(status);
        gear_trace_los.push_back(sb.los_now);
        env.cycles(rng.range(0, 4));
      end
    endtask

    // Plays words with GEAR_STATUS read all along.
    task gear_play(longint count);
      fork
        play_words(count);
        gear_watch();
      join
    endtask

    task gear_commit_play(int unsigned bits, longint count);
      env.wait_not_pending();
      env.write_ok(REG_COMMIT, bits | COMMIT_GO);
      gear_play(count);
      env.wait_not_pending();
    endtask

    // From the first read at the start offset the offset must fall one at a time
    // to zero and never rise, and the count must stay below the words per halving.
    function void gear_check_descent(string what, int start, int words_per_halving, int from, int to,
                                     bit must_end);
      int first = -1;
      int offset;
      int previous;
      bit seen[int];
      for (int i = from; i < to; i++) begin
        if (gear_offset(gear_trace[i]) == start && !gear_armed(gear_trace[i])) begin
          first = i;
          break;
        end
      end
      if (first < 0) begin
        sb.fail($sformatf("%s: GEAR_STATUS never shows the start offset %0d", what, start));
        return;
      end
      previous = start;
      for (int i = first; i < to; i++) begin
        offset = gear_offset(gear_trace[i]);
        seen[offset] = 1'b1;
        if (offset > previous) begin
          sb.fail($sformatf("%s: offset rose from %0d to %0d (read %0d)", what, previous, offset, i));
        end
        if (offset < previous - 1) begin
          sb.fail($sformatf("%s: offset fell from %0d to %0d in one step (read %0d)", what, previous, offset, i));
        end
        if (gear_count(gear_trace[i]) >= words_per_halving) begin
          sb.fail($sformatf("%s: count %0d at or above %0d words per halving", what, gear_count(gear_trace[i]),
                            words_per_halving));
        end
        if (gear_armed(gear_trace[i])) sb.fail($sformatf("%s: armed again at read %0d", what, i));
        if (offset == 0 && gear_count(gear_trace[i]) != 0) begin
          sb.fail($sformatf("%s: count %0d after the schedule ended", what, gear_count(gear_trace[i])));
        end
        previous = offset;
      end
      for (int o = 0; o <= start; o++) begin
        if (!seen.exists(o) && (o > 0 || must_end)) sb.fail($sformatf("%s: offset %0d never read", what, o));
      end
      $display("%s: %s, offset %0d down to %0d over reads %0d to %0d", name, what, start, previous, first, to - 1);
    endfunction

    function int gear_last_offset();
      return gear_offset(gear_trace[gear_trace.size()-1]);
    endfunction

    // Without training the flagged word of the commit starts the schedule.
    task gear_halving();
      int start = 4;
      int per_halving = 40;
      use_source("pam4");
      gear_trace.delete();
      gear_trace_los.delete();
      env.write_ok(REG_GEAR, gear_value(1, start, per_halving));
      gear_commit_play(COMMIT_GO, words_or(start * per_halving + 150));
      foreach (gear_trace[i]) if (gear_armed(gear_trace[i])) sb.fail($sformatf("armed at read %0d without training", i));
      gear_check_descent("halving", start, per_halving, 0, gear_trace.size(), 1'b1);
      if (gear_trace[gear_trace.size()-1] != 0) sb.fail($sformatf("GEAR_STATUS 0x%08h at the end", gear_trace[gear_trace.size()-1]));
    endtask

    // With training and the search the loads arm the schedule, and the first
    // trained word after the lock starts it.
    task gear_train();
      int start = 3;
      int per_halving = 50;
      int armed_reads = 0;
      int first_start = -1;
      use_source("pam4");
      gear_trace.delete();
      gear_trace_los.delete();
      search_setup(1'b1, 6, 64, 64, 0);
      env.write_ok(REG_GEAR, gear_value(1, start, per_halving));
      gear_commit_play(COMMIT_GO, words_or(1400));
      train_report();
      if (train_locks == 0) sb.fail("the PRBS checker never locked");
      foreach (gear_trace[i]) begin
        if (gear_armed(gear_trace[i])) begin
          armed_reads++;
          if (first_start >= 0) sb.fail($sformatf("armed at read %0d after the schedule started", i));
        end
        if (first_start < 0 && gear_offset(gear_trace[i]) != 0) first_start = i;
      end
      if (armed_reads == 0) sb.fail("GEAR_STATUS never showed the schedule armed during the search");
      gear_check_descent("after the lock", start, per_halving, 0, gear_trace.size(), 1'b1);
      $display("%s: armed in %0d reads, first offset at read %0d", name, armed_reads, first_start);
    endtask

    // A commit of STEP and one of ALG keep the schedule where it is. A commit
    // that changes GEAR starts it again.
    task gear_commit();
      int start = 4;
      int per_halving = 60;
      int at_step;
      int at_alg;
      int at_gear;
      use_source("pam4");
      gear_trace.delete();
      gear_trace_los.delete();
      env.write_ok(REG_GEAR, gear_value(1, start, per_halving));
      gear_commit_play(COMMIT_GO, 80);
      env.write_ok(REG_STEP, step_value(12, 11, 13, 0));
      at_step = gear_trace.size();
      gear_commit_play(COMMIT_GO, 60);
      env.write_ok(REG_MODE, mode_value(1, ALG_SIGN_SIGN, 1, 1, 1, 0));
      at_alg = gear_trace.size();
      gear_commit_play(COMMIT_GO, 60);
      if (gear_offset(gear_trace[at_step]) == 0 || gear_offset(gear_trace[at_alg]) == 0 || gear_last_offset() == 0) begin
        sb.fail($sformatf("the commits did not fall inside the schedule (offsets %0d, %0d, %0d)",
                          gear_offset(gear_trace[at_step]), gear_offset(gear_trace[at_alg]), gear_last_offset()));
      end
      gear_play(start * per_halving);
      gear_check_descent("across STEP and ALG commits", start, per_halving, 0, gear_trace.size(), 1'b1);

      at_gear = gear_trace.size();
      env.write_ok(REG_GEAR, gear_value(1, 2, 30));
      gear_commit_play(COMMIT_GO, 150);
      gear_check_descent("after a GEAR commit", 2, 30, at_gear, gear_trace.size(), 1'b1);
    endtask

    // Frozen words, here the words under LOS, leave the schedule where it is.
    task gear_los();
      int start = 3;
      int per_halving = 60;
      int unsigned held = 0;
      int held_reads = 0;
      longint los_since = -1;
      use_source("pam4");
      gear_trace.delete();
      gear_trace_los.delete();
      env.write_ok(REG_GEAR, gear_value(1, start, per_halving));
      gear_commit_play(COMMIT_GO, 100);
      env.words.source.use_pattern("zero");
      fork
        play_words(400);
        begin
          int unsigned status;
          while (!traffic_done) begin
            env.read(REG_GEAR_STATUS, status);
            gear_trace.push_back(status);
            gear_trace_los.push_back(sb.los_now);
            if (!sb.los_now) los_since = -1;
            else if (los_since < 0) los_since = sb.cycle;
            // A word frozen by los reaches the publish 26 cycles after its arrival.
            if (los_since >= 0 && sb.cycle > los_since + 40) begin
              if (held_reads == 0) held = status;
              else if (status != held) sb.fail($sformatf("GEAR_STATUS moved from 0x%08h to 0x%08h under los", held, status));
              held_reads++;
            end
            env.cycles(rng.range(0, 4));
          end
        end
      join
      if (!sb.los_now) sb.fail("los is not set after 400 all-zero words");
      if (held_reads == 0) sb.fail("no GEAR_STATUS read under los");
      if (gear_offset(held) == 0) sb.fail("the schedule had ended before los");
      env.words.source.use_pattern("pam4");
      gear_play(start * per_halving + 200);
      if (sb.los_now) sb.fail("los is still set after the signal returned");
      gear_check_descent("across los", start, per_halving, 0, gear_trace.size(), 1'b1);
      $display("%s: GEAR_STATUS 0x%08h held in %0d reads under los", name, held, held_reads);
    endtask

    // rst_n ends the schedule and returns GEAR to its reset value in the active
    // copy, and a commit after it starts the schedule again.
    task gear_reset();
      int start = 3;
      int per_halving = 50;
      int unsigned status;
      int after_commit;
      use_source("pam4");
      gear_trace.delete();
      gear_trace_los.delete();
      env.write_ok(REG_GEAR, gear_value(1, start, per_halving));
      gear_commit_play(COMMIT_GO, 70);
      if (gear_last_offset() == 0) sb.fail("the schedule was not running before rst_n");
      env.datapath_reset(rng.range(1, 6));
      env.read(REG_GEAR_STATUS, status);
      if (status != 0) sb.fail($sformatf("GEAR_STATUS 0x%08h after rst_n", status));
      gear_play(120);
      for (int i = gear_trace.size() - 10; i < gear_trace.size(); i++) begin
        if (gear_trace[i] != 0) sb.fail($sformatf("GEAR_STATUS 0x%08h after rst_n without a commit", gear_trace[i]));
      end
      env.read(REG_GEAR, status);
      if (status != gear_value(1, start, per_halving)) sb.fail($sformatf("shadow GEAR 0x%08h after rst_n", status));
      after_commit = gear_trace.size();
      gear_commit_play(COMMIT_GO, start * per_halving + 100);
      gear_check_descent("after rst_n and a commit", start, per_halving, after_commit, gear_trace.size(), 1'b1);
    endtask

    task gear_illegal();
      int unsigned data;
      bit err;
      illegal(REG_GEAR, gear_value(1, GEAR_START_MAX + 1, 100));
      illegal(REG_GEAR, gear_value(1, 31, 100));
      illegal(REG_GEAR, gear_value(1, 3, 0));
      illegal(REG_GEAR, gear_value(0, 0, 0));
      env.write_ok(REG_GEAR, gear_value(1, GEAR_START_MAX, 1));
      env.write_ok(REG_GEAR, gear_value(0, 0, 65535));
      env.write_ok(REG_GEAR, gear_value(1, 2, 7) | 'h4000_00E0);
      env.read(REG_GEAR, data);
      if (data != gear_value(1, 2, 7)) sb.fail($sformatf("GEAR reads 0x%08h, reserved bits kept", data));
      env.write_err(REG_GEAR_STATUS, 'h1, 'hF, err);
      if (!err) sb.fail("a write to GEAR_STATUS was accepted");
      env.write_ok(REG_GEAR, gear_value(0, 0, 256));
      read_all_documented();
    endtask

    // MONITORS
    // Every read below is also compared with the model by the scoreboard. The
    // checks written here come from the design's own reads.
    task monitor_reads(int count);
      int unsigned data;
      int list[] = '{REG_SNR_DB, REG_SNR_SIGNAL, REG_SNR_ERROR, REG_PE_ERRORS, REG_PE_BITS,
                     REG_PRBS_ERRORS, REG_PRBS_BITS, REG_STATUS, REG_IRQ_STATUS, REG_HIST_CTRL,
                     REG_HIST + 4 * 384, REG_CTRL};
      repeat (count) begin
        env.read(list[rng.range(0, list.size() - 1)], data);
        env.cycles(rng.range(0, 12));
      end
    endtask

    task monitor_traffic();
      while (!traffic_done) monitor_reads(1);
    endtask

    // Reads S, E and the SNR twice over and, when the window did not change in
    // between, checks SNR_DB against 10 log10(S/E) over the range that S >> 16
    // and E >> 16 allow. The table holds the middle of 32 intervals per octave,
    // so lg is within 23 units and the SNR within 0.14 dB of the exact value.
    int snr_checked;

    task check_snr(output int db);
      int unsigned signal;
      int unsigned error;
      int unsigned value;
      int unsigned signal_after;
      int unsigned error_after;
      real low;
      real high;
      env.read(REG_SNR_SIGNAL, signal);
      env.read(REG_SNR_ERROR, error);
      env.read(REG_SNR_DB, value);
      env.read(REG_SNR_SIGNAL, signal_after);
      env.read(REG_SNR_ERROR, error_after);
      db = int'(signed'(value[15:0]));
      if (value[31:16] != 0) sb.fail($sformatf("SNR_DB 0x%08h has bits above 15", value));
      if (signal != signal_after || error != error_after || signal == 0 || error == 0) return;
      low = 2560.0 * $log10(real'(signal) / (real'(error) + 1.0)) - 36.0;
      high = 2560.0 * $log10((real'(signal) + 1.0) / real'(error)) + 36.0;
      snr_checked++;
      if (db < low || db > high) begin
        sb.fail($sformatf("SNR_DB %0d (%.2f dB) for S>>16 %0d and E>>16 %0d, allowed %.2f to %.2f dB",
                          db, db / 256.0, signal, error, low / 256.0, high / 256.0));
      end
    endtask

    // Commits with the traffic running and waits for the flag.
    task commit_running(int unsigned bits = 0);
      env.commit(bits);
    endtask

    task monitor_snr();
      int unsigned data;
      int unsigned values[$];
      int db;
      int windows;
      env.words.source.use_pattern("pam4");
      fork
        env.words.drive_words(-1);
        begin
          env.read(REG_STATUS, data);
          if ((data & STATUS_SNR_VALID) != 0) sb.fail("SNR_VALID is set before any window");
          env.write_ok(REG_IRQ_ENABLE, IRQ_SNR);

          // clean levels with DC removal and adaptation off give E = 0
          env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 0, 0, 0, 0));
          env.write_ok(REG_DC, dc_value(0, 12));
          env.write_ok(REG_SNR_CFG, snr_cfg_value(1, 3));
          commit_running(COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL);
          wait_words(sb.words + 40);
          env.cycles(30);
          env.read(REG_SNR_DB, data);
          if (data != 32767) sb.fail($sformatf("SNR_DB 0x%08h with ideal levels, expected 32767", data));
          env.read(REG_STATUS, data);
          if ((data & STATUS_SNR_VALID) == 0) sb.fail("SNR_VALID is clear after a window closed");
          env.read(REG_IRQ_STATUS, data);
          if ((data & IRQ_SNR) == 0) sb.fail("SNR interrupt not set after a window");
          env.write_ok(REG_IRQ_STATUS, IRQ_SNR);

          // level registers at zero give S = 0
          env.write_ok(REG_LEVEL01, pair_value(0, 0));
          env.write_ok(REG_LEVEL23, pair_value(0, 0));
          commit_running(COMMIT_RELOAD_LVL);
          wait_words(sb.words + 40);
          env.cycles(30);
          env.read(REG_SNR_DB, data);
          if (data != 'h0000_8000) sb.fail($sformatf("SNR_DB 0x%08h with zero levels, expected -32768", data));

          // a noisy source, adaptation on, windows of 1 to 64 words in both modulations
          env.write_ok(REG_LEVEL01, reset_field(REG_LEVEL01));
          env.write_ok(REG_LEVEL23, reset_field(REG_LEVEL23));
          env.write_ok(REG_DC, reset_field(REG_DC));
          env.write_ok(REG_MODE, reset_field(REG_MODE));
          if (record != "") env.words.source.use_record(record);
          else env.words.source.use_pattern("spread");
          commit_running(COMMIT_RELOAD_LVL | COMMIT_RELOAD_FFE);
          windows = 0;
          while (sb.words < words_or(3000)) begin
            int choice;
            choice = rng.range(0, 9);
            env.wait_not_pending();
            if (choice < 4) begin
              env.write_ok(REG_SNR_CFG, snr_cfg_value(rng.chance(85), rng.range(0, 6)));
              commit_running();
            end else if (choice < 5) begin
              env.write_ok(REG_MODE, mode_value(rng.chance(60), rng.range(0, 3), 1, 1, 1, 0));
              commit_running(COMMIT_RELOAD_LVL);
            end else if (choice < 6) begin
              // every window interrupt cleared as it comes
              repeat (rng.range(2, 6)) begin
                env.read(REG_IRQ_STATUS, data);
                if ((data & IRQ_SNR) != 0) env.write_ok(REG_IRQ_STATUS, IRQ_SNR);
              end
            end else if (choice < 7) begin
              env.write_ok(REG_CTRL, rng.chance(50) ? CTRL_FREEZE : 0);
            end else begin
              check_snr(db);
              windows++;
            end
            env.cycles(rng.range(0, 80));
          end
          env.write_ok(REG_CTRL, 0);
          env.words.stop();
        end
      join
      env.drain();
      checkpoint(values);
      monitor_reads(6);
      $display("%s: SNR_DB compared with 10 log10(S/E) %0d times", name, snr_checked);
      if (snr_checked < 5) sb.fail($sformatf("only %0d SNR windows could be compared", snr_checked));
    endtask

    // Counter words between two quiet points, against what the traffic added.
    // In the MLSE build the last WL words before a pause wait for the traffic
    // to resume, so both points leave the same number of words out.
    task quiet_read(int addr, output int unsigned value);
      env.words.paused = 1'b1;
      env.cycles(30);
      slicer_catch_up();
      env.read(addr, value);
    endtask

    // Lets the words that the MLSE build still holds back at a commit pass, so
    // the next quiet interval holds words of the new epoch only.
    task pass_flagged_word();
      if (prm.mlse) wait_words(sb.words + prm.mlse_wl + 1);
    endtask

    task monitor_counters();
      int unsigned data;
      int unsigned values[$];
      int unsigned count_before;
      int unsigned count_after;
      int unsigned status;
      longint words_before;
      int half = 1 << (prm.y_w - 1);
      bit pam4 = 1'b1;
      use_source("pam4");
      fork
        env.words.drive_words(-1);
        begin
          env.write_ok(REG_IRQ_ENABLE, IRQ_CNT_SAT);
          env.cycles(100);

          // PE_BITS counts 2P per PAM4 word and P per NRZ word
          repeat (2) begin
            quiet_read(REG_PE_BITS, count_before);
            words_before = sb.words;
            env.words.paused = 1'b0;
            env.cycles(rng.range(50, 200));
            quiet_read(REG_PE_BITS, count_after);
            if (count_after - count_before != (pam4 ? 2 : 1) * prm.p * (sb.words - words_before)) begin
              sb.fail($sformatf("PE_BITS rose by %0d over %0d %s words", count_after - count_before,
                                sb.words - words_before, pam4 ? "PAM4" : "NRZ"));
            end
            env.write_ok(REG_MODE, mode_value(0, ALG_LMS, 1, 1, 1, 0));
            env.words.paused = 1'b0;
            commit_running();
            pass_flagged_word();
            pam4 = 1'b0;
          end
          env.write_ok(REG_MODE, reset_field(REG_MODE));
          commit_running();

          // margin zero counts nothing
          if (record != "") env.words.source.use_record(record);
          else env.words.source.use_pattern("random");
          env.write_ok(REG_PE_MARGIN, 0);
          commit_running();
          pass_flagged_word();
          quiet_read(REG_PE_ERRORS, count_before);
          env.words.paused = 1'b0;
          env.cycles(200);
          quiet_read(REG_PE_ERRORS, count_after);
          if (count_after != count_before) sb.fail($sformatf("PE_ERRORS rose by %0d with a zero margin", count_after - count_before));
          env.words.paused = 1'b0;

          // a wide margin makes every symbol a pseudo-error, so the counter saturates in one word
          env.write_ok(REG_PE_MARGIN, half - 1);
          commit_running();
          env.write_ok(REG_IRQ_STATUS, IRQ_ALL_MONITORS);
          env.write_ok(REG_PE_ERRORS, 32'hFFFF_FFFF - prm.p - 3);
          env.cycles(40);
          slicer_catch_up();
          env.read(REG_PE_ERRORS, data);
          if (data != 32'hFFFF_FFFF) sb.fail($sformatf("PE_ERRORS 0x%08h, expected it saturated", data));
          env.read(REG_STATUS, status);
          if ((status & STATUS_CNT_SAT) == 0) sb.fail("CNT_SAT clear with a saturated counter");
          env.read(REG_IRQ_STATUS, data);
          if ((data & IRQ_CNT_SAT) == 0) sb.fail("saturation interrupt not set");
          env.write_ok(REG_IRQ_STATUS, IRQ_CNT_SAT);
          env.cycles(40);
          env.read(REG_IRQ_STATUS, data);
          if ((data & IRQ_CNT_SAT) != 0) sb.fail("saturation interrupt set again by a counter already saturated");

          // a load to the top never raises the interrupt
          env.write_ok(REG_PRBS_ERRORS, 32'hFFFF_FFFF);
          env.cycles(10);
          env.read(REG_IRQ_STATUS, data);
          if ((data & IRQ_CNT_SAT) != 0) sb.fail("a load to 2^32-1 set the saturation interrupt");

          // loads and clears against the increments of every word, with partial strobes
          env.write_ok(REG_PE_MARGIN, rng.range(1, half / 4));
          commit_running();
          for (int i = 0; i < 40; i++) begin
            int addr;
            int list[] = '{REG_PE_ERRORS, REG_PE_BITS, REG_PRBS_ERRORS, REG_PRBS_BITS};
            addr = list[rng.range(0, 3)];
            case (rng.range(0, 5))
              0: env.write(REG_CTRL, CTRL_CNT_CLEAR | (rng.chance(30) ? CTRL_FREEZE : 0));
              1: env.write(addr, 32'hFFFF_FFFF - rng.range(0, 4 * prm.p), 4'(rng.range(1, 15)));
              2: env.write(addr, rng.next(), 'hF);
              default: monitor_reads(2);
            endcase
            env.bus.idle_max = rng.range(0, 3);
            env.cycles(rng.range(0, 30));
          end
          env.write_ok(REG_CTRL, CTRL_CNT_CLEAR);
          env.cycles(5);
          env.read(REG_STATUS, status);
          if ((status & STATUS_CNT_SAT) != 0) sb.fail("CNT_SAT still set count_after CNT_CLEAR");
          env.words.stop();
        end
      join
      env.drain();
      checkpoint(values);
      monitor_reads(8);
    endtask

    // Loads of the pseudo-error counters with byte 0 and other lanes kept,
    // while every word adds to them. Each load is read back at once, so a kept
    // lane merged from any cycle but the first access cycle shows in the read.
    task monitor_counter_merge();
      int unsigned data;
      int unsigned values[$];
      int half = 1 << (prm.y_w - 1);
      int addr;
      use_source("random");
      fork
        env.words.drive_words(-1);
        begin
          env.write_ok(REG_PE_MARGIN, rng.range(half / 64 + 1, half / 16));
          commit_running();
          env.cycles(60);
          for (int i = 0; i < 40; i++) begin
            addr = rng.chance(60) ? REG_PE_ERRORS : REG_PE_BITS;
            env.write(addr, rng.next(), 4'(2 * rng.range(1, 7)));
            env.read(addr, data);
            if (rng.chance(20)) env.write(REG_CTRL, CTRL_CNT_CLEAR);
            env.cycles(rng.range(0, 20));
          end
          env.words.stop();
        end
      join
      env.drain();
      checkpoint(values);
    endtask

    // PRBS counters from a locked checker, near saturation. Training runs for
    // its first 300 words after the lock, so SNR windows take the error
    // against the reference symbols there and against the decisions after.
    task monitor_prbs_counters();
      int unsigned data;
      int unsigned values[$];
      use_source("pam4");
      train_setup(1'b1, train_value(1, 1, 64, 300));
      env.write_ok(REG_SNR_CFG, snr_cfg_value(1, 3));
      env.write_ok(REG_IRQ_ENABLE, IRQ_LOCK | IRQ_CNT_SAT | IRQ_SNR);
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(1200));
        begin
          wait_words(700);
          env.read(REG_PRBS_BITS, data);
          if (data == 0) sb.fail("PRBS_BITS is zero 700 words into a PRBS record");
          env.write_ok(REG_PRBS_BITS, 32'hFFFF_FFFF - 5 * 2 * prm.p);
          env.write_ok(REG_PRBS_ERRORS, 32'hFFFF_FFF0);
          env.cycles(30);
          env.read(REG_PRBS_BITS, data);
          if (data != 32'hFFFF_FFFF) sb.fail($sformatf("PRBS_BITS 0x%08h, expected it saturated", data));
          env.read(REG_IRQ_STATUS, data);
          if ((data & IRQ_CNT_SAT) == 0) sb.fail("saturation interrupt not set by PRBS_BITS");
          monitor_traffic();
        end
      join
      env.drain();
      checkpoint(values);
      monitor_reads(4);
      train_report();
      if (train_locks == 0 || train_words_done == 0) sb.fail("the checker never locked, so no word was trained");
    endtask

    // Histogram readback with threshold control off: the bins are empty, so the
    // words test the address path, HOLD and HELD, and the refusals.
    task monitor_hist_hold();
      int unsigned data;
      int unsigned values[$];
      int index;
      bit err;
      use_source("pam4");
      fork
        play_words(words_or(1500));
        begin
          env.read(REG_HIST_CTRL, data);
          if (data != 0) sb.fail($sformatf("HIST_CTRL 0x%08h after reset", data));
          for (int round = 0; round < 6 && !traffic_done; round++) begin
            env.write_ok(REG_HIST_CTRL, HIST_CTRL_HOLD);
            env.read(REG_HIST_CTRL, data);
            if (data != (HIST_CTRL_HOLD | HIST_CTRL_HELD)) sb.fail($sformatf("HIST_CTRL 0x%08h with ATC off after HOLD", data));
            env.read(REG_STATUS, data);
            if ((data & STATUS_HIST_HELD) == 0) sb.fail("STATUS.HIST_CTRL_HELD clear while held");
            for (int i = 0; i < 24; i++) begin
              index = rng.chance(30) ? rng.range(384, 391) : rng.range(0, HIST_WORDS - 1);
              env.bus.transfer(1'b0, REG_HIST + 4 * index, 0, 0, data, err, rng.range(0, 1));
            end
            env.write(REG_HIST_CTRL, 0, 4'b1110);
            env.read(REG_HIST_CTRL, data);
            if ((data & HIST_CTRL_HOLD) == 0) sb.fail("a write without byte 0 cleared HOLD");

            // reads that straddle the release
            env.write_ok(REG_HIST_CTRL, 0);
            for (int i = 0; i < 6; i++) begin
              env.bus.transfer(1'b0, rng.chance(50) ? REG_HIST + 4 * 384 : REG_HIST_CTRL, 0, 0, data, err, 0);
            end
            env.write_err(REG_HIST + 4 * rng.range(0, HIST_WORDS - 1), rng.next(), 'hF, err);
            if (!err) sb.fail("write to a histogram word was accepted");
            env.write_ok(REG_HIST_CTRL, HIST_CTRL_HOLD | HIST_CTRL_HELD);
            env.register_reset(rng.range(1, 4));
            env.read(REG_HIST_CTRL, data);
            if (data != 0) sb.fail($sformatf("HIST_CTRL 0x%08h after presetn", data));
            env.cycles(rng.range(0, 100));
          end
        end
      join
      env.drain();
      checkpoint(values);
    endtask

    // Histogram readback with threshold control running. Once HELD is seen, two
    // full readouts with a commit between them must agree, since only rst_n
    // changes held bins.
    task read_histogram(ref int unsigned words[$]);
      int unsigned data;
      bit err;
      words.delete();
      for (int i = 0; i < 392; i++) begin
        env.bus.transfer(1'b0, REG_HIST + 4 * i, 0, 0, data, err, 0);
        words.push_back(data);
      end
    endtask

    task monitor_hist_atc();
      int unsigned first[$];
      int unsigned second[$];
      int unsigned data;
      int unsigned values[$];
      int holds = 0;
      bit held;
      use_source("spread");
      env.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 1));
      env.write_ok(REG_ATC, atc_value(12, 2, 1, 8));
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(words_or(6000));
        begin
          while (!traffic_done && holds < 2) begin
            env.cycles(rng.range(50, 600));
            request_hold(12, held);
            if (!held) break;
            env.read(REG_STATUS, data);
            if ((data & STATUS_HIST_HELD) == 0) sb.fail("STATUS.HIST_HELD clear while HIST_CTRL.HELD is set");
            read_histogram(first);
            env.commit();
            read_histogram(second);
            foreach (first[i]) begin
              if (first[i] != second[i]) begin
                sb.fail($sformatf("histogram word %0d changed while held: 0x%08h then 0x%08h", i, first[i],
                                  second[i]));
                break;
              end
            end
            env.write_ok(REG_HIST_CTRL, 0);
            holds++;
          end

          // pseudo-errors against moving thresholds, then against reloaded ones
          monitor_reads(6);
          env.wait_not_pending();
          env.write_ok(REG_THR01, pair_value(scaled(-300, prm.adc_w), scaled(20, prm.adc_w)));
          env.write_ok(REG_THR2, pair_value(scaled(230, prm.adc_w), 0));
          env.commit(COMMIT_RELOAD_LVL);
          monitor_reads(6);
        end
      join
      env.drain();
      checkpoint(values);
      hold_report(12);
      if (holds < 2) sb.fail($sformatf("only %0d holds were read out", holds));
    endtask

    // RECONFIGURATION UNDER TRAFFIC, MIXED
    // Single-field changes in random order and timing, commits with the input
    // stopped and while a flag is in flight, and reloads that alternate between
    // coefficient sets far apart (unity, negated, halved), so that a block that
    // mixed two sets would differ from the model in most of its bits. The top
    // checker follows the epoch and the adaptation set of every block.
    int mix_commits;
    int mix_idle_commits;
    int mix_in_flight;

    task mix_coefficient_set(int kind);
      int unity = 1 << (prm.coef_w - 2);
      int centre;
      int value;
      centre = cursor;
      for (int j = 0; j < prm.ntaps; j++) begin
        case (kind)
          0: value = (j == centre) ? unity : 0;
          1: value = (j == centre) ? -unity : 0;
          2: value = (j == centre) ? unity / 2 : 0;
          default: value = (j == centre) ? unity - unity / 8 : ((j == centre + 1 && j < nact) ? unity / 4 : 0);
        endcase
        if (j >= nact) value = 0;
        env.write_ok(REG_COEF_INIT + 4 * j, pair_value(value, 0));
      end
    endtask

    task mix_one_change();
      case (rng.range(0, 9))
        0: env.write_ok(REG_MODE, mode_value(rng.chance(50), rng.range(0, 3), rng.chance(80), rng.chance(80),
                                             rng.chance(80), 0));
        1: begin
          int unsigned mode;
          env.read(REG_MODE, mode);
          env.write_ok(REG_MODE, (mode & ~32'h30) | (rng.range(0, 3) << 4));
        end
        2: env.write_ok(REG_STEP, step_value(rng.range(4, 20), rng.range(4, 20), rng.range(4, 20),
                                             rng.chance(20) ? rng.range(8, 31) : 0));
        3: begin
          nact = rng.range(5, prm.ntaps);
          if (cursor > prm.max_cursor(nact)) cursor = prm.max_cursor(nact);
          env.write_ok(REG_FFE, ffe_value(nact, cursor));
        end
        4: begin
          cursor = rng.range(0, prm.max_cursor(nact));
          env.write_ok(REG_FFE, ffe_value(nact, cursor));
        end
        5: env.write_ok(REG_SNR_CFG, snr_cfg_value(rng.chance(70), rng.range(0, 5)));
        6: env.write_ok(REG_TAP_INIT, pair_value(rng.range(-200, 200), 0));
        default: begin
          int unsigned mode;
          env.read(REG_MODE, mode);
          env.write_ok(REG_MODE, mode ^ 32'h1);
        end
      endcase
    endtask

    task mix_commit(int unsigned bits);
      int unsigned status;
      env.wait_not_pending();
      case (rng.range(0, 5))
        // the input stops before GO and resumes after a while, so the commit waits for a word
        0: begin
          env.words.paused = 1'b1;
          env.cycles(rng.range(0, 40));
          env.write_ok(REG_COMMIT, COMMIT_GO | bits);
          env.cycles(rng.range(1, 60));
          env.read(REG_STATUS, status);
          if ((status & STATUS_PENDING) == 0) sb.fail("commit taken with no input word");
          mix_idle_commits++;
          env.words.paused = 1'b0;
          env.wait_not_pending();
        end
        // a second commit straight after the first, while its flag is in flight
        1: begin
          env.write_ok(REG_COMMIT, COMMIT_GO | bits);
          env.wait_not_pending();
          env.read(REG_STATUS, status);
          if ((status & STATUS_IN_FLIGHT) != 0) begin
            mix_one_change();
            env.write_ok(REG_COMMIT, COMMIT_GO | (rng.chance(50) ? COMMIT_RELOAD_FFE : 0));
            mix_in_flight++;
            mix_commits++;
          end
          env.wait_not_pending();
        end
        default: begin
          env.write_ok(REG_COMMIT, COMMIT_GO | bits);
          env.wait_not_pending();
        end
      endcase
      mix_commits++;
    endtask

    task reconfig_mix();
      int unsigned values[$];
      int set_kind = 0;
      use_source("pam4");
      if (record != "") env.words.source.use_record(record);
      nact = prm.ntaps;
      cursor = (prm.ntaps - 1) / 2;
      fork
        env.words.drive_words(-1);
        begin
          while (sb.words < words_or(2500)) begin
            env.words.gap_percent = rng.chance(30) ? rng.range(30, 70) : rng.range(0, 15);
            env.cycles(rng.range(0, 120));
            env.wait_not_pending();
            if (rng.chance(30)) begin
              set_kind = (set_kind + rng.range(1, 3)) % 4;
              mix_coefficient_set(set_kind);
              if (rng.chance(50)) mix_one_change();
              mix_commit(COMMIT_RELOAD_FFE | (rng.chance(50) ? COMMIT_RELOAD_LVL : 0));
            end else begin
              repeat (rng.range(1, 2)) mix_one_change();
              mix_commit(rng.chance(15) ? COMMIT_RELOAD_LVL : 0);
            end
            if (rng.chance(15)) env.write_ok(REG_CTRL, rng.chance(50) ? CTRL_FREEZE : 0);
            if (rng.chance(25)) checkpoint(values);
            if (rng.chance(20)) monitor_reads(2);
          end
          env.write_ok(REG_CTRL, 0);
          env.words.stop();
        end
      join
      env.drain();
      checkpoint(values);
      $display("%s: %0d commits, %0d with the input stopped, %0d while a flag was in flight", name,
               mix_commits, mix_idle_commits, mix_in_flight);
      if (mix_idle_commits == 0 || mix_in_flight == 0) sb.fail("a commit case was never reached");
    endtask

    // RESETS WITH THE MONITORS RUNNING
    // The same reset pulses as the reset tests, with the monitors enabled and
    // monitor registers among the accesses, including the first one after each
    // reset.
    bit monitor_accesses;

    task monitor_access(int idle);
      int unsigned data;
      bit err;
      int counters[] = '{REG_PE_ERRORS, REG_PE_BITS, REG_PRBS_ERRORS, REG_PRBS_BITS};
      case (rng.range(0, 9))
        0: env.bus.transfer(1'b1, counters[rng.range(0, 3)], 32'hFFFF_FFFF - rng.range(0, 1000), 'hF, data,
                            err, idle);
        1: env.bus.transfer(1'b1, REG_CTRL, CTRL_CNT_CLEAR, 'hF, data, err, idle);
        2: env.bus.transfer(1'b0, REG_SNR_DB + 4 * rng.range(0, 2), 0, 0, data, err, idle);
        3: env.bus.transfer(1'b0, REG_HIST + 4 * rng.range(380, 395), 0, 0, data, err, idle);
        4: env.bus.transfer(1'b1, REG_HIST_CTRL, rng.range(0, 1), 'hF, data, err, idle);
        5: env.bus.transfer(1'b0, counters[rng.range(0, 3)], 0, 0, data, err, idle);
        6: env.bus.transfer(1'b1, REG_SNR_CFG, snr_cfg_value(1, rng.range(0, 4)), 'hF, data, err, idle);
        7: env.bus.transfer(1'b0, REG_STATUS, 0, 0, data, err, idle);
        default: begin
          monitor_accesses = 1'b0;
          some_access(idle);
          monitor_accesses = 1'b1;
        end
      endcase
    endtask

    // A datapath reset long enough for accesses inside it: CNT_CLEAR is taken,
    // the counters and results refuse access, and the counters read zero right
    // after it, with a word and an access in the first cycle after it.
    int long_resets;

    task datapath_reset_with_accesses();
      longint start;
      int length;
      int unsigned data;
      bit err;
      start = sb.cycle;
      length = rng.range(14, 20);
      env.words.force_cycle = start + length;
      env.adc.rst_n = 1'b0;
      env.bus.transfer(1'b1, REG_CTRL, CTRL_CNT_CLEAR, 'hF, data, err, 0);
      if (err) sb.fail("CNT_CLEAR during rst_n was refused");
      env.bus.transfer(1'b0, REG_PE_ERRORS, 0, 0, data, err, 0);
      if (!err) sb.fail("PE_ERRORS read during rst_n completed without PSLVERR");
      env.bus.transfer(1'b1, REG_PRBS_BITS, 5, 'hF, data, err, 0);
      if (!err) sb.fail("PRBS_BITS write during rst_n completed without PSLVERR");
      env.bus.transfer(1'b0, REG_SNR_DB, 0, 0, data, err, 0);
      if (!err) sb.fail("SNR_DB read during rst_n completed without PSLVERR");
      while (sb.cycle < start + length) env.cycles(1);
      env.adc.rst_n = 1'b1;
      env.bus.transfer(1'b0, REG_PE_BITS, 0, 0, data, err, 0);
      if (err || data != 0) sb.fail($sformatf("PE_BITS 0x%08h (pslverr %0d) right after rst_n", data, err));
      long_resets++;
    endtask

    task reset_monitor_test(bit datapath, bit registers);
      int unsigned values[$];
      int resets = 0;
      use_source("pam4");
      if (record != "") env.words.source.use_record(record);
      monitor_accesses = 1'b1;
      env.write_ok(REG_IRQ_ENABLE, IRQ_SNR | IRQ_CNT_SAT | IRQ_COMMIT);
      env.write_ok(REG_SNR_CFG, snr_cfg_value(1, 2));
      env.write_ok(REG_PE_MARGIN, 1 << (prm.y_w - 4));
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        env.words.drive_words(-1);
        begin
          while (sb.words < words_or(2000)) begin
            repeat (rng.range(1, 6)) begin
              case (rng.range(0, 4))
                0: checkpoint(values);
                1: begin
                  env.wait_not_pending();
                  random_settings();
                  if (rng.chance(50)) env.write_ok(REG_SNR_CFG, snr_cfg_value(1, rng.range(0, 4)));
                  // sometimes the reset meets the commit pending or its flag in flight
                  env.write_ok(REG_COMMIT, COMMIT_GO);
                  if (rng.chance(50)) env.wait_not_pending();
                end
                default: monitor_access(-1);
              endcase
            end
            if (datapath && !registers && rng.chance(30)) datapath_reset_with_accesses();
            else reset_pulse(datapath, registers);
            resets++;
            env.wait_not_pending();
            if (registers || datapath) begin
              env.write_ok(REG_IRQ_ENABLE, IRQ_SNR | IRQ_CNT_SAT | IRQ_COMMIT);
              env.write_ok(REG_SNR_CFG, snr_cfg_value(1, rng.range(0, 3)));
              env.commit();
            end
          end
          env.words.stop();
        end
      join
      env.drain();
      monitor_reads(6);
      $display("%s: %0d resets under traffic, %0d words and %0d register accesses in the first cycle after one",
               name, resets, sb.words_after_reset, sb.accesses_after_reset);
      if (datapath && !registers) $display("%s: %0d of them with accesses inside the reset", name, long_resets);
      if (datapath && !registers && long_resets == 0) sb.fail("no reset had accesses inside it");
      if (resets == 0) sb.fail("no reset was applied");
      if (datapath && sb.words_after_reset < resets) sb.fail("a reset was not followed by a word at once");
      if (sb.accesses_after_reset < resets) sb.fail("a reset was not followed by a register access at once");
    endtask

    task reset_monitors_datapath();
      reset_monitor_test(1'b1, 1'b0);
    endtask

    task reset_monitors_register();
      reset_monitor_test(1'b0, 1'b1);
    endtask

    task reset_monitors_both();
      reset_monitor_test(1'b1, 1'b1);
    endtask


    // MLSE BUILD
    task require_mlse();
      int unsigned data;
      if (!prm.mlse) $fatal(1, "%s runs on the MLSE build only", name);
      env.read(REG_BUILD, data);
      env.read(REG_MLSE_CFG, data);
    endtask

    // Snapshots at random times until the traffic ends. The model checks every
    // read, and the table readbacks are kept to see that the table moved.
    int table_snapshots;
    int table_changes;
    int unsigned last_table[16];

    task table_checkpoints(int low, int high);
      int unsigned values[$];
      while (!traffic_done) begin
        env.cycles(rng.range(low, high));
        if (traffic_done) break;
        checkpoint(values);
        note_table(values);
      end
    endtask

    function void note_table(int unsigned values[$]);
      bit changed = 1'b0;
      for (int e = 0; e < 16; e++) begin
        if (table_snapshots > 0 && values[5 + prm.ntaps + e] != last_table[e]) changed = 1'b1;
        last_table[e] = values[5 + prm.ntaps + e];
      end
      table_snapshots++;
      if (changed) table_changes++;
    endfunction

    // Acceptance on a dispersion-limited record with continuous input, so the
    // latency on the ports is the specified t_(n+WL) - t_n + WIN + 20.
    task mlse_accept();
      longint count;
      int specified;
      real rate;
      require_mlse();
      use_source("pam4");
      count = (record != "") ? words_or(record_words()) : words_or(2000);
      env.words.gap_percent = 0;
      sb.measure_latency = 1'b1;
      sb.count_errors = 1'b1;
      // Only words followed at once by the next are measured, so the
      // measurement stops one output lag after the last word.
      fork
        begin
          play_words(count + prm.mlse_wl);
          env.cycles(prm.output_lag() + 10);
          sb.measure_latency = 1'b0;
        end
        table_checkpoints(500, 3000);
      join
      env.flush();
      env.drain();
      print_decisions();
      rate = env.mlse_invariant(name);
      if (rate < 99.99) sb.fail($sformatf("%.4f%% of the MLSE decisions agree with the untruncated Viterbi, below 99.99%%", rate));
      specified = prm.mlse_wl + prm.mlse_win + 20;
      if (sb.latency_max < 0) begin
        sb.fail("no block came out, latency not measured");
      end else begin
        $display("%s: latency from adc_data to rx_bits %0d to %0d cycles (specified %0d, limit 110)", name,
                 sb.latency_min, sb.latency_max, specified);
        if (sb.latency_max > 110) sb.fail($sformatf("latency %0d exceeds 110 cycles", sb.latency_max));
      end
    endtask

    // Record playback with random gaps, +gap percent of cycles idle and up to
    // +gap_max idle cycles in a row, PAM4 or NRZ by +nrz.
    task mlse_play();
      longint count;
      int gap_max;
      bit nrz;
      require_mlse();
      nrz = $test$plusargs("nrz");
      use_source(nrz ? "nrz" : "pam4");
      if ($value$plusargs("gap_max=%d", gap_max)) env.words.gap_max = gap_max;
      count = (record != "") ? words_or(record_words()) : words_or(1000);
      sb.count_errors = 1'b1;
      sb.pam4 = !nrz;
      if (nrz) begin
        env.write_ok(REG_MODE, mode_value(0, ALG_LMS, 1, 1, 1, 0));
        env.wait_not_pending();
        env.write_ok(REG_COMMIT, COMMIT_GO);
      end
      fork
        play_words(count);
        table_checkpoints(300, 2000);
      join
      print_decisions();
      $display("%s: %0d snapshots, the table moved between %0d of them", name, table_snapshots,
               table_changes);
    endtask

    // Table publishes under traffic with the adaptation on. The table must move.
    task mlse_table();
      longint count;
      require_mlse();
      use_source("pam4");
      count = (record != "") ? words_or(record_words()) : words_or(2000);
      env.write_ok(REG_STEP, step_value(10, 10, rng.range(8, 12), 0));
      env.wait_not_pending();
      env.write_ok(REG_COMMIT, COMMIT_GO);
      fork
        play_words(count);
        table_checkpoints(40, 400);
      join
      $display("%s: %0d snapshots, the table moved between %0d of them", name, table_snapshots,
               table_changes);
      if (table_changes == 0) sb.fail("the table never moved between snapshots");
    endtask

    // Commits under traffic that load the table from TABLE_INIT, by
    // RELOAD_LVL or by a change of modulation, and commits that keep it.
    task mlse_commit();
      int unsigned values[$];
      int reloads = 0;
      int modulation_changes = 0;
      int keeps = 0;
      bit pam4 = 1'b1;
      int nominal[4];
      int round = 0;
      require_mlse();
      use_source("pam4");
      for (int l = 0; l < 4; l++) nominal[l] = env.words.source.level_code(l) * 4;
      fork
        env.words.drive_words(-1);
        begin
          while (sb.words < words_or(1500)) begin
            int kind;
            env.cycles(rng.range(0, 200));
            kind = round % 3;
            round++;
            for (int i = 0; i < 4; i++) begin
              for (int j = 0; j < 4; j++) begin
                if (rng.chance(60)) begin
                  int entry;
                  entry = nominal[j] + (nominal[i] - nominal[1]) / rng.range(3, 12) + rng.range(-20, 20);
                  env.write_ok(REG_TABLE_INIT + 4 * (4 * i + j), 32'(entry) & 'hFFFF);
                end
              end
            end
            if (kind == 0) begin
              pam4 = !pam4;
              env.write_ok(REG_MODE, mode_value(pam4, ALG_LMS, 1, 1, 1, 0));
              modulation_changes++;
              env.commit(rng.chance(50) ? COMMIT_RELOAD_LVL : 0);
            end else if (kind == 1) begin
              keeps++;
              env.commit(rng.chance(50) ? COMMIT_RELOAD_FFE : 0);
            end else begin
              reloads++;
              env.commit(COMMIT_RELOAD_LVL);
            end
            if (rng.chance(70)) begin
              checkpoint(values);
              note_table(values);
            end
          end
          env.words.stop();
        end
      join
      checkpoint(values);
      $display("%s: %0d reloads by RELOAD_LVL, %0d modulation changes, %0d commits that keep the table",
               name, reloads, modulation_changes, keeps);
      if (reloads == 0 || modulation_changes == 0) sb.fail("no reload or no modulation change was taken");
    endtask

    // INGRESS LEVEL MONITOR
    // The scoreboard checks every LEVEL_MON read against the model. The routine
    // adds the checks that hold without the model: the all-zero and full-scale
    // means, the valid bit across both resets, and that windows did close.

    // Reads LEVEL_MON at random times until the model has closed count more
    // windows, then once more after the last result has landed.
    task level_windows(int count, output int unsigned data);
      longint target;
      longint limit;
      target = tme_model_level_windows() + count;
      limit = sb.cycle + 64 * (longint'(1) << LEVEL_WIN_MAX) + 4000;
      while (tme_model_level_windows() < target && sb.cycle < limit) begin
        env.read(REG_LEVEL_MON, data);
        env.cycles(rng.range(0, 12));
      end
      if (tme_model_level_windows() < target) begin
        sb.fail($sformatf("the model closed %0d of %0d level windows", count - (target - tme_model_level_windows()),
                          count));
      end
      env.cycles(8);
      env.read(REG_LEVEL_MON, data);
      if ((data & LEVEL_MON_VALID) == 0) sb.fail($sformatf("LEVEL_MON 0x%08h is not valid after a window", data));
    endtask

    // Lets a few words of the next window in, so that a change lands in mid-window.
    task level_mid_window();
      wait_words(sb.words + rng.range(1, 5));
      env.cycles(rng.range(0, 3));
    endtask

    task level_monitor();
      int unsigned data;
      int unsigned mean;
      longint closed;
      bit largest;
      largest = $test$plusargs("level_win_max");
      env.words.source.use_pattern("zero");
      fork
        env.words.drive_words(-1);
        begin
          env.read(REG_LEVEL_MON, data);
          if (data != 0) sb.fail($sformatf("LEVEL_MON 0x%08h before any window", data));

          // all-zero input from reset, windows of one word
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 0));
          level_windows(4, data);
          if (data != LEVEL_MON_VALID) sb.fail($sformatf("LEVEL_MON 0x%08h on all-zero input", data));

          // the signal, with gaps and a long pause inside a window
          use_source("pam4");
          level_windows(12, data);
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 3));
          level_mid_window();
          env.words.paused = 1'b1;
          env.cycles(rng.range(20, 60));
          env.words.paused = 1'b0;
          level_windows(2, data);
          mean = data & LEVEL_MON_MEAN;
          $display("%s: mean sum of |u| over a word %0d y units, %.2f a sample", name, mean,
                   real'(mean) / prm.p);
          if (mean == 0) sb.fail("LEVEL_MON reads zero on the signal");

          // a change of exponent and of the enable in mid-window, each clearing LEVEL_MON
          level_mid_window();
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 5));
          env.read(REG_LEVEL_MON, data);
          if (data != 0) sb.fail($sformatf("LEVEL_MON 0x%08h just after a LEVEL_MON_CFG write", data));
          level_windows(1, data);
          level_mid_window();
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 2));
          level_mid_window();
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 2));
          level_windows(2, data);
          level_mid_window();
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(0, 2));
          env.cycles(8);
          closed = tme_model_level_windows();
          wait_words(sb.words + 12);
          env.read(REG_LEVEL_MON, data);
          if (tme_model_level_windows() != closed) sb.fail("a level window closed with LEVEL_MON_CFG.EN clear");
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 2));
          level_windows(2, data);

          // presetn in mid-window restarts the monitor at the reset exponent
          level_mid_window();
          env.register_reset(rng.range(1, 3));
          env.read(REG_LEVEL_MON_CFG, data);
          if (data != level_cfg_value(1, 6)) sb.fail($sformatf("LEVEL_MON_CFG 0x%08h after presetn", data));
          env.read(REG_LEVEL_MON, data);
          if (data != 0) sb.fail($sformatf("LEVEL_MON 0x%08h just after presetn", data));
          level_windows(1, data);

          // rst_n in mid-window drops the window and the result
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 4));
          level_windows(1, data);
          level_mid_window();
          env.datapath_reset(rng.range(1, 3));
          env.read(REG_LEVEL_MON, data);
          if (data != 0) sb.fail($sformatf("LEVEL_MON 0x%08h just after rst_n", data));
          env.read(REG_LEVEL_MON_CFG, data);
          if (data != level_cfg_value(1, 4)) sb.fail($sformatf("rst_n changed LEVEL_MON_CFG to 0x%08h", data));
          level_windows(2, data);

          // the largest window
          if (largest) begin
            env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, LEVEL_WIN_MAX));
            level_windows(1, data);
            $display("%s: window of 2^%0d words read 0x%08h", name, LEVEL_WIN_MAX, data);
          end

          // full scale with DC removal off, where every on-time |u| is 127 or 128 codes
          env.words.source.use_pattern("fullscale");
          env.write_ok(REG_DC, dc_value(0, 12));
          commit_running();
          env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, 2));
          level_windows(3, data);
          mean = data & LEVEL_MON_MEAN;
          $display("%s: full scale reads %0d, %.2f y units a sample", name, mean, real'(mean) / prm.p);
          if (mean < 4 * prm.p * prm.code_max() || mean > -4 * prm.p * prm.code_min()) begin
            sb.fail($sformatf("LEVEL_MON mean %0d on full-scale input, expected %0d to %0d", mean,
                              4 * prm.p * prm.code_max(), -4 * prm.p * prm.code_min()));
          end
          env.words.stop();
        end
      join
      env.flush();
      env.drain();
      $display("%s: %0d level windows closed in the model", name, tme_model_level_windows());
    endtask

    // BRING-UP LEVEL
    // The received outer level at the FFE input in y units, from the ingress
    // level monitor. The window starts once the DC loop has settled, four of its
    // time constants of 2**DC_SHIFT / NS words at the reset DC_SHIFT of 12.
    task bring_up_level(bit nrz, output real level);
      int unsigned data;
      int reads = 0;
      wait_words((4 * (1 << 12) + prm.ns - 1) / prm.ns);
      env.write_ok(REG_LEVEL_MON_CFG, level_cfg_value(1, BRING_UP_LEVEL_WIN));
      do begin
        env.read(REG_LEVEL_MON, data);
        reads++;
      end while ((data & LEVEL_MON_VALID) == 0 && reads < 4000);
      if ((data & LEVEL_MON_VALID) == 0) sb.fail("LEVEL_MON shows no window for the bring-up");
      // PAM4 levels of +-1 and +-3 have a mean magnitude of 2, NRZ levels of +-1 one
      level = (nrz ? 1.0 : 1.5) * real'(data & LEVEL_MON_MEAN) / prm.p;
    endtask

    // MLSE AGAINST DFE
    // Either build on a record, brought up by the specified sequence, with its
    // decision errors over the second half of the record printed for the
    // comparison step. Both builds count the same transmitted symbols.
    task mlse_vs_dfe();
      longint count;
      longint expected;
      bit nrz;
      int post = BRING_UP_POST;
      real level;
      real scale;
      int unsigned values[$];
      nrz = $test$plusargs("nrz");
      use_source(nrz ? "nrz" : "pam4");
      if (record == "") $fatal(1, "%s needs a record", name);
      count = record_words();
      env.words.gap_percent = 0;
      sb.count_errors = 1'b1;
      sb.pam4 = !nrz;
      sb.late_from = env.words.source.record_symbols / 2;
      // An NRZ block of the DFE build needs two words, so the last word may not come out.
      sb.late_to = (count - 1) * prm.p - prm.dsym;
      if (sb.late_to > env.words.source.record_symbols) sb.late_to = env.words.source.record_symbols;
      expected = sb.late_to - sb.late_from;

      // The level is measured on a first pass of the record under the reset
      // settings. rst_n then clears the datapath and the counts, and the
      // record plays again from its start with the commit at its first word,
      // so that both builds adapt over the same symbols as before the
      // measurement existed.
      void'($value$plusargs("post=%d", post));
      env.write_ok(REG_MODE, mode_value(!nrz, ALG_LMS, 1, 1, 1, 0));
      sb.count_errors = 1'b0;
      fork
        env.words.drive_words(-1);
        begin
          bring_up_level(nrz, level);
          env.words.stop();
        end
      join
      $display("%s: received outer level %.1f y units from LEVEL_MON after %0d words", name, level, sb.words);
      $display("%s: for comparison, half the distance between the mean samples of symbols 3 and 0 is %.1f y units",
               name, 4 * env.words.source.outer_estimate(ESTIMATE_SYMBOLS));
      env.datapath_reset(2);
      env.words.source.use_record(env.words.source.path);
      sb.count_errors = 1'b1;

      // Both builds start with the same post-cursor, in 1/256 of the levels,
      // and with levels scaled to the received outer level
      scale = level / (4 * env.words.source.level_code(3));
      $display("%s: level scale %.3f", name, scale);
      if (prm.mlse) begin
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            int entry;
            entry = $rtoi(scale * (4 * env.words.source.level_code(j)
                                   + post * 4.0 * env.words.source.level_code(i) / 256.0));
            env.write_ok(REG_TABLE_INIT + 4 * (4 * i + j), 32'(entry) & 'hFFFF);
          end
        end
      end else begin
        int levels[4];
        foreach (levels[l]) levels[l] = $rtoi(scale * 4 * env.words.source.level_code(l));
        env.write_ok(REG_LEVEL01, pair_value(levels[0], levels[1]));
        env.write_ok(REG_LEVEL23, pair_value(levels[2], levels[3]));
        env.write_ok(REG_THR01, pair_value((levels[0] + levels[1]) / 2, (levels[1] + levels[2]) / 2));
        env.write_ok(REG_THR2, pair_value((levels[2] + levels[3]) / 2, 0));
        env.write_ok(REG_TAP_INIT, 32'(2 * post) & 'hFFFF);
      end
      commit_with_traffic(COMMIT_GO | COMMIT_RELOAD_FFE | COMMIT_RELOAD_LVL, count);
      env.flush();
      env.drain();

      checkpoint(values);
      if (prm.mlse) begin
        string line = "";
        for (int e = 0; e < 16; e++) line = {line, $sformatf(" %0d", int'(signed'(values[5 + prm.ntaps + e][15:0])))};
        $display("%s: table%s", name, line);
      end else begin
        $display("%s: tap %0d", name, int'(signed'(values[0][15:0])));
      end
      print_decisions();
      for (longint g = 0; g * sb.segment_symbols < sb.late_to; g++) begin
        $display("%s: errors in symbols %0d to %0d: %0d", name, g * sb.segment_symbols,
                 (g + 1) * sb.segment_symbols - 1, sb.segment_errors.exists(g) ? sb.segment_errors[g] : 0);
      end
      $display("%s: %s build: %0d decision errors in symbols %0d to %0d (%0d counted)", name,
               prm.mlse ? "MLSE" : "DFE", sb.late_errors, sb.late_from, sb.late_to - 1, sb.late_decided);
      if (sb.late_decided != expected) begin
        sb.fail($sformatf("%0d symbols of the second half were counted, expected %0d", sb.late_decided, expected));
      end
      if (prm.mlse) begin
        real rate;
        rate = env.mlse_invariant(name);
        if (rate < 99.99) begin
          sb.fail($sformatf("%.4f%% of the MLSE decisions agree with the untruncated Viterbi, below 99.99%%", rate));
        end
      end
    endtask

  endclass

endpackage
