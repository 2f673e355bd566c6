// Reorder store data banks

module pfh_store_banks
  import pfh_pkg::*;
#(
    parameter  int unsigned NUM_SRC      = 9,
    parameter  int unsigned NUM_FEEDS    = 4,
    parameter  int unsigned STORE_BLOCKS = 4096,
    parameter  int unsigned STORE_BANKS  = 4,
    localparam int unsigned BLOCK_DW     = BLOCK_BYTES * 8
) (
    input logic clk,
    input logic rst_n,

    // Block writes of the store writers
    input  logic [ NUM_SRC-1:0] write_req,
    input  blk_t                write_blk  [NUM_SRC],
    input  logic [BLOCK_DW-1:0] write_data [NUM_SRC],
    output logic [ NUM_SRC-1:0] write_grant,

    // Block reads of the drain readers
    input  logic [NUM_FEEDS-1:0] read_req,
    input  blk_t                 read_blk  [NUM_FEEDS],
    output logic [NUM_FEEDS-1:0] read_grant,
    output logic [NUM_FEEDS-1:0] read_resp,
    output logic [ BLOCK_DW-1:0] read_data [NUM_FEEDS]
);

  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned ROWS = STORE_BLOCKS / STORE_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int unsigned FEED_IDX_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  // A write is chosen one cycle ahead and holds its bank in the next cycle, when the writer sees
  // its grant and still drives the block. The readers ask from flops and are granted in the cycle
  // they ask, on every bank that no write holds.
  logic [    NUM_SRC-1:0] write_pick;
  logic [  SRC_IDX_W-1:0] write_pick_index;
  logic                   write_pick_valid;
  logic [  SRC_IDX_W-1:0] write_index;
  logic [STORE_BANKS-1:0] write_hold;
  logic [      ROW_W-1:0] write_row;
  logic [   BLOCK_DW-1:0] write_word;

  // Split every block number into bank and row
  logic [     BANK_W-1:0] write_bank_of    [  NUM_SRC];
  logic [     BANK_W-1:0] read_bank_of     [NUM_FEEDS];
  logic [      ROW_W-1:0] read_row_of      [NUM_FEEDS];

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      write_bank_of[s] = write_blk[s][BANK_W-1:0];
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      read_bank_of[f] = read_blk[f][BANK_W-1:0];
      read_row_of[f]  = read_blk[f][ADDR_W-1:BANK_W];
    end
  end

  // Find the banks where a write kept a reader waiting this cycle
  logic [STORE_BANKS-1:0] read_blocked;

  always_comb begin
    read_blocked = '0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (read_req[f] && write_hold[read_bank_of[f]]) read_blocked[read_bank_of[f]] = 1'b1;
    end
  end

  // Choose the next write, away from those banks so that reads and writes of a bank take turns.
  // The writer granted now still asks for the same block and is passed over.
  logic [NUM_SRC-1:0] writer_request;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      writer_request[s] = write_req[s] && !write_grant[s] && !read_blocked[write_bank_of[s]];
    end
  end

  pfh_rr_arb #(
      .N(NUM_SRC)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (writer_request),
      .advance    (1'b1),
      .grant      (write_pick),
      .grant_index(write_pick_index),
      .grant_valid(write_pick_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_grant <= '0;
      write_hold  <= '0;
      write_index <= '0;
      write_row   <= '0;
    end else begin
      write_grant <= write_pick;
      write_hold  <= '0;
      if (write_pick_valid) begin
        write_hold[write_bank_of[write_pick_index]] <= 1'b1;
        write_index <= write_pick_index;
        write_row <= write_blk[write_pick_index][ADDR_W-1:BANK_W];
      end
    end
  end

  assign write_word = write_data[write_index];

  // Grant the readers bank by bank
  logic [NUM_FEEDS-1:0] bank_grant[STORE_BANKS];
  logic [ BLOCK_DW-1:0] bank_rdata[STORE_BANKS];

  for (genvar b = 0; b < STORE_BANKS; b++) begin : g_bank
    logic [NUM_FEEDS-1:0] request;
    /* verilator lint_off UNUSEDSIGNAL */
    // The one-hot grant steers the RAM instead.
    logic [FEED_IDX_W-1:0] grant_index;
    /* verilator lint_on UNUSEDSIGNAL */
    logic grant_valid;
    logic [ROW_W-1:0] row;

    // Select the readers aimed at this bank while no write holds it
    always_comb begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        request[f] = read_req[f] && (read_bank_of[f] == BANK_W'(b)) && !write_hold[b];
      end
    end

    pfh_rr_arb #(
        .N(NUM_FEEDS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (1'b1),
        .grant      (bank_grant[b]),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    // Steer the write row or the granted reader's row to the RAM
    always_comb begin
      row = write_row;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (bank_grant[b][f]) row = read_row_of[f];
      end
    end

    pfh_ram_1p #(
        .WIDTH(BLOCK_DW),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (write_hold[b] || grant_valid),
        .we   (write_hold[b]),
        .addr (row),
        .wdata(write_word),
        .rdata(bank_rdata[b])
    );
  end

  // Collect the read grants
  always_comb begin
    read_grant = '0;
    for (int b = 0; b < STORE_BANKS; b++) begin
      read_grant = read_grant | bank_grant[b];
    end
  end

  // Return read data from the bank that was read
  logic [BANK_W-1:0] resp_bank[NUM_FEEDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_resp <= '0;
    end else begin
      read_resp <= read_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (read_grant[f]) resp_bank[f] <= read_bank_of[f];
    end
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_read_data
    assign read_data[f] = bank_rdata[resp_bank[f]];
  end

endmodule
