// Second-order loop filter, phase accumulator and slew-limited interpolator code.
module tme_cdr_loop
  import tme_cdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tme_cdr_cfg_if.sink   cfg,
    tme_cdr_state_if.sink state,
    tme_cdr_sums_if.sink  sums,

    input logic signed [1:0] fd_sign,

    output logic        [CODE_W-1:0] pi_code,
    output logic        [  PH_W-1:0] phase,
    output logic signed [   F_W-1:0] freq,
    output logic                     f_limit_event,
    output logic        [CODE_W-1:0] offset_applied
);

  localparam int GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int SHIFTED_W = Z_W + GAIN_MAX;  // Z times the largest gain
  localparam int IT_W = SHIFTED_W - KI_FRAC;
  localparam int SUM_W = F_W + 3;  // F - IT - FT before saturation
  localparam int STEP_SHIFT = 25;  // FMAX = MAX_STEP * 2**25 - 1
  localparam int HIGH_W = SUM_W - STEP_SHIFT;

  typedef struct packed {
    logic                  reached;  // the value is +FMAX or -FMAX
    logic signed [F_W-1:0] value;
  } limited_t;

  // The limits are compared on the bits above 2**25, because FMAX + 1 is a
  // multiple of 2**25 and a full-width compare after the sum misses the clock.
  function automatic limited_t saturate(input logic signed [SUM_W-1:0] sum,
                                        input logic [STEP_W-1:0] max_step);
    logic signed [HIGH_W-1:0] high;
    logic signed [HIGH_W-1:0] step;
    logic [STEP_SHIFT-1:0] low;
    logic signed [F_W-1:0] fmax;
    logic over;
    logic under;
    limited_t result;
    high  = sum[SUM_W-1:STEP_SHIFT];
    low   = sum[STEP_SHIFT-1:0];
    step  = HIGH_W'(max_step);
    fmax  = (F_W'(max_step) << STEP_SHIFT) - F_W'(1);
    over  = high >= step;
    under = (high < -step) || ((high == -step) && (low == '0));
    if (over) begin
      result.value = fmax;
    end else if (under) begin
      result.value = -fmax;
    end else begin
      result.value = F_W'(sum);
    end
    result.reached = over || under || ((high == step - HIGH_W'(1)) && (&low))
        || ((high == -step) && (low == STEP_SHIFT'(1)));
    return result;
  endfunction

  logic                        pt_enable;
  logic        [   GAIN_W-1:0] kp;
  logic        [   GAIN_W-1:0] ki;
  logic signed [SHIFTED_W-1:0] z_word;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SHIFTED_W-1:0] z_kp;  // the phase wraps, so only 24 bits are used
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SHIFTED_W-1:0] z_ki;
  logic        [     PH_W-1:0] pt;
  logic signed [     IT_W-1:0] it;

  logic signed [    SUM_W-1:0] ft_step;
  logic signed [    SUM_W-1:0] f_base;
  logic signed [      F_W-1:0] fmax;
  limited_t                    f_held;
  limited_t                    f_plain;
  limited_t                    f_fd_up;
  limited_t                    f_fd_down;
  limited_t                    f_next;
  logic                        at_limit;

  logic        [     PH_W-1:0] f_step;
  logic        [     PH_W-1:0] ph_sum;
  logic        [     PH_W-1:0] ph_next;
  logic        [   CODE_W-1:0] ph_top;
  logic        [   CODE_W-1:0] offset_taken;

  logic        [     PH_W-1:0] ph_parked;

  logic        [   CODE_W-1:0] target;
  logic signed [   CODE_W-1:0] distance;
  logic signed [   CODE_W-1:0] step_limit;
  logic signed [   CODE_W-1:0] code_step;
  logic                        code_reaches;

  logic signed [   CODE_W-1:0] offset_distance;
  logic        [   CODE_W-1:0] offset_next;

  logic        [     PH_W-1:0] ph_q;
  logic signed [      F_W-1:0] f_q;
  logic        [   CODE_W-1:0] code_q;
  logic        [   CODE_W-1:0] offset_q;  // applied phase offset

  // WORD TERMS
  assign kp = sums.z_acq ? cfg.kp_acq : cfg.kp;
  assign ki = sums.z_acq ? cfg.ki_acq : cfg.ki;
  assign z_word = sums.z_valid ? SHIFTED_W'(sums.z) : '0;
  assign z_kp = z_word <<< kp;
  assign z_ki = z_word <<< ki;
  assign pt_enable = ~state.held;
  assign pt = pt_enable ? z_kp[KP_FRAC+:PH_W] : '0;
  assign it = IT_W'(z_ki >>> KI_FRAC);

  // FREQUENCY REGISTER
  // Each outcome of the hold and of the frequency aid has its own sum, and
  // both select the result late, because los and the aid's sign arrive late.
  assign ft_step = SUM_W'(1) << cfg.fd_shift;
  assign f_base = SUM_W'(f_q) - SUM_W'(it);
  assign f_held = saturate(SUM_W'(f_q), cfg.max_step);
  assign f_plain = saturate(f_base, cfg.max_step);
  assign f_fd_up = saturate(f_base - ft_step, cfg.max_step);
  assign f_fd_down = saturate(f_base + ft_step, cfg.max_step);

  always_comb begin
    if (state.held) begin
      f_next = f_held;
    end else if (fd_sign[1]) begin
      f_next = f_fd_down;
    end else if (fd_sign[0]) begin
      f_next = f_fd_up;
    end else begin
      f_next = f_plain;
    end
  end

  // LIMIT EVENT
  // F above a lowered limit is clipped to it, which counts as reaching it.
  assign fmax = (F_W'(cfg.max_step) << STEP_SHIFT) - F_W'(1);
  assign at_limit = (f_q == fmax) || (f_q == -fmax);
  assign f_limit_event = rst_n & ~at_limit & f_next.reached;

  // PHASE ACCUMULATOR
  // A running loop takes each offset step out of the accumulator, so the
  // target does not move. Half a UI is the top bit, so the escape flips it.
  assign f_step = PH_W'(f_q >>> F_TO_PH);
  assign ph_sum = ph_q + f_step - pt;
  assign offset_taken = state.held ? '0 : offset_next - offset_q;
  assign ph_top = ph_sum[CODE_SHIFT+:CODE_W] - offset_taken;
  assign ph_next = {ph_top[CODE_W-1] ^ state.escape, ph_top[CODE_W-2:0], ph_sum[CODE_SHIFT-1:0]};

  // The override parks the accumulator on its code, so the release moves nothing.
  assign ph_parked = {cfg.override_code - offset_next, CODE_SHIFT'(0)};

  // SLEW-LIMITED CODE
  assign target = cfg.override ? cfg.override_code : ph_q[CODE_SHIFT+:CODE_W] + offset_q;
  assign distance = signed'(target - code_q);
  assign step_limit = CODE_W'(cfg.max_step);
  assign code_reaches = (distance <= step_limit) && (distance >= -step_limit);

  always_comb begin
    if (distance > step_limit) begin
      code_step = step_limit;
    end else if (distance < -step_limit) begin
      code_step = -step_limit;
    end else begin
      code_step = distance;
    end
  end

  // APPLIED OFFSET
  // One step toward PHASE_OFFSET in a cycle in which the code reaches its
  // target, so an offset write never leaves half a UI pending.
  assign offset_distance = signed'(cfg.phase_offset - offset_q);

  always_comb begin
    offset_next = offset_q;
    if (offset_distance != '0 && code_reaches) begin
      offset_next = offset_distance > 0 ? offset_q + CODE_W'(1) : offset_q - CODE_W'(1);
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ph_q <= {cfg.code_init - cfg.phase_offset, CODE_SHIFT'(0)};
      f_q <= '0;
      code_q <= cfg.code_init;
      offset_q <= cfg.phase_offset;
    end else begin
      ph_q <= cfg.override ? ph_parked : ph_next;
      f_q <= f_next.value;
      code_q <= code_q + code_step;
      offset_q <= offset_next;
    end
  end

  assign pi_code = code_q;
  assign phase = ph_q;
  assign freq = f_q;
  assign offset_applied = offset_q;

endmodule
