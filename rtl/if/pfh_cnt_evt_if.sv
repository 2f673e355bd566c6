// Counter events of one unit instance

interface pfh_cnt_evt_if;
  import pfh_pkg::*;

  cnt_evt_t events;

  modport src(output events);
endinterface
