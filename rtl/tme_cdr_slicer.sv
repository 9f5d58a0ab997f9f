// Own slicer of the early port, with thresholds that follow the level register.
module tme_cdr_slicer #(
    parameter int P     = 100,
    parameter int ADC_W = 8
) (
    input  logic                                     pam4,
    input  logic [tme_cdr_pkg::LVI_W-1:0]            lvi,
    input  logic [                 P-1:0][ADC_W-1:0] sample,
    output logic [                 P-1:0][      1:0] decision
);

  localparam int MAG_MAX = 1 << (ADC_W - 1);  // largest sample magnitude
  localparam int THR_W = $clog2(MAG_MAX + 2);
  localparam int PRODUCT_W = tme_cdr_pkg::LVI_W + 1;
  localparam int CMP_W = ADC_W + 2;

  // THRESHOLD
  // A magnitude m is inner when m * P < LVI. The inner magnitudes form a run
  // from zero, and the smallest outer magnitude is read off the end of that
  // run, so neither a divide nor a count is needed.
  logic        [MAG_MAX+1:0] inner;
  logic        [  THR_W-1:0] threshold;
  logic signed [  CMP_W-1:0] upper;
  logic signed [  CMP_W-1:0] lower;

  always_comb begin
    inner[MAG_MAX+1] = 1'b0;
    for (int m = 0; m <= MAG_MAX; m++) begin
      inner[m] = PRODUCT_W'(m * P) < PRODUCT_W'(lvi);
    end
    threshold = '0;
    for (int m = 0; m <= MAG_MAX; m++) begin
      if (inner[m] && !inner[m+1]) begin
        threshold = threshold | THR_W'(m + 1);
      end
    end
  end

  assign upper = signed'(CMP_W'(threshold));
  assign lower = -upper;

  // DECISIONS
  for (genvar k = 0; k < P; k++) begin : g_symbol
    logic signed [CMP_W-1:0] value;
    logic                    negative;
    logic                    outer;

    assign value = CMP_W'(signed'(sample[k]));
    assign negative = sample[k][ADC_W-1];
    assign outer = negative ? (value <= lower) : (value >= upper);

    // Level index 3 or 2 above zero and 0 or 1 below, and outer only in NRZ
    assign decision[k][1] = !negative;
    assign decision[k][0] = (outer || !pam4) ^ negative;
  end

endmodule
