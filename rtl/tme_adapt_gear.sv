// Step schedule that starts adaptation at a larger step and halves it down to STEP.
module tme_adapt_gear (
    input logic clk,
    input logic rst_n,

    input logic        valid_19,
    input logic        arm_19,     // commit changed GEAR or restarted training, or a load
    input logic        freeze_19,
    input logic        enable_19,
    input logic [ 4:0] start_19,
    input logic [15:0] words_19,

    input logic [4:0] step_level_20,
    input logic [4:0] step_ffe_23,
    input logic [4:0] step_tap_23,

    output logic [4:0] step_level_21,
    output logic [4:0] step_ffe_24,
    output logic [4:0] step_tap_24,

    output logic [tme_pkg::GEAR_STATUS_W-1:0] status  // after the word published this cycle
);

  localparam int STEP_MIN = 4;
  localparam int PUBLISH_DELAY = tme_pkg::AT_PUBLISH - 20;

  // SCHEDULE STATE
  logic        armed_q;
  logic [ 4:0] offset_q;
  logic [15:0] count_q;

  logic        armed_arm;
  logic [ 4:0] offset_arm;
  logic [15:0] count_arm;
  logic        armed_start;
  logic [ 4:0] offset_start;
  logic [15:0] count_start;
  logic        armed_next;
  logic [ 4:0] offset_next;
  logic [15:0] count_next;
  logic        last_word;

  always_comb begin
    armed_arm = arm_19 ? enable_19 : armed_q;
    offset_arm = arm_19 ? 5'd0 : offset_q;
    count_arm = arm_19 ? 16'd0 : count_q;

    armed_start = armed_arm;
    offset_start = offset_arm;
    count_start = count_arm;
    if (!freeze_19 && armed_arm) begin
      armed_start  = 1'b0;
      offset_start = start_19;
      count_start  = 16'd0;
    end

    last_word   = (count_start + 16'd1) == words_19;
    armed_next  = armed_start;
    offset_next = offset_start;
    count_next  = count_start;
    if (!freeze_19 && (offset_start != 5'd0)) begin
      offset_next = last_word ? offset_start - 5'd1 : offset_start;
      count_next  = last_word ? 16'd0 : count_start + 16'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      offset_q <= '0;
      count_q  <= '0;
    end else if (valid_19) begin
      armed_q  <= armed_next;
      offset_q <= offset_next;
      count_q  <= count_next;
    end
  end

  // OFFSET OF EACH WORD
  logic [4:0] offset_20;
  logic [4:0] offset_21;
  logic [4:0] offset_22;
  logic [4:0] offset_23;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_20 <= '0;
      offset_21 <= '0;
      offset_22 <= '0;
      offset_23 <= '0;
    end else begin
      offset_20 <= offset_start;
      offset_21 <= offset_20;
      offset_22 <= offset_21;
      offset_23 <= offset_22;
    end
  end

  // STEPS IN USE
  // The step exponent never goes below the least legal step.
  function automatic logic [4:0] geared(input logic [4:0] step, input logic [4:0] offset);
    logic [5:0] lowered;
    lowered = {1'b0, step} - {1'b0, offset};
    return (lowered[5] || (lowered < 6'(STEP_MIN))) ? 5'(STEP_MIN) : lowered[4:0];
  endfunction

  always_ff @(posedge clk) begin
    step_level_21 <= geared(step_level_20, offset_20);
    step_ffe_24   <= geared(step_ffe_23, offset_23);
    step_tap_24   <= geared(step_tap_23, offset_23);
  end

  // READBACK
  // The state register shows each word from t_n + 20, and the delay line moves
  // that to the word's publish.
  logic [PUBLISH_DELAY-1:0][tme_pkg::GEAR_STATUS_W-1:0] status_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_delay <= '0;
    end else begin
      status_delay[0] <= {count_q, armed_q, offset_q};
      for (int stage = 1; stage < PUBLISH_DELAY; stage++) begin
        status_delay[stage] <= status_delay[stage-1];
      end
    end
  end

  assign status = status_delay[PUBLISH_DELAY-1];

endmodule
