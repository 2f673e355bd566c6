// Match table request of one line

interface pfh_match_req_if;
  logic        valid;
  logic [31:0] group;
  logic [15:0] port;

  modport filter(output valid, output group, output port);
endinterface
