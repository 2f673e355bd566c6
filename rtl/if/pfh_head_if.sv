// Oldest undecided packet of one source

interface pfh_head_if;
  import pfh_pkg::*;

  logic      valid;
  pkt_desc_t desc;
  logic      tail_done;
  logic      frame_error;

  // Packet behind the head, once its header is complete
  logic      next_valid;
  feed_t     next_feed;
  cyc_t      next_stamp;

  modport decoder(
      output valid,
      output desc,
      output tail_done,
      output frame_error,
      output next_valid,
      output next_feed,
      output next_stamp
  );
endinterface
