// Pseudo-error and decided-bit counters of the slicer.
module tme_slicer_pseudo #(
    parameter int             P            = 8,
    parameter int             X_W          = 13,
    parameter int             Y_W          = 12,
    parameter logic [Y_W-2:0] RESET_MARGIN = '0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      word_valid,
    input logic                      restart,     // flagged word
    input logic [  Y_W-2:0]          new_margin,  // active copy at the flagged word
    input logic                      pam4,
    input logic [P*X_W-1:0]          slicer_in,
    input logic [      2:0][Y_W-1:0] threshold,   // as the word is binned

    input  logic [ 1:0] count_load,   // PE_ERRORS, PE_BITS
    input  logic [31:0] count_value,
    output logic [31:0] pe_errors,
    output logic [31:0] pe_bits
);

  localparam int C_W = X_W + 1;
  localparam int COUNT_W = $clog2(P + 1);
  localparam int BITS_W = $clog2(2 * P + 1);

  // MARGIN OF THE EPOCH
  logic        [Y_W-2:0] margin_q;
  logic signed [C_W-1:0] margin;

  assign margin = C_W'(restart ? new_margin : margin_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_q <= RESET_MARGIN;
    end else if (restart) begin
      margin_q <= new_margin;
    end
  end

  // BOUNDS
  // Unpacked, so that each bound stays signed when it is selected.
  logic signed [C_W-1:0] lower  [3];
  logic signed [C_W-1:0] upper  [3];
  logic        [    2:0] active;

  for (genvar i = 0; i < 3; i++) begin : g_bound
    assign lower[i] = C_W'($signed(threshold[i])) - margin;
    assign upper[i] = C_W'($signed(threshold[i])) + margin;
  end

  assign active = pam4 ? 3'b111 : 3'b010;

  // SYMBOL FLAGS
  logic [P-1:0] near;

  for (genvar k = 0; k < P; k++) begin : g_symbol
    logic signed [C_W-1:0] sample;
    logic        [    2:0] hit;

    assign sample = C_W'($signed(slicer_in[k*X_W+:X_W]));

    for (genvar i = 0; i < 3; i++) begin : g_threshold
      assign hit[i] = active[i] && (sample >= lower[i]) && (sample < upper[i]);
    end

    assign near[k] = |hit;
  end

  logic         flag_valid_q;
  logic         flag_pam4_q;
  logic [P-1:0] near_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_valid_q <= 1'b0;
    end else begin
      flag_valid_q <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    flag_pam4_q <= pam4;
    near_q      <= near;
  end

  // WORD COUNT
  logic [COUNT_W-1:0] near_count;
  logic               count_valid_q;
  logic [COUNT_W-1:0] near_count_q;
  logic [ BITS_W-1:0] word_bits_q;

  tme_slicer_sum_tree #(
      .N   (P),
      .IN_W(1)
  ) u_count (
      .operand(near_q),
      .sum    (near_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= flag_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    near_count_q <= near_count;
    word_bits_q  <= flag_pam4_q ? BITS_W'(2 * P) : BITS_W'(P);
  end

  // COUNTERS
  logic [31:0] errors_q;
  logic [31:0] bits_q;
  logic [32:0] errors_sum;
  logic [32:0] bits_sum;

  assign errors_sum = 33'(errors_q) + 33'(near_count_q);
  assign bits_sum   = 33'(bits_q) + 33'(word_bits_q);

  // A load replaces the increment due in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errors_q <= '0;
      bits_q   <= '0;
    end else begin
      if (count_load[0]) begin
        errors_q <= count_value;
      end else if (count_valid_q) begin
        errors_q <= errors_sum[32] ? '1 : errors_sum[31:0];
      end
      if (count_load[1]) begin
        bits_q <= count_value;
      end else if (count_valid_q) begin
        bits_q <= bits_sum[32] ? '1 : bits_sum[31:0];
      end
    end
  end

  assign pe_errors = errors_q;
  assign pe_bits   = bits_q;

endmodule
