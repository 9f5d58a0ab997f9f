// Lock states, delivery and events of the codeword lock against a state model.
module tme_rsfec_lock_checker
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               restart,
    input logic [COUNT_W-1:0] lock_good,
    input logic [COUNT_W-1:0] loss_bad,

    input logic                result_valid,
    input logic                result_correctable,
    input logic                result_zero,
    input logic [OFFSET_W-1:0] result_offset,

    input lock_state_t                state,
    input logic        [OFFSET_W-1:0] target,
    input logic                       deliver,
    input logic                       lock,
    input logic                       lock_event,
    input logic                       lost_event,
    input logic        [OFFSET_W-1:0] status_offset
);

  // The flag starts from its declaration so that a random start state
  // cannot arm the checks before the first reset.
  // verilator lint_off PROCASSINIT
  logic                       started_q = 1'b0;  // a reset has been seen and released
  // verilator lint_on PROCASSINIT

  lock_state_t                state_m;
  logic        [OFFSET_W-1:0] target_m;
  logic        [OFFSET_W-1:0] judged_m;
  int                         good_m;
  int                         bad_m;
  logic                       lock_event_m;
  logic                       lost_event_m;

  lock_state_t                from;
  lock_state_t                to;
  logic        [OFFSET_W-1:0] to_target;
  int                         to_good;
  int                         to_bad;
  logic                       counted;

  // STATE MODEL
  always_comb begin
    from = restart ? LOCK_HUNT : state_m;
    to = from;
    to_target = target_m;
    to_good = restart ? 0 : good_m;
    to_bad = restart ? 0 : bad_m;
    counted = result_valid && result_offset == target_m && !result_zero;
    if (result_valid && from == LOCK_HUNT && result_correctable && !result_zero) begin
      to = LOCK_CONFIRM;
      to_target = result_offset;
      to_good = 0;
    end else if (counted && from == LOCK_CONFIRM) begin
      if (!result_correctable) begin
        to = LOCK_HUNT;
      end else if (to_good + 1 >= int'(lock_good)) begin
        to = LOCK_LOCKED;
        to_bad = 0;
      end else begin
        to_good = to_good + 1;
      end
    end else if (counted && from == LOCK_LOCKED) begin
      if (result_correctable) begin
        to_bad = 0;
      end else if (to_bad + 1 >= int'(loss_bad)) begin
        to = LOCK_HUNT;
      end else begin
        to_bad = to_bad + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b1;
      state_m <= LOCK_HUNT;
      target_m <= '0;
      judged_m <= '0;
      good_m <= 0;
      bad_m <= 0;
      lock_event_m <= 1'b0;
      lost_event_m <= 1'b0;
    end else begin
      state_m <= to;
      target_m <= to_target;
      good_m <= (to == LOCK_CONFIRM) ? to_good : 0;
      bad_m <= (to == LOCK_LOCKED) ? to_bad : 0;
      lock_event_m <= to == LOCK_LOCKED && state_m != LOCK_LOCKED;
      lost_event_m <= from == LOCK_LOCKED && to == LOCK_HUNT;
      if (result_valid) begin
        judged_m <= result_offset;
      end
    end
  end

  // AGAINST THE MODEL
  a_state :
  assert property (@(posedge clk) started_q && rst_n |-> state == state_m)
  else $error("state %0d, the model gives %0d", state, state_m);

  a_target :
  assert property (@(posedge clk) started_q && rst_n && state != LOCK_HUNT |-> target == target_m)
  else $error("target %0d, the model gives %0d", target, target_m);

  a_deliver :
  assert property (@(posedge clk) started_q && rst_n |-> deliver == (result_valid && to == LOCK_LOCKED))
  else $error("deliver %0d against the next state %0d", deliver, to);

  a_events :
  assert property (@(posedge clk) started_q && rst_n |->
      lock_event == lock_event_m && lost_event == lost_event_m)
  else
    $error(
        "lock event %0d and lost event %0d, the model gives %0d and %0d",
        lock_event,
        lost_event,
        lock_event_m,
        lost_event_m
    );

  a_status_offset :
  assert property (@(posedge clk) started_q && rst_n |->
      status_offset == ((state_m == LOCK_HUNT) ? judged_m : target_m))
  else $error("status offset %0d against the model", status_offset);

  // LEGAL CHANGES
  a_legal_state :
  assert property (@(posedge clk) started_q |-> state inside {LOCK_HUNT, LOCK_CONFIRM, LOCK_LOCKED})
  else $error("illegal lock state %0d", state);

  a_lock_from_confirm :
  assert property (@(posedge clk) started_q && rst_n && state != LOCK_LOCKED ##1
      state == LOCK_LOCKED |-> $past(
      state
  ) == LOCK_CONFIRM)
  else $error("LOCKED entered from state %0d", $past(state));

  a_deliver_in_lock :
  assert property (@(posedge clk) started_q && rst_n && deliver |=> state == LOCK_LOCKED)
  else $error("a codeword was delivered but the next state is %0d", state);

  a_lock_port :
  assert property (@(posedge clk) started_q |-> lock == (rst_n && state == LOCK_LOCKED))
  else $error("lock %0d in state %0d", lock, state);

  a_lost_by_loss_only :
  assert property (@(posedge clk) started_q && lost_event |-> $past(
      state == LOCK_LOCKED && !restart && result_valid && !result_correctable
  ))
  else $error("lost event without an uncorrectable result in lock");

  a_no_event_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lock_event && !lost_event && !lock && !deliver)
  else $error("lock, delivery or event while rst_n is low");

endmodule

bind tme_rsfec_lock tme_rsfec_lock_checker u_lock_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .restart           (cfg.restart),
    .lock_good         (cfg.lock_good),
    .loss_bad          (cfg.loss_bad),
    .result_valid      (result.valid),
    .result_correctable(result.correctable),
    .result_zero       (result.zero),
    .result_offset     (result.offset),
    .state             (lock.state),
    .target            (lock.target),
    .deliver           (lock.deliver),
    .lock              (lock.lock),
    .lock_event        (lock.lock_event),
    .lost_event        (lock.lost_event),
    .status_offset     (lock.status_offset)
);
