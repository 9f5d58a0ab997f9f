// Pipelined binary adder tree with two adder levels per register stage.
module tme_ffe_tree #(
    parameter int N     = 31,
    parameter int IN_W  = 20,
    parameter int OUT_W = 25
) (
    input  logic                     clk,
    input  logic        [N*IN_W-1:0] operands,
    output logic signed [ OUT_W-1:0] total
);

  localparam int DEPTH = (N > 1) ? $clog2(N) : 1;

  function automatic int nodes_at(input int level);
    return (N + (1 << level) - 1) >> level;
  endfunction

  // LEVELS
  // Level 0 holds the operands. Every second level and the root are registered.
  for (genvar level = 0; level <= DEPTH; level++) begin : g_level
    localparam int COUNT = nodes_at(level);
    localparam bit REGISTERED = (level > 0) && ((level % 2 == 0) || (level == DEPTH));

    logic signed [OUT_W-1:0] node[COUNT];

    for (genvar i = 0; i < COUNT; i++) begin : g_node
      logic signed [OUT_W-1:0] value;

      if (level == 0) begin : g_leaf
        assign value = OUT_W'(signed'(operands[i*IN_W+:IN_W]));
      end else if (2 * i + 1 < nodes_at(level - 1)) begin : g_add
        assign value = g_level[level-1].node[2*i] + g_level[level-1].node[2*i+1];
      end else begin : g_pass
        assign value = g_level[level-1].node[2*i];
      end

      if (REGISTERED) begin : g_reg
        always_ff @(posedge clk) begin
          node[i] <= value;
        end
      end else begin : g_wire
        assign node[i] = value;
      end
    end
  end

  assign total = g_level[DEPTH].node[0];

endmodule
