// Error locator and evaluator of one codeword, presented for one cycle at E + 36.
interface tme_rsfec_key_if;
  import tme_rsfec_pkg::*;

  logic                           valid;
  logic [      RS_T:0][SYM_W-1:0] lambda;  // any nonzero scale
  logic [    RS_T-1:0][SYM_W-1:0] omega;  // S(x) lambda(x) mod x^30, same scale
  logic [LENGTH_W-1:0]            length;  // register length L
  logic                           synd_zero;  // every syndrome is zero
  logic                           zero;
  logic [OFFSET_W-1:0]            offset;
  logic                           solver;  // which solver took the codeword

  modport source(
      output valid,
      output lambda,
      output omega,
      output length,
      output synd_zero,
      output zero,
      output offset,
      output solver
  );
  modport sink(
      input valid,
      input lambda,
      input omega,
      input length,
      input synd_zero,
      input zero,
      input offset,
      input solver
  );
endinterface
