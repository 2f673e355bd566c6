// Feed scheduler synthesis wrapper

module pfh_feed_sched_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    localparam int unsigned NUM_SRC = NUM_LINES + 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  feed_t                                     feed_index,
    input  feed_cfg_t  [NUM_FEEDS-1:0]                cfg_feed,
    input  logic                                      cmd_valid,
    output logic                                      cmd_ready,
    input  cmd_t                                      cmd_data,
    input  logic       [  NUM_SRC-1:0]                path_valid,
    input  feed_t      [  NUM_SRC-1:0]                path_dest,
    input  logic       [  NUM_SRC-1:0][  PATH_DW-1:0] path_data,
    input  logic       [  NUM_SRC-1:0][PATH_NB_W-1:0] path_nbytes,
    input  logic       [  NUM_SRC-1:0]                path_first,
    input  logic       [  NUM_SRC-1:0]                path_last,
    input  logic       [  NUM_SRC-1:0]                path_error,
    output logic                                      read_valid,
    output src_t                                      read_src,
    output logic                                      read_ready,
    output logic                                      drain_start_valid,
    input  logic                                      drain_start_ready,
    output blk_t                                      drain_head,
    output blk_t                                      drain_tail,
    input  logic                                      drain_valid,
    output logic                                      drain_ready,
    input  logic       [  PATH_DW-1:0]                drain_data_bytes,
    input  logic       [PATH_NB_W-1:0]                drain_nbytes,
    input  logic                                      drain_first,
    input  logic                                      drain_last,
    input  logic                                      drain_error,
    input  path_meta_t                                drain_meta,
    output logic                                      out_valid,
    input  logic                                      out_ready,
    output logic       [  PATH_DW-1:0]                out_data,
    output logic       [PATH_NB_W-1:0]                out_nbytes,
    output logic                                      out_first,
    output logic                                      out_last,
    output logic                                      out_error,
    output path_meta_t                                out_meta,
    output logic                                      backlog_pending,
    output logic                                      backlog_busy
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_cmd_if cmd ();
  pfh_feedpath_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) feedpath ();
  pfh_read_sel_if read_sel ();
  pfh_drain_if drain ();
  pfh_path_if drain_data ();
  pfh_path_if out ();
  pfh_backlog_if backlog ();

  // Drive configuration, only the feed settings are read
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed]         = cfg_feed[feed];
    assign feedpath.sel_src[feed] = '0;
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = '0;
  end
  assign cfg.cycle          = '0;
  assign cfg.step_limit     = '0;
  assign cfg.mt_wr_valid    = 1'b0;
  assign cfg.mt_wr_index    = '0;
  assign cfg.mt_wr_entry    = '0;
  assign feedpath.sel_valid = '0;
  assign feedpath.ready     = '0;

  // Connect the command queue
  assign cmd.valid          = cmd_valid;
  assign cmd_ready          = cmd.ready;
  assign cmd.cmd            = cmd_data;

  // Connect the source read ports
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    assign feedpath.dest[source]   = path_dest[source];
    assign feedpath.data[source]   = path_data[source];
    assign feedpath.nbytes[source] = path_nbytes[source];
  end
  assign feedpath.valid    = path_valid;
  assign feedpath.first    = path_first;
  assign feedpath.last     = path_last;
  assign feedpath.error    = path_error;
  assign read_valid        = read_sel.valid;
  assign read_src          = read_sel.src;
  assign read_ready        = read_sel.ready;

  // Connect the drain request and its data
  assign drain_start_valid = drain.start_valid;
  assign drain.start_ready = drain_start_ready;
  assign drain_head        = drain.head;
  assign drain_tail        = drain.tail;
  assign drain_data.valid  = drain_valid;
  assign drain_ready       = drain_data.ready;
  assign drain_data.data   = drain_data_bytes;
  assign drain_data.nbytes = drain_nbytes;
  assign drain_data.first  = drain_first;
  assign drain_data.last   = drain_last;
  assign drain_data.error  = drain_error;
  assign drain_data.meta   = drain_meta;

  // Connect the framer stream and the backlog
  assign out_valid         = out.valid;
  assign out.ready         = out_ready;
  assign out_data          = out.data;
  assign out_nbytes        = out.nbytes;
  assign out_first         = out.first;
  assign out_last          = out.last;
  assign out_error         = out.error;
  assign out_meta          = out.meta;
  assign backlog_pending   = backlog.pending;
  assign backlog_busy      = backlog.busy;

  pfh_feed_sched #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .feed_index(feed_index),
      .cfg       (cfg),
      .cmd       (cmd),
      .feedpath  (feedpath),
      .read_sel  (read_sel),
      .drain     (drain),
      .drain_data(drain_data),
      .out       (out),
      .backlog   (backlog)
  );
endmodule
