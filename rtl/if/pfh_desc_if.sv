// Packet descriptors from the header decoders to the trackers

interface pfh_desc_if #(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  // Oldest undecided packet of each source
  logic      [  NUM_SRC-1:0] head_valid;
  pkt_desc_t                 head        [  NUM_SRC];
  logic      [  NUM_SRC-1:0] tail_done;
  logic      [  NUM_SRC-1:0] frame_error;

  // Packet behind each head
  logic      [  NUM_SRC-1:0] next_valid;
  feed_t                     next_feed   [  NUM_SRC];
  cyc_t                      next_stamp  [  NUM_SRC];

  // Final decision of a head, one per feed and cycle
  logic      [NUM_FEEDS-1:0] pop_valid;
  src_t                      pop_src     [NUM_FEEDS];

  modport decoder(input pop_valid, input pop_src);

  modport tracker(
      input head_valid,
      input head,
      input tail_done,
      input frame_error,
      input next_valid,
      input next_feed,
      input next_stamp
  );
endinterface
