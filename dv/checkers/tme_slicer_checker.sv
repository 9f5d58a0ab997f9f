// Assertions bound into the slicer.
module tme_slicer_checker #(
    parameter int P   = 8,
    parameter int Y_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input tme_pkg::tag_t in_tag,
    input logic [2*P-1:0] in_decision,
    input logic pam4,
    input logic held_pam4,
    input logic [2:0] held_bin_shift,
    input logic [tme_pkg::EPOCH_W-1:0] epoch,
    input logic swap,
    input logic reload,
    input logic pending_valid,
    input logic [3:0][Y_W-1:0] level_now,
    input logic [3:0][Y_W-1:0] level_current,
    input logic err_valid,
    input tme_pkg::tag_t err_tag,
    input logic [2*P-1:0] err_decision,
    input logic rx_valid,
    input logic thr_valid,
    input logic [tme_pkg::EPOCH_W-1:0] thr_epoch,
    input logic [3*Y_W-1:0] thr_thr,
    input logic clamp,
    input logic [3:0][Y_W-1:0] clamp_level,
    input logic closing,
    input logic restart,
    input logic hold,
    input logic [4:0] age,
    input logic [2:0][tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] histogram,
    input logic [2:0][tme_pkg::HIST_BINS-1:0][tme_pkg::HIST_W-1:0] histogram_above,
    input logic [2:0] occupied,
    input logic hist_held,
    input logic hist_hold,
    input logic counted,
    input logic opening,
    input logic search_start,
    input logic [1:0] search_select,
    input logic search_done,
    input logic [1:0] done_select,
    input logic [1:0] in_previous,
    input logic [1:0] err_previous,
    input logic train_restart,
    input logic use_reference,
    input logic train_word,
    input logic hold_word,
    input logic [2*P-1:0] reference_symbols,
    input logic [1:0] reference_previous,
    input logic engine_busy,
    input logic second_valid,
    input logic second_use,
    input logic second_old,
    input logic [8:0] word_bits,
    input logic locked,
    input logic lock_event,
    input logic loss_event,
    input logic [31:0] prbs_errors,
    input logic [31:0] prbs_bits,
    input logic [1:0] count_load,
    input logic [31:0] count_value
);

  localparam int PUBLISH_AGE = tme_pkg::AT_THR_PUBLISH - tme_pkg::AT_SLICER_IN;
  localparam int HOLD_CYCLES = tme_pkg::THR_LAG - 1;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic ordered(input logic [3*Y_W-1:0] value, input logic [2:0] shift);
    logic signed [Y_W:0] low;
    logic signed [Y_W:0] middle;
    logic signed [Y_W:0] high;
    logic signed [Y_W:0] gap;
    low = (Y_W + 1)'($signed(value[0+:Y_W]));
    middle = (Y_W + 1)'($signed(value[Y_W+:Y_W]));
    high = (Y_W + 1)'($signed(value[2*Y_W+:Y_W]));
    gap = (Y_W + 1)'(1) << shift;
    return (middle - low >= gap) && (high - middle >= gap);
  endfunction

  // Under the level clamp t_i lies in [L_i + 1, L_(i+1) - 1], so a pair is two
  // apart when its three levels are, and levels closer or out of order may
  // leave it in any order.
  function automatic logic clamped_ordered(input logic [3*Y_W-1:0] value,
                                           input logic [3:0][Y_W-1:0] level);
    logic signed [Y_W+1:0] thr[3];
    logic signed [Y_W+1:0] target[4];
    for (int i = 0; i < 3; i++) thr[i] = (Y_W + 2)'($signed(value[i*Y_W+:Y_W]));
    for (int i = 0; i < 4; i++) target[i] = (Y_W + 2)'($signed(level[i]));
    for (int i = 0; i < 2; i++) begin
      if (target[i+1] - target[i] >= 2 && target[i+2] - target[i+1] >= 2 && thr[i+1] - thr[i] < 2) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // WORD TAGS
  a_flag_starts_block :
  assert property (disable iff (!rst_n) in_valid && in_tag.flag |-> in_tag.block_start);

  a_block_shape :
  assert property (disable iff (!rst_n)
    in_valid |-> (pam4 ? (in_tag.block_start && in_tag.block_end)
                       : (in_tag.block_start != in_tag.block_end)));

  a_epoch_held :
  assert property (disable iff (!rst_n) in_valid && !in_tag.flag |-> in_tag.epoch == epoch);

  // ERROR PORT
  a_error_follows :
  assert property (disable iff (!rst_n) $past(rst_n) |-> err_valid == $past(in_valid));

  a_error_tag :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && err_valid |-> err_tag == ($past(
      in_tag
  ) | tme_pkg::tag_t'($past(
      hold_word
  ))));

  a_error_decision :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && err_valid && !$past(
      train_word
  ) |-> err_decision == $past(
      in_decision
  ) && err_previous == $past(
      in_previous
  ));

  // TRAINING
  a_trained_decision :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && err_valid && $past(
      train_word
  ) |-> err_decision == $past(
      reference_symbols
  ) && err_previous == $past(
      reference_previous
  ));

  a_train_uses_reference :
  assert property (disable iff (!rst_n) train_word |-> use_reference && in_valid);

  a_hold_without_reference :
  assert property (disable iff (!rst_n) hold_word |-> in_valid && !use_reference);

  a_restart_word_unreferenced :
  assert property (disable iff (!rst_n) train_restart |-> !use_reference);

  a_events_apart :
  assert property (disable iff (!rst_n) !(lock_event && loss_event));

  a_lock_after_engine :
  assert property (disable iff (!rst_n) lock_event |-> !engine_busy && second_old && !locked);

  a_loss_when_locked :
  assert property (disable iff (!rst_n) loss_event |-> locked && second_use);

  a_lock_state :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(lock_event) |-> locked);

  a_loss_state :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(loss_event) |-> !locked);

  a_lock_changes_by_event :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      lock_event
  ) && locked |-> $past(
      locked
  ));

  // A host load may leave the errors above the bits.
  logic loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (|count_load) begin
      loaded_q <= 1'b1;
    end
  end

  a_counter_load :
  assert property (disable iff (!rst_n) $past(
      rst_n && count_load[0]
  ) |-> prbs_errors == $past(
      count_value
  ));

  a_bits_load :
  assert property (disable iff (!rst_n) $past(
      rst_n && count_load[1]
  ) |-> prbs_bits == $past(
      count_value
  ));

  a_bits_counted :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      |count_load
  ) && !$past(
      second_valid && second_use
  ) |-> prbs_bits == $past(
      prbs_bits
  ) && prbs_errors == $past(
      prbs_errors
  ));

  a_bits_step :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      count_load[1]
  ) && $past(
      second_valid && second_use
  ) && $past(
      prbs_bits
  ) <= 32'hFFFF_FEFF |-> prbs_bits == $past(
      prbs_bits
  ) + 32'($past(
      word_bits
  )));

  a_errors_within_bits :
  assert property (disable iff (!rst_n || loaded_q) prbs_errors <= prbs_bits);

  a_counters_cleared :
  assert property (!rst_n |=> prbs_bits == '0 && prbs_errors == '0 && !locked);

  // LEVELS
  a_levels_at_block_start :
  assert property (disable iff (!rst_n) !swap && !reload |=> level_current == $past(level_current));

  a_levels_used :
  assert property (disable iff (!rst_n) !swap && !reload |-> level_now == level_current);

  a_swap_needs_pending :
  assert property (disable iff (!rst_n) swap |-> pending_valid && in_tag.block_start);

  // BLOCK OUTPUT
  a_rx_quiet_in_reset :
  assert property (!rst_n |-> !rx_valid);

  a_rx_from_block_end :
  assert property (rx_valid |-> $past(in_valid && in_tag.block_end, 3));

  a_rx_for_block_end :
  assert property (disable iff (!rst_n) $past(
      rst_n, 3
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n
  ) && $past(
      in_valid && in_tag.block_end, 3
  ) |-> rx_valid);

  // THRESHOLD PUBLISH
  a_publish_quiet_in_reset :
  assert property (!rst_n |-> !thr_valid);

  a_publish_after_close :
  assert property (disable iff (!rst_n)
    closing ##1 (!restart && rst_n) [* PUBLISH_AGE - 1] |=> thr_valid);

  // The window close lies 23 cycles back, and a shift register of that depth is wanted.
  // verilator lint_off TICKCOUNT
  a_publish_has_close :
  assert property (disable iff (!rst_n) thr_valid |-> $past(closing, PUBLISH_AGE));
  // verilator lint_on TICKCOUNT

  a_publish_spacing :
  assert property (disable iff (!rst_n) thr_valid |=> !thr_valid [* HOLD_CYCLES]);

  a_publish_epoch :
  assert property (disable iff (!rst_n) thr_valid |-> thr_epoch == epoch);

  // A publish that moves the thresholds passed the order check, unless the
  // level clamp of the cycle before moved them afterwards.
  a_publish_ordered :
  assert property (disable iff (!rst_n) thr_valid && held_pam4 && (thr_thr != $past(
      thr_thr
  )) |-> ($past(
      clamp
  ) ? clamped_ordered(
      thr_thr, $past(clamp_level)
  ) : ordered(
      thr_thr, held_bin_shift
  )));

  a_thresholds_held :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && !thr_valid && !$past(
      reload
  ) |-> thr_thr == $past(
      thr_thr
  ));

  // WINDOW AND SEARCH
  a_hold_after_close :
  assert property (disable iff (!rst_n) closing |=> hold && age == 5'd1);

  a_hold_length :
  assert property (disable iff (!rst_n) hold && !restart && age < 5'(HOLD_CYCLES) |=> hold);

  // The search reads the bins over several cycles, so they must not move under it.
  a_bins_still_under_search :
  assert property (disable iff (!rst_n) hold && age >= 5'd5 && age <= 5'd7 |-> histogram == $past(
      histogram
  ) && histogram_above == $past(
      histogram_above
  ));

  // READBACK HOLD
  a_held_bins_still :
  assert property (disable iff (!rst_n) hist_held && $past(
      hist_held
  ) |-> histogram == $past(
      histogram
  ) && histogram_above == $past(
      histogram_above
  ) && occupied == $past(
      occupied
  ));

  a_held_needs_hold :
  assert property (disable iff (!rst_n) hist_held |-> $past(hist_hold));

  a_no_opening_under_hold :
  assert property (disable iff (!rst_n) hist_hold |-> !opening);

  a_nothing_counted_when_held :
  assert property (disable iff (!rst_n) hist_held && hist_hold |-> !counted);

  a_search_select :
  assert property (disable iff (!rst_n) search_start |-> search_select <= 2'd2);

  a_search_order :
  assert property (disable iff (!rst_n)
    search_start && search_select != 2'd2 && !restart
        |=> search_start && search_select == $past(
      search_select
  ) + 2'd1);

  a_search_result :
  assert property (disable iff (!rst_n) search_done |-> done_select <= 2'd2);

endmodule

bind tme_slicer tme_slicer_checker #(
    .P  (P),
    .Y_W(ADC_W + 4)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in.valid),
    .in_tag        (in.tag),
    .in_decision   (in.decision),
    .pam4          (pam4),
    .held_pam4     (pam4_q),
    .held_bin_shift(atc_bin_q),
    .epoch         (epoch_q),
    .swap          (swap),
    .reload        (reload),
    .pending_valid (pending_valid_q),
    .level_now     (level_now),
    .level_current (level_q),
    .err_valid     (err.valid),
    .err_tag       (err.tag),
    .err_decision  (err.decision),
    .rx_valid      (rx_valid),
    .thr_valid     (thr.valid),
    .thr_epoch     (thr.epoch),
    .thr_thr       (thr.thr),
    .clamp         (search_en),
    .clamp_level   (clamp_level),
    .closing       (u_atc.closing),
    .restart       (u_atc.restart),
    .hold          (u_atc.skip_q),
    .age           (u_atc.age_q),
    .histogram     (u_atc.below),
    .histogram_above(u_atc.above),
    .occupied      (u_atc.occupied),
    .hist_held     (hist.held),
    .hist_hold     (hist.hold),
    .counted       (u_atc.counted),
    .opening       (u_atc.opening),
    .search_start  (u_atc.search_start),
    .search_select (u_atc.search_select),
    .search_done   (u_atc.search_done),
    .done_select   (u_atc.done_select),
    .in_previous       (in.previous),
    .err_previous      (err.previous),
    .train_restart     (train_restart),
    .use_reference     (u_train.use_reference),
    .train_word        (train_word),
    .hold_word         (hold_word),
    .reference_symbols (reference_symbols),
    .reference_previous(reference_previous),
    .engine_busy       (u_train.engine_busy),
    .second_valid      (u_train.second_valid_q),
    .second_use        (u_train.second_use_q),
    .second_old        (u_train.second_old_q),
    .word_bits         (u_train.word_bits),
    .locked            (train.locked),
    .lock_event        (train.lock_event),
    .loss_event        (train.loss_event),
    .prbs_errors       (train.prbs_errors),
    .prbs_bits         (train.prbs_bits),
    .count_load        (mon.count_load[1:0]),
    .count_value       (mon.count_value)
);
