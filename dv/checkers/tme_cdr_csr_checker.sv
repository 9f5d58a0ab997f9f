// APB handshake, setting ranges, interrupts and the lock-lost count of the clock-recovery registers.
module tme_cdr_csr_checker
  import tme_cdr_pkg::*;
#(
    parameter int P     = 100,
    parameter int ADC_W = 8,
    parameter int BUILD = BUILD_DFE
) (
    input logic clk,
    input logic presetn,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,    // RESTART, LOCK_RUN and the interrupt bits only
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic [       GAIN_W-1:0] kp,
    input logic [       GAIN_W-1:0] kp_acq,
    input logic                     src_decided,
    input logic [   FD_SHIFT_W-1:0] fd_shift,
    input logic [       STEP_W-1:0] max_step,
    input logic [        WIN_W-1:0] lock_win,
    input logic [        THR_W-1:0] thr_lock,
    input logic [        THR_W-1:0] thr_lost,
    input logic [        RUN_W-1:0] lock_run,
    input logic [ACQ_WINDOWS_W-1:0] acq_windows,
    input logic                     restart,

    input logic                lock_event,
    input logic                lost_event,
    input logic                escape,
    input logic                f_limit_event,
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic [  LOST_W-1:0] lock_lost
);

  localparam int KP_LIMIT = kp_limit(P, ADC_W);

  logic                write_done;
  logic                past_valid = 1'b0;  // a previous edge has been sampled
  logic [IRQ_BITS-1:0] events;
  logic [IRQ_BITS-1:0] cleared;

  assign write_done = pready && pwrite && !pslverr;

  always_comb begin
    events = '0;
    events[IRQ_LOCK] = lock_event;
    events[IRQ_LOCK_LOST] = lost_event;
    events[IRQ_ESCAPE] = escape;
    events[IRQ_F_LIMIT] = f_limit_event;
  end

  assign cleared = (write_done && paddr == REG_IRQ_STATUS && pstrb[0]) ? pwdata[IRQ_BITS-1:0] : '0;

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready)
  else $error("pready high while presetn is low");

  a_wait_state :
  assert property (@(posedge clk) psel && !penable ##1 psel && penable |-> !pready)
  else $error("transfer completed without a wait state");

  a_second_cycle :
  assert property (@(posedge clk)
      psel && !penable ##1 psel && penable && presetn ##1 psel && penable && presetn
      |-> pready)
  else $error("transfer did not complete in its second access cycle");

  a_after_access :
  assert property (@(posedge clk) psel && penable && pready |-> $past(psel && penable && presetn))
  else $error("transfer completed without a judged access cycle");

  a_read_data_zero :
  assert property (@(posedge clk) !(pready && !pwrite && !pslverr) |-> prdata == '0)
  else $error("prdata not zero outside an accepted read");

  a_unaligned_refused :
  assert property (@(posedge clk) pready && paddr[1:0] != 2'b00 |-> pslverr)
  else $error("unaligned address %h accepted", paddr);

  a_unmapped_refused :
  assert property (@(posedge clk) pready && paddr > REG_IRQ_ENABLE |-> pslverr)
  else $error("unmapped address %h accepted", paddr);

  // SETTING RANGES
  a_settings_legal :
  assert property (@(posedge clk) presetn |->
      fd_shift <= FD_SHIFT_W'(FD_SHIFT_MAX)
      && max_step >= STEP_W'(1) && max_step <= STEP_W'(MAX_STEP_LIMIT)
      && lock_win >= WIN_W'(LOCK_WIN_MIN) && lock_win <= WIN_W'(LOCK_WIN_MAX)
      && thr_lost >= thr_lock && lock_run >= RUN_W'(LOCK_RUN_MIN) && acq_windows != '0)
  else $error("a setting is outside its legal range");

  // The phase term of the largest timing error stays below half a UI.
  a_kp_below_half_ui :
  assert property (@(posedge clk) presetn |->
      (longint'(3 * P) << (ADC_W + int'(kp))) < (longint'(1) << PT_LIMIT_LOG)
      && (longint'(3 * P) << (ADC_W + int'(kp_acq))) < (longint'(1) << PT_LIMIT_LOG))
  else $error("KP %0d or KP_ACQ %0d can wrap the phase term", kp, kp_acq);

  a_kp_limit_refused :
  assert property (@(posedge clk)
      pready && pwrite && paddr == REG_GAIN && pstrb[0] && int'(pwdata[3:0]) > KP_LIMIT
      |-> pslverr)
  else $error("GAIN write with KP above %0d accepted", KP_LIMIT);

  if (BUILD == BUILD_MLSE) begin : g_mlse
    a_no_decided_source :
    assert property (@(posedge clk) presetn |-> !src_decided)
    else $error("decided source selected in the MLSE build");
  end else begin : g_dfe
    // verilator lint_off UNUSEDSIGNAL
    logic unused_src_decided;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_src_decided = src_decided;
  end

  a_lock_run_zero_refused :
  assert property (@(posedge clk)
      pready && pwrite && paddr == REG_LOCK_CFG && pstrb[3] && pwdata[27:24] == '0
      |-> pslverr)
  else $error("LOCK_CFG write with LOCK_RUN 0 accepted");

  a_lock_run_reset :
  assert property (@(posedge clk) past_valid && $past(!presetn) |-> lock_run == RUN_W'(LOCK_RUN_RESET))
  else $error("LOCK_RUN is %0d after presetn", lock_run);

  a_restart_pulse :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> restart == $past(
      write_done && paddr == REG_CTRL && pstrb[1] && pwdata[8]
  ))
  else $error("restart is not the pulse after a CTRL write with RESTART set");

  // INTERRUPTS
  a_irq_status :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> irq_status == (($past(
      irq_status
  ) & ~$past(
      cleared
  )) | $past(
      events
  )))
  else $error("interrupt status %b does not follow its events and clears", irq_status);

  a_irq_registered :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("irq is not the registered OR of the enabled status bits");

  a_irq_reset :
  assert property (@(posedge clk) past_valid && $past(!presetn) |-> irq_status == '0 && !irq && irq_enable == '0)
  else $error("interrupt registers not cleared by presetn");

  // LOCK LOSSES
  a_lock_lost_count :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> lock_lost == (($past(
      write_done && paddr == REG_LOCK_LOST
  ) ? '0 : $past(
      lock_lost
  )) + (($past(
      lost_event
  ) && ($past(
      write_done && paddr == REG_LOCK_LOST
  ) || !(&$past(
      lock_lost
  )))) ? LOST_W'(1) : '0)))
  else $error("lock-lost count %0d does not follow its losses and writes", lock_lost);

  always_ff @(posedge clk) past_valid <= 1'b1;

endmodule

bind tme_cdr_csr tme_cdr_csr_checker #(
    .P    (P),
    .ADC_W(ADC_W),
    .BUILD(BUILD)
) u_csr_checker (
    .clk          (clk),
    .presetn      (presetn),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .kp           (cfg.kp),
    .kp_acq       (cfg.kp_acq),
    .src_decided  (cfg.src_decided),
    .fd_shift     (cfg.fd_shift),
    .max_step     (cfg.max_step),
    .lock_win     (cfg.lock_win),
    .thr_lock     (cfg.thr_lock),
    .thr_lost     (cfg.thr_lost),
    .lock_run     (cfg.lock_run),
    .acq_windows  (cfg.acq_windows),
    .restart      (cfg.restart),
    .lock_event   (lock_event),
    .lost_event   (lost_event),
    .escape       (state.escape),
    .f_limit_event(f_limit_event),
    .irq_status   (irq_status_q),
    .irq_enable   (irq_enable_q),
    .lock_lost    (lock_lost_q)
);
