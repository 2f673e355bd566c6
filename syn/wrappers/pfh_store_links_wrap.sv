// Store link synthesis wrapper

module pfh_store_links_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned STORE_KIB   = 256,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [  NUM_SRC-1:0] blink_wr_req,
    input  blk_t [  NUM_SRC-1:0] blink_wr_from,
    input  blk_t [  NUM_SRC-1:0] blink_wr_to,
    output logic [  NUM_SRC-1:0] blink_wr_grant,
    input  logic [NUM_FEEDS-1:0] blink_rd_req,
    input  blk_t [NUM_FEEDS-1:0] blink_rd_blk,
    output logic [NUM_FEEDS-1:0] blink_rd_grant,
    output logic [NUM_FEEDS-1:0] blink_rd_resp,
    output blk_t                 blink_rd_data,
    input  logic [NUM_FEEDS-1:0] plink_wr_valid,
    input  blk_t [NUM_FEEDS-1:0] plink_wr_from,
    input  blk_t [NUM_FEEDS-1:0] plink_wr_to,
    input  logic [NUM_FEEDS-1:0] plink_rd_req,
    input  blk_t [NUM_FEEDS-1:0] plink_rd_blk,
    output logic [NUM_FEEDS-1:0] plink_rd_resp,
    output blk_t [NUM_FEEDS-1:0] plink_rd_data
);

  blk_t blink_wr_from_array[  NUM_SRC];
  blk_t blink_wr_to_array  [  NUM_SRC];
  blk_t blink_rd_blk_array [NUM_FEEDS];
  blk_t plink_wr_from_array[NUM_FEEDS];
  blk_t plink_wr_to_array  [NUM_FEEDS];
  blk_t plink_rd_blk_array [NUM_FEEDS];
  blk_t plink_rd_data_array[NUM_FEEDS];

  // Unpack the source and feed ports
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    assign blink_wr_from_array[source] = blink_wr_from[source];
    assign blink_wr_to_array[source]   = blink_wr_to[source];
  end
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign blink_rd_blk_array[feed]  = blink_rd_blk[feed];
    assign plink_wr_from_array[feed] = plink_wr_from[feed];
    assign plink_wr_to_array[feed]   = plink_wr_to[feed];
    assign plink_rd_blk_array[feed]  = plink_rd_blk[feed];
    assign plink_rd_data[feed]       = plink_rd_data_array[feed];
  end

  pfh_store_links #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_links (
      .clk           (clk),
      .rst_n         (rst_n),
      .blink_wr_req  (blink_wr_req),
      .blink_wr_from (blink_wr_from_array),
      .blink_wr_to   (blink_wr_to_array),
      .blink_wr_grant(blink_wr_grant),
      .blink_rd_req  (blink_rd_req),
      .blink_rd_blk  (blink_rd_blk_array),
      .blink_rd_grant(blink_rd_grant),
      .blink_rd_resp (blink_rd_resp),
      .blink_rd_data (blink_rd_data),
      .plink_wr_valid(plink_wr_valid),
      .plink_wr_from (plink_wr_from_array),
      .plink_wr_to   (plink_wr_to_array),
      .plink_rd_req  (plink_rd_req),
      .plink_rd_blk  (plink_rd_blk_array),
      .plink_rd_resp (plink_rd_resp),
      .plink_rd_data (plink_rd_data_array)
  );
endmodule
