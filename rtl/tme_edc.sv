// Adaptive receive equalizer for one IM/DD lane.
module tme_edc #(
    parameter int P       = 100,
    parameter int NTAPS   = 31,
    parameter int ADC_W   = 8,
    parameter int COEF_W  = 12,
    parameter int SPS     = 1,
    parameter int MAX_POS = 8,
    parameter int BUILD   = tme_pkg::BUILD_DFE,

    parameter int MLSE_BLOCK = tme_pkg::MLSE_BLOCK_DEFAULT,
    parameter int MLSE_ACQ   = tme_pkg::MLSE_ACQ_DEFAULT,
    parameter int MLSE_TB    = tme_pkg::MLSE_TB_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,

    output logic [2*P-1:0] rx_bits,
    output logic           rx_valid,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic los,
    output logic irq,

    output logic                   obs_early_valid,
    output logic [P*SPS*ADC_W-1:0] obs_early_samples,
    output logic                   obs_valid,
    output logic [P*SPS*ADC_W-1:0] obs_samples,
    output logic [        2*P-1:0] obs_decisions,
    output logic                   obs_pam4
);

  localparam int NS = P * SPS;
  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;

  // PARAMETER CHECKS
  if (P < 8 || P > tme_pkg::MAX_P || (P % 2) != 0) begin : g_bad_p
    $error("P must be even and in 8 to 128");
  end
  if (NTAPS < 5 || NTAPS > tme_pkg::MAX_NTAPS) begin : g_bad_ntaps
    $error("NTAPS must be in 5 to 31");
  end
  if (ADC_W < 6 || ADC_W > 8) begin : g_bad_adc_w
    $error("ADC_W must be in 6 to 8");
  end
  if (COEF_W < 8 || COEF_W > 12) begin : g_bad_coef_w
    $error("COEF_W must be in 8 to 12");
  end
  if (SPS < 1 || SPS > 2) begin : g_bad_sps
    $error("SPS must be 1 or 2");
  end
  if (MAX_POS < 1 || MAX_POS > tme_pkg::MAX_POS_BUILT) begin : g_bad_max_pos
    $error("MAX_POS must be in 1 to 8");
  end
  if (BUILD != tme_pkg::BUILD_DFE && BUILD != tme_pkg::BUILD_MLSE) begin : g_bad_build
    $error("BUILD must be DFE or MLSE");
  end
  if (BUILD == tme_pkg::BUILD_MLSE) begin : g_mlse_checks
    if (MLSE_BLOCK < 2 || MLSE_BLOCK > P || (P % MLSE_BLOCK) != 0) begin : g_bad_block
      $error("MLSE_BLOCK must be in 2 to P and divide P");
    end
    if (MLSE_ACQ < 1 || MLSE_ACQ > 32) begin : g_bad_acq
      $error("MLSE_ACQ must be in 1 to 32");
    end
    if (MLSE_TB < 1 || MLSE_TB > 32) begin : g_bad_tb
      $error("MLSE_TB must be in 1 to 32");
    end
  end

  // UNIT CONNECTIONS
  tme_cfg_if cfg ();
  tme_train_if train_status ();
  tme_word_if #(
      .LANES (NS),
      .LANE_W(ADC_W)
  ) sample_word ();
  tme_word_if #(
      .LANES (P),
      .LANE_W(Y_W)
  ) ffe_word ();
  tme_decision_if #(
      .P  (P),
      .X_W(X_W)
  ) decision_word ();
  tme_error_if #(
      .P  (P),
      .Y_W(Y_W)
  ) error_word ();
  tme_coef_if #(
      .NTAPS (NTAPS),
      .COEF_W(COEF_W)
  ) coef_publish ();
  tme_level_if #(.Y_W(Y_W)) level_publish ();
  tme_table_if #(.Y_W(Y_W)) table_publish ();
  tme_thr_if #(.Y_W(Y_W)) thr_publish ();
  tme_mon_if monitor ();
  tme_hist_if histogram ();

  // REGISTERS AND COMMIT
  tme_mon_csr #(
      .P         (P),
      .NTAPS     (NTAPS),
      .ADC_W     (ADC_W),
      .COEF_W    (COEF_W),
      .SPS       (SPS),
      .MAX_POS   (MAX_POS),
      .BUILD     (BUILD),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_mon_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .adc_valid(adc_valid),
      .los      (los),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .cfg      (cfg),
      .coef     (coef_publish),
      .level    (level_publish),
      .table_bus(table_publish),
      .thr      (thr_publish),
      .train    (train_status),
      .err      (error_word),
      .mon      (monitor),
      .hist     (histogram),
      .samples  (sample_word)
  );

  // INGRESS
  tme_ingress #(
      .P    (P),
      .ADC_W(ADC_W),
      .SPS  (SPS)
  ) u_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .cfg      (cfg),
      .out      (sample_word),
      .los      (los)
  );

  // EARLY OBSERVATION
  logic early_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid_q <= 1'b0;
    end else begin
      early_valid_q <= sample_word.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_word.valid) begin
      obs_early_samples <= sample_word.data;
    end
  end

  // Both valids drop in the first cycle of rst_n, as rx_valid does.
  assign obs_early_valid = early_valid_q && rst_n;

  // FFE
  tme_ffe #(
      .P     (P),
      .NTAPS (NTAPS),
      .ADC_W (ADC_W),
      .COEF_W(COEF_W),
      .SPS   (SPS)
  ) u_ffe (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (sample_word),
      .coef   (coef_publish),
      .out  (ffe_word)
  );

  // DECISION UNIT
  if (BUILD == tme_pkg::BUILD_DFE) begin : g_dfe
    tme_dfe #(
        .P    (P),
        .ADC_W(ADC_W)
    ) u_dfe (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .in   (ffe_word),
        .level(level_publish),
        .thr  (thr_publish),
        .out  (decision_word)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic                        unused_table_valid;  // the table publish has no sink here
    logic [tme_pkg::EPOCH_W-1:0] unused_table_epoch;
    logic [                 2:0] unused_table_point;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_table_valid = table_publish.valid;
    assign unused_table_epoch = table_publish.epoch;
    assign unused_table_point = table_publish.point;
  end else begin : g_mlse
    tme_mlse #(
        .P         (P),
        .ADC_W     (ADC_W),
        .MLSE_BLOCK(MLSE_BLOCK),
        .MLSE_ACQ  (MLSE_ACQ),
        .MLSE_TB   (MLSE_TB)
    ) u_mlse (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .in           (ffe_word),
        .table_publish(table_publish),
        .out          (decision_word)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic [tme_pkg::EPOCH_W-1:0] unused_thr_epoch;  // no unit takes the thresholds by epoch here
    // verilator lint_on UNUSEDSIGNAL

    assign unused_thr_epoch = thr_publish.epoch;
  end

  // SLICER
  tme_slicer #(
      .P    (P),
      .ADC_W(ADC_W),
      .BUILD(BUILD)
  ) u_slicer (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in      (decision_word),
      .level   (level_publish),
      .err     (error_word),
      .thr     (thr_publish),
      .train   (train_status),
      .mon     (monitor),
      .hist    (histogram),
      .rx_bits (rx_bits),
      .rx_valid(rx_valid)
  );

  // ADAPTATION
  logic decided_valid;

  tme_adapt #(
      .P         (P),
      .NTAPS     (NTAPS),
      .ADC_W     (ADC_W),
      .COEF_W    (COEF_W),
      .SPS       (SPS),
      .MAX_POS   (MAX_POS),
      .BUILD     (BUILD),
      .MLSE_BLOCK(MLSE_BLOCK),
      .MLSE_ACQ  (MLSE_ACQ),
      .MLSE_TB   (MLSE_TB)
  ) u_adapt (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .samples      (sample_word),
      .err          (error_word),
      .coef         (coef_publish),
      .level        (level_publish),
      .table_publish(table_publish),
      .obs_valid    (decided_valid),
      .obs_samples  (obs_samples),
      .obs_decisions(obs_decisions),
      .obs_pam4     (obs_pam4)
  );

  assign obs_valid = decided_valid && rst_n;

endmodule
