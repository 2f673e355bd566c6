// Reorder store synthesis wrapper

module pfh_reorder_store_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic       [  NUM_SRC-1:0]                wr_valid,
    output logic       [  NUM_SRC-1:0]                wr_ready,
    input  logic       [  NUM_SRC-1:0][  PATH_DW-1:0] wr_data,
    input  logic       [  NUM_SRC-1:0][PATH_NB_W-1:0] wr_nbytes,
    input  logic       [  NUM_SRC-1:0]                wr_first,
    input  logic       [  NUM_SRC-1:0]                wr_last,
    input  logic       [  NUM_SRC-1:0]                wr_error,
    input  path_meta_t [  NUM_SRC-1:0]                wr_meta,
    output logic       [NUM_FEEDS-1:0]                ctl_handle_valid,
    output blk_t       [NUM_FEEDS-1:0]                ctl_handle,
    input  logic       [NUM_FEEDS-1:0]                ctl_handle_take,
    input  logic       [NUM_FEEDS-1:0]                ctl_link_valid,
    input  blk_t       [NUM_FEEDS-1:0]                ctl_link_from,
    input  blk_t       [NUM_FEEDS-1:0]                ctl_link_to,
    output logic       [NUM_FEEDS-1:0]                ctl_handback_valid,
    output blk_t       [NUM_FEEDS-1:0]                ctl_handback_handle,
    output logic       [NUM_FEEDS-1:0][  QUOTA_W-1:0] ctl_handback_blocks,
    input  logic       [NUM_FEEDS-1:0]                drain_start_valid,
    output logic       [NUM_FEEDS-1:0]                drain_start_ready,
    input  blk_t       [NUM_FEEDS-1:0]                drain_head,
    input  blk_t       [NUM_FEEDS-1:0]                drain_tail,
    output logic       [NUM_FEEDS-1:0]                out_valid,
    input  logic       [NUM_FEEDS-1:0]                out_ready,
    output logic       [NUM_FEEDS-1:0][  PATH_DW-1:0] out_data,
    output logic       [NUM_FEEDS-1:0][PATH_NB_W-1:0] out_nbytes,
    output logic       [NUM_FEEDS-1:0]                out_first,
    output logic       [NUM_FEEDS-1:0]                out_last,
    output logic       [NUM_FEEDS-1:0]                out_error,
    output path_meta_t [NUM_FEEDS-1:0]                out_meta,
    output logic       [  QUOTA_W-1:0]                status_free_blocks
);

  pfh_path_if wr[NUM_SRC] ();
  pfh_store_ctl_if ctl[NUM_FEEDS] ();
  pfh_drain_if drain[NUM_FEEDS] ();
  pfh_path_if drain_data[NUM_FEEDS] ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status ();

  // Connect write paths
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_wr
    assign wr[src].valid  = wr_valid[src];
    assign wr[src].data   = wr_data[src];
    assign wr[src].nbytes = wr_nbytes[src];
    assign wr[src].first  = wr_first[src];
    assign wr[src].last   = wr_last[src];
    assign wr[src].error  = wr_error[src];
    assign wr[src].meta   = wr_meta[src];
    assign wr_ready[src]  = wr[src].ready;
  end

  // Connect per-feed control and drain
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign ctl_handle_valid[feed]    = ctl[feed].handle_valid;
    assign ctl_handle[feed]          = ctl[feed].handle;
    assign ctl[feed].handle_take     = ctl_handle_take[feed];
    assign ctl[feed].link_valid      = ctl_link_valid[feed];
    assign ctl[feed].link_from       = ctl_link_from[feed];
    assign ctl[feed].link_to         = ctl_link_to[feed];
    assign ctl_handback_valid[feed]  = ctl[feed].handback_valid;
    assign ctl_handback_handle[feed] = ctl[feed].handback_handle;
    assign ctl_handback_blocks[feed] = ctl[feed].handback_blocks;

    assign drain[feed].start_valid   = drain_start_valid[feed];
    assign drain[feed].head          = drain_head[feed];
    assign drain[feed].tail          = drain_tail[feed];
    assign drain_start_ready[feed]   = drain[feed].start_ready;

    assign out_valid[feed]           = drain_data[feed].valid;
    assign drain_data[feed].ready    = out_ready[feed];
    assign out_data[feed]            = drain_data[feed].data;
    assign out_nbytes[feed]          = drain_data[feed].nbytes;
    assign out_first[feed]           = drain_data[feed].first;
    assign out_last[feed]            = drain_data[feed].last;
    assign out_error[feed]           = drain_data[feed].error;
    assign out_meta[feed]            = drain_data[feed].meta;
  end

  assign status_free_blocks = status.free_blocks;

  pfh_reorder_store #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS),
      .STORE_BANKS (STORE_BANKS)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr        (wr),
      .ctl       (ctl),
      .drain     (drain),
      .drain_data(drain_data),
      .status    (status)
  );
endmodule
