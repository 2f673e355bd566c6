// Source read ports to the feed schedulers

interface pfh_feedpath_if #(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  // Head read of each source, addressed to one feed
  logic  [  NUM_SRC-1:0] valid;
  feed_t                 dest      [  NUM_SRC];
  logic  [  PATH_DW-1:0] data      [  NUM_SRC];
  logic  [PATH_NB_W-1:0] nbytes    [  NUM_SRC];
  logic  [  NUM_SRC-1:0] first;
  logic  [  NUM_SRC-1:0] last;
  logic  [  NUM_SRC-1:0] error;

  // Source each scheduler is reading
  logic  [NUM_FEEDS-1:0] sel_valid;
  src_t                  sel_src   [NUM_FEEDS];
  logic  [NUM_FEEDS-1:0] ready;

  modport fifo(input sel_valid, input sel_src, input ready);

  modport sched(
      input valid,
      input dest,
      input data,
      input nbytes,
      input first,
      input last,
      input error
  );
endinterface
