// Loop settings from the register block.
interface tme_cdr_cfg_if;
  import tme_cdr_pkg::*;

  logic                     enable;
  logic                     freeze;
  logic                     override;
  logic                     src_decided;
  logic                     fd_en;
  logic                     restart;  // CTRL.RESTART written the cycle before
  logic [       GAIN_W-1:0] kp;
  logic [       GAIN_W-1:0] ki;
  logic [       GAIN_W-1:0] kp_acq;
  logic [       GAIN_W-1:0] ki_acq;
  logic [   FD_SHIFT_W-1:0] fd_shift;
  logic [       STEP_W-1:0] max_step;
  logic [       CODE_W-1:0] phase_offset;
  logic [       CODE_W-1:0] override_code;
  logic [       CODE_W-1:0] code_init;
  logic [        WIN_W-1:0] lock_win;
  logic [        THR_W-1:0] thr_lock;
  logic [        THR_W-1:0] thr_lost;
  logic [        RUN_W-1:0] lock_run;
  logic [ACQ_WINDOWS_W-1:0] acq_windows;

  modport source(
      output enable,
      output freeze,
      output override,
      output src_decided,
      output fd_en,
      output restart,
      output kp,
      output ki,
      output kp_acq,
      output ki_acq,
      output fd_shift,
      output max_step,
      output phase_offset,
      output override_code,
      output code_init,
      output lock_win,
      output thr_lock,
      output thr_lost,
      output lock_run,
      output acq_windows
  );
  modport sink(
      input enable,
      input freeze,
      input override,
      input src_decided,
      input fd_en,
      input restart,
      input kp,
      input ki,
      input kp_acq,
      input ki_acq,
      input fd_shift,
      input max_step,
      input phase_offset,
      input override_code,
      input code_init,
      input lock_win,
      input thr_lock,
      input thr_lost,
      input lock_run,
      input acq_windows
  );
endinterface
