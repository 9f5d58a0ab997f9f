// Codeword lock from the decoding result of every codeword.
module tme_rsfec_lock
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tme_rsfec_cfg_if.sink    cfg,
    tme_rsfec_result_if.sink result,
    tme_rsfec_lock_if.source lock
);

  localparam int RUN_W = COUNT_W + 1;  // a count one past the largest limit

  lock_state_t                state_q;
  logic        [OFFSET_W-1:0] target_q;
  logic        [OFFSET_W-1:0] judged_offset_q;  // offset of the last result
  logic        [ COUNT_W-1:0] good_q;
  logic        [ COUNT_W-1:0] bad_q;
  logic                       lock_event_q;
  logic                       lost_event_q;

  lock_state_t                state_now;
  lock_state_t                state_next;
  logic        [OFFSET_W-1:0] target_next;
  logic        [ COUNT_W-1:0] good_now;
  logic        [ COUNT_W-1:0] bad_now;
  logic        [ COUNT_W-1:0] good_next;
  logic        [ COUNT_W-1:0] bad_next;
  logic        [   RUN_W-1:0] good_run;
  logic        [   RUN_W-1:0] bad_run;
  logic                       at_target;
  logic                       good;
  logic                       loss;

  // RESTART FIRST
  always_comb begin
    if (cfg.restart) begin
      state_now = LOCK_HUNT;
      good_now  = '0;
      bad_now   = '0;
    end else begin
      state_now = state_q;
      good_now  = good_q;
      bad_now   = bad_q;
    end
  end

  // JUDGE THE RESULT
  assign at_target = result.offset == target_q;
  assign good = result.correctable && !result.zero;
  assign good_run = RUN_W'(good_now) + 1'b1;
  assign bad_run = RUN_W'(bad_now) + 1'b1;

  always_comb begin
    state_next = state_now;
    target_next = target_q;
    good_next = good_now;
    bad_next = bad_now;
    loss = 1'b0;

    if (result.valid) begin
      unique case (state_now)
        LOCK_HUNT: begin
          if (good) begin
            state_next  = LOCK_CONFIRM;
            target_next = result.offset;
            good_next   = '0;
          end
        end

        LOCK_CONFIRM: begin
          if (at_target && !result.zero) begin
            if (!result.correctable) begin
              state_next = LOCK_HUNT;
              good_next  = '0;
            end else if (good_run >= RUN_W'(cfg.lock_good)) begin
              state_next = LOCK_LOCKED;
              good_next  = '0;
              bad_next   = '0;
            end else begin
              good_next = COUNT_W'(good_run);
            end
          end
        end

        LOCK_LOCKED: begin
          if (at_target && !result.zero) begin
            if (result.correctable) begin
              bad_next = '0;
            end else if (bad_run >= RUN_W'(cfg.loss_bad)) begin
              state_next = LOCK_HUNT;
              bad_next   = '0;
              loss       = 1'b1;
            end else begin
              bad_next = COUNT_W'(bad_run);
            end
          end
        end

        default: begin
          state_next = LOCK_HUNT;
        end
      endcase
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LOCK_HUNT;
      target_q <= '0;
      judged_offset_q <= '0;
      good_q <= '0;
      bad_q <= '0;
      lock_event_q <= 1'b0;
      lost_event_q <= 1'b0;
    end else begin
      state_q <= state_next;
      target_q <= target_next;
      good_q <= good_next;
      bad_q <= bad_next;
      lock_event_q <= state_next == LOCK_LOCKED && state_q != LOCK_LOCKED;
      lost_event_q <= loss;
      if (result.valid) begin
        judged_offset_q <= result.offset;
      end
    end
  end

  // OUTPUTS
  // The lock outputs are gated by rst_n, because the registers still show
  // the old state in the first cycle of a reset and lock must be low then.
  assign lock.state = state_q;
  assign lock.target = target_q;
  assign lock.deliver = rst_n && result.valid && state_next == LOCK_LOCKED;
  assign lock.lock = rst_n && state_q == LOCK_LOCKED;
  assign lock.lock_event = rst_n && lock_event_q;
  assign lock.lost_event = rst_n && lost_event_q;
  assign lock.status_offset = (state_q == LOCK_HUNT) ? judged_offset_q : target_q;

endmodule
