// Arithmetic in GF(2^10) with the field polynomial x^10 + x^3 + 1.
package tme_gf_pkg;

  // FIELD
  localparam int GF_M = 10;
  localparam int GF_ORDER = 1023;  // order of the multiplicative group
  localparam logic [GF_M:0] GF_POLY = 11'h409;

  typedef logic [GF_M-1:0] gf_t;

  // MULTIPLY BY ALPHA
  function automatic gf_t gf_times_alpha(input gf_t value);
    return {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
  endfunction

  // GENERAL MULTIPLY
  // Shift and add over the bits of the second operand, which synthesis turns
  // into an AND array and an XOR tree.
  function automatic gf_t gf_mul(input gf_t left, input gf_t right);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = left;
    for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
      product = product ^ (right[bit_index] ? shifted : '0);
      shifted = gf_times_alpha(shifted);
    end
    return product;
  endfunction

  // POWERS OF ALPHA
  // For elaboration-time exponents only. Any integer exponent is taken
  // modulo the group order, so negative exponents give inverses.
  function automatic gf_t gf_alpha_pow(input int exponent);
    int  reduced;
    gf_t power;
    reduced = exponent % GF_ORDER;
    if (reduced < 0) begin
      reduced = reduced + GF_ORDER;
    end
    power = gf_t'(1);
    for (int step = 0; step < reduced; step++) begin
      power = gf_times_alpha(power);
    end
    return power;
  endfunction

  // CONSTANT MULTIPLY
  // With an elaboration-time exponent this is an XOR network.
  function automatic gf_t gf_mul_const(input gf_t value, input int exponent);
    return gf_mul(value, gf_alpha_pow(exponent));
  endfunction

  // SQUARE
  // Squaring is linear in GF(2^m): bit i of the operand maps to alpha^(2i).
  function automatic gf_t gf_square(input gf_t value);
    gf_t result;
    result = '0;
    for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
      result = result ^ (value[bit_index] ? gf_alpha_pow(2 * bit_index) : '0);
    end
    return result;
  endfunction

  // INVERSE
  // Itoh-Tsujii: value^(2^10 - 2) from value^(2^9 - 1) by four multiplies.
  // The inverse of zero is returned as zero.
  function automatic gf_t gf_inverse(input gf_t value);
    gf_t power_3;
    gf_t power_15;
    gf_t power_255;
    gf_t power_511;
    gf_t squared;
    power_3  = gf_mul(gf_square(value), value);
    squared  = gf_square(gf_square(power_3));
    power_15 = gf_mul(squared, power_3);
    squared  = power_15;
    for (int step = 0; step < 4; step++) begin
      squared = gf_square(squared);
    end
    power_255 = gf_mul(squared, power_15);
    power_511 = gf_mul(gf_square(power_255), value);
    return gf_square(power_511);
  endfunction

endpackage
