// Cover points of the test plan on the top-level ports and inside the units.

// TOP-LEVEL PORTS
module tme_edc_cover (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic adc_valid,
    input logic psel,
    input logic los
);

  // Resets alone in mid-traffic
  c_rst_n_alone_in_traffic : cover property (@(posedge clk)
      !rst_n && presetn && $past(rst_n && adc_valid));
  c_presetn_alone_in_traffic : cover property (@(posedge clk)
      !presetn && rst_n && $past(presetn && adc_valid));

  // First cycle after each reset
  c_word_after_rst_n : cover property (@(posedge clk)
      rst_n && adc_valid && $past(!rst_n && presetn));
  c_access_after_rst_n : cover property (@(posedge clk)
      rst_n && presetn && psel && $past(!rst_n && presetn));
  c_access_after_presetn : cover property (@(posedge clk)
      presetn && rst_n && psel && $past(!presetn && rst_n));

  // Loss of signal
  c_los_set : cover property (@(posedge clk) rst_n && $past(rst_n) && los && !$past(los));
  c_los_cleared : cover property (@(posedge clk) rst_n && $past(rst_n) && !los && $past(los));

endmodule

// COMMIT
module tme_commit_cover (
    input logic          clk,
    input logic          rst_n,
    input logic          adc_valid,
    input logic          take,
    input logic          pending,
    input logic          in_flight,
    input logic          expect_end,
    input tme_pkg::cfg_t shadow,
    input tme_pkg::cfg_t active
);

  // Idle cycles with a commit pending, saturating at 255
  logic [7:0] idle_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending || adc_valid) begin
      idle_pending_q <= '0;
    end else if (idle_pending_q != '1) begin
      idle_pending_q <= idle_pending_q + 1'b1;
    end
  end

  c_commit_in_flight : cover property (@(posedge clk)
      rst_n && pending && in_flight && adc_valid);
  c_commit_no_traffic : cover property (@(posedge clk) take && idle_pending_q >= 8'd32);
  c_nrz_block_across_gap : cover property (@(posedge clk) rst_n && expect_end && !adc_valid);
  c_modulation_change : cover property (@(posedge clk) take && shadow.pam4 != active.pam4);
  c_cursor_change : cover property (@(posedge clk) take && shadow.cursor != active.cursor);
  c_tap_count_change : cover property (@(posedge clk) take && shadow.nact != active.nact);

endmodule

// THRESHOLD CONTROL
module tme_atc_cover (
    input logic clk,
    input logic rst_n,
    input logic closing,
    input logic restart,
    input logic skip,
    input logic held
);

  c_atc_window_close : cover property (@(posedge clk) rst_n && closing);
  c_atc_search_dropped : cover property (@(posedge clk) rst_n && restart && skip);
  c_histogram_held : cover property (@(posedge clk) rst_n && held && !$past(held));

endmodule

// TRAINING
module tme_train_cover (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic lock,
    input logic loss
);

  // A loss since the last restart, so the next lock is a relock
  logic lost_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      lost_q <= 1'b0;
    end else if (loss) begin
      lost_q <= 1'b1;
    end
  end

  c_prbs_lock : cover property (@(posedge clk) rst_n && lock && !lost_q);
  c_prbs_loss : cover property (@(posedge clk) rst_n && loss);
  c_prbs_relock : cover property (@(posedge clk) rst_n && lock && lost_q);

endmodule

// START-POINT SEARCH
module tme_start_cover (
    input logic clk,
    input logic rst_n,
    input logic load
);

  c_start_point_load : cover property (@(posedge clk) rst_n && load);

endmodule

// MONITORS
module tme_mon_cover (
    input logic clk,
    input logic counter_event
);

  c_counter_saturation : cover property (@(posedge clk) counter_event);

endmodule

module tme_snr_cover (
    input logic clk,
    input logic rst_n,
    input logic done
);

  c_snr_window : cover property (@(posedge clk) rst_n && done);

endmodule

bind tme_edc tme_edc_cover u_edc_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .presetn  (presetn),
    .adc_valid(adc_valid),
    .psel     (psel),
    .los      (los)
);

bind tme_csr_commit tme_commit_cover u_commit_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .adc_valid (adc_valid),
    .take      (take),
    .pending   (pending_q),
    .in_flight (in_flight),
    .expect_end(expect_end_q),
    .shadow    (shadow),
    .active    (active_q)
);

bind tme_slicer_atc tme_atc_cover u_atc_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .closing(closing),
    .restart(restart),
    .skip   (skip_q),
    .held   (held_q)
);

bind tme_slicer_train tme_train_cover u_train_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .restart(restart),
    .lock   (lock),
    .loss   (loss)
);

bind tme_slicer_start tme_start_cover u_start_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .load (load)
);

bind tme_mon_csr tme_mon_cover u_mon_cover (
    .clk          (clk),
    .counter_event(counter_event)
);

bind tme_mon_snr tme_snr_cover u_snr_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done)
);
