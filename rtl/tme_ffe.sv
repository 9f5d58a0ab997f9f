// Parallel feed-forward equalizer with cursor alignment and two coefficient banks.
module tme_ffe #(
    parameter int P      = 100,
    parameter int NTAPS  = 31,
    parameter int ADC_W  = 8,
    parameter int COEF_W = 12,
    parameter int SPS    = 1
) (
    input logic clk,
    input logic rst_n,

    tme_cfg_if.sink    cfg,
    tme_word_if.sink   in,
    tme_coef_if.sink   coef,
    tme_word_if.source out
);

  localparam int NS = P * SPS;
  localparam int Y_W = ADC_W + 4;
  localparam int CF = COEF_W - 2;
  localparam int DS = tme_pkg::decision_delay(NTAPS, SPS);
  localparam int HISTORY = NTAPS - 1 + DS;  // samples kept from earlier words
  localparam int WINDOW = HISTORY + NS;
  localparam int ALIGNED = SPS * (P - 1) + NTAPS;  // samples one word of outputs reads
  localparam int CURSOR_W = $clog2(DS + 1);
  localparam int NACT_W = 5;
  localparam int PROD_W = ADC_W + COEF_W;
  localparam int ACC_W = PROD_W + $clog2(NTAPS);
  localparam int TREE_STAGES = ($clog2(NTAPS) + 1) / 2;
  localparam int LATENCY = tme_pkg::AT_DFE_IN - tme_pkg::AT_FFE_IN;
  localparam int PAD = LATENCY - TREE_STAGES - 3;  // after align, multiply and round

  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1 << (CF - 3));
  localparam logic signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam logic signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  typedef logic [NTAPS-1:0][COEF_W-1:0] bank_t;

  function automatic bank_t default_bank();
    bank_t bank;
    bank = '0;
    bank[tme_pkg::default_cursor(NTAPS)] = COEF_W'(1 << CF);
    return bank;
  endfunction

  function automatic bank_t tap_mask(input logic [NACT_W-1:0] nact);
    bank_t mask;
    for (int j = 0; j < NTAPS; j++) begin
      mask[j] = (NACT_W'(j) < nact) ? '1 : '0;
    end
    return mask;
  endfunction

  if (PAD < 1) begin : g_bad_latency
    $error("the adder tree does not fit the FFE latency");
  end

  // WORD CONTROL
  logic flag_word;
  logic block_word;

  assign flag_word  = in.valid && in.tag.flag;
  assign block_word = in.valid && in.tag.block_start;

  // LOCAL CONFIGURATION
  logic [  NACT_W-1:0] nact_q;
  logic [CURSOR_W-1:0] cursor_q;
  logic [  NACT_W-1:0] nact_now;
  logic [CURSOR_W-1:0] cursor_now;
  logic                reload;

  assign nact_now = flag_word ? cfg.active.nact : nact_q;
  assign cursor_now = flag_word ? CURSOR_W'(cfg.active.cursor) : cursor_q;
  // A cursor change reloads the bank too, as the old taps no longer line up.
  assign reload = cfg.active.reload_ffe || (CURSOR_W'(cfg.active.cursor) != cursor_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nact_q   <= NACT_W'(NTAPS);
      cursor_q <= CURSOR_W'(tme_pkg::default_cursor(NTAPS));
    end else if (flag_word) begin
      nact_q   <= nact_now;
      cursor_q <= cursor_now;
    end
  end

  // COEFFICIENT BANKS
  logic  [tme_pkg::EPOCH_W-1:0] epoch_q;
  bank_t                        pending_q;
  logic                         pending_full_q;
  bank_t                        active_q;
  bank_t                        init_bank;
  logic                         accept;
  logic                         swap;

  always_comb begin
    for (int j = 0; j < NTAPS; j++) begin
      init_bank[j] = cfg.active.coef_init[j][COEF_W-1:0];
    end
  end

  assign accept = coef.valid && (coef.epoch == epoch_q);
  assign swap   = block_word && !in.tag.flag && pending_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (in.valid) begin
      epoch_q <= in.tag.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pending_q <= coef.coef;
    end
  end

  // A publish in the cycle of a swap refills the pending bank after the swap.
  // One in the cycle of the flagged word is from the old epoch and is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_full_q <= 1'b0;
      active_q <= default_bank();
    end else if (flag_word) begin
      pending_full_q <= 1'b0;
      active_q <= (reload ? init_bank : active_q) & tap_mask(nact_now);
    end else begin
      if (swap) begin
        active_q <= pending_q & tap_mask(nact_q);
      end
      if (accept) begin
        pending_full_q <= 1'b1;
      end else if (swap) begin
        pending_full_q <= 1'b0;
      end
    end
  end

  // OVERLAP
  logic [HISTORY*ADC_W-1:0] history_q;
  logic [ WINDOW*ADC_W-1:0] window;

  assign window = {in.data, history_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (in.valid) begin
      history_q <= window[WINDOW*ADC_W-1-:HISTORY*ADC_W];
    end
  end

  // ALIGNMENT
  // Dropping cursor samples from the bottom of the window puts the
  // main-cursor sample of every output at the same place for any cursor.
  logic [CURSOR_W:0][WINDOW*ADC_W-1:0] shift_level;
  logic [ALIGNED*ADC_W-1:0] aligned_q;

  assign shift_level[0] = window;

  for (genvar b = 0; b < CURSOR_W; b++) begin : g_shift
    assign shift_level[b+1] = cursor_now[b] ?
        (shift_level[b] >> ((1 << b) * ADC_W)) : shift_level[b];
  end

  always_ff @(posedge clk) begin
    aligned_q <= shift_level[CURSOR_W][ALIGNED*ADC_W-1:0];
  end

  // MULTIPLY
  logic [P-1:0][NTAPS-1:0][PROD_W-1:0] product_q;

  for (genvar p = 0; p < P; p++) begin : g_lane_mult
    for (genvar j = 0; j < NTAPS; j++) begin : g_tap
      localparam int SAMPLE = NTAPS - 1 + SPS * p - j;

      always_ff @(posedge clk) begin
        product_q[p][j] <= PROD_W'(signed'(active_q[j])) *
            PROD_W'(signed'(aligned_q[SAMPLE*ADC_W+:ADC_W]));
      end
    end
  end

  // ADDER TREES, ROUNDING AND SATURATION
  logic [P-1:0][Y_W-1:0] y_q;

  for (genvar p = 0; p < P; p++) begin : g_lane_sum
    logic signed [ACC_W-1:0] total;
    logic signed [ACC_W-1:0] scaled;

    tme_ffe_tree #(
        .N    (NTAPS),
        .IN_W (PROD_W),
        .OUT_W(ACC_W)
    ) u_tree (
        .clk     (clk),
        .operands(product_q[p]),
        .total   (total)
    );

    assign scaled = (total + ROUND) >>> (CF - 2);

    always_ff @(posedge clk) begin
      if (scaled > ACC_W'(Y_MAX)) begin
        y_q[p] <= Y_MAX;
      end else if (scaled < ACC_W'(Y_MIN)) begin
        y_q[p] <= Y_MIN;
      end else begin
        y_q[p] <= scaled[Y_W-1:0];
      end
    end
  end

  // OUTPUT PADDING
  logic [PAD-1:0][P*Y_W-1:0] pad_q;

  always_ff @(posedge clk) begin
    pad_q[0] <= y_q;
    for (int s = 1; s < PAD; s++) begin
      pad_q[s] <= pad_q[s-1];
    end
  end

  assign out.data = pad_q[PAD-1];

  // POINT OF THE WORD
  // The point travels with the coefficient banks and is written into the tag
  // of the word that takes them.
  logic          [2:0] pending_point_q;
  logic          [2:0] active_point_q;
  tme_pkg::tag_t       in_tag;

  always_ff @(posedge clk) begin
    if (accept) begin
      pending_point_q <= coef.point;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_point_q <= '0;
    end else if (swap) begin
      active_point_q <= pending_point_q;
    end
  end

  always_comb begin
    in_tag = in.tag;
    in_tag.point = swap ? pending_point_q : active_point_q;
  end

  // VALID AND TAG
  logic          [LATENCY-1:0] valid_q;
  tme_pkg::tag_t [LATENCY-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in.valid};
      tag_q   <= {tag_q[LATENCY-2:0], in_tag};
    end
  end

  assign out.valid = valid_q[LATENCY-1];
  assign out.tag   = tag_q[LATENCY-1];

endmodule
