// Four-state Viterbi detector over windowed MLSE blocks, the decision unit of the MLSE build.
module tme_mlse
  import tme_mlse_pkg::*;
#(
    parameter int P          = 100,
    parameter int ADC_W      = 8,
    parameter int MLSE_BLOCK = 50,
    parameter int MLSE_ACQ   = 16,
    parameter int MLSE_TB    = 16
) (
    input logic clk,
    input logic rst_n,

    tme_cfg_if.sink        cfg,
    tme_word_if.sink       in,
    tme_table_if.sink      table_publish,
    tme_decision_if.source out
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam int NB = (MLSE_BLOCK > 0) ? P / MLSE_BLOCK : 1;
  localparam int WIN = window_length(MLSE_BLOCK, MLSE_ACQ, MLSE_TB);
  localparam int WL = wait_words(P, MLSE_TB);
  // A bank has at most as many holders as the word FIFO has entries.
  localparam int HOLD_W = $clog2(WL + WIN + 5) + 1;

  // PARAMETER CHECKS
  if (P < 8 || P > tme_pkg::MAX_P || (P % 2) != 0) begin : g_bad_p
    $error("P must be even and in 8 to 128");
  end
  if (ADC_W < 6 || ADC_W > 8) begin : g_bad_adc_w
    $error("ADC_W must be in 6 to 8");
  end
  if (MLSE_BLOCK < 2 || MLSE_BLOCK > P || (P % MLSE_BLOCK) != 0) begin : g_bad_block
    $error("MLSE_BLOCK must divide P and be in 2 to P");
  end
  if (MLSE_ACQ < 1 || MLSE_ACQ > 32) begin : g_bad_acq
    $error("MLSE_ACQ must be in 1 to 32");
  end
  if (MLSE_TB < 1 || MLSE_TB > 32) begin : g_bad_tb
    $error("MLSE_TB must be in 1 to 32");
  end

  // BANKS
  logic [ BANKS-1:0][ENTRIES-1:0][Y_W-1:0] banks;
  logic [ BANKS-1:0][        2:0]          bank_point;
  logic [ BANKS-1:0]                       bank_published;
  logic [BANK_W-1:0]                       word_bank;
  logic                                    word_pam4;
  logic                                    word_clear;
  logic [BANK_W-1:0]                       out_bank;

  tme_mlse_bank #(
      .P     (P),
      .ADC_W (ADC_W),
      .HOLD_W(HOLD_W)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_valid      (in.valid),
      .in_flag       (in.tag.flag),
      .in_block_start(in.tag.block_start),
      .in_epoch      (in.tag.epoch),
      .table_valid   (table_publish.valid),
      .table_epoch   (table_publish.epoch),
      .table_entry   (table_publish.table_entry),
      .table_point   (table_publish.point),
      .release_valid (out.valid),
      .release_bank  (out_bank),
      .banks         (banks),
      .bank_point    (bank_point),
      .bank_published(bank_published),
      .word_bank     (word_bank),
      .word_pam4     (word_pam4),
      .word_clear    (word_clear)
  );

  // LAUNCH
  logic                               launch_valid;
  logic                               launch_emit;
  logic [NB-1:0]                      launch_pam4;
  logic [NB-1:0][BANK_W-1:0]          launch_bank;
  logic [NB-1:0][   WIN-1:0][Y_W-1:0] launch_window;

  tme_mlse_launch #(
      .P         (P),
      .ADC_W     (ADC_W),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_launch (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in.valid),
      .in_data      (in.data),
      .word_bank    (word_bank),
      .word_pam4    (word_pam4),
      .launch_valid (launch_valid),
      .launch_emit  (launch_emit),
      .launch_pam4  (launch_pam4),
      .launch_bank  (launch_bank),
      .launch_window(launch_window)
  );

  // ENGINE LANES
  logic    [NB-1:0]                 done_valid;
  symbol_t [NB-1:0][MLSE_BLOCK-1:0] done_decision;

  for (genvar r = 0; r < NB; r++) begin : g_lane
    tme_mlse_lane #(
        .ADC_W     (ADC_W),
        .MLSE_BLOCK(MLSE_BLOCK),
        .MLSE_ACQ  (MLSE_ACQ),
        .MLSE_TB   (MLSE_TB)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .launch_valid (launch_valid),
        .launch_pam4  (launch_pam4[r]),
        .launch_bank  (launch_bank[r]),
        .launch_window(launch_window[r]),
        .banks        (banks),
        .done_valid   (done_valid[r]),
        .done_decision(done_decision[r])
    );
  end

  // REORDER AND SLICER INPUTS
  tme_pkg::tag_t                       out_tag;
  symbol_t       [     P-1:0]          out_decision;
  symbol_t                             out_previous;
  logic          [     P-1:0][X_W-1:0] out_slicer_in;
  logic          [STATES-1:0][Y_W-1:0] out_level;
  logic          [       2:0]          out_table_point;
  logic                                out_point_match;
  logic                                out_valid;

  tme_mlse_output #(
      .P         (P),
      .ADC_W     (ADC_W),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in.valid),
      .in_tag         (in.tag),
      .in_data        (in.data),
      .word_bank      (word_bank),
      .word_clear     (word_clear),
      .launch_emit    (launch_emit),
      .done_valid     (done_valid),
      .done_decision  (done_decision),
      .banks          (banks),
      .bank_point     (bank_point),
      .bank_published (bank_published),
      .out_valid      (out_valid),
      .out_tag        (out_tag),
      .out_decision   (out_decision),
      .out_previous   (out_previous),
      .out_slicer_in  (out_slicer_in),
      .out_level      (out_level),
      .out_table_point(out_table_point),
      .out_point_match(out_point_match),
      .out_bank       (out_bank)
  );

  assign out.valid = out_valid;
  assign out.tag = out_tag;
  assign out.decision = out_decision;
  assign out.previous = out_previous;
  assign out.slicer_in = out_slicer_in;
  assign out.level = out_level;
  assign out.feedback = '0;
  assign out.table_point = out_table_point;
  assign out.point_match = out_point_match;

endmodule
