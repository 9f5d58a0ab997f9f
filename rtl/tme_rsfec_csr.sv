// APB4 registers, counts and interrupts of the Reed-Solomon decoder.
module tme_rsfec_csr
  import tme_rsfec_pkg::*;
#(
    parameter int P     = 100,
    parameter int CNT_W = 48
) (
    input logic clk,
    input logic presetn,
    input logic rst_n,

    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    tme_rsfec_cfg_if.source cfg,
    tme_rsfec_lock_if.csr   lock,
    tme_rsfec_mon_if.sink   mon,

    input logic slip
);

  localparam int DATA_W = tme_csr_pkg::DATA_W;
  localparam int STRB_W = tme_csr_pkg::STRB_W;
  localparam int BYTE_W = tme_csr_pkg::BYTE_W;
  localparam int WIDE_W = 2 * DATA_W;
  localparam int COUNTERS = 5;
  localparam int SNAPSHOTS = COUNTERS + HIST_BINS;
  localparam int SNAP_STRIDE_LSB = 3;  // 8 bytes per snapshot counter
  localparam int STATE_W = $bits(lock_state_t);
  localparam logic [11:0] HIGH_WORD = 12'h004;  // bits 63:32 of a snapshot counter
  localparam int PARAM_P_W = 8;
  localparam int PARAM_CNT_W_W = 6;

  logic                               write_enable;
  logic                               mapped;
  logic                               read_only;
  logic                               illegal;
  logic [     DATA_W-1:0]             current;
  logic [     DATA_W-1:0]             strobe_mask;
  logic [     DATA_W-1:0]             merged;
  logic [     DATA_W-1:0]             status_word;
  logic [  SNAPSHOTS-1:0][WIDE_W-1:0] snapshot;
  logic [  SNAPSHOTS-1:0][      11:0] snapshot_offset;

  logic                               correct_en_q;
  logic [    COUNT_W-1:0]             lock_good_q;
  logic [    COUNT_W-1:0]             loss_bad_q;
  logic                               clear_q;
  logic [   WINDOW_W-1:0]             window_q;
  logic [THRESHOLD_W-1:0]             act_q;
  logic [THRESHOLD_W-1:0]             deact_q;
  logic [   IRQ_BITS-1:0]             irq_enable_q;
  logic                               restart_q;
  logic                               snapshot_q;

  logic                               lost_clear;
  logic                               slips_clear;
  logic [     LOST_W-1:0]             lock_lost_q;
  logic [    SLIPS_W-1:0]             slips_q;
  logic [   IRQ_BITS-1:0]             irq_events;
  logic [   IRQ_BITS-1:0]             irq_clear;
  logic [   IRQ_BITS-1:0]             irq_status_q;
  logic                               irq_q;

  // APB HANDSHAKE
  tme_csr_apb u_apb (
      .clk         (clk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .write_enable(write_enable),
      .write_error (~mapped | read_only | illegal),
      .read_data   (mapped ? current : '0),
      .read_error  (~mapped)
  );

  // SNAPSHOT COUNTERS
  always_comb begin
    snapshot[0] = WIDE_W'(mon.codewords);
    snapshot[1] = WIDE_W'(mon.corrected_cw);
    snapshot[2] = WIDE_W'(mon.uncorrectable);
    snapshot[3] = WIDE_W'(mon.symbols);
    snapshot[4] = WIDE_W'(mon.bit_errors);
    snapshot_offset[0] = REG_CODEWORDS;
    snapshot_offset[1] = REG_CORRECTED_CW;
    snapshot_offset[2] = REG_UNCORRECTABLE;
    snapshot_offset[3] = REG_SYMBOLS;
    snapshot_offset[4] = REG_BITS;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      snapshot[COUNTERS+bin] = WIDE_W'(mon.hist[bin]);
      snapshot_offset[COUNTERS+bin] = REG_HIST + 12'(bin << SNAP_STRIDE_LSB);
    end
  end

  // READBACK
  always_comb begin
    status_word = '0;
    status_word[STATUS_LOCK] = lock.lock;
    status_word[STATUS_DEGRADED] = mon.degraded;
    status_word[STATUS_STATE+:STATE_W] = lock.state;
    status_word[STATUS_RESET] = ~rst_n;
    status_word[STATUS_OFFSET+:OFFSET_W] = lock.status_offset;
  end

  always_comb begin
    current   = '0;
    read_only = 1'b1;
    mapped    = 1'b1;
    case (paddr)
      REG_ID: current = ID_VALUE;
      REG_PARAM: begin
        current[PARAM_P_W-1:0] = PARAM_P_W'(P);
        current[PARAM_CNT_W+:PARAM_CNT_W_W] = PARAM_CNT_W_W'(CNT_W);
      end
      REG_CTRL: begin
        current[CTRL_CORRECT_EN] = correct_en_q;
        read_only = 1'b0;
      end
      REG_LOCK_CFG: begin
        current[LOCK_CFG_GOOD+:COUNT_W] = lock_good_q;
        current[LOCK_CFG_BAD+:COUNT_W] = loss_bad_q;
        read_only = 1'b0;
      end
      REG_STATUS: current = status_word;
      REG_LOCK_LOST: begin
        current[LOST_W-1:0] = lock_lost_q;
        read_only = 1'b0;
      end
      REG_SLIPS: begin
        current[SLIPS_W-1:0] = slips_q;
        read_only = 1'b0;
      end
      REG_IRQ_STATUS: begin
        current[IRQ_BITS-1:0] = irq_status_q;
        read_only = 1'b0;
      end
      REG_IRQ_ENABLE: begin
        current[IRQ_BITS-1:0] = irq_enable_q;
        read_only = 1'b0;
      end
      REG_MON_CTRL: begin
        current[MON_CTRL_CLEAR] = clear_q;
        read_only = 1'b0;
      end
      REG_DEGRADE_CFG: begin
        current[WINDOW_W-1:0] = window_q;
        read_only = 1'b0;
      end
      REG_DEGRADE_ACT: begin
        current   = act_q;
        read_only = 1'b0;
      end
      REG_DEGRADE_DEACT: begin
        current   = deact_q;
        read_only = 1'b0;
      end
      REG_DEGRADE_LAST: current = mon.last_sum;
      default: begin
        mapped = 1'b0;
        for (int index = 0; index < SNAPSHOTS; index++) begin
          if (paddr == snapshot_offset[index]) begin
            current = snapshot[index][DATA_W-1:0];
            mapped  = 1'b1;
          end
          if (paddr == snapshot_offset[index] + HIGH_WORD) begin
            current = snapshot[index][WIDE_W-1:DATA_W];
            mapped  = 1'b1;
          end
        end
      end
    endcase
  end

  // WRITE VALUE
  // Byte lanes left out keep the value read back, so reserved bits stay zero.
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      strobe_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{pstrb[lane]}};
    end
  end

  assign merged = (current & ~strobe_mask) | (pwdata & strobe_mask);

  always_comb begin
    illegal = 1'b0;
    case (paddr)
      REG_LOCK_CFG: begin
        illegal = (merged[LOCK_CFG_GOOD+:COUNT_W] == '0) || (merged[LOCK_CFG_BAD+:COUNT_W] == '0);
      end
      REG_DEGRADE_CFG: illegal = merged[WINDOW_W-1:0] > WINDOW_W'(WINDOW_MAX);
      REG_DEGRADE_ACT: illegal = merged < deact_q;
      REG_DEGRADE_DEACT: illegal = merged > act_q;
      default: ;
    endcase
  end

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!presetn) begin
      correct_en_q <= 1'b1;
      lock_good_q <= COUNT_W'(LOCK_GOOD_RESET);
      loss_bad_q <= COUNT_W'(LOSS_BAD_RESET);
      clear_q <= 1'b0;
      window_q <= WINDOW_W'(WINDOW_RESET);
      act_q <= THRESHOLD_W'(ACT_RESET);
      deact_q <= THRESHOLD_W'(DEACT_RESET);
      irq_enable_q <= '0;
    end else if (write_enable) begin
      case (paddr)
        REG_CTRL: correct_en_q <= merged[CTRL_CORRECT_EN];
        REG_LOCK_CFG: begin
          lock_good_q <= merged[LOCK_CFG_GOOD+:COUNT_W];
          loss_bad_q  <= merged[LOCK_CFG_BAD+:COUNT_W];
        end
        REG_MON_CTRL: clear_q <= merged[MON_CTRL_CLEAR];
        REG_DEGRADE_CFG: window_q <= merged[WINDOW_W-1:0];
        REG_DEGRADE_ACT: act_q <= merged;
        REG_DEGRADE_DEACT: deact_q <= merged;
        REG_IRQ_ENABLE: irq_enable_q <= merged[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  // COMMAND PULSES
  always_ff @(posedge clk) begin
    if (!presetn) begin
      restart_q  <= 1'b0;
      snapshot_q <= 1'b0;
    end else begin
      restart_q  <= write_enable && (paddr == REG_CTRL) && merged[CTRL_RESTART];
      snapshot_q <= write_enable && (paddr == REG_MON_CTRL) && merged[MON_CTRL_SNAPSHOT];
    end
  end

  // LOCK LOSSES AND SLIPS
  // A write clears a count before the event of the same cycle is counted.
  assign lost_clear  = write_enable && (paddr == REG_LOCK_LOST);
  assign slips_clear = write_enable && (paddr == REG_SLIPS);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      lock_lost_q <= '0;
    end else if (lost_clear) begin
      lock_lost_q <= LOST_W'(lock.lost_event);
    end else if (lock.lost_event && !(&lock_lost_q)) begin
      lock_lost_q <= lock_lost_q + LOST_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      slips_q <= '0;
    end else if (slips_clear) begin
      slips_q <= SLIPS_W'(slip);
    end else if (slip && !(&slips_q)) begin
      slips_q <= slips_q + SLIPS_W'(1);
    end
  end

  // INTERRUPTS
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_LOCK] = lock.lock_event;
    irq_events[IRQ_LOCK_LOST] = lock.lost_event;
    irq_events[IRQ_DEGRADED_SET] = mon.degraded_set;
    irq_events[IRQ_DEGRADED_CLEARED] = mon.degraded_cleared;
  end

  assign irq_clear = (write_enable && (paddr == REG_IRQ_STATUS))
      ? (pwdata[IRQ_BITS-1:0] & {IRQ_BITS{pstrb[0]}}) : '0;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q & presetn;

  // SETTINGS TO THE DATAPATH
  // Every setting shows its reset value from the first cycle of presetn,
  // before the registers are cleared at the end of that cycle. RESTART is a
  // command, not a setting, so a write completed just before presetn falls
  // still acts in the next cycle.
  assign cfg.correct_en = presetn ? correct_en_q : 1'b1;
  assign cfg.restart = restart_q;
  assign cfg.lock_good = presetn ? lock_good_q : COUNT_W'(LOCK_GOOD_RESET);
  assign cfg.loss_bad = presetn ? loss_bad_q : COUNT_W'(LOSS_BAD_RESET);
  assign cfg.snapshot = snapshot_q & presetn;
  assign cfg.clear = clear_q & presetn;
  assign cfg.window = presetn ? window_q : WINDOW_W'(WINDOW_RESET);
  assign cfg.act_threshold = presetn ? act_q : THRESHOLD_W'(ACT_RESET);
  assign cfg.deact_threshold = presetn ? deact_q : THRESHOLD_W'(DEACT_RESET);

endmodule
