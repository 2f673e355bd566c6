// Tracker control of the reorder store, one per feed

interface pfh_store_ctl_if;
  import pfh_pkg::*;

  // Preallocated first block for the next stored packet
  logic handle_valid;
  blk_t handle;
  logic handle_take;

  // Packet link write in the held list
  logic link_valid;
  blk_t link_from;
  blk_t link_to;

  // Packet freed by the drain reader
  logic handback_valid;
  blk_t handback_handle;
  logic [QUOTA_W-1:0] handback_blocks;

  modport tracker(
      input handle_valid,
      input handle,
      output handle_take,
      output link_valid,
      output link_from,
      output link_to,
      input handback_valid,
      input handback_handle,
      input handback_blocks
  );

  modport store(
      output handle_valid,
      output handle,
      input handle_take,
      input link_valid,
      input link_from,
      input link_to,
      output handback_valid,
      output handback_handle,
      output handback_blocks
  );
endinterface
