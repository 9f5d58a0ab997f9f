// Position of the highest set bit, found by a balanced tree.
module tme_slicer_prbs_first #(
    parameter int N       = 8,
    parameter int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] vector,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  localparam int LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int LEAVES = 1 << LEVELS;

  // Heap order as in the sum tree. A node's index counts from the low end of its span.
  logic [2*LEAVES-1:1]              node_found;
  logic [2*LEAVES-1:1][INDEX_W-1:0] node_index;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < N) begin : g_bit
      assign node_found[LEAVES+leaf] = vector[leaf];
    end else begin : g_pad
      assign node_found[LEAVES+leaf] = 1'b0;
    end
    assign node_index[LEAVES+leaf] = '0;
  end

  for (genvar n = 1; n < LEAVES; n++) begin : g_node
    localparam int HEIGHT = LEVELS - $clog2(n + 1) + 1;  // levels below this node
    localparam logic [INDEX_W-1:0] HALF = INDEX_W'(1 << (HEIGHT - 1));

    assign node_found[n] = node_found[2*n] || node_found[2*n+1];
    assign node_index[n] = node_found[2*n+1] ? (node_index[2*n+1] | HALF) : node_index[2*n];
  end

  assign found = node_found[1];
  assign index = node_index[1];

endmodule
