// Counter events

interface pfh_cnt_if #(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  // Ingress events per source
  cnt_evt_t src_ingress [  NUM_SRC];

  // Tracker and gap controller events per feed, and per source of the decided packet
  cnt_evt_t feed_tracker[NUM_FEEDS];
  cnt_evt_t src_tracker [NUM_FEEDS];
  src_t     tracker_src [NUM_FEEDS];

  // Records leaving, per feed
  cnt_evt_t feed_output [NUM_FEEDS];

  modport output_(output feed_output);
  modport counters(
      input src_ingress,
      input feed_tracker,
      input src_tracker,
      input tracker_src,
      input feed_output
  );
endinterface
