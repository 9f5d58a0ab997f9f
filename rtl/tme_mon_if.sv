// Monitor counters of the slicer and their loads from the register block.
interface tme_mon_if;
  logic [ 3:0] count_load;  // PRBS_ERRORS, PRBS_BITS, PE_ERRORS, PE_BITS
  logic [31:0] count_value;
  logic [31:0] pe_errors;
  logic [31:0] pe_bits;

  modport source(input count_load, input count_value, output pe_errors, output pe_bits);
  modport sink(output count_load, output count_value, input pe_errors, input pe_bits);
endinterface
