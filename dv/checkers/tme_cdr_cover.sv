// TOP-LEVEL PORTS
module tme_cdr_cover (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic obs_early_valid,
    input logic psel,
    input logic penable,
    input logic los
);

  // Resets alone in mid-traffic
  c_cdr_rst_n_alone_in_traffic : cover property (@(posedge clk)
      !rst_n && presetn && $past(rst_n && obs_early_valid));
  c_cdr_presetn_alone_in_traffic : cover property (@(posedge clk)
      !presetn && rst_n && $past(presetn && obs_early_valid));

  // Access cycle right after each reset
  c_cdr_access_after_rst_n : cover property (@(posedge clk)
      rst_n && presetn && psel && penable && $past(!rst_n && presetn));
  c_cdr_access_after_presetn : cover property (@(posedge clk)
      presetn && rst_n && psel && penable && $past(!presetn && rst_n));

  // Loss of signal
  c_cdr_los_set : cover property (@(posedge clk) rst_n && $past(rst_n) && los && !$past(los));

endmodule

// DETECTOR SOURCES
module tme_cdr_source_cover (
    input logic clk,
    input logic rst_n,
    input logic obs_early_valid,
    input logic obs_valid,
    input logic obs_pam4,
    input logic pam4,
    input logic early_change,
    input logic src_decided,
    input logic acq
);

  // Words that the loop uses, by source and modulation
  c_cdr_pam4_early : cover property (@(posedge clk)
      rst_n && obs_early_valid && pam4 && !(src_decided && !acq));
  c_cdr_nrz_early : cover property (@(posedge clk)
      rst_n && obs_early_valid && !pam4 && !(src_decided && !acq));
  c_cdr_pam4_decided : cover property (@(posedge clk)
      rst_n && obs_valid && obs_pam4 && src_decided && !acq);
  c_cdr_nrz_decided : cover property (@(posedge clk)
      rst_n && obs_valid && !obs_pam4 && src_decided && !acq);

  // Modulation change reaching the early port in lock
  c_cdr_modulation_change_in_lock : cover property (@(posedge clk)
      rst_n && obs_early_valid && early_change && !acq);

  // Source switch in lock
  c_cdr_source_switch : cover property (@(posedge clk)
      rst_n && $past(rst_n) && !acq && $past(!acq) && src_decided != $past(src_decided));

endmodule

// LOOP STATE
module tme_cdr_state_cover (
    input logic clk,
    input logic rst_n,
    input logic acq,
    input logic freeze,
    input logic override,
    input logic enable,
    input logic escape,
    input logic lock_event,
    input logic lost_event
);

  c_cdr_lock : cover property (@(posedge clk) lock_event);
  c_cdr_lock_lost : cover property (@(posedge clk) lost_event);
  c_cdr_escape : cover property (@(posedge clk) escape);

  // Holds set in lock
  c_cdr_freeze_in_lock : cover property (@(posedge clk)
      rst_n && !acq && freeze && !$past(freeze));
  c_cdr_override_in_lock : cover property (@(posedge clk)
      rst_n && !acq && override && !$past(override));
  c_cdr_disable_in_lock : cover property (@(posedge clk)
      rst_n && !acq && !enable && $past(enable));

endmodule

// REGISTERS
module tme_cdr_csr_cover (
    input logic        clk,
    input logic        presetn,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        pslverr,
    input logic [ 2:0] max_step,
    input logic        f_limit_event
);

  logic refused_write;
  logic aligned;
  logic read_only;
  logic checked;

  assign refused_write = presetn && psel && penable && pwrite && pready && pslverr;
  assign aligned = paddr[1:0] == 2'b00;
  assign read_only = paddr == 12'h000 || paddr == 12'h004 || (paddr >= 12'h028 && paddr <= 12'h038);
  assign checked = paddr == 12'h00C || paddr == 12'h010 || paddr == 12'h020 || paddr == 12'h024;

  // F at its limit at each slew limit
  c_cdr_f_limit_step1 : cover property (@(posedge clk) f_limit_event && max_step == 3'd1);
  c_cdr_f_limit_step2 : cover property (@(posedge clk) f_limit_event && max_step == 3'd2);
  c_cdr_f_limit_step3 : cover property (@(posedge clk) f_limit_event && max_step == 3'd3);
  c_cdr_f_limit_step4 : cover property (@(posedge clk) f_limit_event && max_step == 3'd4);

  // Refused writes of each kind
  c_cdr_refused_unaligned : cover property (@(posedge clk) refused_write && !aligned);
  c_cdr_refused_unmapped : cover property (@(posedge clk)
      refused_write && aligned && paddr > 12'h044);
  c_cdr_refused_read_only : cover property (@(posedge clk)
      refused_write && aligned && read_only);
  c_cdr_refused_illegal : cover property (@(posedge clk) refused_write && aligned && checked);

endmodule

bind tme_cdr tme_cdr_cover u_port_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .presetn        (presetn),
    .obs_early_valid(obs_early_valid),
    .psel           (psel),
    .penable        (penable),
    .los            (los)
);

bind tme_cdr_ted tme_cdr_source_cover u_source_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .obs_early_valid(obs_early_valid),
    .obs_valid      (obs_valid),
    .obs_pam4       (obs_pam4),
    .pam4           (pam4_q),
    .early_change   (early_change),
    .src_decided    (cfg.src_decided),
    .acq            (state.acq)
);

bind tme_cdr_lock tme_cdr_state_cover u_state_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .acq       (state.acq),
    .freeze    (cfg.freeze),
    .override  (cfg.override),
    .enable    (cfg.enable),
    .escape    (state.escape),
    .lock_event(lock_event),
    .lost_event(lost_event)
);

bind tme_cdr_csr tme_cdr_csr_cover u_csr_cover (
    .clk          (clk),
    .presetn      (presetn),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .pslverr      (pslverr),
    .max_step     (cfg.max_step),
    .f_limit_event(f_limit_event)
);
