// Microcode and jump table store of one engine

module pfh_fx_ucode_store
  import pfh_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           pfh_ucode_if.engine ucode,
    output logic               write_done,

    // Microword fetch, data the next cycle
    input  logic                 fetch_en,
    input  logic   [UADDR_W-1:0] fetch_addr,
    output uword_t               fetch_data,
    output logic                 fetch_stolen,

    // Jump table lookup, data the next cycle
    input  logic                    lookup_en,
    input  logic      [JADDR_W-1:0] lookup_addr,
    output jt_entry_t               lookup_data,
    output logic                    lookup_stolen
);

  localparam int unsigned UWORDS = 1 << UADDR_W;
  localparam int unsigned JT_WORDS = 1 << JADDR_W;

  // Pending CSR writes
  logic                    uc_seen;
  logic                    jt_seen;
  logic                    uc_take;
  logic                    jt_take;
  logic                    uc_pending;
  logic      [UADDR_W-1:0] uc_addr;
  uword_t                  uc_data;
  logic                    jt_pending;
  logic      [JADDR_W-1:0] jt_addr;
  jt_entry_t               jt_data;
  logic                    uc_write;
  logic                    jt_write;

  // Take each request once, whether the CSR pulses it or holds it until every engine is done
  assign uc_take = ucode.uc_valid && !uc_seen;
  assign jt_take = ucode.jt_valid && !jt_seen;

  // A pending write takes the next cycle of its RAM from a fetch or from a new message
  assign uc_write = uc_pending;
  assign jt_write = jt_pending;
  assign fetch_stolen = uc_write;
  assign lookup_stolen = jt_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_seen <= 1'b0;
      jt_seen <= 1'b0;
      uc_pending <= 1'b0;
      jt_pending <= 1'b0;
      write_done <= 1'b0;
    end else begin
      uc_seen <= ucode.uc_valid;
      jt_seen <= ucode.jt_valid;
      if (uc_take) begin
        uc_pending <= 1'b1;
      end else if (uc_write) begin
        uc_pending <= 1'b0;
      end
      if (jt_take) begin
        jt_pending <= 1'b1;
      end else if (jt_write) begin
        jt_pending <= 1'b0;
      end
      write_done <= uc_write || jt_write;
    end
  end

  always_ff @(posedge clk) begin
    if (uc_take) begin
      uc_addr <= ucode.uc_addr;
      uc_data <= ucode.uc_data;
    end
    if (jt_take) begin
      jt_addr <= ucode.jt_addr;
      jt_data <= ucode.jt_data;
    end
  end

  // Microcode RAM, split into 39-bit columns from the top. Each wide column maps onto four
  // 2048x39 macros, so its read select is four rows deep instead of the 32 rows of a
  // 256x128 tiling. The narrow column at the bottom holds slot 0 fields that are used only
  // in the second stage, where its deeper read select does no harm.
  localparam int unsigned UC_COLUMN_W = 39;
  localparam int unsigned UC_COLUMNS = (UWORD_W + UC_COLUMN_W - 1) / UC_COLUMN_W;

  logic [UWORD_W-1:0] uc_bits;
  logic [UWORD_W-1:0] uc_rdata;

  assign uc_bits = uc_data;

  for (genvar c = 0; c < UC_COLUMNS; c++) begin : g_ucode_column
    localparam int unsigned TOP = UWORD_W - c * UC_COLUMN_W;
    localparam int unsigned WIDTH = (TOP < UC_COLUMN_W) ? TOP : UC_COLUMN_W;

    pfh_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(UWORDS)
    ) u_ucode_ram (
        .clk  (clk),
        .en   (uc_write || fetch_en),
        .we   (uc_write),
        .addr (uc_write ? uc_addr : fetch_addr),
        .wdata(uc_bits[TOP-WIDTH+:WIDTH]),
        .rdata(uc_rdata[TOP-WIDTH+:WIDTH])
    );
  end

  assign fetch_data = uword_t'(uc_rdata);

  // Jump table RAM
  logic [JT_W-1:0] jt_rdata;

  pfh_ram_1p #(
      .WIDTH(JT_W),
      .DEPTH(JT_WORDS)
  ) u_jump_ram (
      .clk  (clk),
      .en   (jt_write || lookup_en),
      .we   (jt_write),
      .addr (jt_write ? jt_addr : lookup_addr),
      .wdata(jt_data),
      .rdata(jt_rdata)
  );

  assign lookup_data = jt_entry_t'(jt_rdata);

endmodule
