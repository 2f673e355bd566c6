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
    output cnt_evt_t                    cnt_src_ingress
);

  pfh_match_if #(.NUM_LINES(NUM_LINES)) match ();
  pfh_ingress_if out ();
  pfh_match_req_if match_req ();
  pfh_cnt_evt_if cnt ();

  // Connect match lookup of line 0
  assign match_req_valid  = match_req.valid;
  assign match_req_group  = match_req.group;
  assign match_req_port   = match_req.port;
  assign match.resp_valid = {{(NUM_LINES - 1) {1'b0}}, match_resp_valid};
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_resp
    assign match.resp[line] = match_resp;
  end

  // Connect line FIFO side
  assign out.free_bytes  = out_free_bytes;
  assign out.desc_room   = out_desc_room;
  assign out_start_valid = out.start_valid;
  assign out_start       = out.start;
  assign out_beat_valid  = out.beat_valid;
  assign out.beat_ready  = out_beat_ready;
  assign out_beat_data   = out.beat_data;
  assign out_beat_bytes  = out.beat_bytes;
  assign out_beat_last   = out.beat_last;
  assign out_beat_error  = out.beat_error;
  assign cnt_src_ingress = cnt.events;

  pfh_ingress_filter #(
      .NUM_LINES (NUM_LINES),
      .LINE_INDEX(0)
  ) u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_tdata  (s_tdata),
      .s_tkeep  (s_tkeep),
      .s_tlast  (s_tlast),
      .s_tuser  (s_tuser),
      .s_tvalid (s_tvalid),
      .s_tready (s_tready),
      .ptp_tod  (ptp_tod),
      .match    (match),
      .match_req(match_req),
      .out      (out),
      .cnt      (cnt)
  );
endmodule
