// Verdicts from the trackers to the read queues of the sources

interface pfh_verdict_if #(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  logic     [NUM_FEEDS-1:0] valid;
  src_t                     src    [NUM_FEEDS];
  verdict_t                 verdict[NUM_FEEDS];

  // Read queue has room for one more verdict
  logic     [  NUM_SRC-1:0] room;

  modport tracker(input room);

  modport fifo(input valid, input src, input verdict);
endinterface
