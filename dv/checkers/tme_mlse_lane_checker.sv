// Assertions of one MLSE lane: path-metric range and the engine chain.
module tme_mlse_lane_checker #(
    parameter  int WIN  = 82,
    localparam int PM_W = tme_mlse_pkg::PM_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                lead_valid,
    input logic                      [WIN-1:0] stage_valid,
    input logic                      [WIN-1:0] stage_pam4,
    input tme_mlse_pkg::metric_set_t [WIN-1:0] stage_metric,
    input tme_mlse_pkg::branch_set_t [WIN-1:0] stage_branch
);

  localparam int LIMIT = 4093;

  // Candidate sums recomputed wide, after the normalization of each stage
  function automatic int largest_candidate(input tme_mlse_pkg::metric_set_t metric,
                                           input tme_mlse_pkg::branch_set_t branch,
                                           input logic pam4);
    logic [3:0] active;
    logic       all_high;
    int         start;
    int         largest;
    active   = tme_mlse_pkg::active_states(pam4);
    all_high = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (active[i] && !metric[i][PM_W-1]) all_high = 1'b0;
    end
    largest = 0;
    for (int i = 0; i < 4; i++) begin
      if (!active[i]) continue;
      start = int'(metric[i]) - ((all_high) ? 2048 : 0);
      for (int j = 0; j < 4; j++) begin
        if (start + int'(branch[4*i+j]) > largest) largest = start + int'(branch[4*i+j]);
      end
    end
    return largest;
  endfunction

  // ENGINE CHAIN
  // Windows in flight move one engine per cycle whatever the input does.
  logic [WIN-1:0] advanced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advanced <= '0;
    end else begin
      advanced <= {stage_valid[WIN-2:0], lead_valid};
    end
  end

  a_chain_advance :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid == advanced)
  else $error("MLSE engine chain did not advance");

  // PATH METRIC RANGE
  for (genvar s = 0; s < WIN; s++) begin : g_stage
    for (genvar j = 0; j < 4; j++) begin : g_state
      a_metric_range :
      assert property (@(posedge clk) disable iff (!rst_n)
                       stage_valid[s] |-> int'(stage_metric[s][j]) <= LIMIT)
      else $error("MLSE path metric above %0d at stage %0d", LIMIT, s);
    end

    if (s > 0) begin : g_candidate
      a_candidate_range :
      assert property (@(posedge clk) disable iff (!rst_n) stage_valid[s-1] |-> largest_candidate(
          stage_metric[s-1], stage_branch[s], stage_pam4[s-1]
      ) <= LIMIT)
      else $error("MLSE candidate sum above %0d at stage %0d", LIMIT, s);
    end
  end

endmodule

bind tme_mlse_lane tme_mlse_lane_checker #(
    .WIN(WIN)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .lead_valid  (lead_valid[1]),
    .stage_valid (stage_valid),
    .stage_pam4  (stage_pam4),
    .stage_metric(stage_metric),
    .stage_branch(stage_branch)
);
