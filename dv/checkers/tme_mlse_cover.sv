// Cover points of the MLSE table banks and of the word reorder.

// TABLE BANKS
module tme_mlse_bank_cover #(
    parameter int EPOCH_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               table_valid,
    input logic [EPOCH_W-1:0] table_epoch,
    input logic [EPOCH_W-1:0] epoch_now,
    input logic               publish,
    input logic               reload
);

  c_table_publish_taken : cover property (@(posedge clk) rst_n && publish);
  c_table_publish_no_bank : cover property (@(posedge clk)
      rst_n && table_valid && table_epoch == epoch_now && !reload && !publish);
  c_reload_takes_bank : cover property (@(posedge clk) rst_n && reload);

endmodule

// WORD REORDER
module tme_mlse_output_cover #(
    parameter int WIN    = 82,
    parameter int ADDR_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic [ADDR_W-1:0] write_pointer,
    input logic [ADDR_W-1:0] read_pointer
);

  // Idle input cycles in a row, saturating at 255
  logic [7:0] idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n || in_valid) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // After a gap longer than the read delay every word that could leave has
  // left, so a word still in the FIFO has waited for the gap to end.
  c_output_waits_for_gap : cover property (@(posedge clk)
      rst_n && in_valid && write_pointer != read_pointer && 32'(idle_q) > WIN + 3);

endmodule

bind tme_mlse_bank tme_mlse_bank_cover #(
    .EPOCH_W(tme_pkg::EPOCH_W)
) u_bank_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_valid(table_valid),
    .table_epoch(table_epoch),
    .epoch_now  (epoch_now),
    .publish    (publish),
    .reload     (reload)
);

bind tme_mlse_output tme_mlse_output_cover #(
    .WIN   (WIN),
    .ADDR_W(FIFO_ADDR_W)
) u_output_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer)
);
