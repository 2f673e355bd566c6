// Reorder store block and packet links

module pfh_store_links
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Block link writes of the store writers
    input  logic [NUM_SRC-1:0] blink_wr_req,
    input  blk_t               blink_wr_from [NUM_SRC],
    input  blk_t               blink_wr_to   [NUM_SRC],
    output logic [NUM_SRC-1:0] blink_wr_grant,

    // Block link reads of the drain readers
    input  logic [NUM_FEEDS-1:0] blink_rd_req,
    input  blk_t                 blink_rd_blk  [NUM_FEEDS],
    output logic [NUM_FEEDS-1:0] blink_rd_grant,
    output logic [NUM_FEEDS-1:0] blink_rd_resp,
    output blk_t                 blink_rd_data,

    // Packet link writes of the trackers
    input logic [NUM_FEEDS-1:0] plink_wr_valid,
    input blk_t                 plink_wr_from [NUM_FEEDS],
    input blk_t                 plink_wr_to   [NUM_FEEDS],

    // Packet link reads of the drain readers, taken in the cycle they are asked for
    input  logic [NUM_FEEDS-1:0] plink_rd_req,
    input  blk_t                 plink_rd_blk [NUM_FEEDS],
    output logic [NUM_FEEDS-1:0] plink_rd_resp,
    output blk_t                 plink_rd_data[NUM_FEEDS]
);

  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  // Block link write arbitration. A writer asks from a flop, so its grant is given in the same
  // cycle, and the write reaches the RAM from registers one cycle later. A reader follows a block
  // link only after the packet's mark, which the writer sets after the grant, so the late write
  // is seen.
  logic [SRC_IDX_W-1:0] blink_wr_index;
  logic                 blink_wr_valid;
  logic                 write_valid;
  logic [   ADDR_W-1:0] write_addr;
  blk_t                 write_data;

  pfh_rr_arb #(
      .N(NUM_SRC)
  ) u_blink_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (blink_wr_req),
      .advance    (1'b1),
      .grant      (blink_wr_grant),
      .grant_index(blink_wr_index),
      .grant_valid(blink_wr_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_addr  <= '0;
      write_data  <= '0;
    end else begin
      write_valid <= blink_wr_valid;
      if (blink_wr_valid) begin
        write_addr <= blink_wr_from[blink_wr_index][ADDR_W-1:0];
        write_data <= blink_wr_to[blink_wr_index];
      end
    end
  end

  // Block link read arbitration
  logic [FEED_IDX_W-1:0] blink_rd_index;
  logic                  blink_rd_valid;

  pfh_rr_arb #(
      .N(NUM_FEEDS)
  ) u_blink_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (blink_rd_req),
      .advance    (1'b1),
      .grant      (blink_rd_grant),
      .grant_index(blink_rd_index),
      .grant_valid(blink_rd_valid)
  );

  pfh_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(STORE_BLOCKS)
  ) u_blink_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_addr),
      .wr_data(write_data),
      .rd_en  (blink_rd_valid),
      .rd_addr(blink_rd_blk[blink_rd_index][ADDR_W-1:0]),
      .rd_data(blink_rd_data)
  );

  // Keep one packet link table per feed. A feed drains only packets it linked itself, and
  // its tracker writes links with no backpressure at up to one a cycle, more than one shared
  // write port could take for every feed at once.
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_plink
    pfh_ram_1r1w #(
        .WIDTH(BLK_W),
        .DEPTH(STORE_BLOCKS)
    ) u_plink_ram (
        .clk    (clk),
        .wr_en  (plink_wr_valid[f]),
        .wr_addr(plink_wr_from[f][ADDR_W-1:0]),
        .wr_data(plink_wr_to[f]),
        .rd_en  (plink_rd_req[f]),
        .rd_addr(plink_rd_blk[f][ADDR_W-1:0]),
        .rd_data(plink_rd_data[f])
    );
  end

  // Return read results one cycle after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blink_rd_resp <= '0;
      plink_rd_resp <= '0;
    end else begin
      blink_rd_resp <= blink_rd_grant;
      plink_rd_resp <= plink_rd_req;
    end
  end

endmodule
