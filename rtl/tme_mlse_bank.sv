// Table banks of the MLSE detector with their hold counts, current bank and epoch.
module tme_mlse_bank
  import tme_mlse_pkg::*;
#(
    parameter  int P      = 100,
    parameter  int ADC_W  = 8,
    parameter  int HOLD_W = 8,
    localparam int Y_W    = ADC_W + 4
) (
    input logic clk,
    input logic rst_n,

    tme_cfg_if.sink cfg,

    input logic                        in_valid,
    input logic                        in_flag,
    input logic                        in_block_start,
    input logic [tme_pkg::EPOCH_W-1:0] in_epoch,

    input logic                        table_valid,
    input logic [tme_pkg::EPOCH_W-1:0] table_epoch,
    input logic [     ENTRIES*Y_W-1:0] table_entry,
    input logic [                 2:0] table_point,

    input logic              release_valid,  // a word leaves the detector
    input logic [BANK_W-1:0] release_bank,

    output logic [ BANKS-1:0][ENTRIES-1:0][Y_W-1:0] banks,
    output logic [ BANKS-1:0][        2:0]          bank_point,      // start point of the table
    output logic [ BANKS-1:0]                       bank_published,  // not a reload
    output logic [BANK_W-1:0]                       word_bank,
    output logic                                    word_pam4,
    output logic                                    word_clear
);

  localparam tme_pkg::cfg_t RESET_CFG = tme_pkg::cfg_default(
      P, tme_pkg::MAX_NTAPS, ADC_W, 12, tme_pkg::MAX_POS_BUILT
  );

  function automatic logic [ENTRIES-1:0][Y_W-1:0] init_table(
      input logic [ENTRIES-1:0][tme_pkg::FIELD_W-1:0] fields);
    logic [ENTRIES-1:0][Y_W-1:0] result;
    for (int e = 0; e < ENTRIES; e++) begin
      result[e] = fields[e][Y_W-1:0];
    end
    return result;
  endfunction

  localparam logic [ENTRIES-1:0][Y_W-1:0] RESET_TABLE = init_table(RESET_CFG.table_init);

  logic [tme_pkg::EPOCH_W-1:0]             epoch_q;
  logic [tme_pkg::EPOCH_W-1:0]             epoch_now;
  logic [          BANK_W-1:0]             current_q;
  logic [          BANK_W-1:0]             block_bank_q;
  logic                                    pam4_q;
  logic [           BANKS-1:0][HOLD_W-1:0] hold_q;
  logic [           BANKS-1:0]             free;
  logic [           BANKS-1:0]             lowest_free;
  logic [          BANK_W-1:0]             lowest_index;
  logic                                    two_free;
  logic                                    flag;
  logic                                    reload;
  logic                                    publish;
  logic                                    write;
  logic [         ENTRIES-1:0][   Y_W-1:0] write_table;

  // WORD SETTINGS
  // The commit rule leaves a free bank for every reload. Were none free, the
  // flagged word would keep the current bank.
  assign flag = in_valid && in_flag;
  assign reload = flag && (cfg.active.reload_lvl || cfg.active.mod_change) && (free != '0);
  assign epoch_now = flag ? in_epoch : epoch_q;
  assign word_pam4 = flag ? cfg.active.pam4 : pam4_q;
  assign word_clear = flag && cfg.active.mod_change;

  always_comb begin
    if (reload) begin
      word_bank = lowest_index;
    end else if (in_block_start) begin
      word_bank = current_q;
    end else begin
      word_bank = block_bank_q;
    end
  end

  // FREE BANKS
  // A word holds its bank from its arrival until its decisions leave. An
  // arriving word takes the current bank or the bank of its block start, both
  // already busy, so the arrivals of this cycle never free or take a free bank.
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      free[k] = (hold_q[k] == '0) && (current_q != BANK_W'(k));
    end
    lowest_free = free & ~(free - 1'b1);
    lowest_index = encode_state(STATES'(lowest_free));
    two_free = (free & (free - 1'b1)) != '0;
  end

  // WRITE
  // A publish of an older epoch is dropped, and so is every publish in the
  // cycle of a flagged word, which already belongs to the new epoch.
  assign publish = table_valid && (table_epoch == epoch_now) && two_free && !reload;
  assign write = reload || publish;
  assign write_table = reload ? init_table(cfg.active.table_init) : table_entry;

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    if (k == 0) begin : g_reset
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          banks[k] <= RESET_TABLE;
        end else if (write && lowest_free[k]) begin
          banks[k] <= write_table;
        end
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        if (write && lowest_free[k]) begin
          banks[k] <= write_table;
        end
      end
    end
  end

  // POINT OF EACH TABLE
  // A reload is no start point's table. It keeps the index of the bank it
  // replaces, as the FFE keeps its point at a reload.
  logic [2:0] current_point;
  logic [2:0] write_point;

  always_comb begin
    unique case (current_q)
      2'd1: current_point = bank_point[1];
      2'd2: current_point = bank_point[2];
      default: current_point = bank_point[0];
    endcase
  end

  assign write_point = reload ? current_point : table_point;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_point <= '0;
      bank_published <= '0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        if (write && lowest_free[k]) begin
          bank_point[k] <= write_point;
          bank_published[k] <= !reload;
        end
      end
    end
  end

  // HOLD COUNTS AND CURRENT BANK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
      current_q <= '0;
      block_bank_q <= '0;
      pam4_q <= RESET_CFG.pam4;
      hold_q <= '0;
    end else begin
      epoch_q <= epoch_now;
      pam4_q  <= word_pam4;
      if (write) begin
        current_q <= lowest_index;
      end
      if (in_valid && in_block_start) begin
        block_bank_q <= word_bank;
      end
      for (int k = 0; k < BANKS; k++) begin
        hold_q[k] <= hold_q[k] + HOLD_W'(in_valid && (word_bank == BANK_W'(k)))
            - HOLD_W'(release_valid && (release_bank == BANK_W'(k)));
      end
    end
  end

endmodule
