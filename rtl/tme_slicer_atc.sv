// Automatic threshold control: windows, labelled or mirrored bins, error-count search.
module tme_slicer_atc #(
    parameter int                  P               = 8,
    parameter int                  X_W             = 13,
    parameter int                  Y_W             = 12,
    parameter logic [2:0][Y_W-1:0] RESET_THRESHOLD = '0
) (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic restart,  // flagged word
    input logic reload,  // flagged word that reloads
    input logic freeze,
    input logic [P*X_W-1:0] slicer_in,
    input logic [2*P-1:0] decision,
    input logic [2*P-1:0] label,
    input logic labelled,
    input logic [3:0][Y_W-1:0] level,  // targets of this word
    input logic [3:0][Y_W-1:0] level_current,  // candidates of level
    input logic [3:0][Y_W-1:0] level_pending,
    input logic [3:0][Y_W-1:0] level_reload,
    input logic level_swap,
    input logic bin_reload,  // reload, without the word's valid
    input logic reload_pam4,
    input logic [P*Y_W-1:0] level_error,  // errors sent to adaptation
    input logic [2*P-1:0] level_symbol,  // their symbols
    input logic pam4,
    input logic enable,
    input logic dd_enable,
    input logic [4:0] window,  // log2 symbols
    input logic [2:0] bin_shift,
    input logic held_pam4,  // settings before this word
    input logic [2:0] held_bin_shift,
    input logic [7:0] held_step,
    input logic [15:0] held_margin,
    input logic [tme_pkg::EPOCH_W-1:0] epoch,
    input logic clamp,  // keep between the levels
    input logic [3:0][Y_W-1:0] clamp_level,
    input logic [2:0][Y_W-1:0] reload_threshold,
    output logic [2:0][Y_W-1:0] threshold,
    output logic publish,
    output logic [tme_pkg::EPOCH_W-1:0] publish_epoch,
    input logic hist_hold,
    input logic [8:0] hist_addr,
    output logic hist_held,
    output logic [31:0] hist_data
);

  localparam int BINS = tme_pkg::HIST_BINS;
  localparam int BIN_W = $clog2(BINS);
  localparam int COUNT_W = tme_pkg::HIST_W;
  localparam int WINDOW_W = 21;  // 2**20 symbols and a word beyond
  localparam int AGE_W = 5;
  localparam int SEARCH_AGE = 4;  // bins hold the closing word from here
  localparam int APPLY_AGE = tme_pkg::AT_THR_PUBLISH - tme_pkg::AT_SLICER_IN - 1;
  localparam int HOLD_LAST = tme_pkg::THR_LAG - 1;
  localparam int BUSY_LAST = tme_pkg::AT_THR_PUBLISH - tme_pkg::AT_SLICER_IN;
  localparam int LAND = 3;  // cycles from the slicer to the bins
  localparam int MOVE_W = BIN_W + 5;  // (b - 32) << 4 and the step
  localparam int SUM_W = Y_W + 2;
  localparam int EDGE_W = 8;
  localparam int GAP_W = Y_W + 1;
  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] Y_MIN = -SUM_W'(1 << (Y_W - 1));

  // WINDOW CONTROL
  logic                eligible;
  logic                opening;
  logic                joining;
  logic                counted;
  logic                closing;
  logic [WINDOW_W-1:0] window_size;
  logic [WINDOW_W-1:0] remaining;
  logic [WINDOW_W-1:0] remaining_q;
  logic                open_q;
  logic                kind_q;  // open window is labelled
  logic                skip_q;  // words after a close are not counted
  logic [   AGE_W-1:0] age_q;  // cycles since the closing word
  logic [   AGE_W-1:0] busy_q;  // search in progress while not zero
  logic                apply;

  assign window_size = WINDOW_W'(1) << window;
  assign eligible = word_valid && enable && !freeze && (labelled || dd_enable) &&
      (restart || !skip_q);
  assign opening = eligible && !hist_hold && (!open_q || restart || (labelled != kind_q));
  assign joining = eligible && open_q && !restart && (labelled == kind_q);
  assign counted = opening || joining;
  assign remaining = opening ? window_size : remaining_q;
  assign closing = counted && (remaining <= WINDOW_W'(P));
  assign apply = skip_q && (age_q == AGE_W'(APPLY_AGE)) && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
      open_q      <= 1'b0;
      kind_q      <= 1'b0;
      skip_q      <= 1'b0;
      age_q       <= '0;
      busy_q      <= '0;
    end else begin
      if (counted) begin
        remaining_q <= closing ? '0 : remaining - WINDOW_W'(P);
      end

      // A readback hold abandons a window that misses a word, so that held
      // cannot wait on a window that no longer receives words.
      if (closing) begin
        open_q <= 1'b0;
      end else if (opening) begin
        open_q <= 1'b1;
      end else if (restart || (hist_hold && !joining)) begin
        open_q <= 1'b0;
      end

      if (opening) begin
        kind_q <= labelled;
      end

      if (restart) begin
        skip_q <= 1'b0;
        age_q  <= '0;
      end else if (closing) begin
        skip_q <= 1'b1;
        age_q  <= AGE_W'(1);
      end else if (skip_q) begin
        age_q <= age_q + AGE_W'(1);
        if (age_q == AGE_W'(HOLD_LAST)) begin
          skip_q <= 1'b0;
        end
      end

      // A dropped search still counts as in progress for the readback hold.
      if (closing) begin
        busy_q <= AGE_W'(1);
      end else if (busy_q == AGE_W'(BUSY_LAST)) begin
        busy_q <= '0;
      end else if (busy_q != '0) begin
        busy_q <= busy_q + AGE_W'(1);
      end
    end
  end

  // LEVEL MEANS
  logic [3:0][Y_W-1:0] mean_error;

  tme_slicer_centre #(
      .P  (P),
      .Y_W(Y_W)
  ) u_centre (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (counted),
      .first     (opening),
      .close     (closing),
      .pam4      (pam4),
      .window    (window),
      .error     (level_error),
      .symbol    (level_symbol),
      .mean_error(mean_error)
  );

  // MIRROR CENTRES
  // 2 * sat(L - D) - t is formed for each source of the levels and thresholds from
  // registers alone, and the word's flag and block start only select among them. This
  // keeps the adders off the path from the decision word's valid to the bin index.
  function automatic logic [Y_W+1:0] mirror(input logic [Y_W-1:0] target,
                                            input logic [Y_W-1:0] mean,
                                            input logic [Y_W-1:0] threshold_value);
    logic signed [  Y_W:0] difference;
    logic signed [Y_W-1:0] centre_value;
    difference = (Y_W + 1)'($signed(target)) - (Y_W + 1)'($signed(mean));
    if (difference > (Y_W + 1)'(Y_MAX)) centre_value = Y_MAX[Y_W-1:0];
    else if (difference < (Y_W + 1)'(Y_MIN)) centre_value = Y_MIN[Y_W-1:0];
    else centre_value = difference[Y_W-1:0];
    return ((Y_W + 2)'(centre_value) <<< 1) - (Y_W + 2)'($signed(threshold_value));
  endfunction

  // HISTOGRAMS
  logic [2:0][BINS-1:0][COUNT_W-1:0] below;
  logic [2:0][BINS-1:0][COUNT_W-1:0] above;
  logic [2:0]                        occupied;
  logic [2:0][ Y_W-1:0]              centre;
  logic [2:0][ Y_W-1:0]              threshold_q;

  for (genvar i = 0; i < 3; i++) begin : g_histogram
    logic [1:0] lower_symbol;
    logic [1:0] upper_symbol;
    logic [1:0] held_lower;
    logic [1:0] held_upper;
    logic [1:0] reload_lower;
    logic [1:0] reload_upper;
    logic [Y_W+1:0] lower_mirror;
    logic [Y_W+1:0] upper_mirror;

    // The flagged word opens the window, so it is binned around the reloaded values.
    assign centre[i] = bin_reload ? reload_threshold[i] : threshold_q[i];
    assign lower_symbol = pam4 ? 2'(i) : 2'd0;
    assign upper_symbol = pam4 ? 2'(i + 1) : 2'd3;
    assign held_lower = held_pam4 ? 2'(i) : 2'd0;
    assign held_upper = held_pam4 ? 2'(i + 1) : 2'd3;
    assign reload_lower = reload_pam4 ? 2'(i) : 2'd0;
    assign reload_upper = reload_pam4 ? 2'(i + 1) : 2'd3;

    always_comb begin
      if (bin_reload) begin
        lower_mirror =
            mirror(level_reload[reload_lower], mean_error[reload_lower], reload_threshold[i]);
        upper_mirror =
            mirror(level_reload[reload_upper], mean_error[reload_upper], reload_threshold[i]);
      end else if (level_swap) begin
        lower_mirror = mirror(level_pending[held_lower], mean_error[held_lower], threshold_q[i]);
        upper_mirror = mirror(level_pending[held_upper], mean_error[held_upper], threshold_q[i]);
      end else begin
        lower_mirror = mirror(level_current[held_lower], mean_error[held_lower], threshold_q[i]);
        upper_mirror = mirror(level_current[held_upper], mean_error[held_upper], threshold_q[i]);
      end
    end

    tme_slicer_histogram #(
        .P    (P),
        .X_W  (X_W),
        .Y_W  (Y_W),
        .INDEX(i)
    ) u_histogram (
        .clk         (clk),
        .rst_n       (rst_n),
        .count       (counted && (pam4 || i == 1)),
        .first       (opening),
        .labelled    (labelled),
        .slicer_in   (slicer_in),
        .decision    (decision),
        .label       (label),
        .lower_symbol(lower_symbol),
        .upper_symbol(upper_symbol),
        .centre      (centre[i]),
        .lower_mirror(lower_mirror),
        .upper_mirror(upper_mirror),
        .bin_shift   (bin_shift),
        .below       (below[i]),
        .above       (above[i]),
        .occupied    (occupied[i])
    );
  end

  // CLOSING WORD
  logic [2:0][Y_W-1:0] closed_threshold_q;
  logic [3:0][Y_W-1:0] closed_level_q;
  logic                closed_pam4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_threshold_q <= '0;
      closed_level_q     <= '0;
      closed_pam4_q      <= 1'b1;
    end else if (closing) begin
      closed_threshold_q <= centre;
      closed_level_q     <= level;
      closed_pam4_q      <= pam4;
    end
  end

  // ALLOWED EDGES
  // Edge e lies at t + (e - 32) * 2**BIN and must lie strictly between the two level
  // targets, so e runs from 33 + floor(gap_low / w) to 32 + floor((gap_high - 1) / w).
  logic [2:0][EDGE_W-1:0] lowest_edge;
  logic [2:0][EDGE_W-1:0] highest_edge;

  function automatic logic [EDGE_W-1:0] clamp_edge(input logic signed [GAP_W:0] value);
    if (value < -(GAP_W + 1)'(1)) return -EDGE_W'(1);
    else if (value > (GAP_W + 1)'(BINS)) return EDGE_W'(BINS);
    else return EDGE_W'(value);
  endfunction

  for (genvar i = 0; i < 3; i++) begin : g_bound
    logic [1:0] lower_symbol;
    logic [1:0] upper_symbol;
    logic signed [GAP_W-1:0] gap_low;
    logic signed [GAP_W-1:0] gap_high;
    logic signed [GAP_W-1:0] low_bins;
    logic signed [GAP_W-1:0] high_bins;

    assign lower_symbol = closed_pam4_q ? 2'(i) : 2'd0;
    assign upper_symbol = closed_pam4_q ? 2'(i + 1) : 2'd3;
    assign gap_low = GAP_W'($signed(
        closed_level_q[lower_symbol]
    )) - GAP_W'($signed(
        closed_threshold_q[i]
    ));
    assign gap_high = GAP_W'($signed(
        closed_level_q[upper_symbol]
    )) - GAP_W'($signed(
        closed_threshold_q[i]
    )) - GAP_W'(1);
    assign low_bins = gap_low >>> held_bin_shift;
    assign high_bins = gap_high >>> held_bin_shift;
    assign lowest_edge[i] = clamp_edge((GAP_W + 1)'(low_bins) + (GAP_W + 1)'(BINS / 2 + 1));
    assign highest_edge[i] = clamp_edge((GAP_W + 1)'(high_bins) + (GAP_W + 1)'(BINS / 2));
  end

  // ERROR-COUNT SEARCH
  // The search runs on the settings held before the current word. A flagged word that
  // changes them also drops the search, and this keeps the flag out of the search timing.
  logic             search_start;
  logic [      1:0] search_select;
  logic             search_done;
  logic [      1:0] done_select;
  logic             found;
  logic [BIN_W-1:0] best_edge;

  assign search_start = skip_q && (age_q >= AGE_W'(SEARCH_AGE)) && (age_q < AGE_W'(SEARCH_AGE + 3));
  assign search_select = 2'(age_q - AGE_W'(SEARCH_AGE));

  tme_slicer_search #(
      .EDGE_W(EDGE_W)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (search_start),
      .select      (search_select),
      .below       (below),
      .above       (above),
      .lowest_edge (lowest_edge),
      .highest_edge(highest_edge),
      .margin      (held_margin),
      .done        (search_done),
      .done_select (done_select),
      .found       (found),
      .edge_index  (best_edge)
  );

  // STEP LIMIT AND SATURATION
  logic signed [MOVE_W-1:0]          offset;
  logic signed [MOVE_W-1:0]          limit;
  logic signed [MOVE_W-1:0]          move;
  logic signed [ SUM_W-1:0]          target;
  logic signed [   Y_W-1:0]          current;
  logic                              moves;
  logic        [       2:0][Y_W-1:0] moved_q;

  assign moves = found && ((done_select == 2'd0) ? occupied[0] :
      (done_select == 2'd1) ? occupied[1] : occupied[2]);
  assign offset = moves ? MOVE_W'($signed(
      {~best_edge[BIN_W-1], best_edge[BIN_W-2:0]}
  )) <<< held_bin_shift : '0;
  assign limit = MOVE_W'(held_step);
  assign move = (offset > limit) ? limit : (offset < -limit) ? -limit : offset;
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

  function automatic logic [Y_W-1:0] between(input logic [Y_W-1:0] value,
                                             input logic [Y_W-1:0] low_level,
                                             input logic [Y_W-1:0] high_level);
    logic signed [Y_W+1:0] low;
    logic signed [Y_W+1:0] high;
    logic signed [Y_W+1:0] result;
    low = (Y_W + 2)'($signed(low_level)) + 1;
    high = (Y_W + 2)'($signed(high_level)) - 1;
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

  // READBACK HOLD
  logic [LAND-2:0] counted_q;  // words that land after the next cycle
  logic [LAND-1:0] opening_q;
  logic [LAND-1:0] closing_q;
  logic [LAND-1:0] labelled_q;
  logic            held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q  <= '0;
      opening_q  <= '0;
      closing_q  <= '0;
      labelled_q <= '0;
      held_q     <= 1'b0;
    end else begin
      counted_q  <= {counted_q[LAND-3:0], counted};
      opening_q  <= {opening_q[LAND-2:0], opening};
      closing_q  <= {closing_q[LAND-2:0], closing};
      labelled_q <= {labelled_q[LAND-2:0], labelled};
      held_q     <= hist_hold && !open_q && (busy_q == '0) && !counted && (counted_q == '0);
    end
  end

  assign hist_held = held_q;

  // READBACK VALUES
  // They change together with the bins, three cycles after the word reaches the slicer.
  logic                label_window_q;
  logic [2:0][Y_W-1:0] shown_threshold_q;
  logic [3:0][Y_W-1:0] shown_level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      label_window_q    <= 1'b0;
      shown_threshold_q <= '0;
      shown_level_q     <= '0;
    end else begin
      if (opening_q[LAND-1]) begin
        label_window_q <= labelled_q[LAND-1];
      end
      if (closing_q[LAND-1]) begin
        shown_threshold_q <= closed_threshold_q;
        shown_level_q     <= closed_level_q;
      end
    end
  end

  // READBACK MUX
  logic [BINS-1:0][COUNT_W-1:0] bank;
  logic [31:0] value;
  logic [31:0] data_q;

  always_comb begin
    case (hist_addr[8:6])
      3'd0: bank = below[0];
      3'd1: bank = above[0];
      3'd2: bank = below[1];
      3'd3: bank = above[1];
      3'd4: bank = below[2];
      default: bank = above[2];
    endcase
  end

  always_comb begin
    value = '0;
    if (hist_addr[8:7] != 2'd3) begin
      value[COUNT_W-1:0] = bank[hist_addr[5:0]];
    end else begin
      case (hist_addr[6:0])
        7'd0: value[4:0] = {occupied, label_window_q, held_q};
        7'd1: value = 32'($signed(shown_threshold_q[0]));
        7'd2: value = 32'($signed(shown_threshold_q[1]));
        7'd3: value = 32'($signed(shown_threshold_q[2]));
        7'd4: value = 32'($signed(shown_level_q[0]));
        7'd5: value = 32'($signed(shown_level_q[1]));
        7'd6: value = 32'($signed(shown_level_q[2]));
        7'd7: value = 32'($signed(shown_level_q[3]));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      data_q <= value;
    end
  end

  assign hist_data = data_q;

endmodule
