// Final decision of a head by one tracker

interface pfh_pop_if;
  import pfh_pkg::*;

  logic valid;
  src_t src;

  modport tracker(output valid, output src);
endinterface
