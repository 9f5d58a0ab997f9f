// Proof stand-in for the add-compare-select that makes every survivor the previous stage's label.
module tme_mlse_acs
  import tme_mlse_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     pam4,
    input  metric_set_t              metric_in,
    input  branch_set_t              branch,
    /* verilator lint_on UNUSEDSIGNAL */
    output metric_set_t              metric_out,
    output symbol_t     [STATES-1:0] survivor
);

  // All four paths then hold the labels of the block stages, and the
  // traceback returns them in stage order whatever the final state.
  always_comb begin
    for (int j = 0; j < STATES; j++) begin
      metric_out[j] = PM_W'(branch[0][1:0]);
      survivor[j]   = metric_in[0][1:0];
    end
  end

endmodule
