// Constants, types and window arithmetic of the MLSE detector.
package tme_mlse_pkg;

  // TRELLIS
  localparam int STATES = 4;
  localparam int ENTRIES = STATES * STATES;  // table entry 4*i+j is branch i -> j
  localparam int SYMBOL_W = 2;
  localparam int PM_W = 12;
  localparam int BM_W = 10;
  localparam logic [BM_W-1:0] BM_MAX = '1;
  localparam logic [STATES-1:0] PAM4_STATES = 4'b1111;
  localparam logic [STATES-1:0] NRZ_STATES = 4'b1001;

  // TABLE BANKS
  localparam int BANKS = 3;
  localparam int BANK_W = 2;

  typedef logic [PM_W-1:0] metric_t;
  typedef metric_t [STATES-1:0] metric_set_t;
  typedef logic [BM_W-1:0] branch_t;
  typedef branch_t [ENTRIES-1:0] branch_set_t;
  typedef logic [SYMBOL_W-1:0] symbol_t;

  // WINDOW ARITHMETIC
  function automatic int window_length(input int block, input int acq, input int tb);
    return acq + block + tb;
  endfunction

  // Words that must follow a word before its last window is complete
  function automatic int wait_words(input int p, input int tb);
    return 1 + (tb - 1) / p;
  endfunction

  // Words between the word of lane r's block and the word that completes its window
  function automatic int lane_lag(input int lane, input int p, input int block, input int tb);
    return (lane * block + block + tb - 1) / p;
  endfunction

  function automatic logic [STATES-1:0] active_states(input logic pam4);
    return pam4 ? PAM4_STATES : NRZ_STATES;
  endfunction

  // LOWEST METRIC
  // One-hot pick of the lowest active value, the lowest index on a tie. The
  // six pairs are compared at once, each by one comparator, so that the pick
  // is two gate levels past the comparators.
  function automatic logic [STATES-1:0] pick_lowest(input metric_set_t value,
                                                    input logic [STATES-1:0] active);
    logic [STATES-1:0][STATES-1:0] first_wins;  // [i][other], for i below other
    logic [STATES-1:0]             pick;
    first_wins = '0;
    for (int i = 0; i < STATES; i++) begin
      for (int other = i + 1; other < STATES; other++) begin
        first_wins[i][other] = value[i] <= value[other];
      end
    end
    for (int i = 0; i < STATES; i++) begin
      pick[i] = active[i];
      for (int other = 0; other < STATES; other++) begin
        if (other < i) begin
          pick[i] &= !active[other] || !first_wins[other][i];
        end else if (other > i) begin
          pick[i] &= !active[other] || first_wins[i][other];
        end
      end
    end
    return pick;
  endfunction

  function automatic symbol_t encode_state(input logic [STATES-1:0] one_hot);
    symbol_t state;
    state = '0;
    for (int i = 0; i < STATES; i++) begin
      if (one_hot[i]) state |= SYMBOL_W'(i);
    end
    return state;
  endfunction

endpackage
