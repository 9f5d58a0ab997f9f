// Random stimulus for the clock-recovery loop, so that its bound checker runs in the simulator.
module tb_tme_cdr_loop_sva;
  import tme_cdr_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int EPISODE_MIN = 20;
  localparam int EPISODE_MAX = 300;

  typedef enum int {
    TRACK,     // words with every term
    HOLDOVER,  // no words, F runs the phase alone
    PARKED,    // override on a fixed code
    RESET
  } episode_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tme_cdr_cfg_if cfg ();
  tme_cdr_state_if state ();
  tme_cdr_sums_if sums ();

  logic signed [1:0] fd_sign;
  logic [CODE_W-1:0] pi_code;
  logic [PH_W-1:0] phase;
  logic signed [F_W-1:0] freq;
  logic f_limit_event;
  logic [CODE_W-1:0] offset_applied;

  always #1 clk = ~clk;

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

  // FIXED SETTINGS
  // The loop reads none of these.
  initial begin
    cfg.enable = 1'b1;
    cfg.freeze = 1'b0;
    cfg.src_decided = 1'b0;
    cfg.fd_en = 1'b1;
    cfg.restart = 1'b0;
    cfg.lock_win = WIN_W'(LOCK_WIN_RESET);
    cfg.thr_lock = THR_W'(THR_LOCK_RESET);
    cfg.thr_lost = THR_W'(THR_LOST_RESET);
    cfg.acq_windows = '1;
    sums.early_valid = 1'b0;
    sums.early_change = 1'b0;
    sums.e = '0;
    sums.lvi = '0;
  end

  // COUNTS
  // Cycles in which each new property had work to do, so that a pass is not
  // empty. A still target is one that stood for 64 cycles.
  int quiet_cycles = 0;
  int still_runs = 0;
  int limit_events = 0;
  int offset_steps = 0;
  int releases = 0;
  int still_length = 0;
  logic [CODE_W-1:0] target;
  logic [CODE_W-1:0] target_q;
  logic [CODE_W-1:0] offset_applied_q;
  logic override_q;

  assign target = cfg.override ? cfg.override_code : phase[PH_W-1-:CODE_W] + offset_applied;

  always @(posedge clk) begin
    target_q <= target;
    offset_applied_q <= offset_applied;
    override_q <= cfg.override;
    if (rst_n && offset_applied != offset_applied_q) begin
      offset_steps <= offset_steps + 1;
    end
    if (rst_n && override_q && !cfg.override) begin
      releases <= releases + 1;
    end
    if (rst_n && !sums.z_valid && !state.escape) begin
      quiet_cycles <= quiet_cycles + 1;
    end
    if (rst_n && target == target_q) begin
      still_length <= still_length + 1;
      if (still_length == 64) begin
        still_runs <= still_runs + 1;
      end
    end else begin
      still_length <= 0;
    end
    if (f_limit_event) begin
      limit_events <= limit_events + 1;
    end
  end

  // STIMULUS
  task automatic new_gains();
    cfg.kp = GAIN_W'($urandom_range(0, 15));
    cfg.ki = GAIN_W'($urandom_range(0, 15));
    cfg.kp_acq = GAIN_W'($urandom_range(0, 15));
    cfg.ki_acq = GAIN_W'($urandom_range(0, 15));
    cfg.fd_shift = FD_SHIFT_W'($urandom_range(0, FD_SHIFT_MAX));
    cfg.max_step = STEP_W'($urandom_range(1, MAX_STEP_LIMIT));
    cfg.phase_offset = CODE_W'($urandom);
    cfg.override_code = CODE_W'($urandom);
    cfg.code_init = CODE_W'($urandom);
  endtask

  task automatic drive(input episode_t episode);
    logic [1:0] size;
    rst_n <= episode != RESET;
    cfg.override <= episode == PARKED;
    state.held <= 1'b0;
    state.escape <= 1'b0;
    state.acq <= 1'b0;
    sums.z_valid <= 1'b0;
    sums.z_acq <= 1'b0;
    sums.z <= '0;
    fd_sign <= '0;
    if (episode == TRACK || (episode == PARKED && $urandom_range(0, 1) == 1)) begin
      // Words at a word rate of one to four cycles, of any size
      if ($urandom_range(0, 3) == 0) begin
        size = 2'($urandom);
        sums.z_valid <= 1'b1;
        sums.z_acq <= $urandom_range(0, 1) == 1;
        state.acq <= $urandom_range(0, 1) == 1;
        state.held <= $urandom_range(0, 7) == 0;
        sums.z <= Z_W'($signed($urandom)) >>> (size * 5);
        fd_sign <= 2'($signed($urandom_range(0, 2)) - 1);
      end
      state.escape <= $urandom_range(0, 999) == 0;
    end
  endtask

  initial begin
    episode_t episode;
    int draw;
    int length;
    int cycle;
    new_gains();
    cycle = 0;
    drive(RESET);
    repeat (2) @(posedge clk);
    while (cycle < CYCLES) begin
      draw = $urandom_range(0, 9);
      case (draw)
        0: episode = RESET;
        1, 2, 3: episode = HOLDOVER;
        4, 5: episode = PARKED;
        default: episode = TRACK;
      endcase
      length = (episode == RESET) ? $urandom_range(1, 3) : $urandom_range(EPISODE_MIN, EPISODE_MAX);
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        new_gains();
      end
      repeat (length) begin
        @(negedge clk);
        drive(episode);
        cycle++;
      end
    end
    @(negedge clk);
    $display(
        "tb_tme_cdr_loop_sva: %0d cycles, %0d without a word, %0d still targets, %0d F limits, %0d offset steps, %0d override releases",
        cycle, quiet_cycles, still_runs, limit_events, offset_steps, releases);
    if (still_runs == 0 || quiet_cycles == 0 || limit_events == 0 || offset_steps == 0 || releases == 0) begin
      $error("tb_tme_cdr_loop_sva: a property had nothing to check");
    end
    $finish;
  end

endmodule
