// Lock state to the gearbox, the output and the register block.
interface tme_rsfec_lock_if;
  import tme_rsfec_pkg::*;

  lock_state_t                state;  // registered, from R + 1
  logic        [OFFSET_W-1:0] target;
  logic                       deliver;  // in R, the codeword is decoded in lock
  logic                       lock;
  logic                       lock_event;  // first cycle of lock high
  logic                       lost_event;  // first cycle of lock low after a loss
  logic        [OFFSET_W-1:0] status_offset;

  modport source(
      output state,
      output target,
      output deliver,
      output lock,
      output lock_event,
      output lost_event,
      output status_offset
  );
  modport align(input state, input target);
  modport correct(input deliver);
  modport csr(input state, input lock, input lock_event, input lost_event, input status_offset);
endinterface
