// Configuration from the CSR block

interface pfh_cfg_if #(
    parameter int unsigned NUM_FEEDS = 4
);
  import pfh_pkg::*;

  feed_cfg_t                       feed        [  NUM_FEEDS];
  slot_cfg_t                       slot        [PROTO_SLOTS];
  logic         [STEP_LIMIT_W-1:0] step_limit;

  // Free-running cycle count shared by every deadline and stamp
  cyc_t                            cycle;

  // Match table entry write
  logic                            mt_wr_valid;
  logic         [ MATCH_IDX_W-1:0] mt_wr_index;
  match_entry_t                    mt_wr_entry;

  modport csr(
      output feed,
      output slot,
      output step_limit,
      output cycle,
      output mt_wr_valid,
      output mt_wr_index,
      output mt_wr_entry
  );

  modport unit(
      input feed,
      input slot,
      input step_limit,
      input cycle,
      input mt_wr_valid,
      input mt_wr_index,
      input mt_wr_entry
  );
endinterface
