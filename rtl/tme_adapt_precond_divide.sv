// Restoring divider of the preconditioner, quotient rounded toward zero and held to 16 bits.
module tme_adapt_precond_divide #(
    parameter  int NUM_W = 50,
    parameter  int DEN_W = 33,
    localparam int Q_W   = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    cancel,
    input  logic signed [NUM_W-1:0] numerator,
    input  logic        [DEN_W-1:0] denominator,  // positive
    output logic                    done,
    output logic signed [  Q_W-1:0] quotient
);

  localparam int REM_W = NUM_W + 1;
  localparam int BIT_W = $clog2(Q_W);
  localparam logic signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    IDLE,
    LOAD,
    RUN
  } state_e;

  state_e                  state;
  logic signed [NUM_W-1:0] numerator_q;
  logic        [DEN_W-1:0] denominator_q;
  logic                    negative;
  logic        [REM_W-1:0] remainder;
  logic        [REM_W-1:0] divisor;  // denominator at the current quotient bit
  logic        [BIT_W-1:0] bit_index;
  logic        [  Q_W-1:0] magnitude;
  logic                    saturated;
  logic        [REM_W-1:0] trial;
  logic                    fits;

  assign trial = remainder - divisor;
  assign fits  = remainder >= divisor;

  // SEQUENCE
  // The first step tries the bit above the quotient range, so a quotient that
  // does not fit saturates without further steps.
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      state <= IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        IDLE: begin
          if (start) begin
            state <= LOAD;
          end
        end
        LOAD: begin
          state <= RUN;
        end
        default: begin
          if (saturated || (fits && (bit_index == BIT_W'(Q_W - 1))) || (bit_index == '0)) begin
            state <= IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    unique case (state)
      IDLE: begin
        if (start) begin
          numerator_q   <= numerator;
          denominator_q <= denominator;
        end
      end
      LOAD: begin
        negative <= numerator_q < 0;
        remainder <= (numerator_q < 0) ? REM_W'(-$signed(
            REM_W'(numerator_q)
        )) : REM_W'(numerator_q);
        divisor <= REM_W'(denominator_q) << (Q_W - 1);
        bit_index <= BIT_W'(Q_W - 1);
        magnitude <= '0;
        saturated <= 1'b0;
      end
      default: begin
        if (!saturated) begin
          if (fits) begin
            remainder <= trial;
            if (bit_index == BIT_W'(Q_W - 1)) begin
              saturated <= 1'b1;
            end else begin
              magnitude[bit_index] <= 1'b1;
            end
          end
          divisor   <= divisor >> 1;
          bit_index <= bit_index - 1'b1;
        end
      end
    endcase
  end

  // RESULT
  always_comb begin
    if (saturated) begin
      quotient = negative ? Q_MIN : Q_MAX;
    end else begin
      quotient = negative ? -$signed(magnitude) : $signed(magnitude);
    end
  end

endmodule
