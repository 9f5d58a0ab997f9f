// Preconditioner coefficients from the correlation sums of one window.
module tme_adapt_precond_solve #(
    parameter  int ADC_W = 8,
    localparam int SUM_W = 2 * ADC_W + 11,
    localparam int H_W   = tme_pkg::PRECOND_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  cancel,       // drops a solve in progress
    input  logic [2:0][SUM_W-1:0] sums,
    output logic                  done,
    output logic [2:0][  H_W-1:0] coefficients
);

  localparam int R_W = 18;
  localparam int SHIFT_W = $clog2(SUM_W);
  localparam int SQUARE_W = 2 * R_W + 1;
  localparam int A_W = 16;
  localparam int PRODUCT_W = A_W + R_W;
  localparam int G_W = 34;
  localparam int E_W = 24;
  localparam int NUM_W = 50;
  localparam int DEN_W = 33;
  localparam int X_TOP = 2 * ADC_W - 11;  // X = X_TOP - s

  localparam logic signed [R_W-1:0] R_MAX = {1'b0, {(R_W - 1) {1'b1}}};
  localparam logic signed [R_W-1:0] R_MIN = {1'b1, {(R_W - 1) {1'b0}}};
  localparam logic signed [H_W-1:0] H_MAX = {1'b0, {(H_W - 1) {1'b1}}};
  localparam logic signed [H_W-1:0] H_MIN = {1'b1, {(H_W - 1) {1'b0}}};
  localparam logic [2:0][H_W-1:0] UNITY = {H_W'(0), H_W'(0), H_W'(tme_pkg::PRECOND_ONE)};

  typedef enum logic [3:0] {
    IDLE,
    NORM,
    SHIFT,
    SQUARE,
    COMBINE,
    CHECK,
    DIVIDE_A1,
    DIVIDE_A2,
    PREDICT,
    GAIN,
    ERROR,
    SCALE,
    DIVIDE_H,
    FINISH
  } state_e;

  state_e                      state;
  logic signed [    SUM_W-1:0] sum_q              [3];
  logic        [  SHIFT_W-1:0] shift;
  logic signed [      R_W-1:0] r                  [3];
  logic signed [ SQUARE_W-1:0] square_00;
  logic signed [ SQUARE_W-1:0] square_11;
  logic signed [ SQUARE_W-1:0] square_02;
  logic signed [        R_W:0] difference_02;
  logic signed [ SQUARE_W+1:0] determinant;
  logic signed [ SQUARE_W+1:0] numerator_1;
  logic signed [ SQUARE_W+1:0] numerator_2;
  logic signed [      A_W-1:0] a1;
  logic signed [      A_W-1:0] a2;
  logic signed [PRODUCT_W-1:0] predict_1;
  logic signed [PRODUCT_W-1:0] predict_2;
  logic        [    2*A_W-1:0] a1_square;
  logic        [    2*A_W-1:0] a2_square;
  logic signed [      A_W+1:0] a2_plus_one;
  logic signed [  PRODUCT_W:0] predict_sum;
  logic signed [      G_W-1:0] gain               [3];
  logic signed [      G_W+1:0] gain_3             [3];
  logic signed [      E_W-1:0] error_raw;
  logic signed [      E_W-1:0] error_floor;
  logic signed [    NUM_W-1:0] joint              [3];
  logic                        joint_scale;
  logic signed [    NUM_W-1:0] scaled             [3];
  logic        [    DEN_W-1:0] error_scaled;
  logic        [          1:0] coefficient_index;
  logic                        fallback;

  logic                        divide_start;
  logic signed [    NUM_W-1:0] divide_numerator;
  logic        [    DEN_W-1:0] divide_denominator;
  logic                        divide_done;
  logic signed [      A_W-1:0] divide_quotient;

  // LEADING ONE
  function automatic logic [SHIFT_W-1:0] norm_shift(input logic signed [SUM_W-1:0] value);
    logic [SHIFT_W-1:0] shift_value;
    shift_value = '0;
    for (int b = 15; b < SUM_W; b++) begin
      if (value[b]) begin
        shift_value = SHIFT_W'(b - 14);
      end
    end
    return shift_value;
  endfunction

  function automatic logic signed [R_W-1:0] clamp_r(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(R_MAX)) begin
      return R_MAX;
    end else if (value < SUM_W'(R_MIN)) begin
      return R_MIN;
    end
    return value[R_W-1:0];
  endfunction

  function automatic logic signed [H_W-1:0] clamp_h(input logic signed [A_W-1:0] value);
    if (value > A_W'(H_MAX)) begin
      return H_MAX;
    end else if (value < A_W'(H_MIN)) begin
      return H_MIN;
    end
    return value[H_W-1:0];
  endfunction

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= IDLE;
      done              <= 1'b0;
      coefficients      <= UNITY;
      coefficient_index <= '0;
      divide_start      <= 1'b0;
      joint_scale       <= 1'b0;
    end else if (cancel) begin
      state        <= IDLE;
      done         <= 1'b0;
      divide_start <= 1'b0;
    end else begin
      done         <= 1'b0;
      divide_start <= 1'b0;
      unique case (state)
        IDLE: begin
          if (start) begin
            state <= NORM;
          end
        end
        NORM:    state <= SHIFT;
        SHIFT:   state <= fallback ? FINISH : SQUARE;
        SQUARE:  state <= COMBINE;
        COMBINE: state <= CHECK;
        CHECK: begin
          if (determinant <= 0) begin
            state <= FINISH;
          end else begin
            state        <= DIVIDE_A1;
            divide_start <= 1'b1;
          end
        end
        DIVIDE_A1: begin
          if (divide_done) begin
            state        <= DIVIDE_A2;
            divide_start <= 1'b1;
          end
        end
        DIVIDE_A2: begin
          if (divide_done) begin
            state <= PREDICT;
          end
        end
        PREDICT: state <= GAIN;
        GAIN:    state <= ERROR;
        ERROR:   state <= SCALE;
        SCALE: begin
          state             <= DIVIDE_H;
          divide_start      <= 1'b1;
          coefficient_index <= '0;
          joint_scale       <= 1'b0;
        end
        DIVIDE_H: begin
          if (divide_done) begin
            // h0 past its range scales the other two by g_k / g_0 instead
            if (coefficient_index == 2'd0 && divide_quotient > A_W'(H_MAX)) begin
              coefficients[0] <= H_MAX;
              joint_scale     <= 1'b1;
            end else begin
              coefficients[coefficient_index] <= clamp_h(divide_quotient);
            end
            if (coefficient_index == 2'd2) begin
              state <= FINISH;
            end else begin
              coefficient_index <= coefficient_index + 1'b1;
              divide_start      <= 1'b1;
            end
          end
        end
        default: begin
          if (fallback || (determinant <= 0)) begin
            coefficients <= UNITY;
          end
          state <= IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  // NORMALIZE
  always_ff @(posedge clk) begin
    if (state == IDLE && start) begin
      for (int l = 0; l < 3; l++) begin
        sum_q[l] <= $signed(sums[l]);
      end
    end
    if (state == NORM) begin
      shift    <= norm_shift(sum_q[0]);
      fallback <= sum_q[0] <= 0;
    end
    if (state == SHIFT) begin
      for (int l = 0; l < 3; l++) begin
        r[l] <= clamp_r(sum_q[l] >>> shift);
      end
    end
  end

  // PREDICTOR
  always_ff @(posedge clk) begin
    unique case (state)
      SQUARE: begin
        square_00     <= SQUARE_W'(r[0]) * SQUARE_W'(r[0]);
        square_11     <= SQUARE_W'(r[1]) * SQUARE_W'(r[1]);
        square_02     <= SQUARE_W'(r[0]) * SQUARE_W'(r[2]);
        difference_02 <= (R_W + 1)'(r[0]) - (R_W + 1)'(r[2]);
      end
      COMBINE: begin
        determinant <= (SQUARE_W + 2)'(square_00) - (SQUARE_W + 2)'(square_11);
        numerator_1 <= (SQUARE_W + 2)'(r[1]) * (SQUARE_W + 2)'(difference_02);
        numerator_2 <= (SQUARE_W + 2)'(square_11) - (SQUARE_W + 2)'(square_02);
      end
      DIVIDE_A1: begin
        if (divide_done) begin
          a1 <= divide_quotient;
        end
      end
      DIVIDE_A2: begin
        if (divide_done) begin
          a2 <= divide_quotient;
        end
      end
      PREDICT: begin
        predict_1   <= PRODUCT_W'(a1) * PRODUCT_W'(r[1]);
        predict_2   <= PRODUCT_W'(a2) * PRODUCT_W'(r[2]);
        a1_square   <= $unsigned((2 * A_W)'(a1) * (2 * A_W)'(a1));
        a2_square   <= $unsigned((2 * A_W)'(a2) * (2 * A_W)'(a2));
        a2_plus_one <= (A_W + 2)'(a2) + (A_W + 2)'(1 << 12);
      end
      GAIN: begin
        predict_sum <= (PRODUCT_W + 1)'(predict_1) + (PRODUCT_W + 1)'(predict_2);
        gain[0]     <= G_W'(1 << 24) + G_W'(a1_square) + G_W'(a2_square);
        gain[1]     <= G_W'(a1) * G_W'(a2_plus_one);
        gain[2]     <= G_W'(a2) <<< 12;
      end
      ERROR: begin
        error_raw   <= E_W'(r[0]) + E_W'(predict_sum >>> 12);
        error_floor <= (r[0] >>> 10) > 1 ? E_W'(r[0] >>> 10) : E_W'(1);
        for (int k = 0; k < 3; k++) begin
          gain_3[k] <= (G_W + 2)'(gain[k]) + ((G_W + 2)'(gain[k]) <<< 1);
        end
      end
      SCALE: begin
        // X = X_TOP - s moves to the numerator when positive and to the error otherwise
        for (int k = 0; k < 3; k++) begin
          if (int'(shift) <= X_TOP) begin
            scaled[k] <= NUM_W'(gain_3[k]) <<< (X_TOP - int'(shift));
          end else begin
            scaled[k] <= NUM_W'(gain_3[k]);
          end
        end
        for (int k = 0; k < 3; k++) begin
          joint[k] <= (NUM_W'(gain[k]) <<< 13) - NUM_W'(gain[k]);
        end
        if (int'(shift) <= X_TOP) begin
          error_scaled <= (error_raw < error_floor) ? DEN_W'(error_floor) : DEN_W'(error_raw);
        end else begin
          error_scaled <= ((error_raw < error_floor) ? DEN_W'(error_floor) : DEN_W'(error_raw))
              << (int'(shift) - X_TOP);
        end
      end
      default: ;
    endcase
  end

  // DIVIDER
  // The divider takes its operands in the cycle after divide_start is set,
  // when the state already names the quotient being formed.
  always_comb begin
    unique case (state)
      DIVIDE_A1: begin
        divide_numerator   = -(NUM_W'(numerator_1) <<< 12);
        divide_denominator = DEN_W'(determinant);
      end
      DIVIDE_A2: begin
        divide_numerator   = NUM_W'(numerator_2) <<< 12;
        divide_denominator = DEN_W'(determinant);
      end
      default: begin
        unique case (coefficient_index)
          2'd0: divide_numerator = scaled[0];
          2'd1: divide_numerator = joint_scale ? joint[1] : scaled[1];
          default: divide_numerator = joint_scale ? joint[2] : scaled[2];
        endcase
        divide_denominator = joint_scale ? DEN_W'(gain[0]) : error_scaled;
      end
    endcase
  end

  tme_adapt_precond_divide #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (divide_start),
      .cancel     (cancel),
      .numerator  (divide_numerator),
      .denominator(divide_denominator),
      .done       (divide_done),
      .quotient   (divide_quotient)
  );

endmodule
