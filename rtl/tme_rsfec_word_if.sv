// Aligned 32-symbol words from the gearbox, one codeword in 17 words.
interface tme_rsfec_word_if;
  import tme_rsfec_pkg::*;

  logic                valid;
  logic [ INDEX_W-1:0] index;  // 0 to 16 within the codeword
  logic [  WORD_W-1:0] data;  // symbol j in bits 10j+9 to 10j
  logic [OFFSET_W-1:0] offset;  // latched at word 0

  modport source(output valid, output index, output data, output offset);
  modport sink(input valid, input index, input data, input offset);
endinterface
