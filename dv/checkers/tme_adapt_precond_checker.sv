// Assertions on the window sequence and the solver of the LMS preconditioner.
module tme_adapt_precond_checker (
    input logic clk,
    input logic rst_n,
    input logic valid_3,
    input logic last_3,
    input logic solve_start,
    input logic solve_done,
    input logic cancel,  // a restart word drops the solve in progress
    input logic divide_start,
    input logic divide_done
);

  localparam int DIVIDE_CYCLES = 18;  // load and sixteen quotient steps

  logic busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (solve_start) begin
      busy <= 1'b1;
    end else if (solve_done || cancel) begin
      busy <= 1'b0;
    end
  end

  // A window's result must be complete before the next window ends and takes it.
  solve_done_by_next_window :
  assert property (@(posedge clk) disable iff (!rst_n) valid_3 && last_3 |-> !busy);

  solve_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start |-> !busy);

  // A restart word may cancel the division in any cycle, its first included.
  divide_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    divide_start && !cancel |-> ##[1:DIVIDE_CYCLES] (divide_done || cancel));

endmodule

bind tme_adapt_precond tme_adapt_precond_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_3     (valid_3),
    .last_3      (last_3),
    .solve_start (solve_start),
    .solve_done  (solve_done),
    .cancel      (valid_7 && restart_7),
    .divide_start(u_solve.divide_start),
    .divide_done (u_solve.divide_done)
);
