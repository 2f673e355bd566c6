// Record sequencer synthesis wrapper

module pfh_record_seq_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  cyc_t                          cfg_cycle,
    input  logic        [NUM_ENGINES-1:0] res_valid,
    output logic        [NUM_ENGINES-1:0] res_ready,
    input  eng_result_t [NUM_ENGINES-1:0] res_result,
    input  logic        [  NUM_FEEDS-1:0] ins_valid,
    output logic        [  NUM_FEEDS-1:0] ins_ready,
    input  ins_meta_t   [  NUM_FEEDS-1:0] ins_meta,
    output logic        [      REC_W-1:0] m_tdata,
    output logic                          m_tvalid,
    input  logic                          m_tready,
    output cnt_evt_t    [  NUM_FEEDS-1:0] cnt_feed_output,
    input  feed_cfg_t   [  NUM_FEEDS-1:0] cfg_feed,
    output ticket_t     [  NUM_FEEDS-1:0] output_ticket
);

  pfh_res_if res[NUM_ENGINES] ();
  pfh_ins_if ins[NUM_FEEDS] ();
  pfh_cnt_if #(
      .NUM_SRC  (NUM_LINES + 1),
      .NUM_FEEDS(NUM_FEEDS)
  ) cnt ();
  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_flush_if flush[NUM_FEEDS] ();

  // Drive the feed configuration, the rest is unused here
  assign cfg.cycle = cfg_cycle;
  assign cfg.step_limit = '0;
  assign cfg.mt_wr_valid = 1'b0;
  assign cfg.mt_wr_index = '0;
  assign cfg.mt_wr_entry = '0;
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = '0;
  end

  // Flatten engine results
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_res
    assign res[engine].valid  = res_valid[engine];
    assign res[engine].result = res_result[engine];
    assign res_ready[engine]  = res[engine].ready;
  end

  // Flatten inserted records and counters
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_ins
    assign ins[feed].valid       = ins_valid[feed];
    assign ins[feed].meta        = ins_meta[feed];
    assign ins_ready[feed]       = ins[feed].ready;
    assign cnt_feed_output[feed] = cnt.feed_output[feed];
    assign cfg.feed[feed]        = cfg_feed[feed];
    assign output_ticket[feed]   = flush[feed].output_ticket;
  end

  pfh_record_seq #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_record_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .res     (res),
      .ins     (ins),
      .m_tdata (m_tdata),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .cnt     (cnt),
      .flush   (flush)
  );
endmodule
