// Line FIFO synthesis wrapper

module pfh_line_fifo_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    // Kept for the common parameter set of the unit flow
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    localparam int unsigned NUM_SRC = NUM_LINES + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  src_t                       src_index,
    output logic       [      LEN_W:0] in_free_bytes,
    input  logic                       in_start_valid,
    input  pkt_start_t                 in_start,
    input  logic                       in_beat_valid,
    output logic                       in_beat_ready,
    input  logic       [  LINE_DW-1:0] in_beat_data,
    input  logic       [          3:0] in_beat_bytes,
    input  logic                       in_beat_last,
    input  logic                       in_beat_error,
    input  logic       [NUM_FEEDS-1:0] verdict_valid,
    input  src_t       [NUM_FEEDS-1:0] verdict_src,
    input  verdict_t   [NUM_FEEDS-1:0] verdict_data,
    output logic                       verdict_room,
    input  logic       [NUM_FEEDS-1:0] sel_valid,
    input  src_t       [NUM_FEEDS-1:0] sel_src,
    input  logic       [NUM_FEEDS-1:0] sel_ready,
    output logic                       read_valid,
    output feed_t                      read_dest,
    output logic       [  PATH_DW-1:0] read_data,
    output logic       [PATH_NB_W-1:0] read_nbytes,
    output logic                       read_first,
    output logic                       read_last,
    output logic                       read_error,
    output logic                       store_valid,
    input  logic                       store_ready,
    output logic       [  PATH_DW-1:0] store_data,
    output logic       [PATH_NB_W-1:0] store_nbytes,
    output logic                       store_first,
    output logic                       store_last,
    output logic                       store_error,
    output path_meta_t                 store_meta
);

  pfh_ingress_if in ();
  pfh_verdict_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) verdict ();
  pfh_verdict_room_if verdict_room_port ();
  pfh_feedpath_if #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) feedpath ();
  pfh_read_port_if read_port ();
  pfh_path_if store_wr ();

  // Connect the ingress side
  assign in_free_bytes  = in.free_bytes;
  assign in.start_valid = in_start_valid;
  assign in.start       = in_start;
  assign in.beat_valid  = in_beat_valid;
  assign in_beat_ready  = in.beat_ready;
  assign in.beat_data   = in_beat_data;
  assign in.beat_bytes  = in_beat_bytes;
  assign in.beat_last   = in_beat_last;
  assign in.beat_error  = in_beat_error;

  // Connect verdicts and feed path selects
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign verdict.src[feed]      = verdict_src[feed];
    assign verdict.verdict[feed]  = verdict_data[feed];
    assign feedpath.sel_src[feed] = sel_src[feed];
  end
  assign verdict.valid      = verdict_valid;
  assign verdict_room       = verdict_room_port.room;
  assign feedpath.sel_valid = sel_valid;
  assign feedpath.ready     = sel_ready;

  // Connect the read port and the store write path
  assign read_valid         = read_port.valid;
  assign read_dest          = read_port.dest;
  assign read_data          = read_port.data;
  assign read_nbytes        = read_port.nbytes;
  assign read_first         = read_port.first;
  assign read_last          = read_port.last;
  assign read_error         = read_port.error;
  assign store_valid        = store_wr.valid;
  assign store_wr.ready     = store_ready;
  assign store_data         = store_wr.data;
  assign store_nbytes       = store_wr.nbytes;
  assign store_first        = store_wr.first;
  assign store_last         = store_wr.last;
  assign store_error        = store_wr.error;
  assign store_meta         = store_wr.meta;

  pfh_line_fifo #(
      .NUM_SRC  (NUM_SRC),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_index   (src_index),
      .in          (in),
      .verdict     (verdict),
      .verdict_room(verdict_room_port),
      .feedpath    (feedpath),
      .read_port   (read_port),
      .store_wr    (store_wr)
  );
endmodule
