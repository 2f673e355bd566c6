// Recovery request from a gap controller

interface pfh_req_if;
  import pfh_pkg::*;

  logic     valid;
  logic     ready;
  session_t session;
  seq_t     first;
  logic [63:0] count;

  modport gap(output valid, input ready, output session, output first, output count);

  modport port(input valid, output ready, input session, input first, input count);
endinterface
