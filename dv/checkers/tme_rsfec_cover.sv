// TOP-LEVEL PORTS AND UNIT HAND-OFFS
module tme_rsfec_cover
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic in_valid,
    input logic out_valid,
    input logic psel,
    input lock_state_t lock_state,
    input logic boundary,
    input logic [OFFSET_W-1:0] drop,
    input logic key_valid,
    input logic key_solver,
    input logic result_valid,
    input logic result_list,
    input logic [RS_T-1:0] list_valid,
    input logic [RS_T-1:0][POSITION_W-1:0] list_position,
    input logic status_valid,
    input logic status_uncorrectable,
    input logic [ERRORS_W-1:0] status_errors,
    input logic snapshot,
    input logic restart
);

  logic [CW_WORDS-1:0] error_in_word;

  // Resets alone in mid-traffic
  c_rsfec_rst_n_alone_in_traffic :
  cover property (@(posedge clk) !rst_n && presetn && $past(rst_n && in_valid));
  c_rsfec_presetn_alone_in_traffic :
  cover property (@(posedge clk) !presetn && rst_n && in_valid && $past(presetn));
  c_rsfec_rst_n_in_output :
  cover property (@(posedge clk) !rst_n && $past(rst_n && out_valid));

  // Transfer starting in the first cycle after each reset
  c_rsfec_access_after_rst_n :
  cover property (@(posedge clk) rst_n && presetn && psel && $past(!rst_n && presetn));
  c_rsfec_access_after_presetn :
  cover property (@(posedge clk) presetn && rst_n && psel && $past(!presetn && rst_n));

  // Lock transitions
  c_rsfec_hunt_to_confirm :
  cover property (@(posedge clk) rst_n && lock_state == LOCK_CONFIRM && $past(
      lock_state == LOCK_HUNT
  ));
  c_rsfec_confirm_to_locked :
  cover property (@(posedge clk) rst_n && lock_state == LOCK_LOCKED && $past(
      lock_state == LOCK_CONFIRM
  ));
  c_rsfec_confirm_to_hunt :
  cover property (@(posedge clk) rst_n && $past(
      rst_n
  ) && lock_state == LOCK_HUNT && $past(
      lock_state == LOCK_CONFIRM
  ));
  c_rsfec_locked_to_hunt :
  cover property (@(posedge clk) rst_n && $past(
      rst_n
  ) && lock_state == LOCK_HUNT && $past(
      lock_state == LOCK_LOCKED
  ));
  c_rsfec_restart_in_lock :
  cover property (@(posedge clk) rst_n && restart && lock_state == LOCK_LOCKED);

  // Returns to the target, by codewords of distance
  c_rsfec_return_1 :
  cover property (@(posedge clk)
      rst_n && boundary && lock_state != LOCK_HUNT && drop == OFFSET_W'(CW_BITS - 1));
  c_rsfec_return_2 :
  cover property (@(posedge clk)
      rst_n && boundary && lock_state != LOCK_HUNT && drop == OFFSET_W'(CW_BITS - 2));
  c_rsfec_return_3 :
  cover property (@(posedge clk)
      rst_n && boundary && lock_state != LOCK_HUNT && drop == OFFSET_W'(CW_BITS - 3));

  // Both solvers and both error lists
  c_rsfec_solver_0 :
  cover property (@(posedge clk) rst_n && key_valid && !key_solver);
  c_rsfec_solver_1 :
  cover property (@(posedge clk) rst_n && key_valid && key_solver);
  c_rsfec_list_0 :
  cover property (@(posedge clk) rst_n && result_valid && !result_list && |list_valid);
  c_rsfec_list_1 :
  cover property (@(posedge clk) rst_n && result_valid && result_list && |list_valid);
  c_rsfec_list_full :
  cover property (@(posedge clk) rst_n && result_valid && &list_valid);

  // Snapshot in the cycle of a codeword's count
  c_rsfec_snapshot_meets_status :
  cover property (@(posedge clk) presetn && snapshot && status_valid);

  // Errors in every word of the codeword
  always_comb begin
    error_in_word = '0;
    for (int entry = 0; entry < RS_T; entry++) begin
      if (list_valid[entry]) begin
        error_in_word[list_position[entry][POSITION_W-1:5]] = 1'b1;
      end
    end
  end

  c_rsfec_error_word_0 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[0]);
  c_rsfec_error_word_1 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[1]);
  c_rsfec_error_word_2 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[2]);
  c_rsfec_error_word_3 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[3]);
  c_rsfec_error_word_4 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[4]);
  c_rsfec_error_word_5 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[5]);
  c_rsfec_error_word_6 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[6]);
  c_rsfec_error_word_7 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[7]);
  c_rsfec_error_word_8 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[8]);
  c_rsfec_error_word_9 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[9]);
  c_rsfec_error_word_10 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[10]);
  c_rsfec_error_word_11 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[11]);
  c_rsfec_error_word_12 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[12]);
  c_rsfec_error_word_13 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[13]);
  c_rsfec_error_word_14 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[14]);
  c_rsfec_error_word_15 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[15]);
  c_rsfec_error_word_16 :
  cover property (@(posedge clk) rst_n && result_valid && error_in_word[16]);

  // Histogram bins
  c_rsfec_hist_0 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(0));
  c_rsfec_hist_1 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(1));
  c_rsfec_hist_2 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(2));
  c_rsfec_hist_3 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(3));
  c_rsfec_hist_4 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(4));
  c_rsfec_hist_5 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(5));
  c_rsfec_hist_6 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(6));
  c_rsfec_hist_7 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(7));
  c_rsfec_hist_8 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(8));
  c_rsfec_hist_9 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(9));
  c_rsfec_hist_10 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(10));
  c_rsfec_hist_11 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(11));
  c_rsfec_hist_12 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(12));
  c_rsfec_hist_13 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(13));
  c_rsfec_hist_14 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(14));
  c_rsfec_hist_15 :
  cover property (@(posedge clk)
      presetn && status_valid && !status_uncorrectable && status_errors == ERRORS_W'(15));
  c_rsfec_hist_16 :
  cover property (@(posedge clk) presetn && status_valid && status_uncorrectable);

endmodule

bind tme_rsfec tme_rsfec_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .presetn             (presetn),
    .in_valid            (in_valid),
    .out_valid           (out_valid),
    .psel                (psel),
    .lock_state          (lock_state.state),
    .boundary            (u_align.boundary_q),
    .drop                (u_align.drop),
    .key_valid           (key.valid),
    .key_solver          (key.solver),
    .result_valid        (result.valid),
    .result_list         (result.list_select),
    .list_valid          (result.list_valid),
    .list_position       (result.list_position),
    .status_valid        (status.valid),
    .status_uncorrectable(status.uncorrectable),
    .status_errors       (status.errors),
    .snapshot            (cfg.snapshot),
    .restart             (cfg.restart)
);
