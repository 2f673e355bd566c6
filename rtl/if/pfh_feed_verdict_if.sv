// Verdict of one tracker to the read queue of a source

interface pfh_feed_verdict_if;
  import pfh_pkg::*;

  logic     valid;
  src_t     src;
  verdict_t verdict;

  modport tracker(output valid, output src, output verdict);
endinterface
