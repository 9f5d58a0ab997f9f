// Syndromes of one codeword, presented for one cycle at E + 3.
interface tme_rsfec_synd_if;
  import tme_rsfec_pkg::*;

  logic                            valid;
  logic [RS_PARITY-1:0][SYM_W-1:0] syndrome;  // received word at alpha^i
  logic                            zero;  // 15 or fewer nonzero symbols
  logic [ OFFSET_W-1:0]            offset;

  modport source(output valid, output syndrome, output zero, output offset);
  modport sink(input valid, input syndrome, input zero, input offset);
endinterface
