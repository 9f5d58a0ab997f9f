// Assertions of the DFE, with a serial DFE that follows the words and their carry.
module tme_dfe_checker #(
    parameter int P     = 100,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                       in_valid,
    input tme_pkg::tag_t                              in_tag,
    input logic          [P*(ADC_W+4)-1:0]            in_data,
    input logic                                       mod_change,
    input logic          [            3:0][ADC_W+4:0] word_feedback,
    input logic          [            2:0][ADC_W+3:0] word_threshold,
    input logic                                       word_pam4,
    input logic          [            3:0][ADC_W+4:0] feedback_active,
    input logic          [            2:0][ADC_W+3:0] threshold_active,
    input logic                                       resolve_valid,
    input logic          [            1:0]            carry,

    input logic                            out_valid,
    input tme_pkg::tag_t                   out_tag,
    input logic          [        2*P-1:0] out_decision,
    input logic          [            1:0] out_previous,
    input logic          [P*(ADC_W+5)-1:0] out_slicer_in
);

  localparam int Y_W = ADC_W + 4;
  localparam int X_W = Y_W + 1;
  localparam int LATENCY = tme_pkg::AT_SLICER_IN - tme_pkg::AT_DFE_IN;

  typedef struct packed {
    logic                valid;
    tme_pkg::tag_t       tag;
    logic [P*Y_W-1:0]    data;
    logic [3:0][Y_W:0]   feedback;
    logic [2:0][Y_W-1:0] threshold;
    logic                pam4;
    logic                clear;
  } word_t;

  // WORDS IN FLIGHT
  word_t [LATENCY-1:0] flight;
  word_t               arriving;
  word_t               leaving;

  always_comb begin
    arriving.valid = in_valid;
    arriving.tag = in_tag;
    arriving.data = in_data;
    arriving.feedback = word_feedback;
    arriving.threshold = word_threshold;
    arriving.pam4 = word_pam4;
    arriving.clear = in_valid && in_tag.flag && mod_change;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight <= {flight[LATENCY-2:0], arriving};
    end
  end

  assign leaving = flight[LATENCY-1];

  // SERIAL DFE
  logic [  1:0]          serial_carry;
  logic [  1:0]          serial_previous;
  logic [P-1:0][    1:0] serial_decision;
  logic [P-1:0][X_W-1:0] serial_slicer_in;

  always_comb begin
    logic [1:0] previous;
    logic signed [X_W-1:0] x;
    serial_previous = leaving.clear ? 2'd0 : serial_carry;
    previous = serial_previous;
    for (int k = 0; k < P; k++) begin
      x = X_W'(signed'(leaving.data[k*Y_W+:Y_W])) - signed'(leaving.feedback[previous]);
      if (leaving.pam4) begin
        previous = 2'd0;
        for (int i = 0; i < 3; i++) begin
          if (x >= X_W'(signed'(leaving.threshold[i]))) previous = previous + 2'd1;
        end
      end else begin
        previous = (x >= X_W'(signed'(leaving.threshold[1]))) ? 2'd3 : 2'd0;
      end
      serial_decision[k]  = previous;
      serial_slicer_in[k] = x;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_carry <= '0;
    end else if (leaving.valid) begin
      serial_carry <= serial_decision[P-1];
    end
  end

  // PARALLEL EQUALS SERIAL
  a_serial_decision :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_decision == serial_decision)
  else $error("DFE decisions differ from the serial DFE");

  a_serial_slicer_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_slicer_in == serial_slicer_in)
  else $error("DFE slicer inputs differ from the serial DFE");

  a_serial_previous :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_previous == serial_previous)
  else $error("DFE carry-in differs from the serial DFE");

  // PIPELINE
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == leaving.valid)
  else $error("DFE output valid is not the input valid six cycles earlier");

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == leaving.tag)
  else $error("DFE tag changed in flight");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_tag, out_decision, out_previous, out_slicer_in}
  ))
  else $error("DFE output has unknown bits on a valid word");

  // CARRY AND BLOCK SETTINGS
  a_carry_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !resolve_valid |=> $stable(carry))
  else $error("DFE carry moved without a word");

  a_block_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_tag.block_start && !in_tag.flag
                   |-> word_feedback == feedback_active && word_threshold == threshold_active)
  else $error("DFE settings changed inside a block");

  a_idle_settings :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(
      feedback_active
  ) && $stable(
      threshold_active
  ))
  else $error("DFE settings changed without a word");

endmodule

bind tme_dfe tme_dfe_checker #(
    .P    (P),
    .ADC_W(ADC_W)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in.valid),
    .in_tag          (in.tag),
    .in_data         (in.data),
    .mod_change      (cfg.active.mod_change),
    .word_feedback   (word_feedback),
    .word_threshold  (word_threshold),
    .word_pam4       (word_pam4),
    .feedback_active (feedback_active),
    .threshold_active(threshold_active),
    .resolve_valid   (resolve_valid),
    .carry           (carry),
    .out_valid       (out.valid),
    .out_tag         (out.tag),
    .out_decision    (out.decision),
    .out_previous    (out.previous),
    .out_slicer_in   (out.slicer_in)
);
