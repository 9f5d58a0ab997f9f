// Balanced adder tree over unsigned or two's complement operands.
module tme_slicer_sum_tree #(
    parameter int N      = 8,
    parameter int IN_W   = 1,
    parameter bit SIGNED = 1'b0,
    parameter int OUT_W  = $clog2(N * ((1 << IN_W) - 1) + 1)
) (
    input  logic [    N-1:0][IN_W-1:0] operand,
    output logic [OUT_W-1:0]           sum
);

  localparam int LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int LEAVES = 1 << LEVELS;

  // Heap order: node n adds nodes 2n and 2n+1, the leaves sit at LEAVES and up.
  logic [2*LEAVES-1:1][OUT_W-1:0] node;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf >= N) begin : g_pad
      assign node[LEAVES+leaf] = '0;
    end else if (SIGNED) begin : g_signed
      assign node[LEAVES+leaf] = OUT_W'($signed(operand[leaf]));
    end else begin : g_unsigned
      assign node[LEAVES+leaf] = OUT_W'(operand[leaf]);
    end
  end

  for (genvar n = 1; n < LEAVES; n++) begin : g_node
    assign node[n] = node[2*n] + node[2*n+1];
  end

  assign sum = node[1];

endmodule
