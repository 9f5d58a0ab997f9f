// Register offsets, field positions and field limits of the register block.
package tme_csr_pkg;

  // BUS
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int BYTE_W = 8;
  localparam int WORD_LSB = 2;  // byte offset inside a register
  localparam int INDEX_W = 5;  // register index inside an array
  localparam int ARRAY_LSB = WORD_LSB + INDEX_W;

  // REGISTER OFFSETS
  localparam logic [ADDR_W-1:0] ID_OFFSET = 12'h000;
  localparam logic [ADDR_W-1:0] BUILD_OFFSET = 12'h004;
  localparam logic [ADDR_W-1:0] CTRL_OFFSET = 12'h008;
  localparam logic [ADDR_W-1:0] COMMIT_OFFSET = 12'h00C;
  localparam logic [ADDR_W-1:0] STATUS_OFFSET = 12'h010;
  localparam logic [ADDR_W-1:0] IRQ_STATUS_OFFSET = 12'h014;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE_OFFSET = 12'h018;
  localparam logic [ADDR_W-1:0] MODE_OFFSET = 12'h020;
  localparam logic [ADDR_W-1:0] STEP_OFFSET = 12'h024;
  localparam logic [ADDR_W-1:0] FFE_OFFSET = 12'h028;
  localparam logic [ADDR_W-1:0] NPOS_OFFSET = 12'h02C;
  localparam logic [ADDR_W-1:0] POS0_OFFSET = 12'h030;
  localparam logic [ADDR_W-1:0] POS1_OFFSET = 12'h034;
  localparam logic [ADDR_W-1:0] ETH_OFFSET = 12'h038;
  localparam logic [ADDR_W-1:0] LEVEL01_OFFSET = 12'h040;
  localparam logic [ADDR_W-1:0] LEVEL23_OFFSET = 12'h044;
  localparam logic [ADDR_W-1:0] THR01_OFFSET = 12'h048;
  localparam logic [ADDR_W-1:0] THR2_OFFSET = 12'h04C;
  localparam logic [ADDR_W-1:0] TAP_INIT_OFFSET = 12'h050;
  localparam logic [ADDR_W-1:0] DC_OFFSET = 12'h054;
  localparam logic [ADDR_W-1:0] GAIN_OFFSET = 12'h058;
  localparam logic [ADDR_W-1:0] LOS_CFG_OFFSET = 12'h05C;
  localparam logic [ADDR_W-1:0] LOS_ASSERT_OFFSET = 12'h060;
  localparam logic [ADDR_W-1:0] LOS_DEASSERT_OFFSET = 12'h064;
  localparam logic [ADDR_W-1:0] ATC_OFFSET = 12'h068;
  localparam logic [ADDR_W-1:0] TRAIN_OFFSET = 12'h06C;
  localparam logic [ADDR_W-1:0] PRBS_POLY_OFFSET = 12'h070;
  localparam logic [ADDR_W-1:0] RELOCK_OFFSET = 12'h074;
  localparam logic [ADDR_W-1:0] ATC_MARGIN_OFFSET = 12'h09C;
  localparam logic [ADDR_W-1:0] COEF_INIT_BASE = 12'h100;
  localparam logic [ADDR_W-1:0] SNAP_OFFSET = 12'h200;
  localparam logic [ADDR_W-1:0] TAP_RB_OFFSET = 12'h204;
  localparam logic [ADDR_W-1:0] LEVEL01_RB_OFFSET = 12'h208;
  localparam logic [ADDR_W-1:0] LEVEL23_RB_OFFSET = 12'h20C;
  localparam logic [ADDR_W-1:0] THR01_RB_OFFSET = 12'h210;
  localparam logic [ADDR_W-1:0] THR2_RB_OFFSET = 12'h214;
  localparam logic [ADDR_W-1:0] COEF_RB_BASE = 12'h280;
  localparam logic [ADDR_W-1:0] PRBS_ERRORS_OFFSET = 12'h300;
  localparam logic [ADDR_W-1:0] PRBS_BITS_OFFSET = 12'h304;
  localparam logic [ADDR_W-1:0] SEARCH_OFFSET = 12'h078;
  localparam logic [ADDR_W-1:0] SEARCH_STATUS_OFFSET = 12'h308;
  localparam logic [ADDR_W-1:0] SEARCH_TABLE_BASE = 12'h400;  // 16 bytes a point
  localparam logic [ADDR_W-1:0] SEARCH_TABLE_END = 12'h480;
  localparam logic [ADDR_W-1:0] WINDOW_BASE = 12'h200;  // datapath windows from here up

  // MONITOR OFFSETS
  localparam logic [ADDR_W-1:0] SNR_CFG_OFFSET = 12'h080;
  localparam logic [ADDR_W-1:0] PE_MARGIN_OFFSET = 12'h084;
  localparam logic [ADDR_W-1:0] HIST_CTRL_OFFSET = 12'h218;
  localparam logic [ADDR_W-1:0] SNR_DB_OFFSET = 12'h310;
  localparam logic [ADDR_W-1:0] SNR_SIGNAL_OFFSET = 12'h314;
  localparam logic [ADDR_W-1:0] SNR_ERROR_OFFSET = 12'h318;
  localparam logic [ADDR_W-1:0] PE_ERRORS_OFFSET = 12'h320;
  localparam logic [ADDR_W-1:0] PE_BITS_OFFSET = 12'h324;
  localparam logic [ADDR_W-1:0] LEVEL_MON_CFG_OFFSET = 12'h090;
  localparam logic [ADDR_W-1:0] LEVEL_MON_OFFSET = 12'h31C;
  localparam logic [ADDR_W-1:0] HIST_BASE = 12'h800;  // bins up to 0xFFC
  // MLSE BUILD REGISTERS
  localparam logic [ADDR_W-1:0] MLSE_CFG_OFFSET = 12'h0A0;
  localparam logic [ADDR_W-1:0] TABLE_INIT_BASE = 12'h500;
  localparam logic [ADDR_W-1:0] TABLE_RB_BASE = 12'h580;
  localparam int MLSE_BLOCK_LSB = 0;
  localparam int MLSE_BLOCK_W = 7;
  localparam int MLSE_ACQ_LSB = 8;
  localparam int MLSE_ACQ_W = 6;
  localparam int MLSE_TB_LSB = 16;
  localparam int MLSE_TB_W = 6;

  // CONSTANT REGISTERS
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h544D_4501;

  // BUILD FIELDS
  localparam int BUILD_P_LSB = 0;
  localparam int BUILD_P_W = 8;
  localparam int BUILD_NTAPS_LSB = 8;
  localparam int BUILD_NTAPS_W = 5;
  localparam int BUILD_ADC_W_LSB = 13;
  localparam int BUILD_ADC_W_W = 4;
  localparam int BUILD_COEF_W_LSB = 17;
  localparam int BUILD_COEF_W_W = 4;
  localparam int BUILD_SPS_LSB = 21;
  localparam int BUILD_SPS_W = 2;
  localparam int BUILD_MAX_POS_LSB = 23;
  localparam int BUILD_MAX_POS_W = 4;
  localparam int BUILD_MLSE_BIT = 27;

  // CTRL AND COMMIT FIELDS
  localparam int CTRL_FREEZE_BIT = 0;
  localparam int CTRL_DD_NOW_BIT = 1;
  localparam int CTRL_CNT_CLEAR_BIT = 2;
  localparam int COMMIT_GO_BIT = 0;
  localparam int COMMIT_RELOAD_FFE_BIT = 1;
  localparam int COMMIT_RELOAD_LVL_BIT = 2;
  localparam int COMMIT_PENDING_BIT = 0;
  localparam int COMMIT_IN_FLIGHT_BIT = 1;

  // STATUS FIELDS
  localparam int STATUS_PENDING_BIT = 0;
  localparam int STATUS_IN_FLIGHT_BIT = 1;
  localparam int STATUS_LOS_BIT = 2;
  localparam int STATUS_RESET_BIT = 3;
  localparam int STATUS_EPOCH_LSB = 4;
  localparam int STATUS_LOCKED_BIT = 6;
  localparam int STATUS_TRAINING_BIT = 7;
  localparam int STATUS_SNR_VALID_BIT = 8;
  localparam int STATUS_CNT_SAT_BIT = 9;
  localparam int STATUS_HIST_HELD_BIT = 10;

  // INTERRUPT BITS
  localparam int IRQ_W = 8;
  localparam int IRQ_COMMIT_BIT = 0;
  localparam int IRQ_LOS_SET_BIT = 1;
  localparam int IRQ_LOS_CLEAR_BIT = 2;
  localparam int IRQ_WINDOW_BIT = 3;
  localparam int IRQ_LOCK_BIT = 4;
  localparam int IRQ_LOCK_LOST_BIT = 5;
  localparam int IRQ_SNR_BIT = 6;
  localparam int IRQ_CNT_SAT_BIT = 7;

  // MODE FIELDS
  localparam int MODE_PAM4_BIT = 0;
  localparam int MODE_ALG_LSB = 4;
  localparam int MODE_ALG_W = 2;
  localparam int MODE_ADAPT_FFE_BIT = 8;
  localparam int MODE_ADAPT_TAP_BIT = 9;
  localparam int MODE_ADAPT_LVL_BIT = 10;
  localparam int MODE_ATC_EN_BIT = 11;

  // STEP FIELDS
  localparam int STEP_W = 5;
  localparam int STEP_FFE_LSB = 0;
  localparam int STEP_TAP_LSB = 8;
  localparam int STEP_LVL_LSB = 16;
  localparam int STEP_LEAK_LSB = 24;
  localparam int STEP_MIN = 4;
  localparam int STEP_MAX = 20;

  // STEP SCHEDULE FIELDS
  localparam logic [ADDR_W-1:0] GEAR_OFFSET = 12'h088;
  localparam logic [ADDR_W-1:0] GEAR_STATUS_OFFSET = 12'h08C;
  localparam int GEAR_START_LSB = 0;
  localparam int GEAR_START_W = 5;
  localparam int GEAR_START_MAX = 16;
  localparam int GEAR_WORDS_LSB = 8;
  localparam int GEAR_WORDS_W = 16;
  localparam int GEAR_EN_BIT = 31;
  localparam int GEAR_STATUS_EXP_LSB = 0;
  localparam int GEAR_STATUS_ARMED_BIT = 8;
  localparam int GEAR_STATUS_COUNT_LSB = 16;
  localparam int LEAK_MIN = 8;  // zero turns leakage off

  // FFE FIELDS
  localparam int FFE_FIELD_W = 5;
  localparam int FFE_NACT_LSB = 0;
  localparam int FFE_CURSOR_LSB = 8;
  localparam int NACT_MIN = 5;

  // POSITION FIELDS
  localparam int NPOS_LSB = 0;
  localparam int NPOS_W = 4;
  localparam int POS_PER_REGISTER = 4;
  localparam int POS_STRIDE = 8;

  // SIGNED PAIRS AND SINGLE FIELDS
  localparam int FIELD_LOW_LSB = 0;
  localparam int FIELD_HIGH_LSB = 16;

  // DC, GAIN AND LOS FIELDS
  localparam int DC_EN_BIT = 0;
  localparam int DC_SHIFT_LSB = 8;
  localparam int DC_SHIFT_W = 5;
  localparam int DC_SHIFT_MIN = 9;
  localparam int DC_SHIFT_MAX = 24;
  localparam int GAIN_LSB = 0;
  localparam int GAIN_W = 8;
  localparam int LOS_MAG_LSB = 0;
  localparam int LOS_MAG_W = 8;
  localparam int LOS_WIN_LSB = 16;
  localparam int LOS_WIN_W = 16;
  localparam int LOS_COUNT_LSB = 0;
  localparam int LOS_COUNT_W = 24;

  // ATC FIELDS
  localparam int ATC_WIN_LSB = 0;
  localparam int ATC_WIN_W = 5;
  localparam int ATC_BIN_LSB = 8;
  localparam int ATC_BIN_W = 3;
  localparam int ATC_SMOOTH_LSB = 12;
  localparam int ATC_SMOOTH_W = 2;
  localparam int ATC_STEP_LSB = 16;
  localparam int ATC_STEP_W = 8;
  localparam int ATC_WIN_MIN = 12;
  localparam int ATC_WIN_MAX = 20;
  localparam int ATC_BIN_MAX = 4;
  localparam int ATC_STEP_MIN = 1;
  localparam int ATC_NO_LABEL_BIT = 24;
  localparam int ATC_LABEL_ONLY_BIT = 25;
  localparam int ATC_MARGIN_LSB = 0;
  localparam int ATC_MARGIN_W = 16;

  // TRAINING FIELDS
  localparam int TRAIN_EN_BIT = 0;
  localparam int TRAIN_HOLD_BIT = 1;
  localparam int TRAIN_LOCK_RUN_LSB = 8;
  localparam int TRAIN_LOCK_RUN_W = 8;
  localparam int TRAIN_WORDS_LSB = 16;
  localparam int TRAIN_WORDS_W = 16;
  localparam int LOCK_RUN_MIN = 8;
  localparam int PRBS_POLY_LSB = 0;
  localparam int PRBS_POLY_W = 31;
  localparam int RELOCK_WIN_LSB = 0;
  localparam int RELOCK_WIN_W = 16;
  localparam int RELOCK_LIMIT_LSB = 16;
  localparam int RELOCK_LIMIT_W = 16;

  // SNAPSHOT
  localparam int SNAP_BIT = 0;

  // MONITOR FIELDS
  localparam int SNR_EN_BIT = 0;
  localparam int SNR_WIN_LSB = 8;
  localparam int SNR_WIN_W = 5;
  localparam int SNR_WIN_MAX = 16;
  localparam int HIST_HOLD_BIT = 0;
  localparam int HIST_HELD_BIT = 1;
  localparam int HIST_INDEX_W = 9;
  localparam int SNR_DB_W = 16;
  localparam int COUNTERS = 4;  // PRBS_ERRORS, PRBS_BITS, PE_ERRORS, PE_BITS
  localparam int COUNT_PRBS_ERRORS = 0;
  localparam int COUNT_PRBS_BITS = 1;
  localparam int COUNT_PE_ERRORS = 2;
  localparam int COUNT_PE_BITS = 3;
  localparam int LEVEL_EN_BIT = 0;
  localparam int LEVEL_WIN_LSB = 8;
  localparam int LEVEL_WIN_W = 4;
  localparam int LEVEL_WIN_MAX = 12;
  localparam int LEVEL_WIN_RESET = 6;
  localparam int LEVEL_MEAN_LSB = 0;
  localparam int LEVEL_MEAN_W = 17;  // P * 2**(ADC_W+1) at P = 128, ADC_W = 8
  localparam int LEVEL_VALID_BIT = 31;
  // START-POINT SEARCH FIELDS
  localparam int SEARCH_EN_BIT = 0;
  localparam int SEARCH_POINTS_LSB = 8;
  localparam int SEARCH_POINTS_W = 4;
  localparam int SEARCH_HOLD_LSB = 16;
  localparam int SEARCH_HOLD_W = 16;
  localparam int SEARCH_HOLD_BASE = 26;  // loop delay of a point in words, plus one
  localparam int SEARCH_POINT_LSB = 0;
  localparam int SEARCH_LAST_LSB = 4;
  localparam int SEARCH_TRIED_LSB = 8;
  localparam int SEARCH_WORD_BIT = 16;
  localparam int SEARCH_LOCKED_BIT = 17;

endpackage
