// Assertions bound into the start-point search of the slicer.
module tme_slicer_start_checker #(
    parameter bit WORD_POINT = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        word_valid,
    input logic        restart,
    input logic        search_word,
    input logic        counted,
    input logic        match,
    input logic [ 2:0] point,
    input logic [ 2:0] current,
    input logic        step,
    input logic        load,
    input logic [ 2:0] load_point,
    input logic        lock_pending,
    input logic        lock_allowed,
    input logic [15:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  if (WORD_POINT) begin : g_word_point
    // COUNTED WORDS
    a_counted_own_point :
    assert property (disable iff (!rst_n) counted |-> search_word && match && point == current);

    a_step_counted :
    assert property (disable iff (!rst_n) step |-> counted);

    a_count_held :
    assert property (disable iff (!rst_n)
                     word_valid && !restart && !load && !counted |=> count == $past(count));

    // LOCK
    // Only a word of the point current after it may lock, so a lock load never
    // changes the point while a later one is on its way through the table banks.
    a_lock_load_current :
    assert property (disable iff (!rst_n)
                     word_valid && !restart && load && lock_pending |-> load_point == current);

    a_lock_needs_own_point :
    assert property (disable iff (!rst_n)
                     word_valid && search_word && lock_allowed |-> match && point == (
        load ? load_point : current));
  end else begin : g_published_point
    a_every_search_word_counted :
    assert property (disable iff (!rst_n) counted == search_word);

    a_lock_always_allowed :
    assert property (disable iff (!rst_n) lock_allowed);
  end

endmodule

bind tme_slicer_start tme_slicer_start_checker #(
    .WORD_POINT(WORD_POINT)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .word_valid  (word_valid),
    .restart     (restart),
    .search_word (search_word),
    .counted     (counted),
    .match       (match),
    .point       (point),
    .current     (current),
    .step        (step),
    .load        (load),
    .load_point  (load_point),
    .lock_pending(lock_pending),
    .lock_allowed(lock_allowed),
    .count       (count_q)
);
