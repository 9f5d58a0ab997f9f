// Unit testbench of the MLSE detector against a behavioural Viterbi and bank model.
module tb_tme_mlse;

  localparam int SIZE_COUNT = 4;
  localparam int ENGINE_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int PM_LIMIT = 4093;
  localparam int STATE_COUNT = 4;

  // Word width, block, acquisition, traceback, ADC width and cycles per size
  function automatic int size_p(input int index);
    case (index)
      0: return 8;
      1: return 100;
      2: return 16;
      default: return 8;
    endcase
  endfunction

  function automatic int size_block(input int index);
    case (index)
      0: return 4;
      1: return 50;
      default: return 8;
    endcase
  endfunction

  function automatic int size_acq(input int index);
    case (index)
      2: return 5;
      3: return 1;
      default: return 16;
    endcase
  endfunction

  function automatic int size_tb(input int index);
    case (index)
      2: return 20;
      3: return 1;
      default: return 16;
    endcase
  endfunction

  function automatic int size_adc_w(input int index);
    case (index)
      2: return 6;
      3: return 7;
      default: return 8;
    endcase
  endfunction

  function automatic int size_cycles(input int index);
    case (index)
      0: return 8000;
      1: return 2500;
      2: return 5000;
      default: return 4000;
    endcase
  endfunction

  logic clk = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   finished = 0;
  int   errors_shown = 0;
  int   watchdog = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog == WATCHDOG_CYCLES) begin
      $fatal(1, "tb_tme_mlse: watchdog after %0d cycles, %0d of %0d parts done", WATCHDOG_CYCLES,
             finished, SIZE_COUNT + 1);
    end
  end

  initial begin
    wait (finished == SIZE_COUNT + 1);
    $display("tb_tme_mlse: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_tme_mlse: %0d checks failed", failed);
    end
    $finish;
  end

  function automatic void report(input string text);
    failed++;
    if (errors_shown < 20) begin
      errors_shown++;
      $error("%s", text);
    end
  endfunction

  // BEHAVIOURAL TRELLIS
  function automatic int branch_metric(input int y, input int level, input int adc_w, input bit pam4);
    longint distance;
    longint square;
    distance = (y < level) ? longint'(level - y) : longint'(y - level);
    if (!pam4) distance = distance >>> 1;
    square = distance * distance;
    square = square >>> (2 * adc_w - 10);
    return (square > 1023) ? 1023 : int'(square);
  endfunction

  function automatic bit state_active(input bit pam4, input int state);
    return pam4 || state == 0 || state == 3;
  endfunction

  // One stage: normalization, then for every active state the lowest
  // candidate over the active states, the first one on a tie.
  function automatic void trellis_stage(
      input bit pam4, input int metric[STATE_COUNT], input int branch[STATE_COUNT*STATE_COUNT],
      output int next[STATE_COUNT], output int survivor[STATE_COUNT], output int largest_candidate);
    bit all_high;
    int start[STATE_COUNT];
    all_high = 1'b1;
    for (int i = 0; i < STATE_COUNT; i++) begin
      if (state_active(pam4, i) && metric[i] < 2048) all_high = 1'b0;
    end
    for (int i = 0; i < STATE_COUNT; i++) begin
      start[i] = (all_high && metric[i] >= 2048) ? metric[i] - 2048 : metric[i];
    end
    largest_candidate = 0;
    for (int j = 0; j < STATE_COUNT; j++) begin
      next[j] = -1;
      survivor[j] = 0;
      for (int i = 0; i < STATE_COUNT; i++) begin
        int candidate;
        if (!state_active(pam4, i)) continue;
        candidate = start[i] + branch[i*STATE_COUNT+j];
        if (state_active(pam4, j) && candidate > largest_candidate) largest_candidate = candidate;
        if (next[j] < 0 || candidate < next[j]) begin
          next[j] = candidate;
          survivor[j] = i;
        end
      end
    end
  endfunction

  // ONE ENGINE
  tme_mlse_pkg::metric_set_t                   engine_metric_in;
  tme_mlse_pkg::branch_set_t                   engine_branch;
  logic                                        engine_pam4;
  tme_mlse_pkg::metric_set_t                   engine_metric_out;
  tme_mlse_pkg::symbol_t     [STATE_COUNT-1:0] engine_survivor;

  tme_mlse_acs u_engine (
      .pam4      (engine_pam4),
      .metric_in (engine_metric_in),
      .branch    (engine_branch),
      .metric_out(engine_metric_out),
      .survivor  (engine_survivor)
  );

  // Path metrics are drawn from the reachable set: within 1023 of each other
  // and at most 3070 before normalization. Inactive NRZ states get any value.
  initial begin
    int metric[STATE_COUNT];
    int branch[STATE_COUNT*STATE_COUNT];
    int next[STATE_COUNT];
    int survivor[STATE_COUNT];
    int largest;
    int low;
    int spread;
    int vector_failures;
    vector_failures = 0;
    for (int vector = 0; vector < ENGINE_VECTORS; vector++) begin
      engine_pam4 = (vector % 3) != 0;
      case (vector % 5)
        0: low = 2048 + $urandom_range(1022);
        1: low = 3070 - $urandom_range(40);
        default: low = $urandom_range(3070);
      endcase
      spread = (vector % 7 == 0) ? $urandom_range(3) : $urandom_range(1023);
      for (int i = 0; i < STATE_COUNT; i++) begin
        int top;
        top = (low + spread > 3070) ? 3070 : low + spread;
        metric[i] = low + $urandom_range(top - low);
        if (!state_active(engine_pam4, i)) metric[i] = $urandom_range(4095);
        engine_metric_in[i] = 12'(metric[i]);
      end
      for (int e = 0; e < STATE_COUNT * STATE_COUNT; e++) begin
        case ($urandom_range(
            5
        ))
          0: branch[e] = 1023;
          1: branch[e] = 0;
          2: branch[e] = branch[(e+STATE_COUNT)%(STATE_COUNT*STATE_COUNT)];
          default: branch[e] = $urandom_range(1023);
        endcase
        engine_branch[e] = 10'(branch[e]);
      end
      #1;
      trellis_stage(engine_pam4, metric, branch, next, survivor, largest);
      for (int j = 0; j < STATE_COUNT; j++) begin
        if (!state_active(engine_pam4, j)) continue;
        if (engine_metric_out[j] !== 12'(next[j]) || engine_survivor[j] !== 2'(survivor[j]) ||
            largest > PM_LIMIT) begin
          vector_failures++;
          report($sformatf(
                 "engine vector %0d state %0d: metric %0d survivor %0d, expected %0d and %0d",
                 vector,
                 j,
                 engine_metric_out[j],
                 engine_survivor[j],
                 next[j],
                 survivor[j]
                 ));
        end
      end
    end
    if (vector_failures == 0) passed += ENGINE_VECTORS;
    finished++;
  end

  // DETECTOR AT SEVERAL SIZES
  for (genvar g = 0; g < SIZE_COUNT; g++) begin : g_size
    localparam int P = size_p(g);
    localparam int BLOCK = size_block(g);
    localparam int ACQ = size_acq(g);
    localparam int TB = size_tb(g);
    localparam int ADC_W = size_adc_w(g);
    localparam int CYCLES = size_cycles(g);
    localparam int Y_W = ADC_W + 4;
    localparam int X_W = Y_W + 1;
    localparam int NB = P / BLOCK;
    localparam int WIN = ACQ + BLOCK + TB;
    localparam int WL = 1 + (TB - 1) / P;
    localparam int OUT_LAG = WIN + 6;  // from arrival at the detector to the slicer
    localparam int COMMIT_LAG = 20;  // flag in flight until s_f + 9, at adc_data timing
    localparam int Y_MAX = (1 << (Y_W - 1)) - 1;
    localparam int Y_MIN = -(1 << (Y_W - 1));
    localparam int X_MAX = (1 << (X_W - 1)) - 1;
    localparam int X_MIN = -(1 << (X_W - 1));

    typedef int table_t[16];

    typedef struct {
      int            arrival;
      int            leave;    // cycle at the slicer, -1 until known
      tme_pkg::tag_t tag;
      table_t        entry;
      int            point;      // start point of its table
      bit            published;  // table from a publish, not a reload
      bit            pam4;
      bit            clear;
    } word_t;

    typedef struct {
      int                    cycle;
      tme_pkg::tag_t         tag;
      logic [2*P-1:0]        decision;
      logic [1:0]            previous;
      logic [P-1:0][X_W-1:0] slicer_in;
      logic [3:0][Y_W-1:0]   level;
      logic [2:0]            table_point;
      logic                  point_match;
    } expect_t;

    logic rst_n = 1'b0;
    tme_cfg_if cfg ();
    tme_word_if #(
        .LANES (P),
        .LANE_W(Y_W)
    ) word ();
    tme_table_if #(.Y_W(Y_W)) table_publish ();
    tme_decision_if #(
        .P  (P),
        .X_W(X_W)
    ) decision_word ();

    tme_mlse #(
        .P         (P),
        .ADC_W     (ADC_W),
        .MLSE_BLOCK(BLOCK),
        .MLSE_ACQ  (ACQ),
        .MLSE_TB   (TB)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .in           (word),
        .table_publish(table_publish),
        .out          (decision_word)
    );

    // Outputs seen through plain signals, so that functions can read them
    logic                      seen_valid;
    tme_pkg::tag_t             seen_tag;
    logic          [  2*P-1:0] seen_decision;
    logic          [      1:0] seen_previous;
    logic          [P*X_W-1:0] seen_slicer_in;
    logic          [4*Y_W-1:0] seen_level;
    logic          [      2:0] seen_table_point;
    logic                      seen_point_match;

    assign seen_valid = decision_word.valid;
    assign seen_tag = decision_word.tag;
    assign seen_decision = decision_word.decision;
    assign seen_previous = decision_word.previous;
    assign seen_slicer_in = decision_word.slicer_in;
    assign seen_level = decision_word.level;
    assign seen_table_point = decision_word.table_point;
    assign seen_point_match = decision_word.point_match;

    // MODEL STATE
    word_t words[$];  // every word since rst_n, by word number
    int word_bank[$];
    int symbols[$];  // FFE outputs since rst_n, by symbol number
    expect_t expected[$];
    table_t bank[3];
    int bank_point[3];
    bit bank_published[3];
    int current;
    int epoch;
    bit pam4;
    int block_bank;
    table_t block_entry;
    int block_point;
    bit block_published;
    int latest_point;  // point of the latest load in adaptation
    int last_decision;
    bit expect_end;
    int last_flag;  // word number of the last flagged word, -1 for none
    int emitted = 0;
    int resets = 0;
    int flags = 0;
    int reloads = 0;
    int publishes_taken = 0;
    int publishes_dropped = 0;
    int nrz_words = 0;
    int scrambles = 0;
    table_t init_entry;
    bit cfg_pam4;
    bit cfg_reload;
    bit cfg_mod_change;

    // Register defaults scale with the ADC width
    function automatic int scaled(input int value);
      return (value * (1 << ADC_W)) / 256;
    endfunction

    function automatic int clamp(input int value, input int low, input int high);
      return (value > high) ? high : (value < low) ? low : value;
    endfunction

    function automatic table_t default_table();
      table_t result;
      int level[4];
      level = '{scaled(-384), scaled(-128), scaled(128), scaled(384)};
      for (int e = 0; e < 16; e++) result[e] = level[e%4];
      return result;
    endfunction

    // Levels with a random post-cursor and offsets, or anything in range
    function automatic table_t random_table();
      table_t result;
      int level[4];
      int post;
      level = '{scaled(-384), scaled(-128), scaled(128), scaled(384)};
      post  = $urandom_range(60);
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          if ($urandom_range(19) == 0) begin
            result[4*i+j] = Y_MIN + int'($urandom_range(Y_MAX - Y_MIN));
          end else begin
            result[4*i+j] = clamp(
                level[j] + (level[i] * post) / 100 + (int'($urandom_range(
                    scaled(40)
                )) - scaled(
                    20
                )),
                Y_MIN,
                Y_MAX
            );
          end
        end
      end
      return result;
    endfunction

    // VITERBI OVER ONE WINDOW
    // A plain forward pass that stores every survivor, then a traceback.
    function automatic void decode_block(input int block, input table_t entry, input bit mode,
                                         output int decision[BLOCK]);
      int metric[STATE_COUNT];
      int next[STATE_COUNT];
      int survivor[WIN][STATE_COUNT];
      int stage_survivor[STATE_COUNT];
      int branch[STATE_COUNT*STATE_COUNT];
      int largest;
      int state;
      int best;
      int first;
      first  = block * BLOCK - ACQ;
      metric = '{0, 0, 0, 0};
      for (int s = 0; s < WIN; s++) begin
        int y;
        y = (first + s < 0) ? 0 : symbols[first+s];
        for (int e = 0; e < 16; e++) branch[e] = branch_metric(y, entry[e], ADC_W, mode);
        trellis_stage(mode, metric, branch, next, stage_survivor, largest);
        if (largest > PM_LIMIT) report($sformatf("P=%0d: model candidate %0d", P, largest));
        metric = next;
        survivor[s] = stage_survivor;
      end
      best = -1;
      for (int j = 0; j < STATE_COUNT; j++) begin
        if (state_active(mode, j) && (best < 0 || metric[j] < metric[best])) best = j;
      end
      state = best;
      for (int s = WIN - 1; s >= 0; s--) begin
        if (s >= ACQ && s < ACQ + BLOCK) decision[s-ACQ] = state;
        state = survivor[s][state];
      end
    endfunction

    // Word n leaves at `leave`: decisions of its blocks and its slicer inputs
    function automatic void expect_word(input int n, input int leave);
      expect_t result;
      int      decision  [BLOCK];
      int      symbol    [    P];
      int      preceding;
      table_t  entry;
      entry = words[n].entry;
      for (int r = 0; r < NB; r++) begin
        decode_block(n * NB + r, entry, words[n].pam4, decision);
        for (int k = 0; k < BLOCK; k++) symbol[r*BLOCK+k] = decision[k];
      end
      result.cycle = leave;
      result.tag = words[n].tag;
      preceding = words[n].clear ? 0 : last_decision;
      result.previous = 2'(preceding);
      for (int k = 0; k < P; k++) begin
        int x;
        result.decision[2*k+:2] = 2'(symbol[k]);
        x = symbols[n*P+k] - entry[4*preceding+symbol[k]] + entry[5*symbol[k]];
        result.slicer_in[k] = X_W'(clamp(x, X_MIN, X_MAX));
        preceding = symbol[k];
      end
      for (int l = 0; l < 4; l++) result.level[l] = Y_W'(entry[5*l]);
      result.table_point = 3'(words[n].point);
      result.point_match = words[n].published && (words[n].point == int'(words[n].tag.point));
      last_decision = symbol[P-1];
      expected.push_back(result);
    endfunction

    function automatic void model_reset();
      words.delete();
      symbols.delete();
      expected.delete();
      bank[0] = default_table();
      bank_point = '{0, 0, 0};
      bank_published = '{0, 0, 0};
      latest_point = 0;
      current = 0;
      epoch = 0;
      pam4 = 1'b1;
      block_bank = 0;
      last_decision = 0;
      expect_end = 1'b0;
      last_flag = -1;
    endfunction

    // A word holds its bank from its arrival to the cycle it leaves. Words
    // leave in order, so the search stops at the first word already gone.
    function automatic bit bank_free(input int k, input int cycle);
      if (k == current) return 1'b0;
      for (int n = words.size() - 1; n >= 0; n--) begin
        if (words[n].leave >= 0 && words[n].leave < cycle) break;
        if (word_bank[n] == k) return 1'b0;
      end
      return 1'b1;
    endfunction

    // OUTPUT CHECK
    function automatic void check_output(input int cycle);
      expect_t want;
      if (expected.size() != 0 && expected[0].cycle == cycle) begin
        want = expected.pop_front();
        if (seen_valid !== 1'b1) begin
          report($sformatf("P=%0d cycle %0d: word expected at the slicer, none came", P, cycle));
        end else if (seen_decision !== want.decision ||
                     seen_previous !== want.previous ||
                     seen_slicer_in !== want.slicer_in ||
                     seen_level !== want.level || seen_tag !== want.tag ||
                     seen_table_point !== want.table_point ||
                     seen_point_match !== want.point_match) begin
          report($sformatf(
                 "P=%0d cycle %0d: decisions %h previous %0d, expected %h previous %0d%s%s%s%s",
                 P,
                 cycle,
                 seen_decision,
                 seen_previous,
                 want.decision,
                 want.previous,
                 (seen_slicer_in !== want.slicer_in) ? ", slicer inputs differ" : "",
                 (seen_level !== want.level) ? ", levels differ" : "",
                 (seen_tag !== want.tag) ? ", tag differs" : "",
                 (seen_table_point !== want.table_point || seen_point_match !== want.point_match) ?
                     $sformatf(", table point %0d match %0d, expected %0d and %0d", seen_table_point,
                               seen_point_match, want.table_point, want.point_match) : ""
                 ));
        end else begin
          passed++;
          emitted++;
        end
      end else if (seen_valid !== 1'b0) begin
        report($sformatf("P=%0d cycle %0d: unexpected word at the slicer", P, cycle));
      end
    endfunction

    // STIMULUS AND MODEL, ONE CYCLE AT A TIME
    initial begin
      int     valid_percent;
      int     noise;
      int     previous_symbol;
      int     reset_left;
      table_t truth;
      cfg.active = tme_pkg::cfg_default(P, tme_pkg::MAX_NTAPS, ADC_W, 12, tme_pkg::MAX_POS_BUILT);
      cfg.freeze = 1'b0;
      cfg.dd_now = 1'b0;
      cfg.take = 1'b0;
      cfg.block_start = 1'b0;
      cfg.block_end = 1'b0;
      cfg.epoch = '0;
      word.valid = 1'b0;
      word.tag = '0;
      word.data = '0;
      table_publish.valid = 1'b0;
      table_publish.epoch = '0;
      table_publish.table_entry = '0;
      table_publish.point = '0;
      model_reset();
      word_bank.delete();
      valid_percent = 100;
      noise = scaled(20);
      previous_symbol = 0;
      reset_left = 3;
      truth = default_table();

      for (int cycle = 0; cycle < CYCLES + 400; cycle++) begin
        bit            valid;
        bit            flag;
        bit            reload;
        bit            take_publish;
        tme_pkg::tag_t tag;
        int            arriving_bank;
        table_t        arriving_entry;
        int            arriving_point;
        bit            arriving_published;
        int            publish_epoch;
        table_t        publish_entry;
        int            lowest;
        int            free_count;
        int            epoch_now;

        @(negedge clk);
        if (cycle >= 3) check_output(cycle);

        // Traffic phases: continuous, sparse, bursty and idle input
        if (cycle % 500 == 0) begin
          case ($urandom_range(
              4
          ))
            0: valid_percent = 100;
            1: valid_percent = 30;
            2: valid_percent = 70;
            3: valid_percent = 0;
            default: valid_percent = 90;
          endcase
          noise = $urandom_range(scaled(60));
        end

        // Reset in mid-traffic
        if (cycle > 50 && cycle < CYCLES && $urandom_range(999) == 0) begin
          reset_left = 1 + $urandom_range(3);
          resets++;
        end
        if (reset_left > 0) begin
          reset_left--;
          rst_n = 1'b0;
          word.valid = 1'b0;
          table_publish.valid = 1'b0;
          cfg.active =
              tme_pkg::cfg_default(P, tme_pkg::MAX_NTAPS, ADC_W, 12, tme_pkg::MAX_POS_BUILT);
          model_reset();
          word_bank.delete();
          truth = default_table();
          continue;
        end
        rst_n = 1'b1;

        // WORD
        valid = (cycle < CYCLES) && ($urandom_range(99) < valid_percent);
        if (cycle >= CYCLES && cycle < CYCLES + 40) valid = 1'b1;
        flag = 1'b0;
        tag  = '0;
        if (valid) begin
          tag.block_start = !expect_end;
          if (tag.block_start && cycle < CYCLES && $urandom_range(
                  39
              ) == 0 && (last_flag < 0 || (words[last_flag].leave >= 0 &&
                                           cycle > words[last_flag].leave + COMMIT_LAG))) begin
            flag = 1'b1;
            cfg_mod_change = $urandom_range(2) == 0;
            cfg_pam4 = cfg_mod_change ? !pam4 : pam4;
            cfg_reload = cfg_mod_change || ($urandom_range(1) == 0);
            init_entry = random_table();
            cfg.active.pam4 = cfg_pam4;
            cfg.active.mod_change = cfg_mod_change;
            cfg.active.reload_lvl = cfg_reload;
            for (int e = 0; e < 16; e++) cfg.active.table_init[e] = 16'(init_entry[e]);
            epoch = (epoch + 1) % 4;
            flags++;
          end
          tag.flag   = flag;
          tag.epoch  = 2'(epoch);
          tag.freeze = 1'($urandom_range(7) == 0);
          // The word's coefficients mostly carry the latest point, as after a load.
          tag.point  = ($urandom_range(3) == 0) ? 3'($urandom_range(7)) : 3'(latest_point);
          if (flag) pam4 = cfg_pam4;
          tag.block_end = pam4 || expect_end;
          expect_end = !pam4 && !expect_end;
          if (!pam4) nrz_words++;
        end

        // Only a flagged word may read the active configuration.
        if (!flag && $urandom_range(4) == 0) begin
          cfg.active.pam4 = 1'($urandom_range(1));
          cfg.active.mod_change = 1'($urandom_range(1));
          cfg.active.reload_lvl = 1'($urandom_range(1));
          for (int e = 0; e < 16; e++) cfg.active.table_init[e] = 16'($urandom());
          scrambles++;
        end

        // PUBLISH
        take_publish  = (cycle < CYCLES) && ($urandom_range(9) == 0);
        publish_entry = random_table();
        publish_epoch = ($urandom_range(7) == 0) ? (epoch + 3) % 4 : epoch;
        if ($urandom_range(19) == 0) latest_point = $urandom_range(7);
        if (flag) publish_epoch = (epoch + 3) % 4;

        // BANK RULES IN THIS CYCLE
        lowest = -1;
        free_count = 0;
        for (int k = 0; k < 3; k++) begin
          if (bank_free(k, cycle)) begin
            free_count++;
            if (lowest < 0) lowest = k;
          end
        end
        epoch_now = epoch;
        reload = flag && cfg_reload;
        arriving_bank = current;
        if (reload) begin
          if (lowest < 0) begin
            report($sformatf("P=%0d cycle %0d: no free bank for a reload", P, cycle));
          end else begin
            bank[lowest] = init_entry;
            bank_point[lowest] = bank_point[current];
            bank_published[lowest] = 1'b0;
            current = lowest;
            arriving_bank = lowest;
            reloads++;
          end
        end else if (valid && !tag.block_start) begin
          arriving_bank = block_bank;
        end
        if (valid) begin
          arriving_entry = tag.block_start ? bank[arriving_bank] : block_entry;
          arriving_point = tag.block_start ? bank_point[arriving_bank] : block_point;
          arriving_published = tag.block_start ? bank_published[arriving_bank] : block_published;
          if (tag.block_start) begin
            block_bank  = arriving_bank;
            block_entry = arriving_entry;
            block_point = arriving_point;
            block_published = arriving_published;
          end
        end
        if (take_publish) begin
          if (!reload && publish_epoch == epoch_now && free_count >= 2) begin
            bank[lowest] = publish_entry;
            bank_point[lowest] = latest_point;
            bank_published[lowest] = 1'b1;
            current = lowest;
            truth = publish_entry;
            publishes_taken++;
          end else begin
            publishes_dropped++;
          end
        end

        // DRIVE
        word.valid = valid;
        word.tag = tag;
        table_publish.valid = take_publish;
        table_publish.epoch = 2'(publish_epoch);
        table_publish.point = 3'(latest_point);
        for (int e = 0; e < 16; e++) table_publish.table_entry[e*Y_W+:Y_W] = Y_W'(publish_entry[e]);
        if (valid) begin
          word_t record;
          int    kind;
          kind = $urandom_range(19);
          for (int k = 0; k < P; k++) begin
            int symbol;
            int y;
            symbol = pam4 ? $urandom_range(3) : 3 * $urandom_range(1);
            if (kind == 0) begin
              y = Y_MIN + int'($urandom_range(Y_MAX - Y_MIN));
            end else if (kind == 1) begin
              y = ($urandom_range(1) != 0) ? Y_MAX : Y_MIN;
            end else begin
              y = truth[4*previous_symbol+symbol] + int'($urandom_range(2 * noise)) - noise;
            end
            y = clamp(y, Y_MIN, Y_MAX);
            previous_symbol = symbol;
            word.data[k*Y_W+:Y_W] = Y_W'(y);
            symbols.push_back(y);
          end
          record.arrival = cycle;
          record.leave = -1;
          record.tag = tag;
          record.entry = arriving_entry;
          record.point = arriving_point;
          record.published = arriving_published;
          record.pam4 = pam4;
          record.clear = flag && cfg_mod_change;
          words.push_back(record);
          word_bank.push_back(arriving_bank);
          if (flag) last_flag = words.size() - 1;
          if (words.size() > WL) begin
            int n;
            n = words.size() - 1 - WL;
            words[n].leave = cycle + OUT_LAG;
            expect_word(n, cycle + OUT_LAG);
          end
        end else begin
          word.data = 'x;
        end
        if (!take_publish) table_publish.table_entry = 'x;
      end

      if (expected.size() != 0) begin
        report($sformatf("P=%0d: %0d words never reached the slicer", P, expected.size()));
      end
      $display(
          "tb_tme_mlse P=%0d block %0d: %0d words out, %0d resets, %0d flags, %0d reloads, %0d publishes taken, %0d dropped, %0d NRZ words, %0d configuration scrambles",
          P, BLOCK, emitted, resets, flags, reloads, publishes_taken, publishes_dropped, nrz_words,
          scrambles);
      finished++;
    end
  end

endmodule
