// Slew limit, frequency saturation, applied offset and phase update of the clock-recovery loop.
module tme_cdr_loop_checker
  import tme_cdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     z_valid,
    input logic                     z_acq,
    input logic signed [   Z_W-1:0] z,
    input logic                     held,
    input logic                     escape,
    input logic signed [       1:0] fd_sign,
    input logic        [GAIN_W-1:0] kp,
    input logic        [GAIN_W-1:0] ki,
    input logic        [GAIN_W-1:0] kp_acq,
    input logic        [GAIN_W-1:0] ki_acq,

    input logic [FD_SHIFT_W-1:0] fd_shift,
    input logic [    STEP_W-1:0] max_step,
    input logic                  override,
    input logic [    CODE_W-1:0] override_code,
    input logic [    CODE_W-1:0] phase_offset,
    input logic [    CODE_W-1:0] code_init,
    input logic [    CODE_W-1:0] offset_applied,

    input logic        [CODE_W-1:0] pi_code,
    input logic        [  PH_W-1:0] phase,
    input logic signed [   F_W-1:0] freq,
    input logic                     f_limit_event
);

  // Wide enough for every term at the largest gains, so nothing wraps here.
  localparam int WIDE_W = 48;

  function automatic logic signed [WIDE_W-1:0] fmax_of(input logic [STEP_W-1:0] step);
    return (WIDE_W'(step) <<< 25) - 1;
  endfunction

  function automatic logic signed [CODE_W:0] wrap7(input logic [CODE_W-1:0] value);
    return (CODE_W + 1)'(signed'(value));
  endfunction

  function automatic logic [CODE_W:0] size7(input logic [CODE_W-1:0] value);
    logic signed [CODE_W:0] wrapped;
    wrapped = wrap7(value);
    return (wrapped < 0) ? (CODE_W + 1)'(-wrapped) : (CODE_W + 1)'(wrapped);
  endfunction

  logic                     started_q = 1'b0;  // a reset has been seen
  logic                     rst_n_q;
  logic        [  PH_W-1:0] pt_q;  // the phase wraps
  logic signed [WIDE_W-1:0] it_q;
  logic signed [WIDE_W-1:0] ft_q;
  logic signed [WIDE_W-1:0] fmax_q;
  logic signed [WIDE_W-1:0] freq_q;
  logic        [  PH_W-1:0] phase_q;
  logic        [CODE_W-1:0] code_q;
  logic        [CODE_W-1:0] target_q;
  logic        [STEP_W-1:0] step_q;
  logic                     escape_q;
  logic                     held_q;
  logic                     reach_q;
  logic        [CODE_W-1:0] code_init_q;
  logic        [CODE_W-1:0] offset_q;
  logic        [CODE_W-1:0] offset_applied_q;
  logic                     override_q;
  logic        [CODE_W-1:0] override_code_q;
  logic        [  CODE_W:0] unapplied_size_q;
  logic                     quiet_q;  // holdover: no PT, no escape, F within its limit

  // verilator lint_off UNUSEDSIGNAL
  logic signed [WIDE_W-1:0] pt;  // the phase takes the low bits
  // verilator lint_on UNUSEDSIGNAL
  logic signed [WIDE_W-1:0] it;
  logic signed [WIDE_W-1:0] ft;
  logic signed [WIDE_W-1:0] f_expected;
  logic signed [WIDE_W-1:0] f_sum;
  logic        [  PH_W-1:0] ph_expected;
  logic signed [  CODE_W:0] code_change;
  logic signed [  CODE_W:0] code_distance;
  logic signed [  CODE_W:0] code_step;
  logic signed [  CODE_W:0] step_limit;
  logic signed [WIDE_W-1:0] freq_wide;
  logic        [CODE_W-1:0] target;
  logic        [  CODE_W:0] unapplied_size;  // |wrap7(target - code)|
  logic signed [  CODE_W:0] offset_distance_q;
  logic        [CODE_W-1:0] offset_expected;
  logic                     settings_still;
  logic signed [WIDE_W-1:0] fmax;
  logic                     f_in_limit;

  // TERMS OF THE CYCLE
  always_comb begin
    pt = '0;
    it = '0;
    ft = '0;
    if (z_valid && !held) begin
      pt = (WIDE_W'(z) <<< (z_acq ? kp_acq : kp)) >>> KP_FRAC;
      it = (WIDE_W'(z) <<< (z_acq ? ki_acq : ki)) >>> KI_FRAC;
    end
    if (!held) begin
      ft = WIDE_W'(fd_sign) <<< fd_shift;
    end
  end

  always_ff @(posedge clk) begin
    started_q <= started_q | ~rst_n;
    rst_n_q <= rst_n;
    pt_q <= PH_W'(pt);
    it_q <= it;
    ft_q <= ft;
    fmax_q <= fmax_of(max_step);
    freq_q <= WIDE_W'(freq);
    phase_q <= phase;
    code_q <= pi_code;
    target_q <= target;
    step_q <= max_step;
    escape_q <= escape;
    held_q <= held;
    reach_q <= f_limit_event;
    code_init_q <= code_init;
    offset_q <= phase_offset;
    offset_applied_q <= offset_applied;
    override_q <= override;
    override_code_q <= override_code;
    unapplied_size_q <= unapplied_size;
    quiet_q <= (!z_valid || held) && !escape && f_in_limit;
  end

  // EXPECTED VALUES
  assign freq_wide = WIDE_W'(freq);
  assign f_sum = freq_q - it_q - ft_q;
  assign f_expected = (f_sum > fmax_q) ? fmax_q : (f_sum < -fmax_q) ? -fmax_q : f_sum;
  assign ph_expected = override_q ? {override_code_q - offset_applied, (PH_W - CODE_W)'(0)}
      : phase_q + PH_W'(freq_q >>> F_TO_PH) - pt_q + (escape_q ? PH_W'(1) << (PH_W - 1) : '0)
      - (held_q ? '0 : {offset_applied - offset_applied_q, (PH_W - CODE_W)'(0)});
  assign step_limit = signed'((CODE_W + 1)'(step_q));
  assign code_change = wrap7(pi_code - code_q);
  assign code_distance = wrap7(target_q - code_q);
  assign code_step = (code_distance > step_limit) ? step_limit
      : (code_distance < -step_limit) ? -step_limit : code_distance;
  assign fmax = fmax_of(max_step);
  assign f_in_limit = freq_wide <= fmax && freq_wide >= -fmax;
  assign target = override ? override_code : phase[PH_W-1-:CODE_W] + offset_applied;
  assign unapplied_size = size7(target - pi_code);
  assign settings_still = override == override_q && override_code == override_code_q
      && offset_applied == offset_applied_q;
  assign offset_distance_q = wrap7(offset_q - offset_applied_q);
  assign offset_expected = (offset_distance_q == 0 || unapplied_size_q > (CODE_W + 1)'(step_q))
      ? offset_applied_q : (offset_distance_q > 0) ? offset_applied_q + CODE_W'(1)
      : offset_applied_q - CODE_W'(1);

  // SLEW LIMIT
  a_slew_limit :
  assert property (@(posedge clk) started_q && rst_n_q |->
      code_change <= step_limit && code_change >= -step_limit)
  else $error("code moved by %0d steps with MAX_STEP %0d", code_change, step_q);

  a_code_toward_target :
  assert property (@(posedge clk) started_q && rst_n_q |-> code_change == code_step)
  else $error("code moved by %0d, expected %0d toward the target", code_change, code_step);

  // UNAPPLIED PHASE
  a_holdover_bound :
  assert property (@(posedge clk) started_q && rst_n_q && quiet_q && settings_still |->
      unapplied_size <= unapplied_size_q || unapplied_size <= (CODE_W + 1)'(step_q))
  else $error("unapplied part grew from %0d to %0d in holdover", unapplied_size_q, unapplied_size);

  a_still_target_applied :
  assert property (@(posedge clk) started_q && rst_n_q && target == target_q |->
      unapplied_size == ((unapplied_size_q > (CODE_W + 1)'(step_q)) ?
      unapplied_size_q - (CODE_W + 1)'(step_q) : '0))
  else $error("unapplied part %0d after %0d, target still", unapplied_size, unapplied_size_q);

  a_still_target_reached :
  assert property (@(posedge clk) (started_q && rst_n_q && target == target_q) [* 64] |->
      unapplied_size == '0)
  else $error("a target that stood still for 64 cycles is %0d steps away", unapplied_size);

  // FREQUENCY REGISTER
  a_f_within_limit :
  assert property (@(posedge clk) started_q && rst_n_q |->
      freq_wide <= fmax_q && freq_wide >= -fmax_q)
  else $error("F is %0d beyond FMAX %0d", freq, fmax_q);

  a_f_update :
  assert property (@(posedge clk) started_q && rst_n_q |-> freq_wide == f_expected)
  else $error("F is %0d, expected %0d", freq, f_expected);

  // A lowered MAX_STEP that clips F counts as reaching the limit.
  a_f_limit_event :
  assert property (@(posedge clk) started_q && rst_n_q |->
      reach_q == ((freq_wide == fmax_q || freq_wide == -fmax_q)
      && freq_q != fmax_q && freq_q != -fmax_q))
  else $error("F limit event %0d does not match F reaching its limit", reach_q);

  a_fd_sign_range :
  assert property (@(posedge clk) started_q |-> fd_sign != -2'sd2)
  else $error("frequency aid sign out of range");

  // PHASE ACCUMULATOR
  a_ph_update :
  assert property (@(posedge clk) started_q && rst_n_q |-> phase == ph_expected)
  else $error("PH is %0h, expected %0h", phase, ph_expected);

  // APPLIED OFFSET AND OVERRIDE RELEASE
  a_offset_step :
  assert property (@(posedge clk) started_q && rst_n_q |-> offset_applied == offset_expected)
  else $error("applied offset %0d, expected %0d", offset_applied, offset_expected);

  a_offset_step_pending :
  assert property (@(posedge clk) started_q && rst_n_q && offset_applied != offset_applied_q |->
      unapplied_size_q <= (CODE_W + 1)'(step_q))
  else $error("offset stepped with %0d steps pending", unapplied_size_q);

  a_running_offset_still :
  assert property (@(posedge clk)
      started_q && rst_n_q && !held_q && !override_q && !override && offset_applied != offset_applied_q
      && pt_q == '0 && freq_q == '0 && !escape_q |-> target == target_q)
  else
    $error("an offset step moved the target of a running loop from %0d to %0d", target_q, target);

  a_release_moves_nothing :
  assert property (@(posedge clk)
      started_q && rst_n_q && override_q && !override |-> target == target_q)
  else $error("override release moved the target from %0d to %0d", target_q, target);

  // RESET
  a_reset_values :
  assert property (@(posedge clk) started_q && !rst_n_q && !$isunknown(
      {code_init_q, offset_q}
  ) |-> pi_code == code_init_q && freq == '0 && offset_applied == offset_q &&
      phase == {code_init_q - offset_q, (PH_W - CODE_W)'(0)})
  else $error("loop registers not at their reset values after rst_n");

  a_no_event_in_reset :
  assert property (@(posedge clk) !rst_n |-> !f_limit_event)
  else $error("F limit event while rst_n is low");

endmodule

bind tme_cdr_loop tme_cdr_loop_checker u_loop_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .z_valid       (sums.z_valid),
    .z_acq         (sums.z_acq),
    .z             (sums.z),
    .held          (state.held),
    .escape        (state.escape),
    .fd_sign       (fd_sign),
    .kp            (cfg.kp),
    .ki            (cfg.ki),
    .kp_acq        (cfg.kp_acq),
    .ki_acq        (cfg.ki_acq),
    .fd_shift      (cfg.fd_shift),
    .max_step      (cfg.max_step),
    .override      (cfg.override),
    .override_code (cfg.override_code),
    .phase_offset  (cfg.phase_offset),
    .code_init     (cfg.code_init),
    .offset_applied(offset_applied),
    .pi_code       (pi_code),
    .phase         (phase),
    .freq          (freq),
    .f_limit_event (f_limit_event)
);
