// Proof stand-in for the branch metrics that passes a two-bit symbol label through the two stages.
module tme_mlse_metric
  import tme_mlse_pkg::*;
#(
    parameter  int ADC_W = 8,
    localparam int Y_W   = ADC_W + 4
) (
    input  logic                                           clk,
    input  logic        [   Y_W-1:0]                       symbol,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           pam4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [BANK_W-1:0]                       bank,
    input  logic        [ BANKS-1:0][ENTRIES-1:0][Y_W-1:0] banks,
    output branch_set_t                                    branch
);

  // The label mixes the symbol with entry 0 of the bank read in the same
  // cycle as the real metric reads it, so a wrong bank or a bank written
  // under a window shows in the decisions.
  logic [ENTRIES-1:0][Y_W-1:0] entry;
  logic [          1:0]        label_d;

  always_comb begin
    unique case (bank)
      2'd1: entry = banks[1];
      2'd2: entry = banks[2];
      default: entry = banks[0];
    endcase
  end

  always_ff @(posedge clk) begin
    label_d <= symbol[1:0] ^ entry[0][1:0];
  end

  always_ff @(posedge clk) begin
    branch <= '0;
    branch[0] <= BM_W'(label_d);
  end

endmodule
