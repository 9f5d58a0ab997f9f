// Loop state from the lock detector, and the hold condition.
interface tme_cdr_state_if;
  logic acq;  // state ACQ in this cycle
  logic held;  // the loop is held in this cycle
  logic escape;  // half-UI escape in this cycle

  modport source(output acq, output held, output escape);
  modport sink(input acq, input held, input escape);
endinterface
