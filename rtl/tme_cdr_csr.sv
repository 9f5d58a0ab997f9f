// APB4 register block of the clock-recovery loop.
module tme_cdr_csr
  import tme_cdr_pkg::*;
#(
    parameter int P     = 100,
    parameter int SPS   = 1,
    parameter int ADC_W = 8,
    parameter int BUILD = BUILD_DFE
) (
    input logic clk,
    input logic presetn,
    input logic rst_n,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    tme_cdr_cfg_if.source cfg,
    tme_cdr_state_if.sink state,

    input logic        [ LVI_W-1:0] level,
    input logic        [CODE_W-1:0] pi_code,
    input logic        [  PH_W-1:0] phase,
    input logic signed [   F_W-1:0] freq,
    input logic        [   S_W-1:0] window_error,
    input logic                     pam4,
    input logic        [CODE_W-1:0] offset_applied,
    input logic                     lock_event,
    input logic                     lost_event,
    input logic                     f_limit_event
);

  localparam int DATA_W = 32;
  localparam logic [11:0] LAST_OFFSET = REG_IRQ_ENABLE;
  localparam int KP_LIMIT = kp_limit(P, ADC_W);
  localparam int GAIN_VALUES = 1 << GAIN_W;
  // One bit per KP value, set where the value is legal, so that a limit of 15
  // needs no compare that is always false.
  localparam logic [GAIN_VALUES-1:0] KP_LEGAL = GAIN_VALUES'((longint'(1) << (KP_LIMIT + 1)) - 1);

  // FIELD POSITIONS
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_FREEZE = 1;
  localparam int CTRL_OVERRIDE = 2;
  localparam int CTRL_SRC = 3;
  localparam int CTRL_FD_EN = 5;
  localparam int CTRL_RESTART = 8;
  localparam int GAIN_KP = 0;
  localparam int GAIN_KI = 4;
  localparam int GAIN_KP_ACQ = 8;
  localparam int GAIN_KI_ACQ = 12;
  localparam int GAIN_FD_SHIFT = 16;
  localparam int LOCK_CFG_WIN = 0;
  localparam int LOCK_CFG_THR_LOCK = 8;
  localparam int LOCK_CFG_THR_LOST = 16;
  localparam int LOCK_CFG_RUN = 24;
  localparam int PARAM_SPS = 8;
  localparam int PARAM_ADC_W = 10;
  localparam int PARAM_BUILD = 14;
  localparam int PARAM_KP_LIMIT = 16;
  localparam int PHASE_CODE = 24;

  // STATUS BITS
  localparam int STATUS_LOCK = 0;
  localparam int STATUS_AID = 1;
  localparam int STATUS_HELD = 2;
  localparam int STATUS_OVERRIDE = 3;
  localparam int STATUS_RESET = 4;
  localparam int STATUS_F_LIMIT = 5;
  localparam int STATUS_PAM4 = 6;
  localparam int STATUS_OFFSET_MOVING = 7;

  logic                            access;
  logic                            first_access;
  logic                            complete;
  logic                            write_enable;
  logic                            wait_q;
  logic                            error_q;
  logic        [       DATA_W-1:0] read_q;

  logic                            aligned;
  logic                            mapped;
  logic                            read_only;
  logic                            illegal;
  logic        [       DATA_W-1:0] strobe_mask;
  logic        [       DATA_W-1:0] current;
  logic        [       DATA_W-1:0] merged;
  logic        [       DATA_W-1:0] status;
  logic        [       DATA_W-1:0] window_error_read;
  logic signed [          F_W-1:0] fmax;
  logic                            f_at_limit;

  logic                            enable_q;
  logic                            freeze_q;
  logic                            override_q;
  logic                            src_q;
  logic                            fd_en_q;
  logic                            restart_q;
  logic        [       GAIN_W-1:0] kp_q;
  logic        [       GAIN_W-1:0] ki_q;
  logic        [       GAIN_W-1:0] kp_acq_q;
  logic        [       GAIN_W-1:0] ki_acq_q;
  logic        [   FD_SHIFT_W-1:0] fd_shift_q;
  logic        [       STEP_W-1:0] max_step_q;
  logic        [       CODE_W-1:0] phase_offset_q;
  logic        [       CODE_W-1:0] override_code_q;
  logic        [       CODE_W-1:0] code_init_q;
  logic        [        WIN_W-1:0] lock_win_q;
  logic        [        THR_W-1:0] thr_lock_q;
  logic        [        THR_W-1:0] thr_lost_q;
  logic        [        RUN_W-1:0] lock_run_q;
  logic        [ACQ_WINDOWS_W-1:0] acq_windows_q;
  logic        [       LOST_W-1:0] lock_lost_q;
  logic        [     IRQ_BITS-1:0] irq_status_q;
  logic        [     IRQ_BITS-1:0] irq_enable_q;
  logic                            irq_q;

  logic        [     IRQ_BITS-1:0] irq_events;
  logic        [     IRQ_BITS-1:0] irq_clear;
  logic                            lost_clear;

  // APB ACCESS
  // A transfer is judged in its first access cycle and completes in the next.
  assign access = psel & penable & presetn;
  assign first_access = access & ~wait_q;
  assign complete = access & wait_q;
  assign write_enable = complete & pwrite & ~error_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= first_access;
    end
  end

  always_ff @(posedge clk) begin
    if (first_access) begin
      error_q <= pwrite ? (~mapped | read_only | illegal) : ~mapped;
      read_q  <= mapped ? current : '0;
    end
  end

  assign pready = complete;
  assign pslverr = complete & error_q;
  assign prdata = (complete & ~pwrite & ~error_q) ? read_q : '0;

  // READBACK
  assign fmax = (F_W'(max_step_q) << 25) - F_W'(1);
  assign f_at_limit = (freq >= fmax) || (freq <= -fmax);
  assign window_error_read = (|window_error[S_W-1:DATA_W]) ? '1 : window_error[DATA_W-1:0];

  always_comb begin
    status = '0;
    status[STATUS_LOCK] = ~state.acq;
    status[STATUS_AID] = state.acq & fd_en_q & ~state.held;
    status[STATUS_HELD] = state.held;
    status[STATUS_OVERRIDE] = override_q;
    status[STATUS_RESET] = ~rst_n;
    status[STATUS_F_LIMIT] = f_at_limit;
    status[STATUS_PAM4] = pam4;
    status[STATUS_OFFSET_MOVING] = offset_applied != phase_offset_q;
  end

  assign aligned = paddr[1:0] == 2'b00;
  assign mapped  = aligned && (paddr <= LAST_OFFSET);

  always_comb begin
    current   = '0;
    read_only = 1'b0;
    case (paddr)
      REG_ID: begin
        current   = DATA_W'(ID_VALUE);
        read_only = 1'b1;
      end
      REG_PARAM: begin
        current[7:0] = 8'(P);
        current[PARAM_SPS+:2] = 2'(SPS);
        current[PARAM_ADC_W+:4] = 4'(ADC_W);
        current[PARAM_BUILD] = BUILD == BUILD_MLSE;
        current[PARAM_KP_LIMIT+:GAIN_W] = GAIN_W'(KP_LIMIT);
        read_only = 1'b1;
      end
      REG_CTRL: begin
        current[CTRL_ENABLE] = enable_q;
        current[CTRL_FREEZE] = freeze_q;
        current[CTRL_OVERRIDE] = override_q;
        current[CTRL_SRC] = src_q;
        current[CTRL_FD_EN] = fd_en_q;
      end
      REG_GAIN: begin
        current[GAIN_KP+:GAIN_W] = kp_q;
        current[GAIN_KI+:GAIN_W] = ki_q;
        current[GAIN_KP_ACQ+:GAIN_W] = kp_acq_q;
        current[GAIN_KI_ACQ+:GAIN_W] = ki_acq_q;
        current[GAIN_FD_SHIFT+:FD_SHIFT_W] = fd_shift_q;
      end
      REG_SLEW: current[STEP_W-1:0] = max_step_q;
      REG_PHASE_OFFSET: current[CODE_W-1:0] = phase_offset_q;
      REG_OVERRIDE_CODE: current[CODE_W-1:0] = override_code_q;
      REG_CODE_INIT: current[CODE_W-1:0] = code_init_q;
      REG_LOCK_CFG: begin
        current[LOCK_CFG_WIN+:WIN_W] = lock_win_q;
        current[LOCK_CFG_THR_LOCK+:THR_W] = thr_lock_q;
        current[LOCK_CFG_THR_LOST+:THR_W] = thr_lost_q;
        current[LOCK_CFG_RUN+:RUN_W] = lock_run_q;
      end
      REG_ACQ_CFG: current[ACQ_WINDOWS_W-1:0] = acq_windows_q;
      REG_STATUS: begin
        current   = status;
        read_only = 1'b1;
      end
      REG_FREQ: begin
        current   = DATA_W'(freq);
        read_only = 1'b1;
      end
      REG_PHASE: begin
        current[PH_W-1:0] = phase;
        current[PHASE_CODE+:CODE_W] = pi_code;
        read_only = 1'b1;
      end
      REG_LEVEL: begin
        current[LVI_W-1:0] = level;
        read_only = 1'b1;
      end
      REG_WINDOW_ERROR: begin
        current   = window_error_read;
        read_only = 1'b1;
      end
      REG_LOCK_LOST: current[LOST_W-1:0] = lock_lost_q;
      REG_IRQ_STATUS: current[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: current[IRQ_BITS-1:0] = irq_enable_q;
      default: ;
    endcase
  end

  // WRITE VALUE
  // Byte lanes are merged into the value read back, so reserved bits stay zero.
  always_comb begin
    for (int lane = 0; lane < DATA_W / 8; lane++) begin
      strobe_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  assign merged = (current & ~strobe_mask) | (pwdata & strobe_mask);

  always_comb begin
    illegal = 1'b0;
    case (paddr)
      REG_CTRL: illegal = (BUILD == BUILD_MLSE) && merged[CTRL_SRC];
      REG_GAIN: begin
        illegal = (merged[GAIN_FD_SHIFT+:FD_SHIFT_W] > FD_SHIFT_W'(FD_SHIFT_MAX))
            || !KP_LEGAL[merged[GAIN_KP+:GAIN_W]] || !KP_LEGAL[merged[GAIN_KP_ACQ+:GAIN_W]];
      end
      REG_SLEW: begin
        illegal = (merged[STEP_W-1:0] == '0) || (merged[STEP_W-1:0] > STEP_W'(MAX_STEP_LIMIT));
      end
      REG_LOCK_CFG: begin
        illegal = (merged[LOCK_CFG_WIN+:WIN_W] < WIN_W'(LOCK_WIN_MIN))
            || (merged[LOCK_CFG_WIN+:WIN_W] > WIN_W'(LOCK_WIN_MAX))
            || (merged[LOCK_CFG_THR_LOST+:THR_W] < merged[LOCK_CFG_THR_LOCK+:THR_W])
            || (merged[LOCK_CFG_RUN+:RUN_W] < RUN_W'(LOCK_RUN_MIN));
      end
      REG_ACQ_CFG: illegal = merged[ACQ_WINDOWS_W-1:0] == '0;
      default: ;
    endcase
  end

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!presetn) begin
      enable_q <= 1'b1;
      freeze_q <= 1'b0;
      override_q <= 1'b0;
      src_q <= 1'b0;
      fd_en_q <= 1'b1;
      kp_q <= GAIN_W'(KP_RESET);
      ki_q <= GAIN_W'(KI_RESET);
      kp_acq_q <= GAIN_W'(KP_ACQ_RESET);
      ki_acq_q <= GAIN_W'(KI_ACQ_RESET);
      fd_shift_q <= FD_SHIFT_W'(FD_SHIFT_RESET);
      max_step_q <= STEP_W'(MAX_STEP_RESET);
      phase_offset_q <= '0;
      override_code_q <= '0;
      code_init_q <= '0;
      lock_win_q <= WIN_W'(LOCK_WIN_RESET);
      thr_lock_q <= THR_W'(THR_LOCK_RESET);
      thr_lost_q <= THR_W'(THR_LOST_RESET);
      lock_run_q <= RUN_W'(LOCK_RUN_RESET);
      acq_windows_q <= ACQ_WINDOWS_W'(ACQ_WINDOWS_RESET);
      irq_enable_q <= '0;
    end else if (write_enable) begin
      case (paddr)
        REG_CTRL: begin
          enable_q <= merged[CTRL_ENABLE];
          freeze_q <= merged[CTRL_FREEZE];
          override_q <= merged[CTRL_OVERRIDE];
          src_q <= merged[CTRL_SRC];
          fd_en_q <= merged[CTRL_FD_EN];
        end
        REG_GAIN: begin
          kp_q <= merged[GAIN_KP+:GAIN_W];
          ki_q <= merged[GAIN_KI+:GAIN_W];
          kp_acq_q <= merged[GAIN_KP_ACQ+:GAIN_W];
          ki_acq_q <= merged[GAIN_KI_ACQ+:GAIN_W];
          fd_shift_q <= merged[GAIN_FD_SHIFT+:FD_SHIFT_W];
        end
        REG_SLEW: max_step_q <= merged[STEP_W-1:0];
        REG_PHASE_OFFSET: phase_offset_q <= merged[CODE_W-1:0];
        REG_OVERRIDE_CODE: override_code_q <= merged[CODE_W-1:0];
        REG_CODE_INIT: code_init_q <= merged[CODE_W-1:0];
        REG_LOCK_CFG: begin
          lock_win_q <= merged[LOCK_CFG_WIN+:WIN_W];
          thr_lock_q <= merged[LOCK_CFG_THR_LOCK+:THR_W];
          thr_lost_q <= merged[LOCK_CFG_THR_LOST+:THR_W];
          lock_run_q <= merged[LOCK_CFG_RUN+:RUN_W];
        end
        REG_ACQ_CFG: acq_windows_q <= merged[ACQ_WINDOWS_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= merged[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  // RESTART PULSE
  always_ff @(posedge clk) begin
    if (!presetn) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= write_enable && (paddr == REG_CTRL) && merged[CTRL_RESTART];
    end
  end

  // LOCK LOSSES
  // A write clears the count before the loss of the same cycle is counted.
  assign lost_clear = write_enable && (paddr == REG_LOCK_LOST);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      lock_lost_q <= '0;
    end else if (lost_clear) begin
      lock_lost_q <= LOST_W'(lost_event);
    end else if (lost_event && !(&lock_lost_q)) begin
      lock_lost_q <= lock_lost_q + LOST_W'(1);
    end
  end

  // INTERRUPTS
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_LOCK] = lock_event;
    irq_events[IRQ_LOCK_LOST] = lost_event;
    irq_events[IRQ_ESCAPE] = state.escape;
    irq_events[IRQ_F_LIMIT] = f_limit_event;
  end

  assign irq_clear = (write_enable && (paddr == REG_IRQ_STATUS))
      ? (pwdata[IRQ_BITS-1:0] & {IRQ_BITS{pstrb[0]}}) : '0;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // SETTINGS TO THE LOOP
  assign cfg.enable = enable_q;
  assign cfg.freeze = freeze_q;
  assign cfg.override = override_q;
  assign cfg.src_decided = src_q;
  assign cfg.fd_en = fd_en_q;
  assign cfg.restart = restart_q;
  assign cfg.kp = kp_q;
  assign cfg.ki = ki_q;
  assign cfg.kp_acq = kp_acq_q;
  assign cfg.ki_acq = ki_acq_q;
  assign cfg.fd_shift = fd_shift_q;
  assign cfg.max_step = max_step_q;
  // Both settings read as their reset value while presetn is low, so that a
  // reset of both domains in one cycle from power-up loads a known code.
  assign cfg.phase_offset = presetn ? phase_offset_q : '0;
  assign cfg.override_code = override_code_q;
  assign cfg.code_init = presetn ? code_init_q : '0;
  assign cfg.lock_win = lock_win_q;
  assign cfg.thr_lock = thr_lock_q;
  assign cfg.thr_lost = thr_lost_q;
  assign cfg.lock_run = lock_run_q;
  assign cfg.acq_windows = acq_windows_q;

endmodule
