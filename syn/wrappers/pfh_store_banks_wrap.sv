// Store data bank synthesis wrapper

module pfh_store_banks_wrap
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_ENGINES = 4,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,

    localparam int unsigned NUM_SRC      = NUM_LINES + 1,
    localparam int unsigned STORE_BLOCKS = STORE_KIB * 1024 / BLOCK_BYTES,
    localparam int unsigned BLOCK_DW     = BLOCK_BYTES * 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [  NUM_SRC-1:0]               write_req,
    input  blk_t [  NUM_SRC-1:0]               write_blk,
    input  logic [  NUM_SRC-1:0][BLOCK_DW-1:0] write_data,
    output logic [  NUM_SRC-1:0]               write_grant,
    input  logic [NUM_FEEDS-1:0]               read_req,
    input  blk_t [NUM_FEEDS-1:0]               read_blk,
    output logic [NUM_FEEDS-1:0]               read_grant,
    output logic [NUM_FEEDS-1:0]               read_resp,
    output logic [NUM_FEEDS-1:0][BLOCK_DW-1:0] read_data
);

  blk_t                write_blk_array [  NUM_SRC];
  logic [BLOCK_DW-1:0] write_data_array[  NUM_SRC];
  blk_t                read_blk_array  [NUM_FEEDS];
  logic [BLOCK_DW-1:0] read_data_array [NUM_FEEDS];

  // Unpack the source and feed ports
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    assign write_blk_array[source]  = write_blk[source];
    assign write_data_array[source] = write_data[source];
  end
  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    assign read_blk_array[feed] = read_blk[feed];
    assign read_data[feed]      = read_data_array[feed];
  end

  pfh_store_banks #(
      .NUM_SRC     (NUM_SRC),
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS),
      .STORE_BANKS (STORE_BANKS)
  ) u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_req  (write_req),
      .write_blk  (write_blk_array),
      .write_data (write_data_array),
      .write_grant(write_grant),
      .read_req   (read_req),
      .read_blk   (read_blk_array),
      .read_grant (read_grant),
      .read_resp  (read_resp),
      .read_data  (read_data_array)
  );
endmodule
