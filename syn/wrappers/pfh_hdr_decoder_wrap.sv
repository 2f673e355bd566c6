// Header decoder synthesis wrapper

module pfh_hdr_decoder_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,

    localparam int unsigned NUM_SRC = NUM_LINES + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  src_t                       src,
    input  cyc_t                       cfg_cycle,
    input  logic                       in_start_valid,
    input  pkt_start_t                 in_start,
    input  logic                       in_beat_valid,
    input  logic                       in_beat_ready,
    input  logic       [  LINE_DW-1:0] in_beat_data,
    input  logic       [          3:0] in_beat_bytes,
    input  logic                       in_beat_last,
    input  logic                       in_beat_error,
    input  cyc_t                       in_beat_stamp_early,
    input  cyc_t                       in_beat_stamp_late,
    input  logic       [          3:0] in_beat_split,
    input  logic                       in_held_valid,
    input  logic       [  LINE_DW-1:0] in_held_data,
    input  logic       [          3:0] in_held_bytes,
    input  logic                       in_held_last,
    input  cyc_t                       in_held_stamp_early,
    input  cyc_t                       in_held_stamp_late,
    input  logic       [          3:0] in_held_split,
    output logic                       in_desc_room,
    input  feed_cfg_t  [NUM_FEEDS-1:0] cfg_feed,
    input  logic       [NUM_FEEDS-1:0] pop_valid,
    input  src_t       [NUM_FEEDS-1:0] pop_src,
    output logic                       head_valid,
    output pkt_desc_t                  head_desc,
    output logic                       head_tail_done,
    output logic                       head_frame_error,
    output logic                       head_next_valid,
    output feed_t                      head_next_feed,
    output cyc_t                       head_next_stamp
);

  pfh_ingress_if in ();
  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_desc_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) desc ();
  pfh_head_if head ();

  // Connect the snooped stream
  assign in.start_valid      = in_start_valid;
  assign in.start            = in_start;
  assign in.beat_valid       = in_beat_valid;
  assign in.beat_ready       = in_beat_ready;
  assign in.beat_data        = in_beat_data;
  assign in.beat_bytes       = in_beat_bytes;
  assign in.beat_last        = in_beat_last;
  assign in.beat_error       = in_beat_error;
  assign in.beat_stamp_early = in_beat_stamp_early;
  assign in.beat_stamp_late  = in_beat_stamp_late;
  assign in.beat_split       = in_beat_split;
  assign in.held_valid       = in_held_valid;
  assign in.held_data        = in_held_data;
  assign in.held_bytes       = in_held_bytes;
  assign in.held_last        = in_held_last;
  assign in.held_stamp_early = in_held_stamp_early;
  assign in.held_stamp_late  = in_held_stamp_late;
  assign in.held_split       = in_held_split;
  assign in.free_bytes       = '0;
  assign in_desc_room        = in.desc_room;

  // Drive configuration, only the feed settings are read
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed] = cfg_feed[feed];
    assign desc.pop_src[feed] = pop_src[feed];
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = '0;
  end
  assign cfg.cycle        = cfg_cycle;
  assign cfg.step_limit   = '0;
  assign cfg.mt_wr_valid  = 1'b0;
  assign cfg.mt_wr_index  = '0;
  assign cfg.mt_wr_entry  = '0;
  assign desc.pop_valid   = pop_valid;

  // Connect the head
  assign head_valid       = head.valid;
  assign head_desc        = head.desc;
  assign head_tail_done   = head.tail_done;
  assign head_frame_error = head.frame_error;
  assign head_next_valid  = head.next_valid;
  assign head_next_feed   = head.next_feed;
  assign head_next_stamp  = head.next_stamp;

  pfh_hdr_decoder #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS),
      .RECOVERY (1'b0)
  ) u_decoder (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src),
      .in   (in),
      .cfg  (cfg),
      .desc (desc),
      .head (head)
  );
endmodule
