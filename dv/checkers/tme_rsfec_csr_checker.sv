// APB handshake, settings, command pulses, counts and interrupts of the decoder's registers.
module tme_rsfec_csr_checker
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic presetn,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    // verilator lint_off UNUSEDSIGNAL
    input logic [ 3:0] pstrb,    // lanes 0 and 1 hold the command and interrupt bits
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic                   correct_en,
    input logic                   restart,
    input logic [    COUNT_W-1:0] lock_good,
    input logic [    COUNT_W-1:0] loss_bad,
    input logic                   snapshot,
    input logic                   clear,
    input logic [   WINDOW_W-1:0] window,
    input logic [THRESHOLD_W-1:0] act_threshold,
    input logic [THRESHOLD_W-1:0] deact_threshold,

    input logic                lock_event,
    input logic                lost_event,
    input logic                degraded_set,
    input logic                degraded_cleared,
    input logic                slip,
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic [  LOST_W-1:0] lock_lost,
    input logic [ SLIPS_W-1:0] slips
);

  // The flag starts from its declaration so that a random start state
  // cannot arm the past-value checks before the first edge.
  // verilator lint_off PROCASSINIT
  logic                past_valid = 1'b0;  // a previous edge has been sampled
  // verilator lint_on PROCASSINIT
  logic                write_done;
  logic                unmapped;
  logic                read_only;
  logic [IRQ_BITS-1:0] events;
  logic [IRQ_BITS-1:0] cleared;

  assign write_done = pready && pwrite && !pslverr;

  // ADDRESS CLASSES
  assign unmapped = paddr[1:0] != 2'b00 || paddr > REG_LAST
      || (paddr > REG_DEGRADE_LAST && paddr < REG_CODEWORDS)
      || (paddr > REG_BITS + 12'h004 && paddr < REG_HIST);
  assign read_only = paddr == REG_ID || paddr == REG_PARAM || paddr == REG_STATUS
      || paddr == REG_DEGRADE_LAST || paddr >= REG_CODEWORDS;

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  a_no_response_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready && !pslverr && prdata == '0)
  else $error("APB response while presetn is low");

  a_wait_state :
  assert property (@(posedge clk) psel && !penable ##1 psel && penable |-> !pready)
  else $error("transfer completed in its first access cycle");

  a_second_cycle :
  assert property (@(posedge clk)
      psel && !penable ##1 psel && penable && presetn ##1 psel && penable && presetn
      |-> pready)
  else $error("transfer did not complete in its second access cycle");

  a_after_access :
  assert property (@(posedge clk) pready |-> past_valid && $past(
      psel && penable && presetn && !pready
  ))
  else $error("transfer completed without a judged access cycle");

  a_read_data_zero :
  assert property (@(posedge clk) !(pready && !pwrite && !pslverr) |-> prdata == '0)
  else $error("prdata not zero outside a completed read");

  a_unmapped_refused :
  assert property (@(posedge clk) pready && unmapped |-> pslverr)
  else $error("unmapped or unaligned address %h accepted", paddr);

  a_read_only_refused :
  assert property (@(posedge clk) pready && pwrite && read_only |-> pslverr)
  else $error("write to read-only address %h accepted", paddr);

  a_mapped_read_accepted :
  assert property (@(posedge clk) pready && !pwrite && !unmapped |-> !pslverr)
  else $error("read of mapped address %h refused", paddr);

  // SETTINGS
  a_settings_legal :
  assert property (@(posedge clk)
      lock_good != '0 && loss_bad != '0 && window <= WINDOW_W'(WINDOW_MAX)
      && act_threshold >= deact_threshold)
  else $error("a setting is outside its legal range");

  a_settings_reset :
  assert property (@(posedge clk) !presetn |->
      correct_en && !snapshot && !clear
      && lock_good == COUNT_W'(LOCK_GOOD_RESET) && loss_bad == COUNT_W'(LOSS_BAD_RESET)
      && window == WINDOW_W'(WINDOW_RESET) && act_threshold == THRESHOLD_W'(ACT_RESET)
      && deact_threshold == THRESHOLD_W'(DEACT_RESET))
  else $error("a setting is not at its reset value while presetn is low");

  // A restart written in W acts in W + 1 even with presetn low in W + 1.
  a_restart_pulse :
  assert property (@(posedge clk) past_valid |-> restart == $past(
      write_done && paddr == REG_CTRL && pstrb[1] && pwdata[CTRL_RESTART]
  ))
  else $error("restart is not the pulse after a CTRL write with RESTART set");

  a_snapshot_pulse :
  assert property (@(posedge clk) presetn && past_valid |-> snapshot == $past(
      write_done && paddr == REG_MON_CTRL && pstrb[0] && pwdata[MON_CTRL_SNAPSHOT]
  ))
  else $error("snapshot is not the pulse after a MON_CTRL write with SNAPSHOT set");

  a_clear_as_written :
  assert property (@(posedge clk) presetn && past_valid && $past(
      write_done && paddr == REG_MON_CTRL && pstrb[0]
  ) |-> clear == $past(
      pwdata[MON_CTRL_CLEAR]
  ))
  else $error("CLEAR does not hold the value of the last MON_CTRL write");

  // COUNTS
  // A write clears a count and an event of the same cycle then counts one.
  a_lock_lost_count :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> lock_lost == ($past(
      write_done && paddr == REG_LOCK_LOST
  ) ? LOST_W'($past(
      lost_event
  )) : ($past(
      lost_event && !(&lock_lost)
  ) ? $past(
      lock_lost
  ) + LOST_W'(1) : $past(
      lock_lost
  ))))
  else $error("lock-lost count %0d does not follow its losses and writes", lock_lost);

  a_slips_count :
  assert property (@(posedge clk) presetn && $past(
      presetn
  ) |-> slips == ($past(
      write_done && paddr == REG_SLIPS
  ) ? SLIPS_W'($past(
      slip
  )) : ($past(
      slip && !(&slips)
  ) ? $past(
      slips
  ) + SLIPS_W'(1) : $past(
      slips
  ))))
  else $error("slip count %0d does not follow its slips and writes", slips);

  a_lock_lost_no_wrap :
  assert property (@(posedge clk) presetn && $past(
      presetn && !(write_done && paddr == REG_LOCK_LOST)
  ) |-> lock_lost >= $past(
      lock_lost
  ))
  else $error("lock-lost count wrapped");

  a_slips_no_wrap :
  assert property (@(posedge clk) presetn && $past(
      presetn && !(write_done && paddr == REG_SLIPS)
  ) |-> slips >= $past(
      slips
  ))
  else $error("slip count wrapped");

  // INTERRUPTS
  always_comb begin
    events = '0;
    events[IRQ_LOCK] = lock_event;
    events[IRQ_LOCK_LOST] = lost_event;
    events[IRQ_DEGRADED_SET] = degraded_set;
    events[IRQ_DEGRADED_CLEARED] = degraded_cleared;
  end

  assign cleared = (write_done && paddr == REG_IRQ_STATUS && pstrb[0]) ? pwdata[IRQ_BITS-1:0] : '0;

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

  a_irq_low_in_reset :
  assert property (@(posedge clk) !presetn |-> !irq)
  else $error("irq high while presetn is low");

  always_ff @(posedge clk) past_valid <= 1'b1;

endmodule

bind tme_rsfec_csr tme_rsfec_csr_checker u_csr_checker (
    .clk             (clk),
    .presetn         (presetn),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .correct_en      (cfg.correct_en),
    .restart         (cfg.restart),
    .lock_good       (cfg.lock_good),
    .loss_bad        (cfg.loss_bad),
    .snapshot        (cfg.snapshot),
    .clear           (cfg.clear),
    .window          (cfg.window),
    .act_threshold   (cfg.act_threshold),
    .deact_threshold (cfg.deact_threshold),
    .lock_event      (lock.lock_event),
    .lost_event      (lock.lost_event),
    .degraded_set    (mon.degraded_set),
    .degraded_cleared(mon.degraded_cleared),
    .slip            (slip),
    .irq_status      (irq_status_q),
    .irq_enable      (irq_enable_q),
    .lock_lost       (lock_lost_q),
    .slips           (slips_q)
);
