package tme_cdr_tb_pkg;

  // REFERENCE MODEL
  import "DPI-C" function int tme_cdr_model_new(input int p, input int sps, input int adc_w, input int build);
  import "DPI-C" function void tme_cdr_model_cycle(
      input int handle, input int rst_n, input int presetn, input int early_valid,
      input int early_samples[256], input int obs_valid, input int obs_samples[256],
      input int obs_decisions[128], input int obs_pam4, input int los, input int psel,
      input int penable, input int pwrite, input int paddr, input int unsigned pwdata,
      input int pstrb, output int pi_code, output int lock, output int irq, output int pready,
      output int unsigned prdata, output int pslverr);
  import "DPI-C" function int tme_cdr_model_known(input int handle);
  import "DPI-C" function void tme_cdr_model_state(
      input int handle, output int ph, output int f, output int track, output int lvi,
      output int window_count, output int window_words, output longint window_sum,
      output int escape_count);
  import "DPI-C" function void tme_cdr_model_offset(input int handle, output int oa, output int mod);
  import "DPI-C" function void tme_cdr_model_change_words(input int handle, output longint words,
                                                        output longint with_restart, output longint held);
  import "DPI-C" function void tme_cdr_model_terms(input int handle, output int z, output int e, output int pt,
                                                   output int it, output int ft);
  import "DPI-C" function void tme_cdr_model_events(
      input int handle, output longint locks, output longint losses, output longint escapes,
      output longint limits, output longint windows, output longint active_words);

  // REGISTER MAP
  localparam int REG_ID = 'h000;
  localparam int REG_PARAM = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_GAIN = 'h00C;
  localparam int REG_SLEW = 'h010;
  localparam int REG_PHASE_OFFSET = 'h014;
  localparam int REG_OVERRIDE_CODE = 'h018;
  localparam int REG_CODE_INIT = 'h01C;
  localparam int REG_LOCK_CFG = 'h020;
  localparam int REG_ACQ_CFG = 'h024;
  localparam int REG_STATUS = 'h028;
  localparam int REG_FREQ = 'h02C;
  localparam int REG_PHASE = 'h030;
  localparam int REG_LEVEL = 'h034;
  localparam int REG_WINDOW_ERROR = 'h038;
  localparam int REG_LOCK_LOST = 'h03C;
  localparam int REG_IRQ_STATUS = 'h040;
  localparam int REG_IRQ_ENABLE = 'h044;
  localparam int REG_COUNT = 18;

  localparam int unsigned CTRL_ENABLE = 'h01;
  localparam int unsigned CTRL_FREEZE = 'h02;
  localparam int unsigned CTRL_OVERRIDE = 'h04;
  localparam int unsigned CTRL_SRC = 'h08;
  localparam int unsigned CTRL_RESERVED = 'h10;  // the former PAM4 bit
  localparam int unsigned CTRL_FD_EN = 'h20;
  localparam int unsigned CTRL_RESTART = 'h100;
  localparam int unsigned CTRL_RESET = 'h21;
  localparam int unsigned GAIN_RESET = 'h0013_BB6A;
  localparam int unsigned LOCK_CFG_RESET = 'h0170_5808;
  localparam int unsigned LOCK_CFG_NRZ = 'h01A0_8008;
  localparam int unsigned LOCK_CFG_WIDE = 'h0480_7007;  // windows of 128 words, THR 112 and 128, runs of 4

  localparam int unsigned STATUS_F_LIMIT = 'h20;
  localparam int unsigned STATUS_PAM4 = 'h40;
  localparam int unsigned STATUS_OFFSET_MOVING = 'h80;
  localparam int unsigned IRQ_F_LIMIT = 'h8;

  function automatic int wrap7(int value);
    return ((value + 64) & 127) - 64;
  endfunction

  // BUILD PARAMETERS
  class cdr_params;
    int p;
    int sps;
    int adc_w;
    int build;  // 0 DFE, 1 MLSE

    function new(int p, int sps, int adc_w, int build = 0);
      this.p = p;
      this.sps = sps;
      this.adc_w = adc_w;
      this.build = build;
    endfunction

    // Largest KP and KP_ACQ with 3 * P * 2^(ADC_W + KP) below 2^29
    function int kp_limit();
      for (int k = 15; k > 0; k--) if (longint'(3 * p) * (longint'(1) << (adc_w + k)) < (longint'(1) << 29)) return k;
      return 0;
    endfunction
  endclass

  // RANDOM NUMBERS
  // A private xorshift generator keeps every stream reproducible from +seed in
  // any simulator.
  class cdr_rng;
    local bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h85EB_CA6B, seed} ^ 64'hC2B2_AE3D_27D4_EB4F;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      int unsigned span;
      span = high - low + 1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function bit chance_permille(int permille);
      return (next() % 1000) < permille;
    endfunction

    function real uniform();
      return real'(next()) / 4294967296.0;
    endfunction
  endclass

  // SIGNAL
  // Symbols through a Gaussian pulse, sampled at n + tau with
  // tau = tau0 + n * ppm * 1e-6 - theta / 128, where theta is the unwrapped
  // code the driver feeds back. A positive tau samples late.
  class cdr_signal;
    cdr_params prm;
    cdr_rng rng;
    longint unsigned seed;
    bit pam4 = 1'b1;
    real ppm;
    real tau0;
    real unit;  // ADC codes per level unit
    int noise = 1;  // largest noise in ADC codes
    real pulse[513];  // h(t) at t = -4 + i / 64
    longint cache_tag[4096];
    int cache_level[4096];

    localparam real SIGMA = 0.42;

    function new(cdr_params prm, cdr_rng rng, int unsigned seed);
      real t;
      this.prm = prm;
      this.rng = rng;
      this.seed = {32'h1B87_3593, seed};
      for (int i = 0; i < 513; i++) begin
        t = -4.0 + real'(i) / 64.0;
        pulse[i] = $exp(-t * t / (2.0 * SIGMA * SIGMA));
      end
      unit = real'((1 << (prm.adc_w - 1)) - 1) / 4.2;
      foreach (cache_tag[i]) cache_tag[i] = -1;
    endfunction

    static function longint unsigned mix(longint unsigned z);
      z = z + 64'h9E37_79B9_7F4A_7C15;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int level(longint m);
      int index;
      longint unsigned hash;
      index = int'(m & 4095);
      if (cache_tag[index] == m) return cache_level[index];
      hash = mix(seed ^ longint'(m));
      cache_tag[index] = m;
      cache_level[index] = pam4 ? 2 * int'(hash[1:0]) - 3 : (hash[0] ? 3 : -3);
      return cache_level[index];
    endfunction

    function real h(real t);
      real x;
      int i;
      if (t <= -3.98 || t >= 3.98) return 0.0;
      x = (t + 4.0) * 64.0;
      i = int'($floor(x));
      return pulse[i] + (pulse[i+1] - pulse[i]) * (x - real'(i));
    endfunction

    function int sample_at(real t);
      longint first;
      real value = 0.0;
      int code;
      int top;
      first = longint'($floor(t)) - 3;
      for (longint m = first; m < first + 8; m++) value += real'(level(m)) * h(t - real'(m));
      code = int'(value * unit) + rng.range(-noise, noise);
      top = (1 << (prm.adc_w - 1)) - 1;
      if (code > top) code = top;
      if (code < -top - 1) code = -top - 1;
      return code;
    endfunction

    // One word of P symbols at a cycle, with the decisions of the symbols
    // nearest to each sampling instant. tau_first is the offset of symbol 0.
    function void word(longint cycle, real theta, output int samples[256], output int decisions[128],
                       output real tau_first);
      longint n;
      real tau;
      real t;
      foreach (samples[i]) samples[i] = 0;
      foreach (decisions[i]) decisions[i] = 0;
      tau_first = 0.0;
      for (int k = 0; k < prm.p; k++) begin
        n = cycle * prm.p + k;
        tau = tau0 + real'(n) * ppm * 1.0e-6 - theta / 128.0;
        if (k == 0) tau_first = tau;
        t = real'(n) + tau;
        for (int s = 0; s < prm.sps; s++) samples[k*prm.sps+s] = sample_at(t + real'(s) / real'(prm.sps));
        decisions[k] = (level(longint'($floor(t + 0.5))) + 3) / 2;
      end
    endfunction
  endclass

  // SCOREBOARD
  // Every cycle the port inputs go to the model, and its outputs for the cycle
  // are compared with the design's: pi_code and lock once the loop state is
  // known, irq and pready once the registers are too, and pslverr and read
  // data at every completion.
  class cdr_scoreboard;
    virtual tme_cdr_tb_if vif;
    cdr_params prm;
    int model;

    longint cycle;
    int errors;
    int max_errors = 4;
    longint max_cycles = 400000;

    longint compared_cycles;
    longint transfers;
    longint refused;
    longint early_words;
    longint decided_words;
    longint lock_rises;
    longint lock_falls;
    bit last_lock;
    int last_code = -1;
    int max_step_seen;

    // +show=FIRST:LAST prints the inputs and expected outputs of those cycles
    longint show_first = -1;
    longint show_last = -2;

    // first cycles after a reset ends
    bit last_rst_n;
    bit last_presetn;
    int rst_n_releases;
    int presetn_releases;
    int accesses_after_rst_n;
    int accesses_after_presetn;

    function new(virtual tme_cdr_tb_if vif, cdr_params prm);
      string range;
      this.vif = vif;
      this.prm = prm;
      if ($value$plusargs("show=%s", range)) void'($sscanf(range, "%d:%d", show_first, show_last));
    endfunction

    // The cycle before the first edge is sampled too, as cycle -1, so that the
    // model sees the first cycle of both resets.
    task run();
      cycle = -1;
      #3;
      sample();
      cycle++;
      forever begin
        @(negedge vif.clk);
        #3;
        sample();
        cycle++;
      end
    endtask

    function void fail(string what);
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors >= max_errors) begin
        $display("stopping after %0d mismatches", errors);
        $finish;
      end
    endfunction

    function void mismatch(string field, longint expected, logic [31:0] got);
      fail($sformatf("%s expected %0d (0x%0h), got %0d (0x%0h)", field, expected, expected, got, got));
    endfunction

    function void unpack(logic [2047:0] bits, output int samples[256]);
      int value;
      int mask;
      mask = (1 << prm.adc_w) - 1;
      foreach (samples[i]) samples[i] = 0;
      for (int i = 0; i < prm.p * prm.sps; i++) begin
        value = int'(bits[i*prm.adc_w+:8]) & mask;
        if (value >= (1 << (prm.adc_w - 1))) value -= 1 << prm.adc_w;
        samples[i] = value;
      end
    endfunction

    function void sample();
      int early[256];
      int decided[256];
      int decisions[128];
      int known;
      int rst_n, presetn, psel, penable, pwrite;
      int e_code, e_lock, e_irq, e_pready, e_pslverr;
      int unsigned e_prdata;

      rst_n = int'(vif.rst_n === 1'b1);
      presetn = int'(vif.presetn === 1'b1);
      psel = int'(vif.psel === 1'b1);
      penable = int'(vif.penable === 1'b1);
      pwrite = int'(vif.pwrite === 1'b1);
      unpack(vif.obs_early_samples, early);
      unpack(vif.obs_samples, decided);
      for (int k = 0; k < 128; k++) decisions[k] = int'(vif.obs_decisions[2*k+:2]);
      if (rst_n && vif.obs_early_valid === 1'b1) early_words++;
      if (rst_n && vif.obs_valid === 1'b1) decided_words++;

      known = tme_cdr_model_known(model);
      tme_cdr_model_cycle(model, rst_n, presetn, int'(vif.obs_early_valid === 1'b1), early,
                          int'(vif.obs_valid === 1'b1), decided, decisions,
                          int'(vif.obs_pam4 === 1'b1), int'(vif.los === 1'b1), psel, penable, pwrite,
                          int'(vif.paddr), vif.pwdata, int'(vif.pstrb), e_code, e_lock, e_irq,
                          e_pready, e_prdata, e_pslverr);

      if (cycle >= show_first && cycle <= show_last) begin
        int ph, f, track, lvi, count, words_in, escapes;
        longint sum;
        tme_cdr_model_state(model, ph, f, track, lvi, count, words_in, sum, escapes);
        $display("show %0d: rst_n %0d presetn %0d early %b decided %b los %b apb %0d%0d%0d 0x%03h 0x%08h %b | code %0d lock %0d irq %0d pready %0d prdata 0x%08h pslverr %0d | next: track %0d window %0d of %0d sum %0d",
                 cycle, rst_n, presetn, vif.obs_early_valid, vif.obs_valid, vif.los, psel, penable, pwrite,
                 vif.paddr, vif.pwdata, vif.pstrb, e_code, e_lock, e_irq, e_pready, e_prdata, e_pslverr, track,
                 count, words_in, sum);
      end

      // loop outputs
      if (known[0]) begin
        compared_cycles++;
        if (vif.pi_code !== 7'(e_code)) mismatch("pi_code", e_code, 32'(vif.pi_code));
        if (vif.lock !== e_lock[0]) mismatch("lock", e_lock, 32'(vif.lock));
        if (e_lock[0] && !last_lock) lock_rises++;
        if (!e_lock[0] && last_lock) lock_falls++;
        last_lock = e_lock[0];
        if (last_code >= 0 && rst_n && last_rst_n && !$isunknown(vif.pi_code)) begin
          int moved;
          moved = wrap7(int'(vif.pi_code) - last_code);
          if (moved < 0) moved = -moved;
          if (moved > max_step_seen) max_step_seen = moved;
        end
        last_code = $isunknown(vif.pi_code) ? -1 : int'(vif.pi_code);
      end

      // register port
      if (known[1]) begin
        if (known[0] && vif.irq !== e_irq[0]) mismatch("irq", e_irq, 32'(vif.irq));
        if ((!presetn || (psel && penable)) && vif.pready !== e_pready[0]) begin
          mismatch($sformatf("pready (%s 0x%03h)", pwrite ? "write" : "read", vif.paddr), e_pready,
                   32'(vif.pready));
        end
        if (e_pready[0] && psel && penable) begin
          transfers++;
          if (e_pslverr) refused++;
          if (vif.pslverr !== e_pslverr[0]) begin
            mismatch($sformatf("pslverr (%s 0x%03h data 0x%08h strb %b)", pwrite ? "write" : "read",
                               vif.paddr, vif.pwdata, vif.pstrb), e_pslverr, 32'(vif.pslverr));
          end else if (!pwrite && vif.prdata !== e_prdata) begin
            mismatch($sformatf("prdata (read 0x%03h)", vif.paddr), longint'(e_prdata), vif.prdata);
          end
        end
      end

      if (rst_n && !last_rst_n && cycle > 0) begin
        rst_n_releases++;
        if (psel && penable) accesses_after_rst_n++;
      end
      if (presetn && !last_presetn && cycle > 0) begin
        presetn_releases++;
        if (psel && penable) accesses_after_presetn++;
      end
      last_rst_n = rst_n[0];
      last_presetn = presetn[0];

      // watchdog
      if (cycle >= max_cycles) begin
        $error("watchdog: the test ran past %0d cycles", max_cycles);
        $finish;
      end
    endfunction
  endclass

  // OBSERVATION WORDS
  class cdr_decided_word;
    longint due;
    bit pam4;
    int samples[256];
    int decisions[128];
  endclass

  class cdr_word_driver;
    virtual tme_cdr_tb_if vif;
    cdr_params prm;
    cdr_rng rng;
    cdr_signal signal;

    int code_delay = 8;  // cycles from pi_code to the sampling of a word
    int gap_percent = 5;
    int gap_max = 3;
    int decided_delay = 18;
    int decided_drop_percent;
    int decision_error_permille;
    int los_permille;
    int los_max = 6;
    bit los_quiet;  // zero samples during los pulses
    bit pause;  // no early word while set
    int full_scale;  // +1 or -1 replaces decided words by a full-scale rotating pattern

    longint cycle;
    real theta;
    int last_code;
    real theta_history[$];
    real tau_now;  // sampling offset of the word of this cycle
    longint words_driven;
    longint decided_driven;
    longint los_cycles;

    local int gap_left;
    local int los_left;
    local cdr_decided_word decided_queue[$];

    function new(virtual tme_cdr_tb_if vif, cdr_params prm, cdr_rng rng, cdr_signal signal);
      this.vif = vif;
      this.prm = prm;
      this.rng = rng;
      this.signal = signal;
    endfunction

    function void put_idle();
      vif.obs_early_valid = 1'b0;
      vif.obs_valid = 1'b0;
      for (int i = 0; i < 64; i++) begin
        vif.obs_early_samples[32*i+:32] = rng.next();
        vif.obs_samples[32*i+:32] = rng.next();
      end
      for (int i = 0; i < 8; i++) vif.obs_decisions[32*i+:32] = rng.next();
      vif.obs_pam4 = rng.next() & 1;
      vif.los = 1'b0;
    endfunction

    // Drives after the test code of the same edge, so a knob set at an edge
    // applies to the word of that cycle.
    task run();
      forever begin
        @(posedge vif.clk);
        #2;
        drive();
        cycle++;
      end
    endtask

    function void pack(int samples[256], output logic [2047:0] bits);
      bits = '0;
      for (int i = 0; i < prm.p * prm.sps; i++) bits[i*prm.adc_w+:8] = 8'(samples[i]);
    endfunction

    function void drive();
      int code;
      int samples[256];
      int decisions[128];
      logic [2047:0] bits;
      bit valid;
      cdr_decided_word entry;

      // unwrapped code, fed back after code_delay cycles
      code = $isunknown(vif.pi_code) ? last_code : int'(vif.pi_code);
      theta += real'(wrap7(code - last_code));
      last_code = code;
      theta_history.push_back(theta);
      while (theta_history.size() > code_delay + 1) void'(theta_history.pop_front());
      signal.word(cycle, theta_history[0], samples, decisions, tau_now);

      // loss of signal pulses
      if (los_left == 0 && rng.chance_permille(los_permille)) los_left = rng.range(1, los_max);
      vif.los = los_left > 0;
      if (los_left > 0) begin
        los_left--;
        los_cycles++;
        // The samples are gone only where their sums still arrive under los,
        // as with a detector that releases los a little late.
        if (los_quiet && los_left >= 4) samples = '{default: 0};
      end

      // early port
      valid = !pause && gap_left == 0;
      if (valid) begin
        pack(samples, bits);
        vif.obs_early_samples = bits;
        vif.obs_early_valid = 1'b1;
        words_driven++;
        entry = new();
        entry.due = cycle + decided_delay;
        entry.pam4 = signal.pam4;
        entry.samples = samples;
        entry.decisions = decisions;
        decided_queue.push_back(entry);
        if (rng.chance(gap_percent)) gap_left = rng.range(1, gap_max);
      end else begin
        vif.obs_early_valid = 1'b0;
        for (int i = 0; i < 64; i++) vif.obs_early_samples[32*i+:32] = rng.next();
        if (gap_left > 0) gap_left--;
      end

      // decided port, the same words later, with some decisions wrong
      if (decided_queue.size() > 0 && decided_queue[0].due <= cycle) begin
        entry = decided_queue.pop_front();
        if (full_scale != 0) full_scale_word(entry);
        if (!rng.chance(decided_drop_percent)) begin
          pack(entry.samples, bits);
          vif.obs_samples = bits;
          vif.obs_decisions = '0;
          for (int k = 0; k < prm.p; k++) begin
            int d;
            d = entry.decisions[k];
            if (rng.chance_permille(decision_error_permille)) d = (d + rng.range(1, 3)) & 3;
            vif.obs_decisions[2*k+:2] = 2'(d);
          end
          vif.obs_pam4 = entry.pam4;
          vif.obs_valid = 1'b1;
          decided_driven++;
        end else begin
          vif.obs_valid = 1'b0;
        end
      end else begin
        vif.obs_valid = 1'b0;
        for (int i = 0; i < 64; i++) vif.obs_samples[32*i+:32] = rng.next();
        vif.obs_pam4 = rng.next() & 1;
      end
    endfunction

    // Samples +-full scale and decisions that rotate the pair (x, L(d)) one
    // quarter turn every symbol, so every detector term is near its largest
    // magnitude 3 * 2^ADC_W, with the sign of full_scale.
    function void full_scale_word(cdr_decided_word entry);
      int top;
      int sample;
      top = (1 << (prm.adc_w - 1)) - 1;
      for (int k = 0; k < prm.p; k++) begin
        sample = (k % 4 == 0 || k % 4 == 3) ? top : -top - 1;
        for (int s = 0; s < prm.sps; s++) entry.samples[k*prm.sps+s] = sample;
        entry.decisions[k] = ((k % 4 < 2) == (full_scale > 0)) ? 0 : 3;
      end
    endfunction

    // Forgets the words in flight, as the equalizer does over its own reset.
    function void flush();
      decided_queue.delete();
    endfunction
  endclass

  // APB DRIVER
  class cdr_apb_driver;
    virtual tme_cdr_tb_if vif;
    cdr_rng rng;
    int idle_max = 3;
    int wait_limit = 64;
    bit busy;

    function new(virtual tme_cdr_tb_if vif, cdr_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    task next_drive();
      @(posedge vif.clk);
      #1;
    endtask

    function void put_idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.paddr = 12'(rng.next());
      vif.pwrite = rng.next() & 1;
      vif.pwdata = rng.next();
      vif.pstrb = 4'(rng.next());
      vif.pprot = 3'(rng.next());
    endfunction

    // Starts at a drive phase and returns at the drive phase after completion.
    // idle < 0 draws the idle cycles before the setup phase.
    task transfer(bit write, int addr, int unsigned wdata, int strb, output int unsigned rdata,
                  output bit err, input int idle = -1);
      int gap;
      int waited;
      if (busy) $fatal(1, "two register transfers were started at once");
      busy = 1'b1;
      gap = (idle < 0) ? rng.range(0, idle_max) : idle;
      repeat (gap) begin
        put_idle();
        next_drive();
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = 12'(addr);
      vif.pwdata = write ? wdata : rng.next();
      vif.pstrb = write ? 4'(strb) : 4'b0000;
      vif.pprot = 3'(rng.next());
      next_drive();
      vif.penable = 1'b1;
      waited = 0;
      forever begin
        #7;
        if (vif.pready === 1'b1) break;
        next_drive();
        waited++;
        if (waited > wait_limit) begin
          $error("watchdog: a transfer to 0x%03h had no pready for %0d cycles", addr, wait_limit);
          $finish;
        end
      end
      rdata = vif.prdata;
      err = (vif.pslverr === 1'b1);
      next_drive();
      put_idle();
      busy = 1'b0;
    endtask
  endclass

  // ENVIRONMENT
  class cdr_env;
    virtual tme_cdr_tb_if vif;
    cdr_params prm;
    cdr_rng rng;
    cdr_signal signal;
    cdr_scoreboard sb;
    cdr_word_driver words;
    cdr_apb_driver bus;
    int unsigned seed;
    int model;

    function new(virtual tme_cdr_tb_if vif, cdr_params prm, int unsigned seed);
      this.vif = vif;
      this.prm = prm;
      this.seed = seed;
      rng = new(seed);
      signal = new(prm, rng, seed);
      sb = new(vif, prm);
      words = new(vif, prm, rng, signal);
      bus = new(vif, rng);
    endfunction

    task next_drive();
      @(posedge vif.clk);
      #1;
    endtask

    task cycles(int count);
      repeat (count) next_drive();
    endtask

    // Both resets are asserted from time zero and released after their own
    // random lengths. Returns at the drive phase of a cycle with both high.
    task start();
      int rst_cycles;
      int presetn_cycles;
      model = tme_cdr_model_new(prm.p, prm.sps, prm.adc_w, prm.build);
      if (model < 0) $fatal(1, "no model slot");
      sb.model = model;
      vif.rst_n = 1'b0;
      vif.presetn = 1'b0;
      words.put_idle();
      bus.put_idle();
      fork
        sb.run();
        words.run();
      join_none
      rst_cycles = rng.range(2, 8);
      presetn_cycles = rng.range(2, 8);
      $display("reset: rst_n low in cycles -1 to %0d, presetn low in cycles -1 to %0d", rst_cycles - 2,
               presetn_cycles - 2);
      next_drive();
      for (int i = 1; i <= 8; i++) begin
        if (i == rst_cycles) vif.rst_n = 1'b1;
        if (i == presetn_cycles) vif.presetn = 1'b1;
        next_drive();
      end
    endtask

    // REGISTER ACCESS
    task write(int addr, int unsigned data, int strb = 'hF);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, strb, rdata, err);
    endtask

    // A write the specification allows, which fails the test when refused
    task write_ok(int addr, int unsigned data);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, 'hF, rdata, err);
      if (err) sb.fail($sformatf("legal write 0x%08h to 0x%03h was refused", data, addr));
    endtask

    task read(int addr, output int unsigned data);
      bit err;
      bus.transfer(1'b0, addr, 0, 0, data, err);
    endtask

    // MODEL STATE
    function void loop_state(output int ph, output int f, output bit track, output int lvi);
      int track_now, count, words_in, escapes;
      longint sum;
      tme_cdr_model_state(model, ph, f, track_now, lvi, count, words_in, sum, escapes);
      track = track_now != 0;
    endfunction

    function void events(output longint locks, output longint losses, output longint escapes,
                         output longint limits, output longint windows, output longint active);
      tme_cdr_model_events(model, locks, losses, escapes, limits, windows, active);
    endfunction

    // Closing line of every test
    task finish(string name);
      longint locks, losses, escapes, limits, windows, active;
      cycles(8);
      events(locks, losses, escapes, limits, windows, active);
      $display("%s: %0d cycles compared, %0d early and %0d decided words, %0d transfers (%0d refused)",
               name, sb.compared_cycles, sb.early_words, sb.decided_words, sb.transfers, sb.refused);
      $display("%s: model events: %0d locks, %0d losses, %0d escapes, %0d F limits, %0d windows, %0d loop words",
               name, locks, losses, escapes, limits, windows, active);
      $display("%s: largest code step %0d, %0d los cycles", name, sb.max_step_seen, words.los_cycles);
      $display("%s: %0d rst_n and %0d presetn releases, %0d and %0d with an access in the first cycle after",
               name, sb.rst_n_releases, sb.presetn_releases, sb.accesses_after_rst_n, sb.accesses_after_presetn);
      if (sb.compared_cycles == 0) sb.fail("no cycle was compared");
      if (sb.errors == 0) $display("%s: PASS", name);
      else $error("%s: FAIL, %0d errors", name, sb.errors);
    endtask
  endclass

endpackage
