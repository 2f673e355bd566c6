// Match table lookups from the filters

interface pfh_match_if #(
    parameter int unsigned NUM_LINES = 8
);
  import pfh_pkg::*;

  logic          [NUM_LINES-1:0] req_valid;
  logic          [         31:0] req_group  [NUM_LINES];
  logic          [         15:0] req_port   [NUM_LINES];
  logic          [NUM_LINES-1:0] resp_valid;
  match_result_t                 resp       [NUM_LINES];

  modport filter(input resp_valid, input resp);

  modport table_(input req_valid, input req_group, input req_port, output resp_valid, output resp);
endinterface
