// Training state of the slicer behind the registered word port that feeds it.
module tme_slicer_train_env #(
    parameter int P = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 word_valid_in,
    input  logic                 flag_in,
    input  logic                 pam4,
    input  logic [    2*P-1:0]   decided,
    input  logic                 dd_now,
    input  logic                 new_train_en,
    input  logic                 new_hold,
    input  logic [        7:0]   new_lock_run,
    input  logic [       15:0]   new_train_words,
    input  logic [       30:0]   new_poly,
    input  logic [       15:0]   new_relock_win,
    input  logic [       15:0]   new_relock_limit,
    input  logic [        1:0]   count_load,
    input  logic [       31:0]   count_value,
    input  logic [        2:0]   search_point,
    input  logic [        2:0]   search_last,
    input  logic [        7:0]   search_tried,
    input  logic                 search_word,
    output logic                 train_word,
    output logic                 hold_word,
    output logic [P-1:0][1:0]    reference_symbols,
    output logic [        1:0]   reference_previous,
    output logic                 locked_after,
    output logic                 reference_valid,
    output logic                 locked,
    output logic                 training,
    output logic                 lock_event,
    output logic                 loss_event,
    output logic [       31:0]   prbs_errors,
    output logic [       31:0]   prbs_bits
);

  // WORD PORT
  // The decision unit's output register is reset with the slicer, so no word, and
  // no restart, reaches the slicer in the first cycle after rst_n.
  logic word_valid;
  logic restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      restart    <= 1'b0;
    end else begin
      word_valid <= word_valid_in;
      restart    <= word_valid_in && flag_in;
    end
  end

  tme_train_if train ();

  tme_slicer_train #(
      .P(P)
  ) u_train (
      .clk               (clk),
      .rst_n             (rst_n),
      .word_valid        (word_valid),
      .restart           (restart),
      .pam4              (pam4),
      .decided           (decided),
      .dd_now            (dd_now),
      .new_train_en      (new_train_en),
      .new_hold          (new_hold),
      .new_lock_run      (new_lock_run),
      .new_train_words   (new_train_words),
      .new_poly          (new_poly),
      .new_relock_win    (new_relock_win),
      .new_relock_limit  (new_relock_limit),
      .train_word        (train_word),
      .hold_word         (hold_word),
      .reference_symbols (reference_symbols),
      .reference_previous(reference_previous),
      .count_load        (count_load),
      .count_value       (count_value),
      .locked_after      (locked_after),
      .reference_valid   (reference_valid),
      .search_point      (search_point),
      .search_last       (search_last),
      .search_tried      (search_tried),
      .search_word       (search_word),
      .train             (train)
  );

  assign locked = train.locked;
  assign training = train.training;
  assign lock_event = train.lock_event;
  assign loss_event = train.loss_event;
  assign prbs_errors = train.prbs_errors;
  assign prbs_bits = train.prbs_bits;

endmodule
