// Active configuration and word sequencing from the register block.
interface tme_cfg_if;
  tme_pkg::cfg_t                        active;
  logic                                 freeze;
  logic                                 dd_now;  // CTRL.DD_NOW written the cycle before
  logic                                 take;  // the word at adc_data takes a commit
  logic                                 block_start;  // the word at adc_data starts a block
  logic                                 block_end;
  logic          [tme_pkg::EPOCH_W-1:0] epoch;  // epoch of the word at adc_data

  modport source(
      output active,
      output freeze,
      output dd_now,
      output take,
      output block_start,
      output block_end,
      output epoch
  );
  modport sink(
      input active,
      input freeze,
      input dd_now,
      input take,
      input block_start,
      input block_end,
      input epoch
  );
endinterface
