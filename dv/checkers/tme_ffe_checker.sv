// Assertions on the FFE pipeline, coefficient banks and overlap.
module tme_ffe_checker #(
    parameter int P      = 100,
    parameter int NTAPS  = 31,
    parameter int ADC_W  = 8,
    parameter int COEF_W = 12,
    parameter int SPS    = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input tme_pkg::tag_t in_tag,
    input logic out_valid,
    input tme_pkg::tag_t out_tag,
    input logic [P*(ADC_W+4)-1:0] out_data,
    input logic [NTAPS-1:0][COEF_W-1:0] active_bank,
    input logic pending_full,
    input logic accept,
    input logic swap,
    input logic [4:0] nact,
    input logic [$clog2(tme_pkg::decision_delay(NTAPS, SPS)+1)-1:0] cursor,
    input logic [(NTAPS-1+tme_pkg::decision_delay(NTAPS, SPS))*ADC_W-1:0] history
);

  localparam int LATENCY = tme_pkg::AT_DFE_IN - tme_pkg::AT_FFE_IN;
  localparam int DS = tme_pkg::decision_delay(NTAPS, SPS);

  function automatic logic [NTAPS-1:0][COEF_W-1:0] above_nact(
      input logic [NTAPS-1:0][COEF_W-1:0] bank, input logic [4:0] count);
    logic [NTAPS-1:0][COEF_W-1:0] taps;
    for (int j = 0; j < NTAPS; j++) begin
      taps[j] = (5'(j) >= count) ? bank[j] : '0;
    end
    return taps;
  endfunction

  // The FFE writes the point of its coefficients into the tag.
  function automatic tme_pkg::tag_t without_point(input tme_pkg::tag_t tag);
    tme_pkg::tag_t result = tag;
    result.point = '0;
    return result;
  endfunction

  // A bank may change after a block start at the input or after reset
  logic swap_allowed;

  always_ff @(posedge clk) begin
    swap_allowed <= !rst_n || (in_valid && in_tag.block_start);
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PIPELINE
  a_latency :
  assert property (in_valid |-> ##LATENCY out_valid);
  a_no_extra_word :
  assert property (out_valid |-> $past(in_valid, LATENCY));
  a_tag_follows :
  assert property (out_valid |-> without_point(out_tag) == without_point($past(in_tag, LATENCY)));
  a_output_known :
  assert property (out_valid |-> !$isunknown(out_data));

  // BANKS
  a_inactive_taps_zero :
  assert property (above_nact(active_bank, nact) == '0);
  a_bank_moves_at_block_start :
  assert property ($changed(active_bank) |-> swap_allowed);
  a_flag_drops_pending :
  assert property (in_valid && in_tag.flag |=> !pending_full);
  a_swap_empties_pending :
  assert property (swap && !accept |=> !pending_full);
  a_publish_fills_pending :
  assert property (accept && !(in_valid && in_tag.flag) |=> pending_full);

  // CONFIGURATION
  a_nact_legal :
  assert property (nact >= 5 && int'(nact) <= NTAPS);
  a_cursor_legal :
  assert property (int'(cursor) <= DS && 5'(cursor) < nact);

  // RESET
  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> history == '0 && !pending_full && !out_valid);

endmodule

bind tme_ffe tme_ffe_checker #(
    .P     (P),
    .NTAPS (NTAPS),
    .ADC_W (ADC_W),
    .COEF_W(COEF_W),
    .SPS   (SPS)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .in_tag      (in.tag),
    .out_valid   (out.valid),
    .out_tag     (out.tag),
    .out_data    (out.data),
    .active_bank (active_q),
    .pending_full(pending_full_q),
    .accept      (accept),
    .swap        (swap),
    .nact        (nact_q),
    .cursor      (cursor_q),
    .history     (history_q)
);
