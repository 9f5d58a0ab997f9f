// Slicer error, Gray demapping, NRZ block packing, threshold control and PRBS training.
module tme_slicer #(
    parameter int P     = 8,
    parameter int ADC_W = 8,
    parameter int BUILD = tme_pkg::BUILD_DFE
) (
    input  logic                          clk,
    input  logic                          rst_n,
           tme_cfg_if.sink                cfg,
           tme_decision_if.sink           in,
           tme_level_if.sink              level,
           tme_error_if.source            err,
           tme_thr_if.source              thr,
           tme_train_if.source            train,
           tme_mon_if.source              mon,
           tme_hist_if.slicer             hist,
    output logic                [2*P-1:0] rx_bits,
    output logic                          rx_valid
);

  import tme_pkg::*;

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam cfg_t DEFAULTS = cfg_default(P, MAX_NTAPS, ADC_W, 12, MAX_POS_BUILT);

  // A level publish at cycle c serves block starts at c + 15 and later, so it waits 14
  // cycles before it may enter the pending set.
  localparam int LEVEL_DELAY = AT_SLICER_IN - (AT_PUBLISH - PUBLISH_LAG) - 1;

  localparam logic signed [X_W+1:0] ERROR_MAX = (X_W + 2)'((1 << (Y_W - 1)) - 1);
  localparam logic signed [X_W+1:0] ERROR_MIN = -(X_W + 2)'(1 << (Y_W - 1));

  // WORD CONTROL
  logic                restart;
  logic                reload;
  logic                swap;
  logic                arrival;
  logic                pending_valid_q;
  logic [3:0][Y_W-1:0] pending_level_q;
  logic [3:0][Y_W-1:0] level_q;
  logic [3:0][Y_W-1:0] level_now;

  assign restart = in.valid && in.tag.flag;
  assign reload = restart && (cfg.active.reload_lvl || cfg.active.mod_change);
  assign swap = in.valid && in.tag.block_start && !in.tag.flag && pending_valid_q;

  // The bin centres and mirrors select on the tag alone, to keep the decision word's
  // valid off the path into the bins. A word without its valid is never counted.
  logic bin_reload;
  logic bin_swap;

  assign bin_reload = in.tag.flag && (cfg.active.reload_lvl || cfg.active.mod_change);
  assign bin_swap   = in.tag.block_start && !in.tag.flag && pending_valid_q;

  // SETTINGS OF THE CURRENT EPOCH
  logic               pam4_q;
  logic               atc_en_q;
  logic [        4:0] atc_win_q;
  logic [        2:0] atc_bin_q;
  logic [        7:0] atc_step_q;
  logic               atc_no_label_q;
  logic               atc_label_only_q;
  logic [       15:0] atc_margin_q;
  logic [EPOCH_W-1:0] epoch_q;

  logic               pam4;
  logic               atc_en;
  logic [        4:0] atc_win;
  logic [        2:0] atc_bin;
  logic               atc_no_label;
  logic               atc_label_only;

  assign pam4 = restart ? cfg.active.pam4 : pam4_q;
  assign atc_en = restart ? cfg.active.atc_en : atc_en_q;
  assign atc_win = restart ? cfg.active.atc_win : atc_win_q;
  assign atc_bin = restart ? cfg.active.atc_bin : atc_bin_q;
  assign atc_no_label = restart ? cfg.active.atc_no_label : atc_no_label_q;
  assign atc_label_only = restart ? cfg.active.atc_label_only : atc_label_only_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pam4_q           <= DEFAULTS.pam4;
      atc_en_q         <= DEFAULTS.atc_en;
      atc_win_q        <= DEFAULTS.atc_win;
      atc_bin_q        <= DEFAULTS.atc_bin;
      atc_step_q       <= DEFAULTS.atc_step;
      atc_no_label_q   <= DEFAULTS.atc_no_label;
      atc_label_only_q <= DEFAULTS.atc_label_only;
      atc_margin_q     <= DEFAULTS.atc_margin;
      epoch_q          <= '0;
    end else if (restart) begin
      pam4_q           <= cfg.active.pam4;
      atc_en_q         <= cfg.active.atc_en;
      atc_win_q        <= cfg.active.atc_win;
      atc_bin_q        <= cfg.active.atc_bin;
      atc_step_q       <= cfg.active.atc_step;
      atc_no_label_q   <= cfg.active.atc_no_label;
      atc_label_only_q <= cfg.active.atc_label_only;
      atc_margin_q     <= cfg.active.atc_margin;
      epoch_q          <= in.tag.epoch;
    end
  end

  // LEVEL PUBLISH DELAY
  logic [LEVEL_DELAY-1:0]              delayed_valid_q;
  logic [LEVEL_DELAY-1:0][EPOCH_W-1:0] delayed_epoch_q;
  logic [LEVEL_DELAY-1:0][  4*Y_W-1:0] delayed_level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delayed_valid_q <= '0;
    end else begin
      delayed_valid_q <= {delayed_valid_q[LEVEL_DELAY-2:0], level.valid};
    end
  end

  always_ff @(posedge clk) begin
    delayed_epoch_q <= {delayed_epoch_q[LEVEL_DELAY-2:0], level.epoch};
    delayed_level_q <= {delayed_level_q[LEVEL_DELAY-2:0], level.level};
  end

  // A publish of an older epoch is dropped, and so is one that meets the flagged word.
  assign arrival = delayed_valid_q[LEVEL_DELAY-1] &&
      (delayed_epoch_q[LEVEL_DELAY-1] == epoch_q) && !restart;

  // PENDING AND CURRENT LEVELS
  for (genvar i = 0; i < 4; i++) begin : g_level
    always_comb begin
      if (reload) begin
        level_now[i] = cfg.active.level[i][Y_W-1:0];
      end else if (swap) begin
        level_now[i] = pending_level_q[i];
      end else begin
        level_now[i] = level_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        level_q[i] <= DEFAULTS.level[i][Y_W-1:0];
      end
    end else begin
      level_q <= level_now;
      if (arrival) begin
        pending_valid_q <= 1'b1;
      end else if (restart || swap) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrival) begin
      pending_level_q <= delayed_level_q[LEVEL_DELAY-1];
    end
  end

  // LEVEL TARGETS
  // The MLSE build takes the table diagonal that came with the word, so the
  // level publish path above is left unloaded there.
  logic [3:0][Y_W-1:0] level_target;

  if (BUILD == BUILD_MLSE) begin : g_word_level
    // verilator lint_off UNUSEDSIGNAL
    logic [4*X_W-1:0] unused_feedback;  // zero, the MLSE build has no DFE tap
    // verilator lint_on UNUSEDSIGNAL

    assign unused_feedback = in.feedback;
    assign level_target = in.level;
  end else begin : g_published_level
    // verilator lint_off UNUSEDSIGNAL
    logic [4*Y_W-1:0] unused_word_level;  // equal to level_now, kept for the MLSE build
    // verilator lint_on UNUSEDSIGNAL

    assign unused_word_level = in.level;
    assign level_target = level_now;
  end

  // THRESHOLD-CONTROL LABELS
  // In the MLSE build every symbol is labelled with its decision.
  logic [2*P-1:0] atc_label;
  logic           atc_label_valid;

  if (BUILD == BUILD_MLSE) begin : g_mlse_label
    assign atc_label = in.decision;
    assign atc_label_valid = 1'b1;
  end else begin : g_no_label
    assign atc_label = '0;
    assign atc_label_valid = 1'b0;
  end

  // TRAINING
  logic [2*P-1:0]      gray_bits;
  logic [  P-1:0]      nrz_bits;
  logic                train_restart;
  logic                lock_allowed;
  logic [2*P-1:0]      decided_bits;
  logic                train_word;
  logic                hold_word;
  logic                locked_after;
  logic [  P-1:0][1:0] reference_symbols;
  logic                reference_valid;
  logic [    1:0]      reference_previous;
  logic [2*P-1:0]      decision_used;
  logic [    1:0]      previous_used;
  tag_t                tag_used;

  assign train_restart = restart && cfg.active.train_restart;
  assign decided_bits  = pam4 ? gray_bits : {{P{1'b0}}, nrz_bits};

  // The search status reaches the interface through training, its only driver there.
  logic [2:0] search_point;
  logic [2:0] search_last;
  logic [7:0] search_tried;
  logic       search_word;

  tme_slicer_train #(
      .P(P)
  ) u_train (
      .clk               (clk),
      .rst_n             (rst_n),
      .word_valid        (in.valid),
      .restart           (train_restart),
      .pam4              (pam4),
      .decided           (decided_bits),
      .dd_now            (cfg.dd_now),
      .new_train_en      (cfg.active.train_en),
      .new_hold          (cfg.active.train_hold),
      .new_lock_run      (cfg.active.lock_run),
      .new_train_words   (cfg.active.train_words),
      .new_poly          (cfg.active.prbs_poly),
      .new_relock_win    (cfg.active.relock_win),
      .new_relock_limit  (cfg.active.relock_limit),
      .train_word        (train_word),
      .hold_word         (hold_word),
      .reference_symbols (reference_symbols),
      .reference_previous(reference_previous),
      .count_load        (mon.count_load[1:0]),
      .count_value       (mon.count_value),
      .locked_after      (locked_after),
      .lock_allowed      (lock_allowed),
      .reference_valid   (reference_valid),
      .search_point      (search_point),
      .search_last       (search_last),
      .search_tried      (search_tried),
      .search_word       (search_word),
      .train             (train)
  );

  // START-POINT SEARCH
  logic       search_en;
  logic       load;
  logic [2:0] load_point;

  tme_slicer_start #(
      .LEVEL_DELAY(LEVEL_DELAY),
      .WORD_POINT (BUILD == BUILD_MLSE)
  ) u_search (
      .clk               (clk),
      .rst_n             (rst_n),
      .word_valid        (in.valid),
      .flag              (restart),
      .restart           (train_restart),
      .new_en            (cfg.active.search_en),
      .new_points        (cfg.active.search_points),
      .new_hold          (cfg.active.search_hold),
      .hold_word         (hold_word),
      .locked_after      (locked_after),
      .lock_event        (train.lock_event),
      .loss_event        (train.loss_event),
      .publish_point     (level.point),
      .word_point        (in.table_point),
      .word_match        (in.point_match),
      .arrival           (arrival),
      .swap              (swap),
      .search_en         (search_en),
      .load              (load),
      .load_point        (load_point),
      .lock_allowed      (lock_allowed),
      .status_point      (search_point),
      .status_last       (search_last),
      .status_tried      (search_tried),
      .status_search_word(search_word)
  );

  // A trained word is judged against the reference symbols, and a held word is frozen.
  always_comb begin
    decision_used = train_word ? reference_symbols : in.decision;
    previous_used = train_word ? reference_previous : in.previous;
    tag_used = in.tag;
    tag_used.freeze = in.tag.freeze || hold_word || load;
  end

  // ERRORS AND BITS PER SYMBOL
  logic [P*Y_W-1:0] error_now;

  for (genvar k = 0; k < P; k++) begin : g_symbol
    logic        [    1:0] decision;
    logic signed [X_W-1:0] sample;
    logic signed [Y_W-1:0] target;
    logic signed [  X_W:0] difference;
    logic signed [X_W+1:0] corrected;

    assign decision = in.decision[2*k+:2];
    assign sample = in.slicer_in[k*X_W+:X_W];
    assign target = level_target[decision_used[2*k+:2]];
    assign difference = (X_W + 1)'(target) - (X_W + 1)'(sample);

    // A trained DFE word takes its error with the reference symbol before it in the
    // feedback, so that a decision error does not reach the next symbol's error.
    if (BUILD == BUILD_DFE) begin : g_reference_feedback
      logic        [    1:0] decided_before;
      logic        [    1:0] sent_before;
      logic signed [X_W-1:0] decided_feedback;
      logic signed [X_W-1:0] sent_feedback;

      if (k == 0) begin : g_word_start
        assign decided_before = in.previous;
        assign sent_before = reference_previous;
      end else begin : g_in_word
        assign decided_before = in.decision[2*k-2+:2];
        assign sent_before = reference_symbols[k-1];
      end

      assign decided_feedback = in.feedback[decided_before*X_W+:X_W];
      assign sent_feedback = in.feedback[sent_before*X_W+:X_W];
      assign corrected = train_word ?
          (X_W + 2)'(difference) - (X_W + 2)'(decided_feedback) + (X_W + 2)'(sent_feedback) :
          (X_W + 2)'(difference);
    end else begin : g_decided_feedback
      assign corrected = (X_W + 2)'(difference);
    end

    always_comb begin
      if (corrected > ERROR_MAX) begin
        error_now[k*Y_W+:Y_W] = ERROR_MAX[Y_W-1:0];
      end else if (corrected < ERROR_MIN) begin
        error_now[k*Y_W+:Y_W] = ERROR_MIN[Y_W-1:0];
      end else begin
        error_now[k*Y_W+:Y_W] = corrected[Y_W-1:0];
      end
    end

    assign gray_bits[2*k] = decision[1];
    assign gray_bits[2*k+1] = decision[1] ^ decision[0];
    assign nrz_bits[k] = (decision == 2'd3);
  end

  // ERROR OUTPUT
  logic             err_valid_q;
  tag_t             err_tag_q;
  logic [  2*P-1:0] err_decision_q;
  logic [      1:0] err_previous_q;
  logic [P*Y_W-1:0] err_error_q;
  logic             err_load_q;
  logic [      2:0] err_load_point_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    err_tag_q      <= tag_used;
    err_decision_q <= decision_used;
    err_previous_q <= previous_used;
    err_error_q    <= error_now;
  end

  always_ff @(posedge clk) begin
    err_load_q       <= load;
    err_load_point_q <= load_point;
  end

  assign err.valid = err_valid_q;
  assign err.tag = err_tag_q;
  assign err.decision = err_decision_q;
  assign err.previous = err_previous_q;
  assign err.error = err_error_q;
  assign err.load = err_load_q;
  assign err.load_point = err_load_point_q;

  // GRAY STAGE
  logic           bits_valid_q;
  logic           bits_start_q;
  logic           bits_end_q;
  logic [2*P-1:0] bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_valid_q <= 1'b0;
    end else begin
      bits_valid_q <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    bits_start_q <= in.tag.block_start;
    bits_end_q   <= in.tag.block_end;
    bits_q       <= pam4 ? gray_bits : {{P{1'b0}}, nrz_bits};
  end

  // NRZ PACKING
  logic           packed_valid_q;
  logic [2*P-1:0] packed_q;
  logic [  P-1:0] first_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_valid_q <= 1'b0;
    end else begin
      packed_valid_q <= bits_valid_q && bits_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bits_valid_q && bits_start_q && !bits_end_q) begin
      first_half_q <= bits_q[P-1:0];
    end
    packed_q <= bits_start_q ? bits_q : {bits_q[P-1:0], first_half_q};
  end

  // OUTPUT REGISTER
  logic           rx_valid_q;
  logic [2*P-1:0] rx_bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= packed_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rx_bits_q <= packed_q;
  end

  // The valid is masked with rst_n so that no block is shown in the first reset cycle.
  assign rx_bits  = rx_bits_q;
  assign rx_valid = rx_valid_q && rst_n;

  // THRESHOLD CONTROL
  // Labels come from the PRBS reference first and from the label port otherwise. Words
  // that training holds are not counted, as their decisions come from an unlocked eye.
  logic [        2:0][Y_W-1:0] reload_threshold;
  logic [        2:0][Y_W-1:0] threshold;
  logic                        publish;
  logic [EPOCH_W-1:0]          publish_epoch;
  logic                        labelled;
  logic [    2*P-1:0]          atc_label_symbols;
  logic [        3:0][Y_W-1:0] atc_level_current;
  logic [        3:0][Y_W-1:0] atc_level_pending;
  logic [        3:0][Y_W-1:0] atc_level_reload;

  for (genvar i = 0; i < 3; i++) begin : g_threshold
    assign reload_threshold[i] = cfg.active.thr[i][Y_W-1:0];
  end

  // BINNED LEVELS
  // The MLSE build bins every word against the table diagonal that came with
  // it, so the flag and block-start choice inside threshold control has a
  // single source there.
  if (BUILD == BUILD_MLSE) begin : g_atc_word_level
    assign atc_level_current = in.level;
    assign atc_level_pending = in.level;
    assign atc_level_reload  = in.level;
  end else begin : g_atc_published_level
    assign atc_level_current = level_q;
    assign atc_level_pending = pending_level_q;
    for (genvar i = 0; i < 4; i++) begin : g_reload_level
      assign atc_level_reload[i] = cfg.active.level[i][Y_W-1:0];
    end
  end

  // CLAMP LEVELS
  // The clamp takes the levels of the latest word, which in the MLSE build are
  // its table diagonal.
  logic [3:0][Y_W-1:0] clamp_level;

  if (BUILD == BUILD_MLSE) begin : g_clamp_word_level
    logic [3:0][Y_W-1:0] word_level_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < 4; i++) begin
          word_level_q[i] <= DEFAULTS.level[i][Y_W-1:0];
        end
      end else if (in.valid) begin
        word_level_q <= in.level;
      end
    end

    assign clamp_level = word_level_q;
  end else begin : g_clamp_published_level
    assign clamp_level = level_q;
  end

  assign labelled = !atc_no_label && (reference_valid || atc_label_valid);
  assign atc_label_symbols = reference_valid ? reference_symbols : atc_label;

  tme_slicer_atc #(
      .P(P),
      .X_W(X_W),
      .Y_W(Y_W),
      .RESET_THRESHOLD({
        DEFAULTS.thr[2][Y_W-1:0], DEFAULTS.thr[1][Y_W-1:0], DEFAULTS.thr[0][Y_W-1:0]
      })
  ) u_atc (
      .clk             (clk),
      .rst_n           (rst_n),
      .word_valid      (in.valid),
      .restart         (restart),
      .reload          (reload),
      .freeze          (in.tag.freeze || hold_word),
      .slicer_in       (in.slicer_in),
      .decision        (in.decision),
      .label           (atc_label_symbols),
      .labelled        (labelled),
      .level           (level_target),
      .level_current   (atc_level_current),
      .level_pending   (atc_level_pending),
      .level_reload    (atc_level_reload),
      .level_swap      (bin_swap),
      .bin_reload      (bin_reload),
      .reload_pam4     (cfg.active.pam4),
      .level_error     (error_now),
      .level_symbol    (decision_used),
      .pam4            (pam4),
      .enable          (atc_en),
      .dd_enable       (!atc_label_only),
      .window          (atc_win),
      .bin_shift       (atc_bin),
      .held_pam4       (pam4_q),
      .held_bin_shift  (atc_bin_q),
      .held_step       (atc_step_q),
      .held_margin     (atc_margin_q),
      .epoch           (epoch_q),
      .clamp           (search_en),
      .clamp_level     (clamp_level),
      .reload_threshold(reload_threshold),
      .threshold       (threshold),
      .publish         (publish),
      .publish_epoch   (publish_epoch),
      .hist_hold       (hist.hold),
      .hist_addr       (hist.addr),
      .hist_held       (hist.held),
      .hist_data       (hist.data)
  );

  // PSEUDO-ERRORS
  logic [2:0][Y_W-1:0] binned_threshold;

  assign binned_threshold = reload ? reload_threshold : threshold;

  tme_slicer_pseudo #(
      .P           (P),
      .X_W         (X_W),
      .Y_W         (Y_W),
      .RESET_MARGIN(DEFAULTS.pe_margin[Y_W-2:0])
  ) u_pseudo (
      .clk        (clk),
      .rst_n      (rst_n),
      .word_valid (in.valid),
      .restart    (restart),
      .new_margin (cfg.active.pe_margin[Y_W-2:0]),
      .pam4       (pam4),
      .slicer_in  (in.slicer_in),
      .threshold  (binned_threshold),
      .count_load (mon.count_load[3:2]),
      .count_value(mon.count_value),
      .pe_errors  (mon.pe_errors),
      .pe_bits    (mon.pe_bits)
  );

  assign thr.valid = publish && rst_n;
  assign thr.epoch = publish_epoch;
  assign thr.thr   = threshold;

endmodule
