// Feed command queue

interface pfh_cmd_if;
  import pfh_pkg::*;

  logic valid;
  logic ready;
  cmd_t cmd;

  modport tracker(output valid, input ready, output cmd);

  modport sched(input valid, output ready, input cmd);
endinterface
