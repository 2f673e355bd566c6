// Head read port of one source, addressed to one feed

interface pfh_read_port_if;
  import pfh_pkg::*;

  logic                  valid;
  feed_t                 dest;
  logic  [  PATH_DW-1:0] data;
  logic  [PATH_NB_W-1:0] nbytes;
  logic                  first;
  logic                  last;
  logic                  error;

  modport fifo(
      output valid,
      output dest,
      output data,
      output nbytes,
      output first,
      output last,
      output error
  );
endinterface
