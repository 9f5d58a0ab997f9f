// One systolic lane of add-compare-select engines, one trellis stage per cycle.
module tme_mlse_lane
  import tme_mlse_pkg::*;
#(
    parameter  int ADC_W      = 8,
    parameter  int MLSE_BLOCK = 50,
    parameter  int MLSE_ACQ   = 16,
    parameter  int MLSE_TB    = 16,
    localparam int Y_W        = ADC_W + 4,
    localparam int WIN        = MLSE_ACQ + MLSE_BLOCK + MLSE_TB
) (
    input logic clk,
    input logic rst_n,

    input logic                                    launch_valid,
    input logic                                    launch_pam4,
    input logic [BANK_W-1:0]                       launch_bank,
    input logic [   WIN-1:0][    Y_W-1:0]          launch_window,
    input logic [ BANKS-1:0][ENTRIES-1:0][Y_W-1:0] banks,

    output logic                     done_valid,
    output symbol_t [MLSE_BLOCK-1:0] done_decision
);

  localparam int BLOCK_FIRST = MLSE_ACQ;
  localparam int TRACE_FIRST = MLSE_ACQ + MLSE_BLOCK;

  // ENGINE 0 START
  // Stage 0 waits two cycles for the branch metrics of its symbol.
  logic [1:0] lead_valid;
  logic [1:0] lead_pam4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_valid <= '0;
    end else begin
      lead_valid <= {lead_valid[0], launch_valid};
    end
  end

  always_ff @(posedge clk) begin
    lead_pam4 <= {lead_pam4[0], launch_pam4};
  end

  // ENGINE CHAIN
  // Each engine registers its path metrics, and the next engine takes them
  // with the following symbol's branch metrics.
  logic        [WIN-1:0] stage_valid;
  logic        [WIN-1:0] stage_pam4;
  metric_set_t [WIN-1:0] stage_metric;
  branch_set_t [WIN-1:0] stage_branch;

  // STAGES
  for (genvar s = 0; s < WIN; s++) begin : g_stage
    logic        [ WIN-s-1:0][Y_W-1:0] row;  // window symbols s and later
    logic        [BANK_W-1:0]          row_bank;
    logic                              row_pam4;
    logic                              enter_valid;
    logic                              enter_pam4;
    metric_set_t                       enter_metric;
    metric_set_t                       metric_next;
    // The acquisition stages and the first block stage keep no survivors.
    /* verilator lint_off UNUSEDSIGNAL */
    symbol_t     [STATES-1:0]          survivor;
    /* verilator lint_on UNUSEDSIGNAL */

    // SKEW BUFFER
    if (s == 0) begin : g_row_launch
      assign row = launch_window;
      assign row_bank = launch_bank;
      assign row_pam4 = launch_pam4;
    end else begin : g_row_shift
      always_ff @(posedge clk) begin
        row <= g_stage[s-1].row[WIN-s:1];
        row_bank <= g_stage[s-1].row_bank;
        row_pam4 <= g_stage[s-1].row_pam4;
      end
    end

    // BRANCH METRICS
    tme_mlse_metric #(
        .ADC_W(ADC_W)
    ) u_metric (
        .clk   (clk),
        .symbol(row[0]),
        .pam4  (row_pam4),
        .bank  (row_bank),
        .banks (banks),
        .branch(stage_branch[s])
    );

    // ADD-COMPARE-SELECT
    // Every window starts from equal, zero path metrics.
    if (s == 0) begin : g_enter_launch
      assign enter_valid  = lead_valid[1];
      assign enter_pam4   = lead_pam4[1];
      assign enter_metric = '0;
    end else begin : g_enter_chain
      assign enter_valid  = stage_valid[s-1];
      assign enter_pam4   = stage_pam4[s-1];
      assign enter_metric = stage_metric[s-1];
    end

    tme_mlse_acs u_acs (
        .pam4      (enter_pam4),
        .metric_in (enter_metric),
        .branch    (stage_branch[s]),
        .metric_out(metric_next),
        .survivor  (survivor)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[s] <= 1'b0;
      end else begin
        stage_valid[s] <= enter_valid;
      end
    end

    always_ff @(posedge clk) begin
      stage_pam4[s]   <= enter_pam4;
      stage_metric[s] <= metric_next;
    end

    // SURVIVORS
    // Inside the block the paths are exchanged and grow by one decision per
    // stage. A path ends in its own state, so that last decision is never
    // stored. In the traceback stages the paths stay put and only the state
    // that each survivor passed at the last block stage is exchanged.
    if (s > BLOCK_FIRST && s < TRACE_FIRST) begin : g_block
      localparam int LENGTH = s - BLOCK_FIRST;
      symbol_t [STATES-1:0][LENGTH-1:0] path_q;

      for (genvar j = 0; j < STATES; j++) begin : g_path
        if (LENGTH == 1) begin : g_first
          always_ff @(posedge clk) begin
            path_q[j] <= survivor[j];
          end
        end else begin : g_grow
          always_ff @(posedge clk) begin
            path_q[j] <= {survivor[j], g_stage[s-1].g_block.path_q[survivor[j]]};
          end
        end
      end
    end else if (s >= TRACE_FIRST) begin : g_trace
      symbol_t [STATES-1:0][MLSE_BLOCK-2:0] path_q;
      symbol_t [STATES-1:0]                 origin_q;

      if (s == TRACE_FIRST) begin : g_first
        always_ff @(posedge clk) begin
          path_q   <= g_stage[s-1].g_block.path_q;
          origin_q <= survivor;
        end
      end else begin : g_follow
        always_ff @(posedge clk) begin
          path_q <= g_stage[s-1].g_trace.path_q;
          for (int j = 0; j < STATES; j++) begin
            origin_q[j] <= g_stage[s-1].g_trace.origin_q[survivor[j]];
          end
        end
      end
    end
  end

  // READOUT
  // The best final state picks its origin at the last block stage, which is
  // the last decision of the block, and that state's path holds the others.
  logic    [STATES-1:0] best;
  symbol_t              origin;

  assign best   = pick_lowest(stage_metric[WIN-1], active_states(stage_pam4[WIN-1]));
  assign origin = g_stage[WIN-1].g_trace.origin_q[encode_state(best)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= stage_valid[WIN-1];
    end
  end

  always_ff @(posedge clk) begin
    done_decision <= {origin, g_stage[WIN-1].g_trace.path_q[origin]};
  end

endmodule
