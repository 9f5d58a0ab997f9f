// Reed-Solomon RS(544,514) decoder with codeword lock and symbol-error monitor.
module tme_rsfec #(
    parameter int P     = 100,
    parameter int CNT_W = 48
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic           in_valid,
    input logic [2*P-1:0] in_bits,

    output logic                               out_valid,
    output logic [  tme_rsfec_pkg::WORD_W-1:0] out_data,
    output logic                               out_first,
    output logic                               out_last,
    output logic [tme_rsfec_pkg::ERRORS_W-1:0] out_errors,
    output logic                               out_uncorrectable,
    output logic                               lock,
    output logic                               degraded,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] pprot,    // protection is not checked by this slave
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  import tme_rsfec_pkg::*;

  // PARAMETER CHECKS
  if (P < 8 || P > MAX_P || (P % 2) != 0) begin : g_bad_p
    $error("P must be even and in 8 to 128");
  end
  if (CNT_W < 8 || CNT_W > 48) begin : g_bad_cnt_w
    $error("CNT_W must be in 8 to 48");
  end

  // UNIT CONNECTIONS
  tme_rsfec_word_if word ();
  tme_rsfec_synd_if synd ();
  tme_rsfec_key_if key ();
  tme_rsfec_result_if result ();
  tme_rsfec_lock_if lock_state ();
  tme_rsfec_status_if status ();
  tme_rsfec_cfg_if cfg ();
  tme_rsfec_mon_if #(.CNT_W(CNT_W)) mon ();

  logic slip;

  // GEARBOX
  tme_rsfec_align #(
      .P(P)
  ) u_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_bits (in_bits),
      .lock    (lock_state),
      .word    (word),
      .slip    (slip)
  );

  // SYNDROMES
  tme_rsfec_syndrome u_syndrome (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word),
      .synd (synd)
  );

  // KEY EQUATION
  tme_rsfec_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .synd (synd),
      .key  (key)
  );

  // CHIEN SEARCH AND FORNEY
  tme_rsfec_chien u_chien (
      .clk   (clk),
      .rst_n (rst_n),
      .key   (key),
      .result(result)
  );

  // CODEWORD LOCK
  tme_rsfec_lock u_lock (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .result(result),
      .lock  (lock_state)
  );

  // BUFFER AND CORRECTION
  tme_rsfec_correct #(
      .P(P)
  ) u_correct (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .word             (word),
      .result           (result),
      .lock             (lock_state),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_errors       (out_errors),
      .out_uncorrectable(out_uncorrectable),
      .status           (status)
  );

  // MONITOR
  tme_rsfec_mon #(
      .CNT_W(CNT_W)
  ) u_mon (
      .clk    (clk),
      .presetn(presetn),
      .cfg    (cfg),
      .status (status),
      .mon    (mon)
  );

  // REGISTERS
  tme_rsfec_csr #(
      .P    (P),
      .CNT_W(CNT_W)
  ) u_csr (
      .clk    (clk),
      .presetn(presetn),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg),
      .lock   (lock_state),
      .mon    (mon),
      .slip   (slip)
  );

  assign lock = lock_state.lock;
  assign degraded = mon.degraded;

endmodule
