// Tracker to gap controller

interface pfh_gap_if;
  import pfh_pkg::*;

  logic req_valid;
  logic req_ready;
  logic resp_valid;

  modport tracker(output req_valid, input req_ready, input resp_valid);

  modport gap(input req_valid, output req_ready, output resp_valid);
endinterface
