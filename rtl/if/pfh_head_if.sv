// Oldest undecided packet of one source

interface pfh_head_if;
  import pfh_pkg::*;

  logic      valid;
  pkt_desc_t desc;
  logic      tail_done;
  logic      frame_error;

  modport decoder(output valid, output desc, output tail_done, output frame_error);
endinterface
