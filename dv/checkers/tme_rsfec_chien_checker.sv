// Result timing, list hold and list contents of the Chien search.
module tme_rsfec_chien_checker
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic key_valid,

    input logic                                    result_valid,
    input logic                                    correctable,
    input logic [    ERRORS_W-1:0]                 errors,
    input logic [BIT_ERRORS_W-1:0]                 bit_errors,
    input logic                                    list_select,
    input logic [        RS_T-1:0]                 list_valid,
    input logic [        RS_T-1:0][POSITION_W-1:0] list_position,
    input logic [        RS_T-1:0][     SYM_W-1:0] list_value
);

  localparam int LATENCY = AT_RESULT - AT_KEY;
  localparam int MIN_SPACING = CW_WORDS;
  localparam int HOLD_W = $clog2(LIST_HOLD + 1);

  logic               started_q = 1'b0;  // a reset has been seen
  logic [LATENCY-1:0] pending_q;  // bit d: a key d + 1 cycles ago, no reset since
  logic [ HOLD_W-1:0] hold_q;  // cycles of list hold left
  logic               selected_q;  // a result since the last reset
  logic               last_select_q;

  always_ff @(posedge clk) begin
    started_q <= started_q | ~rst_n;
    if (!rst_n) begin
      pending_q <= '0;
      hold_q <= '0;
      selected_q <= 1'b0;
    end else begin
      pending_q <= {pending_q[LATENCY-2:0], key_valid};
      if (result_valid) begin
        hold_q <= HOLD_W'(LIST_HOLD);
        selected_q <= 1'b1;
        last_select_q <= list_select;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // Entries are packed from entry 0 in codeword order, below RS_N.
  function automatic logic list_well_formed(input logic [RS_T-1:0] valid,
                                            input logic [RS_T-1:0][POSITION_W-1:0] position);
    logic well_formed;
    well_formed = (valid & (valid + 1'b1)) == '0;
    for (int s = 0; s < RS_T; s++) begin
      if (valid[s] && position[s] >= POSITION_W'(RS_N)) begin
        well_formed = 1'b0;
      end
      if (s > 0 && valid[s] && position[s] <= position[s-1]) begin
        well_formed = 1'b0;
      end
    end
    return well_formed;
  endfunction

  // TIMING
  a_result_timing :
  assert property (@(posedge clk) started_q |-> result_valid == pending_q[LATENCY-1])
  else
    $error(
        "result valid %0d, a key %0d cycles earlier gives %0d",
        result_valid,
        LATENCY,
        pending_q[LATENCY-1]
    );

  a_key_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |=> !key_valid [* MIN_SPACING - 1])
  else $error("keys closer than %0d cycles", MIN_SPACING);

  // LIST HOLD
  // A result 17 cycles after the last one replaces the list view in the
  // last cycle of the hold, because the interface carries one list.
  a_list_hold :
  assert property (@(posedge clk) started_q && rst_n && hold_q != '0 && !result_valid |-> $stable(
      list_valid
  ) && $stable(
      list_position
  ) && $stable(
      list_value
  ) && $stable(
      list_select
  ))
  else $error("list changed %0d cycles into its hold", LIST_HOLD + 1 - int'(hold_q));

  a_list_changes_with_result :
  assert property (@(posedge clk) started_q && $past(
      rst_n
  ) && !result_valid |-> $stable(
      list_valid
  ) && $stable(
      list_select
  ))
  else $error("list valid bits changed without a result");

  a_list_cleared_by_reset :
  assert property (@(posedge clk) !rst_n |=> list_valid == '0)
  else $error("list entries valid after rst_n");

  a_first_list :
  assert property (@(posedge clk) started_q && rst_n && result_valid && !selected_q |->
      list_select == 1'b0)
  else $error("first result after rst_n on list 1");

  a_lists_alternate :
  assert property (@(posedge clk) started_q && rst_n && result_valid && selected_q |->
      list_select != last_select_q)
  else $error("two results in a row on list %0d", list_select);

  // LIST CONTENTS
  a_uncorrectable_empty :
  assert property (@(posedge clk) started_q && result_valid && !correctable |->
      list_valid == '0 && errors == '0 && bit_errors == '0)
  else
    $error(
        "uncorrectable result with %0d errors, %0d bit errors, list %b",
        errors,
        bit_errors,
        list_valid
    );

  a_list_count :
  assert property (@(posedge clk) started_q && result_valid |-> $countones(
      list_valid
  ) == int'(errors))
  else $error("%0d list entries for %0d errors", $countones(list_valid), errors);

  a_list_well_formed :
  assert property (@(posedge clk) started_q && result_valid |-> list_well_formed(
      list_valid, list_position
  ))
  else $error("list entries not packed in codeword order below %0d", RS_N);

  a_bit_errors_bound :
  assert property (@(posedge clk) started_q && result_valid |->
      int'(bit_errors) <= SYM_W * int'(errors))
  else $error("%0d bit errors in %0d symbols", bit_errors, errors);

endmodule

bind tme_rsfec_chien tme_rsfec_chien_checker u_chien_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .key_valid    (key.valid),
    .result_valid (result.valid),
    .correctable  (result.correctable),
    .errors       (result.errors),
    .bit_errors   (result.bit_errors),
    .list_select  (result.list_select),
    .list_valid   (result.list_valid),
    .list_position(result.list_position),
    .list_value   (result.list_value)
);
