// The levels carried with each DFE word against the slicer's own level targets.
module tme_slicer_level_checker #(
    parameter int Y_W   = 12,
    parameter int BUILD = tme_pkg::BUILD_DFE
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic [3:0][Y_W-1:0] word_level,
    input logic [3:0][Y_W-1:0] level_now
);

  if (BUILD == tme_pkg::BUILD_DFE) begin : g_dfe
    a_word_level :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> word_level == level_now)
    else $error("DFE word levels %h differ from the slicer levels %h", word_level, level_now);
  end

endmodule

bind tme_slicer tme_slicer_level_checker #(
    .Y_W  (ADC_W + 4),
    .BUILD(BUILD)
) u_level_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in.valid),
    .word_level(in.level),
    .level_now (level_now)
);
