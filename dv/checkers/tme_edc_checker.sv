// Port-level assertions on the equalizer top: APB4 handshake and known outputs.
module tme_edc_checker #(
    parameter int P       = 100,
    parameter int NTAPS   = 31,
    parameter int ADC_W   = 8,
    parameter int COEF_W  = 12,
    parameter int SPS     = 1,
    parameter int MAX_POS = 8,
    parameter int BUILD   = tme_pkg::BUILD_DFE
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   presetn,
    input logic [P*SPS*ADC_W-1:0] adc_data,
    input logic                   adc_valid,
    input logic [2*P-1:0]         rx_bits,
    input logic                   rx_valid,
    input logic [11:0]            paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [31:0]            pwdata,
    input logic [3:0]             pstrb,
    input logic [2:0]             pprot,
    input logic [31:0]            prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   los,
    input logic                   irq,
    input logic                   obs_early_valid,
    input logic [P*SPS*ADC_W-1:0] obs_early_samples,
    input logic                   obs_valid,
    input logic [P*SPS*ADC_W-1:0] obs_samples,
    input logic [2*P-1:0]         obs_decisions,
    input logic                   obs_pam4
);

  // RESET HISTORY
  // Outputs are checked from the cycle after the first cycle of each reset, so
  // the unknown state before any reset is not reported.
  logic rst_seen = 1'b0;
  logic presetn_seen = 1'b0;
  logic presetn_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) rst_seen <= 1'b1;
    if (!presetn) presetn_seen <= 1'b1;
    presetn_seen_q <= presetn_seen;
  end

  logic access;
  logic access_done;
  assign access = psel && penable;
  assign access_done = psel && penable && pready;

  // DATAPATH OUTPUTS
  a_rx_valid_known : assert property (@(posedge clk) rst_seen |-> !$isunknown(rx_valid))
    else $error("rx_valid is unknown");
  a_rx_bits_known : assert property (@(posedge clk) rst_seen && rx_valid |-> !$isunknown(rx_bits))
    else $error("rx_bits is unknown while rx_valid is high");
  a_no_valid_in_reset : assert property (@(posedge clk) rst_seen && !rst_n |-> !rx_valid)
    else $error("rx_valid is high while rst_n is low");
  a_los_known : assert property (@(posedge clk) rst_seen |-> !$isunknown(los))
    else $error("los is unknown");
  a_irq_known : assert property (@(posedge clk) presetn_seen_q |-> !$isunknown(irq))
    else $error("irq is unknown");

  // OBSERVATION PORTS
  localparam int EARLY_LAG = 4;
  localparam int DECIDED_LAG = 19;  // DFE build
  localparam int HELD = 256;  // early words kept for the decided port

  logic [P*SPS*ADC_W-1:0] early_history[HELD];
  logic [P*SPS*ADC_W-1:0] early_expected;
  longint early_count = 0;
  longint decided_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      early_count <= 0;
      decided_count <= 0;
    end else begin
      if (obs_early_valid === 1'b1) begin
        early_history[early_count%HELD] <= obs_early_samples;
        early_count <= early_count + 1;
      end
      if (obs_valid === 1'b1) decided_count <= decided_count + 1;
    end
  end

  assign early_expected = early_history[decided_count%HELD];

  function automatic bit nrz_levels(logic [2*P-1:0] decisions);
    for (int k = 0; k < P; k++) begin
      if (decisions[2*k+:2] != 2'd0 && decisions[2*k+:2] != 2'd3) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_obs_valids_known : assert property (@(posedge clk)
      rst_seen |-> !$isunknown(obs_early_valid) && !$isunknown(obs_valid))
    else $error("an observation valid is unknown");
  a_obs_early_known : assert property (@(posedge clk)
      rst_seen && obs_early_valid |-> !$isunknown(obs_early_samples))
    else $error("obs_early_samples is unknown while obs_early_valid is high");
  a_obs_decided_known : assert property (@(posedge clk)
      rst_seen && obs_valid |-> !$isunknown({obs_samples, obs_decisions, obs_pam4}))
    else $error("the decided port is unknown while obs_valid is high");
  a_obs_quiet_in_reset : assert property (@(posedge clk)
      rst_seen && !rst_n |-> !obs_early_valid && !obs_valid)
    else $error("an observation valid is high while rst_n is low");

  // One early word per accepted input word, at a fixed lag in both builds
  a_obs_early_follows : assert property (@(posedge clk)
      rst_n && adc_valid ##1 rst_n [* EARLY_LAG] |-> obs_early_valid)
    else $error("an input word did not reach the early port %0d cycles later", EARLY_LAG);
  a_obs_early_from_word : assert property (@(posedge clk)
      rst_seen && obs_early_valid |-> $past(rst_n && adc_valid, EARLY_LAG))
    else $error("an early word without an input word %0d cycles before", EARLY_LAG);

  // The decided port repeats the early words in their order
  a_obs_decided_order : assert property (@(posedge clk)
      rst_seen && obs_valid |-> decided_count < early_count && obs_samples == early_expected)
    else $error("decided word %0d is not early word %0d", decided_count, decided_count);
  a_obs_nrz_levels : assert property (@(posedge clk)
      rst_seen && obs_valid && !obs_pam4 |-> nrz_levels(obs_decisions))
    else $error("an NRZ word on the decided port has a decision other than 0 or 3");

  if (BUILD == tme_pkg::BUILD_DFE) begin : g_decided_lag
    a_obs_decided_follows : assert property (@(posedge clk)
        rst_n && adc_valid ##1 rst_n [* DECIDED_LAG] |-> obs_valid)
      else $error("an input word did not reach the decided port %0d cycles later", DECIDED_LAG);
    a_obs_decided_from_word : assert property (@(posedge clk)
        rst_seen && obs_valid |-> $past(rst_n && adc_valid, DECIDED_LAG))
      else $error("a decided word without an input word %0d cycles before", DECIDED_LAG);
  end

  // APB4 REQUESTER
  a_penable_needs_psel : assert property (@(posedge clk) penable |-> psel)
    else $error("penable without psel");
  a_setup_then_access : assert property (@(posedge clk) psel && !penable |=> psel && penable)
    else $error("setup phase not followed by an access phase");
  a_request_stable : assert property (@(posedge clk)
      psel && !access_done |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata)
                               && $stable(pstrb) && $stable(pprot))
    else $error("request changed before the transfer completed");
  a_access_held : assert property (@(posedge clk) access && !pready |=> access)
    else $error("access phase dropped before pready");

  // APB4 COMPLETER
  a_no_ready_in_reset : assert property (@(posedge clk) presetn_seen && !presetn |-> !pready)
    else $error("pready is high while presetn is low");
  a_pready_known : assert property (@(posedge clk) presetn_seen && access |-> !$isunknown(pready))
    else $error("pready is unknown in an access phase");
  a_pslverr_known : assert property (@(posedge clk) presetn_seen && access_done |-> !$isunknown(pslverr))
    else $error("pslverr is unknown at completion");
  a_prdata_known : assert property (@(posedge clk)
      presetn_seen && access_done && !pwrite |-> !$isunknown(prdata))
    else $error("prdata is unknown at read completion");
  a_refused_read_zero : assert property (@(posedge clk)
      access_done && !pwrite && pslverr |-> prdata == '0)
    else $error("refused read returned nonzero data");

  // Every transfer completes in its second access cycle, for a transfer whose
  // setup and access phases see presetn high.
  a_transfer_timing : assert property (@(posedge clk)
      presetn && psel && !penable ##1 presetn && access |-> !pready ##1 (!presetn || pready))
    else $error("transfer did not complete in its second access cycle");

  // EPOCHS AND BLOCKS FROM THE PORTS
  // The commit sequencer and the block phase are followed from the APB
  // transfers and the valid words alone. Every derived block carries its epoch
  // and the word whose adaptation publish it must use (-1 for the state held at
  // the epoch start), and the reference model's blocks are checked against it.
  import "DPI-C" function int tme_model_block_info(input longint cycle, output int epoch,
                                                   output longint set_word);

  localparam int RECEIVE_LAG = 20;
  localparam int PUBLISH_LAG = 24;
  localparam int COMMIT_GAP = 27;
  localparam int IN_FLIGHT_END = 26;
  localparam int AGE_MAX = 63;
  localparam logic [11:0] ADDR_COMMIT = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_MODE = 12'h020;

  longint cycle = -1;  // the testbench counts the cycle that ends at the second edge as 0
  logic   shadow_pam4 = 1'b1;
  logic   pending = 1'b0;
  logic   active_pam4 = 1'b1;
  logic   nrz_second = 1'b0;
  logic   [1:0] epoch = '0;
  int     take_age = AGE_MAX;
  longint words_since_reset = 0;
  logic   [PUBLISH_LAG-2:0] recent_valid = '0;  // bit k: a word of this epoch k+1 cycles back
  longint recent_word[PUBLISH_LAG-1];
  longint aged_word = -1;  // latest word of this epoch at least PUBLISH_LAG cycles back
  int     block_epoch;
  longint block_set;

  // status during the previous cycle, which a read samples
  logic   pending_q = 1'b0;
  logic   in_flight_q = 1'b0;
  logic   rst_low_q = 1'b0;
  logic   [1:0] epoch_q = '0;

  logic word;
  logic block_start;
  logic take;
  logic word_pam4;
  logic block_end;
  logic in_flight;
  logic go_write;
  logic go_refused;
  logic mode_write;

  assign word = rst_n && adc_valid === 1'b1;
  assign block_start = !nrz_second;
  assign take = word && block_start && pending && presetn && take_age >= COMMIT_GAP;
  assign word_pam4 = take ? shadow_pam4 : active_pam4;
  assign block_end = word && (word_pam4 || !block_start);
  assign in_flight = take_age >= 1 && take_age <= IN_FLIGHT_END;
  assign go_write = access_done && pwrite && paddr == ADDR_COMMIT && pstrb[0] && pwdata[0];
  assign go_refused = pending_q || rst_low_q;
  assign mode_write = access_done && pwrite && paddr == ADDR_MODE && !pending_q;

  // expected outputs, by output cycle
  typedef struct {
    longint cycle;
    int     epoch;
    longint set_word;
  } block_t;
  block_t blocks[$];

  always @(posedge clk) begin
    int model_epoch;
    longint model_set;
    if (word && block_start) begin
      block_epoch = take ? int'(2'(epoch + 2'd1)) : int'(epoch);
      block_set = take ? -1 : aged_word;
    end
    if (block_end) blocks.push_back('{cycle + RECEIVE_LAG, block_epoch, block_set});
    if (!rst_n) blocks.delete();

    // outputs in order, at their cycle in the DFE build
    // The block phase follows the commits, which the MLSE build takes after the
    // flagged word's publish, so there the derived blocks are not checked.
    if (BUILD == tme_pkg::BUILD_DFE && rst_seen && rst_n && rx_valid === 1'b1) begin
      if (blocks.size() == 0) begin
        $error("rx_valid with no block derived from the input words and commits");
      end else if (BUILD == tme_pkg::BUILD_DFE && blocks[0].cycle != cycle) begin
        $error("rx_valid at cycle %0d, the next derived block is due at cycle %0d", cycle,
               blocks[0].cycle);
      end else begin
        if (BUILD == tme_pkg::BUILD_DFE) begin
          if (tme_model_block_info(cycle, model_epoch, model_set) == 0) begin
            $error("cycle %0d: the reference model made no block for this cycle", cycle);
          end else if (model_epoch != blocks[0].epoch || model_set != blocks[0].set_word) begin
            $error("cycle %0d: block of epoch %0d using the publish of word %0d, the model used epoch %0d word %0d",
                   cycle, blocks[0].epoch, blocks[0].set_word, model_epoch, model_set);
          end
        end
        void'(blocks.pop_front());
      end
    end
    if (BUILD == tme_pkg::BUILD_DFE && rst_seen && rst_n && blocks.size() > 0
        && blocks[0].cycle < cycle) begin
      $error("block due at cycle %0d did not come out", blocks[0].cycle);
      void'(blocks.pop_front());
    end

    // register side
    // In the MLSE build a flight ends with the flagged word's publish, which the
    // ports do not show, so there the reference model alone checks these reads.
    if (BUILD == tme_pkg::BUILD_DFE && access_done && !pwrite && !pslverr
        && (paddr == ADDR_STATUS || paddr == ADDR_COMMIT)) begin
      if (prdata[0] !== pending_q || prdata[1] !== in_flight_q) begin
        $error("read 0x%03h: pending %b in flight %b, derived %b %b", paddr, prdata[0], prdata[1],
               pending_q, in_flight_q);
      end
      if (paddr == ADDR_STATUS && (prdata[3] !== rst_low_q || prdata[5:4] !== epoch_q)) begin
        $error("STATUS: rst_n low %b epoch %0d, derived %b %0d", prdata[3], prdata[5:4], rst_low_q,
               epoch_q);
      end
    end
    if (BUILD == tme_pkg::BUILD_DFE && go_write && presetn_seen && pslverr !== go_refused) begin
      $error("COMMIT.GO write: pslverr %b, expected %b", pslverr, go_refused);
    end

    pending_q <= pending;
    in_flight_q <= in_flight;
    rst_low_q <= !rst_n;
    epoch_q <= epoch;

    // next state
    if (mode_write && pstrb[0]) shadow_pam4 <= pwdata[0];
    if (go_write && !go_refused && rst_n) pending <= 1'b1;
    if (take) pending <= 1'b0;
    if (take) begin
      epoch <= epoch + 2'd1;
      active_pam4 <= shadow_pam4;
      take_age <= 1;
    end else if (take_age < AGE_MAX) begin
      take_age <= take_age + 1;
    end
    if (word) nrz_second <= !word_pam4 && block_start;

    if (take) begin
      recent_valid <= '0;
      recent_valid[0] <= 1'b1;
      aged_word <= -1;
    end else begin
      recent_valid <= {recent_valid[PUBLISH_LAG-3:0], word};
      if (recent_valid[PUBLISH_LAG-2]) aged_word <= recent_word[PUBLISH_LAG-2];
    end
    for (int k = PUBLISH_LAG - 2; k > 0; k--) recent_word[k] <= recent_word[k-1];
    recent_word[0] <= words_since_reset;
    if (word) words_since_reset <= words_since_reset + 1;

    if (!presetn) begin
      shadow_pam4 <= 1'b1;
      pending <= 1'b0;
    end
    if (!rst_n) begin
      pending <= 1'b0;
      epoch <= '0;
      active_pam4 <= 1'b1;
      nrz_second <= 1'b0;
      take_age <= AGE_MAX;
      words_since_reset <= 0;
      recent_valid <= '0;
      aged_word <= -1;
    end
    cycle <= cycle + 1;
  end

endmodule

bind tme_edc tme_edc_checker #(
    .P      (P),
    .NTAPS  (NTAPS),
    .ADC_W  (ADC_W),
    .COEF_W (COEF_W),
    .SPS    (SPS),
    .MAX_POS(MAX_POS),
    .BUILD  (BUILD)
) u_tme_edc_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .presetn  (presetn),
    .adc_data (adc_data),
    .adc_valid(adc_valid),
    .rx_bits  (rx_bits),
    .rx_valid (rx_valid),
    .paddr    (paddr),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pprot    (pprot),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .los      (los),
    .irq      (irq),
    .obs_early_valid  (obs_early_valid),
    .obs_early_samples(obs_early_samples),
    .obs_valid        (obs_valid),
    .obs_samples      (obs_samples),
    .obs_decisions    (obs_decisions),
    .obs_pam4         (obs_pam4)
);
