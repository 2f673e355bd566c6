// Engine dispatch synthesis wrapper

module pfh_engine_dispatch_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic      [  NUM_FEEDS-1:0]             in_valid,
    output logic      [  NUM_FEEDS-1:0]             in_ready,
    input  msg_meta_t [  NUM_FEEDS-1:0]             in_meta,
    input  logic      [  NUM_FEEDS-1:0][MSG_DW-1:0] in_data,
    output logic      [NUM_ENGINES-1:0]             out_valid,
    input  logic      [NUM_ENGINES-1:0]             out_ready,
    output msg_meta_t [NUM_ENGINES-1:0]             out_meta,
    output logic      [NUM_ENGINES-1:0][MSG_DW-1:0] out_data,
    input  logic      [  NUM_FEEDS-1:0]             feed_direct,
    input  logic      [  NUM_FEEDS-1:0]             feed_backlog
);

  pfh_msg_if in[NUM_FEEDS] ();
  pfh_msg_if out[NUM_ENGINES] ();
  pfh_status_if #(.NUM_FEEDS(NUM_FEEDS)) status ();

  // Connect the framed messages
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign in[feed].valid = in_valid[feed];
    assign in[feed].meta  = in_meta[feed];
    assign in[feed].data  = in_data[feed];
    assign in_ready[feed] = in[feed].ready;
  end

  // Connect the engine inputs
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    assign out_valid[engine] = out[engine].valid;
    assign out_meta[engine]  = out[engine].meta;
    assign out_data[engine]  = out[engine].data;
    assign out[engine].ready = out_ready[engine];
  end

  // Drive the status, only the feed classes are read
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_status
    assign status.next_seq[feed]    = '0;
    assign status.session[feed]     = '0;
    assign status.open_gaps[feed]   = '0;
    assign status.held_blocks[feed] = '0;
  end
  assign status.feed_direct   = feed_direct;
  assign status.feed_backlog  = feed_backlog;
  assign status.feed_flushing = '0;
  assign status.free_blocks   = '0;

  pfh_engine_dispatch #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dispatch (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in),
      .out   (out),
      .status(status)
  );
endmodule
