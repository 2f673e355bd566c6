// Ingress filter synthesis wrapper

module pfh_ingress_filter_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [LINE_DW-1:0] s_tdata,
    input  logic          [LINE_KW-1:0] s_tkeep,
    input  logic                        s_tlast,
    input  logic                        s_tuser,
    input  logic                        s_tvalid,
    output logic                        s_tready,
    input  logic          [ TIME_W-1:0] ptp_tod,
    input  cyc_t                        cfg_cycle,
    output logic                        match_req_valid,
    output logic          [       31:0] match_req_group,
    output logic          [       15:0] match_req_port,
    input  logic                        match_resp_valid,
    input  match_result_t               match_resp,
    input  logic          [    LEN_W:0] out_free_bytes,
    input  logic                        out_desc_room,
    output logic                        out_start_valid,
    output pkt_start_t                  out_start,
    output logic                        out_beat_valid,
    input  logic                        out_beat_ready,
    output logic          [LINE_DW-1:0] out_beat_data,
    output logic          [        3:0] out_beat_bytes,
    output logic                        out_beat_last,
    output logic                        out_beat_error,
    output cyc_t                        out_beat_stamp_early,
    output cyc_t                        out_beat_stamp_late,
    output logic          [        3:0] out_beat_split,
    output logic                        out_held_valid,
    output logic          [LINE_DW-1:0] out_held_data,
    output logic          [        3:0] out_held_bytes,
    output logic                        out_held_last,
    output cyc_t                        out_held_stamp_early,
    output cyc_t                        out_held_stamp_late,
    output logic          [        3:0] out_held_split,
    output cnt_evt_t                    cnt_src_ingress
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_ingress_if out ();
  pfh_match_req_if match_req ();
  pfh_cnt_evt_if cnt ();

  // Connect the match lookup
  assign match_req_valid      = match_req.valid;
  assign match_req_group      = match_req.group;
  assign match_req_port       = match_req.port;
  assign match_req.resp_valid = match_resp_valid;
  assign match_req.resp       = match_resp;

  // Drive configuration, only the cycle count is read
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed] = '0;
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = '0;
  end
  assign cfg.cycle            = cfg_cycle;
  assign cfg.step_limit       = '0;
  assign cfg.mt_wr_valid      = 1'b0;
  assign cfg.mt_wr_index      = '0;
  assign cfg.mt_wr_entry      = '0;

  // Connect line FIFO side
  assign out.free_bytes       = out_free_bytes;
  assign out.desc_room        = out_desc_room;
  assign out_start_valid      = out.start_valid;
  assign out_start            = out.start;
  assign out_beat_valid       = out.beat_valid;
  assign out.beat_ready       = out_beat_ready;
  assign out_beat_data        = out.beat_data;
  assign out_beat_bytes       = out.beat_bytes;
  assign out_beat_last        = out.beat_last;
  assign out_beat_error       = out.beat_error;
  assign out_beat_stamp_early = out.beat_stamp_early;
  assign out_beat_stamp_late  = out.beat_stamp_late;
  assign out_beat_split       = out.beat_split;
  assign out_held_valid       = out.held_valid;
  assign out_held_data        = out.held_data;
  assign out_held_bytes       = out.held_bytes;
  assign out_held_last        = out.held_last;
  assign out_held_stamp_early = out.held_stamp_early;
  assign out_held_stamp_late  = out.held_stamp_late;
  assign out_held_split       = out.held_split;
  assign cnt_src_ingress      = cnt.events;

  pfh_ingress_filter u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_tdata  (s_tdata),
      .s_tkeep  (s_tkeep),
      .s_tlast  (s_tlast),
      .s_tuser  (s_tuser),
      .s_tvalid (s_tvalid),
      .s_tready (s_tready),
      .ptp_tod  (ptp_tod),
      .cfg      (cfg),
      .match_req(match_req),
      .out      (out),
      .cnt      (cnt)
  );
endmodule
