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

  localparam int unsigned PORTS = 1 + NUM_FEEDS;
  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned ROWS = STORE_BLOCKS / STORE_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);
  localparam int unsigned SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  // Hold the chosen writer until its bank takes the write. A bare pick would move to any
  // writer that starts asking in between, and each new pick would start its own bank wait.
  logic [  NUM_SRC-1:0] turn;
  logic                 turn_held;
  logic [  NUM_SRC-1:0] writer_request;
  logic [  NUM_SRC-1:0] writer_pick;
  logic [SRC_IDX_W-1:0] writer_index;
  logic                 writer_valid;
  logic                 write_taken;

  assign writer_request = turn_held ? (turn & write_req) : write_req;

  pfh_rr_arb #(
      .N(NUM_SRC)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (writer_request),
      .advance    (write_taken),
      .grant      (writer_pick),
      .grant_index(writer_index),
      .grant_valid(writer_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_held <= 1'b0;
      turn      <= '0;
    end else begin
      turn_held <= writer_valid && !write_taken;
      turn      <= writer_pick;
    end
  end

  // Select the chosen block once for every bank
  logic [BANK_W-1:0] write_bank;
  logic [ROW_W-1:0] write_row;
  logic [BLOCK_DW-1:0] write_word;

  assign write_bank = write_blk[writer_index][BANK_W-1:0];
  assign write_row  = write_blk[writer_index][ADDR_W-1:BANK_W];
  assign write_word = write_data[writer_index];

  // Requests of every port, the chosen write first
  logic [ PORTS-1:0] port_req;
  logic [BANK_W-1:0] port_bank[PORTS];
  logic [ ROW_W-1:0] port_row [PORTS];

  always_comb begin
    port_req[0]  = writer_valid;
    port_bank[0] = write_bank;
    port_row[0]  = write_row;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      port_req[1+f]  = read_req[f];
      port_bank[1+f] = read_blk[f][BANK_W-1:0];
      port_row[1+f]  = read_blk[f][ADDR_W-1:BANK_W];
    end
  end

  logic [   PORTS-1:0] bank_grant[STORE_BANKS];
  logic [BLOCK_DW-1:0] bank_rdata[STORE_BANKS];

  for (genvar b = 0; b < STORE_BANKS; b++) begin : g_bank
    logic [PORTS-1:0] request;
    /* verilator lint_off UNUSEDSIGNAL */
    // The one-hot grant steers the RAM instead.
    logic [$clog2(PORTS)-1:0] grant_index;
    /* verilator lint_on UNUSEDSIGNAL */
    logic grant_valid;
    logic [ROW_W-1:0] row;

    // Select the ports aimed at this bank
    always_comb begin
      for (int p = 0; p < PORTS; p++) begin
        request[p] = port_req[p] && (port_bank[p] == BANK_W'(b));
      end
    end

    pfh_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (1'b1),
        .grant      (bank_grant[b]),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    // Steer the granted port's row to the RAM
    always_comb begin
      row = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (bank_grant[b][p]) row = port_row[p];
      end
    end

    pfh_ram_1p #(
        .WIDTH(BLOCK_DW),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (grant_valid),
        .we   (bank_grant[b][0]),
        .addr (row),
        .wdata(write_word),
        .rdata(bank_rdata[b])
    );
  end

  // Collect the grants of every port
  always_comb begin
    write_taken = 1'b0;
    read_grant  = '0;
    for (int b = 0; b < STORE_BANKS; b++) begin
      write_taken = write_taken | bank_grant[b][0];
      read_grant  = read_grant | bank_grant[b][PORTS-1:1];
    end
  end

  assign write_grant = write_taken ? writer_pick : '0;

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
      if (read_grant[f]) resp_bank[f] <= port_bank[1+f];
    end
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_read_data
    assign read_data[f] = bank_rdata[resp_bank[f]];
  end

endmodule
