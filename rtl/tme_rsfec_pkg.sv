// Code, timing and register constants of the Reed-Solomon decoder.
package tme_rsfec_pkg;
  import tme_gf_pkg::*;

  // CODE
  localparam int RS_N = 544;
  localparam int RS_K = 514;
  localparam int RS_T = 15;
  localparam int RS_PARITY = RS_N - RS_K;  // syndromes and generator roots
  localparam int SYM_W = GF_M;

  // WORDS
  localparam int WORD_SYMBOLS = 32;
  localparam int WORD_W = WORD_SYMBOLS * SYM_W;
  localparam int CW_WORDS = RS_N / WORD_SYMBOLS;
  localparam int CW_BITS = RS_N * SYM_W;
  localparam int INDEX_W = 5;  // word index 0 to 16
  localparam int OFFSET_W = 13;  // offset 0 to 5439
  localparam int POSITION_W = 10;  // time index 0 to 543
  localparam int ERRORS_W = 4;  // 0 to 15 corrected symbols
  localparam int BIT_ERRORS_W = 8;  // 0 to 150 corrected bits
  localparam int LENGTH_W = 5;  // solver register length 0 to 30
  localparam int NONZERO_W = 10;  // nonzero received symbols 0 to 544
  localparam int MAX_P = 128;

  // PIPELINE TIMING
  // Cycles after E, the cycle that presents word 16 of a codeword.
  localparam int AT_SYNDROME = 3;
  localparam int AT_KEY = 36;
  localparam int AT_RESULT = 60;
  localparam int AT_OUTPUT = 61;
  localparam int LIST_HOLD = 17;  // cycles the list stays unless a new result comes
  localparam int L_OUT = AT_OUTPUT + 1;  // from the cycle of the last input bit

  // DATA BUFFER
  // Words are held from their write to the read of word 16 for O + 16.
  function automatic int buffer_depth(input int p);
    int needed;
    int depth;
    needed = 18 + (78 * p + 159) / 160;
    depth  = 1;
    while (depth < needed) begin
      depth = depth * 2;
    end
    return depth;
  endfunction

  // LOCK STATES
  typedef enum logic [1:0] {
    LOCK_HUNT    = 2'd0,
    LOCK_CONFIRM = 2'd1,
    LOCK_LOCKED  = 2'd2
  } lock_state_t;

  // FIELDS
  localparam int COUNT_W = 4;  // LOCK_GOOD and LOSS_BAD
  localparam int WINDOW_W = 5;
  localparam int THRESHOLD_W = 32;
  localparam int LOST_W = 16;
  localparam int SLIPS_W = 32;
  localparam int HIST_BINS = RS_T + 2;
  localparam int UNCORRECTABLE_WEIGHT = RS_T + 1;  // symbol errors of an uncorrectable codeword

  // REGISTER DEFAULTS
  localparam logic [31:0] ID_VALUE = 32'h544D_5201;
  localparam int LOCK_GOOD_RESET = 3;
  localparam int LOSS_BAD_RESET = 3;
  localparam int WINDOW_RESET = 10;
  localparam int WINDOW_MAX = 20;
  localparam int ACT_RESET = 2048;
  localparam int DEACT_RESET = 1024;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_LOCK_CFG = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_LOCK_LOST = 12'h014;
  localparam logic [11:0] REG_SLIPS = 12'h018;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h01C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h020;
  localparam logic [11:0] REG_MON_CTRL = 12'h024;
  localparam logic [11:0] REG_DEGRADE_CFG = 12'h028;
  localparam logic [11:0] REG_DEGRADE_ACT = 12'h02C;
  localparam logic [11:0] REG_DEGRADE_DEACT = 12'h030;
  localparam logic [11:0] REG_DEGRADE_LAST = 12'h034;
  localparam logic [11:0] REG_CODEWORDS = 12'h100;
  localparam logic [11:0] REG_CORRECTED_CW = 12'h108;
  localparam logic [11:0] REG_UNCORRECTABLE = 12'h110;
  localparam logic [11:0] REG_SYMBOLS = 12'h118;
  localparam logic [11:0] REG_BITS = 12'h120;
  localparam logic [11:0] REG_HIST = 12'h140;
  localparam logic [11:0] REG_LAST = 12'h1C4;

  // FIELD POSITIONS
  localparam int CTRL_CORRECT_EN = 0;
  localparam int CTRL_RESTART = 8;
  localparam int LOCK_CFG_GOOD = 0;
  localparam int LOCK_CFG_BAD = 8;
  localparam int STATUS_LOCK = 0;
  localparam int STATUS_DEGRADED = 1;
  localparam int STATUS_STATE = 2;
  localparam int STATUS_RESET = 4;
  localparam int STATUS_OFFSET = 16;
  localparam int MON_CTRL_SNAPSHOT = 0;
  localparam int MON_CTRL_CLEAR = 1;
  localparam int PARAM_CNT_W = 8;

  // INTERRUPT BITS
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_DEGRADED_SET = 2;
  localparam int IRQ_DEGRADED_CLEARED = 3;
  localparam int IRQ_BITS = 4;

endpackage
