package tme_tb_regs_pkg;

  // CONTROL AND STATUS
  localparam int REG_ID           = 'h000;
  localparam int REG_BUILD        = 'h004;
  localparam int REG_CTRL         = 'h008;
  localparam int REG_COMMIT       = 'h00C;
  localparam int REG_STATUS       = 'h010;
  localparam int REG_IRQ_STATUS   = 'h014;
  localparam int REG_IRQ_ENABLE   = 'h018;

  // SHADOW REGISTERS
  localparam int REG_MODE         = 'h020;
  localparam int REG_STEP         = 'h024;
  localparam int REG_FFE          = 'h028;
  localparam int REG_NPOS         = 'h02C;
  localparam int REG_POS0         = 'h030;
  localparam int REG_POS1         = 'h034;
  localparam int REG_ETH          = 'h038;
  localparam int REG_LEVEL01      = 'h040;
  localparam int REG_LEVEL23      = 'h044;
  localparam int REG_THR01        = 'h048;
  localparam int REG_THR2         = 'h04C;
  localparam int REG_TAP_INIT     = 'h050;
  localparam int REG_DC           = 'h054;
  localparam int REG_GAIN         = 'h058;
  localparam int REG_LOS_CFG      = 'h05C;
  localparam int REG_LOS_ASSERT   = 'h060;
  localparam int REG_LOS_DEASSERT = 'h064;
  localparam int REG_ATC          = 'h068;
  localparam int REG_TRAIN        = 'h06C;
  localparam int REG_PRBS_POLY    = 'h070;
  localparam int REG_RELOCK       = 'h074;
  localparam int REG_COEF_INIT    = 'h100;  // plus 4j
  localparam int REG_SNR_CFG      = 'h080;
  localparam int REG_PE_MARGIN    = 'h084;
  localparam int REG_GEAR         = 'h088;
  localparam int REG_GEAR_STATUS  = 'h08C;  // read only
  localparam int GEAR_START_MAX   = 16;

  // DATAPATH WINDOWS
  localparam int REG_SNAP         = 'h200;
  localparam int REG_TAP_RB       = 'h204;
  localparam int REG_LEVEL01_RB   = 'h208;
  localparam int REG_LEVEL23_RB   = 'h20C;
  localparam int REG_THR01_RB     = 'h210;
  localparam int REG_THR2_RB      = 'h214;
  localparam int REG_COEF_RB      = 'h280;  // plus 4j
  localparam int REG_PRBS_ERRORS  = 'h300;
  localparam int REG_PRBS_BITS    = 'h304;
  localparam int REG_SEARCH        = 'h078;
  localparam int REG_ATC_MARGIN    = 'h09C;
  localparam int REG_HIST_CTRL     = 'h218;
  localparam int REG_HIST          = 'h800;  // plus 4i, i below 512
  localparam int unsigned HIST_CTRL_HOLD = 32'h1;
  localparam int unsigned HIST_CTRL_HELD = 32'h2;
  localparam int REG_SEARCH_STATUS = 'h308;
  localparam int REG_SP            = 'h400;  // plus 16q + 4k, k below 3
  localparam int SEARCH_ENTRIES    = 8;

  // MLSE BUILD
  localparam int REG_MLSE_CFG     = 'h0A0;  // zero in the DFE build
  localparam int REG_TABLE_INIT   = 'h500;  // plus 4*(4i+j), MLSE build only
  localparam int REG_TABLE_RB     = 'h580;  // plus 4*(4i+j), MLSE build only
  // MONITORS
  localparam int REG_SNR_DB       = 'h310;
  localparam int REG_SNR_SIGNAL   = 'h314;
  localparam int REG_SNR_ERROR    = 'h318;
  localparam int REG_PE_ERRORS    = 'h320;
  localparam int REG_PE_BITS      = 'h324;
  localparam int REG_LEVEL_MON_CFG = 'h090;  // takes effect at once, not a shadow register
  localparam int REG_LEVEL_MON    = 'h31C;
  localparam int unsigned LEVEL_MON_VALID = 32'h8000_0000;
  localparam int unsigned LEVEL_MON_MEAN  = 32'h0001_FFFF;
  localparam int LEVEL_WIN_MAX    = 12;
  localparam int HIST_WORDS       = 512;

  // FIELDS
  localparam int unsigned COMMIT_GO         = 32'h1;
  localparam int unsigned COMMIT_RELOAD_FFE = 32'h2;
  localparam int unsigned COMMIT_RELOAD_LVL = 32'h4;
  localparam int BRING_UP_POST = 64;  // post-cursor of the bring-up, 1/256 of the levels
  localparam int ESTIMATE_SYMBOLS = 8192;  // record symbols of the label estimate printed for comparison
  localparam int BRING_UP_LEVEL_WIN = 6;  // LEVEL_MON_CFG.WIN of the bring-up, 64 words

  localparam int unsigned STATUS_PENDING    = 32'h01;
  localparam int unsigned STATUS_IN_FLIGHT  = 32'h02;
  localparam int unsigned STATUS_LOS        = 32'h04;
  localparam int unsigned STATUS_RST        = 32'h08;
  localparam int unsigned STATUS_LOCKED     = 32'h40;
  localparam int unsigned STATUS_TRAINING   = 32'h80;

  localparam int unsigned CTRL_FREEZE       = 32'h1;
  localparam int unsigned CTRL_DD_NOW       = 32'h2;
  localparam int unsigned CTRL_CNT_CLEAR    = 32'h4;

  localparam int unsigned STATUS_SNR_VALID  = 32'h100;
  localparam int unsigned STATUS_CNT_SAT    = 32'h200;
  localparam int unsigned STATUS_HIST_HELD  = 32'h400;

  localparam int unsigned IRQ_SNR           = 32'h40;
  localparam int unsigned IRQ_CNT_SAT       = 32'h80;
  localparam int unsigned IRQ_ALL_MONITORS  = 32'hFF;


  localparam int unsigned IRQ_COMMIT        = 32'h1;
  localparam int unsigned IRQ_LOS_SET       = 32'h2;
  localparam int unsigned IRQ_LOS_CLEAR     = 32'h4;
  localparam int unsigned IRQ_WINDOW        = 32'h8;
  localparam int unsigned IRQ_LOCK          = 32'h10;
  localparam int unsigned IRQ_LOCK_LOST     = 32'h20;
  localparam int unsigned IRQ_ALL           = 32'h3F;

  localparam int unsigned PRBS31_POLY       = 32'h4800_0000;  // x^31 + x^28 + 1

  localparam int ALG_LMS = 0;
  localparam int ALG_LMF = 1;
  localparam int ALG_SIGN_SIGN = 2;
  localparam int ALG_ERROR_THRESHOLD = 3;

  localparam int unsigned ID_VALUE = 32'h544D_4501;

  // FIELD PACKING
  function automatic int unsigned mlse_cfg_value(int block, int acq, int tb);
    return (block & 'h7F) | ((acq & 'h3F) << 8) | ((tb & 'h3F) << 16);
  endfunction

  function automatic int unsigned mode_value(bit pam4, int alg, bit adapt_ffe, bit adapt_tap,
                                             bit adapt_lvl, bit atc_en);
    return int'(pam4) | (alg << 4) | (int'(adapt_ffe) << 8) | (int'(adapt_tap) << 9)
         | (int'(adapt_lvl) << 10) | (int'(atc_en) << 11);
  endfunction

  function automatic int unsigned step_value(int ffe, int tap, int lvl, int leak);
    return ffe | (tap << 8) | (lvl << 16) | (leak << 24);
  endfunction

  function automatic int unsigned ffe_value(int nact, int cursor);
    return nact | (cursor << 8);
  endfunction

  function automatic int unsigned atc_value(int win, int bin, int smooth, int step, bit label = 1'b1,
                                            bit dd = 1'b1);
    return win | (bin << 8) | (smooth << 12) | (step << 16) | (int'(!label) << 24) | (int'(!dd) << 25);
  endfunction

  function automatic int unsigned train_value(bit enable, bit hold, int lock_run, int words);
    return int'(enable) | (int'(hold) << 1) | (lock_run << 8) | (words << 16);
  endfunction

  function automatic int unsigned search_value(bit enable, int points, int hold);
    return int'(enable) | (points << 8) | (hold << 16);
  endfunction

  function automatic int unsigned gear_value(bit enable, int start, int words);
    return start | (words << 8) | (int'(enable) << 31);
  endfunction

  function automatic int gear_offset(int unsigned status);
    return status & 'h1F;
  endfunction

  function automatic bit gear_armed(int unsigned status);
    return status[8];
  endfunction

  function automatic int gear_count(int unsigned status);
    return status >> 16;
  endfunction

  localparam int LOCK_RUN_MIN = 8;
  localparam int LOCK_RUN_MAX = 255;

  function automatic int hold_min(int lock_run, int p);
    return 26 + (lock_run + p - 1) / p;
  endfunction

  // Start point q as V at COEF_W = 12, taps c-2 to c+2 and then the DFE tap.
  function automatic void start_point_reset(int q, int coef_w, output int coef[5], output int tap);
    int table_values[6][6] = '{
        '{0, 0, 1024, 0, 0, 0},
        '{312, -802, 1355, 1624, -575, 464},
        '{19, -146, 1083, 149, -22, 144},
        '{46, -250, 1210, 242, -52, 212},
        '{105, -431, 1397, 390, -118, 300},
        '{-57, -166, 1719, 71, -30, 432}};
    int entry;
    entry = (q < 6) ? q : 0;
    for (int d = 0; d < 5; d++) coef[d] = table_values[entry][d] >>> (12 - coef_w);
    tap = table_values[entry][5];
  endfunction

  // The three words of start point q: sp(-2) sp(-1), sp(0) sp(1), sp(2) spb.
  function automatic void start_point_words(int coef[5], int tap, output int unsigned words[3]);
    words[0] = (coef[0] & 'hFFFF) | ((coef[1] & 'hFFFF) << 16);
    words[1] = (coef[2] & 'hFFFF) | ((coef[3] & 'hFFFF) << 16);
    words[2] = (coef[4] & 'hFFFF) | ((tap & 'hFFFF) << 16);
  endfunction

  function automatic int unsigned relock_value(int window, int limit);
    return window | (limit << 16);
  endfunction

  function automatic int unsigned dc_value(bit enable, int shift);
    return int'(enable) | (shift << 8);
  endfunction

  function automatic int unsigned los_cfg_value(int mag, int window);
    return mag | (window << 16);
  endfunction

  function automatic int unsigned snr_cfg_value(bit enable, int window);
    return int'(enable) | (window << 8);
  endfunction

  function automatic int unsigned level_cfg_value(bit enable, int window);
    return int'(enable) | (window << 8);
  endfunction

  // Two signed 16-bit fields, as in LEVEL01 and THR01.
  function automatic int unsigned pair_value(int low, int high);
    return (low & 'hFFFF) | ((high & 'hFFFF) << 16);
  endfunction

  function automatic int low_field(int unsigned value);
    return int'(signed'(value[15:0]));
  endfunction

  function automatic int high_field(int unsigned value);
    return int'(signed'(value[31:16]));
  endfunction

  // DOCUMENTED RESET VALUES
  function automatic int scaled(int value, int adc_w);
    return (value * (1 << adc_w)) / 256;
  endfunction

  function automatic int decision_delay(int ntaps, int sps);
    return sps * ((ntaps - 1) / sps);
  endfunction

  // Reset value of a register after both resets, or 0 with known clear where the
  // specification leaves it open (readback windows before a snapshot).
  function automatic int unsigned reset_value(int addr, int p, int ntaps, int adc_w, int coef_w,
                                              int sps, int max_pos, output bit known);
    int unsigned pos_word;
    known = 1'b1;
    if (addr >= REG_SP && addr < REG_SP + 16 * SEARCH_ENTRIES && (addr & 'hF) != 'hC) begin
      int coef[5];
      int tap;
      int unsigned words[3];
      start_point_reset((addr - REG_SP) / 16, coef_w, coef, tap);
      start_point_words(coef, tap, words);
      return words[(addr & 'hF) / 4];
    end
    if (addr >= REG_COEF_INIT && addr < REG_COEF_INIT + 4 * ntaps) begin
      return ((addr - REG_COEF_INIT) / 4 == (ntaps - 1) / 2) ? (1 << (coef_w - 2)) : 0;
    end
    case (addr)
      REG_ID:           return ID_VALUE;
      REG_BUILD:        return p | (ntaps << 8) | (adc_w << 13) | (coef_w << 17) | (sps << 21)
                             | (max_pos << 23);
      REG_CTRL:         return 0;
      REG_COMMIT:       return 0;
      REG_STATUS:       return 0;
      REG_IRQ_STATUS:   return 0;
      REG_IRQ_ENABLE:   return 0;
      REG_MODE:         return mode_value(1, ALG_LMS, 1, 1, 1, 0);
      REG_STEP:         return step_value(10, 10, 10, 0);
      REG_FFE:          return ffe_value(ntaps, (ntaps - 1) / 2);
      REG_NPOS:         return max_pos;
      REG_POS0, REG_POS1: begin
        pos_word = 0;
        for (int i = 0; i < 4; i++) begin
          int index = (addr == REG_POS1) ? i + 4 : i;
          if (index < max_pos) pos_word |= ((index * p) / max_pos) << (8 * i);
        end
        return pos_word;
      end
      REG_ETH:          return 64;
      REG_LEVEL01:      return pair_value(scaled(-384, adc_w), scaled(-128, adc_w));
      REG_LEVEL23:      return pair_value(scaled(128, adc_w), scaled(384, adc_w));
      REG_THR01:        return pair_value(scaled(-256, adc_w), 0);
      REG_THR2:         return pair_value(scaled(256, adc_w), 0);
      REG_TAP_INIT:     return 0;
      REG_DC:           return dc_value(1, 12);
      REG_GAIN:         return 64;
      REG_LOS_CFG:      return los_cfg_value(16, 16);
      REG_LOS_ASSERT:   return 16;
      REG_LOS_DEASSERT: return 64;
      REG_ATC:          return atc_value(16, 2, 1, 8);
      REG_TRAIN:        return train_value(0, 1, 64, 4096);
      REG_PRBS_POLY:    return PRBS31_POLY;
      REG_RELOCK:       return relock_value(16, 400);
      REG_PRBS_ERRORS:  return 0;
      REG_PRBS_BITS:    return 0;
      REG_SEARCH:       return search_value(0, 6, 64);
      REG_ATC_MARGIN:   return 0;
      REG_SEARCH_STATUS: return 0;
      REG_SNR_CFG:      return snr_cfg_value(0, 10);
      REG_PE_MARGIN:    return scaled(32, adc_w);
      REG_GEAR:         return gear_value(0, 0, 256);
      REG_GEAR_STATUS:  return 0;
      REG_HIST_CTRL:    return 0;
      REG_SNR_DB:       return 0;
      REG_SNR_SIGNAL:   return 0;
      REG_SNR_ERROR:    return 0;
      REG_PE_ERRORS:    return 0;
      REG_PE_BITS:      return 0;
      REG_LEVEL_MON_CFG: return level_cfg_value(1, 6);
      REG_LEVEL_MON:    return 0;
      default: begin
        known = 1'b0;
        return 0;
      end
    endcase
  endfunction

  // Every mapped register, in address order.
  function automatic void mapped_registers(int ntaps, ref int list[$]);
    int fixed[] = '{REG_ID, REG_BUILD, REG_CTRL, REG_COMMIT, REG_STATUS, REG_IRQ_STATUS,
                    REG_IRQ_ENABLE, REG_MODE, REG_STEP, REG_FFE, REG_NPOS, REG_POS0, REG_POS1,
                    REG_ETH, REG_LEVEL01, REG_LEVEL23, REG_THR01, REG_THR2, REG_TAP_INIT, REG_DC,
                    REG_GAIN, REG_LOS_CFG, REG_LOS_ASSERT, REG_LOS_DEASSERT, REG_ATC, REG_TRAIN,
                    REG_PRBS_POLY, REG_RELOCK, REG_SNR_CFG, REG_PE_MARGIN, REG_LEVEL_MON_CFG,
                    REG_GEAR, REG_GEAR_STATUS};
    list.delete();
    foreach (fixed[i]) list.push_back(fixed[i]);
    for (int j = 0; j < ntaps; j++) list.push_back(REG_COEF_INIT + 4 * j);
    list.push_back(REG_SNAP);
    list.push_back(REG_TAP_RB);
    list.push_back(REG_LEVEL01_RB);
    list.push_back(REG_LEVEL23_RB);
    list.push_back(REG_THR01_RB);
    list.push_back(REG_THR2_RB);
    list.push_back(REG_HIST_CTRL);
    for (int j = 0; j < ntaps; j++) list.push_back(REG_COEF_RB + 4 * j);
    list.push_back(REG_PRBS_ERRORS);
    list.push_back(REG_PRBS_BITS);
    list.push_back(REG_SEARCH);
    list.push_back(REG_SEARCH_STATUS);
    list.push_back(REG_ATC_MARGIN);
    for (int q = 0; q < SEARCH_ENTRIES; q++) begin
      for (int k = 0; k < 3; k++) list.push_back(REG_SP + 16 * q + 4 * k);
    end
    list.push_back(REG_SNR_DB);
    list.push_back(REG_SNR_SIGNAL);
    list.push_back(REG_SNR_ERROR);
    list.push_back(REG_PE_ERRORS);
    list.push_back(REG_PE_BITS);
    list.push_back(REG_LEVEL_MON);
    list.push_back(REG_HIST + 4 * 384);
  endfunction

  function automatic bit is_shadow(int addr);
    return (addr >= REG_MODE && addr <= REG_SEARCH) || addr == REG_ATC_MARGIN ||
           (addr >= REG_COEF_INIT && addr < REG_SNAP) ||
           (addr >= REG_SP && addr < REG_SP + 16 * SEARCH_ENTRIES && (addr & 'hF) != 'hC)
        || addr == REG_SNR_CFG || addr == REG_PE_MARGIN || addr == REG_GEAR;
  endfunction

endpackage
