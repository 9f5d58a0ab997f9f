// Commit sequencer, active configuration and block phase of the input words.
module tme_csr_commit #(
    parameter int P       = 100,
    parameter int NTAPS   = 31,
    parameter int ADC_W   = 8,
    parameter int COEF_W  = 12,
    parameter int MAX_POS = 8,
    parameter int BUILD   = tme_pkg::BUILD_DFE
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic adc_valid,

    input logic          go,          // accepted COMMIT.GO write
    input logic          reload_ffe,
    input logic          reload_lvl,
    input tme_pkg::cfg_t shadow,

    input logic                        coef_valid,  // adaptation publish
    input logic [tme_pkg::EPOCH_W-1:0] coef_epoch,

    output logic                        pending,
    output logic                        in_flight,
    output logic [tme_pkg::EPOCH_W-1:0] epoch,      // active epoch

    output logic                                 take,
    output logic                                 block_start,
    output logic                                 block_end,
    output logic          [tme_pkg::EPOCH_W-1:0] word_epoch,
    output tme_pkg::cfg_t                        active
);

  localparam tme_pkg::cfg_t ACTIVE_RESET = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);
  localparam int FLIGHT_W = $clog2(tme_pkg::COMMIT_GAP);
  localparam logic [FLIGHT_W-1:0] FLIGHT_CYCLES = FLIGHT_W'(tme_pkg::COMMIT_GAP - 1);

  logic                                 word;
  logic                                 word_pam4;
  logic                                 expect_end_q;
  logic                                 pending_q;
  logic                                 reload_ffe_q;
  logic                                 reload_lvl_q;
  logic          [        FLIGHT_W-1:0] flight_q;
  logic          [tme_pkg::EPOCH_W-1:0] epoch_q;
  tme_pkg::cfg_t                        active_q;
  tme_pkg::cfg_t                        next_active;
  logic                                 cursor_change;
  logic                                 modulation_change;
  logic                                 training_change;

  // TAKE
  // A take also needs presetn high, because register reset cancels the
  // pending commit in the same cycle and the shadow copy is being reset.
  assign word = adc_valid & rst_n;
  assign in_flight = (flight_q != '0);
  assign take = word & pending_q & presetn & ~in_flight & ~expect_end_q;

  // BLOCK PHASE
  // The flagged word already follows the modulation of its new epoch.
  assign word_pam4 = take ? shadow.pam4 : active_q.pam4;
  assign block_start = word & ~expect_end_q;
  assign block_end = word & (word_pam4 | expect_end_q);
  assign word_epoch = take ? epoch_q + 1'b1 : epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_end_q <= 1'b0;
    end else if (word) begin
      expect_end_q <= ~word_pam4 & ~expect_end_q;
    end
  end

  // PENDING COMMIT
  always_ff @(posedge clk) begin
    if (!rst_n || !presetn) begin
      pending_q <= 1'b0;
    end else if (go) begin
      pending_q <= 1'b1;
    end else if (take) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      reload_ffe_q <= 1'b0;
      reload_lvl_q <= 1'b0;
    end else if (go) begin
      reload_ffe_q <= reload_ffe;
      reload_lvl_q <= reload_lvl;
    end
  end

  // FLAG IN FLIGHT AND EPOCH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (take) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  if (BUILD == tme_pkg::BUILD_MLSE) begin : g_flight_to_publish
    // The flagged word's publish ends the flight. Its decisions wait for later
    // words, so no fixed count covers it. The first publish tagged with the
    // active epoch is always the flagged word's own, because publishes come in
    // word order and the flagged word opens its epoch.
    logic flag_published;

    assign flag_published = in_flight && coef_valid && (coef_epoch == epoch_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_q <= '0;
      end else if (take) begin
        flight_q <= FLIGHT_W'(1);
      end else if (flag_published) begin
        flight_q <= '0;
      end
    end
  end else begin : g_flight_count
    // verilator lint_off UNUSEDSIGNAL
    logic                        unused_coef_valid;
    logic [tme_pkg::EPOCH_W-1:0] unused_coef_epoch;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_coef_valid = coef_valid;
    assign unused_coef_epoch = coef_epoch;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_q <= '0;
      end else if (take) begin
        flight_q <= FLIGHT_CYCLES;
      end else if (in_flight) begin
        flight_q <= flight_q - 1'b1;
      end
    end
  end

  // ACTIVE CONFIGURATION
  assign cursor_change = (shadow.cursor != active_q.cursor);
  assign modulation_change = (shadow.pam4 != active_q.pam4);
  assign training_change = (shadow.train_en != active_q.train_en)
      || (shadow.train_hold != active_q.train_hold) || (shadow.lock_run != active_q.lock_run)
      || (shadow.train_words != active_q.train_words) || (shadow.prbs_poly != active_q.prbs_poly)
      || (shadow.relock_win != active_q.relock_win)
      || (shadow.relock_limit != active_q.relock_limit)
      || (shadow.search_en != active_q.search_en)
      || (shadow.search_points != active_q.search_points)
      || (shadow.search_hold != active_q.search_hold);

  always_comb begin
    next_active = shadow;
    next_active.reload_ffe = reload_ffe_q | cursor_change;
    next_active.reload_lvl = reload_lvl_q | modulation_change;
    next_active.mod_change = modulation_change;
    next_active.train_restart = training_change | modulation_change;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= ACTIVE_RESET;
    end else if (take) begin
      active_q <= next_active;
    end
  end

  assign pending = pending_q;
  assign epoch   = epoch_q;
  assign active  = active_q;

endmodule
