// Pipelined Sklansky prefix that composes the per-symbol decision maps of a word.
module tme_dfe_prefix #(
    parameter int P      = 100,
    parameter int STAGES = 3
) (
    input logic clk,

    input  logic [P-1:0][7:0] map_in,  // decision before symbol k to decision k
    output logic [P-1:0][7:0] map_out  // decision before symbol 0 to decision k
);

  localparam int SYMBOL_W = 2;
  localparam int HYPOTHESES = 4;
  localparam int MAP_W = HYPOTHESES * SYMBOL_W;
  localparam int LEVELS = $clog2(P);

  // PARAMETER CHECKS
  if (P < 2 || P > tme_pkg::MAX_P) begin : g_bad_p
    $error("P must be in 2 to 128");
  end
  if (STAGES < 1) begin : g_bad_stages
    $error("STAGES must be at least 1");
  end

  // Stage s holds levels first_level(s) up to first_level(s + 1) - 1, which
  // spreads the levels as evenly as they go (3, 2, 2 for seven levels).
  function automatic int first_level(input int stage);
    return (stage * LEVELS + STAGES - 1) / STAGES;
  endfunction

  // Entry h of the result is later[earlier[h]].
  function automatic logic [MAP_W-1:0] compose(input logic [MAP_W-1:0] earlier,
                                               input logic [MAP_W-1:0] later);
    logic [MAP_W-1:0] result;
    for (int h = 0; h < HYPOTHESES; h++) begin
      result[h*SYMBOL_W+:SYMBOL_W] = later[earlier[h*SYMBOL_W+:SYMBOL_W]*SYMBOL_W+:SYMBOL_W];
    end
    return result;
  endfunction

  // STAGES
  logic [STAGES:0][P-1:0][MAP_W-1:0] stage_map;

  assign stage_map[0] = map_in;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int FIRST = first_level(s);
    localparam int COUNT = first_level(s + 1) - FIRST;

    logic [COUNT:0][P-1:0][MAP_W-1:0] chain;

    assign chain[0] = stage_map[s];

    // SKLANSKY LEVELS
    // At span 2**l, symbol i with bit l set takes the prefix that ends just
    // below its aligned group of 2**(l+1). Missing upper symbols of a P that
    // is not a power of two simply drop out.
    for (genvar j = 0; j < COUNT; j++) begin : g_level
      localparam int SPAN = 1 << (FIRST + j);
      for (genvar i = 0; i < P; i++) begin : g_symbol
        if (((i / SPAN) % 2) == 1) begin : g_compose
          assign chain[j+1][i] = compose(chain[j][(i/SPAN)*SPAN-1], chain[j][i]);
        end else begin : g_pass
          assign chain[j+1][i] = chain[j][i];
        end
      end
    end

    always_ff @(posedge clk) begin
      stage_map[s+1] <= chain[COUNT];
    end
  end

  assign map_out = stage_map[STAGES];

endmodule
