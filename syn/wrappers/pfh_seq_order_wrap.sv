// Tracker order stage synthesis wrapper

module pfh_seq_order_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the tracker's own order settings
    localparam int unsigned NUM_SRC       = NUM_LINES + 1,
    localparam int unsigned RECENT_CYCLES = 2,
    localparam int unsigned RCV_LAG       = 12,
    localparam int unsigned SRC_POS_W     = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  feed_t                                  feed_index,
    input  logic                                   enable,
    input  cyc_t                                   now,
    input  logic      [  NUM_SRC-1:0]              head_valid,
    input  pkt_desc_t [  NUM_SRC-1:0]              head,
    input  logic      [  NUM_SRC-1:0]              tail_done,
    input  logic      [  NUM_SRC-1:0]              next_valid,
    input  feed_t     [  NUM_SRC-1:0]              next_feed,
    input  cyc_t      [  NUM_SRC-1:0]              next_stamp,
    input  logic      [  NUM_SRC-1:0]              room,
    input  logic      [  NUM_SRC-1:0][NUM_SRC-1:0] older,
    input  logic      [  NUM_SRC-1:0][NUM_SRC-1:0] earlier,
    input  logic      [SRC_POS_W-1:0]              sel_pos,
    input  logic      [SRC_POS_W-1:0]              cur_pos,
    input  logic                                   packet_commit,
    input  logic                                   set_defer,
    input  logic                                   set_wait,
    input  logic                                   set_cont,
    input  logic                                   clear_defer,
    input  logic                                   end_compare,
    input  logic                                   pop,
    input  idx_t                                   run_last_idx,
    output logic      [  NUM_SRC-1:0]              eligible,
    output logic                                   sel_overtaken,
    output logic      [  NUM_SRC-1:0]              cont_valid,
    output idx_t      [  NUM_SRC-1:0]              cont_idx
);

  pkt_desc_t               head_array      [NUM_SRC];
  feed_t                   next_feed_array [NUM_SRC];
  cyc_t                    next_stamp_array[NUM_SRC];
  logic      [NUM_SRC-1:0] older_array     [NUM_SRC];
  logic      [NUM_SRC-1:0] earlier_array   [NUM_SRC];
  idx_t                    cont_idx_array  [NUM_SRC];

  // Unpack the source ports
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    assign head_array[source]       = head[source];
    assign next_feed_array[source]  = next_feed[source];
    assign next_stamp_array[source] = next_stamp[source];
    assign older_array[source]      = older[source];
    assign earlier_array[source]    = earlier[source];
    assign cont_idx[source]         = cont_idx_array[source];
  end

  pfh_seq_order #(
      .NUM_SRC      (NUM_SRC),
      .RECENT_CYCLES(RECENT_CYCLES),
      .RCV_LAG      (RCV_LAG)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .feed_index   (feed_index),
      .enable       (enable),
      .now          (now),
      .head_valid   (head_valid),
      .head         (head_array),
      .tail_done    (tail_done),
      .next_valid   (next_valid),
      .next_feed    (next_feed_array),
      .next_stamp   (next_stamp_array),
      .room         (room),
      .older        (older_array),
      .earlier      (earlier_array),
      .sel_pos      (sel_pos),
      .cur_pos      (cur_pos),
      .packet_commit(packet_commit),
      .set_defer    (set_defer),
      .set_wait     (set_wait),
      .set_cont     (set_cont),
      .clear_defer  (clear_defer),
      .end_compare  (end_compare),
      .pop          (pop),
      .run_last_idx (run_last_idx),
      .eligible     (eligible),
      .sel_overtaken(sel_overtaken),
      .cont_valid   (cont_valid),
      .cont_idx     (cont_idx_array)
  );
endmodule
