package tme_tb_pkg;

  import tme_tb_regs_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void tme_model_init(input int p, input int ntaps, input int adc_w,
                                              input int coef_w, input int sps, input int max_pos);
  import "DPI-C" function void tme_model_cycle(input longint cycle, input int rst_n,
                                               input int presetn);
  import "DPI-C" function void tme_model_word(input longint cycle, input int samples[256],
                                              input int symbols[128]);
  import "DPI-C" function int tme_model_apb(input longint cycle, input int write, input int addr,
                                            input int unsigned wdata, input int strb,
                                            output int unsigned rdata);
  import "DPI-C" function int tme_model_pop_block(output longint cycle,
                                                  output int unsigned bits[8]);
  import "DPI-C" function int tme_model_block_training(input longint cycle, output int uses_ref[2],
                                                       output int lock[2], output int restart[2],
                                                       output int offset[2], output int count[2],
                                                       output int unsigned poly[2],
                                                       output longint add_cycle[2]);
  import "DPI-C" function int tme_model_block_open();
  import "DPI-C" function int tme_model_pop_obs_early(output longint cycle, output int samples[256]);
  import "DPI-C" function int tme_model_pop_obs(output longint cycle, output int samples[256],
                                                output int decisions[128], output int pam4);
  import "DPI-C" function int tme_model_obs_queued();
  import "DPI-C" function int tme_model_los(input longint cycle);
  import "DPI-C" function int tme_model_irq(input longint cycle);
  import "DPI-C" function void tme_model_stats(input longint from_symbol, output real mse,
                                               output longint symbol_errors, output longint count);
  import "DPI-C" function real tme_model_wiener(output real coef[31], output real tap);
  import "DPI-C" function real tme_model_wiener_limited(output real coef[31], output real tap);
  import "DPI-C" function real tme_model_wiener_mse(input int coef[31], input int tap);
  import "DPI-C" function void tme_model_precond_state(output int h[3]);
  import "DPI-C" function void tme_model_state(output int coef[31], output int tap,
                                               output int levels[4], output int thresholds[3]);
  import "DPI-C" function void tme_model_ideal_thresholds(input longint from_symbol,
                                                          output int thresholds[3]);
  import "DPI-C" function longint tme_model_threshold_errors(input longint from_symbol, input int i,
                                                             input int value);
  import "DPI-C" function void tme_model_atc_times(output longint closed, output longint taken,
                                                   output int open);
  import "DPI-C" function void tme_model_train_state(output int locked, output int training,
                                                     output longint locks, output longint losses,
                                                     output longint trained_words,
                                                     output longint errors, output longint bits);
  import "DPI-C" function void tme_model_atc_stats(output longint closes, output longint labelled_closes,
                                                   output longint switches, output longint counted_words,
                                                   output int kind);
  import "DPI-C" function void tme_model_search_state(output int point, output int cur, output int last,
                                                      output int tried, output int cur_at_lock,
                                                      output longint loads);

  // REFERENCE MODEL OF THE MLSE BUILD
  import "DPI-C" function void tme_model_mlse_init(input int block, input int acquisition,
                                                   input int traceback);
  import "DPI-C" function void tme_model_mlse_stats(output longint decisions, output longint agree,
                                                    output longint blocks_checked,
                                                    output longint violations,
                                                    output longint left_out[3],
                                                    output longint faults);
  import "DPI-C" function void tme_model_mlse_table(output int entries[16]);
  import "DPI-C" function int tme_model_blocks_queued();
  import "DPI-C" function longint tme_model_mlse_flag_cycle();

  // BUILD PARAMETERS
  class tme_tb_params;
    int p;
    int ntaps;
    int adc_w;
    int coef_w;
    int sps;
    int max_pos;
    int ns;
    int ds;
    int dsym;
    int y_w;

    // MLSE build
    bit mlse;
    int mlse_block;
    int mlse_acq;
    int mlse_tb;
    int mlse_win;
    int mlse_wl;

    function new(int p, int ntaps, int adc_w, int coef_w, int sps, int max_pos);
      this.p = p;
      this.ntaps = ntaps;
      this.adc_w = adc_w;
      this.coef_w = coef_w;
      this.sps = sps;
      this.max_pos = max_pos;
      ns = p * sps;
      ds = decision_delay(ntaps, sps);
      dsym = ds / sps;
      y_w = adc_w + 4;
    endfunction

    function void set_mlse(int block, int acquisition, int traceback);
      mlse = 1'b1;
      mlse_block = block;
      mlse_acq = acquisition;
      mlse_tb = traceback;
      mlse_win = acquisition + block + traceback;
      mlse_wl = 1 + (traceback - 1) / p;
    endfunction

    // Cycles from the last word a block needs to its rx_bits
    function int output_lag();
      return mlse ? mlse_win + 20 : 20;
    endfunction

    function int code_max();
      return (1 << (adc_w - 1)) - 1;
    endfunction

    function int code_min();
      return -(1 << (adc_w - 1));
    endfunction

    function int max_cursor(int nact);
      return (nact - 1 < ds) ? nact - 1 : ds;
    endfunction
  endclass

  // RANDOM NUMBERS
  // A private xorshift generator keeps every stream reproducible from +seed in
  // any simulator, and avoids randomize() on the per-sample path.
  class tme_rng;
    local bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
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
  endclass

  // WORD SOURCES
  class tme_word_source;
    tme_tb_params prm;
    tme_rng rng;
    string kind = "pam4";  // record, zero, fullscale, random, pam4, nrz, flat, spread, prbs, constant
    string path;
    int fd;
    bit record_pam4;
    int record_symbols;
    int passes;
    longint symbols_out;
    int fullscale_style;
    bit [30:0] prbs_source = 31'h2AAA_5555;  // last 31 bits, latest in bit 0

    function new(tme_tb_params prm, tme_rng rng);
      this.prm = prm;
      this.rng = rng;
    endfunction

    function void use_pattern(string kind);
      if (fd != 0) $fclose(fd);
      fd = 0;
      this.kind = kind;
      if (kind == "flat" && (prm.p < 64 || prm.adc_w != 8)) begin
        $fatal(1, "flat pattern needs P >= 64 and ADC_W = 8");
      end
    endfunction

    // Header lines carry "# key value". The samples of a record must match the build.
    function void use_record(string path);
      string line;
      string key;
      int value;
      int header_sps = -1;
      int header_adc_w = -1;
      this.path = path;
      kind = "record";
      if (fd != 0) $fclose(fd);
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open record %s", path);
      while ($fgets(line, fd) > 0) begin
        if (line.getc(0) != "#") break;
        if ($sscanf(line, "# %s %d", key, value) == 2) begin
          case (key)
            "sps": header_sps = value;
            "adc_w": header_adc_w = value;
            "pam4": record_pam4 = value[0];
            "symbols": record_symbols = value;
            default: ;
          endcase
        end
      end
      if (header_sps != prm.sps || header_adc_w != prm.adc_w) begin
        $fatal(1, "record %s has sps %0d adc_w %0d, build has SPS %0d ADC_W %0d", path,
               header_sps, header_adc_w, prm.sps, prm.adc_w);
      end
      $fclose(fd);
      fd = $fopen(path, "r");
      passes = 0;
    endfunction

    // The record wraps at its end, so a run may be longer than the record.
    function string record_line();
      string line;
      forever begin
        if ($fgets(line, fd) == 0) begin
          $fclose(fd);
          fd = $fopen(path, "r");
          passes++;
          if (passes > 1000) $fatal(1, "record %s holds no samples", path);
          continue;
        end
        if (line.getc(0) == "#" || line.len() < 3) continue;
        return line;
      end
    endfunction

    // Half the distance between the mean first samples of symbols 3 and 0 over
    // the first symbols of the record, in ADC codes.
    function real outer_estimate(int count);
      int handle;
      string line;
      int symbol;
      int sample;
      real sum[2];
      int seen[2];
      handle = $fopen(path, "r");
      if (handle == 0) $fatal(1, "cannot open record %s", path);
      sum = '{0.0, 0.0};
      seen = '{0, 0};
      while (seen[0] + seen[1] < count && $fgets(line, handle) > 0) begin
        if (line.getc(0) == "#" || line.len() < 3) continue;
        if ($sscanf(line, "%d %d", symbol, sample) != 2) $fatal(1, "record %s: line '%s'", path, line);
        if (symbol == 0 || symbol == 3) begin
          sum[symbol / 3] += sample;
          seen[symbol / 3]++;
        end
      end
      $fclose(handle);
      if (seen[0] == 0 || seen[1] == 0) $fatal(1, "record %s: no outer symbols", path);
      return (sum[1] / seen[1] - sum[0] / seen[0]) / 2.0;
    endfunction

    function int level_code(int symbol);
      int outer;
      outer = (3 << (prm.adc_w - 1)) / 4;
      case (symbol)
        0: return -outer;
        1: return -outer / 3;
        2: return outer / 3;
        default: return outer;
      endcase
    endfunction

    function void next(output int samples[256], output int symbols[128]);
      int symbol;
      int first;
      int second;
      for (int i = 0; i < 256; i++) samples[i] = 0;
      for (int k = 0; k < 128; k++) symbols[k] = -1;
      if (kind == "fullscale") fullscale_style = rng.range(0, 3);
      if (kind == "flat") flat_word(samples);
      for (int k = 0; k < prm.p; k++) begin
        case (kind)
          "record": begin
            string line;
            int fields;
            line = record_line();
            if (prm.sps == 1) fields = $sscanf(line, "%d %d", symbol, first);
            else fields = $sscanf(line, "%d %d %d", symbol, first, second);
            if (fields != 1 + prm.sps) begin
              $fatal(1, "record %s: line '%s' does not hold %0d samples", path, line, prm.sps);
            end
            symbols[k] = symbol;
            samples[k * prm.sps] = first;
            if (prm.sps == 2) samples[k * prm.sps + 1] = second;
          end
          "zero": ;
          "constant": begin
            for (int s = 0; s < prm.sps; s++) samples[k * prm.sps + s] = prm.code_max() / 2;
          end
          "fullscale": begin
            for (int s = 0; s < prm.sps; s++) begin
              case (fullscale_style)
                0: samples[k * prm.sps + s] = prm.code_max();
                1: samples[k * prm.sps + s] = prm.code_min();
                2: samples[k * prm.sps + s] = (k % 2) ? prm.code_max() : prm.code_min();
                default: samples[k * prm.sps + s] = rng.chance(50) ? prm.code_max() : prm.code_min();
              endcase
            end
          end
          "random": begin
            for (int s = 0; s < prm.sps; s++) begin
              samples[k * prm.sps + s] = rng.range(prm.code_min(), prm.code_max());
            end
          end
          "pam4", "nrz": begin
            symbol = (kind == "pam4") ? rng.range(0, 3) : 3 * rng.range(0, 1);
            symbols[k] = symbol;
            for (int s = 0; s < prm.sps; s++) samples[k * prm.sps + s] = level_code(symbol);
          end
          // PAM4 from PRBS31 (x^31 + x^28 + 1, the reset PRBS_POLY), Gray-mapped
          // and placed on the level codes without noise.
          "prbs": begin
            bit first;
            bit second;
            first = prbs_source[30] ^ prbs_source[27];
            prbs_source = {prbs_source[29:0], first};
            second = prbs_source[30] ^ prbs_source[27];
            prbs_source = {prbs_source[29:0], second};
            symbol = first ? (second ? 2 : 3) : (second ? 1 : 0);
            symbols[k] = symbol;
            for (int s = 0; s < prm.sps; s++) samples[k * prm.sps + s] = level_code(symbol);
          end
          // Uniform spread of 5/8 of the half spacing, so every eye stays open.
          "spread": begin
            int half;
            half = level_code(3) / 3;
            symbol = rng.range(0, 3);
            symbols[k] = symbol;
            for (int s = 0; s < prm.sps; s++) begin
              samples[k * prm.sps + s] = level_code(symbol) + rng.range(-(5 * half) / 8, (5 * half) / 8);
            end
          end
          default: ;
        endcase
      end
      symbols_out += prm.p;
    endfunction

    // Codes -32 to 31 once each fill every bin of t_1's histogram once at unity
    // gain and bin width 4, and the remaining lanes sit at the rails outside all
    // three histograms. Every word repeats one shuffled order, so any P
    // consecutive symbols hold each code once, whatever the FFE delay.
    int flat_codes[128];
    bit flat_ready;

    function void flat_word(ref int samples[256]);
      int swap;
      int other;
      if (!flat_ready) begin
        for (int k = 0; k < prm.p; k++) begin
          if (k < 64) flat_codes[k] = k - 32;
          else flat_codes[k] = (k % 2) ? prm.code_max() : prm.code_min();
        end
        for (int k = prm.p - 1; k > 0; k--) begin
          other = rng.range(0, k);
          swap = flat_codes[k];
          flat_codes[k] = flat_codes[other];
          flat_codes[other] = swap;
        end
        flat_ready = 1'b1;
      end
      for (int k = 0; k < prm.p; k++) begin
        for (int s = 0; s < prm.sps; s++) samples[k * prm.sps + s] = flat_codes[k];
      end
    endfunction
  endclass

  // SCOREBOARD
  // Samples every cycle two time units before the rising edge that ends it, feeds
  // the model in the order cycle, word, transfer, and compares every output.
  class tme_scoreboard;
    virtual tme_adc_if adc;
    virtual tme_apb_if apb;
    tme_tb_params prm;

    longint cycle;
    bit rst_seen;
    bit presetn_seen;

    // expected block
    bit have_block;
    longint block_cycle;
    int unsigned block_bits[8];

    // totals
    longint words;
    longint blocks;
    longint transfers;
    longint refused;
    int errors;
    int max_errors = 4;

    // word index by cycle, for reports
    longint recent_cycle[$];
    longint recent_index[$];

    // latency, PAM4 only
    bit measure_latency;
    longint latency_words[$];
    int latency_min = 1 << 30;
    int latency_max = -1;

    // decisions against transmitted symbols, fixed modulation only
    bit count_errors;
    bit pam4 = 1'b1;
    int transmitted[$];
    longint decided;
    longint decision_errors;
    longint error_symbols[$];
    longint late_from = -1;  // first transmitted symbol of the late count, none if negative
    longint late_to = -1;  // end of the late count, exclusive
    longint late_decided;
    longint late_errors;
    int segment_symbols = 8192;
    longint segment_errors[longint];  // errors by transmitted symbol / segment_symbols
    longint dut_blocks_since_reset;

    // PRBS counters recounted from rx_bits against a generator of the testbench,
    // for the words that the model says used the reference
    bit [30:0] prbs_history;
    bit [30:0] prbs_state;
    bit prbs_active;
    longint prbs_add_cycle[$];  // increments, at the end of these cycles
    longint prbs_add_errors[$];
    longint prbs_add_bits[$];
    longint prbs_load_cycle[$];  // loads, at the end of these cycles
    int prbs_load_mask[$];       // [0] PRBS_ERRORS, [1] PRBS_BITS
    int unsigned prbs_load_data[$];
    int prbs_load_strb[$];
    longint prbs_load_first[$];
    longint prbs_words;
    longint prbs_errors_total;
    longint prbs_errors_at_lock;  // of the words before the latest lock
    bit apb_in_access;
    longint apb_first_access;

    // los and irq seen at the ports
    bit los_now;
    bit irq_now;
    longint los_high_cycles;

    // first cycles after a reset
    bit last_rst_n;
    bit last_presetn;
    int words_after_reset;
    int accesses_after_reset;

    // observation ports against the model
    bit have_early;
    longint early_cycle;
    int early_samples[256];
    bit have_obs;
    longint obs_cycle;
    int obs_samples[256];
    int obs_decisions[128];
    int obs_pam4;
    longint early_words;
    longint obs_words;
    longint obs_nrz_words;

    // observation latency by the specified timing, from the input word cycles since rst_n
    longint obs_arrival[$];
    longint obs_first;  // word index of obs_arrival[0]
    longint early_index;
    longint obs_index;
    int early_latency_min = 1 << 30;
    int early_latency_max = -1;
    int obs_latency_min[2] = '{1 << 30, 1 << 30};  // by obs_pam4
    int obs_latency_max[2] = '{-1, -1};
    longint obs_lost_early;
    longint obs_lost_decided;

    // watchdog
    int watchdog_limit = 4000;
    int quiet_cycles;

    // The cycle that ends at the second edge is cycle 0, as the checkers count.
    // With this set the one that ends at the first edge is sampled too, as -1.
    bit sample_first_edge;

    function new(virtual tme_adc_if adc, virtual tme_apb_if apb, tme_tb_params prm);
      this.adc = adc;
      this.apb = apb;
      this.prm = prm;
    endfunction

    task run();
      if (sample_first_edge) begin
        cycle = -1;
        #3;
        sample();
        cycle++;
      end
      forever begin
        @(negedge adc.clk);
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

    function longint word_at(longint at_cycle);
      foreach (recent_cycle[i]) if (recent_cycle[i] == at_cycle) return recent_index[i];
      return -1;
    endfunction

    function void unpack_samples(output int samples[256]);
      int value;
      for (int i = 0; i < 256; i++) samples[i] = 0;
      for (int i = 0; i < prm.ns; i++) begin
        value = int'(adc.adc_data[i * prm.adc_w +: 8]) & ((1 << prm.adc_w) - 1);
        if (value >= (1 << (prm.adc_w - 1))) value -= 1 << prm.adc_w;
        samples[i] = value;
      end
    endfunction

    function void sample();
      int samples[256];
      int symbols[128];
      int expect_err;
      int unsigned expect_rdata;
      bit rst_n;
      bit presetn;
      bit expect_valid;
      logic [255:0] expect_bits;
      logic [255:0] mask;
      bit progress;

      rst_n = (adc.rst_n === 1'b1);
      presetn = (apb.presetn === 1'b1);
      tme_model_cycle(cycle, int'(rst_n), int'(presetn));

      // input word
      if (rst_n && adc.adc_valid === 1'b1) begin
        unpack_samples(samples);
        symbols = adc.symbol;
        tme_model_word(cycle, samples, symbols);
        recent_cycle.push_back(cycle);
        recent_index.push_back(words);
        if (recent_cycle.size() > 256) begin
          void'(recent_cycle.pop_front());
          void'(recent_index.pop_front());
        end
        words++;
        obs_arrival.push_back(cycle);
        if (measure_latency) latency_words.push_back(cycle);
        if (count_errors) for (int k = 0; k < prm.p; k++) transmitted.push_back(symbols[k]);
      end else if (rst_n && adc.adc_valid !== 1'b0 && rst_seen) begin
        fail("adc_valid is unknown");
      end

      // register transfer
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && !apb_in_access) begin
        apb_in_access = 1'b1;
        apb_first_access = cycle;
      end
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
        expect_err = tme_model_apb(cycle, int'(apb.pwrite), int'(apb.paddr), apb.pwdata,
                                   int'(apb.pstrb), expect_rdata);
        if (apb.pwrite === 1'b1 && expect_err == 0) prbs_write(int'(apb.paddr), apb.pwdata, int'(apb.pstrb));
        apb_in_access = 1'b0;
        transfers++;
        progress = 1'b1;
        if (expect_err != 0) refused++;
        if (apb.pslverr !== expect_err[0]) begin
          fail($sformatf("%s 0x%03h data 0x%08h strb %b: pslverr expected %0d, got %b",
                         apb.pwrite ? "write" : "read", apb.paddr, apb.pwdata, apb.pstrb,
                         expect_err, apb.pslverr));
        end else if (apb.pwrite === 1'b0 && apb.prdata !== expect_rdata) begin
          fail($sformatf("read 0x%03h: expected 0x%08h, got 0x%08h", apb.paddr, expect_rdata,
                         apb.prdata));
        end
      end

      // los and irq
      los_now = (adc.los === 1'b1);
      irq_now = (adc.irq === 1'b1);
      if (los_now) los_high_cycles++;
      if (rst_seen && adc.los !== tme_model_los(cycle)) begin
        fail($sformatf("los expected %0d, got %b", tme_model_los(cycle), adc.los));
      end
      if (presetn_seen && adc.irq !== tme_model_irq(cycle)) begin
        fail($sformatf("irq expected %0d, got %b", tme_model_irq(cycle), adc.irq));
      end

      // Blocks of words still in the pipeline are lost when rst_n is asserted.
      if (!rst_n) begin
        if (have_block && block_cycle >= cycle) have_block = 1'b0;
        latency_words.delete();
        transmitted.delete();
        dut_blocks_since_reset = 0;
        prbs_reset();
      end

      // output block
      if (!have_block) have_block = tme_model_pop_block(block_cycle, block_bits) != 0;
      while (have_block && block_cycle < cycle) begin
        fail($sformatf("expected block at cycle %0d (word %0d) was not checked", block_cycle,
                       word_at(block_cycle - 20)));
        have_block = tme_model_pop_block(block_cycle, block_bits) != 0;
      end
      expect_valid = have_block && block_cycle == cycle;
      if (rst_seen) begin
        if (adc.rx_valid !== expect_valid) begin
          fail($sformatf("word %0d: rx_valid expected %0d, got %b", word_at(cycle - 20),
                         expect_valid, adc.rx_valid));
        end else if (expect_valid) begin
          mask = (256'd1 << (2 * prm.p)) - 1;
          for (int i = 0; i < 8; i++) expect_bits[32*i +: 32] = block_bits[i];
          expect_bits &= mask;
          if ((adc.rx_bits & mask) !== expect_bits) report_bits(expect_bits, adc.rx_bits & mask);
          prbs_block(adc.rx_bits);
          blocks++;
          progress = 1'b1;
        end
      end
      if (expect_valid) have_block = 1'b0;

      check_early(rst_n);
      check_decided(rst_n);
      if (!rst_n) begin
        obs_lost_early += obs_first + obs_arrival.size() - early_index;
        obs_lost_decided += obs_first + obs_arrival.size() - obs_index;
        obs_arrival.delete();
        obs_first = 0;
        early_index = 0;
        obs_index = 0;
      end

      // measures taken from the design's own output
      if (adc.rx_valid === 1'b1 && rst_n) begin
        if (measure_latency && latency_words.size() > 0) begin
          int latency;
          latency = int'(cycle - latency_words.pop_front());
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (count_errors) count_decisions(adc.rx_bits);
        dut_blocks_since_reset++;
      end

      if (rst_n && !last_rst_n && rst_seen && adc.adc_valid === 1'b1) words_after_reset++;
      if (((rst_n && !last_rst_n && rst_seen) || (presetn && !last_presetn && presetn_seen))
          && apb.psel === 1'b1) begin
        accesses_after_reset++;
      end
      last_rst_n = rst_n;
      last_presetn = presetn;
      if (!rst_n) rst_seen = 1'b1;
      if (!presetn) presetn_seen = 1'b1;

      // watchdog
      if (progress) quiet_cycles = 0;
      else quiet_cycles++;
      if (quiet_cycles > watchdog_limit) begin
        $error("watchdog: no block and no register transfer for %0d cycles at cycle %0d",
               watchdog_limit, cycle);
        $finish;
      end
    endfunction

    function int port_sample(logic [2047:0] data, int i);
      int value;
      value = int'(data[i * prm.adc_w +: 8]) & ((1 << prm.adc_w) - 1);
      if (value >= (1 << (prm.adc_w - 1))) value -= 1 << prm.adc_w;
      return value;
    endfunction

    // Returns the first sample that differs or is unknown, -1 when all match.
    function int samples_differ(logic [2047:0] data, int expected[256]);
      for (int i = 0; i < prm.ns; i++) begin
        if ($isunknown(data[i * prm.adc_w +: 8] & ((1 << prm.adc_w) - 1))) return i;
        if (port_sample(data, i) != expected[i]) return i;
      end
      return -1;
    endfunction

    // EARLY PORT
    function void check_early(bit rst_n);
      bit expect_valid;
      int first;
      if (!have_early) have_early = tme_model_pop_obs_early(early_cycle, early_samples) != 0;
      while (have_early && early_cycle < cycle) begin
        fail($sformatf("early word expected at cycle %0d was not checked", early_cycle));
        have_early = tme_model_pop_obs_early(early_cycle, early_samples) != 0;
      end
      expect_valid = have_early && early_cycle == cycle;
      if (rst_seen) begin
        if (adc.obs_early_valid !== expect_valid) begin
          fail($sformatf("obs_early_valid expected %0d, got %b", expect_valid, adc.obs_early_valid));
        end else if (expect_valid) begin
          first = samples_differ(adc.obs_early_samples, early_samples);
          if (first >= 0) begin
            fail($sformatf("early word %0d: sample %0d expected %0d, got %0d (%b)", early_index, first,
                           early_samples[first], port_sample(adc.obs_early_samples, first),
                           adc.obs_early_samples[first * prm.adc_w +: 8]));
          end
          early_words++;
        end
      end
      if (expect_valid) have_early = 1'b0;

      // latency by the specification, from the design's own port
      if (rst_n && adc.obs_early_valid === 1'b1) begin
        if (early_index - obs_first >= obs_arrival.size()) begin
          fail($sformatf("early word %0d with no input word", early_index));
        end else begin
          int latency;
          latency = int'(cycle - obs_arrival[early_index - obs_first]);
          if (latency < early_latency_min) early_latency_min = latency;
          if (latency > early_latency_max) early_latency_max = latency;
          if (latency != 4) begin
            fail($sformatf("early word %0d came %0d cycles after its input word, specified 4",
                           early_index, latency));
          end
        end
        early_index++;
      end
    endfunction

    // DECIDED PORT
    function void check_decided(bit rst_n);
      bit expect_valid;
      int first;
      if (!have_obs) have_obs = tme_model_pop_obs(obs_cycle, obs_samples, obs_decisions, obs_pam4) != 0;
      while (have_obs && obs_cycle < cycle) begin
        fail($sformatf("decided word expected at cycle %0d was not checked", obs_cycle));
        have_obs = tme_model_pop_obs(obs_cycle, obs_samples, obs_decisions, obs_pam4) != 0;
      end
      expect_valid = have_obs && obs_cycle == cycle;
      if (rst_seen) begin
        if (adc.obs_valid !== expect_valid) begin
          fail($sformatf("obs_valid expected %0d, got %b", expect_valid, adc.obs_valid));
        end else if (expect_valid) begin
          first = samples_differ(adc.obs_samples, obs_samples);
          if (first >= 0) begin
            fail($sformatf("decided word %0d: sample %0d expected %0d, got %0d (%b)", obs_index, first,
                           obs_samples[first], port_sample(adc.obs_samples, first),
                           adc.obs_samples[first * prm.adc_w +: 8]));
          end
          for (int k = 0; k < prm.p; k++) begin
            if (adc.obs_decisions[2*k +: 2] !== 2'(obs_decisions[k])) begin
              fail($sformatf("decided word %0d: decision %0d expected %0d, got %b", obs_index, k,
                             obs_decisions[k], adc.obs_decisions[2*k +: 2]));
              break;
            end
          end
          if (adc.obs_pam4 !== obs_pam4[0]) begin
            fail($sformatf("decided word %0d: obs_pam4 expected %0d, got %b", obs_index, obs_pam4,
                           adc.obs_pam4));
          end
          obs_words++;
          if (obs_pam4 == 0) obs_nrz_words++;
        end
      end
      if (expect_valid) have_obs = 1'b0;

      // latency by the specification: t_n + 19, or s_n + 2 = t_(n+WL) + WIN + 19
      if (rst_n && adc.obs_valid === 1'b1) begin
        longint last;
        last = obs_index + (prm.mlse ? prm.mlse_wl : 0);
        if (obs_index >= early_index || last - obs_first >= obs_arrival.size()) begin
          fail($sformatf("decided word %0d came before its early word or before word %0d arrived",
                         obs_index, last));
        end else begin
          longint due;
          int latency;
          int kind;
          due = obs_arrival[last - obs_first] + (prm.mlse ? prm.mlse_win + 19 : 19);
          latency = int'(cycle - obs_arrival[obs_index - obs_first]);
          kind = (adc.obs_pam4 === 1'b1) ? 1 : 0;
          if (latency < obs_latency_min[kind]) obs_latency_min[kind] = latency;
          if (latency > obs_latency_max[kind]) obs_latency_max[kind] = latency;
          if (cycle != due) begin
            fail($sformatf("decided word %0d at cycle %0d, specified at cycle %0d", obs_index, cycle, due));
          end
        end
        obs_index++;
        while (obs_arrival.size() > 0 && obs_first < obs_index && obs_first < early_index) begin
          void'(obs_arrival.pop_front());
          obs_first++;
        end
      end
    endfunction

    function void report_bits(logic [255:0] expect_bits, logic [255:0] got_bits);
      logic [255:0] diff;
      int first = -1;
      int count = 0;
      diff = expect_bits ^ got_bits;
      for (int i = 0; i < 2 * prm.p; i++) begin
        if (diff[i] !== 1'b0) begin
          count++;
          if (first < 0) first = i;
        end
      end
      fail($sformatf("word %0d: rx_bits differ in %0d of %0d bits, first at bit %0d; bits %0d+:32 expected 0x%08h, got 0x%08h",
                     word_at(cycle - 20), count, 2 * prm.p, first, (first / 32) * 32,
                     expect_bits[(first/32)*32 +: 32], got_bits[(first/32)*32 +: 32]));
    endfunction

    // Decided symbol m is the transmitted symbol m - DSYM counted from the first
    // word after rst_n. Without commits, block k holds words k (PAM4) or 2k and 2k+1 (NRZ).
    function void count_decisions(logic [255:0] bits);
      int decision;
      longint m;
      longint first_symbol;
      int count;
      count = pam4 ? prm.p : 2 * prm.p;
      first_symbol = dut_blocks_since_reset * count;
      for (int k = 0; k < count; k++) begin
        if (pam4) begin
          case ({bits[2*k], bits[2*k+1]})
            2'b00: decision = 0;
            2'b01: decision = 1;
            2'b11: decision = 2;
            default: decision = 3;
          endcase
        end else begin
          decision = bits[k] ? 3 : 0;
        end
        m = first_symbol + k - prm.dsym;
        if (m >= 0 && m < transmitted.size() && transmitted[m] >= 0) begin
          decided++;
          if (late_from >= 0 && m >= late_from && m < late_to) late_decided++;
          if (decision != transmitted[m]) begin
            decision_errors++;
            if (late_from >= 0 && m >= late_from && m < late_to) late_errors++;
            segment_errors[m / segment_symbols]++;
            if (error_symbols.size() < 1000) error_symbols.push_back(m);
          end
        end
      end
    endfunction

    // PRBS COUNT
    // The checker history and the generator follow the training rules, but they
    // take their bits from the design's rx_bits.
    function void prbs_block(logic [255:0] bits);
      int uses_ref[2];
      int lock[2];
      int restart[2];
      int offset[2];
      int count[2];
      int unsigned poly[2];
      longint add_cycle[2];
      int words;
      words = tme_model_block_training(cycle, uses_ref, lock, restart, offset, count, poly, add_cycle);
      if (words == 0) fail("the model gives no training view of the block");
      for (int k = 0; k < words; k++) begin
        longint wrong = 0;
        if (restart[k] != 0) begin
          prbs_history = '0;
          prbs_active = 1'b0;
        end
        for (int i = 0; i < count[k]; i++) begin
          bit decided;
          bit expected;
          decided = (bits[offset[k] + i] === 1'b1);
          if (prbs_active) begin
            expected = ^(prbs_state & poly[k][30:0]);
            prbs_state = {prbs_state[29:0], expected};
            if (uses_ref[k] != 0 && decided != expected) wrong++;
          end
          prbs_history = {prbs_history[29:0], decided};
        end
        if (uses_ref[k] != 0) begin
          if (!prbs_active) fail("the model counts a word before the testbench generator was seeded");
          prbs_add_cycle.push_back(add_cycle[k]);
          prbs_add_errors.push_back(wrong);
          prbs_add_bits.push_back(count[k]);
          prbs_words++;
          prbs_errors_total += wrong;
        end
        if (lock[k] != 0) begin
          prbs_errors_at_lock = prbs_errors_total;
          prbs_state = prbs_history;
          prbs_active = 1'b1;
        end
      end
    endfunction

    // Loads of the PRBS counters by a write that completes in this cycle
    function void prbs_write(int addr, int unsigned data, int strb);
      int mask = 0;
      if (addr == REG_PRBS_ERRORS) mask = 1;
      else if (addr == REG_PRBS_BITS) mask = 2;
      else if (addr == REG_CTRL && strb[0] && (data & CTRL_CNT_CLEAR) != 0) begin
        mask = 3;
        data = 0;
        strb = 'hF;
      end
      if (mask == 0) return;
      prbs_load_cycle.push_back(cycle + 1);
      prbs_load_mask.push_back(mask);
      prbs_load_data.push_back(data);
      prbs_load_strb.push_back(strb);
      prbs_load_first.push_back(apb_first_access);
    endfunction

    // rst_n low in this cycle clears the counters at its end and drops a load due then.
    function void prbs_reset();
      int keep = 0;
      prbs_history = '0;
      prbs_active = 1'b0;
      prbs_add_cycle.delete();
      prbs_add_errors.delete();
      prbs_add_bits.delete();
      prbs_words = 0;
      prbs_errors_total = 0;
      prbs_errors_at_lock = 0;
      while (keep < prbs_load_cycle.size()) begin
        if (prbs_load_cycle[keep] <= cycle) begin
          prbs_load_cycle.delete(keep);
          prbs_load_mask.delete(keep);
          prbs_load_data.delete(keep);
          prbs_load_strb.delete(keep);
          prbs_load_first.delete(keep);
        end else begin
          keep++;
        end
      end
    endfunction

    // Value of PRBS_ERRORS (which 0) or PRBS_BITS (which 1) during cycle `during`.
    // A load replaces the increment due in its own cycle, and a write with part
    // of its strobes keeps the bytes read in its first access cycle.
    function longint unsigned prbs_counter(int which, longint during);
      longint unsigned value = 0;
      int i = 0;
      int j = 0;
      while (1) begin
        longint at;
        longint unsigned step = 0;
        bit loaded = 1'b0;
        at = during;
        if (i < prbs_add_cycle.size() && prbs_add_cycle[i] < at) at = prbs_add_cycle[i];
        if (j < prbs_load_cycle.size() && prbs_load_cycle[j] < at) at = prbs_load_cycle[j];
        if (at >= during) break;
        while (i < prbs_add_cycle.size() && prbs_add_cycle[i] == at) begin
          step += (which == 0) ? prbs_add_errors[i] : prbs_add_bits[i];
          i++;
        end
        while (j < prbs_load_cycle.size() && prbs_load_cycle[j] == at) begin
          if (prbs_load_mask[j][which]) begin
            int unsigned bytes = 0;
            int unsigned held;
            for (int b = 0; b < 4; b++) if (prbs_load_strb[j][b]) bytes[8*b +: 8] = 8'hFF;
            held = int'(prbs_counter(which, prbs_load_first[j]));
            value = (held & ~bytes) | (prbs_load_data[j] & bytes);
            loaded = 1'b1;
          end
          j++;
        end
        if (!loaded) begin
          value += step;
          if (value > 64'hFFFF_FFFF) value = 64'hFFFF_FFFF;
        end
      end
      return value;
    endfunction

    // Blocks that the model still holds must all have come out.
    function void check_drained();
      if (have_block) begin
        fail($sformatf("block expected at cycle %0d is still outstanding", block_cycle));
      end else if (tme_model_pop_block(block_cycle, block_bits) != 0) begin
        fail($sformatf("model holds a block for cycle %0d after the run", block_cycle));
      end else if (tme_model_blocks_queued() != 0) begin
        fail($sformatf("model holds %0d blocks for later cycles after the run", tme_model_blocks_queued()));
      end
      if (have_early || have_obs || tme_model_obs_queued() != 0) begin
        fail("observation words of the model are still outstanding after the run");
      end
    endfunction
  endclass

  // WORD DRIVER
  class tme_word_driver;
    virtual tme_adc_if vif;
    tme_tb_params prm;
    tme_rng rng;
    tme_scoreboard sb;
    tme_word_source source;

    int gap_percent = 10;
    int gap_max = 3;
    int gap_left;
    longint force_cycle = -1;  // a word is driven in this cycle whatever the gap draw
    bit stop_request;
    bit paused;

    // corrupt_count samples from symbol corrupt_symbol of word corrupt_word moved to
    // the opposite rail, on into the following words
    longint corrupt_word = -1;
    int corrupt_symbol;
    int corrupt_count = 1;

    longint words_driven;

    function new(virtual tme_adc_if vif, tme_tb_params prm, tme_rng rng, tme_scoreboard sb);
      this.vif = vif;
      this.prm = prm;
      this.rng = rng;
      this.sb = sb;
      source = new(prm, rng);
    endfunction

    task next_drive();
      @(posedge vif.clk);
      #1;
    endtask

    function void put_idle();
      vif.adc_valid = 1'b0;
      for (int i = 0; i < 64; i++) vif.adc_data[32*i +: 32] = rng.next();
      foreach (vif.symbol[k]) vif.symbol[k] = -1;
    endfunction

    function void put_word(int samples[256], int symbols[128]);
      vif.adc_data = '0;
      for (int i = 0; i < prm.ns; i++) vif.adc_data[i * prm.adc_w +: 8] = 8'(samples[i]);
      vif.symbol = symbols;
      vif.adc_valid = 1'b1;
    endfunction

    // Drives count words, or words until stop() when count is negative.
    task drive_words(longint count);
      int samples[256];
      int symbols[128];
      longint done = 0;
      bit valid;
      stop_request = 1'b0;
      while ((count < 0 && !stop_request) || (count >= 0 && done < count)) begin
        valid = !paused && gap_left == 0;
        if (sb.cycle == force_cycle) valid = 1'b1;
        if (valid) begin
          source.next(samples, symbols);
          if (corrupt_word >= 0) corrupt(samples, symbols);
          put_word(samples, symbols);
          words_driven++;
          done++;
          if (rng.chance(gap_percent)) gap_left = rng.range(1, gap_max);
        end else begin
          put_idle();
          if (gap_left > 0) gap_left--;
        end
        next_drive();
      end
      put_idle();
    endtask

    function void stop();
      stop_request = 1'b1;
    endfunction

    function void corrupt(ref int samples[256], input int symbols[128]);
      longint first;
      longint symbol;
      first = corrupt_word * prm.p + corrupt_symbol;
      for (int k = 0; k < prm.p; k++) begin
        symbol = words_driven * prm.p + k;
        if (symbol < first || symbol >= first + corrupt_count) continue;
        for (int s = 0; s < prm.sps; s++) begin
          samples[k * prm.sps + s] = (symbols[k] >= 2) ? prm.code_min() : prm.code_max();
        end
      end
    endfunction
  endclass

  // APB DRIVER
  class tme_apb_driver;
    virtual tme_apb_if vif;
    tme_rng rng;
    int idle_max = 3;
    bit busy;

    function new(virtual tme_apb_if vif, tme_rng rng);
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

    // Starts at a drive phase and returns at the drive phase after completion,
    // with the bus idle. idle < 0 draws the idle cycles before the setup phase.
    task transfer(bit write, int addr, int unsigned wdata, int strb, output int unsigned rdata,
                  output bit err, input int idle = -1);
      int gap;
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
      forever begin
        #7;
        if (vif.pready === 1'b1) break;
        next_drive();
      end
      rdata = vif.prdata;
      err = (vif.pslverr === 1'b1);
      next_drive();
      put_idle();
      busy = 1'b0;
    endtask
  endclass

  // ENVIRONMENT
  class tme_env;
    virtual tme_adc_if adc;
    virtual tme_apb_if apb;
    tme_tb_params prm;
    tme_rng rng;
    tme_scoreboard sb;
    tme_word_driver words;
    tme_apb_driver bus;
    int unsigned seed;

    function new(virtual tme_adc_if adc, virtual tme_apb_if apb, tme_tb_params prm,
                 int unsigned seed);
      this.adc = adc;
      this.apb = apb;
      this.prm = prm;
      this.seed = seed;
      rng = new(seed);
      sb = new(adc, apb, prm);
      words = new(adc, prm, rng, sb);
      bus = new(apb, rng);
    endfunction

    task next_drive();
      @(posedge adc.clk);
      #1;
    endtask

    task cycles(int count);
      repeat (count) next_drive();
    endtask

    // Both resets are asserted from time zero and released after their own
    // random lengths. Returns at the drive phase of a cycle with both high.
    // +reset_cycles=N instead holds both low for exactly N edges from time
    // zero, and the scoreboard then samples from the first edge on, so that
    // the model sees every reset edge.
    task start();
      int rst_cycles;
      int presetn_cycles;
      int both_cycles;
      tme_model_init(prm.p, prm.ntaps, prm.adc_w, prm.coef_w, prm.sps, prm.max_pos);
      if (prm.mlse) tme_model_mlse_init(prm.mlse_block, prm.mlse_acq, prm.mlse_tb);
      adc.rst_n = 1'b0;
      apb.presetn = 1'b0;
      words.put_idle();
      bus.put_idle();

      if ($value$plusargs("reset_cycles=%d", both_cycles) && both_cycles > 0) begin
        sb.sample_first_edge = 1'b1;
        fork
          sb.run();
        join_none
        $display("reset: rst_n and presetn low in cycles -1 to %0d", both_cycles - 2);
        cycles(both_cycles);
        adc.rst_n = 1'b1;
        apb.presetn = 1'b1;
        return;
      end

      fork
        sb.run();
      join_none
      rst_cycles = rng.range(2, 12);
      presetn_cycles = rng.range(2, 12);
      $display("reset: rst_n low in cycles 0 to %0d, presetn low in cycles 0 to %0d", rst_cycles - 1,
               presetn_cycles - 1);
      next_drive();
      for (int i = 1; i <= 12; i++) begin
        if (i == rst_cycles) adc.rst_n = 1'b1;
        if (i == presetn_cycles) apb.presetn = 1'b1;
        next_drive();
      end
    endtask

    // REGISTER ACCESS
    task write(int addr, int unsigned data, int strb = 'hF);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, strb, rdata, err);
    endtask

    // Writes a value that the specification allows and fails when it is refused.
    task write_ok(int addr, int unsigned data);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, 'hF, rdata, err);
      if (err) sb.fail($sformatf("legal write 0x%08h to 0x%03h was refused", data, addr));
    endtask

    task write_err(int addr, int unsigned data, int strb, output bit err);
      int unsigned rdata;
      bus.transfer(1'b1, addr, data, strb, rdata, err);
    endtask

    task read(int addr, output int unsigned data);
      bit err;
      bus.transfer(1'b0, addr, 0, 0, data, err);
    endtask

    task read_err(int addr, output int unsigned data, output bit err);
      bus.transfer(1'b0, addr, 0, 0, data, err);
    endtask

    // Waits for STATUS to show no pending commit, at most limit polls.
    task wait_not_pending(int limit = 400);
      int unsigned status;
      for (int i = 0; i < limit; i++) begin
        read(REG_STATUS, status);
        if ((status & STATUS_PENDING) == 0) return;
      end
      sb.fail($sformatf("commit still pending after %0d status reads", limit));
    endtask

    task commit(int unsigned bits = COMMIT_GO);
      wait_not_pending();
      write_ok(REG_COMMIT, bits | COMMIT_GO);
      wait_not_pending();
    endtask

    // Takes a snapshot and reads every readback register. The model checks each
    // read, and the values are returned for the test's own comparisons.
    task snapshot(output int unsigned values[$]);
      int unsigned data;
      int addresses[$];
      values.delete();
      readback_list(addresses);
      write_ok(REG_SNAP, 1);
      foreach (addresses[i]) begin
        read(addresses[i], data);
        values.push_back(data);
      end
    endtask

    function void readback_list(ref int list[$]);
      list.delete();
      list.push_back(REG_TAP_RB);
      list.push_back(REG_LEVEL01_RB);
      list.push_back(REG_LEVEL23_RB);
      list.push_back(REG_THR01_RB);
      list.push_back(REG_THR2_RB);
      for (int j = 0; j < prm.ntaps; j++) list.push_back(REG_COEF_RB + 4 * j);
      if (prm.mlse) for (int e = 0; e < 16; e++) list.push_back(REG_TABLE_RB + 4 * e);
    endfunction

    // Leaves the inputs idle until every expected block has come out.
    task drain(int limit = 200);
      limit += prm.output_lag();
      for (int i = 0; i < limit; i++) begin
        next_drive();
        if (!sb.have_block && tme_model_blocks_queued() == 0 && tme_model_obs_queued() == 0 && i > 40) break;
      end
    endtask

    // An NRZ word that opens a block reaches rx_bits only with the next word,
    // though it is counted at the slicer. Single words are driven until no
    // block is left open, so every counted word can be seen on rx_bits.
    task close_block();
      for (int i = 0; i < prm.mlse_wl + 4 && tme_model_block_open() != 0; i++) begin
        words.paused = 1'b0;
        words.drive_words(1);
        drain();
      end
      if (tme_model_block_open() != 0) sb.fail("an NRZ block is still open at the slicer");
    endtask

    // In the MLSE build the decisions of a word wait for the words after it,
    // so every word of the test is followed by WL + 1 words at the end (one
    // more for an NRZ block). The blocks of these last words stay inside.
    task flush();
      if (!prm.mlse || sb.words == 0) return;
      words.paused = 1'b0;
      words.gap_percent = 0;
      words.gap_left = 0;
      words.drive_words(prm.mlse_wl + 1);
    endtask

    // DATAPATH RESET
    task datapath_reset(int length);
      adc.rst_n = 1'b0;
      cycles(length);
      adc.rst_n = 1'b1;
    endtask

    task register_reset(int length);
      apb.presetn = 1'b0;
      cycles(length);
      apb.presetn = 1'b1;
    endtask

    // MEASURES
    function void model_stats(longint from_symbol, output real mse, output longint errors,
                              output longint count);
      tme_model_stats(from_symbol, mse, errors, count);
    endfunction

    function real wiener(output real coef[31], output real tap);
      return tme_model_wiener(coef, tap);
    endfunction

    function real wiener_limited(output real coef[31], output real tap);
      return tme_model_wiener_limited(coef, tap);
    endfunction

    // Ideal-feedback MSE of the model's adaptive state now
    function real wiener_state_mse();
      int coef[31];
      int tap;
      int levels[4];
      int thresholds[3];
      tme_model_state(coef, tap, levels, thresholds);
      return tme_model_wiener_mse(coef, tap);
    endfunction

    function void ideal_thresholds(longint from_symbol, output int thresholds[3]);
      tme_model_ideal_thresholds(from_symbol, thresholds);
    endfunction

    function longint threshold_errors(longint from_symbol, int i, int value);
      return tme_model_threshold_errors(from_symbol, i, value);
    endfunction

    function void train_state(output bit locked, output bit training, output longint locks,
                              output longint losses, output longint trained_words,
                              output longint errors, output longint bits);
      int locked_now;
      int training_now;
      tme_model_train_state(locked_now, training_now, locks, losses, trained_words, errors, bits);
      locked = locked_now != 0;
      training = training_now != 0;
    endfunction

    function void search_state(output int point, output int cur, output int last, output int tried,
                               output int cur_at_lock, output longint loads);
      tme_model_search_state(point, cur, last, tried, cur_at_lock, loads);
    endfunction

    function void atc_stats(output longint closes, output longint labelled_closes, output longint switches,
                            output longint counted_words, output int kind);
      tme_model_atc_stats(closes, labelled_closes, switches, counted_words, kind);
    endfunction

    // Latest window close and commit take as cycles, -1 when there was none.
    function void atc_times(output longint closed, output longint taken, output bit open);
      int window_open;
      tme_model_atc_times(closed, taken, window_open);
      open = window_open != 0;
    endfunction

    // Every MLSE block whose window has the block's table throughout, whose
    // acquisition has merged and whose survivors meet at its last stage must
    // equal the untruncated Viterbi. Returns the share of agreeing decisions
    // in percent.
    bit invariant_checked;

    function real mlse_invariant(string name);
      longint decisions;
      longint agree;
      longint checked;
      longint violations;
      longint left_out[3];
      longint faults;
      real rate;
      tme_model_mlse_stats(decisions, agree, checked, violations, left_out, faults);
      invariant_checked = 1'b1;
      rate = (decisions > 0) ? 100.0 * real'(agree) / real'(decisions) : 0.0;
      $display("%s: %0d of %0d MLSE decisions agree with the untruncated Viterbi (%.4f%%)", name,
               agree, decisions, rate);
      $display("%s: %0d MLSE blocks checked against the untruncated Viterbi, %0d differ", name, checked,
               violations);
      $display("%s: blocks left out: %0d by another table or modulation in the window, %0d by an acquisition that had not merged, %0d by a traceback that had not merged",
               name, left_out[0], left_out[1], left_out[2]);
      if (violations != 0) begin
        sb.fail($sformatf("%0d MLSE blocks differ from the untruncated Viterbi", violations));
      end
      if (faults != 0) sb.fail($sformatf("the model's detector reports %0d faults", faults));
      if (decisions > 0 && checked == 0) sb.fail("no MLSE block met the conditions, the invariant was not checked");
      return rate;
    endfunction

    // Closing line of every test.
    task finish(string name);
      flush();
      drain();
      sb.check_drained();
      if (prm.mlse && !invariant_checked) void'(mlse_invariant(name));
      $display("%s: %0d words, %0d blocks checked, %0d transfers (%0d refused), %0d cycles", name,
               sb.words, sb.blocks, sb.transfers, sb.refused, sb.cycle);
      $display("%s: observation ports: %0d early and %0d decided words checked (%0d NRZ)", name,
               sb.early_words, sb.obs_words, sb.obs_nrz_words);
      if (sb.words > 0 && sb.early_words == 0) sb.fail("no early observation word was checked");
      if (sb.blocks == 0 && sb.words > 1) sb.fail("no block was checked");
      if (sb.errors == 0) $display("%s: PASS", name);
      else $error("%s: FAIL, %0d mismatches", name, sb.errors);
    endtask
  endclass

endpackage
