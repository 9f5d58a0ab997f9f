// Protocol and commit assertions for the register block.
module tme_mon_csr_checker #(
    parameter int BUILD = tme_pkg::BUILD_DFE
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic adc_valid,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    // verilator lint_off UNUSEDSIGNAL
    input logic [ 3:0] pstrb,    // only lane 0 holds bits that are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    input logic                                 commit_go,
    input logic                                 pending,
    input logic                                 in_flight,
    input logic          [tme_pkg::EPOCH_W-1:0] epoch,
    input tme_pkg::cfg_t                        shadow,
    input logic                                 take,
    input logic                                 block_start,
    input logic                                 block_end,
    input logic          [tme_pkg::EPOCH_W-1:0] word_epoch,
    input tme_pkg::cfg_t                        active,

    input logic dd_now,
    input logic lock_event,
    input logic loss_event,
    input logic snr_done,
    input logic counter_event,
    input logic [3:0] count_load,

    input logic [tme_csr_pkg::IRQ_W-1:0] irq_status,
    input logic [tme_csr_pkg::IRQ_W-1:0] irq_enable,
    input logic                          irq,

    input logic                        coef_valid,  // adaptation publish
    input logic [tme_pkg::EPOCH_W-1:0] coef_epoch
);

  localparam int GAP = tme_pkg::COMMIT_GAP;

  logic training_change;
  assign training_change = (shadow.train_en != active.train_en)
      || (shadow.train_hold != active.train_hold) || (shadow.lock_run != active.lock_run)
      || (shadow.train_words != active.train_words) || (shadow.prbs_poly != active.prbs_poly)
      || (shadow.relock_win != active.relock_win) || (shadow.relock_limit != active.relock_limit)
      || (shadow.pam4 != active.pam4) || (shadow.search_en != active.search_en)
      || (shadow.search_points != active.search_points)
      || (shadow.search_hold != active.search_hold);

  logic word;
  assign word = adc_valid & rst_n;

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready)
  else $error("transfer completed while presetn is low");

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

  // COMMIT TAKE
  a_take_at_block_start :
  assert property (@(posedge clk) take |-> word && block_start && pending && presetn)
  else $error("commit taken outside a valid block start with a pending commit");

  if (BUILD == tme_pkg::BUILD_DFE) begin : g_dfe_gap
    a_take_gap :
    assert property (@(posedge clk) disable iff (!rst_n) take |=> !take [* GAP - 1])
    else $error("commits closer than the commit gap");

    a_in_flight_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        take |=> in_flight [* GAP - 1] ##1 !in_flight)
    else $error("in-flight window is not the commit gap");
  end else begin : g_mlse_flight
    // MLSE build: the flight ends with the first publish of the new epoch.
    logic flag_publish;
    assign flag_publish = in_flight && coef_valid && (coef_epoch == epoch);

    a_in_flight_until_publish :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight && !flag_publish |=> in_flight)
    else $error("flag in flight ended before the flagged word's publish");

    a_in_flight_ends_at_publish :
    assert property (@(posedge clk) disable iff (!rst_n) flag_publish |=> !in_flight)
    else $error("flag still in flight after the flagged word's publish");

    a_take_starts_flight :
    assert property (@(posedge clk) disable iff (!rst_n) take |=> in_flight)
    else $error("commit taken without a flag in flight");
  end

  a_take_not_in_flight :
  assert property (@(posedge clk) in_flight |-> !take)
  else $error("commit taken while a flag is in flight");


  a_pending_from_go :
  assert property (@(posedge clk) !pending ##1 pending |-> $past(commit_go))
  else $error("pending set without an accepted COMMIT.GO");

  a_pending_held :
  assert property (@(posedge clk) pending && !take && rst_n && presetn |=> pending)
  else $error("pending commit lost");

  a_take_clears_pending :
  assert property (@(posedge clk) take |=> !pending)
  else $error("pending still set after the take");

  a_shadow_locked :
  assert property (@(posedge clk) pending && presetn |=> $stable(shadow))
  else $error("shadow register changed while a commit was pending");

  a_active_only_at_take :
  assert property (@(posedge clk) rst_n && !take |=> $stable(active))
  else $error("active configuration changed without a take");

  a_train_restart :
  assert property (@(posedge clk) take |=> active.train_restart == $past(training_change))
  else $error("train_restart does not follow the change of the training settings");

  // END OF TRAINING REQUEST
  a_dd_now_from_ctrl :
  assert property (@(posedge clk) presetn |=> dd_now == $past(
      pready && pwrite && !pslverr && (paddr == tme_csr_pkg::CTRL_OFFSET)
      && pstrb[0] && pwdata[tme_csr_pkg::CTRL_DD_NOW_BIT]
  ))
  else $error("dd_now is not the cycle after a CTRL write with DD_NOW set");

  // WORD SEQUENCING
  a_flag_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) word_epoch == (take ? epoch + 1'b1 : epoch))
  else $error("word epoch does not follow the active epoch");

  a_block_needs_word :
  assert property (@(posedge clk) block_start || block_end |-> word)
  else $error("block marker without a valid word");

  a_word_in_block :
  assert property (@(posedge clk) word |-> block_start || block_end)
  else $error("valid word neither starts nor ends a block");

  a_nrz_alternates :
  assert property (@(posedge clk) word && !take && !active.pam4 |-> block_start != block_end)
  else $error("NRZ word both starts and ends a block");

  a_pam4_whole_block :
  assert property (@(posedge clk) word && !take && active.pam4 |-> block_start && block_end)
  else $error("PAM4 word is not a whole block");

  // TRAINING INTERRUPTS
  a_lock_sets_irq :
  assert property (@(posedge clk) presetn && lock_event |=> irq_status[tme_csr_pkg::IRQ_LOCK_BIT])
  else $error("lock event did not set its interrupt bit");

  a_loss_sets_irq :
  assert property (@(posedge clk)
      presetn && loss_event |=> irq_status[tme_csr_pkg::IRQ_LOCK_LOST_BIT])
  else $error("loss of lock did not set its interrupt bit");

  // MONITORS
  logic counter_address;
  assign counter_address = (paddr == tme_csr_pkg::PRBS_ERRORS_OFFSET)
      || (paddr == tme_csr_pkg::PRBS_BITS_OFFSET) || (paddr == tme_csr_pkg::PE_ERRORS_OFFSET)
      || (paddr == tme_csr_pkg::PE_BITS_OFFSET);

  a_snr_sets_irq :
  assert property (@(posedge clk) presetn && snr_done |=> irq_status[tme_csr_pkg::IRQ_SNR_BIT])
  else $error("SNR window did not set its interrupt bit");

  a_saturation_sets_irq :
  assert property (@(posedge clk)
      presetn && counter_event |=> irq_status[tme_csr_pkg::IRQ_CNT_SAT_BIT])
  else $error("counter saturation did not set its interrupt bit");

  a_load_from_write :
  assert property (@(posedge clk) presetn |=> (|count_load) == $past(
      pready && pwrite && !pslverr && (counter_address || ((paddr == tme_csr_pkg::CTRL_OFFSET)
      && pstrb[0] && pwdata[tme_csr_pkg::CTRL_CNT_CLEAR_BIT]))
  ))
  else $error("counter load is not the cycle after a counter write or CNT_CLEAR");

  // INTERRUPT LINE
  a_irq_registered :
  assert property (@(posedge clk) presetn |=> irq == $past(|(irq_status & irq_enable)))
  else $error("irq is not the registered OR of the enabled status bits");

endmodule

bind tme_mon_csr tme_mon_csr_checker #(
    .BUILD(BUILD)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .presetn      (presetn),
    .adc_valid    (adc_valid),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .commit_go    (commit_go),
    .pending      (pending),
    .in_flight    (in_flight),
    .epoch        (epoch),
    .shadow       (shadow),
    .take         (take),
    .block_start  (cfg.block_start),
    .block_end    (cfg.block_end),
    .word_epoch   (cfg.epoch),
    .active       (cfg.active),
    .dd_now       (cfg.dd_now),
    .lock_event   (train.lock_event),
    .loss_event   (train.loss_event),
    .snr_done     (snr_done),
    .counter_event(counter_event),
    .count_load   (count_load),
    .coef_valid   (coef.valid),
    .coef_epoch   (coef.epoch),
    .irq_status   (irq_status),
    .irq_enable   (irq_enable),
    .irq          (irq)
);
