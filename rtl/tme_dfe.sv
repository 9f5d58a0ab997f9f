// One-tap speculative DFE over whole words, resolved by a prefix of decision maps.
module tme_dfe #(
    parameter int P     = 100,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,

    tme_cfg_if.sink        cfg,
    tme_word_if.sink       in,
    tme_level_if.sink      level,
    tme_thr_if.sink        thr,
    tme_decision_if.source out
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam int B_W = tme_pkg::B_W;
  localparam int BF = tme_pkg::BF;
  localparam int FEEDBACK_W = Y_W + 1;  // b * L_h reaches +2**(Y_W-1) at b = -1
  localparam int PRODUCT_W = B_W + Y_W;
  localparam int SYMBOL_W = 2;
  localparam int HYPOTHESES = 4;
  localparam int THRESHOLDS = 3;
  localparam int MAP_W = HYPOTHESES * SYMBOL_W;
  localparam int EPOCH_W = tme_pkg::EPOCH_W;
  localparam int PUBLISH_DELAY = tme_pkg::AT_DFE_IN - tme_pkg::AT_FFE_IN;
  localparam int PREFIX_STAGES = 3;
  localparam int NRZ_THRESHOLD = 1;
  localparam logic [SYMBOL_W-1:0] NRZ_HIGH = 2'd3;

  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1 << (BF - 1));

  // PARAMETER CHECKS
  if (P < 4 || P > tme_pkg::MAX_P || (P % 2) != 0) begin : g_bad_p
    $error("P must be even and in 4 to 128");
  end

  typedef logic signed [Y_W-1:0] sample_t;
  typedef logic signed [FEEDBACK_W-1:0] feedback_t;
  typedef logic signed [X_W-1:0] slicer_t;
  typedef feedback_t [HYPOTHESES-1:0] feedback_set_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef product_t [HYPOTHESES-1:0] product_set_t;
  typedef sample_t [THRESHOLDS-1:0] threshold_set_t;
  typedef slicer_t [THRESHOLDS-1:0][HYPOTHESES-1:0] effective_set_t;

  function automatic product_set_t multiply_levels(input logic [B_W-1:0] tap,
                                                   input logic [HYPOTHESES*Y_W-1:0] levels);
    product_set_t result;
    for (int h = 0; h < HYPOTHESES; h++) begin
      result[h] = signed'(tap) * signed'(levels[h*Y_W+:Y_W]);
    end
    return result;
  endfunction

  function automatic feedback_set_t round_products(input product_set_t products);
    feedback_set_t result;
    logic signed [PRODUCT_W-1:0] rounded;
    for (int h = 0; h < HYPOTHESES; h++) begin
      rounded   = signed'(products[h]) + ROUND;
      result[h] = FEEDBACK_W'(rounded >>> BF);
    end
    return result;
  endfunction

  function automatic logic [HYPOTHESES*Y_W-1:0] pack_levels(
      input logic [HYPOTHESES-1:0][tme_pkg::FIELD_W-1:0] fields);
    logic [HYPOTHESES*Y_W-1:0] result;
    for (int h = 0; h < HYPOTHESES; h++) begin
      result[h*Y_W+:Y_W] = fields[h][Y_W-1:0];
    end
    return result;
  endfunction

  function automatic threshold_set_t pick_thresholds(
      input logic [THRESHOLDS-1:0][tme_pkg::FIELD_W-1:0] fields);
    threshold_set_t result;
    for (int i = 0; i < THRESHOLDS; i++) begin
      result[i] = fields[i][Y_W-1:0];
    end
    return result;
  endfunction

  // Only the level, threshold, tap and modulation fields are read, and they
  // do not depend on the tap count, coefficient width or positions.
  localparam tme_pkg::cfg_t RESET_CFG = tme_pkg::cfg_default(P, tme_pkg::MAX_NTAPS, ADC_W, 12, 1);
  localparam feedback_set_t RESET_FEEDBACK = round_products(
      multiply_levels(RESET_CFG.tap_init[B_W-1:0], pack_levels(RESET_CFG.level))
  );
  localparam threshold_set_t RESET_THRESHOLD = pick_thresholds(RESET_CFG.thr);

  // RELOAD VALUES
  // The multiply and the rounding take a cycle each. cfg.active is stable
  // for at least 26 cycles after a commit is taken, which is long before the
  // flagged word arrives here.
  product_set_t   reload_product;
  feedback_set_t  reload_feedback;
  threshold_set_t reload_threshold;

  always_ff @(posedge clk) begin
    reload_product  <= multiply_levels(cfg.active.tap_init[B_W-1:0], pack_levels(cfg.active.level));
    reload_feedback <= round_products(reload_product);
  end

  assign reload_threshold = pick_thresholds(cfg.active.thr);

  // TAP AND LEVEL PUBLISH DELAY
  // Slot 0 holds the products and slot 1 on the rounded b * L_h, so the
  // pending set never waits on a multiply.
  logic          [PUBLISH_DELAY-1:0]              publish_valid;
  logic          [PUBLISH_DELAY-1:0][EPOCH_W-1:0] publish_epoch;
  product_set_t                                   publish_product;
  feedback_set_t [PUBLISH_DELAY-1:1]              publish_feedback;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_valid <= '0;
    end else begin
      publish_valid <= {publish_valid[PUBLISH_DELAY-2:0], level.valid};
    end
  end

  always_ff @(posedge clk) begin
    publish_epoch    <= {publish_epoch[PUBLISH_DELAY-2:0], level.epoch};
    publish_product  <= multiply_levels(level.tap, level.level);
    publish_feedback <= {publish_feedback[PUBLISH_DELAY-2:1], round_products(publish_product)};
  end

  // LEVELS OF EACH WORD
  // The levels travel beside the feedback set they came from, so every word
  // leaves with the levels its decisions used.
  logic [ PUBLISH_DELAY-1:0][HYPOTHESES*Y_W-1:0] publish_level;
  logic [HYPOTHESES*Y_W-1:0]                     level_active;
  logic [HYPOTHESES*Y_W-1:0]                     level_pending;
  logic [HYPOTHESES*Y_W-1:0]                     word_level;

  always_ff @(posedge clk) begin
    publish_level <= {publish_level[PUBLISH_DELAY-2:0], level.level};
  end

  // WORD SETTINGS
  logic                         word_flag;
  logic                         word_start;
  logic                         word_reload;
  logic           [EPOCH_W-1:0] epoch;
  logic           [EPOCH_W-1:0] epoch_next;
  logic                         pam4;
  logic                         word_pam4;
  feedback_set_t                feedback_active;
  feedback_set_t                feedback_pending;
  feedback_set_t                word_feedback;
  threshold_set_t               threshold_active;
  threshold_set_t               threshold_pending;
  threshold_set_t               word_threshold;
  logic                         feedback_take;
  logic                         threshold_take;

  assign word_flag   = in.valid && in.tag.flag;
  assign word_start  = in.valid && in.tag.block_start;
  assign word_reload = word_flag && cfg.active.reload_lvl;
  assign epoch_next  = word_flag ? in.tag.epoch : epoch;
  assign word_pam4   = word_flag ? cfg.active.pam4 : pam4;

  // A flagged word without reload keeps the active set, since pending
  // publishes of the old epoch are dropped.
  always_comb begin
    if (word_reload) begin
      word_feedback  = reload_feedback;
      word_threshold = reload_threshold;
      word_level     = pack_levels(cfg.active.level);
    end else if (word_start && !word_flag) begin
      word_feedback  = feedback_pending;
      word_threshold = threshold_pending;
      word_level     = level_pending;
    end else begin
      word_feedback  = feedback_active;
      word_threshold = threshold_active;
      word_level     = level_active;
    end
  end

  // A publish that lands in the cycle of a flagged word already belongs to
  // the new epoch, so it is filtered against epoch_next.
  assign feedback_take = publish_valid[PUBLISH_DELAY-1]
      && (publish_epoch[PUBLISH_DELAY-1] == epoch_next);
  assign threshold_take = thr.valid && (thr.epoch == epoch_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch             <= '0;
      pam4              <= RESET_CFG.pam4;
      feedback_active   <= RESET_FEEDBACK;
      feedback_pending  <= RESET_FEEDBACK;
      level_active      <= pack_levels(RESET_CFG.level);
      level_pending     <= pack_levels(RESET_CFG.level);
      threshold_active  <= RESET_THRESHOLD;
      threshold_pending <= RESET_THRESHOLD;
    end else begin
      epoch <= epoch_next;
      pam4  <= word_pam4;
      if (in.valid) begin
        feedback_active  <= word_feedback;
        level_active     <= word_level;
        threshold_active <= word_threshold;
      end
      if (feedback_take) begin
        feedback_pending <= publish_feedback[PUBLISH_DELAY-1];
        level_pending    <= publish_level[PUBLISH_DELAY-1];
      end else if (word_flag) begin
        feedback_pending <= word_feedback;
        level_pending    <= word_level;
      end
      if (threshold_take) begin
        threshold_pending <= threshold_set_t'(thr.thr);
      end else if (word_flag) begin
        threshold_pending <= word_threshold;
      end
    end
  end

  // STAGE 1: EFFECTIVE THRESHOLDS
  effective_set_t word_effective;

  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      for (int h = 0; h < HYPOTHESES; h++) begin
        word_effective[i][h] = X_W'(signed'(word_threshold[i])) + signed'(word_feedback[h]);
      end
    end
  end

  logic                       s1_valid;
  tme_pkg::tag_t              s1_tag;
  logic           [P*Y_W-1:0] s1_data;
  effective_set_t             s1_effective;
  feedback_set_t              s1_feedback;
  logic           [4*Y_W-1:0] s1_level;
  logic                       s1_pam4;
  logic                       s1_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_tag       <= in.tag;
    s1_data      <= in.data;
    s1_effective <= word_effective;
    s1_feedback  <= word_feedback;
    s1_level     <= word_level;
    s1_pam4      <= word_pam4;
    s1_clear     <= word_flag && cfg.active.mod_change;
  end

  // STAGE 2: DECISION MAPS
  // Entry h of a symbol's map is its decision when the symbol preceding it was h.
  logic [P-1:0][MAP_W-1:0] symbol_map;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      for (int h = 0; h < HYPOTHESES; h++) begin
        logic [THRESHOLDS-1:0] above;
        for (int i = 0; i < THRESHOLDS; i++) begin
          above[i] = X_W'(signed'(s1_data[k*Y_W+:Y_W])) >= signed'(s1_effective[i][h]);
        end
        if (s1_pam4) begin
          symbol_map[k][h*SYMBOL_W+:SYMBOL_W] = SYMBOL_W'(above[0]) + SYMBOL_W'(above[1])
              + SYMBOL_W'(above[2]);
        end else begin
          symbol_map[k][h*SYMBOL_W+:SYMBOL_W] = above[NRZ_THRESHOLD] ? NRZ_HIGH : '0;
        end
      end
    end
  end

  logic                                 s2_valid;
  tme_pkg::tag_t                        s2_tag;
  logic          [P*Y_W-1:0]            s2_data;
  feedback_set_t                        s2_feedback;
  logic          [4*Y_W-1:0]            s2_level;
  logic                                 s2_clear;
  logic          [    P-1:0][MAP_W-1:0] s2_map;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_tag      <= s1_tag;
    s2_data     <= s1_data;
    s2_feedback <= s1_feedback;
    s2_level    <= s1_level;
    s2_clear    <= s1_clear;
    s2_map      <= symbol_map;
  end

  // STAGES 3 TO 5: PREFIX
  logic [P-1:0][MAP_W-1:0] word_map;

  tme_dfe_prefix #(
      .P     (P),
      .STAGES(PREFIX_STAGES)
  ) u_prefix (
      .clk    (clk),
      .map_in (s2_map),
      .map_out(word_map)
  );

  logic          [PREFIX_STAGES:0]            side_valid;
  tme_pkg::tag_t [PREFIX_STAGES:0]            side_tag;
  logic          [PREFIX_STAGES:0][P*Y_W-1:0] side_data;
  feedback_set_t [PREFIX_STAGES:0]            side_feedback;
  logic          [PREFIX_STAGES:0][4*Y_W-1:0] side_level;
  logic          [PREFIX_STAGES:0]            side_clear;

  assign side_valid[0] = s2_valid;
  assign side_tag[0] = s2_tag;
  assign side_data[0] = s2_data;
  assign side_feedback[0] = s2_feedback;
  assign side_level[0] = s2_level;
  assign side_clear[0] = s2_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid[PREFIX_STAGES:1] <= '0;
    end else begin
      side_valid[PREFIX_STAGES:1] <= side_valid[PREFIX_STAGES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    side_tag[PREFIX_STAGES:1]      <= side_tag[PREFIX_STAGES-1:0];
    side_data[PREFIX_STAGES:1]     <= side_data[PREFIX_STAGES-1:0];
    side_feedback[PREFIX_STAGES:1] <= side_feedback[PREFIX_STAGES-1:0];
    side_level[PREFIX_STAGES:1]    <= side_level[PREFIX_STAGES-1:0];
    side_clear[PREFIX_STAGES:1]    <= side_clear[PREFIX_STAGES-1:0];
  end

  // STAGE 6: CARRY, DECISIONS AND SLICER INPUTS
  logic                                       resolve_valid;
  logic          [   P*Y_W-1:0]               resolve_data;
  feedback_set_t                              resolve_feedback;
  logic          [SYMBOL_W-1:0]               carry;
  logic          [SYMBOL_W-1:0]               carry_in;
  logic          [       P-1:0][SYMBOL_W-1:0] decision;
  logic          [       P-1:0][SYMBOL_W-1:0] preceding;  // decision of the symbol preceding k
  logic          [       P-1:0][     X_W-1:0] slicer_in;

  assign resolve_valid = side_valid[PREFIX_STAGES];
  assign resolve_data = side_data[PREFIX_STAGES];
  assign resolve_feedback = side_feedback[PREFIX_STAGES];
  assign carry_in = side_clear[PREFIX_STAGES] ? '0 : carry;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      decision[k] = word_map[k][carry_in*SYMBOL_W+:SYMBOL_W];
    end
  end

  assign preceding = {decision[P-2:0], carry_in};

  always_comb begin
    for (int k = 0; k < P; k++) begin
      slicer_in[k] = X_W'(signed'(resolve_data[k*Y_W+:Y_W])) - signed'(resolve_feedback[preceding[k]]);
    end
  end

  // The carry is the only loop: a 4:1 pick from the whole-word map.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (resolve_valid) begin
      carry <= decision[P-1];
    end
  end

  // OUTPUT
  logic                           out_valid;
  tme_pkg::tag_t                  out_tag;
  logic          [P*SYMBOL_W-1:0] out_decision;
  logic          [  SYMBOL_W-1:0] out_previous;
  logic          [     P*X_W-1:0] out_slicer_in;
  logic          [     4*Y_W-1:0] out_level;
  feedback_set_t                  out_feedback;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= resolve_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_tag       <= side_tag[PREFIX_STAGES];
    out_decision  <= decision;
    out_previous  <= carry_in;
    out_slicer_in <= slicer_in;
    out_level     <= side_level[PREFIX_STAGES];
    out_feedback  <= resolve_feedback;
  end

  assign out.valid = out_valid;
  assign out.tag = out_tag;
  assign out.decision = out_decision;
  assign out.previous = out_previous;
  assign out.slicer_in = out_slicer_in;
  assign out.level = out_level;
  assign out.feedback = out_feedback;
  assign out.table_point = '0;
  assign out.point_match = 1'b0;

endmodule
