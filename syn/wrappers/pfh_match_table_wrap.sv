// Match table synthesis wrapper

module pfh_match_table_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cfg_mt_wr_valid,
    input  logic          [MATCH_IDX_W-1:0]       cfg_mt_wr_index,
    input  match_entry_t                          cfg_mt_wr_entry,
    input  logic          [  NUM_LINES-1:0]       req_valid,
    input  logic          [  NUM_LINES-1:0][31:0] req_group,
    input  logic          [  NUM_LINES-1:0][15:0] req_port,
    output logic          [  NUM_LINES-1:0]       resp_valid,
    output match_result_t [  NUM_LINES-1:0]       resp
);

  pfh_cfg_if #(.NUM_FEEDS(NUM_FEEDS)) cfg ();
  pfh_match_if #(.NUM_LINES(NUM_LINES)) match ();

  // Drive configuration, only the table writes are read
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign cfg.feed[feed] = '0;
  end
  for (genvar slot = 0; slot < PROTO_SLOTS; slot++) begin : g_slot
    assign cfg.slot[slot] = '0;
  end
  assign cfg.cycle       = '0;
  assign cfg.step_limit  = '0;
  assign cfg.mt_wr_valid = cfg_mt_wr_valid;
  assign cfg.mt_wr_index = cfg_mt_wr_index;
  assign cfg.mt_wr_entry = cfg_mt_wr_entry;

  // Connect the lookups of every line
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign match.req_group[line] = req_group[line];
    assign match.req_port[line]  = req_port[line];
    assign resp[line]            = match.resp[line];
  end
  assign match.req_valid = req_valid;
  assign resp_valid      = match.resp_valid;

  pfh_match_table #(
      .NUM_LINES(NUM_LINES),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_match_table (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .match(match)
  );
endmodule
