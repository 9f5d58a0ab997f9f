// Quotient of two field elements by a three-stage Itoh-Tsujii inversion and a multiply.
module tme_rsfec_inverse
  import tme_gf_pkg::*;
(
    input logic clk,

    input  gf_t dividend,
    input  gf_t divisor,
    output gf_t quotient   // zero for a zero divisor
);

  gf_t power_3;
  gf_t power_15;
  gf_t power_240;
  gf_t power_255;
  gf_t power_511;

  gf_t power_15_q;
  gf_t divisor_q;
  gf_t dividend_q;
  gf_t inverse_q;
  gf_t dividend_late_q;

  // STAGE 1
  assign power_3  = gf_mul(gf_square(divisor), divisor);
  assign power_15 = gf_mul(gf_square(gf_square(power_3)), power_3);

  always_ff @(posedge clk) begin
    power_15_q <= power_15;
    divisor_q  <= divisor;
    dividend_q <= dividend;
  end

  // STAGE 2
  assign power_240 = gf_square(gf_square(gf_square(gf_square(power_15_q))));
  assign power_255 = gf_mul(power_240, power_15_q);
  assign power_511 = gf_mul(gf_square(power_255), divisor_q);

  always_ff @(posedge clk) begin
    inverse_q <= gf_square(power_511);
    dividend_late_q <= dividend_q;
  end

  // STAGE 3
  always_ff @(posedge clk) begin
    quotient <= gf_mul(dividend_late_q, inverse_q);
  end

endmodule
