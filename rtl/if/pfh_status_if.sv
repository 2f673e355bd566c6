// Status of the sequencing core and the store

interface pfh_status_if #(
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  logic     [NUM_FEEDS-1:0] feed_direct;
  logic     [NUM_FEEDS-1:0] feed_backlog;
  logic     [NUM_FEEDS-1:0] feed_flushing;
  seq_t                     next_seq      [NUM_FEEDS];
  session_t                 session       [NUM_FEEDS];
  logic     [          4:0] open_gaps     [NUM_FEEDS];
  logic     [  QUOTA_W-1:0] held_blocks   [NUM_FEEDS];
  logic     [  QUOTA_W-1:0] free_blocks;

  modport store(output free_blocks);
  modport reader(
      input feed_direct,
      input feed_backlog,
      input feed_flushing,
      input next_seq,
      input session,
      input open_gaps,
      input held_blocks,
      input free_blocks
  );
endinterface
