// A word of samples or symbols with its tag.
interface tme_word_if #(
    parameter int LANES  = 8,
    parameter int LANE_W = 8
);
  logic                             valid;
  tme_pkg::tag_t                    tag;
  logic          [LANES*LANE_W-1:0] data;

  modport source(output valid, output tag, output data);
  modport sink(input valid, input tag, input data);
endinterface
