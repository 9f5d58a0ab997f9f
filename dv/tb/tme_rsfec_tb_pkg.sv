package tme_rsfec_tb_pkg;

  // REFERENCE MODEL
  import "DPI-C" function int tme_rsfec_model_new(input int p, input int cnt_w);
  import "DPI-C" function void tme_rsfec_model_cycle(
      input int handle, input int rst_n, input int presetn, input int in_valid,
      input int unsigned in_bits[8], input int psel, input int penable, input int pwrite,
      input int paddr, input int unsigned pwdata, input int pstrb, output int out_valid,
      output int unsigned out_data[10], output int out_first, output int out_last,
      output int out_errors, output int out_uncorrectable, output int lock, output int degraded,
      output int irq, output int pready, output int unsigned prdata, output int pslverr);
  import "DPI-C" function void tme_rsfec_model_lock_state(
      input int handle, output int state, output int target, output int good, output int bad);
  import "DPI-C" function void tme_rsfec_model_events(
      input int handle, output longint assembled, output longint judged, output longint delivered,
      output longint slips, output longint losses);

  // CODEWORD CHECKS
  import "DPI-C" function int tme_rsfec_check_syndromes(input int unsigned word[170]);
  import "DPI-C" function int tme_rsfec_check_reencode(input int unsigned word[170]);
  import "DPI-C" function int tme_rsfec_check_symbol_distance(input int unsigned a[170],
                                                              input int unsigned b[170]);
  import "DPI-C" function int tme_rsfec_check_bit_distance(input int unsigned a[170],
                                                           input int unsigned b[170]);

  // CODE
  localparam int CODEWORD_BITS = 5440;
  localparam int WORD_BITS = 320;
  localparam int WORDS = 17;
  localparam int L_OUT = 62;  // cycles from the last input bit to out_first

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
  localparam int REG_CORRECTED_CW = 'h108;
  localparam int REG_UNCORRECTABLE = 'h110;
  localparam int REG_SYMBOLS = 'h118;
  localparam int REG_BITS = 'h120;
  localparam int REG_HIST = 'h140;
  localparam int REG_COUNT = 14;

  localparam int unsigned ID_VALUE = 'h544D_5201;
  localparam int unsigned CTRL_CORRECT_EN = 'h001;
  localparam int unsigned CTRL_RESTART = 'h100;
  localparam int unsigned MON_SNAPSHOT = 'h1;
  localparam int unsigned MON_CLEAR = 'h2;
  localparam int unsigned IRQ_LOCK_LOST = 'h2;

  localparam int STATE_HUNT = 0;
  localparam int STATE_CONFIRM = 1;
  localparam int STATE_LOCKED = 2;

  function automatic void to_words(bit [CODEWORD_BITS-1:0] bits, output int unsigned words[170]);
    for (int i = 0; i < 170; i++) words[i] = bits[32*i+:32];
  endfunction

  // BUILD PARAMETERS
  class rsfec_params;
    int p;
    int cnt_w;

    function new(int p, int cnt_w);
      this.p = p;
      this.cnt_w = cnt_w;
    endfunction
  endclass

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +seed in
  // any simulator.
  class rsfec_rng;
    local bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h27D4_EB2F, seed} ^ 64'h9E37_79B9_7F4A_7C15;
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

  // SEGMENTS
  // A run of stream bits from the stream file. A codeword segment keeps what
  // the output must be checked against.
  class rsfec_segment;
    string kind;  // B bits, T transmitted codeword, M other codeword, X result unknown
    int bits;
    int index;  // codeword number in the file
    bit [CODEWORD_BITS-1:0] tx;
    bit [CODEWORD_BITS-1:0] rx;
    bit [CODEWORD_BITS-1:0] other;
    int errors;  // symbols in which rx differs from tx
    longint start;  // stream position of the first bit
    longint last_cycle = -1;  // cycle of the last bit
    bit delivered;
  endclass

  class rsfec_stream_file;
    string path;
    string name;
    int fd;
    int p;
    int offset = -1;
    longint total_bits;
    int codewords;
    int read_codewords;
    bit done;

    function new(string path);
      string tag;
      string text;
      longint number;
      this.path = path;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open the stream file %s", path);
      for (int i = 0; i < 6; i++) begin
        if ($fscanf(fd, " %s", tag) != 1) $fatal(1, "%s: header ends early", path);
        if (tag == "CASE") void'($fscanf(fd, " %s", name));
        else if ($fscanf(fd, " %d", number) != 1) $fatal(1, "%s: header line %s has no number", path, tag);
        case (tag)
          "CASE": ;
          "P": p = int'(number);
          "SEED": ;
          "OFFSET": offset = int'(number);
          "BITS": total_bits = number;
          "CODEWORDS": codewords = int'(number);
          default: $fatal(1, "%s: unknown header line %s", path, tag);
        endcase
      end
    endfunction

    // Returns null at the end of the file.
    function rsfec_segment next();
      rsfec_segment segment;
      string tag;
      string kind;
      int bits;
      int errors;
      int symbol;
      bit [CODEWORD_BITS-1:0] value;
      bit [9:0] pattern;
      if (done) return null;
      if ($fscanf(fd, " %s", tag) != 1) $fatal(1, "%s: no END line", path);
      if (tag == "END") begin
        done = 1'b1;
        $fclose(fd);
        return null;
      end
      if (tag != "S") $fatal(1, "%s: unexpected line %s", path, tag);
      if ($fscanf(fd, " %s %d %d %h", kind, bits, errors, value) != 4) $fatal(1, "%s: bad segment line", path);
      segment = new();
      segment.kind = kind;
      segment.bits = bits;
      segment.tx = value;
      segment.rx = value;
      for (int i = 0; i < errors; i++) begin
        if ($fscanf(fd, " %s %d %h", tag, symbol, pattern) != 3 || tag != "E") $fatal(1, "%s: bad error line", path);
        segment.rx[10*symbol+:10] ^= pattern;
      end
      if (kind == "M") begin
        if ($fscanf(fd, " %s %h", tag, value) != 2 || tag != "O") $fatal(1, "%s: no other codeword", path);
        segment.other = value;
      end
      if (kind != "B") begin
        int unsigned a[170];
        int unsigned b[170];
        segment.index = read_codewords++;
        to_words(segment.tx, a);
        to_words(segment.rx, b);
        segment.errors = tme_rsfec_check_symbol_distance(a, b);
      end
      return segment;
    endfunction
  endclass

  // MONITOR EVENTS
  class rsfec_count_event;
    int kind;  // 0 codeword counted, 1 snapshot, 2 snapshot and clear, 3 presetn
    longint at;
    int errors;
    bit uncorrectable;
    longint bits;
    bit bits_known;
  endclass

  // SCOREBOARD
  // Every cycle the port inputs go to the model and its outputs for the cycle
  // are compared with the design's. Apart from the model, every delivered
  // codeword is matched to the stream codeword whose last bit arrived L_OUT
  // cycles before its out_first, and checked against it.
  class rsfec_scoreboard;
    virtual tme_rsfec_tb_if vif;
    rsfec_params prm;
    int model;

    longint cycle;
    int errors;
    int max_errors = 6;
    longint max_cycles = 200000;
    longint compare_from = -1;

    // +show=FIRST:LAST prints the inputs and expected outputs of those cycles
    longint show_first = -1;
    longint show_last = -2;

    // statistics
    longint compared_cycles;
    longint transfers;
    longint refused;
    longint input_words;
    longint output_words;
    longint delivered;
    longint correctable_checked;
    longint uncorrectable_seen;
    longint lock_rises;
    longint lock_falls;
    longint lock_fall_cycle = -1;
    longint latency_min = -1;
    longint latency_max = -1;
    bit last_lock;

    // stream codewords by the cycle of their last bit
    rsfec_segment records[$];
    longint pushed;
    bit expect_all;  // every codeword ending from deliver_from on must be delivered
    longint deliver_from = -1;  // -1 arms at the first delivery
    rsfec_segment last_delivered;
    longint next_start = -1;  // stream position of the next codeword in lock

    // input history since the last rst_n release
    longint history_cycle[$];
    longint history_pos[$];
    bit [255:0] history_bits[$];
    longint missed;

    // codeword being delivered
    rsfec_segment current;
    int word_index = -1;
    int current_errors;
    bit current_uncorrectable;
    bit current_correct_en;
    bit [CODEWORD_BITS-1:0] collected;

    // CORRECT_EN seen on the bus, in force from the cycle after the write
    bit correct_en = 1'b1;
    longint correct_en_cycle[$];
    bit correct_en_value[$];

    // monitor events kept by the bench, for the counter checks
    rsfec_count_event count_events[$];
    rsfec_count_event current_event;
    bit snapshot_due;
    bit clear_due;

    // degraded windows kept by the bench
    int window_setting = 10;
    logic [31:0] act_setting = 2048;
    logic [31:0] deact_setting = 1024;
    longint window_size;
    longint window_count;
    longint window_sum;
    logic [31:0] last_sum;
    logic [31:0] last_sum_seen;  // DEGRADE_LAST during this cycle
    logic [31:0] last_sum_judged;  // and during the one before
    bit degraded_expected;
    bit last_degraded;

    // interrupt state kept by the bench
    logic [3:0] irq_status;
    logic [3:0] irq_enable;
    logic [3:0] status_judged;  // IRQ_STATUS during the cycle before
    int lost_count;
    int lost_judged;
    bit irq_expected;
    longint restart_cycle = -10;

    // first cycles after a reset ends
    bit last_rst_n;
    bit last_presetn;
    int rst_n_releases;
    int presetn_releases;
    int accesses_after_rst_n;
    int accesses_after_presetn;

    function new(virtual tme_rsfec_tb_if vif, rsfec_params prm);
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

    function void mismatch(string field, longint expected, longint got);
      fail($sformatf("%s expected %0d (0x%0h), got %0d (0x%0h)", field, expected, expected, got, got));
    endfunction

    function void sample();
      int unsigned in_words[8];
      int unsigned e_data[10];
      int rst_n, presetn, in_valid, psel, penable, pwrite;
      int e_valid, e_first, e_last, e_errors, e_unc, e_lock, e_degraded, e_irq, e_pready, e_pslverr;
      int unsigned e_prdata;
      logic [319:0] expected_data;
      bit compare;

      rst_n = int'(vif.rst_n === 1'b1);
      presetn = int'(vif.presetn === 1'b1);
      in_valid = int'(vif.in_valid === 1'b1);
      psel = int'(vif.psel === 1'b1);
      penable = int'(vif.penable === 1'b1);
      pwrite = int'(vif.pwrite === 1'b1);
      for (int i = 0; i < 8; i++) begin
        in_words[i] = 32'(vif.in_bits[32*i+:32]);
        if (32 * i >= 2 * prm.p) in_words[i] = 0;
        else if (32 * i + 32 > 2 * prm.p) in_words[i] &= (32'd1 << (2 * prm.p - 32 * i)) - 1;
      end
      if (rst_n && in_valid) input_words++;

      tme_rsfec_model_cycle(model, rst_n, presetn, in_valid, in_words, psel, penable, pwrite,
                            int'(vif.paddr), vif.pwdata, int'(vif.pstrb), e_valid, e_data, e_first,
                            e_last, e_errors, e_unc, e_lock, e_degraded, e_irq, e_pready, e_prdata,
                            e_pslverr);
      for (int i = 0; i < 10; i++) expected_data[32*i+:32] = e_data[i];

      if (cycle >= show_first && cycle <= show_last) begin
        int state, target, good, bad;
        tme_rsfec_model_lock_state(model, state, target, good, bad);
        $display("show %0d: rst_n %0d presetn %0d in %0d apb %0d%0d%0d 0x%03h 0x%08h %b | out %0d%0d%0d err %0d unc %0d lock %0d deg %0d irq %0d pready %0d prdata 0x%08h pslverr %0d | next: state %0d target %0d good %0d bad %0d",
                 cycle, rst_n, presetn, in_valid, psel, penable, pwrite, vif.paddr, vif.pwdata,
                 vif.pstrb, e_valid, e_first, e_last, e_errors, e_unc, e_lock, e_degraded, e_irq,
                 e_pready, e_prdata, e_pslverr, state, target, good, bad);
      end

      // model comparison
      compare = cycle >= compare_from;
      if (compare) begin
        compared_cycles++;
        if (vif.out_valid !== e_valid[0]) mismatch("out_valid", e_valid, 64'(vif.out_valid));
        if (vif.out_first !== e_first[0]) mismatch("out_first", e_first, 64'(vif.out_first));
        if (vif.out_last !== e_last[0]) mismatch("out_last", e_last, 64'(vif.out_last));
        if (e_valid[0]) begin
          if (vif.out_data !== expected_data) begin
            for (int j = 0; j < 32; j++) begin
              if (vif.out_data[10*j+:10] !== expected_data[10*j+:10]) begin
                mismatch($sformatf("out_data symbol %0d of the word", j), longint'(expected_data[10*j+:10]),
                         64'(vif.out_data[10*j+:10]));
                break;
              end
            end
          end
          if (vif.out_errors !== 4'(e_errors)) mismatch("out_errors", e_errors, 64'(vif.out_errors));
          if (vif.out_uncorrectable !== e_unc[0]) mismatch("out_uncorrectable", e_unc, 64'(vif.out_uncorrectable));
        end
        if (vif.lock !== e_lock[0]) mismatch("lock", e_lock, 64'(vif.lock));
        if (vif.degraded !== e_degraded[0]) mismatch("degraded", e_degraded, 64'(vif.degraded));
        if (vif.irq !== e_irq[0]) mismatch("irq", e_irq, 64'(vif.irq));
        if ((!presetn || (psel && penable)) && vif.pready !== e_pready[0]) begin
          mismatch($sformatf("pready (%s 0x%03h)", pwrite ? "write" : "read", vif.paddr), e_pready,
                   64'(vif.pready));
        end
        if (vif.prdata !== e_prdata) begin
          mismatch($sformatf("prdata (%s 0x%03h)", (psel && penable && !pwrite) ? "read" : "no read", vif.paddr),
                   longint'(e_prdata), 64'(vif.prdata));
        end
        if (e_pready[0] && psel && penable) begin
          if (vif.pslverr !== e_pslverr[0]) begin
            mismatch($sformatf("pslverr (%s 0x%03h data 0x%08h strb %b)", pwrite ? "write" : "read",
                               vif.paddr, vif.pwdata, vif.pstrb), e_pslverr, 64'(vif.pslverr));
          end
        end
      end
      if (e_pready[0] && psel && penable) begin
        transfers++;
        if (e_pslverr) refused++;
      end

      // own checks
      check_interrupts(rst_n[0], presetn[0], psel[0], penable[0], pwrite[0]);

      // The codeword that completes a lock leaves in the cycle lock rises, and
      // none leaves in the cycle it falls.
      if (vif.lock === 1'b1 && !last_lock) begin
        lock_rises++;
        if (vif.out_first !== 1'b1) fail("lock rose with no out_first in the same cycle");
      end
      if (vif.lock !== 1'b1 && last_lock) begin
        lock_falls++;
        lock_fall_cycle = cycle;
        next_start = -1;
        if (vif.out_first === 1'b1) fail("out_first in the cycle lock fell");
      end
      last_lock = vif.lock === 1'b1;
      check_degraded(presetn[0]);
      last_degraded = vif.degraded === 1'b1;
      take_snapshot(presetn[0]);
      check_output(rst_n[0], presetn[0]);
      watch_bus(presetn[0], psel[0], penable[0], pwrite[0]);
      last_sum_judged = last_sum_seen;
      last_sum_seen = last_sum;
      retire_records();

      if (rst_n && !last_rst_n && cycle > 0) begin
        rst_n_releases++;
        if (psel) accesses_after_rst_n++;
      end
      if (presetn && !last_presetn && cycle > 0) begin
        presetn_releases++;
        if (psel) accesses_after_presetn++;
      end
      last_rst_n = rst_n[0];
      last_presetn = presetn[0];

      // watchdog
      if (cycle >= max_cycles) begin
        $error("watchdog: the test ran past %0d cycles", max_cycles);
        $finish;
      end
    endfunction

    // OUTPUT CHECKS
    function rsfec_segment record_at(longint last_cycle);
      foreach (records[i]) if (records[i].last_cycle == last_cycle) return records[i];
      return null;
    endfunction

    // The codeword of an out_first. In lock, codewords follow each other at
    // one offset, so after a delivery the next one starts 5,440 bits later.
    // Where that is no stream codeword (bits inserted under lock), its
    // received word is rebuilt from the input history.
    function rsfec_segment find_delivered(output longint latency);
      rsfec_segment record;
      latency = -1;
      record = record_at(cycle - L_OUT);
      if (record != null && (next_start < 0 || record.start == next_start)) begin
        latency = L_OUT;
        return record;
      end
      if (next_start >= 0) begin
        record = from_history(next_start);
        if (record != null) begin
          latency = cycle - record.last_cycle;
          if (latency == L_OUT) return record;
          return null;
        end
      end
      foreach (records[i]) begin
        longint distance;
        distance = cycle - records[i].last_cycle;
        if (distance > 0 && (latency < 0 || (distance - L_OUT) ** 2 < (latency - L_OUT) ** 2)) latency = distance;
      end
      return null;
    endfunction

    function void remember(longint at, longint position, bit [255:0] bits);
      if (prm.p < 128) bits &= (256'd1 << (2 * prm.p)) - 256'd1;
      history_cycle.push_back(at);
      history_pos.push_back(position);
      history_bits.push_back(bits);
      while (history_pos.size() > 0 && history_pos[0] + 256 < position - 4 * CODEWORD_BITS) begin
        void'(history_cycle.pop_front());
        void'(history_pos.pop_front());
        void'(history_bits.pop_front());
      end
    endfunction

    function void forget();
      history_cycle.delete();
      history_pos.delete();
      history_bits.delete();
      next_start = -1;
    endfunction

    function rsfec_segment from_history(longint start);
      rsfec_segment record;
      bit [CODEWORD_BITS+255:0] window;
      longint last;
      int width;
      last = start + CODEWORD_BITS - 1;
      if (history_pos.size() == 0 || history_pos[0] > start) return null;
      if (history_pos[$] + 2 * prm.p <= last) return null;
      record = new();
      record.kind = "X";
      record.bits = CODEWORD_BITS;
      record.index = -1;
      record.start = start;
      width = 2 * prm.p;
      window = '0;
      foreach (history_pos[i]) begin
        longint first;
        first = history_pos[i];
        if (first + width <= start || first > last) continue;
        if (first >= start) window |= {{CODEWORD_BITS{1'b0}}, history_bits[i]} << (first - start);
        else window |= {{CODEWORD_BITS{1'b0}}, history_bits[i] >> (start - first)};
        if (last >= first && last < first + width) record.last_cycle = history_cycle[i];
      end
      record.rx = window[CODEWORD_BITS-1:0];
      record.tx = record.rx;
      return record;
    endfunction

    function bit correct_en_at(longint at);
      bit value = 1'b1;
      foreach (correct_en_cycle[i]) if (correct_en_cycle[i] <= at) value = correct_en_value[i];
      return value;
    endfunction

    function void check_output(bit rst_n, bit presetn);
      longint latency;
      bit [CODEWORD_BITS-1:0] expected;
      if (!rst_n) begin
        current = null;
        word_index = -1;
        next_start = -1;
        return;
      end
      if (vif.out_valid !== 1'b1) begin
        if (word_index >= 0) fail($sformatf("codeword output stopped after word %0d", word_index));
        current = null;
        word_index = -1;
        return;
      end
      output_words++;
      if (vif.out_first === 1'b1) begin
        if (word_index >= 0) fail($sformatf("out_first after word %0d of the codeword before", word_index));
        delivered++;
        word_index = 0;
        current_errors = int'(vif.out_errors);
        current_uncorrectable = vif.out_uncorrectable === 1'b1;
        if (current_uncorrectable) uncorrectable_seen++;
        current_correct_en = correct_en_at(cycle - 1);
        collected = '0;
        current = find_delivered(latency);
        if (latency >= 0) begin
          if (latency_min < 0 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (current == null) begin
          if (next_start >= 0)
            fail($sformatf("out_first is not the codeword at stream position %0d that follows the last one delivered (%0d cycles after its last bit)",
                           next_start, latency));
          else
            fail($sformatf("out_first with no stream codeword ending %0d cycles before (nearest %0d cycles before)",
                           L_OUT, latency));
        end else begin
          if (presetn) count_codeword();
          current.delivered = 1'b1;
          next_start = current.start + CODEWORD_BITS;
          if (current.index >= 0) last_delivered = current;
          if (deliver_from < 0 && current.index >= 0) deliver_from = current.last_cycle;
        end
      end else if (word_index < 0) begin
        fail("out_valid without out_first");
        return;
      end else begin
        word_index++;
        if (vif.out_errors !== 4'(current_errors) || vif.out_uncorrectable !== current_uncorrectable)
          fail($sformatf("codeword status changed in word %0d", word_index));
      end
      if ((vif.out_last === 1'b1) != (word_index == WORDS - 1))
        fail($sformatf("out_last is %b in word %0d", vif.out_last, word_index));
      collected[WORD_BITS*word_index+:WORD_BITS] = vif.out_data;

      // against the stream codeword
      if (current != null) begin
        if (current_uncorrectable || !current_correct_en) expected = current.rx;
        else if (current.kind == "T") expected = current.tx;
        else if (current.kind == "M") expected = current.other;
        else expected = collected;
        if (vif.out_data !== expected[WORD_BITS*word_index+:WORD_BITS])
          fail($sformatf("codeword %0d word %0d differs from the %s word", current.index, word_index,
                         current_uncorrectable || !current_correct_en ? "received" : "expected"));
        if (word_index == 0) check_status();
      end
      if (word_index == WORDS - 1) begin
        if (current != null && !current_uncorrectable && current_correct_en) check_codeword();
        word_index = -1;
        current = null;
      end
    endfunction

    function void check_status();
      if (current.kind == "T") begin
        if (current_uncorrectable) fail($sformatf("codeword %0d with %0d errors marked uncorrectable",
                                                  current.index, current.errors));
        else if (current_errors != current.errors)
          mismatch($sformatf("out_errors of codeword %0d", current.index), current.errors, current_errors);
      end
      if (current.kind == "M" && current_uncorrectable)
        fail($sformatf("codeword %0d, 15 symbols from another codeword, marked uncorrectable", current.index));
      if (current_uncorrectable && current_errors != 0) fail("out_errors is not 0 on an uncorrectable codeword");
    endfunction

    // Every codeword delivered as correctable must re-encode to itself and lie
    // out_errors symbols from the received word.
    function void check_codeword();
      int unsigned word[170];
      int unsigned received[170];
      int syndromes, parity, distance;
      to_words(collected, word);
      to_words(current.rx, received);
      syndromes = tme_rsfec_check_syndromes(word);
      parity = tme_rsfec_check_reencode(word);
      distance = tme_rsfec_check_symbol_distance(word, received);
      correctable_checked++;
      if (syndromes != 0 || parity != 0)
        fail($sformatf("codeword %0d delivered as correctable is no codeword (%0d syndromes, %0d parity symbols)",
                       current.index, syndromes, parity));
      if (distance != current_errors || distance > 15)
        fail($sformatf("codeword %0d delivered %0d symbols from the received word with out_errors %0d",
                       current.index, distance, current_errors));
      if (current_event != null && !current_event.bits_known) begin
        current_event.bits = tme_rsfec_check_bit_distance(word, received);
        current_event.bits_known = 1'b1;
      end
    endfunction

    function void retire_records();
      while (records.size() > 0 && records[0].last_cycle + L_OUT + 4 < cycle) begin
        if (expect_all && deliver_from >= 0 && records[0].last_cycle >= deliver_from && !records[0].delivered) begin
          missed++;
          fail($sformatf("codeword %0d, last bit in cycle %0d, was not delivered", records[0].index,
                         records[0].last_cycle));
        end
        void'(records.pop_front());
      end
    endfunction

    // BUS WATCH
    // CORRECT_EN and the snapshot commands as seen on the bus, for the checks
    // above. A write that completes in cycle W is in force from W + 1.
    function void watch_bus(bit presetn, bit psel, bit penable, bit pwrite);
      bit done;
      logic [31:0] mask;
      if (!presetn) begin
        if (!correct_en) begin
          correct_en_cycle.push_back(cycle);
          correct_en_value.push_back(1'b1);
        end
        correct_en = 1'b1;
        window_setting = 10;
        act_setting = 2048;
        deact_setting = 1024;
        return;
      end
      done = psel && penable && vif.pready === 1'b1 && vif.pslverr !== 1'b1;
      if (!done) return;
      if (!pwrite) begin
        if (vif.paddr == 12'(REG_DEGRADE_LAST) && vif.prdata !== last_sum_judged)
          fail($sformatf("DEGRADE_LAST reads %0d, the bench summed %0d", vif.prdata, last_sum_judged));
        return;
      end
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{vif.pstrb[b] === 1'b1}};
      case (vif.paddr)
        12'(REG_DEGRADE_CFG): window_setting = (window_setting & ~mask[4:0]) | (vif.pwdata[4:0] & mask[4:0]);
        12'(REG_DEGRADE_ACT): act_setting = (act_setting & ~mask) | (vif.pwdata & mask);
        12'(REG_DEGRADE_DEACT): deact_setting = (deact_setting & ~mask) | (vif.pwdata & mask);
        default: ;
      endcase
      if (vif.pstrb[0] !== 1'b1) return;
      if (vif.paddr == 12'(REG_CTRL)) begin
        correct_en = vif.pwdata[0];
        correct_en_cycle.push_back(cycle + 1);
        correct_en_value.push_back(vif.pwdata[0]);
      end
      if (vif.paddr == 12'(REG_MON_CTRL) && vif.pwdata[0]) begin
        snapshot_due = 1'b1;
        clear_due = vif.pwdata[1];
      end
    endfunction

    // INTERRUPTS
    // IRQ_STATUS, IRQ_ENABLE and LOCK_LOST from the ports and the bus. A fall
    // of lock is a loss unless rst_n is low or a restart written in W drops it
    // in W + 2. A loss judged the cycle before a fall under rst_n is not
    // counted either.
    function void check_interrupts(bit rst_n, bit presetn, bit psel, bit penable, bit pwrite);
      bit done;
      bit rose;
      bit fell;
      bit loss;
      bit irq_next;

      if (!presetn) irq_expected = 1'b0;
      if (vif.irq !== irq_expected) mismatch("irq against the bench's interrupt state", irq_expected, 64'(vif.irq));

      done = presetn && psel && penable && vif.pready === 1'b1 && vif.pslverr !== 1'b1;
      if (done && !pwrite) begin
        if (vif.paddr == 12'(REG_IRQ_STATUS) && vif.prdata[3:0] !== status_judged)
          mismatch("IRQ_STATUS against the bench's interrupt state", longint'(status_judged), 64'(vif.prdata));
        if (vif.paddr == 12'(REG_LOCK_LOST) && vif.prdata !== 32'(lost_judged))
          mismatch("LOCK_LOST against the bench's count", lost_judged, 64'(vif.prdata));
      end
      status_judged = irq_status;
      lost_judged = lost_count;

      if (!presetn) begin
        irq_status = 0;
        irq_enable = 0;
        lost_count = 0;
        irq_expected = 1'b0;
        status_judged = 0;
        lost_judged = 0;
        return;
      end
      irq_next = |(irq_status & irq_enable);

      // bus writes of this cycle, then the events, which win
      if (done && pwrite) begin
        if (vif.paddr == 12'(REG_IRQ_STATUS) && vif.pstrb[0] === 1'b1) irq_status &= ~vif.pwdata[3:0];
        if (vif.paddr == 12'(REG_IRQ_ENABLE) && vif.pstrb[0] === 1'b1) irq_enable = vif.pwdata[3:0];
        if (vif.paddr == 12'(REG_LOCK_LOST)) lost_count = 0;
        if (vif.paddr == 12'(REG_CTRL) && vif.pstrb[1] === 1'b1 && vif.pwdata[8]) restart_cycle = cycle;
      end
      rose = vif.lock === 1'b1 && !last_lock;
      fell = vif.lock !== 1'b1 && last_lock;
      loss = fell && rst_n && restart_cycle + 2 != cycle;
      if (rose) irq_status[0] = 1'b1;
      if (loss) begin
        irq_status[1] = 1'b1;
        if (lost_count < 65535) lost_count++;
      end
      if (vif.degraded === 1'b1 && !last_degraded) irq_status[2] = 1'b1;
      if (vif.degraded !== 1'b1 && last_degraded) irq_status[3] = 1'b1;
      irq_expected = irq_next;
    endfunction

    // DEGRADED WINDOWS
    // Symbol errors of windows of 2^WINDOW delivered codewords, an
    // uncorrectable codeword as 16, against the thresholds at the end of each
    // window. degraded and DEGRADE_LAST show the result from O + 1.
    function void check_degraded(bit presetn);
      if (!presetn) begin
        degraded_expected = 1'b0;
        window_count = 0;
        window_sum = 0;
        last_sum = 0;
      end
      if (vif.degraded !== degraded_expected)
        mismatch("degraded against the bench's windows", degraded_expected, 64'(vif.degraded));
    endfunction

    function void window_add(int errors, bit uncorrectable);
      if (window_count == 0) window_size = 64'd1 << window_setting;
      window_sum += uncorrectable ? 16 : errors;
      window_count++;
      if (window_count == window_size) begin
        if (window_sum > act_setting) degraded_expected = 1'b1;
        else if (window_sum <= deact_setting) degraded_expected = 1'b0;
        last_sum = 32'(window_sum);
        window_count = 0;
        window_sum = 0;
      end
    endfunction

    // MONITOR COUNTS
    // The counts of every delivered codeword as the stream gives them, with
    // the snapshots and resets seen on the bus. A snapshot in cycle S takes
    // the counts at the start of S and a clear restarts them from the codeword
    // counted in S.
    function void take_snapshot(bit presetn);
      rsfec_count_event event_now;
      if (!presetn) begin
        event_now = new();
        event_now.kind = 3;
        count_events.push_back(event_now);
        snapshot_due = 1'b0;
        return;
      end
      if (!snapshot_due) return;
      event_now = new();
      event_now.kind = clear_due ? 2 : 1;
      event_now.at = cycle;
      count_events.push_back(event_now);
      snapshot_due = 1'b0;
    endfunction

    function void count_codeword();
      int unsigned a[170];
      int unsigned b[170];
      rsfec_count_event event_now;
      event_now = new();
      event_now.kind = 0;
      event_now.at = cycle;
      event_now.errors = current_errors;
      event_now.uncorrectable = current_uncorrectable;
      if (current.kind == "T" || current.kind == "M") begin
        event_now.uncorrectable = 1'b0;
        to_words(current.kind == "T" ? current.tx : current.other, a);
        to_words(current.rx, b);
        event_now.errors = tme_rsfec_check_symbol_distance(a, b);
        event_now.bits = tme_rsfec_check_bit_distance(a, b);
        event_now.bits_known = 1'b1;
      end else if (current_uncorrectable) begin
        event_now.errors = 0;
        event_now.bits_known = 1'b1;
      end
      current_event = event_now;
      count_events.push_back(event_now);
      window_add(event_now.errors, event_now.uncorrectable);
    endfunction

    function longint unsigned add(longint unsigned value, longint unsigned increment);
      longint unsigned limit;
      limit = (64'd1 << prm.cnt_w) - 1;
      return (value + increment > limit) ? limit : value + increment;
    endfunction

    // Snapshot copies: CODEWORDS, CORRECTED_CW, UNCORRECTABLE, SYMBOLS, BITS,
    // then HIST[0] to HIST[16]. known[4] is low when a codeword of unknown bit
    // errors was counted.
    function void expected_counts(output longint unsigned snapshot[22], output bit known[22]);
      longint unsigned live[22];
      bit live_known;
      foreach (live[i]) begin
        live[i] = 0;
        snapshot[i] = 0;
        known[i] = 1'b1;
      end
      live_known = 1'b1;
      foreach (count_events[n]) begin
        rsfec_count_event event_now;
        event_now = count_events[n];
        case (event_now.kind)
          0: begin
            live[0] = add(live[0], 1);
            if (event_now.uncorrectable) begin
              live[2] = add(live[2], 1);
              live[5+16] = add(live[5+16], 1);
            end else begin
              if (event_now.errors > 0) live[1] = add(live[1], 1);
              live[3] = add(live[3], event_now.errors);
              live[4] = add(live[4], event_now.bits);
              if (!event_now.bits_known) live_known = 1'b0;
              live[5+event_now.errors] = add(live[5+event_now.errors], 1);
            end
          end
          1, 2: begin
            snapshot = live;
            known[4] = live_known;
            if (event_now.kind == 2) begin
              foreach (live[i]) live[i] = 0;
              live_known = 1'b1;
            end
          end
          default: begin
            foreach (live[i]) begin
              live[i] = 0;
              snapshot[i] = 0;
            end
            known[4] = 1'b1;
            live_known = 1'b1;
          end
        endcase
      end
    endfunction
  endclass

  // INPUT DRIVER
  // Words of 2P stream bits with gaps. gap_mode 0 sends every cycle, 1 leaves
  // random gaps, 2 sends in periodic bursts. Bits are consumed only while
  // rst_n is high, and after a reset the stream resumes at the next segment.
  class rsfec_driver;
    virtual tme_rsfec_tb_if vif;
    rsfec_params prm;
    rsfec_rng rng;
    rsfec_scoreboard sb;
    rsfec_stream_file file;

    int gap_mode;
    int gap_percent = 25;
    int gap_max = 4;
    int burst_on = 7;
    int burst_off = 3;
    bit pause;

    longint stream_pos;  // bits since rst_n was released
    longint valid_words;
    longint gap_cycles;
    bit ended;  // the file is exhausted and its last bit sent
    longint last_bit_cycle = -1;

    local rsfec_segment segment;
    local int segment_pos;
    local bit realign;
    local int gap_left;
    local int burst_phase;

    function new(virtual tme_rsfec_tb_if vif, rsfec_params prm, rsfec_rng rng, rsfec_scoreboard sb);
      this.vif = vif;
      this.prm = prm;
      this.rng = rng;
      this.sb = sb;
    endfunction

    function void put_idle();
      vif.in_valid = 1'b0;
      for (int i = 0; i < 8; i++) vif.in_bits[32*i+:32] = rng.next();
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #2;
        drive();
      end
    endtask

    function bit gap_now();
      case (gap_mode)
        1: begin
          if (gap_left > 0) begin
            gap_left--;
            return 1'b1;
          end
          if (rng.chance(gap_percent)) begin
            gap_left = rng.range(0, gap_max - 1);
            return 1'b1;
          end
          return 1'b0;
        end
        2: begin
          burst_phase = (burst_phase + 1) % (burst_on + burst_off);
          return burst_phase >= burst_on;
        end
        default: return 1'b0;
      endcase
    endfunction

    function bit load(int filled);
      if (file == null) return 1'b0;
      segment = file.next();
      segment_pos = 0;
      if (segment == null) return 1'b0;
      segment.start = stream_pos + filled;
      return 1'b1;
    endfunction

    function void drive();
      logic [255:0] word;
      bit [CODEWORD_BITS-1:0] shifted;
      bit [255:0] chunk;
      bit [255:0] bits;
      bit [255:0] fill;
      int need;
      int filled;
      int take;

      if (vif.rst_n !== 1'b1) begin
        put_idle();
        if (stream_pos > 0 || segment_pos > 0) realign = 1'b1;
        return;
      end
      if (realign) begin
        if (segment != null && segment_pos > 0) segment = null;
        sb.forget();
        stream_pos = 0;
        realign = 1'b0;
      end
      if (pause || ended || gap_now()) begin
        put_idle();
        gap_cycles++;
        return;
      end

      need = 2 * prm.p;
      filled = 0;
      word = '0;
      for (int i = 0; i < 8; i++) word[32*i+:32] = rng.next();
      bits = '0;
      while (filled < need) begin
        if (segment == null || segment_pos == segment.bits) begin
          if (!load(filled)) begin
            ended = 1'b1;
            break;
          end
        end
        take = need - filled;
        if (take > segment.bits - segment_pos) take = segment.bits - segment_pos;
        shifted = segment.rx >> segment_pos;
        chunk = shifted[255:0];
        if (take < 256) chunk &= (256'd1 << take) - 256'd1;
        bits |= chunk << filled;
        segment_pos += take;
        filled += take;
        if (segment_pos == segment.bits && segment.kind != "B") begin
          segment.last_cycle = sb.cycle;
          sb.records.push_back(segment);
          sb.pushed++;
        end
      end
      if (filled == 0) begin
        put_idle();
        return;
      end
      // A stream that ends inside a word leaves the rest of the word random.
      fill = filled == 256 ? '1 : (256'd1 << filled) - 256'd1;
      vif.in_bits = (word & ~fill) | (bits & fill);
      sb.remember(sb.cycle, stream_pos, vif.in_bits);
      vif.in_valid = 1'b1;
      stream_pos += need;
      valid_words++;
      last_bit_cycle = sb.cycle;
    endfunction
  endclass

  // APB DRIVER
  class rsfec_apb_driver;
    virtual tme_rsfec_tb_if vif;
    rsfec_rng rng;
    int idle_max = 3;
    int wait_limit = 64;
    bit busy;
    longint last_complete = -1;  // cycle W of the last transfer
    rsfec_scoreboard sb;

    function new(virtual tme_rsfec_tb_if vif, rsfec_rng rng, rsfec_scoreboard sb);
      this.vif = vif;
      this.rng = rng;
      this.sb = sb;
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
      last_complete = sb.cycle;
      next_drive();
      put_idle();
      busy = 1'b0;
    endtask
  endclass

  // ENVIRONMENT
  class rsfec_env;
    virtual tme_rsfec_tb_if vif;
    rsfec_params prm;
    rsfec_rng rng;
    rsfec_scoreboard sb;
    rsfec_driver words;
    rsfec_apb_driver bus;
    int unsigned seed;
    int model;

    function new(virtual tme_rsfec_tb_if vif, rsfec_params prm, int unsigned seed);
      this.vif = vif;
      this.prm = prm;
      this.seed = seed;
      rng = new(seed);
      sb = new(vif, prm);
      words = new(vif, prm, rng, sb);
      bus = new(vif, rng, sb);
    endfunction

    task next_drive();
      @(posedge vif.clk);
      #1;
    endtask

    task cycles(int count);
      repeat (count) next_drive();
    endtask

    // Returns at the drive phase of cycle target.
    task run_until(longint target);
      while (sb.cycle < target) next_drive();
    endtask

    // Both resets are asserted from time zero and released after their own
    // random lengths. Returns at the drive phase of the first cycle with both
    // high.
    task start();
      int rst_cycles;
      int presetn_cycles;
      model = tme_rsfec_model_new(prm.p, prm.cnt_w);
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
    task write(int addr, int unsigned data, int strb = 'hF, int idle = -1);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, strb, rdata, err, idle);
    endtask

    // A write the specification allows, which fails the test when refused
    task write_ok(int addr, int unsigned data, int idle = -1);
      int unsigned rdata;
      bit err;
      bus.transfer(1'b1, addr, data, 'hF, rdata, err, idle);
      if (err) sb.fail($sformatf("legal write 0x%08h to 0x%03h was refused", data, addr));
    endtask

    task read(int addr, output int unsigned data, input int idle = -1);
      bit err;
      bus.transfer(1'b0, addr, 0, 0, data, err, idle);
      if (err) sb.fail($sformatf("read of 0x%03h was refused", addr));
    endtask

    // Closing line of every test
    task finish(string name);
      longint assembled, judged, delivered, slips, losses;
      cycles(8);
      tme_rsfec_model_events(model, assembled, judged, delivered, slips, losses);
      $display("%s: %0d cycles compared, %0d input words, %0d gap cycles, %0d output words, %0d transfers (%0d refused)",
               name, sb.compared_cycles, sb.input_words, words.gap_cycles, sb.output_words, sb.transfers,
               sb.refused);
      $display("%s: %0d codewords delivered, %0d uncorrectable, %0d checked as codewords, latency %0d to %0d cycles, %0d lock rises, %0d falls",
               name, sb.delivered, sb.uncorrectable_seen, sb.correctable_checked, sb.latency_min, sb.latency_max,
               sb.lock_rises, sb.lock_falls);
      $display("%s: model events: %0d assembled, %0d judged, %0d delivered, %0d slips, %0d losses", name,
               assembled, judged, delivered, slips, losses);
      $display("%s: %0d rst_n and %0d presetn releases, %0d and %0d with an access in the first cycle after",
               name, sb.rst_n_releases, sb.presetn_releases, sb.accesses_after_rst_n, sb.accesses_after_presetn);
      if (sb.compared_cycles == 0) sb.fail("no cycle was compared");
      if (delivered != sb.delivered) sb.fail($sformatf("the model delivered %0d codewords, the design %0d",
                                                       delivered, sb.delivered));
      if (sb.errors == 0) $display("%s: PASS", name);
      else $error("%s: FAIL, %0d errors", name, sb.errors);
    endtask
  endclass

endpackage
