// PRBS training state and counters from the slicer.
interface tme_train_if;
  logic        locked;
  logic        training;
  logic        lock_event;  // lock decided this cycle
  logic        loss_event;  // loss of lock decided this cycle
  logic [31:0] prbs_errors;
  logic [31:0] prbs_bits;
  logic [ 2:0] search_point;  // point of the latest word
  logic [ 2:0] search_last;  // point that last locked
  logic [ 7:0] search_tried;
  logic        search_word;

  modport source(
      output locked,
      output training,
      output lock_event,
      output loss_event,
      output prbs_errors,
      output prbs_bits,
      output search_point,
      output search_last,
      output search_tried,
      output search_word
  );
  modport sink(
      input locked,
      input training,
      input lock_event,
      input loss_event,
      input prbs_errors,
      input prbs_bits,
      input search_point,
      input search_last,
      input search_tried,
      input search_word
  );
endinterface
