// Status of one tracker

interface pfh_tracker_status_if;
  import pfh_pkg::*;

  logic                   direct;
  seq_t                   next_seq;
  session_t               session;
  logic     [        4:0] open_gaps;
  logic     [QUOTA_W-1:0] held_blocks;
  logic                   busy;

  modport tracker(
      output direct,
      output next_seq,
      output session,
      output open_gaps,
      output held_blocks,
      output busy
  );
endinterface
