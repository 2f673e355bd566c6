// One-read one-write RAM wrapper

module pfh_ram_1r1w
  import pfh_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Register file catalog
  localparam int unsigned MACRO_RF_128X64 = 0;
  localparam int unsigned MACRO_RF_64X64 = 1;
  localparam int unsigned MACRO_RF_32X46 = 2;
  localparam int unsigned MACRO_KINDS = 3;

  function automatic ram_catalog_t catalog();
    ram_catalog_t macros;
    macros = '0;
    macros[MACRO_RF_128X64] = '{width: 16'd64, depth: 16'd128, area: 32'd275188};
    macros[MACRO_RF_64X64] = '{width: 16'd64, depth: 16'd64, area: 32'd229324};
    macros[MACRO_RF_32X46] = '{width: 16'd46, depth: 16'd32, area: 32'd82413};
    return macros;
  endfunction

  localparam ram_catalog_t CATALOG = catalog();

  localparam bit FLOPS = (WIDTH * DEPTH <= RAM_FLOP_MAX_BITS);
  localparam int unsigned MACRO = ram_pick(CATALOG, MACRO_KINDS, WIDTH, DEPTH, 1'b1);

  if (FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    // Read port, old data on a same-address collision
    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end

  end else begin : g_macros

    localparam int unsigned MACRO_W = int'(CATALOG[MACRO].width);
    localparam int unsigned MACRO_D = int'(CATALOG[MACRO].depth);
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned LANES = ram_lanes(MACRO_W, WIDTH, 1'b1);
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
    localparam int unsigned WORDS = (DEPTH + LANES - 1) / LANES;
    localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
    localparam int unsigned COLS = (LANES * WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (WORDS + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [ WORD_AW-1:0] wr_word;
    logic [ WORD_AW-1:0] rd_word;
    logic [  LANE_W-1:0] wr_lane;
    logic [  LANE_W-1:0] read_lane;
    logic [MACRO_AW-1:0] wr_macro_addr;
    logic [MACRO_AW-1:0] rd_macro_addr;
    logic [   ROW_W-1:0] wr_row;
    logic [   ROW_W-1:0] rd_row;
    logic [   ROW_W-1:0] read_row;
    logic [    ROWS-1:0] row_wen;
    logic [    ROWS-1:0] row_ren;
    logic [   PAD_W-1:0] pad_wdata;
    logic [   PAD_W-1:0] pad_wmask;
    logic [   PAD_W-1:0] row_wmask     [ROWS];
    logic [   PAD_W-1:0] word_rdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns of the last macro are never read
    logic [   PAD_W-1:0] row_rdata     [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into word and lane, and remember the lane of the last read
    if (LANES > 1) begin : g_lanes
      assign wr_word = wr_addr[ADDR_W-1:LANE_W];
      assign rd_word = rd_addr[ADDR_W-1:LANE_W];
      assign wr_lane = wr_addr[LANE_W-1:0];
      always_ff @(posedge clk) begin
        if (rd_en) read_lane <= rd_addr[LANE_W-1:0];
      end
    end else begin : g_one_lane
      assign wr_word   = wr_addr;
      assign rd_word   = rd_addr;
      assign wr_lane   = '0;
      assign read_lane = '0;
    end

    // Split the word address into a macro row and a macro address
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_word[WORD_AW-1:MACRO_AW];
      assign rd_row = rd_word[WORD_AW-1:MACRO_AW];
      assign wr_macro_addr = wr_word[MACRO_AW-1:0];
      assign rd_macro_addr = rd_word[MACRO_AW-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign wr_macro_addr = MACRO_AW'(wr_word);
      assign rd_macro_addr = MACRO_AW'(rd_word);
    end

    // Place the word in its lane
    always_comb begin
      pad_wdata = '0;
      pad_wmask = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pad_wdata[lane*WIDTH+:WIDTH] = wr_data;
        if (wr_lane == LANE_W'(lane)) pad_wmask[lane*WIDTH+:WIDTH] = '1;
      end
    end

    // Enable only the addressed rows
    always_comb begin
      row_wen = '0;
      row_ren = '0;
      row_wen[wr_row] = wr_en;
      row_ren[rd_row] = rd_en;
    end

    // Gate the lane mask with each row's own select. One shared lane select would drive the mask
    // pins of every row, which dominates the write path until placement buffers it. A one-lane
    // word keeps its constant mask, since row_wen picks the row and a row select would fan out.
    always_comb begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        row_wmask[r] = ((LANES == 1) || (wr_row == ROW_W'(r))) ? pad_wmask : '0;
      end
    end

    // Remember the row of the last read
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (rd_en) read_row <= rd_row;
      end
    end else begin : g_no_read_row
      assign read_row = '0;
    end

    // Select the read word and lane. Read data is valid only in the cycle after a read.
    assign word_rdata = row_rdata[read_row];
    assign rd_data = word_rdata[read_lane*WIDTH+:WIDTH];

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_RF_128X64) begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_macro_addr),
              .wdata_in (pad_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in (row_wmask[r][c*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO == MACRO_RF_64X64) begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_macro_addr),
              .wdata_in (pad_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in (row_wmask[r][c*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_macro_addr),
              .wdata_in (pad_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in (row_wmask[r][c*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

  end

endmodule
