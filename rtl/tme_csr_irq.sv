// Sticky interrupt status, enables and the interrupt line.
module tme_csr_irq
  import tme_csr_pkg::*;
(
    input logic clk,
    input logic presetn,

    input logic commit_taken,
    input logic los,
    input logic window_done,
    input logic lock_event,
    input logic loss_event,
    input logic snr_done,
    input logic counter_event, // an increment saturated a counter the cycle before

    input logic [IRQ_W-1:0] clear,         // write-one-to-clear mask
    input logic             enable_write,
    input logic [IRQ_W-1:0] enable_data,

    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  logic             los_q;
  logic             los_armed_q;  // presetn was high in the previous cycle
  logic [IRQ_W-1:0] events;
  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] enable_q;
  logic             irq_q;

  // LOS EDGES
  // los_q is not reset, so that the edge a datapath reset causes is still
  // reported. Its value from a cycle with presetn low can be the power-up one
  // after a reset of a single cycle, so no edge is taken in the first cycle
  // after presetn ends.
  always_ff @(posedge clk) begin
    los_q <= los;
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      los_armed_q <= 1'b0;
    end else begin
      los_armed_q <= 1'b1;
    end
  end

  always_comb begin
    events = '0;
    events[IRQ_COMMIT_BIT] = commit_taken;
    events[IRQ_LOS_SET_BIT] = los_armed_q & los & ~los_q;
    events[IRQ_LOS_CLEAR_BIT] = los_armed_q & ~los & los_q;
    events[IRQ_WINDOW_BIT] = window_done;
    events[IRQ_LOCK_BIT] = lock_event;
    events[IRQ_LOCK_LOST_BIT] = loss_event;
    events[IRQ_SNR_BIT] = snr_done;
    events[IRQ_CNT_SAT_BIT] = counter_event;
  end

  // STATUS AND ENABLE
  always_ff @(posedge clk) begin
    if (!presetn) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~clear) | events;
      if (enable_write) begin
        enable_q <= enable_data;
      end
      irq_q <= |(status_q & enable_q);
    end
  end

  assign status = status_q;
  assign enable = enable_q;
  assign irq = irq_q;

endmodule
