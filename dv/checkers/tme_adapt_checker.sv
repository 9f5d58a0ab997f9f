// Assertions on the regressor FIFO, the accumulators and the publish of tme_adapt.
module tme_adapt_checker #(
    parameter  int P           = 100,
    parameter  int NTAPS       = 31,
    parameter  int ADC_W       = 8,
    parameter  int COEF_W      = 12,
    parameter  int SPS         = 1,
    parameter  int FIFO_DEPTH  = 16,
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH),
    localparam int NS          = P * SPS,
    localparam int ACC_W       = COEF_W + tme_pkg::AF,
    localparam int DELTA_W     = ACC_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic                        samples_valid,
    input logic [        NS*ADC_W-1:0] samples_data,
    input logic                        err_valid,
    input logic [tme_pkg::EPOCH_W-1:0] err_epoch,
    input logic [     FIFO_ADDR_W-1:0] write_pointer,
    input logic [     FIFO_ADDR_W-1:0] read_pointer,
    input logic [        NS*ADC_W-1:0] read_data,

    input logic                          update,
    input logic                          reload,
    input logic [NTAPS-1:0][ COEF_W-1:0] init,
    input logic [      4:0]              nact,
    input logic [      4:0]              leak,
    input logic [NTAPS-1:0][DELTA_W-1:0] delta,
    input logic [NTAPS-1:0][  ACC_W-1:0] accumulator,

    input logic                        coef_valid,
    input logic [tme_pkg::EPOCH_W-1:0] coef_epoch,
    input logic [    NTAPS*COEF_W-1:0] coef_coef,
    input logic                        level_valid,
    input logic [tme_pkg::EPOCH_W-1:0] level_epoch,
    input logic [    tme_pkg::B_W-1:0] level_tap,
    input logic [     4*(ADC_W+4)-1:0] level_level
);

  localparam int PUBLISH_DELAY = tme_pkg::AT_PUBLISH - tme_pkg::AT_ADAPT_IN;
  localparam longint ACC_MAX = (longint'(1) <<< (ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(longint'(1) <<< (ACC_W - 1));

  // FIFO SHADOW
  logic [NS*ADC_W-1:0]    shadow[FIFO_DEPTH];
  logic [FIFO_ADDR_W:0]   fill;
  logic [FIFO_ADDR_W-1:0] write_count;
  logic [FIFO_ADDR_W-1:0] read_count;
  logic [NS*ADC_W-1:0]    expected_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      write_count <= '0;
      read_count <= '0;
    end else begin
      fill <= fill + (FIFO_ADDR_W + 1)'(samples_valid) - (FIFO_ADDR_W + 1)'(err_valid);
      write_count <= write_count + FIFO_ADDR_W'(samples_valid);
      read_count <= read_count + FIFO_ADDR_W'(err_valid);
    end
    if (samples_valid) begin
      shadow[write_count] <= samples_data;
    end
    if (err_valid) begin
      expected_read <= shadow[read_count];
    end
  end

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    samples_valid && !err_valid |-> fill < (FIFO_ADDR_W + 1)'(FIFO_DEPTH));

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> fill != '0);

  fifo_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_pointer == write_count);

  fifo_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_pointer == read_count);

  fifo_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |=> read_data == expected_read);

  // ACCUMULATOR STEP
  // Every tap is recomputed with wide arithmetic, and a sum past the range must
  // land on the rail, never wrap.
  for (genvar j = 0; j < NTAPS; j++) begin : g_tap
    longint base;
    longint sum;
    longint expected;
    logic   masked;

    always_comb begin
      base = reload ? (longint'($signed(init[j])) <<< tme_pkg::AF) :
          longint'($signed(accumulator[j]));
      sum = base - ((leak == '0) ? 0 : (base >>> leak)) + longint'($signed(delta[j]));
      masked = j >= int'(nact);
      if (masked) begin
        expected = 0;
      end else if (!update) begin
        expected = base;
      end else if (sum > ACC_MAX) begin
        expected = ACC_MAX;
      end else if (sum < ACC_MIN) begin
        expected = ACC_MIN;
      end else begin
        expected = sum;
      end
    end

    // The expected value and the rail conditions are registered here instead of
    // being read through $past or |=>. Verilator keeps one sampled copy of a
    // variable declared in a generate loop for all its iterations, so every tap
    // would read the sum of one tap.
    longint expected_q;
    logic   above_q;
    logic   below_q;

    always_ff @(posedge clk) begin
      expected_q <= expected;
      above_q <= update && !masked && sum > ACC_MAX;
      below_q <= update && !masked && sum < ACC_MIN;
    end

    accumulator_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
        longint'($signed(accumulator[j])) == expected_q);

    accumulator_no_wrap_high :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && above_q |->
        accumulator[j] == ACC_W'(ACC_MAX));

    accumulator_no_wrap_low :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && below_q |->
        accumulator[j] == ACC_W'(ACC_MIN));

    coefficient_is_accumulator :
    assert property (@(posedge clk) disable iff (!rst_n)
      coef_coef[j*COEF_W+:COEF_W] == accumulator[j][tme_pkg::AF+:COEF_W]);
  end

  // PUBLISH TIMING
  publish_follows_errors :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> ##PUBLISH_DELAY (coef_valid && level_valid));

  publish_has_errors :
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid || level_valid |-> $past(
      err_valid, PUBLISH_DELAY
  ));

  publish_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid |-> coef_epoch == $past(
      err_epoch, PUBLISH_DELAY
  ) && level_epoch == coef_epoch);

  publish_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !coef_valid |-> $stable(
      coef_coef
  ) && $stable(
      coef_epoch
  ) && $stable(
      level_tap
  ) && $stable(
      level_level
  ));

endmodule

bind tme_adapt tme_adapt_checker #(
    .P         (P),
    .NTAPS     (NTAPS),
    .ADC_W     (ADC_W),
    .COEF_W    (COEF_W),
    .SPS       (SPS),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .samples_valid(samples.valid),
    .samples_data (samples.data),
    .err_valid    (err.valid),
    .err_epoch    (err.tag.epoch),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer),
    .read_data    (word_19),
    .update       (update_ffe_25),
    .reload       (reload_ffe_25),
    .init         (coef_init),
    .nact         (setting[25].nact),
    .leak         (setting[25].leak),
    .delta        (delta_25),
    .accumulator  (accumulator),
    .coef_valid   (coef.valid),
    .coef_epoch   (coef.epoch),
    .coef_coef    (coef.coef),
    .level_valid  (level.valid),
    .level_epoch  (level.epoch),
    .level_tap    (level.tap),
    .level_level  (level.level)
);
