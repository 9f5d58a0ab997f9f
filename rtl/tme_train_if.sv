// PRBS training state and counters from the slicer.
interface tme_train_if;
  logic        locked;
  logic        training;
  logic        lock_event;  // lock decided this cycle
  logic        loss_event;  // loss of lock decided this cycle
  logic [31:0] prbs_errors;
  logic [31:0] prbs_bits;

  modport source(
      output locked,
      output training,
      output lock_event,
      output loss_event,
      output prbs_errors,
      output prbs_bits
  );
  modport sink(
      input locked,
      input training,
      input lock_event,
      input loss_event,
      input prbs_errors,
      input prbs_bits
  );
endinterface
