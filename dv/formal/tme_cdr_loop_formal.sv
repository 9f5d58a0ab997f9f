// Proof harness for the slew limit, the frequency saturation, the applied offset and the phase update of the loop.
module tme_cdr_loop_formal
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
    input logic [    CODE_W-1:0] code_init
);

  localparam int WIDE_W = 48;

  // UNIT UNDER PROOF
  tme_cdr_cfg_if cfg ();
  tme_cdr_state_if state ();
  tme_cdr_sums_if sums ();

  logic        [CODE_W-1:0] pi_code;
  logic        [  PH_W-1:0] phase;
  logic signed [   F_W-1:0] freq;
  logic                     f_limit_event;
  logic        [CODE_W-1:0] offset_applied;

  always_comb begin
    cfg.enable = 1'b1;
    cfg.freeze = 1'b0;
    cfg.override = override;
    cfg.src_decided = 1'b0;
    cfg.fd_en = 1'b1;
    cfg.restart = 1'b0;
    cfg.kp = kp;
    cfg.ki = ki;
    cfg.kp_acq = kp_acq;
    cfg.ki_acq = ki_acq;
    cfg.fd_shift = fd_shift;
    cfg.max_step = max_step;
    cfg.phase_offset = phase_offset;
    cfg.override_code = override_code;
    cfg.code_init = code_init;
    cfg.lock_win = '0;
    cfg.thr_lock = '0;
    cfg.thr_lost = '0;
    cfg.lock_run = '0;
    cfg.acq_windows = '0;
    state.acq = z_acq;
    state.held = held;
    state.escape = escape;
    sums.z_valid = z_valid;
    sums.z_acq = z_acq;
    sums.z = z;
    sums.early_valid = 1'b0;
    sums.early_change = 1'b0;
    sums.e = '0;
    sums.lvi = '0;
  end

  tme_cdr_loop u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .state         (state),
      .sums          (sums),
      .fd_sign       (fd_sign),
      .pi_code       (pi_code),
      .phase         (phase),
      .freq          (freq),
      .f_limit_event (f_limit_event),
      .offset_applied(offset_applied)
  );

  // START FROM RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // SETTINGS IN RANGE
  // The register block refuses every other value.
  always_comb begin
    assume (max_step >= STEP_W'(1) && max_step <= STEP_W'(MAX_STEP_LIMIT));
    assume (fd_shift <= FD_SHIFT_W'(FD_SHIFT_MAX));
    assume (fd_sign != -2'sd2);
  end

  // NEXT VALUES BY THE ARITHMETIC OF THE SPECIFICATION
  logic signed [WIDE_W-1:0] pt;
  logic signed [WIDE_W-1:0] it;
  logic signed [WIDE_W-1:0] ft;
  logic signed [WIDE_W-1:0] fmax;
  logic signed [WIDE_W-1:0] f_sum;
  logic signed [WIDE_W-1:0] f_expected;
  logic        [  PH_W-1:0] ph_expected;
  logic        [CODE_W-1:0] target;
  logic signed [  CODE_W:0] distance;
  logic signed [  CODE_W:0] limit;
  logic signed [  CODE_W:0] code_step;
  logic signed [  CODE_W:0] offset_distance;
  logic        [CODE_W-1:0] offset_expected;
  logic        [CODE_W-1:0] offset_m;  // applied offset by the specification

  always_comb begin
    pt = '0;
    it = '0;
    ft = '0;
    if (z_valid && !held) begin
      pt = (WIDE_W'(z) <<< (z_acq ? kp_acq : kp)) >>> KP_FRAC;
      it = (WIDE_W'(z) <<< (z_acq ? ki_acq : ki)) >>> KI_FRAC;
    end
    // The sign of the frequency aid is taken in any cycle that is not held,
    // so its timing against the words is left free.
    if (!held) begin
      ft = WIDE_W'(fd_sign) <<< fd_shift;
    end
    fmax  = (WIDE_W'(max_step) <<< 25) - 1;
    f_sum = WIDE_W'(freq) - it - ft;
    if (f_sum > fmax) begin
      f_expected = fmax;
    end else if (f_sum < -fmax) begin
      f_expected = -fmax;
    end else begin
      f_expected = f_sum;
    end
    target = override ? override_code : phase[PH_W-1-:CODE_W] + offset_m;
    distance = (CODE_W + 1)'(signed'(target - pi_code));
    limit = signed'((CODE_W + 1)'(max_step));
    if (distance > limit) begin
      code_step = limit;
    end else if (distance < -limit) begin
      code_step = -limit;
    end else begin
      code_step = distance;
    end
    offset_distance = (CODE_W + 1)'(signed'(phase_offset - offset_m));
    offset_expected = offset_m;
    if (offset_distance != 0 && distance <= limit && distance >= -limit) begin
      offset_expected = offset_distance > 0 ? offset_m + CODE_W'(1) : offset_m - CODE_W'(1);
    end
    // A running loop takes the offset step out of PH, so its target stays.
    if (override) begin
      ph_expected = {override_code - offset_expected, (PH_W - CODE_W)'(0)};
    end else begin
      ph_expected = phase + PH_W'(WIDE_W'(freq) >>> F_TO_PH) - PH_W'(pt)
          + (escape ? PH_W'(1) << (PH_W - 1) : '0)
          - (held ? '0 : {offset_expected - offset_m, (PH_W - CODE_W)'(0)});
    end
  end

  always_ff @(posedge clk) begin
    offset_m <= rst_n ? offset_expected : phase_offset;
  end

  logic                     checked = 1'b0;
  logic signed [WIDE_W-1:0] f_expected_q;
  logic signed [WIDE_W-1:0] fmax_q;
  logic        [  PH_W-1:0] ph_expected_q;
  logic        [CODE_W-1:0] code_q;
  logic        [STEP_W-1:0] step_q;
  logic signed [  CODE_W:0] code_step_q;
  logic                     reach_q;
  logic                     reach_expected_q;

  always_ff @(posedge clk) begin
    checked <= started && rst_n;
    f_expected_q <= f_expected;
    fmax_q <= fmax;
    ph_expected_q <= ph_expected;
    code_q <= pi_code;
    step_q <= max_step;
    code_step_q <= code_step;
    reach_q <= f_limit_event;
    reach_expected_q <= (f_expected == fmax || f_expected == -fmax)
        && WIDE_W'(freq) != fmax && WIDE_W'(freq) != -fmax;
  end

  // UNAPPLIED PHASE
  // The part of the target that the code has not reached, wrap7(target - code).
  // A quiet cycle has no proportional term and no escape, and F lies within
  // the limit of its own MAX_STEP, as in holdover.
  logic [  CODE_W:0] unapplied_size;
  logic [  CODE_W:0] unapplied_size_q;
  logic [  CODE_W:0] step_size_q;
  logic [CODE_W-1:0] target_q;
  logic              quiet_q;
  logic              override_q;
  logic [CODE_W-1:0] override_code_q;
  logic [CODE_W-1:0] offset_m_q;
  logic              target_still;
  logic              settings_still;
  logic [       6:0] still_cycles;  // saturates at 64
  logic [       6:0] still_cycles_q = '0;

  assign unapplied_size = (distance < 0) ? (CODE_W + 1)'(-distance) : (CODE_W + 1)'(distance);

  always_ff @(posedge clk) begin
    unapplied_size_q <= unapplied_size;
    step_size_q <= (CODE_W + 1)'(max_step);
    target_q <= target;
    quiet_q <= (!z_valid || held) && !escape && WIDE_W'(freq) <= fmax && WIDE_W'(freq) >= -fmax;
    override_q <= override;
    override_code_q <= override_code;
    offset_m_q <= offset_m;
  end

  assign target_still = checked && target == target_q;
  assign settings_still = override == override_q && override_code == override_code_q
      && offset_m == offset_m_q;

  assign still_cycles = !target_still ? '0 : (still_cycles_q == 7'd64) ? 7'd64 : still_cycles_q + 7'd1;

  always_ff @(posedge clk) begin
    still_cycles_q <= still_cycles;
  end

  // PROPERTIES
  logic signed [WIDE_W-1:0] freq_wide;
  logic signed [  CODE_W:0] code_change;

  assign freq_wide   = WIDE_W'(freq);
  assign code_change = (CODE_W + 1)'(signed'(pi_code - code_q));

  always_comb begin
    if (checked) begin
      assert (code_change <= signed'((CODE_W + 1)'(step_q)));
      assert (code_change >= -signed'((CODE_W + 1)'(step_q)));
      assert (code_change == code_step_q);
      assert (freq_wide <= fmax_q && freq_wide >= -fmax_q);
      assert (freq_wide == f_expected_q);
      assert (phase == ph_expected_q);
      assert (reach_q == reach_expected_q);
    end
    if (started) begin
      assert (offset_applied == offset_m);
    end
    // Holdover never lets the unapplied part grow past MAX_STEP.
    if (checked && quiet_q && settings_still) begin
      assert (unapplied_size <= unapplied_size_q || unapplied_size <= step_size_q);
    end
    // A target that stands still is approached by MAX_STEP a cycle.
    if (target_still) begin
      assert (unapplied_size == ((unapplied_size_q > step_size_q) ?
          unapplied_size_q - step_size_q : '0));
    end
    // So a target that stands still is reached within 64 cycles.
    assert ((CODE_W + 2)'(unapplied_size) + (CODE_W + 2)'(still_cycles) <= (CODE_W + 2)'(64)
        || unapplied_size == '0);
    if (still_cycles == 7'd64) begin
      assert (unapplied_size == '0);
    end
  end

endmodule
