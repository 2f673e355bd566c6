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

  localparam int unsigned PORTS = NUM_SRC + NUM_FEEDS;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned ROWS = STORE_BLOCKS / STORE_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ADDR_W = $clog2(STORE_BLOCKS);

  // Requests of every port, writers first
  logic [ PORTS-1:0] port_req;
  logic [BANK_W-1:0] port_bank[PORTS];
  logic [ ROW_W-1:0] port_row [PORTS];

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      port_req[s]  = write_req[s];
      port_bank[s] = write_blk[s][BANK_W-1:0];
      port_row[s]  = write_blk[s][ADDR_W-1:BANK_W];
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      port_req[NUM_SRC+f]  = read_req[f];
      port_bank[NUM_SRC+f] = read_blk[f][BANK_W-1:0];
      port_row[NUM_SRC+f]  = read_blk[f][ADDR_W-1:BANK_W];
    end
  end

  logic [PORTS-1:0] bank_grant[STORE_BANKS];
  logic [BLOCK_DW-1:0] bank_rdata[STORE_BANKS];

  for (genvar b = 0; b < STORE_BANKS; b++) begin : g_bank
    logic [PORTS-1:0] request;
    /* verilator lint_off UNUSEDSIGNAL */
    // The one-hot grant steers the RAM instead.
    logic [PORT_W-1:0] grant_index;
    /* verilator lint_on UNUSEDSIGNAL */
    logic grant_valid;
    logic write;
    logic [ROW_W-1:0] row;
    logic [BLOCK_DW-1:0] wdata;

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

    // Steer the granted port to the RAM
    always_comb begin
      write = 1'b0;
      row   = '0;
      wdata = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (bank_grant[b][p]) row = port_row[p];
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (bank_grant[b][s]) begin
          write = 1'b1;
          wdata = write_data[s];
        end
      end
    end

    pfh_ram_1p #(
        .WIDTH(BLOCK_DW),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (grant_valid),
        .we   (write),
        .addr (row),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  // Collect the grants of every port
  always_comb begin
    write_grant = '0;
    read_grant  = '0;
    for (int b = 0; b < STORE_BANKS; b++) begin
      write_grant = write_grant | bank_grant[b][NUM_SRC-1:0];
      read_grant  = read_grant | bank_grant[b][PORTS-1:NUM_SRC];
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
      if (read_grant[f]) resp_bank[f] <= port_bank[NUM_SRC+f];
    end
  end

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_read_data
    assign read_data[f] = bank_rdata[resp_bank[f]];
  end

endmodule
