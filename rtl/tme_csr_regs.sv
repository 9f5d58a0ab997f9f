// Address decode, shadow and control registers, legality checks and read mux.
module tme_csr_regs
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
    input logic presetn,
    input logic rst_n,

    input  logic [ADDR_W-1:0] address,
    input  logic [DATA_W-1:0] write_data,
    input  logic [STRB_W-1:0] write_strobe,
    input  logic              write_enable,
    output logic              write_error,
    output logic [DATA_W-1:0] read_data,
    output logic              read_error,

    input logic pending,
    input logic in_flight,
    input logic [tme_pkg::EPOCH_W-1:0] epoch,
    input logic los,
    output logic commit_go,
    output logic commit_reload_ffe,
    output logic commit_reload_lvl,
    output tme_pkg::cfg_t shadow,
    output logic freeze,
    output logic dd_now,  // CTRL.DD_NOW written the cycle before

    input logic              train_locked,
    input logic              train_training,
    input logic [DATA_W-1:0] prbs_errors,
    input logic [DATA_W-1:0] prbs_bits,
    input logic [       2:0] search_point,
    input logic [       2:0] search_last,
    input logic [       7:0] search_tried,
    input logic              search_word,

    input logic [tme_pkg::GEAR_STATUS_W-1:0] gear_status,

    input  logic [IRQ_W-1:0] irq_status,
    input  logic [IRQ_W-1:0] irq_enable,
    output logic [IRQ_W-1:0] irq_clear,
    output logic             irq_enable_write,
    output logic [IRQ_W-1:0] irq_enable_data,

    output logic                    snap_request,
    input  logic                    snap_taken,
    input  logic [NTAPS*COEF_W-1:0] snap_coef,
    input  logic [tme_pkg::B_W-1:0] snap_tap,
    input  logic [ 4*(ADC_W+4)-1:0] snap_level,
    input  logic [ 3*(ADC_W+4)-1:0] snap_thr,

    input  logic                    snr_valid,
    input  logic [    SNR_DB_W-1:0] snr_db,
    input  logic [      DATA_W-1:0] snr_signal,
    input  logic [      DATA_W-1:0] snr_error,
    input  logic [      DATA_W-1:0] pe_errors,
    input  logic [      DATA_W-1:0] pe_bits,
    input  logic                    counter_saturated,
    output logic [    COUNTERS-1:0] count_load,         // load lands at the end of this cycle
    output logic [      DATA_W-1:0] count_value,
    output logic                    hist_hold,
    input  logic                    hist_held,
    input  logic [      DATA_W-1:0] hist_data,
    input  logic [16*(ADC_W+4)-1:0] snap_table,

    output logic                    level_en,
    output logic [ LEVEL_WIN_W-1:0] level_win,
    output logic                    level_restart,  // the level monitor restarts at this edge
    input  logic                    level_valid,
    input  logic [LEVEL_MEAN_W-1:0] level_mean
);

  localparam int Y_W = ADC_W + 4;
  localparam int FIELD_W = tme_pkg::FIELD_W;
  localparam int DS = tme_pkg::decision_delay(NTAPS, SPS);
  localparam int ETH_MAX = (1 << (Y_W - 1)) - 1;
  localparam tme_pkg::cfg_t SHADOW_RESET = tme_pkg::cfg_default(P, NTAPS, ADC_W, COEF_W, MAX_POS);
  localparam logic [DATA_W-1:0] BUILD_VALUE = build_value();

  // BUILD REGISTER
  function automatic logic [DATA_W-1:0] build_value();
    logic [DATA_W-1:0] value;
    value = '0;
    value[BUILD_P_LSB+:BUILD_P_W] = BUILD_P_W'(P);
    value[BUILD_NTAPS_LSB+:BUILD_NTAPS_W] = BUILD_NTAPS_W'(NTAPS);
    value[BUILD_ADC_W_LSB+:BUILD_ADC_W_W] = BUILD_ADC_W_W'(ADC_W);
    value[BUILD_COEF_W_LSB+:BUILD_COEF_W_W] = BUILD_COEF_W_W'(COEF_W);
    value[BUILD_SPS_LSB+:BUILD_SPS_W] = BUILD_SPS_W'(SPS);
    value[BUILD_MAX_POS_LSB+:BUILD_MAX_POS_W] = BUILD_MAX_POS_W'(MAX_POS);
    value[BUILD_MLSE_BIT] = (BUILD == tme_pkg::BUILD_MLSE);
    return value;
  endfunction

  // MLSE_CFG REGISTER
  function automatic logic [DATA_W-1:0] mlse_cfg_value();
    logic [DATA_W-1:0] value;
    value = '0;
    if (BUILD == tme_pkg::BUILD_MLSE) begin
      value[MLSE_BLOCK_LSB+:MLSE_BLOCK_W] = MLSE_BLOCK_W'(MLSE_BLOCK);
      value[MLSE_ACQ_LSB+:MLSE_ACQ_W] = MLSE_ACQ_W'(MLSE_ACQ);
      value[MLSE_TB_LSB+:MLSE_TB_W] = MLSE_TB_W'(MLSE_TB);
    end
    return value;
  endfunction

  localparam logic [DATA_W-1:0] MLSE_CFG_VALUE = mlse_cfg_value();

  // FIELD HELPERS
  function automatic logic fits_signed(input logic [DATA_W-1:0] value, input int width,
                                       input int field_width);
    logic [DATA_W-1:0] upper;
    logic [DATA_W-1:0] mask;
    mask  = ((DATA_W'(1) << field_width) - 1) & ~((DATA_W'(1) << (width - 1)) - 1);
    upper = value & mask;
    return (upper == '0) || (upper == mask);
  endfunction

  function automatic logic [FIELD_W-1:0] extend_field(input logic [DATA_W-1:0] value,
                                                      input int width);
    logic [FIELD_W-1:0] result;
    for (int bit_index = 0; bit_index < FIELD_W; bit_index++) begin
      result[bit_index] = (bit_index < width) ? value[bit_index] : value[width-1];
    end
    return result;
  endfunction

  function automatic logic step_legal(input logic [STEP_W-1:0] step);
    return (int'(step) >= STEP_MIN) && (int'(step) <= STEP_MAX);
  endfunction

  tme_pkg::cfg_t                     shadow_q;
  logic                              freeze_q;
  logic                              dd_now_q;
  logic                              array_aligned;
  logic          [      INDEX_W-1:0] index;
  logic                              coef_init_hit;
  logic                              coef_rb_hit;
  logic                              mapped;
  logic                              read_only;
  logic                              shadow_register;
  logic                              window;
  logic                              readback;
  logic                              commit_register;
  logic                              go_bit;
  logic                              legal;
  logic                              write_accept;
  logic          [       DATA_W-1:0] register_value;
  logic          [       DATA_W-1:0] merged;
  logic          [  FFE_FIELD_W-1:0] new_nact;
  logic          [  FFE_FIELD_W-1:0] new_cursor;

  // START-POINT SEARCH DECODE
  // Each point takes 16 bytes, and the fourth word of a point is not mapped.
  logic                              search_table_hit;
  logic          [              2:0] search_entry;
  logic          [              1:0] search_field;
  logic          [SEARCH_HOLD_W-1:0] new_hold;

  // A hold covers a lock run when (hold - SEARCH_HOLD_BASE) * P >= run, which is
  // hold >= HOLD_MIN with the divide by P scaled out of the write path.
  localparam int HOLD_PRODUCT_W = SEARCH_HOLD_W + $clog2(P + 1);

  function automatic logic hold_covers(input logic [SEARCH_HOLD_W-1:0] hold,
                                       input logic [TRAIN_LOCK_RUN_W-1:0] run);
    return HOLD_PRODUCT_W'(hold) * HOLD_PRODUCT_W'(P)
        >= HOLD_PRODUCT_W'(SEARCH_HOLD_BASE * P) + HOLD_PRODUCT_W'(run);
  endfunction

  assign search_table_hit = (address[WORD_LSB-1:0] == '0) && (address >= SEARCH_TABLE_BASE)
      && (address < SEARCH_TABLE_END) && (address[3:2] != 2'd3);
  assign search_entry = address[6:4];
  assign search_field = address[3:2];
  assign new_hold = merged[SEARCH_HOLD_LSB+:SEARCH_HOLD_W];

  // MONITOR REGISTERS
  logic                hist_hit;
  logic                counter_register;
  logic [COUNTERS-1:0] counter_select;
  logic                hist_hold_q;
  logic [COUNTERS-1:0] count_load_q;
  logic [  DATA_W-1:0] count_value_q;

  // ARRAY DECODE
  assign array_aligned = (address[WORD_LSB-1:0] == '0);
  assign index = address[ARRAY_LSB-1:WORD_LSB];
  assign coef_init_hit = array_aligned && (int'(index) < NTAPS)
      && (address[ADDR_W-1:ARRAY_LSB] == COEF_INIT_BASE[ADDR_W-1:ARRAY_LSB]);
  assign coef_rb_hit = array_aligned && (int'(index) < NTAPS)
      && (address[ADDR_W-1:ARRAY_LSB] == COEF_RB_BASE[ADDR_W-1:ARRAY_LSB]);
  assign hist_hit = array_aligned && (address >= HIST_BASE);

  always_comb begin
    counter_select = '0;
    unique case (address)
      PRBS_ERRORS_OFFSET: counter_select[COUNT_PRBS_ERRORS] = 1'b1;
      PRBS_BITS_OFFSET:   counter_select[COUNT_PRBS_BITS] = 1'b1;
      PE_ERRORS_OFFSET:   counter_select[COUNT_PE_ERRORS] = 1'b1;
      PE_BITS_OFFSET:     counter_select[COUNT_PE_BITS] = 1'b1;
      default:            counter_select = '0;
    endcase
  end

  assign counter_register = |counter_select;

  // MLSE TABLE DECODE
  // Both tables are unmapped in the DFE build.
  logic table_init_hit;
  logic table_rb_hit;

  if (BUILD == tme_pkg::BUILD_MLSE) begin : g_table_decode
    assign table_init_hit = array_aligned && (int'(index) < tme_pkg::TABLE_ENTRIES)
        && (address[ADDR_W-1:ARRAY_LSB] == TABLE_INIT_BASE[ADDR_W-1:ARRAY_LSB]);
    assign table_rb_hit = array_aligned && (int'(index) < tme_pkg::TABLE_ENTRIES)
        && (address[ADDR_W-1:ARRAY_LSB] == TABLE_RB_BASE[ADDR_W-1:ARRAY_LSB]);
  end else begin : g_no_table_decode
    assign table_init_hit = 1'b0;
    assign table_rb_hit   = 1'b0;
  end

  // LEVEL MONITOR SETTINGS
  // Every accepted write restarts the monitor, even one that keeps both fields.
  logic                   level_en_q;
  logic [LEVEL_WIN_W-1:0] level_win_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      level_en_q  <= 1'b1;
      level_win_q <= LEVEL_WIN_W'(LEVEL_WIN_RESET);
    end else if (write_accept && (address == LEVEL_MON_CFG_OFFSET)) begin
      level_en_q  <= merged[LEVEL_EN_BIT];
      level_win_q <= merged[LEVEL_WIN_LSB+:LEVEL_WIN_W];
    end
  end

  assign level_en = level_en_q;
  assign level_win = level_win_q;
  assign level_restart = !presetn || (write_accept && (address == LEVEL_MON_CFG_OFFSET));

  // READ VALUES AND ACCESS CLASS
  always_comb begin
    register_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    shadow_register = 1'b0;
    readback = 1'b0;
    unique case (address)
      ID_OFFSET: begin
        register_value = ID_VALUE;
        read_only = 1'b1;
      end
      BUILD_OFFSET: begin
        register_value = BUILD_VALUE;
        read_only = 1'b1;
      end
      CTRL_OFFSET: register_value[CTRL_FREEZE_BIT] = freeze_q;
      COMMIT_OFFSET: begin
        register_value[COMMIT_PENDING_BIT]   = pending;
        register_value[COMMIT_IN_FLIGHT_BIT] = in_flight;
      end
      STATUS_OFFSET: begin
        register_value[STATUS_PENDING_BIT] = pending;
        register_value[STATUS_IN_FLIGHT_BIT] = in_flight;
        register_value[STATUS_LOS_BIT] = los;
        register_value[STATUS_RESET_BIT] = ~rst_n;
        register_value[STATUS_EPOCH_LSB+:tme_pkg::EPOCH_W] = epoch;
        register_value[STATUS_LOCKED_BIT] = train_locked;
        register_value[STATUS_TRAINING_BIT] = train_training;
        register_value[STATUS_SNR_VALID_BIT] = snr_valid;
        register_value[STATUS_CNT_SAT_BIT] = counter_saturated;
        register_value[STATUS_HIST_HELD_BIT] = hist_held;
        read_only = 1'b1;
      end
      IRQ_STATUS_OFFSET: register_value[IRQ_W-1:0] = irq_status;
      IRQ_ENABLE_OFFSET: register_value[IRQ_W-1:0] = irq_enable;
      MODE_OFFSET: begin
        register_value[MODE_PAM4_BIT] = shadow_q.pam4;
        register_value[MODE_ALG_LSB+:MODE_ALG_W] = shadow_q.alg;
        register_value[MODE_ADAPT_FFE_BIT] = shadow_q.adapt_ffe;
        register_value[MODE_ADAPT_TAP_BIT] = shadow_q.adapt_tap;
        register_value[MODE_ADAPT_LVL_BIT] = shadow_q.adapt_lvl;
        register_value[MODE_ATC_EN_BIT] = shadow_q.atc_en;
        shadow_register = 1'b1;
      end
      STEP_OFFSET: begin
        register_value[STEP_FFE_LSB+:STEP_W] = shadow_q.step_ffe;
        register_value[STEP_TAP_LSB+:STEP_W] = shadow_q.step_tap;
        register_value[STEP_LVL_LSB+:STEP_W] = shadow_q.step_lvl;
        register_value[STEP_LEAK_LSB+:STEP_W] = shadow_q.leak;
        shadow_register = 1'b1;
      end
      FFE_OFFSET: begin
        register_value[FFE_NACT_LSB+:FFE_FIELD_W] = shadow_q.nact;
        register_value[FFE_CURSOR_LSB+:FFE_FIELD_W] = shadow_q.cursor;
        shadow_register = 1'b1;
      end
      NPOS_OFFSET: begin
        register_value[NPOS_LSB+:NPOS_W] = shadow_q.npos;
        shadow_register = 1'b1;
      end
      POS0_OFFSET: begin
        for (int slot = 0; slot < POS_PER_REGISTER; slot++) begin
          if (slot < MAX_POS) begin
            register_value[slot*POS_STRIDE+:tme_pkg::POS_W] = shadow_q.pos[slot];
          end
        end
        shadow_register = 1'b1;
      end
      POS1_OFFSET: begin
        for (int slot = 0; slot < POS_PER_REGISTER; slot++) begin
          if (POS_PER_REGISTER + slot < MAX_POS) begin
            register_value[slot*POS_STRIDE+:tme_pkg::POS_W] = shadow_q.pos[POS_PER_REGISTER+slot];
          end
        end
        shadow_register = 1'b1;
      end
      ETH_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.eth;
        shadow_register = 1'b1;
      end
      LEVEL01_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.level[0];
        register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.level[1];
        shadow_register = 1'b1;
      end
      LEVEL23_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.level[2];
        register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.level[3];
        shadow_register = 1'b1;
      end
      THR01_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.thr[0];
        register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.thr[1];
        shadow_register = 1'b1;
      end
      THR2_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.thr[2];
        shadow_register = 1'b1;
      end
      TAP_INIT_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.tap_init;
        shadow_register = 1'b1;
      end
      DC_OFFSET: begin
        register_value[DC_EN_BIT] = shadow_q.dc_en;
        register_value[DC_SHIFT_LSB+:DC_SHIFT_W] = shadow_q.dc_shift;
        shadow_register = 1'b1;
      end
      GAIN_OFFSET: begin
        register_value[GAIN_LSB+:GAIN_W] = shadow_q.gain;
        shadow_register = 1'b1;
      end
      LOS_CFG_OFFSET: begin
        register_value[LOS_MAG_LSB+:LOS_MAG_W] = shadow_q.los_mag;
        register_value[LOS_WIN_LSB+:LOS_WIN_W] = shadow_q.los_win;
        shadow_register = 1'b1;
      end
      LOS_ASSERT_OFFSET: begin
        register_value[LOS_COUNT_LSB+:LOS_COUNT_W] = shadow_q.los_assert;
        shadow_register = 1'b1;
      end
      LOS_DEASSERT_OFFSET: begin
        register_value[LOS_COUNT_LSB+:LOS_COUNT_W] = shadow_q.los_deassert;
        shadow_register = 1'b1;
      end
      ATC_OFFSET: begin
        register_value[ATC_WIN_LSB+:ATC_WIN_W] = shadow_q.atc_win;
        register_value[ATC_BIN_LSB+:ATC_BIN_W] = shadow_q.atc_bin;
        register_value[ATC_SMOOTH_LSB+:ATC_SMOOTH_W] = shadow_q.atc_smooth;
        register_value[ATC_STEP_LSB+:ATC_STEP_W] = shadow_q.atc_step;
        register_value[ATC_NO_LABEL_BIT] = shadow_q.atc_no_label;
        register_value[ATC_LABEL_ONLY_BIT] = shadow_q.atc_label_only;
        shadow_register = 1'b1;
      end
      ATC_MARGIN_OFFSET: begin
        register_value[ATC_MARGIN_LSB+:ATC_MARGIN_W] = shadow_q.atc_margin;
        shadow_register = 1'b1;
      end
      TRAIN_OFFSET: begin
        register_value[TRAIN_EN_BIT] = shadow_q.train_en;
        register_value[TRAIN_HOLD_BIT] = shadow_q.train_hold;
        register_value[TRAIN_LOCK_RUN_LSB+:TRAIN_LOCK_RUN_W] = shadow_q.lock_run;
        register_value[TRAIN_WORDS_LSB+:TRAIN_WORDS_W] = shadow_q.train_words;
        shadow_register = 1'b1;
      end
      PRBS_POLY_OFFSET: begin
        register_value[PRBS_POLY_LSB+:PRBS_POLY_W] = shadow_q.prbs_poly;
        shadow_register = 1'b1;
      end
      RELOCK_OFFSET: begin
        register_value[RELOCK_WIN_LSB+:RELOCK_WIN_W] = shadow_q.relock_win;
        register_value[RELOCK_LIMIT_LSB+:RELOCK_LIMIT_W] = shadow_q.relock_limit;
        shadow_register = 1'b1;
      end
      SNAP_OFFSET: register_value[SNAP_BIT] = snap_taken;
      TAP_RB_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = extend_field(DATA_W'(snap_tap), tme_pkg::B_W);
        read_only = 1'b1;
        readback = 1'b1;
      end
      LEVEL01_RB_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = extend_field(DATA_W'(snap_level[0*Y_W+:Y_W]), Y_W);
        register_value[FIELD_HIGH_LSB+:FIELD_W] =
            extend_field(DATA_W'(snap_level[1*Y_W+:Y_W]), Y_W);
        read_only = 1'b1;
        readback = 1'b1;
      end
      LEVEL23_RB_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = extend_field(DATA_W'(snap_level[2*Y_W+:Y_W]), Y_W);
        register_value[FIELD_HIGH_LSB+:FIELD_W] =
            extend_field(DATA_W'(snap_level[3*Y_W+:Y_W]), Y_W);
        read_only = 1'b1;
        readback = 1'b1;
      end
      THR01_RB_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = extend_field(DATA_W'(snap_thr[0*Y_W+:Y_W]), Y_W);
        register_value[FIELD_HIGH_LSB+:FIELD_W] = extend_field(DATA_W'(snap_thr[1*Y_W+:Y_W]), Y_W);
        read_only = 1'b1;
        readback = 1'b1;
      end
      THR2_RB_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = extend_field(DATA_W'(snap_thr[2*Y_W+:Y_W]), Y_W);
        read_only = 1'b1;
        readback = 1'b1;
      end
      PRBS_ERRORS_OFFSET: register_value = prbs_errors;
      PRBS_BITS_OFFSET: register_value = prbs_bits;
      SNR_CFG_OFFSET: begin
        register_value[SNR_EN_BIT] = shadow_q.snr_en;
        register_value[SNR_WIN_LSB+:SNR_WIN_W] = shadow_q.snr_win;
        shadow_register = 1'b1;
      end
      PE_MARGIN_OFFSET: begin
        register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.pe_margin;
        shadow_register = 1'b1;
      end
      HIST_CTRL_OFFSET: begin
        register_value[HIST_HOLD_BIT] = hist_hold_q;
        register_value[HIST_HELD_BIT] = hist_held;
      end
      SNR_DB_OFFSET: begin
        register_value[SNR_DB_W-1:0] = snr_db;
        read_only = 1'b1;
      end
      SNR_SIGNAL_OFFSET: begin
        register_value = snr_signal;
        read_only = 1'b1;
      end
      SNR_ERROR_OFFSET: begin
        register_value = snr_error;
        read_only = 1'b1;
      end
      PE_ERRORS_OFFSET: register_value = pe_errors;
      PE_BITS_OFFSET: register_value = pe_bits;
      LEVEL_MON_CFG_OFFSET: begin
        register_value[LEVEL_EN_BIT] = level_en_q;
        register_value[LEVEL_WIN_LSB+:LEVEL_WIN_W] = level_win_q;
      end
      LEVEL_MON_OFFSET: begin
        register_value[LEVEL_MEAN_LSB+:LEVEL_MEAN_W] = level_mean;
        register_value[LEVEL_VALID_BIT] = level_valid;
        read_only = 1'b1;
      end
      SEARCH_OFFSET: begin
        register_value[SEARCH_EN_BIT] = shadow_q.search_en;
        register_value[SEARCH_POINTS_LSB+:SEARCH_POINTS_W] = shadow_q.search_points;
        register_value[SEARCH_HOLD_LSB+:SEARCH_HOLD_W] = shadow_q.search_hold;
        shadow_register = 1'b1;
      end
      GEAR_OFFSET: begin
        register_value[GEAR_START_LSB+:GEAR_START_W] = shadow_q.gear_start;
        register_value[GEAR_WORDS_LSB+:GEAR_WORDS_W] = shadow_q.gear_words;
        register_value[GEAR_EN_BIT] = shadow_q.gear_en;
        shadow_register = 1'b1;
      end
      GEAR_STATUS_OFFSET: begin
        register_value[GEAR_STATUS_EXP_LSB+:5] = gear_status[4:0];
        register_value[GEAR_STATUS_ARMED_BIT] = gear_status[5];
        register_value[GEAR_STATUS_COUNT_LSB+:16] = gear_status[21:6];
        read_only = 1'b1;
      end
      SEARCH_STATUS_OFFSET: begin
        register_value[SEARCH_POINT_LSB+:3] = search_point;
        register_value[SEARCH_LAST_LSB+:3] = search_last;
        register_value[SEARCH_TRIED_LSB+:8] = search_tried;
        register_value[SEARCH_WORD_BIT] = search_word;
        register_value[SEARCH_LOCKED_BIT] = train_locked;
        read_only = 1'b1;
      end
      MLSE_CFG_OFFSET: begin
        register_value = MLSE_CFG_VALUE;
        read_only = 1'b1;
      end
      default: begin
        if (search_table_hit) begin
          unique case (search_field)
            2'd0: begin
              register_value[FIELD_LOW_LSB+:FIELD_W]  = shadow_q.search_coef[search_entry][0];
              register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.search_coef[search_entry][1];
            end
            2'd1: begin
              register_value[FIELD_LOW_LSB+:FIELD_W]  = shadow_q.search_coef[search_entry][2];
              register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.search_coef[search_entry][3];
            end
            default: begin
              register_value[FIELD_LOW_LSB+:FIELD_W]  = shadow_q.search_coef[search_entry][4];
              register_value[FIELD_HIGH_LSB+:FIELD_W] = shadow_q.search_tap[search_entry];
            end
          endcase
          shadow_register = 1'b1;
        end else if (coef_init_hit) begin
          for (int tap = 0; tap < NTAPS; tap++) begin
            if (int'(index) == tap) begin
              register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.coef_init[tap];
            end
          end
          shadow_register = 1'b1;
        end else if (coef_rb_hit) begin
          for (int tap = 0; tap < NTAPS; tap++) begin
            if (int'(index) == tap) begin
              register_value[FIELD_LOW_LSB+:FIELD_W] =
                  extend_field(DATA_W'(snap_coef[tap*COEF_W+:COEF_W]), COEF_W);
            end
          end
          read_only = 1'b1;
          readback  = 1'b1;
        end else if (hist_hit) begin
          register_value = hist_data;
          read_only = 1'b1;
        end else if (table_init_hit) begin
          for (int entry = 0; entry < tme_pkg::TABLE_ENTRIES; entry++) begin
            if (int'(index) == entry) begin
              register_value[FIELD_LOW_LSB+:FIELD_W] = shadow_q.table_init[entry];
            end
          end
          shadow_register = 1'b1;
        end else if (table_rb_hit) begin
          for (int entry = 0; entry < tme_pkg::TABLE_ENTRIES; entry++) begin
            if (int'(index) == entry) begin
              register_value[FIELD_LOW_LSB+:FIELD_W] =
                  extend_field(DATA_W'(snap_table[entry*Y_W+:Y_W]), Y_W);
            end
          end
          read_only = 1'b1;
          readback  = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase

    // Readback shows zero until the first snapshot after datapath reset,
    // because the snapshot store itself has no reset.
    if (readback && !snap_taken) begin
      register_value = '0;
    end
  end

  // TABLE_INIT and the start-point table lie above the window base but are shadow registers.
  assign window = mapped && (address >= WINDOW_BASE) && !search_table_hit && !table_init_hit;
  assign commit_register = (address == COMMIT_OFFSET);

  // BYTE MERGE
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      merged[lane*BYTE_W+:BYTE_W] = write_strobe[lane] ? write_data[lane*BYTE_W+:BYTE_W]
                                                        : register_value[lane*BYTE_W+:BYTE_W];
    end
  end

  assign new_nact   = merged[FFE_NACT_LSB+:FFE_FIELD_W];
  assign new_cursor = merged[FFE_CURSOR_LSB+:FFE_FIELD_W];

  // LEGALITY OF THE MERGED VALUE
  always_comb begin
    legal = 1'b1;
    unique case (address)
      STEP_OFFSET: begin
        legal = step_legal(merged[STEP_FFE_LSB+:STEP_W]) &&
            step_legal(merged[STEP_TAP_LSB+:STEP_W]) && step_legal(merged[STEP_LVL_LSB+:STEP_W]) &&
            ((merged[STEP_LEAK_LSB+:STEP_W] == '0) ||
             (int'(merged[STEP_LEAK_LSB+:STEP_W]) >= LEAK_MIN));
      end
      FFE_OFFSET: begin
        legal = (int'(new_nact) >= NACT_MIN) && (int'(new_nact) <= NTAPS)
            && (new_cursor < new_nact) && (int'(new_cursor) <= DS);
      end
      NPOS_OFFSET: begin
        legal = (merged[NPOS_LSB+:NPOS_W] != '0) && (int'(merged[NPOS_LSB+:NPOS_W]) <= MAX_POS);
      end
      POS0_OFFSET, POS1_OFFSET: begin
        // Fields of positions that are not built are reserved and never checked.
        for (int slot = 0; slot < POS_PER_REGISTER; slot++) begin
          if ((((address == POS1_OFFSET) ? POS_PER_REGISTER : 0) + slot < MAX_POS)
              && (int'(merged[slot*POS_STRIDE+:tme_pkg::POS_W]) >= P)) begin
            legal = 1'b0;
          end
        end
      end
      ETH_OFFSET: legal = (int'(merged[FIELD_LOW_LSB+:FIELD_W]) <= ETH_MAX);
      LEVEL01_OFFSET, LEVEL23_OFFSET, THR01_OFFSET: begin
        legal = fits_signed(merged >> FIELD_LOW_LSB, Y_W, FIELD_W) &&
            fits_signed(merged >> FIELD_HIGH_LSB, Y_W, FIELD_W);
      end
      THR2_OFFSET: legal = fits_signed(merged >> FIELD_LOW_LSB, Y_W, FIELD_W);
      TAP_INIT_OFFSET: legal = fits_signed(merged >> FIELD_LOW_LSB, tme_pkg::B_W, FIELD_W);
      DC_OFFSET: begin
        legal = (int'(merged[DC_SHIFT_LSB+:DC_SHIFT_W]) >= DC_SHIFT_MIN)
            && (int'(merged[DC_SHIFT_LSB+:DC_SHIFT_W]) <= DC_SHIFT_MAX);
      end
      LOS_CFG_OFFSET: legal = (merged[LOS_WIN_LSB+:LOS_WIN_W] != '0);
      LOS_ASSERT_OFFSET: legal = (merged[LOS_COUNT_LSB+:LOS_COUNT_W] <= shadow_q.los_deassert);
      ATC_OFFSET: begin
        legal = (int'(merged[ATC_WIN_LSB+:ATC_WIN_W]) >= ATC_WIN_MIN)
            && (int'(merged[ATC_WIN_LSB+:ATC_WIN_W]) <= ATC_WIN_MAX)
            && (int'(merged[ATC_BIN_LSB+:ATC_BIN_W]) <= ATC_BIN_MAX)
            && (int'(merged[ATC_STEP_LSB+:ATC_STEP_W]) >= ATC_STEP_MIN);
      end
      TRAIN_OFFSET: begin
        legal = (int'(merged[TRAIN_LOCK_RUN_LSB+:TRAIN_LOCK_RUN_W]) >= LOCK_RUN_MIN) &&
            hold_covers(shadow_q.search_hold, merged[TRAIN_LOCK_RUN_LSB+:TRAIN_LOCK_RUN_W]);
      end
      SNR_CFG_OFFSET: legal = (int'(merged[SNR_WIN_LSB+:SNR_WIN_W]) <= SNR_WIN_MAX);
      LEVEL_MON_CFG_OFFSET: legal = (int'(merged[LEVEL_WIN_LSB+:LEVEL_WIN_W]) <= LEVEL_WIN_MAX);
      PE_MARGIN_OFFSET: legal = (int'(merged[FIELD_LOW_LSB+:FIELD_W]) <= ETH_MAX);
      PRBS_POLY_OFFSET: legal = (merged[PRBS_POLY_LSB+:PRBS_POLY_W] != '0);
      RELOCK_OFFSET: legal = (merged[RELOCK_WIN_LSB+:RELOCK_WIN_W] != '0);
      GEAR_OFFSET: begin
        legal = (int'(merged[GEAR_START_LSB+:GEAR_START_W]) <= GEAR_START_MAX)
            && (merged[GEAR_WORDS_LSB+:GEAR_WORDS_W] != '0);
      end
      SEARCH_OFFSET: begin
        legal = (merged[SEARCH_POINTS_LSB+:SEARCH_POINTS_W] != '0)
            && (int'(merged[SEARCH_POINTS_LSB+:SEARCH_POINTS_W]) <= tme_pkg::SEARCH_POINTS)
            && hold_covers(new_hold, shadow_q.lock_run);
      end
      default: begin
        if (search_table_hit) begin
          legal = fits_signed(merged >> FIELD_LOW_LSB, COEF_W, FIELD_W) && fits_signed(
              merged >> FIELD_HIGH_LSB, (search_field == 2'd2) ? tme_pkg::B_W : COEF_W, FIELD_W);
        end else if (coef_init_hit) begin
          legal = fits_signed(merged >> FIELD_LOW_LSB, COEF_W, FIELD_W);
        end else if (table_init_hit) begin
          legal = fits_signed(merged >> FIELD_LOW_LSB, Y_W, FIELD_W);
        end
      end
    endcase
  end

  // WRITE CHECK
  assign go_bit = write_strobe[0] & write_data[COMMIT_GO_BIT];
  assign write_error = !mapped || read_only || !legal
      || (shadow_register && pending)
      || (commit_register && go_bit && pending)
      || ((window || commit_register) && !rst_n);
  assign write_accept = write_enable;
  assign read_error = !mapped || (window && !rst_n);
  assign read_data = register_value;

  // SHADOW AND CONTROL REGISTERS
  always_ff @(posedge clk) begin
    if (!presetn) begin
      shadow_q <= SHADOW_RESET;
      freeze_q <= 1'b0;
    end else if (write_accept) begin
      unique case (address)
        CTRL_OFFSET: freeze_q <= merged[CTRL_FREEZE_BIT];
        MODE_OFFSET: begin
          shadow_q.pam4 <= merged[MODE_PAM4_BIT];
          shadow_q.alg <= tme_pkg::alg_e'(merged[MODE_ALG_LSB+:MODE_ALG_W]);
          shadow_q.adapt_ffe <= merged[MODE_ADAPT_FFE_BIT];
          shadow_q.adapt_tap <= merged[MODE_ADAPT_TAP_BIT];
          shadow_q.adapt_lvl <= merged[MODE_ADAPT_LVL_BIT];
          shadow_q.atc_en <= merged[MODE_ATC_EN_BIT];
        end
        STEP_OFFSET: begin
          shadow_q.step_ffe <= merged[STEP_FFE_LSB+:STEP_W];
          shadow_q.step_tap <= merged[STEP_TAP_LSB+:STEP_W];
          shadow_q.step_lvl <= merged[STEP_LVL_LSB+:STEP_W];
          shadow_q.leak <= merged[STEP_LEAK_LSB+:STEP_W];
        end
        FFE_OFFSET: begin
          shadow_q.nact   <= new_nact;
          shadow_q.cursor <= new_cursor;
        end
        NPOS_OFFSET: shadow_q.npos <= merged[NPOS_LSB+:NPOS_W];
        POS0_OFFSET: begin
          for (int slot = 0; slot < POS_PER_REGISTER; slot++) begin
            if (slot < MAX_POS) begin
              shadow_q.pos[slot] <= merged[slot*POS_STRIDE+:tme_pkg::POS_W];
            end
          end
        end
        POS1_OFFSET: begin
          for (int slot = 0; slot < POS_PER_REGISTER; slot++) begin
            if (POS_PER_REGISTER + slot < MAX_POS) begin
              shadow_q.pos[POS_PER_REGISTER+slot] <= merged[slot*POS_STRIDE+:tme_pkg::POS_W];
            end
          end
        end
        ETH_OFFSET: shadow_q.eth <= merged[FIELD_LOW_LSB+:FIELD_W];
        LEVEL01_OFFSET: begin
          shadow_q.level[0] <= merged[FIELD_LOW_LSB+:FIELD_W];
          shadow_q.level[1] <= merged[FIELD_HIGH_LSB+:FIELD_W];
        end
        LEVEL23_OFFSET: begin
          shadow_q.level[2] <= merged[FIELD_LOW_LSB+:FIELD_W];
          shadow_q.level[3] <= merged[FIELD_HIGH_LSB+:FIELD_W];
        end
        THR01_OFFSET: begin
          shadow_q.thr[0] <= merged[FIELD_LOW_LSB+:FIELD_W];
          shadow_q.thr[1] <= merged[FIELD_HIGH_LSB+:FIELD_W];
        end
        THR2_OFFSET: shadow_q.thr[2] <= merged[FIELD_LOW_LSB+:FIELD_W];
        TAP_INIT_OFFSET: shadow_q.tap_init <= merged[FIELD_LOW_LSB+:FIELD_W];
        DC_OFFSET: begin
          shadow_q.dc_en <= merged[DC_EN_BIT];
          shadow_q.dc_shift <= merged[DC_SHIFT_LSB+:DC_SHIFT_W];
        end
        GAIN_OFFSET: shadow_q.gain <= merged[GAIN_LSB+:GAIN_W];
        LOS_CFG_OFFSET: begin
          shadow_q.los_mag <= merged[LOS_MAG_LSB+:LOS_MAG_W];
          shadow_q.los_win <= merged[LOS_WIN_LSB+:LOS_WIN_W];
        end
        LOS_ASSERT_OFFSET: shadow_q.los_assert <= merged[LOS_COUNT_LSB+:LOS_COUNT_W];
        LOS_DEASSERT_OFFSET: shadow_q.los_deassert <= merged[LOS_COUNT_LSB+:LOS_COUNT_W];
        ATC_OFFSET: begin
          shadow_q.atc_win <= merged[ATC_WIN_LSB+:ATC_WIN_W];
          shadow_q.atc_bin <= merged[ATC_BIN_LSB+:ATC_BIN_W];
          shadow_q.atc_smooth <= merged[ATC_SMOOTH_LSB+:ATC_SMOOTH_W];
          shadow_q.atc_step <= merged[ATC_STEP_LSB+:ATC_STEP_W];
          shadow_q.atc_no_label <= merged[ATC_NO_LABEL_BIT];
          shadow_q.atc_label_only <= merged[ATC_LABEL_ONLY_BIT];
        end
        TRAIN_OFFSET: begin
          shadow_q.train_en <= merged[TRAIN_EN_BIT];
          shadow_q.train_hold <= merged[TRAIN_HOLD_BIT];
          shadow_q.lock_run <= merged[TRAIN_LOCK_RUN_LSB+:TRAIN_LOCK_RUN_W];
          shadow_q.train_words <= merged[TRAIN_WORDS_LSB+:TRAIN_WORDS_W];
        end
        PRBS_POLY_OFFSET: shadow_q.prbs_poly <= merged[PRBS_POLY_LSB+:PRBS_POLY_W];
        RELOCK_OFFSET: begin
          shadow_q.relock_win   <= merged[RELOCK_WIN_LSB+:RELOCK_WIN_W];
          shadow_q.relock_limit <= merged[RELOCK_LIMIT_LSB+:RELOCK_LIMIT_W];
        end
        SNR_CFG_OFFSET: begin
          shadow_q.snr_en  <= merged[SNR_EN_BIT];
          shadow_q.snr_win <= merged[SNR_WIN_LSB+:SNR_WIN_W];
        end
        PE_MARGIN_OFFSET: shadow_q.pe_margin <= merged[FIELD_LOW_LSB+:FIELD_W];
        GEAR_OFFSET: begin
          shadow_q.gear_start <= merged[GEAR_START_LSB+:GEAR_START_W];
          shadow_q.gear_words <= merged[GEAR_WORDS_LSB+:GEAR_WORDS_W];
          shadow_q.gear_en <= merged[GEAR_EN_BIT];
        end
        SEARCH_OFFSET: begin
          shadow_q.search_en <= merged[SEARCH_EN_BIT];
          shadow_q.search_points <= merged[SEARCH_POINTS_LSB+:SEARCH_POINTS_W];
          shadow_q.search_hold <= merged[SEARCH_HOLD_LSB+:SEARCH_HOLD_W];
        end
        ATC_MARGIN_OFFSET: shadow_q.atc_margin <= merged[ATC_MARGIN_LSB+:ATC_MARGIN_W];
        default: begin
          if (search_table_hit) begin
            unique case (search_field)
              2'd0: begin
                shadow_q.search_coef[search_entry][0] <= merged[FIELD_LOW_LSB+:FIELD_W];
                shadow_q.search_coef[search_entry][1] <= merged[FIELD_HIGH_LSB+:FIELD_W];
              end
              2'd1: begin
                shadow_q.search_coef[search_entry][2] <= merged[FIELD_LOW_LSB+:FIELD_W];
                shadow_q.search_coef[search_entry][3] <= merged[FIELD_HIGH_LSB+:FIELD_W];
              end
              default: begin
                shadow_q.search_coef[search_entry][4] <= merged[FIELD_LOW_LSB+:FIELD_W];
                shadow_q.search_tap[search_entry] <= merged[FIELD_HIGH_LSB+:FIELD_W];
              end
            endcase
          end else if (coef_init_hit) begin
            for (int tap = 0; tap < NTAPS; tap++) begin
              if (int'(index) == tap) begin
                shadow_q.coef_init[tap] <= merged[FIELD_LOW_LSB+:FIELD_W];
              end
            end
          end
          if (table_init_hit) begin
            for (int entry = 0; entry < tme_pkg::TABLE_ENTRIES; entry++) begin
              if (int'(index) == entry) begin
                shadow_q.table_init[entry] <= merged[FIELD_LOW_LSB+:FIELD_W];
              end
            end
          end
        end
      endcase
    end
  end

  // END OF TRAINING REQUEST
  always_ff @(posedge clk) begin
    if (!presetn) begin
      dd_now_q <= 1'b0;
    end else begin
      dd_now_q <= write_accept && (address == CTRL_OFFSET) && merged[CTRL_DD_NOW_BIT];
    end
  end

  // HISTOGRAM HOLD
  always_ff @(posedge clk) begin
    if (!presetn) begin
      hist_hold_q <= 1'b0;
    end else if (write_accept && (address == HIST_CTRL_OFFSET)) begin
      hist_hold_q <= merged[HIST_HOLD_BIT];
    end
  end

  // COUNTER LOADS
  // A load is registered here and lands in the counters one cycle after the write.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      count_load_q <= '0;
    end else if (write_accept && (address == CTRL_OFFSET) && merged[CTRL_CNT_CLEAR_BIT]) begin
      count_load_q <= '1;
    end else if (write_accept && counter_register) begin
      count_load_q <= counter_select;
    end else begin
      count_load_q <= '0;
    end
  end

  // A counter can move between the first access cycle and completion, so its
  // load merges the unwritten lanes from the value of the first access cycle.
  logic [DATA_W-1:0] first_value_q;
  logic [DATA_W-1:0] count_merged;

  always_ff @(posedge clk) begin
    first_value_q <= register_value;
  end

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      count_merged[lane*BYTE_W+:BYTE_W] = write_strobe[lane] ? write_data[lane*BYTE_W+:BYTE_W]
                                                              : first_value_q[lane*BYTE_W+:BYTE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      count_value_q <= (address == CTRL_OFFSET) ? '0 : count_merged;
    end
  end

  // STROBES TO OTHER UNITS
  // Interrupt clear takes the written ones of byte lane 0 only, because merging
  // the old status into a write-one-to-clear register would clear every bit.
  assign commit_go = write_accept && commit_register && go_bit;
  assign commit_reload_ffe = write_strobe[0] & write_data[COMMIT_RELOAD_FFE_BIT];
  assign commit_reload_lvl = write_strobe[0] & write_data[COMMIT_RELOAD_LVL_BIT];
  assign snap_request = write_accept && (address == SNAP_OFFSET)
      && write_strobe[0] && write_data[SNAP_BIT];
  assign irq_clear = (write_accept && (address == IRQ_STATUS_OFFSET) && write_strobe[0])
      ? write_data[IRQ_W-1:0] : '0;
  assign irq_enable_write = write_accept && (address == IRQ_ENABLE_OFFSET);
  assign irq_enable_data = merged[IRQ_W-1:0];

  assign shadow = shadow_q;
  assign freeze = freeze_q;
  assign dd_now = dd_now_q;
  assign hist_hold = hist_hold_q;
  assign count_load = count_load_q;
  assign count_value = count_value_q;

endmodule
