// Start-point search of training: point tracking, hold count and load requests.
module tme_slicer_start #(
    parameter int LEVEL_DELAY = 14,
    parameter bit WORD_POINT  = 1'b0  // the word brings its point, as in the MLSE build
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        word_valid,
    input  logic        flag,               // flagged word at the slicer
    input  logic        restart,            // flagged word that restarts training
    input  logic        new_en,
    input  logic [ 3:0] new_points,
    input  logic [15:0] new_hold,
    input  logic        hold_word,          // word reaches adaptation held
    input  logic        locked_after,       // generator locked after the word before
    input  logic        lock_event,         // lock decided by the word before, this cycle
    input  logic        loss_event,
    input  logic [ 2:0] publish_point,      // point of the level publish from adaptation
    input  logic [ 2:0] word_point,         // point that came with the word
    input  logic        word_match,         // the word's table and FFE taps are both of word_point
    input  logic        arrival,            // level publish enters the pending set
    input  logic        swap,               // pending levels taken at this block start
    output logic        search_en,          // search enabled for the word at the slicer
    output logic        load,
    output logic [ 2:0] load_point,
    output logic        lock_allowed,       // the word at the slicer may lock the checker
    output logic [ 2:0] status_point,
    output logic [ 2:0] status_last,
    output logic [ 7:0] status_tried,
    output logic        status_search_word
);

  // SETTINGS OF THE STREAM
  logic        en_q;
  logic [ 3:0] points_q;
  logic [15:0] hold_q;
  logic [ 3:0] points;
  logic [15:0] hold;

  assign search_en = restart ? new_en : en_q;
  assign points = restart ? new_points : points_q;
  assign hold = restart ? new_hold : hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q     <= 1'b0;
      points_q <= 4'(tme_pkg::SEARCH_DEFAULT_POINTS);
      hold_q   <= 16'(tme_pkg::SEARCH_DEFAULT_HOLD);
    end else if (restart) begin
      en_q     <= new_en;
      points_q <= new_points;
      hold_q   <= new_hold;
    end
  end

  // POINT OF THE WORD
  logic [2:0] point;
  logic       match;

  if (WORD_POINT) begin : g_word_point
    // verilator lint_off UNUSEDSIGNAL
    logic [4:0] unused_publish;  // the word tag brings the point here
    // verilator lint_on UNUSEDSIGNAL

    assign unused_publish = {publish_point, arrival, swap};
    assign point = word_point;
    assign match = word_match;
  end else begin : g_published_point
    // The index follows the level publish through the same delay and block-start swap as
    // the levels, so it names the point the word was decided with.
    logic [LEVEL_DELAY-1:0][2:0] delayed_point_q;
    logic [            2:0]      pending_point_q;
    logic [            2:0]      point_q;
    // verilator lint_off UNUSEDSIGNAL
    logic [            3:0]      unused_word_point;  // the level publish brings it here
    // verilator lint_on UNUSEDSIGNAL

    assign unused_word_point = {word_point, word_match};
    assign point = swap ? pending_point_q : point_q;
    assign match = 1'b1;

    always_ff @(posedge clk) begin
      delayed_point_q <= {delayed_point_q[LEVEL_DELAY-2:0], publish_point};
      if (arrival) begin
        pending_point_q <= delayed_point_q[LEVEL_DELAY-1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        point_q <= '0;
      end else if (word_valid) begin
        point_q <= point;
      end
    end
  end

  // LOCK AND LOSS OF THE WORD BEFORE
  // Events of the word in the checker's second stage are kept until the next word.
  logic       previous_search_q;  // the latest word was a search word
  logic [2:0] previous_point_q;
  logic       lock_pending_q;
  logic [2:0] last_q;
  logic [2:0] current_q;
  logic       fresh_q;
  logic       lock_now;
  logic       lock_pending;
  logic [2:0] last;
  logic [2:0] current;
  logic       fresh;

  assign lock_now = lock_event && previous_search_q;
  assign lock_pending = lock_now || lock_pending_q;
  assign last = lock_now ? previous_point_q : last_q;
  assign current = loss_event ? last : current_q;
  assign fresh = fresh_q || loss_event || flag;

  // SEARCH STEP
  // Where the word brings its point, only words decided with the current point's own
  // taps and table count toward its hold, so the hold starts when the table arrives.
  logic        search_word;
  logic        counted;
  logic [15:0] count_q;
  logic [ 7:0] tried_q;
  logic [ 7:0] tried;
  logic [ 2:0] next_point;
  logic        step;

  assign search_word = hold_word && search_en && (restart || !locked_after);
  assign counted = search_word && (!WORD_POINT || (match && (point == current)));
  assign next_point = (4'(current) + 4'd1 >= points) ? 3'd0 : current + 3'd1;
  assign step = counted && (count_q + 16'd1 == hold);

  // A lock load returns to a point already tried, so only the other loads count.
  always_comb begin
    if (restart) begin
      tried = 8'(search_word);
    end else if (load && !lock_pending && (tried_q != '1)) begin
      tried = tried_q + 8'd1;
    end else begin
      tried = tried_q;
    end
  end

  always_comb begin
    load = 1'b0;
    load_point = current;
    if (word_valid) begin
      if (restart) begin
        load = search_word;
        load_point = '0;
      end else if (lock_pending) begin
        load = 1'b1;
        load_point = last;
      end else if (search_word && fresh) begin
        load = 1'b1;
      end else if (step) begin
        load = 1'b1;
        load_point = next_point;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_search_q <= 1'b0;
      previous_point_q  <= '0;
      lock_pending_q    <= 1'b0;
      last_q            <= '0;
      current_q         <= '0;
      fresh_q           <= 1'b1;
      count_q           <= '0;
      tried_q           <= '0;
    end else if (word_valid && restart) begin
      previous_search_q <= search_word;
      previous_point_q  <= point;
      lock_pending_q    <= 1'b0;
      last_q            <= '0;
      current_q         <= '0;
      fresh_q           <= !search_word;
      count_q           <= '0;
      tried_q           <= tried;
    end else if (word_valid) begin
      previous_search_q <= search_word;
      previous_point_q  <= point;
      lock_pending_q    <= 1'b0;
      last_q            <= last;
      current_q         <= load ? load_point : current;
      fresh_q           <= fresh && !(load && !lock_pending);
      tried_q           <= tried;
      if (load && !lock_pending) begin
        count_q <= '0;
      end else if (counted) begin
        count_q <= count_q + 16'd1;
      end
    end else begin
      lock_pending_q <= lock_pending;
      last_q         <= last;
      current_q      <= current;
      fresh_q        <= fresh_q || loss_event;
    end
  end

  // LOCK OF THE WORD
  // A search word locks only with the taps and table of the point current after it. A
  // lock by an older point's words would load that point while a later one is already
  // on its way through the table banks.
  logic [2:0] current_after;

  assign current_after = restart ? 3'd0 : (load ? load_point : current);
  assign lock_allowed  = !WORD_POINT || !search_word || (match && (point == current_after));

  // STATUS
  // Two stages, so the state after word m shows from t_m + 19 as the lock does.
  logic [2:0] status_point_q;
  logic [2:0] status_last_q;
  logic [7:0] status_tried_q;
  logic       status_search_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_point_q     <= '0;
      status_last_q      <= '0;
      status_tried_q     <= '0;
      status_search_q    <= 1'b0;
      status_point       <= '0;
      status_last        <= '0;
      status_tried       <= '0;
      status_search_word <= 1'b0;
    end else begin
      if (word_valid) begin
        status_point_q  <= point;
        status_last_q   <= restart ? 3'd0 : last;
        status_tried_q  <= tried;
        status_search_q <= search_word;
      end
      status_point       <= status_point_q;
      status_last        <= status_last_q;
      status_tried       <= status_tried_q;
      status_search_word <= status_search_q;
    end
  end

endmodule
