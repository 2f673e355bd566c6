// Reorder store unit testbench top

module pfh_store_tb
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    parameter int unsigned STORE_BANKS  = 4
) (
    input logic clk,
    input logic rst_n,

    // Writers
    input  logic [          NUM_SRC-1:0] wr_valid,
    output logic [          NUM_SRC-1:0] wr_ready,
    input  logic [  NUM_SRC*PATH_DW-1:0] wr_data,
    input  logic [NUM_SRC*PATH_NB_W-1:0] wr_nbytes,
    input  logic [          NUM_SRC-1:0] wr_first,
    input  logic [          NUM_SRC-1:0] wr_last,
    input  logic [          NUM_SRC-1:0] wr_error,
    input  logic [    NUM_SRC*BLK_W-1:0] wr_handle,
    input  logic [    NUM_SRC*SEQ_W-1:0] wr_seq,
    input  logic [   NUM_SRC*TIME_W-1:0] wr_time,
    input  logic [    NUM_SRC*IDX_W-1:0] wr_first_idx,
    input  logic [    NUM_SRC*IDX_W-1:0] wr_last_idx,
    input  logic [    NUM_SRC*LEN_W-1:0] wr_pay_len,
    input  logic [    NUM_SRC*SRC_W-1:0] wr_src,
    input  logic [        NUM_SRC*8-1:0] wr_flags,
    input  logic [  NUM_SRC*COUNT_W-1:0] wr_count,

    // Handle supply, links and handback
    output logic [        NUM_FEEDS-1:0] handle_valid,
    output logic [  NUM_FEEDS*BLK_W-1:0] handle,
    input  logic [        NUM_FEEDS-1:0] handle_take,
    input  logic [        NUM_FEEDS-1:0] link_valid,
    input  logic [  NUM_FEEDS*BLK_W-1:0] link_from,
    input  logic [  NUM_FEEDS*BLK_W-1:0] link_to,
    output logic [        NUM_FEEDS-1:0] handback_valid,
    output logic [  NUM_FEEDS*BLK_W-1:0] handback_handle,
    output logic [NUM_FEEDS*QUOTA_W-1:0] handback_blocks,

    // Drain requests
    input  logic [      NUM_FEEDS-1:0] start_valid,
    output logic [      NUM_FEEDS-1:0] start_ready,
    input  logic [NUM_FEEDS*BLK_W-1:0] start_head,
    input  logic [NUM_FEEDS*BLK_W-1:0] start_tail,

    // Drained packets
    output logic [          NUM_FEEDS-1:0] dr_valid,
    input  logic [          NUM_FEEDS-1:0] dr_ready,
    output logic [  NUM_FEEDS*PATH_DW-1:0] dr_data,
    output logic [NUM_FEEDS*PATH_NB_W-1:0] dr_nbytes,
    output logic [          NUM_FEEDS-1:0] dr_first,
    output logic [          NUM_FEEDS-1:0] dr_last,
    output logic [          NUM_FEEDS-1:0] dr_error,
    output logic [          NUM_FEEDS-1:0] dr_from_store,
    output logic [          NUM_FEEDS-1:0] dr_fence,
    output logic [          NUM_FEEDS-1:0] dr_insert,
    output logic [    NUM_FEEDS*BLK_W-1:0] dr_handle,
    output logic [    NUM_FEEDS*SEQ_W-1:0] dr_seq,
    output logic [   NUM_FEEDS*TIME_W-1:0] dr_time,
    output logic [    NUM_FEEDS*IDX_W-1:0] dr_first_idx,
    output logic [    NUM_FEEDS*IDX_W-1:0] dr_last_idx,
    output logic [    NUM_FEEDS*LEN_W-1:0] dr_pay_len,
    output logic [    NUM_FEEDS*SRC_W-1:0] dr_src,
    output logic [        NUM_FEEDS*8-1:0] dr_flags,
    output logic [  NUM_FEEDS*COUNT_W-1:0] dr_count,

    // Status
    output logic [QUOTA_W-1:0] free_blocks
);

  pfh_path_if wr[NUM_SRC] ();
  pfh_store_ctl_if ctl[NUM_FEEDS] ();
  pfh_drain_if drain[NUM_FEEDS] ();
  pfh_path_if drain_data[NUM_FEEDS] ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status ();

  // Writer ports
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    path_meta_t meta;

    always_comb begin
      meta              = '0;
      meta.handle       = wr_handle[s*BLK_W+:BLK_W];
      meta.seq          = wr_seq[s*SEQ_W+:SEQ_W];
      meta.ingress_time = wr_time[s*TIME_W+:TIME_W];
      meta.first_idx    = wr_first_idx[s*IDX_W+:IDX_W];
      meta.last_idx     = wr_last_idx[s*IDX_W+:IDX_W];
      meta.pay_len      = wr_pay_len[s*LEN_W+:LEN_W];
      meta.src          = wr_src[s*SRC_W+:SRC_W];
      meta.flags        = wr_flags[s*8+:8];
      meta.count        = wr_count[s*COUNT_W+:COUNT_W];
    end

    assign wr[s].valid  = wr_valid[s];
    assign wr_ready[s]  = wr[s].ready;
    assign wr[s].data   = wr_data[s*PATH_DW+:PATH_DW];
    assign wr[s].nbytes = wr_nbytes[s*PATH_NB_W+:PATH_NB_W];
    assign wr[s].first  = wr_first[s];
    assign wr[s].last   = wr_last[s];
    assign wr[s].error  = wr_error[s];
    assign wr[s].meta   = meta;
  end

  // Feed ports
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    path_meta_t meta;

    assign handle_valid[f] = ctl[f].handle_valid;
    assign handle[f*BLK_W+:BLK_W] = ctl[f].handle;
    assign ctl[f].handle_take = handle_take[f];
    assign ctl[f].link_valid = link_valid[f];
    assign ctl[f].link_from = link_from[f*BLK_W+:BLK_W];
    assign ctl[f].link_to = link_to[f*BLK_W+:BLK_W];
    assign handback_valid[f] = ctl[f].handback_valid;
    assign handback_handle[f*BLK_W+:BLK_W] = ctl[f].handback_handle;
    assign handback_blocks[f*QUOTA_W+:QUOTA_W] = ctl[f].handback_blocks;

    assign drain[f].start_valid = start_valid[f];
    assign start_ready[f] = drain[f].start_ready;
    assign drain[f].head = start_head[f*BLK_W+:BLK_W];
    assign drain[f].tail = start_tail[f*BLK_W+:BLK_W];

    assign dr_valid[f] = drain_data[f].valid;
    assign drain_data[f].ready = dr_ready[f];
    assign dr_data[f*PATH_DW+:PATH_DW] = drain_data[f].data;
    assign dr_nbytes[f*PATH_NB_W+:PATH_NB_W] = drain_data[f].nbytes;
    assign dr_first[f] = drain_data[f].first;
    assign dr_last[f] = drain_data[f].last;
    assign dr_error[f] = drain_data[f].error;
    assign meta = drain_data[f].meta;
    assign dr_from_store[f] = meta.from_store;
    assign dr_fence[f] = meta.fence;
    assign dr_insert[f] = meta.insert;
    assign dr_handle[f*BLK_W+:BLK_W] = meta.handle;
    assign dr_seq[f*SEQ_W+:SEQ_W] = meta.seq;
    assign dr_time[f*TIME_W+:TIME_W] = meta.ingress_time;
    assign dr_first_idx[f*IDX_W+:IDX_W] = meta.first_idx;
    assign dr_last_idx[f*IDX_W+:IDX_W] = meta.last_idx;
    assign dr_pay_len[f*LEN_W+:LEN_W] = meta.pay_len;
    assign dr_src[f*SRC_W+:SRC_W] = meta.src;
    assign dr_flags[f*8+:8] = meta.flags;
    assign dr_count[f*COUNT_W+:COUNT_W] = meta.count;
  end

  assign free_blocks = status.free_blocks;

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
