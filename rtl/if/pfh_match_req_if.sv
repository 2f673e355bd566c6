// Match table lookup of one line

interface pfh_match_req_if;
  import pfh_pkg::*;

  logic                 valid;
  logic          [31:0] group;
  logic          [15:0] port;
  logic                 resp_valid;
  match_result_t        resp;

  modport filter(output valid, output group, output port, input resp_valid, input resp);
endinterface
