// Proof harness for the slew limit at the code port of the whole clock-recovery block.
module tme_cdr_slew_formal
  import tme_cdr_pkg::*;
#(
    parameter int P     = 8,
    parameter int SPS   = 1,
    parameter int ADC_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic                   obs_early_valid,
    input logic [P*SPS*ADC_W-1:0] obs_early_samples,
    input logic                   obs_valid,
    input logic [P*SPS*ADC_W-1:0] obs_samples,
    input logic [        2*P-1:0] obs_decisions,
    input logic                   obs_pam4,
    input logic                   los,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot
);

  // BLOCK UNDER PROOF
  logic [CODE_W-1:0] pi_code;
  logic              lock;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  tme_cdr #(
      .P    (P),
      .SPS  (SPS),
      .ADC_W(ADC_W)
  ) u_cdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .obs_early_valid  (obs_early_valid),
      .obs_early_samples(obs_early_samples),
      .obs_valid        (obs_valid),
      .obs_samples      (obs_samples),
      .obs_decisions    (obs_decisions),
      .obs_pam4         (obs_pam4),
      .los              (los),
      .pi_code          (pi_code),
      .lock             (lock),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // START FROM BOTH RESETS
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n && !presetn);
    end
  end

  // APB PROTOCOL
  // An access cycle follows a setup cycle of the same transfer and holds its
  // address, direction, data and strobes.
  logic        psel_q;
  logic [11:0] paddr_q;
  logic        pwrite_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  always_ff @(posedge clk) begin
    psel_q   <= psel;
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
  end

  always_comb begin
    if (penable) begin
      assume (psel && started && psel_q);
      assume (paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q && pstrb == pstrb_q);
    end
  end

  // MAX_STEP BY THE REGISTER MAP
  // Kept from the transfers seen at the port: reset to 4, and set by a write to
  // SLEW that completes without an error.
  logic [STEP_W-1:0] max_step = STEP_W'(MAX_STEP_RESET);
  logic [STEP_W-1:0] max_step_q;
  logic [CODE_W-1:0] code_q;
  logic              checked = 1'b0;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      max_step <= STEP_W'(MAX_STEP_RESET);
    end else if (psel && penable && pready && pwrite && !pslverr && paddr == REG_SLEW && pstrb[0]) begin
      max_step <= pwdata[STEP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    checked <= started && rst_n;
    max_step_q <= max_step;
    code_q <= pi_code;
  end

  // PROPERTIES
  logic signed [CODE_W:0] code_change;

  assign code_change = (CODE_W + 1)'(signed'(pi_code - code_q));

  always_comb begin
    if (started) begin
      assert (max_step >= STEP_W'(1) && max_step <= STEP_W'(MAX_STEP_LIMIT));
    end
    if (checked) begin
      assert (code_change <= signed'((CODE_W + 1)'(max_step_q)));
      assert (code_change >= -signed'((CODE_W + 1)'(max_step_q)));
    end
  end

  // REACHED STATES
  // A full step down at a MAX_STEP that the host wrote, so the bound is not empty.
  always_comb begin
    if (checked) begin
      cover (max_step_q == STEP_W'(2) && code_change == -(CODE_W + 1)'(2));
    end
  end

endmodule
