// Error factor of each gradient position for the selected algorithm.
module tme_adapt_error #(
    parameter int ADC_W   = 8,
    parameter int MAX_POS = 8
) (
    input  logic                                            clk,
    input  logic          [         MAX_POS-1:0][ADC_W+3:0] error_19,
    input  logic          [         MAX_POS-1:0]            active_19,
    input  logic          [tme_pkg::FIELD_W-1:0]            threshold_19,
    input  tme_pkg::alg_e                                   alg_20,
    output logic          [         MAX_POS-1:0][ADC_W+3:0] factor_21
);

  localparam int Y_W = ADC_W + 4;
  localparam int SQUARE_W = 2 * Y_W;
  localparam int CUBE_W = 3 * Y_W;
  localparam int CUBE_SHIFT = 2 * ADC_W + 2;
  localparam int CUBE_LIMIT_LOG2 = Y_W - 1 + CUBE_SHIFT;  // e3 clips where |e|^3 passes 2^this

  // CUBE CLIP POINTS
  // The clip is decided from e itself, one stage ahead of the cube, so that the
  // cube stage ends with a two-way select instead of a wide compare.
  function automatic longint cube_of(input int value);
    return longint'(value) * longint'(value) * longint'(value);
  endfunction

  function automatic int cube_root_ceiling(input bit strict);
    longint limit;
    int     root;
    limit = longint'(1) << CUBE_LIMIT_LOG2;
    root  = 0;
    while (strict ? (cube_of(
        root
    ) <= limit) : (cube_of(
        root
    ) < limit)) begin
      root++;
    end
    return root;
  endfunction

  localparam int CLIP_HIGH = cube_root_ceiling(1'b0);  // e >= this clips to the top
  localparam int CLIP_LOW = cube_root_ceiling(1'b1);  // -e >= this clips to the bottom

  localparam logic signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam logic signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};
  localparam logic signed [Y_W-1:0] ONE = Y_W'(1);
  localparam logic signed [Y_W-1:0] MINUS_ONE = '1;

  for (genvar i = 0; i < MAX_POS; i++) begin : g_position

    logic signed [     Y_W-1:0] error;
    logic        [     Y_W-1:0] magnitude;
    logic signed [SQUARE_W-1:0] square_20;
    logic signed [     Y_W-1:0] error_20;
    logic signed [     Y_W-1:0] sign_20;
    logic                       above_20;
    logic                       clip_high_20;
    logic                       clip_low_20;
    logic                       active_20;
    // verilator lint_off UNUSEDSIGNAL
    // Bits below the y unit are dropped by the cube shift, and bits above it
    // only matter where the clip flags already decide.
    logic signed [  CUBE_W-1:0] cube;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [     Y_W-1:0] cube_clipped;
    logic signed [     Y_W-1:0] factor;

    assign error = error_19[i];
    assign magnitude = error[Y_W-1] ? Y_W'(-error) : error;

    // SQUARE AND FLAGS
    always_ff @(posedge clk) begin
      square_20    <= SQUARE_W'(error) * SQUARE_W'(error);
      error_20     <= error;
      sign_20      <= error[Y_W-1] ? MINUS_ONE : ((error == '0) ? '0 : ONE);
      above_20     <= 32'(magnitude) >= 32'(threshold_19);
      clip_high_20 <= !error[Y_W-1] && (32'(magnitude) >= CLIP_HIGH);
      clip_low_20  <= error[Y_W-1] && (32'(magnitude) >= CLIP_LOW);
      active_20    <= active_19[i];
    end

    // CUBE AND SELECT
    assign cube = CUBE_W'(square_20) * CUBE_W'(error_20);

    always_comb begin
      if (clip_high_20) begin
        cube_clipped = Y_MAX;
      end else if (clip_low_20) begin
        cube_clipped = Y_MIN;
      end else begin
        cube_clipped = cube[CUBE_SHIFT+:Y_W];
      end

      unique case (alg_20)
        tme_pkg::ALG_LMS: factor = error_20;
        tme_pkg::ALG_LMF: factor = cube_clipped;
        tme_pkg::ALG_SIGN_SIGN: factor = sign_20;
        default: factor = above_20 ? sign_20 : '0;
      endcase
    end

    always_ff @(posedge clk) begin
      factor_21[i] <= active_20 ? factor : '0;
    end

  end

endmodule
