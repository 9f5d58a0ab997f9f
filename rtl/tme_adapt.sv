// Adaptation of the FFE coefficients and of the DFE tap and inner levels or the MLSE table.
module tme_adapt #(
    parameter int P          = 100,
    parameter int NTAPS      = 31,
    parameter int ADC_W      = 8,
    parameter int COEF_W     = 12,
    parameter int SPS        = 1,
    parameter int MAX_POS    = 8,
    parameter int BUILD      = tme_pkg::BUILD_DFE,
    parameter int MLSE_BLOCK = tme_pkg::MLSE_BLOCK_DEFAULT,
    parameter int MLSE_ACQ   = tme_pkg::MLSE_ACQ_DEFAULT,
    parameter int MLSE_TB    = tme_pkg::MLSE_TB_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
          tme_cfg_if.sink     cfg,
          tme_word_if.sink    samples,
          tme_error_if.sink   err,
          tme_coef_if.source  coef,
          tme_level_if.source level,
          tme_table_if.source table_publish,

    output logic                   obs_valid,
    output logic [P*SPS*ADC_W-1:0] obs_samples,
    output logic [        2*P-1:0] obs_decisions,
    output logic                   obs_pam4
);

  localparam int NS = P * SPS;
  localparam int Y_W = ADC_W + 4;
  localparam int V_W = ADC_W + 4;  // filtered regressor
  localparam int AF = tme_pkg::AF;
  localparam int ACC_W = COEF_W + AF;
  localparam int DELTA_W = ACC_W + 2;
  localparam int POS_W = tme_pkg::POS_W;
  localparam int POS_SPAN = 1 << POS_W;
  localparam int EPOCH_W = tme_pkg::EPOCH_W;
  localparam int HIST = NTAPS - 1 + tme_pkg::decision_delay(NTAPS, SPS);
  localparam int BASE_W = $clog2(NS + HIST);
  localparam bit MLSE = (BUILD == tme_pkg::BUILD_MLSE);
  localparam int ENTRIES = tme_pkg::TABLE_ENTRIES;

  // REGRESSOR FIFO DEPTH
  // In the MLSE build word n is read at s_n + 1 = t_(n+WL) + WIN + 18, so up to
  // WIN + WL + 15 words are held and one more entry keeps the write off the read.
  localparam int MLSE_HELD = tme_pkg::mlse_window(
      MLSE_BLOCK, MLSE_ACQ, MLSE_TB
  ) + tme_pkg::mlse_wait_words(
      P, MLSE_TB
  ) + tme_pkg::MLSE_OUT_LAG + 2 - tme_pkg::AT_FFE_IN;
  localparam int FIFO_DEPTH = MLSE ? (1 << $clog2(
      MLSE_HELD
  )) : tme_pkg::AT_ADAPT_IN - tme_pkg::AT_FFE_IN + 1;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);

  localparam tme_pkg::cfg_t DEFAULTS = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);

  if (FIFO_DEPTH != (1 << FIFO_ADDR_W)) begin : g_bad_fifo_depth
    $error("the regressor FIFO depth must be a power of two");
  end

  // RESET STATE
  function automatic logic [NTAPS-1:0][COEF_W-1:0] reset_coef();
    logic [NTAPS-1:0][COEF_W-1:0] value;
    for (int j = 0; j < NTAPS; j++) begin
      value[j] = DEFAULTS.coef_init[j][COEF_W-1:0];
    end
    return value;
  endfunction

  localparam logic [NTAPS-1:0][COEF_W-1:0] RESET_COEF = reset_coef();
  localparam logic [tme_pkg::B_W-1:0] RESET_TAP = DEFAULTS.tap_init[tme_pkg::B_W-1:0];
  localparam logic [1:0][Y_W-1:0] RESET_INNER = {
    DEFAULTS.level[2][Y_W-1:0], DEFAULTS.level[1][Y_W-1:0]
  };

  function automatic logic [ENTRIES-1:0][Y_W-1:0] reset_table();
    logic [ENTRIES-1:0][Y_W-1:0] value;
    for (int e = 0; e < ENTRIES; e++) begin
      value[e] = DEFAULTS.table_init[e][Y_W-1:0];
    end
    return value;
  endfunction

  localparam logic [ENTRIES-1:0][Y_W-1:0] RESET_TABLE = reset_table();

  // SETTINGS PER STAGE
  typedef struct packed {
    logic [tme_pkg::FIELD_W-1:0] eth;
    tme_pkg::alg_e               alg;
    logic [4:0]                  step_ffe;
    logic [4:0]                  step_tap;
    logic [4:0]                  step_lvl;
    logic [4:0]                  leak;
    logic                        gear_en;
    logic [4:0]                  gear_start;
    logic [15:0]                 gear_words;
    logic [4:0]                  nact;
    logic                        pam4;
    logic                        adapt_ffe;
    logic                        adapt_tap;
    logic                        adapt_lvl;
    logic [Y_W-1:0]              level_low;   // L0
    logic [Y_W-1:0]              level_high;  // L3
  } setting_t;

  // verilator lint_off UNUSEDSIGNAL
  // The function reads only the fields that travel with the pipeline.
  function automatic setting_t take_setting(input tme_pkg::cfg_t active);
    setting_t setting;
    setting.eth        = active.eth;
    setting.alg        = active.alg;
    setting.step_ffe   = active.step_ffe;
    setting.step_tap   = active.step_tap;
    setting.step_lvl   = active.step_lvl;
    setting.leak       = active.leak;
    setting.gear_en    = active.gear_en;
    setting.gear_start = active.gear_start;
    setting.gear_words = active.gear_words;
    setting.nact       = active.nact;
    setting.pam4       = active.pam4;
    setting.adapt_ffe  = active.adapt_ffe;
    setting.adapt_tap  = active.adapt_tap;
    setting.adapt_lvl  = active.adapt_lvl;
    setting.level_low  = active.level[0][Y_W-1:0];
    setting.level_high = active.level[3][Y_W-1:0];
    return setting;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef struct packed {
    logic               flag;
    logic               freeze;
    logic [EPOCH_W-1:0] epoch;
    logic               reload_ffe;
    logic               reload_lvl;
    logic               load;        // start point of the search
    logic [2:0]         load_point;
    logic               gear_arm;    // commit changed GEAR or restarted training
  } control_t;

  // WORD PIPELINE
  // Index k holds the word that entered with its errors at cycle t_n + 18 and
  // is valid in cycle t_n + k.
  logic     valid_q    [19:26];
  control_t control_q  [19:26];
  control_t control_18;

  // A stage takes its settings from the active copy while the flagged word is
  // one stage ahead of it, so each word runs with its own epoch's settings.
  // The active copy holds still from t_n + 1 until the publish of a flagged
  // word n, because no commit is taken while its flag is in flight.
  // verilator lint_off UNUSEDSIGNAL
  // Each stage reads only its own fields, and synthesis removes the rest.
  setting_t setting    [19:25];
  // verilator lint_on UNUSEDSIGNAL

  logic     take_18;
  assign take_18 = err.valid && err.tag.flag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[19]   <= 1'b0;
      control_q[19] <= '0;
      setting[19]   <= take_setting(DEFAULTS);
    end else begin
      valid_q[19]   <= err.valid;
      control_q[19] <= control_18;
      if (take_18) begin
        setting[19] <= take_setting(cfg.active);
      end
    end
  end

  for (genvar k = 20; k <= 26; k++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[k]   <= 1'b0;
        control_q[k] <= '0;
      end else begin
        valid_q[k]   <= valid_q[k-1];
        control_q[k] <= control_q[k-1];
      end
    end

    if (k <= 25) begin : g_setting
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          setting[k] <= take_setting(DEFAULTS);
        end else if (valid_q[k-1] && control_q[k-1].flag) begin
          setting[k] <= take_setting(cfg.active);
        end
      end
    end
  end

  // POSITION SETTINGS
  logic [MAX_POS-1:0][POS_W-1:0] pos_held;
  logic [        3:0]            npos_held;
  logic [        4:0]            cursor_held;
  logic [MAX_POS-1:0][POS_W-1:0] pos_18;
  logic [        3:0]            npos_18;
  logic [        4:0]            cursor_18;

  assign pos_18 = take_18 ? cfg.active.pos[MAX_POS-1:0] : pos_held;
  assign npos_18 = take_18 ? cfg.active.npos : npos_held;
  assign cursor_18 = take_18 ? cfg.active.cursor : cursor_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_held <= DEFAULTS.pos[MAX_POS-1:0];
      npos_held <= DEFAULTS.npos;
      cursor_held <= DEFAULTS.cursor;
    end else if (take_18) begin
      pos_held <= pos_18;
      npos_held <= npos_18;
      cursor_held <= cursor_18;
    end
  end

  // WORD CONTROL
  // A cursor change reloads the FFE even if the reload bit is clear, and a
  // modulation change reloads the levels.
  always_comb begin
    control_18.flag = err.tag.flag;
    control_18.freeze = err.tag.freeze;
    control_18.epoch = err.tag.epoch;
    control_18.reload_ffe = take_18 && (cfg.active.reload_ffe || (cfg.active.cursor != cursor_held));
    control_18.reload_lvl = take_18 && (cfg.active.reload_lvl || cfg.active.mod_change);
    control_18.load = err.load;
    control_18.load_point = err.load_point;
    control_18.gear_arm = take_18 && (cfg.active.train_restart
        || (cfg.active.gear_en != setting[19].gear_en)
        || (cfg.active.gear_start != setting[19].gear_start)
        || (cfg.active.gear_words != setting[19].gear_words));
  end

  // POSITION SELECT
  // The LMS factor is the error of symbol m - 2, to match its regressor, so the
  // last two errors of the previous valid word stay below symbol 0.
  logic [         MAX_POS-1:0][   Y_W-1:0] error_19;
  logic [         MAX_POS-1:0][   Y_W-1:0] error_ffe_19;
  logic [                 1:0][   Y_W-1:0] error_before;
  logic [(POS_SPAN+2)*Y_W-1:0]             error_lagged;
  logic                                    lms_18;
  logic [         MAX_POS-1:0][       1:0] decision_19;
  logic [         MAX_POS-1:0][       1:0] previous_19;
  logic [         MAX_POS-1:0]             active_19;
  logic [         MAX_POS-1:0][BASE_W-1:0] base_19;
  logic [    POS_SPAN*Y_W-1:0]             error_ext;
  logic [      2*POS_SPAN+1:0]             decision_ext;  // previous decision below symbol 0

  // Lanes are padded to every position code, so a position at or above P reads
  // zero instead of an undefined value.
  assign error_ext = (POS_SPAN * Y_W)'(err.error);
  assign decision_ext = (2 * POS_SPAN + 2)'({err.decision, err.previous});
  // A flagged word pairs no error of the previous configuration.
  assign error_lagged = ((POS_SPAN + 2) * Y_W)'({err.error, err.tag.flag ? '0 : error_before});
  assign lms_18 = (take_18 ? cfg.active.alg : setting[19].alg) == tme_pkg::ALG_LMS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_before <= '0;
    end else if (err.valid) begin
      error_before <= err.error[(P-2)*Y_W+:2*Y_W];
    end
  end

  for (genvar i = 0; i < MAX_POS; i++) begin : g_position
    always_ff @(posedge clk) begin
      error_19[i] <= error_ext[int'(pos_18[i])*Y_W+:Y_W];
      error_ffe_19[i] <= lms_18 ? error_lagged[int'(pos_18[i])*Y_W+:Y_W]
                                : error_ext[int'(pos_18[i])*Y_W+:Y_W];
      decision_19[i] <= decision_ext[int'(pos_18[i])*2+2+:2];
      previous_19[i] <= decision_ext[int'(pos_18[i])*2+:2];
      active_19[i] <= 4'(i) < npos_18;
      base_19[i] <= BASE_W'(SPS * int'(pos_18[i]) + int'(cursor_18));
    end
  end

  // PRECONDITIONER
  logic              filtered_valid_7;
  logic [NS*V_W-1:0] filtered_7;

  tme_adapt_precond #(
      .P    (P),
      .ADC_W(ADC_W),
      .SPS  (SPS)
  ) u_precond (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_3   (samples.valid),
      .restart_3 (samples.tag.freeze || samples.tag.flag),
      .word_3    (samples.data),
      .valid_7   (filtered_valid_7),
      .filtered_7(filtered_7)
  );

  // REGRESSOR FIFO
  // Words are written in order at t_n + 3 and read in order when their errors
  // arrive, at t_n + 18 in the DFE build (16 words held) and at s_n + 1 in the
  // MLSE build. The depth keeps a write off the entry being read. The filtered
  // words are written four cycles later and read with the raw ones.
  logic [FIFO_ADDR_W-1:0] write_pointer;
  logic [FIFO_ADDR_W-1:0] filtered_pointer;
  logic [FIFO_ADDR_W-1:0] read_pointer;
  logic [   NS*ADC_W-1:0] word_19;
  logic [     NS*V_W-1:0] filtered_19;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer    <= '0;
      filtered_pointer <= '0;
      read_pointer     <= '0;
    end else begin
      if (samples.valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (filtered_valid_7) begin
        filtered_pointer <= filtered_pointer + 1'b1;
      end
      if (err.valid) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  tme_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(NS * V_W)
  ) u_filtered_fifo (
      .clk    (clk),
      .wr_en  (filtered_valid_7),
      .wr_addr(filtered_pointer),
      .wr_data(filtered_7),
      .rd_en  (err.valid),
      .rd_addr(read_pointer),
      .rd_data(filtered_19)
  );

  tme_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(NS * ADC_W)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (samples.valid),
      .wr_addr(write_pointer),
      .wr_data(samples.data),
      .rd_en  (err.valid),
      .rd_addr(read_pointer),
      .rd_data(word_19)
  );

  // OBSERVATION
  // The decisions wait one register for the stored word, which the FIFO returns
  // at t_n + 19.
  logic [2*P-1:0] obs_decision_q;

  always_ff @(posedge clk) begin
    if (err.valid) begin
      obs_decision_q <= err.decision;
    end
  end

  assign obs_valid = valid_q[19];
  assign obs_samples = word_19;
  assign obs_decisions = obs_decision_q;
  assign obs_pam4 = setting[19].pam4;

  // REGRESSORS
  logic [MAX_POS-1:0][NTAPS-1:0][V_W-1:0] regressor_21;

  tme_adapt_regressor #(
      .P      (P),
      .NTAPS  (NTAPS),
      .ADC_W  (ADC_W),
      .SPS    (SPS),
      .MAX_POS(MAX_POS)
  ) u_regressor (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_19    (valid_q[19]),
      .word_19     (word_19),
      .filtered_19 (filtered_19),
      .base_19     (base_19),
      .valid_20    (valid_q[20]),
      .sign_only_20(setting[20].alg == tme_pkg::ALG_SIGN_SIGN),
      .filter_20   (setting[20].alg == tme_pkg::ALG_LMS),
      .regressor_21(regressor_21)
  );

  // ERROR FACTORS
  logic [MAX_POS-1:0][Y_W-1:0] factor_21;

  tme_adapt_error #(
      .ADC_W  (ADC_W),
      .MAX_POS(MAX_POS)
  ) u_error (
      .clk         (clk),
      .error_19    (error_ffe_19),
      .active_19   (active_19),
      .threshold_19(setting[19].eth),
      .alg_20      (setting[20].alg),
      .factor_21   (factor_21)
  );

  // STEP SCHEDULE
  logic [4:0] step_level_21;
  logic [4:0] step_ffe_24;
  // The MLSE build has no DFE tap
  /* verilator lint_off UNUSEDSIGNAL */
  logic [4:0] step_tap_24;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [tme_pkg::GEAR_STATUS_W-1:0] gear_status;

  tme_adapt_gear u_gear (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_19     (valid_q[19]),
      .arm_19       ((control_q[19].flag && control_q[19].gear_arm) || control_q[19].load),
      .freeze_19    (control_q[19].freeze),
      .enable_19    (setting[19].gear_en),
      .start_19     (setting[19].gear_start),
      .words_19     (setting[19].gear_words),
      .step_level_20(setting[20].step_lvl),
      .step_ffe_23  (setting[23].step_ffe),
      .step_tap_23  (setting[23].step_tap),
      .step_level_21(step_level_21),
      .step_ffe_24  (step_ffe_24),
      .step_tap_24  (step_tap_24),
      .status       (gear_status)
  );

  // FFE GRADIENT
  logic [NTAPS-1:0][DELTA_W-1:0] delta_25;

  tme_adapt_gradient #(
      .NTAPS  (NTAPS),
      .ADC_W  (ADC_W),
      .COEF_W (COEF_W),
      .MAX_POS(MAX_POS)
  ) u_gradient (
      .clk         (clk),
      .factor_21   (factor_21),
      .regressor_21(regressor_21),
      .alg_24      (setting[24].alg),
      .step_24     (step_ffe_24),
      .delta_25    (delta_25)
  );

  // START POINT
  // A load replaces the accumulators after any reload of the same word, and the word
  // itself arrives frozen.
  logic                                load_25;
  logic [       NTAPS-1:0][COEF_W-1:0] search_coef;
  // The MLSE build has no DFE tap, and there the tap field sets the table's post-cursor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [tme_pkg::B_W-1:0]             search_tap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [             2:0]             search_point;

  assign load_25 = valid_q[25] && control_q[25].load;

  tme_adapt_search #(
      .NTAPS  (NTAPS),
      .COEF_W (COEF_W),
      .ADC_W  (ADC_W),
      .P      (P),
      .MAX_POS(MAX_POS)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_24      (valid_q[24] && control_q[24].flag),
      .active_coef  (cfg.active.search_coef),
      .active_tap   (cfg.active.search_tap),
      .active_cursor(cfg.active.cursor),
      .load_25      (load_25),
      .load_point_25(control_q[25].load_point),
      .coef         (search_coef),
      .tap          (search_tap),
      .point        (search_point)
  );

  // FFE ACCUMULATORS
  logic [NTAPS-1:0][ ACC_W-1:0] accumulator;
  logic [NTAPS-1:0][COEF_W-1:0] coef_init;
  logic                         update_ffe_25;
  logic                         reload_ffe_25;

  always_comb begin
    for (int j = 0; j < NTAPS; j++) begin
      coef_init[j] = load_25 ? search_coef[j] : cfg.active.coef_init[j][COEF_W-1:0];
    end
  end

  assign update_ffe_25 = valid_q[25] && !control_q[25].freeze && setting[25].adapt_ffe;
  assign reload_ffe_25 = valid_q[25] && (control_q[25].reload_ffe || control_q[25].load);

  tme_adapt_ffe_acc #(
      .NTAPS     (NTAPS),
      .COEF_W    (COEF_W),
      .RESET_COEF(RESET_COEF)
  ) u_ffe_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .update_25  (update_ffe_25),
      .reload_25  (reload_ffe_25),
      .init       (coef_init),
      .nact_25    (setting[25].nact),
      .leak_25    (setting[25].leak),
      .delta_25   (delta_25),
      .accumulator(accumulator)
  );

  // TAP AND LEVELS OR TABLE
  logic [3:0][Y_W-1:0] level_25;  // L0 to L3 after the word at stage 25
  logic [tme_pkg::B_W-1:0] tap;

  if (!MLSE) begin : g_level
    logic [1:0][Y_W-1:0] inner_25;
    logic [1:0][Y_W-1:0] inner_init;
    logic                update_level_23;
    logic                reload_level_23;
    logic                update_tap_25;
    logic                reload_tap_25;

    assign inner_init = {cfg.active.level[2][Y_W-1:0], cfg.active.level[1][Y_W-1:0]};
    assign update_level_23 = valid_q[23] && !control_q[23].freeze && setting[23].adapt_lvl
        && setting[23].pam4;
    assign reload_level_23 = valid_q[23] && control_q[23].reload_lvl;
    assign update_tap_25 = valid_q[25] && !control_q[25].freeze && setting[25].adapt_tap;
    assign reload_tap_25 = valid_q[25] && (control_q[25].reload_lvl || control_q[25].load);

    tme_adapt_level #(
        .ADC_W      (ADC_W),
        .MAX_POS    (MAX_POS),
        .RESET_TAP  (RESET_TAP),
        .RESET_INNER(RESET_INNER)
    ) u_level (
        .clk            (clk),
        .rst_n          (rst_n),
        .error_19       (error_19),
        .decision_19    (decision_19),
        .previous_19    (previous_19),
        .active_19      (active_19),
        .outer_low_21   (setting[21].level_low),
        .outer_high_21  (setting[21].level_high),
        .step_level_21  (step_level_21),
        .update_level_23(update_level_23),
        .reload_23      (reload_level_23),
        .init_inner     (inner_init),
        .step_tap_24    (step_tap_24),
        .update_tap_25  (update_tap_25),
        .reload_25      (reload_tap_25),
        .init_tap       (load_25 ? search_tap : cfg.active.tap_init[tme_pkg::B_W-1:0]),
        .inner_25       (inner_25),
        .tap            (tap)
    );

    assign level_25 = {setting[25].level_high, inner_25[1], inner_25[0], setting[25].level_low};

    // The table publish is idle in the DFE build.
    assign table_publish.valid = 1'b0;
    assign table_publish.table_entry = '0;
  end else begin : g_table
    logic [ENTRIES-1:0][Y_W-1:0] table_25;
    logic [ENTRIES-1:0][Y_W-1:0] publish_table;
    logic [ENTRIES-1:0][Y_W-1:0] table_init;
    logic [ENTRIES-1:0][Y_W-1:0] search_table;
    logic update_table_23;
    logic reload_table_23;
    logic load_23;

    // A start point loads its own table, like its FFE taps.
    tme_adapt_search_table #(
        .ADC_W  (ADC_W),
        .P      (P),
        .NTAPS  (NTAPS),
        .COEF_W (COEF_W),
        .MAX_POS(MAX_POS)
    ) u_search_table (
        .clk         (clk),
        .rst_n       (rst_n),
        .take_18     (take_18),
        .active_table(cfg.active.table_init),
        .active_tap  (cfg.active.search_tap),
        .point_19    (control_q[19].load_point),
        .table_23    (search_table)
    );

    assign load_23 = valid_q[23] && control_q[23].load;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        table_init[e] = load_23 ? search_table[e] : cfg.active.table_init[e][Y_W-1:0];
      end
    end

    assign update_table_23 = valid_q[23] && !control_q[23].freeze && setting[23].adapt_lvl;
    assign reload_table_23 = valid_q[23] && (control_q[23].reload_lvl || control_q[23].load);

    tme_adapt_table #(
        .ADC_W      (ADC_W),
        .MAX_POS    (MAX_POS),
        .RESET_TABLE(RESET_TABLE)
    ) u_table (
        .clk        (clk),
        .rst_n      (rst_n),
        .error_19   (error_19),
        .decision_19(decision_19),
        .previous_19(previous_19),
        .active_19  (active_19),
        .step_21    (step_level_21),
        .update_23  (update_table_23),
        .reload_23  (reload_table_23),
        .init_table (table_init),
        .table_25   (table_25)
    );

    // There is no DFE tap, and the level publish carries the table diagonal.
    for (genvar l = 0; l < 4; l++) begin : g_diagonal
      assign level_25[l] = table_25[5*l];
    end
    assign tap = '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        publish_table <= RESET_TABLE;
      end else if (valid_q[25]) begin
        publish_table <= table_25;
      end
    end

    assign table_publish.valid = valid_q[26];
    assign table_publish.table_entry = publish_table;
  end

  // PUBLISH
  logic [EPOCH_W-1:0] publish_epoch;
  logic [  4*Y_W-1:0] publish_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_epoch <= '0;
      publish_level <= {
        DEFAULTS.level[3][Y_W-1:0],
        DEFAULTS.level[2][Y_W-1:0],
        DEFAULTS.level[1][Y_W-1:0],
        DEFAULTS.level[0][Y_W-1:0]
      };
    end else if (valid_q[25]) begin
      publish_epoch <= control_q[25].epoch;
      publish_level <= level_25;
    end
  end

  assign coef.valid = valid_q[26];
  assign coef.epoch = publish_epoch;
  assign coef.point = search_point;
  assign coef.gear  = gear_status;
  for (genvar j = 0; j < NTAPS; j++) begin : g_coef
    assign coef.coef[j*COEF_W+:COEF_W] = accumulator[j][AF+:COEF_W];
  end

  assign level.valid = valid_q[26];
  assign level.epoch = publish_epoch;
  assign level.tap = tap;
  assign level.level = publish_level;
  assign level.point = search_point;

  assign table_publish.epoch = publish_epoch;
  assign table_publish.point = search_point;

endmodule
