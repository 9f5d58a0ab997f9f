// Decoding result of one codeword at R = E + 60, with its error list held to R + 16.
interface tme_rsfec_result_if;
  import tme_rsfec_pkg::*;

  logic                                    valid;
  logic                                    correctable;
  logic [    ERRORS_W-1:0]                 errors;  // 0 when uncorrectable
  logic [BIT_ERRORS_W-1:0]                 bit_errors;  // 0 when uncorrectable
  logic                                    zero;
  logic [    OFFSET_W-1:0]                 offset;
  logic                                    list_select;  // which list holds the errors
  logic [        RS_T-1:0]                 list_valid;
  logic [        RS_T-1:0][POSITION_W-1:0] list_position;  // time index 0 to 543
  logic [        RS_T-1:0][     SYM_W-1:0] list_value;

  modport source(
      output valid,
      output correctable,
      output errors,
      output bit_errors,
      output zero,
      output offset,
      output list_select,
      output list_valid,
      output list_position,
      output list_value
  );
  modport sink(
      input valid,
      input correctable,
      input errors,
      input bit_errors,
      input zero,
      input offset,
      input list_select,
      input list_valid,
      input list_position,
      input list_value
  );
endinterface
