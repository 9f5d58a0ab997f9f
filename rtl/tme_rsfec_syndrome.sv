// Syndromes and nonzero-symbol count of each codeword, one word per cycle.
module tme_rsfec_syndrome
  import tme_gf_pkg::*;
  import tme_rsfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tme_rsfec_word_if.sink   word,
    tme_rsfec_synd_if.source synd
);

  localparam int GROUPS = 4;  // partial sums per syndrome in the first stage
  localparam int GROUP_SYMBOLS = WORD_SYMBOLS / GROUPS;
  localparam int WORD_COUNT_W = $clog2(WORD_SYMBOLS + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  typedef logic [WORD_SYMBOLS-1:0][SYM_W-1:0] powers_t;

  // Symbol j of a word is weighted by alpha^(i (31 - j)) for syndrome i.
  function automatic powers_t symbol_powers(input int root);
    powers_t powers;
    for (int symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      powers[symbol] = gf_alpha_pow(root * (WORD_SYMBOLS - 1 - symbol));
    end
    return powers;
  endfunction

  logic [WORD_SYMBOLS-1:0][ SYM_W-1:0]            symbols;
  logic [WORD_SYMBOLS-1:0]                        nonzero;
  logic [WORD_COUNT_W-1:0]                        word_count;

  // first stage
  logic                                           part_valid_q;
  logic                                           part_first_q;
  logic                                           part_last_q;
  logic [    OFFSET_W-1:0]                        part_offset_q;
  logic [   RS_PARITY-1:0][GROUPS-1:0][SYM_W-1:0] part_q;
  logic [WORD_COUNT_W-1:0]                        part_count_q;

  // accumulator
  logic                                           acc_last_q;
  logic [    OFFSET_W-1:0]                        acc_offset_q;
  logic [   RS_PARITY-1:0][ SYM_W-1:0]            acc_q;
  logic [   NONZERO_W-1:0]                        acc_count_q;

  assign symbols = word.data;

  // WEIGHTED PARTIAL SUMS
  // The powers are localparams so that simulation runs the power loop once,
  // at elaboration, and not in every cycle.
  for (genvar root = 0; root < RS_PARITY; root++) begin : g_root
    localparam powers_t POWERS = symbol_powers(root);

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [SYM_W-1:0] partial;

      always_comb begin
        partial = '0;
        for (int member = 0; member < GROUP_SYMBOLS; member++) begin
          partial = partial ^
              gf_mul(symbols[group*GROUP_SYMBOLS+member], POWERS[group*GROUP_SYMBOLS+member]);
        end
      end

      always_ff @(posedge clk) begin
        if (word.valid) begin
          part_q[root][group] <= partial;
        end
      end
    end
  end

  // NONZERO SYMBOLS
  always_comb begin
    for (int symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      nonzero[symbol] = |symbols[symbol];
    end
  end
  assign word_count = WORD_COUNT_W'($countones(nonzero));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= word.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (word.valid) begin
      part_first_q  <= word.index == '0;
      part_last_q   <= word.index == LAST_INDEX;
      part_offset_q <= word.offset;
      part_count_q  <= word_count;
    end
  end

  // HORNER STEP
  for (genvar root = 0; root < RS_PARITY; root++) begin : g_horner
    localparam gf_t FEEDBACK = gf_alpha_pow(root * WORD_SYMBOLS);
    logic [SYM_W-1:0] folded;
    logic [SYM_W-1:0] word_sum;

    always_comb begin
      word_sum = '0;
      for (int group = 0; group < GROUPS; group++) begin
        word_sum = word_sum ^ part_q[root][group];
      end
    end
    assign folded = part_first_q ? word_sum : gf_mul(acc_q[root], FEEDBACK) ^ word_sum;

    always_ff @(posedge clk) begin
      if (part_valid_q) begin
        acc_q[root] <= folded;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      acc_count_q  <= (part_first_q ? '0 : acc_count_q) + NONZERO_W'(part_count_q);
      acc_offset_q <= part_offset_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_last_q <= 1'b0;
    end else begin
      acc_last_q <= part_valid_q && part_last_q;
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synd.valid <= 1'b0;
    end else begin
      synd.valid <= acc_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_last_q) begin
      synd.syndrome <= acc_q;
      synd.zero <= acc_count_q <= NONZERO_W'(RS_T);
      synd.offset <= acc_offset_q;
    end
  end

endmodule
