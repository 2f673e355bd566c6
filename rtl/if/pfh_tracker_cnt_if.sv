// Counter events of one tracker, per feed and per source of the decided packet

interface pfh_tracker_cnt_if;
  import pfh_pkg::*;

  cnt_evt_t feed_events;
  cnt_evt_t src_events;
  src_t     src;

  modport tracker(output feed_events, output src_events, output src);
endinterface
