// One-port RAM wrapper

module pfh_ram_1p #(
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
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_NONE = 0;
  localparam int unsigned MACRO_7_256X256 = 1;
  localparam int unsigned MACRO_7_64X256 = 2;
  localparam int unsigned MACRO_7_2048X39 = 3;
  localparam int unsigned MACRO_7_128X64 = 4;
  localparam int unsigned MACRO_7_256X32 = 5;
  localparam int unsigned MACRO_256X128 = 6;
  localparam int unsigned MACRO_256X64 = 7;
  localparam int unsigned MACRO_512X8 = 8;
  localparam int unsigned MACRO_KINDS = 8;

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      MACRO_7_256X256: return 256;
      MACRO_7_64X256:  return 256;
      MACRO_7_2048X39: return 39;
      MACRO_7_128X64:  return 64;
      MACRO_7_256X32:  return 32;
      MACRO_256X128:   return 128;
      MACRO_256X64:    return 64;
      default:         return 8;
    endcase
  endfunction

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      MACRO_7_64X256:  return 64;
      MACRO_7_2048X39: return 2048;
      MACRO_7_128X64:  return 128;
      MACRO_512X8:     return 512;
      default:         return 256;
    endcase
  endfunction

  // Area in 0.001 um2, from the macro libraries
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      MACRO_7_256X256: return 64'd2751883;
      MACRO_7_64X256:  return 64'd1517411;
      MACRO_7_2048X39: return 64'd3353857;
      MACRO_7_128X64:  return 64'd343985;
      MACRO_7_256X32:  return 64'd343985;
      MACRO_256X128:   return 64'd1375941;
      MACRO_256X64:    return 64'd687971;
      default:         return 64'd171993;
    endcase
  endfunction

  function automatic longint unsigned macro_tiles(int unsigned kind);
    longint unsigned cols;
    longint unsigned rows;
    cols = (longint'(WIDTH) + longint'(macro_width(kind)) - 1) / longint'(macro_width(kind));
    rows = (longint'(DEPTH) + longint'(macro_depth(kind)) - 1) / longint'(macro_depth(kind));
    return cols * rows;
  endfunction

  // Pick the smallest tiling, and among tilings within 0.1 percent the fewest macros
  function automatic int unsigned pick_macro();
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned best_tiles;
    longint unsigned area;
    best = MACRO_NONE;
    best_area = 0;
    best_tiles = 0;
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) return MACRO_NONE;
    for (int unsigned kind = 1; kind <= MACRO_KINDS; kind++) begin
      area = macro_tiles(kind) * macro_area(kind);
      if (best == MACRO_NONE || area * 1000 < best_area * 999 ||
          (area * 1000 <= best_area * 1001 && macro_tiles(
              kind
          ) < best_tiles)) begin
        best = kind;
        best_area = area;
        best_tiles = macro_tiles(kind);
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();

  if (MACRO == MACRO_NONE) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO_W = macro_width(MACRO);
    localparam int unsigned MACRO_D = macro_depth(MACRO);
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

    // Select the read row. The macros hold rd_out between reads, so no output register is needed.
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
