package tme_fec_lane_tb_pkg;

  import tme_tb_regs_pkg::*;
  import tme_tb_pkg::*;
  import tme_lane_tb_pkg::*;
  import tme_rsfec_tb_pkg::rsfec_params;
  import tme_rsfec_tb_pkg::rsfec_rng;
  import tme_rsfec_tb_pkg::rsfec_segment;
  import tme_rsfec_tb_pkg::rsfec_scoreboard;
  import tme_rsfec_tb_pkg::rsfec_apb_driver;
  import tme_rsfec_tb_pkg::tme_rsfec_model_new;
  import tme_rsfec_tb_pkg::tme_rsfec_model_events;
  import tme_rsfec_tb_pkg::CODEWORD_BITS;

  localparam int SYMBOL_BITS = 10;
  localparam int CODEWORD_SYMBOLS = 544;
  localparam int LINE_SYMBOLS = CODEWORD_BITS / 2;  // PAM4 symbols of one codeword
  localparam int HIST_BINS = 17;
  localparam int LAG_SPAN = 8;  // rx lags tried around the decision delay
  localparam int ANCHOR_WORDS = 8;

  // Decoder registers, named apart from the equalizer's
  localparam int FEC_STATUS = tme_rsfec_tb_pkg::REG_STATUS;
  localparam int FEC_LOCK_LOST = tme_rsfec_tb_pkg::REG_LOCK_LOST;
  localparam int FEC_SLIPS = tme_rsfec_tb_pkg::REG_SLIPS;
  localparam int FEC_MON_CTRL = tme_rsfec_tb_pkg::REG_MON_CTRL;
  localparam int FEC_CODEWORDS = tme_rsfec_tb_pkg::REG_CODEWORDS;
  localparam int FEC_HIST = tme_rsfec_tb_pkg::REG_HIST;
  localparam int FEC_ID = tme_rsfec_tb_pkg::REG_ID;
  localparam int unsigned FEC_ID_VALUE = tme_rsfec_tb_pkg::ID_VALUE;

  function automatic int gray_pair(int level);
    return level ^ (level >> 1);
  endfunction

  // TRANSMITTED CODEWORD STREAM
  // Follows rx_bits back to the record. Every valid input word is queued with
  // the record index of its first symbol, and each rx_bits word takes the
  // oldest entry. Symbol k of an rx word is record symbol first + k + lag,
  // where lag is found once by correlation just before the payload. The bits
  // that the decoder takes are then cut into the record's codewords at their
  // own stream positions, which gives the decoder's true offset.
  class fec_stream;
    virtual tme_adc_if adc;
    virtual tme_lane_tb_if lane;
    virtual tme_rsfec_tb_if fec;
    int p;
    int delay;  // decision delay in symbols

    // record
    longint record_symbols;
    longint payload_first;  // record index of the first codeword symbol
    int codewords;
    int tx_level[];  // by record index modulo the record length, -1 unknown

    // input words in flight through the equalizer
    longint in_first[$];
    longint in_lag;
    bit in_lag_known;
    longint interp_slips;

    // alignment of rx_bits
    bit anchor_request;
    bit anchored;
    int anchor_words;
    longint anchor_errors[2*LAG_SPAN+1];
    longint anchor_bits;
    longint lag;
    longint head_first = -1;  // record index of the rx word now on the port

    // decoder stream
    longint position;  // stream position of the next bit after rst_n
    int assembling = -1;  // codeword index being assembled
    longint assembly_start;
    int assembly_filled;
    bit [CODEWORD_BITS-1:0] assembly;
    longint true_offset = -1;
    bit offset_consistent = 1'b1;
    rsfec_segment sent[$];
    longint unknown_tx;

    // rx errors over the payload, whether or not the decoder took the bits
    longint payload_bits;
    longint payload_bit_errors;

    function new(virtual tme_adc_if adc, virtual tme_lane_tb_if lane, virtual tme_rsfec_tb_if fec, int p,
                 int delay);
      this.adc = adc;
      this.lane = lane;
      this.fec = fec;
      this.p = p;
      this.delay = delay;
    endfunction

    function void open_record();
      record_symbols = longint'(tme_pi_adc_header("symbols"));
      payload_first = longint'(tme_pi_adc_header("rs_first_symbol"));
      codewords = int'(tme_pi_adc_header("rs_codewords"));
      tx_level = new[record_symbols];
      foreach (tx_level[i]) tx_level[i] = -1;
    endfunction

    function longint payload_last();
      return payload_first + longint'(codewords) * LINE_SYMBOLS - 1;
    endfunction

    function int level_at(longint index);
      longint slot = index % record_symbols;
      if (slot < 0) slot += record_symbols;
      return tx_level[slot];
    endfunction

    // Line bit j (0 first) of record symbol index, -1 when not seen
    function int tx_bit(longint index, int j);
      int level = level_at(index);
      if (level < 0) return -1;
      return j == 0 ? (gray_pair(level) >> 1) & 1 : gray_pair(level) & 1;
    endfunction

    // Called in every sampled cycle, before the decoder's scoreboard, with its
    // cycle number.
    function void sample(longint cycle, rsfec_scoreboard sb);
      longint first;
      bit [255:0] bits;

      if (adc.rst_n !== 1'b1) begin
        in_first.delete();
        head_first = -1;
        return;
      end

      if (lane.adc_valid === 1'b1) begin
        longint now_lag;
        in_first.push_back(lane.first_symbol);
        for (int k = 0; k < p; k++) begin
          longint slot = (lane.first_symbol + k) % record_symbols;
          if (slot < 0) slot += record_symbols;
          tx_level[slot] = int'(lane.tx_symbols[2*k+:2]);
        end
        now_lag = lane.first_symbol - lane.word * p;
        if (anchored && in_lag_known && now_lag != in_lag) interp_slips++;
        in_lag = now_lag;
        in_lag_known = 1'b1;
      end

      if (adc.rx_valid !== 1'b1) return;
      if (in_first.size() == 0) begin
        $error("cycle %0d: an rx_bits word came out with no input word in flight", cycle);
        return;
      end
      first = in_first.pop_front();
      head_first = in_first.size() > 0 ? in_first[0] : -1;
      bits = adc.rx_bits;
      if (anchor_request && !anchored) anchor(first, bits);
      if (anchored) payload_errors(first, bits);

      if (fec.rst_n !== 1'b1) begin
        position = 0;
        assembling = -1;
        return;
      end
      if (fec.in_valid !== 1'b1) return;
      sb.remember(cycle, position, bits);
      if (anchored) cut(cycle, first, bits, sb);
      position += 2 * p;
    endfunction

    // ALIGNMENT
    function void anchor(longint first, bit [255:0] bits);
      int best;
      longint errors[2*LAG_SPAN+1];
      for (int d = -LAG_SPAN; d <= LAG_SPAN; d++) begin
        errors[d+LAG_SPAN] = 0;
        for (int i = 0; i < 2 * p; i++) begin
          int expected = tx_bit(first + i / 2 - delay + d, i % 2);
          if (expected < 0) return;
          if (expected != int'(bits[i])) errors[d+LAG_SPAN]++;
        end
      end
      foreach (errors[i]) anchor_errors[i] += errors[i];
      anchor_bits += 2 * p;
      anchor_words++;
      if (anchor_words < ANCHOR_WORDS) return;
      best = 0;
      foreach (anchor_errors[i]) if (anchor_errors[i] < anchor_errors[best]) best = i;
      lag = best - LAG_SPAN - delay;
      anchored = 1'b1;
      $display("rx_bits aligned at record lag %0d (decision delay %0d): %0d bit errors in %0d bits, next best lag %0d errors",
               lag, delay, anchor_errors[best], anchor_bits, best == 0 ? anchor_errors[1] : anchor_errors[0]);
    endfunction

    function void payload_errors(longint first, bit [255:0] bits);
      for (int i = 0; i < 2 * p; i++) begin
        longint index = first + i / 2 + lag;
        int expected;
        if (index < payload_first || index > payload_last()) continue;
        expected = tx_bit(index, i % 2);
        if (expected < 0) continue;
        payload_bits++;
        if (expected != int'(bits[i])) payload_bit_errors++;
      end
    endfunction

    // Record index of stream bit 0 of the decoder's next word
    function longint next_word_index();
      return head_first < 0 ? -1 : head_first + lag;
    endfunction

    // CODEWORDS
    // Only the first pass of the record is cut, because the training part
    // comes back at the wrap.
    function void cut(longint cycle, longint first, bit [255:0] bits, rsfec_scoreboard sb);
      for (int i = 0; i < 2 * p; i++) begin
        longint index = first + i / 2 + lag;
        longint line_bit;
        int codeword;
        int place;
        if (index < payload_first || index > payload_last()) continue;
        line_bit = 2 * (index - payload_first) + i % 2;
        codeword = int'(line_bit / CODEWORD_BITS);
        place = int'(line_bit % CODEWORD_BITS);
        if (place == 0) begin
          assembling = codeword;
          assembly_start = position + i;
          assembly_filled = 0;
          assembly = '0;
        end
        if (codeword != assembling) continue;
        assembly[place] = bits[i];
        assembly_filled++;
        if (place == CODEWORD_BITS - 1 && assembly_filled == CODEWORD_BITS) finish_codeword(cycle, sb);
      end
    endfunction

    function void finish_codeword(longint cycle, rsfec_scoreboard sb);
      rsfec_segment segment = new();
      longint offset;
      segment.kind = "T";
      segment.bits = CODEWORD_BITS;
      segment.index = assembling;
      segment.start = assembly_start;
      segment.last_cycle = cycle;
      segment.rx = assembly;
      for (int s = 0; s < LINE_SYMBOLS; s++) begin
        longint index = payload_first + longint'(assembling) * LINE_SYMBOLS + s;
        for (int j = 0; j < 2; j++) begin
          int value = tx_bit(index, j);
          if (value < 0) unknown_tx++;
          segment.tx[2*s+j] = value > 0;
        end
      end
      segment.errors = symbol_errors(segment.tx, segment.rx);
      offset = assembly_start % CODEWORD_BITS;
      if (true_offset >= 0 && offset != true_offset) offset_consistent = 1'b0;
      true_offset = offset;
      sent.push_back(segment);
      sb.records.push_back(segment);
      sb.pushed++;
      assembling = -1;
    endfunction

    function int symbol_errors(bit [CODEWORD_BITS-1:0] a, bit [CODEWORD_BITS-1:0] b);
      int count = 0;
      for (int s = 0; s < CODEWORD_SYMBOLS; s++)
        if (a[SYMBOL_BITS*s+:SYMBOL_BITS] != b[SYMBOL_BITS*s+:SYMBOL_BITS]) count++;
      return count;
    endfunction

    function int bit_errors(bit [CODEWORD_BITS-1:0] a, bit [CODEWORD_BITS-1:0] b);
      return $countones(a ^ b);
    endfunction
  endclass

  // DECODER SCOREBOARD
  // The decoder's own scoreboard, with the stream above run first in every
  // sampled cycle so that each codeword is known before its bits are judged.
  class fec_lane_scoreboard extends rsfec_scoreboard;
    fec_stream stream;
    longint uncorrectable_seen;

    function new(virtual tme_rsfec_tb_if vif, rsfec_params prm, fec_stream stream);
      super.new(vif, prm);
      this.stream = stream;
    endfunction

    task run();
      cycle = -1;
      #3;
      sample_lane();
      cycle++;
      forever begin
        @(negedge vif.clk);
        #3;
        sample_lane();
        cycle++;
      end
    endtask

    function void sample_lane();
      stream.sample(cycle, this);
      if (vif.out_valid === 1'b1 && vif.out_first === 1'b1 && vif.out_uncorrectable !== 1'b0) uncorrectable_seen++;
      sample();
    endfunction
  endclass

  // LANE TEST WITH THE DECODER
  class fec_lane_tests extends lane_tests;
    virtual tme_rsfec_tb_if fec;
    rsfec_params fec_prm;
    rsfec_rng fec_rng;
    fec_stream stream;
    fec_lane_scoreboard fec_sb;
    rsfec_apb_driver fec_bus;
    int fec_model;

    function new(virtual tme_adc_if adc, virtual tme_apb_if apb, virtual tme_cdr_tb_if cbus,
                 virtual tme_lane_tb_if lane, virtual tme_rsfec_tb_if fec, int p, int ntaps, int adc_w,
                 int coef_w, int sps, int max_pos, int cnt_w, int pi_delay, int unsigned seed,
                 string record);
      super.new(adc, apb, cbus, lane, p, ntaps, adc_w, coef_w, sps, max_pos, 0, 50, 16, 16, pi_delay, seed,
                record);
      this.fec = fec;
      fec_prm = new(p, cnt_w);
      fec_rng = new(seed ^ 32'h00F3_C0DE);
      stream = new(adc, lane, fec, p, prm.dsym);
      fec_sb = new(fec, fec_prm, stream);
      fec_bus = new(fec, fec_rng, fec_sb);
    endfunction

    task run();
      $display("%s: record %s, P = %0d, DFE build with the decoder, centre phase %.2f, GAIN 0x%06h", name, record,
               prm.p, centre_phase, gain);
      case (name)
        "fec_lane": fec_lane();
        default: $fatal(1, "unknown lane test with the decoder %s", name);
      endcase
      fec_closing();
      finish();
    endtask

    // FEC REGISTERS
    task fec_write(int addr, int unsigned data);
      int unsigned rdata;
      bit err;
      fec_bus.transfer(1'b1, addr, data, 'hF, rdata, err);
      if (err) fail($sformatf("decoder write 0x%08h to 0x%03h was refused", data, addr));
    endtask

    task fec_read(int addr, output int unsigned data);
      bit err;
      fec_bus.transfer(1'b0, addr, 0, 0, data, err);
      if (err) fail($sformatf("decoder read of 0x%03h was refused", addr));
    endtask

    task fec_read_count(int addr, output longint unsigned value);
      int unsigned low, high;
      fec_read(addr, low);
      fec_read(addr + 4, high);
      value = {high, low};
    endtask

    // START
    // The decoder's registers leave reset with the lane's. Its datapath stays
    // in reset until the host has picked the codeword offset for the hunt.
    task fec_start();
      fec_model = tme_rsfec_model_new(fec_prm.p, fec_prm.cnt_w);
      if (fec_model < 0) $fatal(1, "no decoder model slot");
      fec_sb.model = fec_model;
      fec_sb.max_cycles = 1 << 30;
      fec_sb.expect_all = 1'b1;
      fec.rst_n = 1'b0;
      fec.presetn = 1'b0;
      fec_bus.put_idle();
      fork
        fec_sb.run();
      join_none
    endtask

    // Equalizer training of the operating-point bring-up: PRBS31 against
    // the start-point search at the least hold, with the step schedule.
    task training_settings();
      edc.write_ok(REG_MODE, mode_value(1, ALG_LMS, 1, 1, 1, 0));
      edc.write_ok(REG_TRAIN, train_value(1, 1, 64, plus_int("train_words", 1500)));
      edc.write_ok(REG_RELOCK, relock_value(16, 400));
      edc.write_ok(REG_PRBS_POLY, PRBS31_POLY);
      edc.write_ok(REG_SEARCH, search_value(1, 6, hold_min(64, prm.p)));
      edc.write_ok(REG_GEAR, gear_value(1, 4, 350));
      edc.write_ok(REG_IRQ_ENABLE, IRQ_LOCK | IRQ_LOCK_LOST);
    endtask

    // TEST
    task fec_lane();
      longint lock_cycles;
      longint handover_index;
      longint released;
      longint lock_cycle;
      int hunt;
      int step;
      int unsigned data;
      bit locked, training;
      longint locks, losses, trained, prbs_errors, prbs_bits;

      stream.open_record();
      if (stream.codewords <= 0) $fatal(1, "%s: the record %s carries no codewords", name, record);
      $display("%s: %0d codewords from record symbol %0d to %0d of %0d", name, stream.codewords,
               stream.payload_first, stream.payload_last(), stream.record_symbols);

      fec_start();
      start();
      fec.presetn = 1'b1;
      fec_read(FEC_ID, data);
      if (data != FEC_ID_VALUE) fail($sformatf("decoder ID reads 0x%08h", data));
      training_settings();

      // clock recovery with the equalizer frozen
      tme_pi_adc_set_offset_ppm(plus_real("ppm", 0.0));
      wait_lock(lock_limit, lock_cycles);
      if (lock_cycles < 0) begin
        fail($sformatf("no clock-recovery lock within %0d cycles", lock_limit));
        return;
      end
      $display("%s: clock recovery locked after %0d symbols, at record symbol %0d", name, lock_cycles * prm.p,
               lane.first_symbol);

      // training on the PRBS part
      edc.write_ok(REG_CTRL, 0);
      edc.commit();
      $display("%s: equalizer training from record symbol %0d", name, lane.first_symbol);

      // Hand-over to decision-directed adaptation well before the codewords
      // reach the equalizer. Trained against the PRBS reference, or held by
      // the search after a loss of the PRBS lock, the codewords would undo the
      // training. The PRBS left after the hand-over aligns rx_bits.
      handover_index = stream.payload_first - longint'(plus_int("handover_symbols", 32768));
      if (lane.first_symbol >= handover_index)
        fail($sformatf("training began at record symbol %0d, past the hand-over at %0d", lane.first_symbol,
                       handover_index));
      while (lane.first_symbol < handover_index) edc.cycles(1);
      edc.train_state(locked, training, locks, losses, trained, prbs_errors, prbs_bits);
      $display("%s: at the hand-over (record symbol %0d) the PRBS checker is %0s after %0d locks and %0d losses, %0d words trained, %0d PRBS errors in %0d bits",
               name, lane.first_symbol, locked ? "locked" : "not locked", locks, losses, trained, prbs_errors,
               prbs_bits);
      if (locks == 0) fail("the PRBS checker never locked on the training part");
      edc.write_ok(REG_CTRL, CTRL_DD_NOW);

      stream.anchor_request = 1'b1;
      while (!stream.anchored) begin
        edc.cycles(1);
        if (stream.next_word_index() > stream.payload_first) begin
          fail("rx_bits were not aligned to the record before the codewords");
          return;
        end
      end

      // Decoder release. Trial j of the hunt sits at offset j, so the hunt
      // meets the codewords at trial (bits before the first codeword) mod
      // 5,440. Words of 2P bits reach every such offset in steps of
      // gcd(2P, 5,440), and the release waits for the word that puts it at
      // hunt or just above. The codewords must also not begin more than hunt
      // codewords into the stream, or that trial comes before them.
      hunt = fec_rng.range(plus_int("hunt_min", 8), plus_int("hunt_max", 24));
      step = 2 * prm.p;
      for (int rest = CODEWORD_BITS; rest != 0;) begin
        int next = step % rest;
        step = rest;
        rest = next;
      end
      forever begin
        longint ahead;
        if (adc.rx_valid === 1'b1 && stream.next_word_index() >= 0) begin
          ahead = 2 * (stream.payload_first - stream.next_word_index());
          if (ahead < hunt) begin
            fail($sformatf("the codewords reached rx_bits before the decoder's release (%0d bits ahead)", ahead));
            return;
          end
          if (ahead % CODEWORD_BITS >= hunt && ahead % CODEWORD_BITS < hunt + step &&
              ahead / CODEWORD_BITS <= ahead % CODEWORD_BITS)
            break;
        end
        edc.cycles(1);
      end
      fec.rst_n = 1'b1;
      released = mon.cycle;
      $display("%s: decoder released at cycle %0d with the first codeword %0d bits into its stream, hunt %0d", name,
               released, 2 * (stream.payload_first - stream.next_word_index()), hunt);

      // codeword lock
      lock_cycle = -1;
      for (longint i = 0; i < longint'(hunt + step + 24) * CODEWORD_BITS / (2 * prm.p) + 400; i++) begin
        edc.cycles(1);
        if (fec.lock === 1'b1) begin
          lock_cycle = mon.cycle;
          break;
        end
      end
      if (lock_cycle < 0) begin
        fail("the decoder did not lock on the codewords");
        return;
      end
      fec_read(FEC_STATUS, data);
      $display("%s: decoder lock %0d cycles after release, STATUS 0x%08h (state %0d, OFFSET %0d), true offset %0d",
               name, lock_cycle - released, data, (data >> 2) & 3, (data >> 16) & 'h1FFF, stream.true_offset);
      if ((data & 1) == 0 || ((data >> 2) & 3) != tme_rsfec_tb_pkg::STATE_LOCKED) fail("STATUS does not show LOCKED");
      if (!stream.offset_consistent) fail("the codewords of the record sit at more than one stream offset");
      if (stream.true_offset < 0 || ((data >> 16) & 'h1FFF) != stream.true_offset)
        fail($sformatf("the decoder locked at offset %0d, the codewords sit at %0d", (data >> 16) & 'h1FFF,
                       stream.true_offset));

      // The input stops before the first word past the last whole codeword,
      // so the record's wrap never reaches the decoder.
      while (lane.first_symbol + 2 * prm.p <= stream.payload_last() + 1) edc.cycles(1);
      lane.drop = 1'b1;
      edc.cycles(2 * 5440 / (2 * prm.p) + 120);
      compare_counts();
    endtask

    // COUNTS
    task compare_counts();
      longint unsigned read_value[5 + HIST_BINS];
      longint unsigned expected[5 + HIST_BINS];
      string names[5] = '{"CODEWORDS", "CORRECTED_CW", "UNCORRECTABLE", "SYMBOLS", "BITS"};
      int delivered = 0;
      int first_index = -1;
      int last_index = -1;
      int worst = 0;
      int unsigned data;
      int unsigned slips;

      foreach (expected[i]) expected[i] = 0;
      foreach (stream.sent[i]) begin
        rsfec_segment segment = stream.sent[i];
        int errors;
        if (!segment.delivered) continue;
        errors = stream.symbol_errors(segment.tx, segment.rx);
        delivered++;
        if (first_index < 0) first_index = segment.index;
        if (last_index >= 0 && segment.index != last_index + 1)
          fail($sformatf("codeword %0d was delivered after codeword %0d", segment.index, last_index));
        last_index = segment.index;
        if (errors > worst) worst = errors;
        expected[0]++;
        if (errors > 15) begin
          expected[2]++;
          expected[5+16]++;
          continue;
        end
        if (errors > 0) expected[1]++;
        expected[3] += errors;
        expected[4] += stream.bit_errors(segment.tx, segment.rx);
        expected[5+errors]++;
      end

      fec_write(FEC_MON_CTRL, tme_rsfec_tb_pkg::MON_SNAPSHOT);
      for (int i = 0; i < 5; i++) fec_read_count(FEC_CODEWORDS + 8 * i, read_value[i]);
      for (int i = 0; i < HIST_BINS; i++) fec_read_count(FEC_HIST + 8 * i, read_value[5+i]);

      $display("%s: codewords %0d to %0d delivered (%0d), worst %0d symbol errors, rx_bits BER over the payload %.2e (%0d of %0d bits)",
               name, first_index, last_index, delivered, worst,
               stream.payload_bits > 0 ? real'(stream.payload_bit_errors) / real'(stream.payload_bits) : 0.0,
               stream.payload_bit_errors, stream.payload_bits);
      for (int i = 0; i < 5; i++) begin
        $display("%s: %s read %0d, testbench %0d", name, names[i], read_value[i], expected[i]);
        if (read_value[i] != expected[i]) fail($sformatf("%s reads %0d, the testbench counts %0d", names[i],
                                                         read_value[i], expected[i]));
      end
      for (int i = 0; i < HIST_BINS; i++) begin
        if (read_value[5+i] != 0 || expected[5+i] != 0)
          $display("%s: HIST[%0d] read %0d, testbench %0d", name, i, read_value[5+i], expected[5+i]);
        if (read_value[5+i] != expected[5+i])
          fail($sformatf("HIST[%0d] reads %0d, the testbench counts %0d", i, read_value[5+i], expected[5+i]));
      end

      fec_read(FEC_SLIPS, slips);
      fec_read(FEC_LOCK_LOST, data);
      $display("%s: LOCK_LOST %0d, SLIPS %0d, %0d uncorrectable codewords seen at out_first, %0d rx symbols unknown to the record",
               name, data, slips, fec_sb.uncorrectable_seen, stream.unknown_tx);
      if (data != 0) fail($sformatf("the decoder lost lock %0d times", data));
      if (fec_sb.uncorrectable_seen != 0) fail("a codeword left the decoder uncorrectable");
      if (expected[2] != 0) fail($sformatf("%0d delivered codewords had more than 15 symbol errors", expected[2]));
      if (stream.unknown_tx != 0) fail("some transmitted symbols of the codewords were never seen");
      if (delivered < plus_int("min_codewords", 20)) fail($sformatf("only %0d codewords were delivered", delivered));
      if (delivered != fec_sb.delivered)
        fail($sformatf("%0d out_first seen, %0d of them matched to a transmitted codeword", fec_sb.delivered,
                       delivered));
      if (stream.sent.size() == 0) fail("no whole codeword reached the decoder");
      else if (last_index != stream.sent[$].index)
        fail($sformatf("the last whole codeword %0d was not delivered (last %0d)", stream.sent[$].index, last_index));
      if (stream.interp_slips != 0) fail($sformatf("%0d interpolator slips after the alignment", stream.interp_slips));
    endtask

    task fec_closing();
      longint assembled, judged, delivered, slips, losses;
      tme_rsfec_model_events(fec_model, assembled, judged, delivered, slips, losses);
      $display("%s: decoder: %0d cycles compared with its model, %0d input words, %0d codewords delivered, %0d checked by re-encoding, latency %0d to %0d cycles, %0d transfers",
               name, fec_sb.compared_cycles, fec_sb.input_words, fec_sb.delivered, fec_sb.correctable_checked,
               fec_sb.latency_min, fec_sb.latency_max, fec_sb.transfers);
      $display("%s: decoder model: %0d assembled, %0d judged, %0d delivered, %0d slips, %0d losses", name, assembled,
               judged, delivered, slips, losses);
      if (fec_sb.compared_cycles == 0) fail("no decoder cycle was compared");
      if (delivered != fec_sb.delivered)
        fail($sformatf("the decoder model delivered %0d codewords, the design %0d", delivered, fec_sb.delivered));
      if (fec_sb.errors != 0) fail($sformatf("%0d decoder mismatches", fec_sb.errors));
    endtask
  endclass

endpackage
