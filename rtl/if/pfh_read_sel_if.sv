// Source read by one feed scheduler

interface pfh_read_sel_if;
  import pfh_pkg::*;

  logic valid;
  src_t src;
  logic ready;

  modport sched(output valid, output src, output ready);
endinterface
