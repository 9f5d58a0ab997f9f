// Sum of the per-symbol terms of a word, with a register stage of group sums.
module tme_cdr_tree #(
    parameter int N      = 100,
    parameter int IN_W   = 8,
    parameter int OUT_W  = 16,
    parameter bit SIGNED = 1'b0,
    parameter int GROUP  = 16
) (
    input  logic                       clk,
    input  logic [    N-1:0][IN_W-1:0] operand,
    output logic [OUT_W-1:0]           sum
);

  localparam int GROUPS = (N + GROUP - 1) / GROUP;

  function automatic logic [OUT_W-1:0] extend(input logic [IN_W-1:0] value);
    if (SIGNED) begin
      return OUT_W'(signed'(value));
    end
    return OUT_W'(value);
  endfunction

  // GROUP SUMS
  logic [GROUPS-1:0][OUT_W-1:0] partial;
  logic [GROUPS-1:0][OUT_W-1:0] partial_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      partial[g] = '0;
      for (int i = g * GROUP; i < (g + 1) * GROUP && i < N; i++) begin
        partial[g] = partial[g] + extend(operand[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    partial_q <= partial;
  end

  // WORD SUM
  always_comb begin
    sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      sum = sum + partial_q[g];
    end
  end

endmodule
