// Status of a delivered codeword in its first output cycle O.
interface tme_rsfec_status_if;
  import tme_rsfec_pkg::*;

  logic                    valid;
  logic                    uncorrectable;
  logic [    ERRORS_W-1:0] errors;
  logic [BIT_ERRORS_W-1:0] bit_errors;

  modport source(output valid, output uncorrectable, output errors, output bit_errors);
  modport sink(input valid, input uncorrectable, input errors, input bit_errors);
endinterface
