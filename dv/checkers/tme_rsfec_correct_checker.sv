// Buffer occupancy, result alignment and output order of the decoder's correction unit.
module tme_rsfec_correct_checker
  import tme_rsfec_pkg::*;
#(
    parameter  int P      = 100,
    localparam int ADDR_W = $clog2(buffer_depth(P))
) (
    input logic clk,
    input logic rst_n,

    input logic               word_valid,
    input logic [INDEX_W-1:0] word_index,

    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic              read_en,
    input logic [ADDR_W-1:0] read_addr,
    input logic              read_start,
    input logic              read_active,
    input logic [WORD_W-1:0] ram_data,

    input logic               data_active,
    input logic [INDEX_W-1:0] data_index,
    input logic               result_valid,

    input logic                out_valid,
    input logic [  WORD_W-1:0] out_data,
    input logic                out_first,
    input logic                out_last,
    input logic [ERRORS_W-1:0] out_errors,
    input logic                out_uncorrectable,
    input logic                status_valid
);

  localparam int DEPTH = buffer_depth(P);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(CW_WORDS - 1);
  localparam int MIDDLE_WORDS = CW_WORDS - 2;

  // The flag starts from its declaration so that a random start state
  // cannot arm the past-value checks before the first edge.
  // verilator lint_off PROCASSINIT
  logic               past_valid = 1'b0;  // a previous edge has been sampled
  // verilator lint_on PROCASSINIT
  logic [  DEPTH-1:0] unread_q;  // written and not read since
  logic [INDEX_W-1:0] last_index_q;
  logic               in_codeword_q;
  logic [ WORD_W-1:0] ram_data_q;

  // BUFFER OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      for (int address = 0; address < DEPTH; address++) begin
        if (write_en && write_addr == ADDR_W'(address)) begin
          unread_q[address] <= 1'b1;
        end else if (read_en && read_addr == ADDR_W'(address)) begin
          unread_q[address] <= 1'b0;
        end
      end
    end
  end

  a_write_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> !unread_q[write_addr])
  else $error("word written to buffer address %0d before it was read", write_addr);

  a_read_written_address :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> unread_q[read_addr])
  else $error("buffer address %0d read without a word written since its last read", read_addr);

  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_active)
  else $error("a codeword read started while the previous one was still being read");

  // INPUT WORD ORDER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_codeword_q <= 1'b0;
      last_index_q  <= '0;
    end else if (word_valid) begin
      in_codeword_q <= word_index != LAST_INDEX;
      last_index_q  <= word_index;
    end
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> (in_codeword_q ? word_index == last_index_q + INDEX_W'(1) : word_index == '0))
  else $error("word %0d arrived out of codeword order", word_index);

  // RESULT ALIGNMENT
  a_result_with_word_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid == (data_active && data_index == '0))
  else $error("the result and word 0 of its codeword left the buffer in different cycles");

  // NO CORRECTION OF AN UNCORRECTABLE CODEWORD
  always_ff @(posedge clk) begin
    ram_data_q <= ram_data;
  end

  a_uncorrectable_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_uncorrectable |-> out_data == ram_data_q && out_errors == '0)
  else $error("an uncorrectable codeword was changed on its way out");

  // OUTPUT ORDER
  a_codeword_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_first |-> ##1 (out_valid && !out_first && !out_last) [* MIDDLE_WORDS] ##1
      (out_valid && out_last && !out_first))
  else $error("a delivered codeword is not 17 consecutive words");

  a_word_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_first |-> past_valid && $past(
      out_valid && !out_last
  ))
  else $error("an output word without the words before it");

  a_framing_with_valid :
  assert property (@(posedge clk) (out_first || out_last) |-> out_valid)
  else $error("out_first or out_last without out_valid");

  a_status_steady :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_first |-> $stable(
      out_errors
  ) && $stable(
      out_uncorrectable
  ))
  else $error("the status changed inside a codeword");

  a_status_with_first :
  assert property (@(posedge clk) status_valid == out_first)
  else $error("status published outside the first output word");

  a_reset_cuts :
  assert property (@(posedge clk) !rst_n |-> !out_valid && !out_first && !out_last)
  else $error("output flags high while rst_n is low");

  always_ff @(posedge clk) past_valid <= 1'b1;

endmodule

bind tme_rsfec_correct tme_rsfec_correct_checker #(
    .P(P)
) u_correct_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .word_valid       (word.valid),
    .word_index       (word.index),
    .write_en         (word.valid),
    .write_addr       (write_addr_q),
    .read_en          (read_en),
    .read_addr        (read_addr_q),
    .read_start       (read_start),
    .read_active      (read_active_q),
    .ram_data         (ram_data),
    .data_active      (data_active_q),
    .data_index       (data_index_q),
    .result_valid     (result.valid),
    .out_valid        (out_valid),
    .out_data         (out_data),
    .out_first        (out_first),
    .out_last         (out_last),
    .out_errors       (out_errors),
    .out_uncorrectable(out_uncorrectable),
    .status_valid     (status.valid)
);
