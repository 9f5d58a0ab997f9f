// Automatic threshold control: windows, histograms, valley search and the thresholds.
module tme_slicer_atc #(
    parameter int                  P               = 8,
    parameter int                  X_W             = 13,
    parameter int                  Y_W             = 12,
    parameter logic [2:0][Y_W-1:0] RESET_THRESHOLD = '0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 word_valid,
    input  logic                                 restart,           // flagged word
    input  logic                                 reload,            // flagged word that reloads
    input  logic                                 freeze,
    input  logic [           P*X_W-1:0]          slicer_in,
    input  logic                                 pam4,
    input  logic                                 enable,
    input  logic [                 4:0]          window,            // log2 symbols
    input  logic [                 2:0]          bin_shift,
    input  logic                                 held_pam4,         // settings before this word
    input  logic [                 2:0]          held_bin_shift,
    input  logic [                 1:0]          held_smooth,
    input  logic [                 7:0]          held_step,
    input  logic [tme_pkg::EPOCH_W-1:0]          epoch,
    input  logic                                 clamp,             // keep between the levels
    input  logic [                 3:0][Y_W-1:0] clamp_level,
    input  logic [                 2:0][Y_W-1:0] reload_threshold,
    output logic [                 2:0][Y_W-1:0] threshold,
    output logic                                 publish,
    output logic [tme_pkg::EPOCH_W-1:0]          publish_epoch
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int WINDOW_W = 21;  // 2**20 symbols and a word beyond
  localparam int AGE_W = 5;
  localparam int SEARCH_AGE = 4;  // bins hold the closing word from here
  localparam int APPLY_AGE = tme_pkg::AT_THR_PUBLISH - tme_pkg::AT_SLICER_IN - 1;
  localparam int HOLD_LAST = tme_pkg::THR_LAG - 1;
  localparam int MOVE_W = BIN_W + 5;  // (b - 32) << 4 and the step
  localparam int SUM_W = Y_W + 2;
  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] Y_MIN = -SUM_W'(1 << (Y_W - 1));

  // WINDOW CONTROL
  logic                counted;
  logic                opening;
  logic                closing;
  logic [WINDOW_W-1:0] window_size;
  logic [WINDOW_W-1:0] remaining;
  logic [WINDOW_W-1:0] remaining_q;
  logic                first_pending_q;  // next counted word opens a window
  logic                hold_q;  // search running, words not counted
  logic [   AGE_W-1:0] age_q;  // cycles since the closing word
  logic                apply;

  assign window_size = WINDOW_W'(1) << window;
  assign counted = word_valid && enable && !freeze && (restart || !hold_q);
  assign opening = counted && (restart || first_pending_q);
  assign remaining = opening ? window_size : remaining_q;
  assign closing = counted && (remaining <= WINDOW_W'(P));
  assign apply = hold_q && (age_q == AGE_W'(APPLY_AGE)) && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q     <= '0;
      first_pending_q <= 1'b1;
      hold_q          <= 1'b0;
      age_q           <= '0;
    end else begin
      if (counted) begin
        remaining_q     <= closing ? '0 : remaining - WINDOW_W'(P);
        first_pending_q <= closing;
      end else if (restart) begin
        first_pending_q <= 1'b1;
      end

      if (restart) begin
        hold_q <= 1'b0;
        age_q  <= '0;
      end else if (closing) begin
        hold_q <= 1'b1;
        age_q  <= AGE_W'(1);
      end else if (hold_q) begin
        age_q <= age_q + AGE_W'(1);
        if (age_q == AGE_W'(HOLD_LAST)) begin
          hold_q <= 1'b0;
        end
      end
    end
  end

  // HISTOGRAMS
  logic [2:0][BINS-1:0][tme_pkg::HIST_W-1:0] histogram;
  logic [2:0][Y_W-1:0] threshold_q;

  for (genvar i = 0; i < 3; i++) begin : g_histogram
    logic signed [Y_W-1:0] centre;

    // The flagged word opens the window, so it is binned around the reloaded values.
    assign centre = reload ? reload_threshold[i] : threshold_q[i];

    tme_slicer_histogram #(
        .P  (P),
        .X_W(X_W),
        .Y_W(Y_W)
    ) u_histogram (
        .clk      (clk),
        .rst_n    (rst_n),
        .count    (counted && (pam4 || i == 1)),
        .first    (opening),
        .slicer_in(slicer_in),
        .centre   (centre),
        .bin_shift(bin_shift),
        .bin_count(histogram[i])
    );
  end

  // VALLEY SEARCH
  // The search runs on the settings held before the current word. A flagged word that
  // changes them also drops the search, and this keeps the flag out of the search timing.
  logic             search_start;
  logic [      1:0] search_select;
  logic             search_done;
  logic [      1:0] done_select;
  logic [BIN_W-1:0] valley;

  assign search_start = hold_q && (age_q >= AGE_W'(SEARCH_AGE)) && (age_q < AGE_W'(SEARCH_AGE + 3));
  assign search_select = 2'(age_q - AGE_W'(SEARCH_AGE));

  tme_slicer_valley u_valley (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (search_start),
      .select     (search_select),
      .histogram  (histogram),
      .smooth     (held_smooth),
      .done       (search_done),
      .done_select(done_select),
      .valley     (valley)
  );

  // STEP LIMIT AND SATURATION
  logic signed [MOVE_W-1:0] offset;
  logic signed [MOVE_W-1:0] limit;
  logic signed [MOVE_W-1:0] move;
  logic signed [SUM_W-1:0] target;
  logic [2:0][Y_W-1:0] moved_q;

  assign offset = MOVE_W'($signed({~valley[BIN_W-1], valley[BIN_W-2:0]})) <<< held_bin_shift;
  assign limit  = MOVE_W'(held_step);
  assign move   = (offset > limit) ? limit : (offset < -limit) ? -limit : offset;
  logic signed [Y_W-1:0] current;

  assign current = (done_select == 2'd0) ? threshold_q[0] :
      (done_select == 2'd1) ? threshold_q[1] : threshold_q[2];
  assign target = SUM_W'(current) + SUM_W'(move);

  always_ff @(posedge clk) begin
    if (search_done) begin
      if (target > Y_MAX) begin
        moved_q[done_select] <= Y_MAX[Y_W-1:0];
      end else if (target < Y_MIN) begin
        moved_q[done_select] <= Y_MIN[Y_W-1:0];
      end else begin
        moved_q[done_select] <= target[Y_W-1:0];
      end
    end
  end

  // ORDER CHECK
  logic signed [Y_W:0] gap_low;
  logic signed [Y_W:0] gap_high;
  logic signed [Y_W:0] min_gap;
  logic                ordered;

  assign gap_low  = $signed(moved_q[1]) - $signed(moved_q[0]);
  assign gap_high = $signed(moved_q[2]) - $signed(moved_q[1]);
  assign min_gap  = (Y_W + 1)'(1) << held_bin_shift;
  assign ordered  = (gap_low >= min_gap) && (gap_high >= min_gap);

  // LEVEL CLAMP
  logic [2:0][Y_W-1:0] kept;

  function automatic logic [Y_W-1:0] between(
      input logic [Y_W-1:0] value, input logic [Y_W-1:0] below, input logic [Y_W-1:0] above);
    logic signed [Y_W+1:0] low;
    logic signed [Y_W+1:0] high;
    logic signed [Y_W+1:0] result;
    low = (Y_W + 2)'($signed(below)) + 1;
    high = (Y_W + 2)'($signed(above)) - 1;
    result = (Y_W + 2)'($signed(value));
    if (result < low) result = low;
    if (result > high) result = high;
    if (result > (Y_W + 2)'(Y_MAX)) result = (Y_W + 2)'(Y_MAX);
    if (result < (Y_W + 2)'(Y_MIN)) result = (Y_W + 2)'(Y_MIN);
    return result[Y_W-1:0];
  endfunction

  // The clamp follows the order check, so a window that keeps its old thresholds
  // still brings them back between the levels.
  always_comb begin
    kept = threshold_q;
    if (!held_pam4) begin
      kept[1] = moved_q[1];
    end else if (ordered) begin
      kept = moved_q;
    end
    if (clamp) begin
      if (held_pam4) begin
        for (int i = 0; i < 3; i++) begin
          kept[i] = between(kept[i], clamp_level[i], clamp_level[i+1]);
        end
      end else begin
        kept[1] = between(kept[1], clamp_level[0], clamp_level[3]);
      end
    end
  end

  // THRESHOLDS AND PUBLISH
  logic                        publish_q;
  logic [tme_pkg::EPOCH_W-1:0] publish_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_q     <= RESET_THRESHOLD;
      publish_q       <= 1'b0;
      publish_epoch_q <= '0;
    end else begin
      publish_q <= apply;
      if (apply) begin
        publish_epoch_q <= epoch;
      end

      if (reload) begin
        threshold_q <= reload_threshold;
      end else if (apply) begin
        threshold_q <= kept;
      end
    end
  end

  assign threshold = threshold_q;
  assign publish = publish_q;
  assign publish_epoch = publish_epoch_q;

endmodule
