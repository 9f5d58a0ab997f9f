// Directed bench of the slicer's training state at reset and at a training restart.
module tb_tme_slicer_train;
  localparam int P = 4;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              word_valid;
  logic              restart;
  logic              dd_now;
  logic              new_train_en;
  logic              new_hold;
  logic              train_word;
  logic              hold_word;
  logic [P-1:0][1:0] reference_symbols;
  logic [      1:0] reference_previous;
  logic              locked_after;
  logic              reference_valid;
  int                checks;
  int                failures;

  tme_train_if train ();

  tme_slicer_train #(
      .P(P)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .word_valid        (word_valid),
      .restart           (restart),
      .pam4              (1'b1),
      .decided           ('0),
      .dd_now            (dd_now),
      .new_train_en      (new_train_en),
      .new_hold          (new_hold),
      .new_lock_run      (8'd64),
      .new_train_words   (16'd0),
      .new_poly          (31'h48000000),
      .new_relock_win    (16'd16),
      .new_relock_limit  (16'd400),
      .train_word        (train_word),
      .hold_word         (hold_word),
      .reference_symbols (reference_symbols),
      .reference_previous(reference_previous),
      .count_load        (2'b00),
      .count_value       ('0),
      .locked_after      (locked_after),
      .lock_allowed      (1'b1),
      .reference_valid   (reference_valid),
      .search_point      ('0),
      .search_last       ('0),
      .search_tried      ('0),
      .search_word       (1'b0),
      .train             (train)
  );

  always #1 clk = ~clk;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endtask

  task automatic idle_words(input int count);
    repeat (count) begin
      word_valid <= 1'b1;
      restart    <= 1'b0;
      dd_now     <= 1'b0;
      @(posedge clk);
    end
  endtask

  // RESET
  // A restart word in the first cycle after rst_n starts a held training stream,
  // because no DD_NOW is pending after reset.
  task automatic restart_after_reset();
    rst_n <= 1'b0;
    word_valid <= 1'b0;
    restart <= 1'b0;
    dd_now <= 1'b0;
    new_train_en <= 1'b1;
    new_hold <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    word_valid <= 1'b1;
    restart <= 1'b1;
    #0.5 check(hold_word, "the restart word after rst_n is not held");
    @(posedge clk);
    idle_words(1);
    for (int k = 0; k < 4; k++) begin
      #0.5 check(train.training, $sformatf("training not set %0d cycles after the restart", k + 2));
      #0.5 check(hold_word, "a word after the restart is not held");
      idle_words(1);
    end
  endtask

  // DD_NOW AT A RESTART
  // A DD_NOW whose pulse comes one cycle before a restart word ends the new stream.
  task automatic dd_now_at_restart();
    idle_words(2);
    dd_now <= 1'b1;
    word_valid <= 1'b1;
    restart <= 1'b0;
    @(posedge clk);
    dd_now <= 1'b0;
    restart <= 1'b1;
    #0.5 check(!hold_word, "the restart word that meets DD_NOW is held");
    @(posedge clk);
    idle_words(1);
    for (int k = 0; k < 4; k++) begin
      #0.5 check(!train.training, $sformatf("training set %0d cycles after DD_NOW met the restart", k + 2));
      idle_words(1);
    end
  endtask

  initial begin
    restart_after_reset();
    dd_now_at_restart();
    restart_after_reset();
    $display("tb_tme_slicer_train: %0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("tb_tme_slicer_train: PASS");
    $finish;
  end
endmodule
