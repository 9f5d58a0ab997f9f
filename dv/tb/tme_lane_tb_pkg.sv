package tme_lane_tb_pkg;

  import tme_tb_regs_pkg::*;
  import tme_tb_pkg::*;
  import tme_cdr_tb_pkg::cdr_env;
  import tme_cdr_tb_pkg::cdr_params;

  // INTERPOLATOR MODEL AND CLOCK-RECOVERY MODEL
  import "DPI-C" function real tme_pi_adc_header(input string key);
  import "DPI-C" function void tme_pi_adc_set_offset_ppm(input real ppm);
  import "DPI-C" function void tme_pi_adc_set_jitter(input real amplitude, input real frequency,
                                                     input real phase);
  import "DPI-C" function void tme_pi_adc_set_start_phase(input real phase);
  import "DPI-C" function void tme_pi_adc_set_initial_code(input int code);
  import "DPI-C" function longint tme_pi_adc_theta();
  import "DPI-C" function longint tme_pi_adc_slew_errors();
  import "DPI-C" function int tme_cdr_model_new(input int p, input int sps, input int adc_w, input int build);
  import "DPI-C" function int unsigned tme_cdr_model_peek_reg(input int handle, input int addr);
  import "DPI-C" function void tme_cdr_model_change_words(input int handle, output longint words,
                                                        output longint with_restart, output longint held);

  // CLOCK-RECOVERY REGISTERS
  localparam int CDR_CTRL = tme_cdr_tb_pkg::REG_CTRL;
  localparam int CDR_GAIN = tme_cdr_tb_pkg::REG_GAIN;
  localparam int CDR_SLEW = tme_cdr_tb_pkg::REG_SLEW;
  localparam int CDR_OVERRIDE_CODE = tme_cdr_tb_pkg::REG_OVERRIDE_CODE;
  localparam int CDR_CODE_INIT = tme_cdr_tb_pkg::REG_CODE_INIT;
  localparam int CDR_LOCK_CFG = tme_cdr_tb_pkg::REG_LOCK_CFG;
  localparam int CDR_ACQ_CFG = tme_cdr_tb_pkg::REG_ACQ_CFG;
  localparam int CDR_STATUS = tme_cdr_tb_pkg::REG_STATUS;
  localparam int CDR_FREQ = tme_cdr_tb_pkg::REG_FREQ;
  localparam int CDR_PHASE = tme_cdr_tb_pkg::REG_PHASE;
  localparam int CDR_LEVEL = tme_cdr_tb_pkg::REG_LEVEL;
  localparam int CDR_WINDOW_ERROR = tme_cdr_tb_pkg::REG_WINDOW_ERROR;
  localparam int CDR_LOCK_LOST = tme_cdr_tb_pkg::REG_LOCK_LOST;
  localparam int CDR_IRQ_STATUS = tme_cdr_tb_pkg::REG_IRQ_STATUS;
  localparam int CDR_IRQ_ENABLE = tme_cdr_tb_pkg::REG_IRQ_ENABLE;

  localparam int unsigned CDR_ENABLE = 'h01;
  localparam int unsigned CDR_FREEZE = 'h02;
  localparam int unsigned CDR_OVERRIDE = 'h04;
  localparam int unsigned CDR_SRC = 'h08;
  localparam int unsigned CDR_FD_EN = 'h20;
  localparam int unsigned CDR_RESTART = 'h100;

  // Product settings of the lane, stated in the verification notes
  localparam int unsigned PRODUCT_GAIN = 'h0013_BB6A;  // KP 10, KI 6, KP_ACQ 11, KI_ACQ 11, FD_SHIFT 19
  localparam int unsigned PRODUCT_LOCK_CFG = 'h0170_5808;  // windows of 256 words, THR 88 and 112, runs of 1
  localparam int unsigned NRZ_LOCK_CFG = 'h01A0_8008;  // windows of 256 words, THR 128 and 160, runs of 1

  localparam real TWO_PI = 6.283185307179586;

  // Slew limit in force, read by the assertion of the testbench
  int slew_max = 4;
  longint slew_checks;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic int gray(int level);
    return level ^ (level >> 1);
  endfunction

  // LANE MONITOR
  // Follows every input word from the interpolator to the decided port. The
  // symbols the interpolator reports are kept by their record index, so the
  // decided symbols can be correlated against the transmitted sequence at a
  // fixed alignment. A change of the best alignment is a cycle slip.
  class lane_word;
    longint word;
    longint first;
    real offset;
  endclass

  class lane_monitor;
    virtual tme_adc_if adc;
    virtual tme_cdr_tb_if cdr;
    virtual tme_lane_tb_if lane;
    int p;
    int delay;  // decision delay of the equalizer in symbols

    localparam int RING = 1 << 16;
    int ring_symbol[RING];
    longint ring_index[RING];
    lane_word in_flight[$];

    longint cycle;
    longint lock_rise = -1;  // cycle of the latest rise of lock
    longint lock_fall = -1;
    bit lock_now;
    longint lock_rises;
    longint lock_falls;

    // alignment and errors, while counting
    bit counting;
    bit anchored;
    longint lag;  // record index minus receiver index of the decided symbols
    int pending;
    int pending_lag;
    longint slips;
    longint decided_words;
    longint decided_since_reset;  // decided words since rst_n, as the model counts them
    longint symbol_errors;
    longint bit_errors;
    longint bits;
    longint unknown_symbols;

    // interpolator alignment, while counting
    longint interp_lag;
    bit interp_lag_known;
    longint interp_slips;
    int trace;  // prints the loop every this many cycles when above 0
    int cdr_model = -1;

    // sampling phase, while measuring
    bit measuring;
    longint phase_words;
    real phase_sum;
    real phase_square;
    real phase_worst;

    function new(virtual tme_adc_if adc, virtual tme_cdr_tb_if cdr, virtual tme_lane_tb_if lane,
                 int p, int delay);
      this.adc = adc;
      this.cdr = cdr;
      this.lane = lane;
      this.p = p;
      this.delay = delay;
      foreach (ring_index[i]) ring_index[i] = -1;
      void'($value$plusargs("trace=%d", trace));
    endfunction

    task run();
      forever begin
        @(negedge adc.clk);
        #3;
        sample();
        cycle++;
      end
    endtask

    function void start_counting();
      counting = 1'b1;
      anchored = 1'b0;
      pending = 0;
      slips = 0;
      decided_words = 0;
      symbol_errors = 0;
      bit_errors = 0;
      bits = 0;
      unknown_symbols = 0;
      interp_lag_known = 1'b0;
      interp_slips = 0;
    endfunction

    function void start_measuring();
      measuring = 1'b1;
      phase_words = 0;
      phase_sum = 0.0;
      phase_square = 0.0;
      phase_worst = 0.0;
    endfunction

    function real phase_mean();
      return phase_words > 0 ? phase_sum / real'(phase_words) : 0.0;
    endfunction

    function real phase_rms();
      return phase_words > 0 ? $sqrt(phase_square / real'(phase_words)) : 0.0;
    endfunction

    function real ber();
      return bits > 0 ? real'(bit_errors) / real'(bits) : 1.0;
    endfunction

    function void sample();
      bit rst_n;
      lane_word entry;
      longint now_lag;

      rst_n = adc.rst_n === 1'b1;
      if (!rst_n) begin
        in_flight.delete();
        decided_since_reset = 0;
      end

      if (rst_n && cdr.lock === 1'b1 && !lock_now) begin
        lock_rise = cycle;
        lock_rises++;
      end
      if (rst_n && cdr.lock !== 1'b1 && lock_now) begin
        lock_fall = cycle;
        lock_falls++;
      end
      lock_now = rst_n && cdr.lock === 1'b1;

      if (trace > 0 && cycle % trace == 0) begin
        $display("trace %0d: code %0d, lock %b, offset %+.4f UI, lag %0d, F %0d, LVI %0d, WINDOW_ERROR %0d",
                 cycle, lane.pi_code, cdr.lock, lane.offset, lane.first_symbol - lane.word * p,
                 cdr_model < 0 ? 0 : int'(tme_cdr_model_peek_reg(cdr_model, CDR_FREQ)),
                 cdr_model < 0 ? 0 : tme_cdr_model_peek_reg(cdr_model, CDR_LEVEL),
                 cdr_model < 0 ? 0 : tme_cdr_model_peek_reg(cdr_model, CDR_WINDOW_ERROR));
      end

      // input word
      if (rst_n && lane.adc_valid === 1'b1) begin
        entry = new();
        entry.word = lane.word;
        entry.first = lane.first_symbol;
        entry.offset = lane.offset;
        in_flight.push_back(entry);
        if (magnitude(lane.offset) < 0.4) begin
          for (int k = 0; k < p; k++) begin
            longint index = lane.first_symbol + k;
            ring_symbol[int'(index & (RING - 1))] = int'(lane.tx_symbols[2*k+:2]);
            ring_index[int'(index & (RING - 1))] = index;
          end
        end
        if (counting) begin
          now_lag = lane.first_symbol - lane.word * p;
          if (interp_lag_known && now_lag != interp_lag) interp_slips++;
          interp_lag = now_lag;
          interp_lag_known = 1'b1;
        end
        if (measuring) begin
          phase_words++;
          phase_sum += lane.offset;
          phase_square += lane.offset * lane.offset;
          if (magnitude(lane.offset) > phase_worst) phase_worst = magnitude(lane.offset);
        end
      end

      // decided word
      if (rst_n && adc.obs_valid === 1'b1) begin
        if (in_flight.size() == 0) begin
          $error("cycle %0d: a decided word came out with no input word in flight", cycle);
        end else begin
          entry = in_flight.pop_front();
          decided_since_reset++;
          if (counting) correlate(entry);
        end
      end
    endfunction

    // Errors of a decided word against the record at alignment lag_try, and the
    // symbols of the record that were not seen.
    function int errors_at(lane_word entry, longint lag_try, output int unknown);
      int errors = 0;
      unknown = 0;
      for (int k = 0; k < p; k++) begin
        longint index = entry.word * p + k + lag_try;
        int slot = int'(index & (RING - 1));
        if (ring_index[slot] != index) begin
          unknown++;
          continue;
        end
        if (int'(adc.obs_decisions[2*k+:2]) != ring_symbol[slot]) errors++;
      end
      return errors;
    endfunction

    function void correlate(lane_word entry);
      int unknown;
      int best_errors;
      int errors;
      longint best_lag;
      longint base;
      bit pam4;

      decided_words++;
      base = anchored ? lag : entry.first - entry.word * p - delay;
      best_lag = base;
      best_errors = errors_at(entry, base, unknown);
      for (int d = -4; d <= 4; d++) begin
        int other_unknown;
        if (d == 0) continue;
        errors = errors_at(entry, base + d, other_unknown);
        if (other_unknown <= unknown && errors < best_errors) begin
          best_errors = errors;
          best_lag = base + d;
        end
      end

      if (!anchored) begin
        if (unknown > p / 2) return;
        lag = best_lag;
        anchored = 1'b1;
      end else if (best_lag != lag) begin
        errors = errors_at(entry, lag, unknown);
        if (errors > p / 4 && best_errors * 4 < errors) begin
          if (pending > 0 && pending_lag == best_lag) pending++;
          else begin
            pending = 1;
            pending_lag = best_lag;
          end
          if (pending >= 2) begin
            slips++;
            $display("cycle %0d: cycle slip, alignment %0d to %0d", cycle, lag, best_lag);
            lag = best_lag;
            pending = 0;
          end
        end else pending = 0;
      end else pending = 0;

      // bit errors at the held alignment
      pam4 = adc.obs_pam4 === 1'b1;
      for (int k = 0; k < p; k++) begin
        longint index = entry.word * p + k + lag;
        int slot = int'(index & (RING - 1));
        int decided = int'(adc.obs_decisions[2*k+:2]);
        if (ring_index[slot] != index) begin
          unknown_symbols++;
          continue;
        end
        bits += pam4 ? 2 : 1;
        if (decided != ring_symbol[slot]) begin
          symbol_errors++;
          if (pam4) bit_errors += $countones(2'(gray(decided) ^ gray(ring_symbol[slot])));
          else bit_errors++;
        end
      end
    endfunction
  endclass

  // LANE TESTS
  class lane_tests;
    virtual tme_adc_if adc;
    virtual tme_apb_if apb;
    virtual tme_cdr_tb_if cbus;
    virtual tme_lane_tb_if lane;
    tme_tb_params prm;
    cdr_params cprm;
    tme_env edc;
    cdr_env cdr;
    lane_monitor mon;
    tme_rng rng;
    string name;
    string record;
    int build;
    int pi_delay;
    int failures;

    // settings of the run
    int unsigned gain = PRODUCT_GAIN;
    int unsigned lock_cfg = PRODUCT_LOCK_CFG;
    bit lock_cfg_given;
    bit pam4 = 1'b1;
    real centre_phase;  // eye centre of the record, 1/128 UI
    real far_ppm;  // frequency offset of the far end, kept across a change of record
    int lag_windows;  // windows that ended between a change of record and its change word
    real best_phase;
    real tolerance_ui = 0.05;  // mean sampling offset from the eye centre in lock
    real false_lock_ui = 0.2;  // no word of a settled lock may sample further out
    longint lock_limit;  // cycles, 2^18 symbols
    int settle = 0;  // least cycles from lock to the phase measurement

    function new(virtual tme_adc_if adc, virtual tme_apb_if apb, virtual tme_cdr_tb_if cbus,
                 virtual tme_lane_tb_if lane, int p, int ntaps, int adc_w, int coef_w, int sps,
                 int max_pos, int build, int mlse_block, int mlse_acq, int mlse_tb, int pi_delay,
                 int unsigned seed, string record);
      string hex;
      this.adc = adc;
      this.apb = apb;
      this.cbus = cbus;
      this.lane = lane;
      this.build = build;
      this.pi_delay = pi_delay;
      this.record = record;
      prm = new(p, ntaps, adc_w, coef_w, sps, max_pos);
      if (build == 1) prm.set_mlse(mlse_block, mlse_acq, mlse_tb);
      cprm = new(p, sps, adc_w, build);
      edc = new(adc, apb, prm, seed);
      cdr = new(cbus, cprm, seed ^ 32'h5A5A_0F0F);
      rng = edc.rng;
      mon = new(adc, cbus, lane, p, prm.dsym);
      if (!$value$plusargs("test=%s", name)) name = "lane_smoke";
      if ($value$plusargs("gain=%s", hex)) gain = hex.atohex();
      lock_cfg_given = $value$plusargs("lock_cfg=%s", hex);
      if (lock_cfg_given) lock_cfg = hex.atohex();
      void'($value$plusargs("tolerance=%f", tolerance_ui));
      void'($value$plusargs("settle=%d", settle));
      centre_phase = tme_pi_adc_header("centre_phase");
      mode_pam4 = tme_pi_adc_header("pam4") != 0.0;
      best_phase = tme_pi_adc_header("best_phase");
      pam4 = tme_pi_adc_header("pam4") != 0.0;
      if (!pam4 && !lock_cfg_given) lock_cfg = NRZ_LOCK_CFG;
      lock_limit = ((longint'(1) << 18) + p - 1) / p;
      cdr.sb.max_cycles = 1 << 30;
      edc.sb.watchdog_limit = 4000;
    endfunction

    // TEST SELECTION
    task run();
      $display("%s: record %s, P = %0d, %s build, centre phase %.2f, best phase %.0f, GAIN 0x%06h",
               name, record, prm.p, build == 1 ? "MLSE" : "DFE", centre_phase, best_phase, gain);
      case (name)
        "lane_smoke": smoke();
        "lane_sign": sign();
        "lane_acquire": acquire();
        "lane_track": track();
        "lane_holdover": holdover();
        "lane_mse": mse();
        "lane_jitter_transfer": jitter_transfer();
        "lane_jitter_tolerance": jitter_tolerance();
        "lane_bring_up": bring_up_order();
        "lane_resets": resets();
        "lane_modulation": modulation_changes();
        default: $fatal(1, "unknown lane test %s", name);
      endcase
      finish();
    endtask

    function void fail(string what);
      failures++;
      $error("%s: %s", name, what);
    endfunction

    function real plus_real(string key, real fallback);
      real value = fallback;
      void'($value$plusargs({key, "=%f"}, value));
      return value;
    endfunction

    function int plus_int(string key, int fallback);
      int value = fallback;
      void'($value$plusargs({key, "=%d"}, value));
      return value;
    endfunction

    // Comma-separated numbers of a plusarg
    function void plus_list(string key, string fallback, ref real values[$]);
      string text = fallback;
      int start = 0;
      void'($value$plusargs({key, "=%s"}, text));
      values.delete();
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          if (i > start) values.push_back(text.substr(start, i - 1).atoreal());
          start = i + 1;
        end
      end
    endfunction

    // The code that samples at a phase of the record (1/128 UI) with no start phase
    function int code_of_phase(real phase);
      int code = int'($floor(-phase + 0.5));
      return ((code % 128) + 128) % 128;
    endfunction

    // START
    // Both resets of both blocks are held, the equalizer is frozen and the
    // clock recovery gets its settings before the lane reset ends.
    task start(bit freeze_edc = 1'b1);
      int model;
      tme_model_init(prm.p, prm.ntaps, prm.adc_w, prm.coef_w, prm.sps, prm.max_pos);
      if (prm.mlse) tme_model_mlse_init(prm.mlse_block, prm.mlse_acq, prm.mlse_tb);
      model = tme_cdr_model_new(prm.p, prm.sps, prm.adc_w, build);
      if (model < 0) $fatal(1, "no clock-recovery model slot");
      cdr.model = model;
      cdr.sb.model = model;
      mon.cdr_model = model;
      adc.rst_n = 1'b0;
      apb.presetn = 1'b0;
      cbus.presetn = 1'b0;
      lane.drop = 1'b0;
      edc.bus.put_idle();
      cdr.bus.put_idle();
      fork
        edc.sb.run();
        cdr.sb.run();
        mon.run();
      join_none
      edc.cycles(rng.range(2, 6));
      apb.presetn = 1'b1;
      edc.cycles(rng.range(0, 2));
      cbus.presetn = 1'b1;
      edc.cycles(1);
      if (freeze_edc) edc.write_ok(REG_CTRL, CTRL_FREEZE);
      configure_cdr();
      adc.rst_n = 1'b1;
      $display("%s: lane reset released at cycle %0d", name, mon.cycle);
      restore_mode();
    endtask

    // With +reset_settings=1 the host leaves GAIN and LOCK_CFG at reset.
    task configure_cdr();
      if (plus_int("reset_settings", 0) == 0) begin
        cdr.write_ok(CDR_GAIN, gain);
        cdr.write_ok(CDR_LOCK_CFG, lock_cfg);
      end
      cdr.write_ok(CDR_IRQ_ENABLE, 'hF);
      if (!pam4) edc.write_ok(REG_MODE, mode_value(0, ALG_LMS, 1, 1, 1, 0));
    endtask

    // The equalizer's active configuration returns to PAM4 with rst_n, and a
    // commit, refused while rst_n is low, brings back the shadow NRZ mode.
    task restore_mode();
      if (!pam4) edc.commit();
    endtask

    // A lane reset of the given length with new conditions of the far end
    task lane_reset(real ppm, real start_ui, int length = 3);
      adc.rst_n = 1'b0;
      far_ppm = ppm;
      tme_pi_adc_set_offset_ppm(ppm);
      tme_pi_adc_set_start_phase(start_ui);
      edc.cycles(length);
      adc.rst_n = 1'b1;
      restore_mode();
    endtask

    // Waits for lock, at most limit cycles. Returns the cycles from now, or -1.
    task wait_lock(longint limit, output longint cycles);
      longint begin_cycle = mon.cycle;
      cycles = -1;
      while (mon.cycle - begin_cycle < limit) begin
        edc.cycles(1);
        if (cbus.lock === 1'b1) begin
          cycles = mon.cycle - begin_cycle;
          return;
        end
      end
    endtask

    // Runs a number of cycles and measures the sampling phase over them.
    task measure_phase(longint count, output real mean, output real worst);
      mon.start_measuring();
      edc.cycles(int'(count));
      mon.measuring = 1'b0;
      mean = mon.phase_mean();
      worst = mon.phase_worst;
    endtask

    // Start phase in UI that puts the first sampling instant at a given offset
    // from the eye centre, at the reset code
    function real start_for_offset(real offset_ui);
      return centre_phase / 128.0 + offset_ui;
    endfunction

    // One acquisition: lane reset at an offset and start phase, lock within
    // 2^18 symbols, and the phase over the last 256 cycles of those symbols
    // (or the 256 cycles after a later lock). Returns 1 when every limit held.
    task acquire_once(real ppm, real offset_ui, output bit ok, output longint lock_cycles,
                      output real mean, output real worst);
      longint released;
      lane_reset(ppm, start_for_offset(offset_ui));
      released = mon.cycle;
      wait_lock(lock_limit, lock_cycles);
      ok = 1'b1;
      mean = 0.0;
      worst = 0.0;
      if (lock_cycles < 0) begin
        ok = 1'b0;
        return;
      end
      edc.cycles(settle);
      while (mon.cycle < released + lock_limit - 256) edc.cycles(1);
      measure_phase(256, mean, worst);
      if (magnitude(mean) > tolerance_ui || worst > false_lock_ui || cbus.lock !== 1'b1) ok = 1'b0;
    endtask

    // Lock from a start offset, then a fixed settling time. Returns the lock
    // cycles, or -1 after a failure.
    task lock_up(real ppm, real offset_ui, output longint lock_cycles);
      lane_reset(ppm, start_for_offset(offset_ui));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) begin
        fail($sformatf("no lock within 2^18 symbols at %+.0f ppm from %+.3f UI", ppm, offset_ui));
        return;
      end
      $display("%s: %+.0f ppm from %+.3f UI: locked after %0d symbols", name, ppm, offset_ui, lock_cycles * prm.p);
      mon.start_counting();
      edc.cycles(plus_int("hold_settle", 400));
      $display("%s: %0d cycle slips (%0d by the interpolator) and %0d lock losses in the %0d cycles after lock",
               name, mon.slips, mon.interp_slips, mon.lock_falls, plus_int("hold_settle", 400));
      if (mon.slips + mon.interp_slips != 0) fail("cycle slips in the first cycles of lock");
    endtask

    // TESTS
    task smoke();
      longint lock_cycles;
      real mean, worst;
      start();
      tme_pi_adc_set_offset_ppm(plus_real("ppm", 0.0));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) begin
        fail($sformatf("no lock within %0d cycles", lock_limit));
        return;
      end
      edc.cycles(settle);
      mon.start_counting();
      measure_phase(plus_int("cycles", 400), mean, worst);
      $display("%s: locked after %0d cycles (%0d symbols), mean offset %+.4f UI, worst %.4f UI, %0d slips",
               name, lock_cycles, lock_cycles * prm.p, mean, worst, mon.slips);
      if (magnitude(mean) > tolerance_ui) fail($sformatf("mean offset %.4f UI beyond %.3f", mean, tolerance_ui));
      if (mon.slips != 0) fail($sformatf("%0d cycle slips", mon.slips));
      snapshot_check();
    endtask

    // Sign of the loop. The interpolator model gives the direction: with the
    // code held by OVERRIDE, the model's offset is read at two codes a step
    // apart. The loop, released from a small late and a small early offset,
    // must move the code the way that the model says reduces the offset.
    task sign();
      int code0;
      real offset_a, offset_b, sensitivity;
      real offsets[2] = '{0.06, -0.06};
      int span = plus_int("sign_cycles", 150);
      start();
      code0 = 0;
      cdr.write_ok(CDR_OVERRIDE_CODE, code0);
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_OVERRIDE | CDR_FD_EN);
      tme_pi_adc_set_start_phase(start_for_offset(0.0));
      edc.cycles(pi_delay + 16);
      offset_a = lane.offset;
      cdr.write_ok(CDR_OVERRIDE_CODE, code0 + 1);
      edc.cycles(pi_delay + 16);
      offset_b = lane.offset;
      sensitivity = offset_b - offset_a;
      $display("%s: interpolator model: offset %+.5f UI at code %0d, %+.5f UI at code %0d", name, offset_a,
               code0, offset_b, code0 + 1);
      if (magnitude(sensitivity) < 0.5 / 128.0) begin
        fail("the interpolator model's offset did not follow the code");
        return;
      end
      foreach (offsets[i]) begin
        longint theta0, theta1;
        real start_offset;
        int expected;
        int moved;
        lane_reset(0.0, start_for_offset(offsets[i]));
        edc.cycles(pi_delay + 100);
        start_offset = lane.offset;
        expected = ((start_offset > 0.0) == (sensitivity > 0.0)) ? -1 : 1;
        theta0 = tme_pi_adc_theta();
        cdr.write_ok(CDR_CTRL, CDR_ENABLE);
        edc.cycles(span);
        theta1 = tme_pi_adc_theta();
        moved = int'(theta1 - theta0);
        $display("%s: from %+.4f UI the code moved %+0d steps in %0d cycles, the model asks for %s, offset now %+.4f UI",
                 name, start_offset, moved, span, expected > 0 ? "up" : "down", lane.offset);
        if (moved == 0 || (moved > 0) != (expected > 0)) begin
          fail($sformatf("from %+.4f UI the code moved %+0d, the interpolator model asks for %s", start_offset,
                         moved, expected > 0 ? "up" : "down"));
        end
        cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_OVERRIDE | CDR_FD_EN);
      end
    endtask

    // Acquisition from start offsets spread over the UI at several frequency
    // offsets: lock within 2^18 symbols, mean offset within the tolerance and
    // no settled word beyond the false-lock bound.
    task acquire();
      real ppms[$];
      real phases[$];
      int passed = 0;
      int total = 0;
      longint slowest = 0;
      plus_list("ppm_list", "0,100,-100,200,-200", ppms);
      plus_list("phase_list", "0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15", phases);
      start();
      foreach (ppms[i]) begin
        foreach (phases[j]) begin
          bit ok;
          longint lock_cycles;
          real mean, worst;
          real offset_ui = phases[j] / 16.0;
          if (offset_ui > 0.5) offset_ui -= 1.0;
          acquire_once(ppms[i], offset_ui, ok, lock_cycles, mean, worst);
          total++;
          if (ok) passed++;
          if (lock_cycles > slowest) slowest = lock_cycles;
          $display("%s: %+4.0f ppm from %+.4f UI: %s after %0d cycles (%0d symbols), mean offset %+.4f UI, worst %.4f UI%s",
                   name, ppms[i], offset_ui, lock_cycles < 0 ? "no lock" : "lock", lock_cycles,
                   lock_cycles * prm.p, mean, worst, ok ? "" : "  FAILED");
          if (!ok) fail($sformatf("acquisition at %+.0f ppm from %+.4f UI failed its limits", ppms[i], offset_ui));
        end
      end
      $display("%s: %0d of %0d acquisitions within limits, slowest lock %0d symbols (limit %0d), mean offset within %.3f UI and every word within %.2f UI over the last 256 cycles of 2^18 symbols, at least %0d cycles after lock",
               name, passed, total, slowest * prm.p, lock_limit * prm.p, tolerance_ui, false_lock_ui, settle);
    endtask

    // Tracking at a frequency offset with no cycle slip
    task track();
      real ppms[$];
      longint symbols = longint'(plus_int("symbols", 1 << 16));
      string source = "early";
      void'($value$plusargs("source=%s", source));
      plus_list("ppm_list", "200,-200", ppms);
      start();
      foreach (ppms[i]) begin
        longint lock_cycles;
        real mean, worst;
        lock_up(ppms[i], 0.25, lock_cycles);
        if (lock_cycles < 0) continue;
        if (source != "early") select_source(source);
        mon.start_counting();
        measure_phase((symbols + prm.p - 1) / prm.p, mean, worst);
        $display("%s: %+4.0f ppm: locked after %0d symbols, %0d symbols tracked, %0d cycle slips (%0d by the interpolator), %0d lock losses, BER %.2e (%0d of %0d bits), mean offset %+.4f UI, rms %.4f UI, worst %.4f UI",
                 name, ppms[i], lock_cycles * prm.p, mon.decided_words * prm.p, mon.slips, mon.interp_slips,
                 mon.lock_falls, mon.ber(), mon.bit_errors, mon.bits, mean, mon.phase_rms(), worst);
        if (mon.slips != 0 || mon.interp_slips != 0) fail($sformatf("cycle slips at %+.0f ppm", ppms[i]));
        if (cbus.lock !== 1'b1) fail("lock was lost");
        if (i == 0 && plus_int("holdover", 0) != 0) holdover_events(ppms[i]);
        mon.counting = 1'b0;
      end
    endtask

    // Tracking source after lock. "decided" must be accepted, with the
    // tracking gains of +track_gain when given, and "decided_refused" must be
    // refused, after which the loop tracks on as before.
    task select_source(string source);
      int unsigned data;
      bit err;
      int unsigned track_gain;
      if ($value$plusargs("track_gain=%h", track_gain)) cdr.write_ok(CDR_GAIN, track_gain);
      cdr.bus.transfer(1'b1, CDR_CTRL, CDR_ENABLE | CDR_FD_EN | CDR_SRC, 'hF, data, err);
      $display("%s: write of CTRL.SRC %s at cycle %0d, lock %b", name, err ? "refused" : "accepted", mon.cycle,
               cbus.lock);
      case (source)
        "decided": if (err) fail("the decided source was refused");
        "decided_refused": begin
          if (!err) fail("the decided source was accepted");
          cdr.bus.transfer(1'b1, CDR_CTRL, CDR_SRC, 'h1, data, err);
          if (!err) fail("the decided source was accepted by a strobe of byte 0");
          cdr.bus.transfer(1'b1, CDR_CTRL, CDR_SRC, 'h2, data, err);
          if (err) fail("a write of CTRL that leaves SRC clear was refused");
          cdr.read(CDR_CTRL, data);
          if (data != (CDR_ENABLE | CDR_FD_EN)) fail($sformatf("CTRL reads 0x%0h after the refusals", data));
        end
        default: fail($sformatf("unknown source %s", source));
      endcase
      edc.cycles(plus_int("hold_settle", 400));
      if (mon.slips + mon.interp_slips != 0) fail("cycle slips after the source change");
    endtask

    // Freeze, loss of signal and an observation gap of 64 cycles, each in
    // lock at a frequency offset: no slip and back in lock without a new
    // acquisition.
    task holdover();
      real ppm = plus_real("ppm", 200.0);
      longint lock_cycles;
      start();
      lock_up(ppm, 0.25, lock_cycles);
      if (lock_cycles < 0) return;
      mon.start_counting();
      holdover_events(ppm);
    endtask

    task holdover_events(real ppm);
      int hold = plus_int("hold", 64);
      longint locks0, losses0, escapes, limits, windows, active;
      edc.cycles(200);
      cdr.events(locks0, losses0, escapes, limits, windows, active);

      // freeze
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_FREEZE | CDR_FD_EN);
      edc.cycles(hold);
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_FD_EN);
      edc.cycles(300);
      holdover_report("freeze", locks0, losses0);

      // loss of signal, by a magnitude no sample reaches
      edc.write_ok(REG_LOS_CFG, (16 << 16) | 255);
      edc.commit();
      wait_los(1'b1, 400);
      edc.cycles(hold);
      edc.write_ok(REG_LOS_CFG, (16 << 16) | 16);
      edc.commit();
      wait_los(1'b0, 400);
      edc.cycles(300);
      holdover_report("loss of signal", locks0, losses0);

      // observation gap
      lane.drop = 1'b1;
      edc.cycles(64);
      lane.drop = 1'b0;
      edc.cycles(300);
      holdover_report("gap of 64 cycles", locks0, losses0);
      $display("%s: holdover at %+.0f ppm: %0d cycle slips (%0d by the interpolator), BER %.2e over %0d bits",
               name, ppm, mon.slips, mon.interp_slips, mon.ber(), mon.bits);
    endtask

    task wait_los(bit level, int limit);
      for (int i = 0; i < limit; i++) begin
        if ((adc.los === 1'b1) == level) begin
          $display("%s: los %0d at cycle %0d", name, level, mon.cycle);
          return;
        end
        edc.cycles(1);
      end
      fail($sformatf("los did not become %0d within %0d cycles", level, limit));
    endtask

    task holdover_report(string event_name, longint locks0, longint losses0);
      longint locks, losses, escapes, limits, windows, active;
      cdr.events(locks, losses, escapes, limits, windows, active);
      $display("%s: after %s: lock %b, %0d new locks, %0d losses, %0d slips so far", name, event_name,
               cbus.lock, locks - locks0, losses - losses0, mon.slips + mon.interp_slips);
      if (cbus.lock !== 1'b1) fail($sformatf("not in lock after %s", event_name));
      if (locks != locks0 || losses != losses0) fail($sformatf("a new acquisition after %s", event_name));
      if (mon.slips + mon.interp_slips != 0) fail($sformatf("cycle slip by %s", event_name));
    endtask

    // MSE in lock against the same record sampled at its best phase. The
    // equalizer trains for the same number of words in both halves, first at
    // the code of the best phase held by OVERRIDE, then after a lane reset in
    // the closed loop once lock is reported.
    task mse();
      longint words = longint'(plus_int("words", 2622));
      real mse_fixed, mse_loop, gap_db, mean, worst;
      longint count, errors, lock_cycles;
      int code;
      start();
      code = code_of_phase(best_phase);
      cdr.write_ok(CDR_OVERRIDE_CODE, code);
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_OVERRIDE | CDR_FD_EN);
      lane_reset(0.0, 0.0);
      edc.cycles(64);
      train(words, mse_fixed, count, errors);
      $display("%s: code %0d held (best phase %.0f): MSE %g over the last %0d symbols, %0d symbol errors",
               name, code, best_phase, mse_fixed, count, errors);

      edc.write_ok(REG_CTRL, CTRL_FREEZE);
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_FD_EN);
      lane_reset(0.0, start_for_offset(0.3));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) begin
        fail("no lock");
        return;
      end
      mon.start_measuring();
      train(words, mse_loop, count, errors);
      mon.measuring = 1'b0;
      gap_db = 10.0 * $log10(mse_loop / mse_fixed);
      $display("%s: closed loop, locked after %0d symbols: MSE %g over the last %0d symbols, %0d symbol errors, mean offset %+.4f UI",
               name, lock_cycles * prm.p, mse_loop, count, errors, mon.phase_mean());
      $display("%s: MSE in lock %.2f dB from the best phase (limit 0.5 dB), header Wiener MMSE at the best phase %g",
               name, gap_db, tme_pi_adc_header("best_mmse"));
      if (count <= 0 || mse_fixed <= 0.0) fail("no MSE was measured");
      else if (gap_db > 0.5) fail($sformatf("MSE in lock %.2f dB above the best phase, limit 0.5 dB", gap_db));
    endtask

    // Clears the equalizer's freeze, trains for a number of words and returns
    // the model's MSE over the last quarter of them.
    task train(longint words, output real mse_value, output longint count, output longint errors);
      longint first;
      edc.write_ok(REG_CTRL, 0);
      fork
        edc.cycles(int'(words));
        traffic(words);
      join
      first = (mon.decided_since_reset - words / 4) * prm.p;
      edc.model_stats(first, mse_value, errors, count);
    endtask

    // Snapshots of the equalizer and reads of the clock recovery, spread over a run
    task traffic(longint words);
      longint stop_cycle = mon.cycle + words - 150;
      int unsigned data;
      while (mon.cycle < stop_cycle) begin
        edc.cycles(rng.range(100, 300));
        if (mon.cycle >= stop_cycle) break;
        snapshot_check();
        cdr.read(CDR_PHASE, data);
        cdr.read(CDR_FREQ, data);
      end
    endtask

    task snapshot_check();
      int unsigned values[$];
      edc.snapshot(values);
    endtask

    // Jitter transfer: the code's phase over a sinusoidal jitter of the
    // sampling instant, against the linear loop model at the product gains.
    task jitter_transfer();
      real factors[$];
      real kd = plus_real("kd", 7570.0);
      int delay = plus_int("delay", 14);
      real amplitude = plus_real("jitter_ui", 0.1);
      real periods = plus_real("periods", 3.0);
      real kd_other = plus_real("kd_other", kd);
      string other;
      int kp = gain & 'hF;
      int ki = (gain >> 4) & 'hF;
      real fb, peak_db;
      longint lock_cycles;
      plus_list("f_list", "0.1,0.3,1,3,10", factors);
      loop_model(kd, kp, ki, delay, fb, peak_db);
      $display("%s: loop model at Kd %.0f, KP %0d, KI %0d, D %0d: f_b %.4g per cycle (%.3f MHz), peaking %.2f dB (limit 2 dB)",
               name, kd, kp, ki, delay, fb, fb * 531.25, peak_db);
      if (peak_db > 2.0) fail($sformatf("the loop model peaks %.2f dB at these gains", peak_db));
      start();
      lock_up(plus_real("ppm", 0.0), 0.25, lock_cycles);
      if (lock_cycles < 0) return;
      mon.start_counting();
      transfer_sweep(factors, fb, kd, kp, ki, delay, amplitude, periods);
      if ($value$plusargs("waveform_other=%s", other)) begin
        far_end_change(other);
        transfer_sweep(factors, fb, kd_other, kp, ki, delay, amplitude, periods);
      end
      $display("%s: %0d cycle slips (%0d by the interpolator), BER %.2e, lock %b", name, mon.slips, mon.interp_slips,
               mon.ber(), cbus.lock);
      if (mon.slips + mon.interp_slips != 0) fail("cycle slips under jitter");
      if (cbus.lock !== 1'b1) fail("lock was lost");
    endtask

    task transfer_sweep(real factors[$], real fb, real kd, int kp, int ki, int delay, real amplitude,
                        real periods);
      foreach (factors[i]) begin
        real f = factors[i] * fb;
        real model_db, measured_db;
        measure_transfer(f, amplitude, periods, measured_db);
        model_db = 20.0 * $log10(transfer(kd, kp, ki, delay, f));
        $display("%s: %s, %5.2f f_b (%.4g per cycle): |H| measured %+.2f dB, loop model %+.2f dB, difference %+.2f dB (limit 1 dB)",
                 name, modulation_name(), factors[i], f, measured_db, model_db, measured_db - model_db);
        if (magnitude(measured_db - model_db) > 1.0) begin
          fail($sformatf("jitter transfer at %.2f f_b is %.2f dB from the loop model", factors[i],
                         measured_db - model_db));
        end
        if (measured_db > 2.0) fail($sformatf("jitter transfer peaks %.2f dB at %.2f f_b", measured_db, factors[i]));
      end
    endtask

    // Repeated changes of the far end's modulation in lock, at random
    // spacing, so that some changes fall with a window end inside the lag
    // between the two observation ports. Each must keep the lock with no
    // slip and no new acquisition.
    task modulation_changes();
      string paths[2];
      longint lock_cycles;
      int changes = plus_int("changes", 6);
      paths[0] = record;
      if (!$value$plusargs("waveform_other=%s", paths[1])) $fatal(1, "no +waveform_other record given");
      start();
      lock_up(plus_real("ppm", 100.0), 0.25, lock_cycles);
      if (lock_cycles < 0) return;
      for (int i = 0; i < changes; i++) begin
        edc.cycles(rng.range(100, 700));
        far_end_change(paths[(i + 1) % 2]);
      end
      $display("%s: %0d modulation changes, lock %b, %0d lock losses since lock, %0d cycle slips in the last record, %0d windows ended inside the lag of a change",
               name, changes, cbus.lock, mon.lock_falls, mon.slips + mon.interp_slips, lag_windows);
      if (mon.lock_falls != 0) fail("lock was lost over the modulation changes");
    endtask

    // Counts the windows that end while early words of the new record are
    // still sliced in the old modulation, up to the first change word.
    task count_lag_windows();
      longint changes0, changes, with_restart, held;
      longint locks, losses, escapes, limits, windows0, windows, active;
      tme_cdr_model_change_words(cdr.model, changes0, with_restart, held);
      cdr.events(locks, losses, escapes, limits, windows0, active);
      for (int i = 0; i < 2000; i++) begin
        edc.cycles(1);
        tme_cdr_model_change_words(cdr.model, changes, with_restart, held);
        if (changes != changes0) break;
      end
      cdr.events(locks, losses, escapes, limits, windows, active);
      lag_windows += int'(windows - windows0);
    endtask

    // Modulation of the equalizer, which the clock recovery follows
    bit mode_pam4 = 1'b1;

    function string modulation_name();
      return mode_pam4 ? "PAM4" : "NRZ";
    endfunction

    // The far end changes its modulation under traffic: the interpolator
    // model opens the other record at the sampling phase it had reached, and
    // the host sets the new modulation in both blocks. Lock must hold, and
    // the alignment of the monitor starts again on the new record.
    task far_end_change(string path);
      int code;
      real offset_ui;
      longint locks0, losses0, escapes, limits, windows, active;
      cdr.events(locks0, losses0, escapes, limits, windows, active);
      offset_ui = lane.offset;
      code = int'(lane.pi_code);
      fork
        count_lag_windows();
      join_none
      lane.reopen_path = path;
      lane.reopen = 1'b1;
      @(negedge adc.clk);
      #1;
      centre_phase = tme_pi_adc_header("centre_phase");
      tme_pi_adc_set_offset_ppm(far_ppm);
      tme_pi_adc_set_initial_code(code);
      tme_pi_adc_set_start_phase(offset_ui + centre_phase / 128.0 + real'(code) / 128.0);
      pam4 = tme_pi_adc_header("pam4") != 0.0;
      $display("%s: the far end changed to %s (%s) at cycle %0d", name, pam4 ? "PAM4" : "NRZ", path, mon.cycle);
      mon.counting = 1'b0;
      change_modulation(pam4);
      edc.cycles(300);
      mon.start_counting();
      holdover_report("the modulation change", locks0, losses0);
    endtask

    // The clock recovery takes the modulation from the observation words, so
    // the host writes only the thresholds of the new modulation, which apply
    // from the next window, and then commits the equalizer's mode.
    task change_modulation(bit to_pam4);
      if (!lock_cfg_given) begin
        lock_cfg = to_pam4 ? PRODUCT_LOCK_CFG : NRZ_LOCK_CFG;
        cdr.write_ok(CDR_LOCK_CFG, lock_cfg);
      end
      edc.write_ok(REG_MODE, mode_value(to_pam4, ALG_LMS, 1, 1, 1, 0));
      edc.commit();
      mode_pam4 = to_pam4;
      $display("%s: modulation changed to %s at cycle %0d, lock %b", name, modulation_name(), mon.cycle, cbus.lock);
      edc.cycles(200);
    endtask

    // Applies jitter at f cycles^-1, lets the loop settle for a period and
    // correlates the unwrapped code with the jitter over whole periods. The
    // window is at least min_span cycles, because above f_b the code moves by
    // about a step and its rounding must average out.
    task measure_transfer(real f, real amplitude, real periods, output real measured_db);
      int lead = int'(1.0 / f) + 200;
      int span = int'(periods / f + 0.5);
      int min_span = plus_int("min_span", 2000);
      real code_re = 0.0;
      real code_im = 0.0;
      real jit_re = 0.0;
      real jit_im = 0.0;
      longint theta0;
      if (span < min_span) span = int'($ceil(real'(min_span) * f) / f + 0.5);
      tme_pi_adc_set_jitter(amplitude, f, 0.0);
      edc.cycles(lead);
      theta0 = tme_pi_adc_theta();
      for (int i = 0; i < span; i++) begin
        real angle;
        real code_ui;
        real jitter;
        edc.cycles(1);
        angle = TWO_PI * f * real'(lane.word);
        code_ui = real'(tme_pi_adc_theta() - theta0) / 128.0;
        jitter = amplitude * $sin(angle);
        code_re += code_ui * $cos(angle);
        code_im -= code_ui * $sin(angle);
        jit_re += jitter * $cos(angle);
        jit_im -= jitter * $sin(angle);
      end
      measured_db = 10.0 * $log10((code_re * code_re + code_im * code_im) / (jit_re * jit_re + jit_im * jit_im));
      tme_pi_adc_set_jitter(0.0, 0.0, 0.0);
      edc.cycles(200);
    endtask

    // LINEAR LOOP MODEL
    // The loop of the verification notes: gp = Kd 2^(KP-30), gi = Kd 2^(KI-36),
    // G(z) = z^-D (gp + gi z^-1 / (1 - z^-1)) / (1 - z^-1), H = G / (1 + G).
    function real transfer(real kd, int kp, int ki, int delay, real f);
      real gp = kd * (2.0 ** (kp - 30));
      real gi = kd * (2.0 ** (ki - 36));
      real w = TWO_PI * f;
      real zr, zi;  // z^-1
      real ar, ai;  // 1 - z^-1
      real nr, ni;  // gp + gi z^-1 / (1 - z^-1)
      real dr, di;
      real gr, gi2;
      real tr, ti;
      real den;
      zr = $cos(w);
      zi = -$sin(w);
      ar = 1.0 - zr;
      ai = -zi;
      den = ar * ar + ai * ai;
      nr = gp + gi * (zr * ar + zi * ai) / den;
      ni = gi * (zi * ar - zr * ai) / den;
      // divide by (1 - z^-1)
      tr = (nr * ar + ni * ai) / den;
      ti = (ni * ar - nr * ai) / den;
      // times z^-D
      dr = $cos(w * delay);
      di = -$sin(w * delay);
      gr = tr * dr - ti * di;
      gi2 = tr * di + ti * dr;
      den = (1.0 + gr) * (1.0 + gr) + gi2 * gi2;
      return $sqrt((gr * gr + gi2 * gi2) / den);
    endfunction

    // Bandwidth (first fall to -3 dB) and peaking on a logarithmic grid
    function void loop_model(real kd, int kp, int ki, int delay, output real fb, output real peak_db);
      real peak = 0.0;
      fb = 0.0;
      for (int i = 0; i <= 1200; i++) begin
        real f = 1.0e-7 * (10.0 ** (real'(i) * 6.7 / 1200.0));
        real h = transfer(kd, kp, ki, delay, f);
        if (h > peak) peak = h;
      end
      for (int i = 0; i <= 4000; i++) begin
        real f = 1.0e-7 * (10.0 ** (real'(i) * 6.7 / 4000.0));
        if (f > 0.5) break;
        if (20.0 * $log10(transfer(kd, kp, ki, delay, f)) < -3.0) begin
          fb = f;
          break;
        end
      end
      peak_db = 20.0 * $log10(peak);
    endfunction

    // Jitter tolerance: bit error ratio and slips under sinusoidal jitter at
    // the three points of the mask, relative to the product bandwidth.
    task jitter_tolerance();
      real factors[$];
      real amplitudes[$];
      real kd = plus_real("kd", 7570.0);
      int delay = plus_int("delay", 14);
      longint symbols = longint'(plus_int("symbols", 1 << 16));
      int kp = gain & 'hF;
      int ki = (gain >> 4) & 'hF;
      real fb, peak_db;
      longint lock_cycles;
      plus_list("f_list", "0.1,1,10", factors);
      plus_list("a_list", "1,0.2,0.05", amplitudes);
      loop_model(kd, kp, ki, delay, fb, peak_db);
      start();
      lock_up(plus_real("ppm", 0.0), 0.25, lock_cycles);
      if (lock_cycles < 0) return;
      edc.write_ok(REG_CTRL, 0);
      edc.cycles(plus_int("train", 1000));
      foreach (factors[i]) begin
        real f = factors[i] * fb;
        tme_pi_adc_set_jitter(amplitudes[i], f, 0.0);
        edc.cycles(int'(1.0 / f) / 4 + 100);
        mon.start_counting();
        edc.cycles(int'((symbols + prm.p - 1) / prm.p));
        mon.counting = 1'b0;
        $display("%s: %.2f UI at %.2f f_b (%.3f MHz): BER %.2e (%0d of %0d bits, limit 2.4e-4), %0d cycle slips (%0d by the interpolator), lock %b",
                 name, amplitudes[i], factors[i], f * 531.25, mon.ber(), mon.bit_errors, mon.bits, mon.slips,
                 mon.interp_slips, cbus.lock);
        if (mon.bits == 0 || mon.ber() > 2.4e-4) fail($sformatf("BER %.2e at %.2f f_b", mon.ber(), factors[i]));
        if (mon.slips + mon.interp_slips != 0) fail($sformatf("cycle slips at %.2f f_b", factors[i]));
      end
      tme_pi_adc_set_jitter(0.0, 0.0, 0.0);
    endtask

    // The bring-up of the specification: lock with the equalizer frozen,
    // then training, then tracking on the decided port.
    task bring_up_order();
      longint lock_cycles;
      real mse_before, mse_after, mean, worst;
      longint count, errors;
      int unsigned status;
      start();
      edc.read(REG_CTRL, status);
      if ((status & CTRL_FREEZE) == 0) fail("the equalizer was not frozen before lock");
      tme_pi_adc_set_offset_ppm(plus_real("ppm", 100.0));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) begin
        fail("no lock");
        return;
      end
      $display("%s: locked after %0d symbols with the equalizer frozen", name, lock_cycles * prm.p);
      mon.start_counting();
      edc.cycles(64);
      edc.model_stats((mon.decided_since_reset - 48) * prm.p, mse_before, errors, count);
      train(longint'(plus_int("words", 1000)), mse_after, count, errors);
      $display("%s: MSE %g frozen, %g after training", name, mse_before, mse_after);
      if (!(mse_after < mse_before)) fail("the MSE did not fall while the equalizer trained in lock");
      cdr.write_ok(CDR_CTRL, CDR_ENABLE | CDR_FD_EN | CDR_SRC);
      measure_phase(plus_int("decided_cycles", 600), mean, worst);
      $display("%s: on the decided port: lock %b, mean offset %+.4f UI, worst %.4f UI, %0d cycle slips (%0d by the interpolator), %0d lock losses, BER %.2e",
               name, cbus.lock, mean, worst, mon.slips, mon.interp_slips, mon.lock_falls, mon.ber());
      if (cbus.lock !== 1'b1) fail("lock was lost on the decided port");
      if (magnitude(mean) > tolerance_ui) fail($sformatf("mean offset %.4f UI on the decided port", mean));
      if (mon.slips + mon.interp_slips != 0) fail("cycle slips");
      if (plus_int("rounds", 0) > 0) reset_rounds();
    endtask

    // rst_n of the lane alone and presetn of the clock recovery alone, each in
    // mid-traffic with an access in the first cycle after it ends. After
    // rst_n the lane acquires again, and across presetn it must stay in lock.
    task resets();
      longint lock_cycles;
      start();
      tme_pi_adc_set_offset_ppm(plus_real("ppm", 100.0));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) fail("no first lock");
      reset_rounds();
    endtask

    task reset_rounds();
      longint lock_cycles;
      int unsigned data;
      bit err;
      real mean, worst;
      for (int round = 0; round < plus_int("rounds", 1); round++) begin
        int length = rng.range(1, 3);
        longint locks0, losses0, escapes, limits, windows, active;
        mon.counting = 1'b0;
        adc.rst_n = 1'b0;
        edc.cycles(length - 1);
        fork
          begin
            edc.cycles(1);
            adc.rst_n = 1'b1;
          end
          cdr.bus.transfer(1'b0, CDR_PHASE, 0, 0, data, err, 0);
          edc.bus.transfer(1'b0, REG_STATUS, 0, 0, data, err, 0);
        join
        restore_mode();
        wait_lock(lock_limit, lock_cycles);
        $display("%s: rst_n for %0d cycles: lock again after %0d symbols", name, length, lock_cycles * prm.p);
        if (lock_cycles < 0) fail("no lock after rst_n");
        edc.cycles(plus_int("hold_settle", 1000));

        length = rng.range(1, 3);
        mon.start_counting();
        cdr.events(locks0, losses0, escapes, limits, windows, active);
        cbus.presetn = 1'b0;
        edc.cycles(length - 1);
        fork
          begin
            edc.cycles(1);
            cbus.presetn = 1'b1;
          end
          cdr.bus.transfer(1'b1, CDR_GAIN, gain, 'hF, data, err, 0);
        join
        cdr.write_ok(CDR_LOCK_CFG, lock_cfg);
        measure_phase(300, mean, worst);
        $display("%s: presetn for %0d cycles: lock %b, mean offset %+.4f UI, %0d cycle slips", name, length,
                 cbus.lock, mean, mon.slips + mon.interp_slips);
        holdover_report("presetn", locks0, losses0);
      end
      $display("%s: %0d rst_n and %0d presetn releases seen by the clock recovery's scoreboard, %0d and %0d with an access in the first cycle",
               name, cdr.sb.rst_n_releases, cdr.sb.presetn_releases, cdr.sb.accesses_after_rst_n,
               cdr.sb.accesses_after_presetn);
      if (cdr.sb.accesses_after_rst_n == 0 || cdr.sb.accesses_after_presetn == 0) begin
        fail("no access fell in the first cycle after a reset");
      end
    endtask

    // CLOSING
    task finish();
      longint locks, losses, escapes, limits, windows, active;
      lane.drop = 1'b1;
      edc.cycles(8);
      if (!prm.mlse) begin
        edc.drain();
        edc.sb.check_drained();
      end else begin
        void'(edc.mlse_invariant(name));
      end
      cdr.events(locks, losses, escapes, limits, windows, active);
      $display("%s: equalizer: %0d words, %0d blocks checked, %0d early and %0d decided words checked, %0d transfers",
               name, edc.sb.words, edc.sb.blocks, edc.sb.early_words, edc.sb.obs_words, edc.sb.transfers);
      $display("%s: clock recovery: %0d cycles compared, %0d early and %0d decided words, %0d transfers (%0d refused)",
               name, cdr.sb.compared_cycles, cdr.sb.early_words, cdr.sb.decided_words, cdr.sb.transfers,
               cdr.sb.refused);
      $display("%s: model events: %0d locks, %0d losses, %0d escapes, %0d F limits, %0d windows",
               name, locks, losses, escapes, limits, windows);
      $display("%s: slew limit checked in %0d cycles, largest step %0d, %0d slew errors by the interpolator",
               name, slew_checks, cdr.sb.max_step_seen, tme_pi_adc_slew_errors());
      if (edc.sb.blocks == 0) fail("no equalizer block was checked");
      if (cdr.sb.compared_cycles == 0) fail("no clock-recovery cycle was compared");
      if (slew_checks == 0) fail("the slew limit was never checked");
      if (tme_pi_adc_slew_errors() != 0) fail("the interpolator model saw slew errors");
      if (edc.sb.errors == 0 && cdr.sb.errors == 0 && failures == 0) $display("%s: PASS", name);
      else $error("%s: FAIL, %0d equalizer mismatches, %0d clock-recovery mismatches, %0d limits missed", name,
                  edc.sb.errors, cdr.sb.errors, failures);
    endtask
  endclass

endpackage
