// Control and status synthesis wrapper

module pfh_csr_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES,
    localparam int unsigned AXIL_AW      = 18
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    output cyc_t                                         cfg_cycle,
    input  logic         [     AXIL_AW-1:0]              s_axil_awaddr,
    input  logic                                         s_axil_awvalid,
    output logic                                         s_axil_awready,
    input  logic         [            31:0]              s_axil_wdata,
    input  logic         [             3:0]              s_axil_wstrb,
    input  logic                                         s_axil_wvalid,
    output logic                                         s_axil_wready,
    output logic         [             1:0]              s_axil_bresp,
    output logic                                         s_axil_bvalid,
    input  logic                                         s_axil_bready,
    input  logic         [     AXIL_AW-1:0]              s_axil_araddr,
    input  logic                                         s_axil_arvalid,
    output logic                                         s_axil_arready,
    output logic         [            31:0]              s_axil_rdata,
    output logic         [             1:0]              s_axil_rresp,
    output logic                                         s_axil_rvalid,
    input  logic                                         s_axil_rready,
    output feed_cfg_t    [   NUM_FEEDS-1:0]              cfg_feed,
    output slot_cfg_t    [ PROTO_SLOTS-1:0]              cfg_slot,
    output logic         [STEP_LIMIT_W-1:0]              cfg_step_limit,
    output logic                                         cfg_mt_wr_valid,
    output logic         [ MATCH_IDX_W-1:0]              cfg_mt_wr_index,
    output match_entry_t                                 cfg_mt_wr_entry,
    output logic                                         uc_valid,
    output logic         [     UADDR_W-1:0]              uc_addr,
    output uword_t                                       uc_data,
    output logic                                         jt_valid,
    output logic         [     JADDR_W-1:0]              jt_addr,
    output jt_entry_t                                    jt_data,
    input  logic         [ NUM_ENGINES-1:0]              wr_done,
    output logic         [ PROTO_SLOTS-1:0]              active_bank,
    input  logic         [   NUM_FEEDS-1:0]              pkt_busy,
    input  slot_t        [   NUM_FEEDS-1:0]              pkt_slot,
    input  logic         [   NUM_FEEDS-1:0]              pkt_bank,
    input  logic         [   NUM_FEEDS-1:0]              issue_valid,
    input  slot_t        [   NUM_FEEDS-1:0]              issue_slot,
    input  logic         [   NUM_FEEDS-1:0]              issue_bank,
    input  logic         [ NUM_ENGINES-1:0]              done_valid,
    input  slot_t        [ NUM_ENGINES-1:0]              done_slot,
    input  logic         [ NUM_ENGINES-1:0]              done_bank,
    input  logic         [   NUM_FEEDS-1:0]              status_feed_direct,
    input  logic         [   NUM_FEEDS-1:0]              status_feed_backlog,
    input  logic         [   NUM_FEEDS-1:0]              status_feed_flushing,
    input  seq_t         [   NUM_FEEDS-1:0]              status_next_seq,
    input  session_t     [   NUM_FEEDS-1:0]              status_session,
    input  logic         [   NUM_FEEDS-1:0][        4:0] status_open_gaps,
    input  logic         [   NUM_FEEDS-1:0][QUOTA_W-1:0] status_held_blocks,
    input  logic         [     QUOTA_W-1:0]              status_free_blocks,
    input  cnt_evt_t     [     NUM_SRC-1:0]              cnt_src_ingress,
    input  cnt_evt_t     [   NUM_FEEDS-1:0]              cnt_feed_tracker,
    input  cnt_evt_t     [   NUM_FEEDS-1:0]              cnt_src_tracker,
    input  src_t         [   NUM_FEEDS-1:0]              cnt_tracker_src,
    input  cnt_evt_t     [   NUM_FEEDS-1:0]              cnt_feed_output
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status ();
  pfh_cnt_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) cnt ();

  // Connect configuration outputs
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg_slot[slot] = cfg.slot[slot];
  end
  assign cfg_cycle         = cfg.cycle;
  assign cfg_step_limit    = cfg.step_limit;
  assign cfg_mt_wr_valid   = cfg.mt_wr_valid;
  assign cfg_mt_wr_index   = cfg.mt_wr_index;
  assign cfg_mt_wr_entry   = cfg.mt_wr_entry;

  // Connect microcode writes and bank use
  assign uc_valid          = ucode.uc_valid;
  assign uc_addr           = ucode.uc_addr;
  assign uc_data           = ucode.uc_data;
  assign jt_valid          = ucode.jt_valid;
  assign jt_addr           = ucode.jt_addr;
  assign jt_data           = ucode.jt_data;
  assign ucode.wr_done     = wr_done;
  assign active_bank       = ucode.active_bank;
  assign ucode.pkt_busy    = pkt_busy;
  assign ucode.pkt_bank    = pkt_bank;
  assign ucode.issue_valid = issue_valid;
  assign ucode.issue_bank  = issue_bank;
  assign ucode.done_valid  = done_valid;
  assign ucode.done_bank   = done_bank;
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    assign ucode.done_slot[engine] = done_slot[engine];
  end

  // Connect per-feed status and counters
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg_feed[feed]           = cfg.feed[feed];
    assign ucode.pkt_slot[feed]     = pkt_slot[feed];
    assign ucode.issue_slot[feed]   = issue_slot[feed];
    assign status.next_seq[feed]    = status_next_seq[feed];
    assign status.session[feed]     = status_session[feed];
    assign status.open_gaps[feed]   = status_open_gaps[feed];
    assign status.held_blocks[feed] = status_held_blocks[feed];
    assign cnt.feed_tracker[feed]   = cnt_feed_tracker[feed];
    assign cnt.src_tracker[feed]    = cnt_src_tracker[feed];
    assign cnt.tracker_src[feed]    = cnt_tracker_src[feed];
    assign cnt.feed_output[feed]    = cnt_feed_output[feed];
  end
  assign status.feed_direct   = status_feed_direct;
  assign status.feed_backlog  = status_feed_backlog;
  assign status.feed_flushing = status_feed_flushing;
  assign status.free_blocks   = status_free_blocks;
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
    assign cnt.src_ingress[src] = cnt_src_ingress[src];
  end

  pfh_csr #(
      .NUM_LINES   (NUM_LINES),
      .NUM_FEEDS   (NUM_FEEDS),
      .NUM_ENGINES (NUM_ENGINES),
      .STORE_BLOCKS(STORE_BLOCKS),
      .AXIL_AW     (AXIL_AW)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cfg           (cfg),
      .ucode         (ucode),
      .status        (status),
      .cnt           (cnt)
  );
endmodule
