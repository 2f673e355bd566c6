// One-port RAM wrapper

module pfh_ram_1p
  import pfh_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro catalog
  localparam int unsigned MACRO_7_256X256 = 0;
  localparam int unsigned MACRO_7_64X256 = 1;
  localparam int unsigned MACRO_7_2048X39 = 2;
  localparam int unsigned MACRO_7_128X64 = 3;
  localparam int unsigned MACRO_7_256X32 = 4;
  localparam int unsigned MACRO_256X128 = 5;
  localparam int unsigned MACRO_256X64 = 6;
  localparam int unsigned MACRO_512X8 = 7;
  localparam int unsigned MACRO_KINDS = 8;

  function automatic ram_catalog_t catalog();
    ram_catalog_t macros;
    macros = '0;
    macros[MACRO_7_256X256] = '{width: 16'd256, depth: 16'd256, area: 32'd2751883};
    macros[MACRO_7_64X256] = '{width: 16'd256, depth: 16'd64, area: 32'd1517411};
    macros[MACRO_7_2048X39] = '{width: 16'd39, depth: 16'd2048, area: 32'd3353857};
    macros[MACRO_7_128X64] = '{width: 16'd64, depth: 16'd128, area: 32'd343985};
    macros[MACRO_7_256X32] = '{width: 16'd32, depth: 16'd256, area: 32'd343985};
    macros[MACRO_256X128] = '{width: 16'd128, depth: 16'd256, area: 32'd1375941};
    macros[MACRO_256X64] = '{width: 16'd64, depth: 16'd256, area: 32'd687971};
    macros[MACRO_512X8] = '{width: 16'd8, depth: 16'd512, area: 32'd171993};
    return macros;
  endfunction

  localparam ram_catalog_t CATALOG = catalog();

  localparam bit FLOPS = (WIDTH * DEPTH <= RAM_FLOP_MAX_BITS);
  localparam int unsigned MACRO = ram_pick(CATALOG, MACRO_KINDS, WIDTH, DEPTH, 1'b0);

  if (FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO_W = int'(CATALOG[MACRO].width);
    localparam int unsigned MACRO_D = int'(CATALOG[MACRO].depth);
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [MACRO_AW-1:0] macro_addr;
    logic [   ROW_W-1:0] row;
    logic [   ROW_W-1:0] read_row;
    logic [   PAD_W-1:0] pad_wdata;
    logic [    ROWS-1:0] row_ce;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns of the last macro are never read
    logic [   PAD_W-1:0] row_rdata  [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into a macro row and a macro address
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_AW];
      assign macro_addr = addr[MACRO_AW-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_AW'(addr);
    end

    assign pad_wdata = PAD_W'(wdata);

    // Enable only the addressed row
    always_comb begin
      row_ce = '0;
      row_ce[row] = en;
    end

    // Remember the row of the last read
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (en && !we) read_row <= row;
      end
    end else begin : g_no_read_row
      assign read_row = '0;
    end

    // Select the read row. Read data is valid only in the cycle after a read.
    assign rdata = row_rdata[read_row][WIDTH-1:0];

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_7_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_7_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_7_2048X39) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_7_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_7_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_256X128) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_256X64) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_m
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[r]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

  end

endmodule
