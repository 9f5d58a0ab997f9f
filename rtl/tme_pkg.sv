// Shared constants, types and register defaults of the equalizer.
package tme_pkg;

  // LIMITS
  localparam int MAX_P = 128;
  localparam int MAX_NTAPS = 31;
  localparam int MAX_POS_BUILT = 8;
  localparam int FIELD_W = 16;  // signed register fields
  localparam int POS_W = 7;
  localparam int EPOCH_W = 2;

  // NUMBER FORMATS
  localparam int AF = 20;  // fraction bits below every adaptive LSB
  localparam int B_W = 10;  // DFE tap
  localparam int BF = 9;
  localparam int PRECOND_W = 14;  // LMS preconditioner coefficients
  localparam int PRECOND_FRAC = 8;
  localparam int PRECOND_ONE = 1 << PRECOND_FRAC;
  localparam int PRECOND_WINDOW = 256;  // words
  localparam int PRECOND_SAMPLES = 8;  // samples of each word counted
  localparam int PRECOND_LAG = 2;  // symbols between a word's last sample and its newest filtered sample
  localparam int HIST_BINS = 64;
  localparam int HIST_W = 21;

  // PIPELINE TIMING
  // Cycles after the word is sampled at adc_data.
  localparam int AT_FFE_IN = 3;
  localparam int AT_DFE_IN = 11;
  localparam int AT_SLICER_IN = 17;
  localparam int AT_ADAPT_IN = 18;
  localparam int AT_PUBLISH = 26;
  localparam int AT_THR_PUBLISH = 40;
  localparam int PUBLISH_LAG = 24;  // publish of word n used by block starts n+24 cycles on
  localparam int THR_LAG = 30;
  localparam int COMMIT_GAP = 27;
  localparam int TRAIN_ENGINE_CYCLES = 512;  // lock allowed this long after a restart
  localparam int GEAR_STATUS_W = 22;  // count, armed, offset

  // START-POINT TABLE
  // BEGIN GENERATED BLOCK
  // Written by dv/scripts/tme_start_points.py from the channel model, do not edit.
  // Taps cursor-2 to cursor+2 in units of 2**-10, the DFE tap in units of 2**-9.
  localparam int SEARCH_POINTS = 8;
  localparam int SEARCH_DEFAULT_POINTS = 6;
  localparam int SEARCH_DEFAULT_HOLD = 64;
  localparam int SEARCH_COEF[SEARCH_POINTS][5] = '{
      '{0, 0, 1024, 0, 0},
      '{312, -802, 1355, 1624, -575},
      '{19, -146, 1083, 149, -22},
      '{46, -250, 1210, 242, -52},
      '{105, -431, 1397, 390, -118},
      '{-57, -166, 1719, 71, -30},
      '{0, 0, 1024, 0, 0},
      '{0, 0, 1024, 0, 0}
  };
  localparam int SEARCH_TAP[SEARCH_POINTS] = '{0, 464, 144, 212, 300, 432, 0, 0};
  // END GENERATED BLOCK
  // MLSE BUILD
  localparam int MLSE_BLOCK_DEFAULT = 50;
  localparam int MLSE_ACQ_DEFAULT = 16;
  localparam int MLSE_TB_DEFAULT = 16;
  localparam int MLSE_OUT_LAG = 17;  // s_n = t_u + WIN + MLSE_OUT_LAG
  localparam int TABLE_ENTRIES = 16;  // T[i][j] at entry 4*i + j

  // ENUMERATIONS
  typedef enum logic [1:0] {
    ALG_LMS             = 2'd0,
    ALG_LMF             = 2'd1,
    ALG_SIGN_SIGN       = 2'd2,
    ALG_ERROR_THRESHOLD = 2'd3
  } alg_e;

  localparam int BUILD_DFE = 0;
  localparam int BUILD_MLSE = 1;

  // WORD TAG
  // Travels with every word through the pipeline.
  typedef struct packed {
    logic               block_start;
    logic               block_end;
    logic               flag;         // first word of a configuration epoch
    logic [EPOCH_W-1:0] epoch;
    logic [2:0]         point;        // start point of the word's FFE coefficients
    logic               freeze;       // los or CTRL.FREEZE
  } tag_t;

  // ACTIVE CONFIGURATION
  typedef struct packed {
    logic reload_ffe;  // this epoch reloads the FFE
    logic reload_lvl;  // this epoch reloads tap, levels, thresholds
    logic mod_change;  // this epoch changed the modulation
    logic pam4;
    alg_e alg;
    logic adapt_ffe;
    logic adapt_tap;
    logic adapt_lvl;
    logic atc_en;
    logic [4:0] step_ffe;
    logic [4:0] step_tap;
    logic [4:0] step_lvl;
    logic [4:0] leak;
    logic gear_en;  // step schedule
    logic [4:0] gear_start;
    logic [15:0] gear_words;
    logic [4:0] nact;
    logic [4:0] cursor;
    logic [3:0] npos;
    logic [MAX_POS_BUILT-1:0][POS_W-1:0] pos;
    logic [FIELD_W-1:0] eth;
    logic [3:0][FIELD_W-1:0] level;
    logic [2:0][FIELD_W-1:0] thr;
    logic [FIELD_W-1:0] tap_init;
    logic dc_en;
    logic [4:0] dc_shift;
    logic [7:0] gain;
    logic [7:0] los_mag;
    logic [15:0] los_win;
    logic [23:0] los_assert;
    logic [23:0] los_deassert;
    logic [4:0] atc_win;
    logic [2:0] atc_bin;
    logic [1:0] atc_smooth;
    logic [7:0] atc_step;
    logic atc_no_label;
    logic atc_label_only;
    logic [15:0] atc_margin;
    logic [MAX_NTAPS-1:0][FIELD_W-1:0] coef_init;
    logic train_restart;  // this epoch restarts training
    logic train_en;
    logic train_hold;
    logic [7:0] lock_run;
    logic [15:0] train_words;
    logic [30:0] prbs_poly;
    logic [15:0] relock_win;
    logic [15:0] relock_limit;
    // monitors
    logic snr_en;
    logic [4:0] snr_win;
    logic [FIELD_W-1:0] pe_margin;
    logic search_en;
    logic [3:0] search_points;
    logic [15:0] search_hold;
    logic [SEARCH_POINTS-1:0][4:0][FIELD_W-1:0] search_coef;  // taps cursor-2 to cursor+2
    logic [SEARCH_POINTS-1:0][FIELD_W-1:0] search_tap;
    logic [15:0][FIELD_W-1:0] table_init;  // MLSE table, entry 4*i+j
  } cfg_t;

  // DERIVED SIZES
  function automatic int decision_delay(input int ntaps, input int sps);
    return sps * ((ntaps - 1) / sps);
  endfunction

  function automatic int default_cursor(input int ntaps);
    return (ntaps - 1) / 2;
  endfunction

  function automatic int mlse_window(input int block, input int acq, input int tb);
    return acq + block + tb;
  endfunction

  // Words that must follow a word before its last window is complete
  function automatic int mlse_wait_words(input int p, input int tb);
    return 1 + (tb - 1) / p;
  endfunction

  // REGISTER DEFAULTS
  function automatic logic [FIELD_W-1:0] scaled_level(input int value, input int adc_w);
    return FIELD_W'((value * (1 << adc_w)) / 256);
  endfunction

  function automatic cfg_t cfg_default(input int p, input int ntaps, input int adc_w,
                                       input int coef_w, input int max_pos);
    cfg_t cfg;
    cfg = '0;
    cfg.pam4 = 1'b1;
    cfg.alg = ALG_LMS;
    cfg.adapt_ffe = 1'b1;
    cfg.adapt_tap = 1'b1;
    cfg.adapt_lvl = 1'b1;
    cfg.step_ffe = 5'd10;
    cfg.step_tap = 5'd10;
    cfg.step_lvl = 5'd10;
    cfg.gear_words = 16'd256;
    cfg.nact = 5'(ntaps);
    cfg.cursor = 5'(default_cursor(ntaps));
    cfg.npos = 4'(max_pos);
    for (int i = 0; i < MAX_POS_BUILT; i++) begin
      cfg.pos[i] = (i < max_pos) ? POS_W'((i * p) / max_pos) : '0;
    end
    cfg.eth = 16'd64;
    cfg.level[0] = scaled_level(-384, adc_w);
    cfg.level[1] = scaled_level(-128, adc_w);
    cfg.level[2] = scaled_level(128, adc_w);
    cfg.level[3] = scaled_level(384, adc_w);
    cfg.thr[0] = scaled_level(-256, adc_w);
    cfg.thr[1] = '0;
    cfg.thr[2] = scaled_level(256, adc_w);
    cfg.dc_en = 1'b1;
    cfg.dc_shift = 5'd12;
    cfg.gain = 8'd64;
    cfg.los_mag = 8'd16;
    cfg.los_win = 16'd16;
    cfg.los_assert = 24'd16;
    cfg.los_deassert = 24'd64;
    cfg.atc_win = 5'd16;
    cfg.atc_bin = 3'd2;
    cfg.atc_smooth = 2'd1;
    cfg.atc_step = 8'd8;
    cfg.coef_init[default_cursor(ntaps)] = FIELD_W'(1 << (coef_w - 2));
    cfg.train_hold = 1'b1;
    cfg.lock_run = 8'd64;
    cfg.train_words = 16'd4096;
    cfg.prbs_poly = 31'h4800_0000;
    cfg.relock_win = 16'd16;
    cfg.relock_limit = 16'd400;
    cfg.snr_win = 5'd10;
    cfg.pe_margin = scaled_level(32, adc_w);
    cfg.search_points = 4'(SEARCH_DEFAULT_POINTS);
    cfg.search_hold = 16'(SEARCH_DEFAULT_HOLD);
    for (int q = 0; q < SEARCH_POINTS; q++) begin
      for (int d = 0; d < 5; d++) begin
        cfg.search_coef[q][d] = FIELD_W'(SEARCH_COEF[q][d] >>> (12 - coef_w));
      end
      cfg.search_tap[q] = FIELD_W'(SEARCH_TAP[q]);
    end
    for (int entry = 0; entry < 16; entry++) begin
      cfg.table_init[entry] = cfg.level[entry%4];
    end
    return cfg;
  endfunction

endpackage
