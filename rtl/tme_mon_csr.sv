// Register block, commit sequencer, snapshot readback and monitors of the equalizer.
module tme_mon_csr
  import tme_csr_pkg::*;
#(
    parameter int P          = 100,
    parameter int NTAPS      = 31,
    parameter int ADC_W      = 8,
    parameter int COEF_W     = 12,
    parameter int SPS        = 1,
    parameter int MAX_POS    = 8,
    parameter int BUILD      = tme_pkg::BUILD_DFE,
    parameter int MLSE_BLOCK = tme_pkg::MLSE_BLOCK_DEFAULT,
    parameter int MLSE_ACQ   = tme_pkg::MLSE_ACQ_DEFAULT,
    parameter int MLSE_TB    = tme_pkg::MLSE_TB_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic adc_valid,
    input logic los,

    input  logic [ADDR_W-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [DATA_W-1:0] pwdata,
    input  logic [STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [       2:0] pprot,    // protection is not checked by this slave
    // verilator lint_on UNUSEDSIGNAL
    output logic [DATA_W-1:0] prdata,
    output logic              pready,
    output logic              pslverr,

    output logic irq,

    tme_cfg_if.source cfg,
    tme_coef_if.sink coef,
    tme_level_if.sink level,
    tme_table_if.sink table_bus,
    tme_thr_if.sink thr,
    tme_train_if.sink train,
    tme_error_if.sink err,
    tme_mon_if.sink mon,
    tme_hist_if.monitor hist,
    tme_word_if.sink samples
);

  localparam int Y_W = ADC_W + 4;

  logic                                 write_enable;
  logic                                 write_error;
  logic          [          DATA_W-1:0] read_data;
  logic                                 read_error;

  logic                                 pending;
  logic                                 in_flight;
  logic          [tme_pkg::EPOCH_W-1:0] epoch;
  logic                                 commit_go;
  logic                                 commit_reload_ffe;
  logic                                 commit_reload_lvl;
  tme_pkg::cfg_t                        shadow;
  logic                                 freeze;
  logic                                 dd_now;
  logic                                 take;

  logic          [           IRQ_W-1:0] irq_status;
  logic          [           IRQ_W-1:0] irq_enable;
  logic          [           IRQ_W-1:0] irq_clear;
  logic                                 irq_enable_write;
  logic          [           IRQ_W-1:0] irq_enable_data;

  logic                                 snap_request;
  logic                                 snap_taken;
  logic          [    NTAPS*COEF_W-1:0] snap_coef;
  logic          [    tme_pkg::B_W-1:0] snap_tap;
  logic          [           4*Y_W-1:0] snap_level;
  logic          [           3*Y_W-1:0] snap_thr;
  logic          [          16*Y_W-1:0] snap_table;

  logic                                 snr_done;
  logic                                 snr_valid;
  logic          [        SNR_DB_W-1:0] snr_db;
  logic          [          DATA_W-1:0] snr_signal;
  logic          [          DATA_W-1:0] snr_error;
  logic          [        COUNTERS-1:0] count_load;
  logic          [        COUNTERS-1:0] count_full;
  logic          [        COUNTERS-1:0] count_full_q;
  logic          [        COUNTERS-1:0] count_loaded_q;
  logic                                 counter_event;

  logic                                 level_en;
  logic          [     LEVEL_WIN_W-1:0] level_win;
  logic                                 level_restart;
  logic                                 level_valid;
  logic          [    LEVEL_MEAN_W-1:0] level_mean;

  // APB SLAVE
  tme_csr_apb u_apb (
      .clk         (clk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .write_enable(write_enable),
      .write_error (write_error),
      .read_data   (read_data),
      .read_error  (read_error)
  );

  // REGISTERS
  tme_csr_regs #(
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
  ) u_regs (
      .clk              (clk),
      .presetn          (presetn),
      .rst_n            (rst_n),
      .address          (paddr),
      .write_data       (pwdata),
      .write_strobe     (pstrb),
      .write_enable     (write_enable),
      .write_error      (write_error),
      .read_data        (read_data),
      .read_error       (read_error),
      .pending          (pending),
      .in_flight        (in_flight),
      .epoch            (epoch),
      .los              (los),
      .commit_go        (commit_go),
      .commit_reload_ffe(commit_reload_ffe),
      .commit_reload_lvl(commit_reload_lvl),
      .shadow           (shadow),
      .freeze           (freeze),
      .dd_now           (dd_now),
      .train_locked     (train.locked),
      .train_training   (train.training),
      .prbs_errors      (train.prbs_errors),
      .prbs_bits        (train.prbs_bits),
      .search_point     (train.search_point),
      .search_last      (train.search_last),
      .search_tried     (train.search_tried),
      .search_word      (train.search_word),
      .gear_status      (coef.gear),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .irq_clear        (irq_clear),
      .irq_enable_write (irq_enable_write),
      .irq_enable_data  (irq_enable_data),
      .snap_request     (snap_request),
      .snap_taken       (snap_taken),
      .snap_coef        (snap_coef),
      .snap_tap         (snap_tap),
      .snap_level       (snap_level),
      .snap_thr         (snap_thr),
      .snr_valid        (snr_valid),
      .snr_db           (snr_db),
      .snr_signal       (snr_signal),
      .snr_error        (snr_error),
      .pe_errors        (mon.pe_errors),
      .pe_bits          (mon.pe_bits),
      .counter_saturated(|count_full),
      .count_load       (count_load),
      .count_value      (mon.count_value),
      .hist_hold        (hist.hold),
      .hist_held        (hist.held),
      .hist_data        (hist.data),
      .snap_table       (snap_table),
      .level_en         (level_en),
      .level_win        (level_win),
      .level_restart    (level_restart),
      .level_valid      (level_valid),
      .level_mean       (level_mean)
  );

  assign mon.count_load = count_load;
  assign hist.addr = paddr[HIST_INDEX_W+WORD_LSB-1:WORD_LSB];

  // COMMIT SEQUENCER
  tme_csr_commit #(
      .P      (P),
      .NTAPS  (NTAPS),
      .ADC_W  (ADC_W),
      .COEF_W (COEF_W),
      .MAX_POS(MAX_POS),
      .BUILD  (BUILD)
  ) u_commit (
      .clk        (clk),
      .rst_n      (rst_n),
      .presetn    (presetn),
      .adc_valid  (adc_valid),
      .go         (commit_go),
      .reload_ffe (commit_reload_ffe),
      .reload_lvl (commit_reload_lvl),
      .shadow     (shadow),
      .coef_valid (coef.valid),
      .coef_epoch (coef.epoch),
      .pending    (pending),
      .in_flight  (in_flight),
      .epoch      (epoch),
      .take       (take),
      .block_start(cfg.block_start),
      .block_end  (cfg.block_end),
      .word_epoch (cfg.epoch),
      .active     (cfg.active)
  );

  assign cfg.take   = take;
  assign cfg.freeze = freeze;
  assign cfg.dd_now = dd_now;

  // SNAPSHOT
  tme_csr_snapshot #(
      .NTAPS (NTAPS),
      .COEF_W(COEF_W),
      .Y_W   (Y_W)
  ) u_snapshot (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (snap_request),
      .coef_bus (coef.coef),
      .tap_bus  (level.tap),
      .level_bus(level.level),
      .thr_bus  (thr.thr),
      .table_bus(table_bus.table_entry),
      .taken    (snap_taken),
      .coef     (snap_coef),
      .tap      (snap_tap),
      .level    (snap_level),
      .thr      (snap_thr),
      .table_rb (snap_table)
  );

  // SNR
  localparam tme_pkg::cfg_t ACTIVE_RESET = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);
  localparam logic [3:0][Y_W-1:0] SNR_RESET_LEVEL = {
    ACTIVE_RESET.level[3][Y_W-1:0],
    ACTIVE_RESET.level[2][Y_W-1:0],
    ACTIVE_RESET.level[1][Y_W-1:0],
    ACTIVE_RESET.level[0][Y_W-1:0]
  };

  logic [3:0][Y_W-1:0] snr_level;

  for (genvar l = 0; l < 4; l++) begin : g_snr_level
    assign snr_level[l] = cfg.active.level[l][Y_W-1:0];
  end

  tme_mon_snr #(
      .P          (P),
      .Y_W        (Y_W),
      .RESET_LEVEL(SNR_RESET_LEVEL),
      .RESET_WIN  (ACTIVE_RESET.snr_win),
      .RESET_EN   (ACTIVE_RESET.snr_en)
  ) u_snr (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (err.valid),
      .word_flag   (err.tag.flag),
      .decision    (err.decision),
      .error       (err.error),
      .new_en      (cfg.active.snr_en),
      .new_win     (cfg.active.snr_win),
      .new_level   (snr_level),
      .done        (snr_done),
      .result_valid(snr_valid),
      .snr_db      (snr_db),
      .signal_sum  (snr_signal),
      .error_sum   (snr_error)
  );

  // INGRESS LEVEL
  tme_ingress_level #(
      .P      (P),
      .ADC_W  (ADC_W),
      .SPS    (SPS),
      .WIN_W  (LEVEL_WIN_W),
      .WIN_MAX(LEVEL_WIN_MAX),
      .MEAN_W (LEVEL_MEAN_W)
  ) u_level (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (samples),
      .enable (level_en),
      .win    (level_win),
      .restart(level_restart),
      .valid  (level_valid),
      .mean   (level_mean)
  );

  // COUNTER SATURATION
  // The counters are watched from here, so the event comes one cycle after the
  // increment. A load that leaves a counter full is not an event.
  assign count_full[COUNT_PRBS_ERRORS] = &train.prbs_errors;
  assign count_full[COUNT_PRBS_BITS] = &train.prbs_bits;
  assign count_full[COUNT_PE_ERRORS] = &mon.pe_errors;
  assign count_full[COUNT_PE_BITS] = &mon.pe_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_full_q <= '0;
    end else begin
      count_full_q <= count_full;
    end
    count_loaded_q <= count_load;
  end

  assign counter_event = rst_n && |(count_full & ~count_full_q & ~count_loaded_q);

  // INTERRUPTS
  tme_csr_irq u_irq (
      .clk          (clk),
      .presetn      (presetn),
      .commit_taken (take),
      .los          (los),
      .window_done  (thr.valid),
      .lock_event   (train.lock_event),
      .loss_event   (train.loss_event),
      .snr_done     (snr_done),
      .counter_event(counter_event),
      .clear        (irq_clear),
      .enable_write (irq_enable_write),
      .enable_data  (irq_enable_data),
      .status       (irq_status),
      .enable       (irq_enable),
      .irq          (irq)
  );

endmodule
