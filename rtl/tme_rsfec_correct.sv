// Codeword buffer, error correction and output of the decoder.
module tme_rsfec_correct
  import tme_rsfec_pkg::*;
#(
    parameter int P = 100
) (
    input logic clk,
    input logic rst_n,

    tme_rsfec_cfg_if.sink     cfg,
    tme_rsfec_word_if.sink    word,
    tme_rsfec_result_if.sink  result,
    tme_rsfec_lock_if.correct lock,

    output logic                out_valid,
    output logic [  WORD_W-1:0] out_data,
    output logic                out_first,
    output logic                out_last,
    output logic [ERRORS_W-1:0] out_errors,
    output logic                out_uncorrectable,

    tme_rsfec_status_if.source status
);

  localparam int DEPTH = buffer_depth(P);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RAM_LATENCY = 1;
  localparam int OUTPUT_STAGES = 1;
  // Cycles from E to the read of word 0, so that word 0 leaves the RAM in R
  // and the output register in O.
  localparam int READ_START = AT_OUTPUT - OUTPUT_STAGES - RAM_LATENCY;
  localparam int SYMBOL_INDEX_W = $clog2(WORD_SYMBOLS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);

  if (READ_START + RAM_LATENCY != AT_RESULT) begin : g_bad_timing
    $error("word 0 must leave the buffer in the result cycle");
  end

  logic                               word_end;
  logic                               read_start;
  logic                               read_en;
  logic                               read_done;
  logic [      ADDR_W-1:0]            write_addr_q;
  logic [      ADDR_W-1:0]            read_addr_q;
  logic [  READ_START-1:0]            pending_q;  // E of each codeword, delayed
  logic                               read_active_q;
  logic [     INDEX_W-1:0]            read_index_q;
  logic                               data_active_q;
  logic [     INDEX_W-1:0]            data_index_q;
  logic [      WORD_W-1:0]            ram_data;

  logic                               first_word;
  logic                               deliver;
  logic                               apply;
  logic                               deliver_q;
  logic                               apply_q;
  logic                               uncorrectable_q;
  logic [    ERRORS_W-1:0]            errors_q;
  logic [        RS_T-1:0]            in_word;
  logic [WORD_SYMBOLS-1:0][SYM_W-1:0] error_mask;

  logic                               out_valid_q;
  logic                               out_first_q;
  logic                               out_last_q;
  logic [      WORD_W-1:0]            out_data_q;
  logic [    ERRORS_W-1:0]            out_errors_q;
  logic                               out_uncorrectable_q;
  logic [BIT_ERRORS_W-1:0]            out_bit_errors_q;

  // BUFFER WRITE
  // Codewords arrive whole, so the words of one codeword sit at consecutive
  // addresses and the reads follow the writes in the same order.
  assign word_end = word.valid & (word.index == LAST_INDEX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (word.valid) begin
      write_addr_q <= write_addr_q + ADDR_W'(1);
    end
  end

  // READ SCHEDULE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[READ_START-2:0], word_end};
    end
  end

  assign read_start = pending_q[READ_START-1];
  assign read_en = read_start | read_active_q;
  assign read_done = read_active_q & (read_index_q == LAST_INDEX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_index_q  <= '0;
      read_addr_q   <= '0;
    end else begin
      if (read_start) begin
        read_active_q <= 1'b1;
      end else if (read_done) begin
        read_active_q <= 1'b0;
      end
      if (read_en) begin
        read_index_q <= read_done ? '0 : read_index_q + INDEX_W'(1);
        read_addr_q  <= read_addr_q + ADDR_W'(1);
      end
    end
  end

  tme_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (word.valid),
      .wr_addr(write_addr_q),
      .wr_data(word.data),
      .rd_en  (read_en),
      .rd_addr(read_addr_q),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_active_q <= 1'b0;
      data_index_q  <= '0;
    end else begin
      data_active_q <= read_en;
      data_index_q  <= read_index_q;
    end
  end

  // CODEWORD RESULT
  // Word 0 leaves the buffer in R, so it takes the result straight from the
  // interface and the later words take the copy made in R.
  assign first_word = data_active_q & (data_index_q == '0);
  assign deliver = first_word ? lock.deliver : deliver_q;
  assign apply = first_word ? (result.correctable & cfg.correct_en) : apply_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_q <= 1'b0;
      apply_q <= 1'b0;
      uncorrectable_q <= 1'b0;
      errors_q <= '0;
    end else if (first_word) begin
      deliver_q <= lock.deliver;
      apply_q <= result.correctable & cfg.correct_en;
      uncorrectable_q <= ~result.correctable;
      errors_q <= result.errors;
    end
  end

  // ERROR MASK
  // The word of a position is its upper bits and the symbol its lower five.
  always_comb begin
    for (int entry = 0; entry < RS_T; entry++) begin
      in_word[entry] = result.list_valid[entry]
          & (result.list_position[entry][POSITION_W-1:SYMBOL_INDEX_W] == data_index_q);
    end
  end

  always_comb begin
    error_mask = '0;
    for (int symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      for (int entry = 0; entry < RS_T; entry++) begin
        if (in_word[entry] && (result.list_position[entry][SYMBOL_INDEX_W-1:0] == SYMBOL_INDEX_W'(symbol))) begin
          error_mask[symbol] = error_mask[symbol] | result.list_value[entry];
        end
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= data_active_q & deliver;
      out_first_q <= first_word & lock.deliver;
      out_last_q  <= data_active_q & deliver & (data_index_q == LAST_INDEX);
    end
  end

  always_ff @(posedge clk) begin
    if (data_active_q) begin
      out_data_q <= ram_data ^ (apply ? error_mask : '0);
      out_errors_q <= first_word ? result.errors : errors_q;
      out_uncorrectable_q <= first_word ? ~result.correctable : uncorrectable_q;
    end
  end

  always_ff @(posedge clk) begin
    if (first_word) begin
      out_bit_errors_q <= result.bit_errors;
    end
  end

  // PORTS
  // The valid and framing flags drop in the first cycle of rst_n, which cuts
  // a codeword in mid-output before the registers clear.
  assign out_valid = out_valid_q & rst_n;
  assign out_first = out_first_q & rst_n;
  assign out_last = out_last_q & rst_n;
  assign out_data = out_data_q;
  assign out_errors = out_errors_q;
  assign out_uncorrectable = out_uncorrectable_q;

  assign status.valid = out_first;
  assign status.uncorrectable = out_uncorrectable_q;
  assign status.errors = out_errors_q;
  assign status.bit_errors = out_bit_errors_q;

endmodule
