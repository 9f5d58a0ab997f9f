// Shared constants, types and register defaults of the clock-recovery block.
package tme_cdr_pkg;

  // LIMITS
  localparam int MAX_P = 128;
  localparam int CODE_W = 7;  // 128 interpolator steps per UI

  // BUILDS
  // The values of the equalizer's BUILD parameter.
  localparam int BUILD_DFE = 0;
  localparam int BUILD_MLSE = 1;

  // NUMBER FORMATS
  // Widths hold the largest build (P = 128, ADC_W = 8) without a wrap.
  localparam int Z_W = 18;  // timing error of a word
  localparam int A_W = 15;  // sum of absolute samples of a word
  localparam int LV_FRAC = 4;
  localparam int LV_W = A_W + LV_FRAC;
  localparam int LVI_W = A_W;
  localparam int E_W = 25;  // slicer-error sum of a word
  localparam int S_W = 35;  // slicer-error sum of a lock window
  localparam int PH_W = 24;  // phase accumulator, one UI per 2**PH_W
  localparam int F_W = 28;  // frequency register, 2**-32 UI per cycle
  localparam int F_TO_PH = 8;  // F >>> F_TO_PH is the phase step per cycle
  localparam int CODE_SHIFT = PH_W - CODE_W;
  localparam int LV_SHIFT = 3;  // level filter time constant in words
  localparam int E_HISTORY = 4;  // frequency-aid lag in early words
  localparam int KP_FRAC = 6;
  localparam int PT_LIMIT_LOG = PH_W - 1 + KP_FRAC;  // |Z| * 2**KP stays below this power of two
  localparam int KI_FRAC = 4;

  // PIPELINE TIMING
  // Cycles after the word is on the observation port.
  localparam int AT_SUMS = 4;
  localparam int LOOP_LATENCY = 6;

  // FIELDS
  localparam int GAIN_W = 4;
  localparam int FD_SHIFT_W = 5;
  localparam int STEP_W = 3;
  localparam int WIN_W = 4;
  localparam int THR_W = 8;
  localparam int RUN_W = 4;
  localparam int ACQ_WINDOWS_W = 8;
  localparam int LOST_W = 16;

  // REGISTER DEFAULTS
  localparam int ID_VALUE = 32'h544D_4303;
  localparam int KP_RESET = 10;
  localparam int KI_RESET = 6;
  localparam int KP_ACQ_RESET = 11;
  localparam int KI_ACQ_RESET = 11;
  localparam int FD_SHIFT_RESET = 19;
  localparam int FD_SHIFT_MAX = 24;
  localparam int MAX_STEP_RESET = 4;
  localparam int MAX_STEP_LIMIT = 4;
  localparam int LOCK_WIN_RESET = 8;
  localparam int LOCK_WIN_MIN = 2;
  localparam int LOCK_WIN_MAX = 10;
  localparam int THR_LOCK_RESET = 88;
  localparam int THR_LOST_RESET = 112;
  localparam int LOCK_RUN_RESET = 1;
  localparam int LOCK_RUN_MIN = 1;
  localparam int ACQ_WINDOWS_RESET = 16;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_GAIN = 12'h00C;
  localparam logic [11:0] REG_SLEW = 12'h010;
  localparam logic [11:0] REG_PHASE_OFFSET = 12'h014;
  localparam logic [11:0] REG_OVERRIDE_CODE = 12'h018;
  localparam logic [11:0] REG_CODE_INIT = 12'h01C;
  localparam logic [11:0] REG_LOCK_CFG = 12'h020;
  localparam logic [11:0] REG_ACQ_CFG = 12'h024;
  localparam logic [11:0] REG_STATUS = 12'h028;
  localparam logic [11:0] REG_FREQ = 12'h02C;
  localparam logic [11:0] REG_PHASE = 12'h030;
  localparam logic [11:0] REG_LEVEL = 12'h034;
  localparam logic [11:0] REG_WINDOW_ERROR = 12'h038;
  localparam logic [11:0] REG_LOCK_LOST = 12'h03C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;

  // INTERRUPT BITS
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_ESCAPE = 2;
  localparam int IRQ_F_LIMIT = 3;
  localparam int IRQ_BITS = 4;

  // GAIN LIMIT
  // The largest KP for which the largest timing error, 3 P 2**ADC_W, keeps
  // the phase term below half a UI.
  function automatic int kp_limit(input int p, input int adc_w);
    int limit;
    limit = 0;
    for (int k = 0; k < (1 << GAIN_W); k++) begin
      if ((longint'(3 * p) << (adc_w + k)) < (longint'(1) << PT_LIMIT_LOG)) begin
        limit = k;
      end
    end
    return limit;
  endfunction

  // LEVEL VALUES
  // L(d) = 2d - 3 for a level index d.
  function automatic logic signed [2:0] level_value(input logic [1:0] decision);
    return 3'(signed'({1'b0, decision, 1'b0}) - 3);
  endfunction

endpackage
