// Recovery ingress synthesis wrapper

module pfh_rcv_ingress_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic       [LINE_DW-1:0] s_tdata,
    input  logic       [LINE_KW-1:0] s_tkeep,
    input  logic                     s_tlast,
    input  logic                     s_tuser,
    input  logic                     s_tvalid,
    output logic                     s_tready,
    input  logic       [ TIME_W-1:0] ptp_tod,
    input  logic       [    LEN_W:0] out_free_bytes,
    input  logic                     out_desc_room,
    output logic                     out_start_valid,
    output pkt_start_t               out_start,
    output logic                     out_beat_valid,
    input  logic                     out_beat_ready,
    output logic       [LINE_DW-1:0] out_beat_data,
    output logic       [        3:0] out_beat_bytes,
    output logic                     out_beat_last,
    output logic                     out_beat_error,
    output cyc_t                     out_beat_stamp_early,
    output cyc_t                     out_beat_stamp_late,
    output logic       [        3:0] out_beat_split,
    output cnt_evt_t                 cnt_events
);

  pfh_ingress_if out ();
  pfh_cnt_evt_if cnt ();

  // Connect the stream to the line FIFO and decoder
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
  assign cnt_events           = cnt.events;

  pfh_rcv_ingress #(
      .NUM_FEEDS(NUM_FEEDS)
  ) u_rcv_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_tdata (s_tdata),
      .s_tkeep (s_tkeep),
      .s_tlast (s_tlast),
      .s_tuser (s_tuser),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .ptp_tod (ptp_tod),
      .out     (out),
      .cnt     (cnt)
  );
endmodule
