// Add-compare-select of one trellis stage over the four states.
module tme_mlse_acs
  import tme_mlse_pkg::*;
(
    input  logic                     pam4,
    input  metric_set_t              metric_in,
    input  branch_set_t              branch,
    output metric_set_t              metric_out,
    output symbol_t     [STATES-1:0] survivor
);

  logic        [STATES-1:0] active;
  logic                     all_high;
  metric_set_t              metric;

  assign active = active_states(pam4);

  // NORMALIZATION
  always_comb begin
    all_high = 1'b1;
    for (int i = 0; i < STATES; i++) begin
      all_high &= !active[i] || metric_in[i][PM_W-1];
    end
    for (int i = 0; i < STATES; i++) begin
      metric[i] = metric_in[i];
      if (all_high) metric[i][PM_W-1] = 1'b0;
    end
  end

  // ADD, COMPARE, SELECT
  // The spread bound keeps every candidate at or below 4093, so the sums are
  // PM_W bits wide and never wrap.
  for (genvar j = 0; j < STATES; j++) begin : g_state
    metric_set_t              candidate;
    logic        [STATES-1:0] pick;

    always_comb begin
      for (int i = 0; i < STATES; i++) begin
        candidate[i] = metric[i] + PM_W'(branch[i*STATES+j]);
      end
    end

    assign pick = pick_lowest(candidate, active);

    always_comb begin
      metric_out[j] = '0;
      for (int i = 0; i < STATES; i++) begin
        if (pick[i]) metric_out[j] |= candidate[i];
      end
    end

    assign survivor[j] = encode_state(pick);
  end

endmodule
