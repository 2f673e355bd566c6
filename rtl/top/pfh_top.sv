// Pigeonhole-FH top level

module pfh_top
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    parameter int unsigned AXIL_AW     = 18
) (
    input logic clk,
    input logic rst_n,

    // Line ports
    input  logic [NUM_LINES-1:0][LINE_DW-1:0] s_line_tdata,
    input  logic [NUM_LINES-1:0][LINE_KW-1:0] s_line_tkeep,
    input  logic [NUM_LINES-1:0]              s_line_tlast,
    input  logic [NUM_LINES-1:0]              s_line_tuser,
    input  logic [NUM_LINES-1:0]              s_line_tvalid,
    output logic [NUM_LINES-1:0]              s_line_tready,

    // Time of day
    input logic [TIME_W-1:0] ptp_tod,

    // Normalized records
    output logic [REC_W-1:0] m_rec_tdata,
    output logic             m_rec_tvalid,
    input  logic             m_rec_tready,

    // Recovery requests
    output logic [LINE_DW-1:0] m_req_tdata,
    output logic               m_req_tlast,
    output logic               m_req_tvalid,
    input  logic               m_req_tready,

    // Recovered packets
    input  logic [LINE_DW-1:0] s_rcv_tdata,
    input  logic [LINE_KW-1:0] s_rcv_tkeep,
    input  logic               s_rcv_tlast,
    input  logic               s_rcv_tuser,
    input  logic               s_rcv_tvalid,
    output logic               s_rcv_tready,

    // Configuration and status
    input  logic [AXIL_AW-1:0] s_axil_awaddr,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [       31:0] s_axil_wdata,
    input  logic [        3:0] s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [        1:0] s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [AXIL_AW-1:0] s_axil_araddr,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [       31:0] s_axil_rdata,
    output logic [        1:0] s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready
);

  localparam int unsigned NUM_SRC = NUM_LINES + 1;
  localparam int unsigned RCV_SRC = NUM_LINES;
  localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES;

  // Shared buses. Units only read them, because an output modport makes every instance a driver
  // of the whole array. Each instance drives its own link below, and the links are gathered here.
  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();
  pfh_cnt_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) cnt ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status ();
  pfh_match_if #(.NUM_LINES(NUM_LINES)) match ();
  pfh_desc_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) desc ();
  pfh_verdict_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) verdicts ();
  pfh_feedpath_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) feedpath ();

  // Per-line links
  pfh_match_req_if match_req[NUM_LINES] ();

  // Per-source links
  pfh_ingress_if ingress[NUM_SRC] ();
  pfh_path_if store_wr[NUM_SRC] ();
  pfh_head_if heads[NUM_SRC] ();
  pfh_verdict_room_if verdict_room[NUM_SRC] ();
  pfh_read_port_if read_port[NUM_SRC] ();
  pfh_cnt_evt_if ingress_events[NUM_SRC] ();

  // Per-feed links
  pfh_cmd_if commands[NUM_FEEDS] ();
  pfh_store_ctl_if store_ctl[NUM_FEEDS] ();
  pfh_gap_if gap[NUM_FEEDS] ();
  pfh_drain_if drain[NUM_FEEDS] ();
  pfh_path_if drain_data[NUM_FEEDS] ();
  pfh_path_if framer_in[NUM_FEEDS] ();
  pfh_end_if end_rep[NUM_FEEDS] ();
  pfh_msg_if framed[NUM_FEEDS] ();
  pfh_ins_if inserted[NUM_FEEDS] ();
  pfh_req_if recovery_req[NUM_FEEDS] ();
  pfh_pop_if desc_pop[NUM_FEEDS] ();
  pfh_feed_verdict_if feed_verdict[NUM_FEEDS] ();
  pfh_read_sel_if read_sel[NUM_FEEDS] ();
  pfh_backlog_if backlog[NUM_FEEDS] ();
  pfh_tracker_status_if tracker_status[NUM_FEEDS] ();
  pfh_tracker_cnt_if tracker_events[NUM_FEEDS] ();
  pfh_bank_use_if bank_use[NUM_FEEDS] ();
  pfh_flush_if flush[NUM_FEEDS] ();

  // Per-engine links
  pfh_msg_if engine_msg[NUM_ENGINES] ();
  pfh_res_if engine_res[NUM_ENGINES] ();
  pfh_engine_done_if engine_done[NUM_ENGINES] ();

  // Gather line lookups
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_bus
    assign match.req_valid[line]      = match_req[line].valid;
    assign match.req_group[line]      = match_req[line].group;
    assign match.req_port[line]       = match_req[line].port;
    assign match_req[line].resp_valid = match.resp_valid[line];
    assign match_req[line].resp       = match.resp[line];
  end

  // Gather source heads, verdict room, read ports and ingress events
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_source_bus
    assign desc.head_valid[src]  = heads[src].valid;
    assign desc.head[src]        = heads[src].desc;
    assign desc.tail_done[src]   = heads[src].tail_done;
    assign desc.frame_error[src] = heads[src].frame_error;
    assign desc.next_valid[src]  = heads[src].next_valid;
    assign desc.next_feed[src]   = heads[src].next_feed;
    assign desc.next_stamp[src]  = heads[src].next_stamp;
    assign verdicts.room[src]    = verdict_room[src].room;
    assign feedpath.valid[src]   = read_port[src].valid;
    assign feedpath.dest[src]    = read_port[src].dest;
    assign feedpath.data[src]    = read_port[src].data;
    assign feedpath.nbytes[src]  = read_port[src].nbytes;
    assign feedpath.first[src]   = read_port[src].first;
    assign feedpath.last[src]    = read_port[src].last;
    assign feedpath.error[src]   = read_port[src].error;
    assign cnt.src_ingress[src]  = ingress_events[src].events;
  end

  // Gather tracker, scheduler and framer outputs
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed_bus
    assign desc.pop_valid[feed]      = desc_pop[feed].valid;
    assign desc.pop_src[feed]        = desc_pop[feed].src;
    assign verdicts.valid[feed]      = feed_verdict[feed].valid;
    assign verdicts.src[feed]        = feed_verdict[feed].src;
    assign verdicts.verdict[feed]    = feed_verdict[feed].verdict;
    assign feedpath.sel_valid[feed]  = read_sel[feed].valid;
    assign feedpath.sel_src[feed]    = read_sel[feed].src;
    assign feedpath.ready[feed]      = read_sel[feed].ready;
    assign status.feed_direct[feed]  = tracker_status[feed].direct;
    assign status.next_seq[feed]     = tracker_status[feed].next_seq;
    assign status.session[feed]      = tracker_status[feed].session;
    assign status.open_gaps[feed]    = tracker_status[feed].open_gaps;
    assign status.held_blocks[feed]  = tracker_status[feed].held_blocks;
    assign status.feed_backlog[feed] = backlog[feed].pending;
    assign flush[feed].tracker_busy  = tracker_status[feed].busy;
    assign flush[feed].sched_busy    = backlog[feed].busy;
    assign cnt.feed_tracker[feed]    = tracker_events[feed].feed_events;
    assign cnt.src_tracker[feed]     = tracker_events[feed].src_events;
    assign cnt.tracker_src[feed]     = tracker_events[feed].src;
    assign ucode.pkt_busy[feed]      = bank_use[feed].pkt_busy;
    assign ucode.pkt_slot[feed]      = bank_use[feed].pkt_slot;
    assign ucode.pkt_bank[feed]      = bank_use[feed].pkt_bank;
    assign ucode.issue_valid[feed]   = bank_use[feed].issue_valid;
    assign ucode.issue_slot[feed]    = bank_use[feed].issue_slot;
    assign ucode.issue_bank[feed]    = bank_use[feed].issue_bank;
  end

  // Gather engine completions
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_bus
    assign ucode.wr_done[engine]    = engine_done[engine].wr_done;
    assign ucode.done_valid[engine] = engine_done[engine].done_valid;
    assign ucode.done_slot[engine]  = engine_done[engine].done_slot;
    assign ucode.done_bank[engine]  = engine_done[engine].done_bank;
  end

  // Handshake outputs, held low while rst_n is low
  logic [NUM_LINES-1:0] line_tready;
  logic                 rcv_tready;
  logic                 rec_tvalid;
  logic                 req_tvalid;
  logic                 axil_awready;
  logic                 axil_wready;
  logic                 axil_bvalid;
  logic                 axil_arready;
  logic                 axil_rvalid;

  // Gate the registered handshakes with the reset, so they are low from the first cycle of reset
  assign s_line_tready  = line_tready & {NUM_LINES{rst_n}};
  assign s_rcv_tready   = rcv_tready & rst_n;
  assign m_rec_tvalid   = rec_tvalid & rst_n;
  assign m_req_tvalid   = req_tvalid & rst_n;
  assign s_axil_awready = axil_awready & rst_n;
  assign s_axil_wready  = axil_wready & rst_n;
  assign s_axil_bvalid  = axil_bvalid & rst_n;
  assign s_axil_arready = axil_arready & rst_n;
  assign s_axil_rvalid  = axil_rvalid & rst_n;

  // Control and status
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
      .s_axil_awready(axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cfg           (cfg),
      .ucode         (ucode),
      .status        (status),
      .cnt           (cnt)
  );

  pfh_match_table #(
      .NUM_LINES(NUM_LINES),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_match_table (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .match(match)
  );

  // Line front ends
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    pfh_ingress_filter u_filter (
        .clk      (clk),
        .rst_n    (rst_n),
        .s_tdata  (s_line_tdata[line]),
        .s_tkeep  (s_line_tkeep[line]),
        .s_tlast  (s_line_tlast[line]),
        .s_tuser  (s_line_tuser[line]),
        .s_tvalid (s_line_tvalid[line]),
        .s_tready (line_tready[line]),
        .ptp_tod  (ptp_tod),
        .cfg      (cfg),
        .match_req(match_req[line]),
        .out      (ingress[line]),
        .cnt      (ingress_events[line])
    );

    pfh_line_fifo #(
        .NUM_SRC  (NUM_SRC),
        .NUM_FEEDS(NUM_FEEDS)
    ) u_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .src_index   (src_t'(line)),
        .in          (ingress[line]),
        .verdict     (verdicts),
        .verdict_room(verdict_room[line]),
        .feedpath    (feedpath),
        .read_port   (read_port[line]),
        .store_wr    (store_wr[line])
    );

    pfh_hdr_decoder #(
        .NUM_SRC  (NUM_SRC),
        .NUM_FEEDS(NUM_FEEDS),
        .RECOVERY (1'b0)
    ) u_decoder (
        .clk  (clk),
        .rst_n(rst_n),
        .src  (src_t'(line)),
        .in   (ingress[line]),
        .cfg  (cfg),
        .desc (desc),
        .head (heads[line])
    );
  end

  // Recovery input
  pfh_rcv_ingress #(
      .NUM_FEEDS(NUM_FEEDS)
  ) u_rcv_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tdata (s_rcv_tdata),
      .s_tkeep (s_rcv_tkeep),
      .s_tlast (s_rcv_tlast),
      .s_tuser (s_rcv_tuser),
      .s_tvalid(s_rcv_tvalid),
      .s_tready(rcv_tready),
      .ptp_tod (ptp_tod),
      .out     (ingress[RCV_SRC]),
      .cnt     (ingress_events[RCV_SRC])
  );

  pfh_line_fifo #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_rcv_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_index   (src_t'(RCV_SRC)),
      .in          (ingress[RCV_SRC]),
      .verdict     (verdicts),
      .verdict_room(verdict_room[RCV_SRC]),
      .feedpath    (feedpath),
      .read_port   (read_port[RCV_SRC]),
      .store_wr    (store_wr[RCV_SRC])
  );

  pfh_hdr_decoder #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS),
      .RECOVERY (1'b1)
  ) u_rcv_decoder (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src_t'(RCV_SRC)),
      .in   (ingress[RCV_SRC]),
      .cfg  (cfg),
      .desc (desc),
      .head (heads[RCV_SRC])
  );

  // Sequencing core and feed path
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    pfh_seq_tracker #(
        .NUM_SRC     (NUM_SRC),
        .STORE_BLOCKS(STORE_BLOCKS)
    ) u_tracker (
        .clk         (clk),
        .rst_n       (rst_n),
        .feed_index  (feed_t'(feed)),
        .fcfg        (cfg.feed[feed]),
        .cycle       (cfg.cycle),
        .desc        (desc),
        .desc_pop    (desc_pop[feed]),
        .verdict     (verdicts),
        .feed_verdict(feed_verdict[feed]),
        .cmd         (commands[feed]),
        .store       (store_ctl[feed]),
        .end_rep     (end_rep[feed]),
        .gap         (gap[feed]),
        .status      (tracker_status[feed]),
        .cnt         (tracker_events[feed])
    );

    pfh_gap_ctrl u_gap_ctrl (
        .clk  (clk),
        .rst_n(rst_n),
        .fcfg (cfg.feed[feed]),
        .cycle(cfg.cycle),
        .gap  (gap[feed]),
        .req  (recovery_req[feed]),
        .flush(flush[feed])
    );

    pfh_feed_sched #(
        .NUM_SRC   (NUM_SRC),
        .NUM_FEEDS(NUM_FEEDS)
    ) u_sched (
        .clk       (clk),
        .rst_n     (rst_n),
        .feed_index(feed_t'(feed)),
        .cfg       (cfg),
        .cmd       (commands[feed]),
        .feedpath  (feedpath),
        .read_sel  (read_sel[feed]),
        .drain     (drain[feed]),
        .drain_data(drain_data[feed]),
        .out       (framer_in[feed]),
        .backlog   (backlog[feed])
    );

    pfh_msg_framer u_framer (
        .clk     (clk),
        .rst_n   (rst_n),
        .feed    (feed_t'(feed)),
        .feed_cfg(cfg.feed[feed]),
        .in      (framer_in[feed]),
        .msg     (framed[feed]),
        .ins     (inserted[feed]),
        .end_rep (end_rep[feed]),
        .ucode   (ucode),
        .bank_use(bank_use[feed]),
        .flush   (flush[feed])
    );

    pfh_feed_flush u_flush (
        .clk     (clk),
        .rst_n   (rst_n),
        .feed_cfg(cfg.feed[feed]),
        .flush   (flush[feed]),
        .flushing(status.feed_flushing[feed])
    );
  end

  pfh_reorder_store #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS),
      .STORE_BANKS (STORE_BANKS)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr        (store_wr),
      .ctl       (store_ctl),
      .drain     (drain),
      .drain_data(drain_data),
      .status    (status)
  );

  pfh_req_out #(
      .NUM_FEEDS(NUM_FEEDS)
  ) u_req_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (recovery_req),
      .m_tdata (m_req_tdata),
      .m_tlast (m_req_tlast),
      .m_tvalid(req_tvalid),
      .m_tready(m_req_tready)
  );

  // Extraction and output
  pfh_engine_dispatch #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dispatch (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (framed),
      .out   (engine_msg),
      .status(status)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pfh_fx_engine u_engine (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .ucode(ucode),
        .done (engine_done[engine]),
        .msg  (engine_msg[engine]),
        .res  (engine_res[engine])
    );
  end

  pfh_record_seq #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_record_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .res     (engine_res),
      .ins     (inserted),
      .m_tdata (m_rec_tdata),
      .m_tvalid(rec_tvalid),
      .m_tready(m_rec_tready),
      .cnt     (cnt),
      .flush   (flush)
  );

endmodule
