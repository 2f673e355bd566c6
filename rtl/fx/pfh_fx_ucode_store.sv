// Microcode store and fetch select of one engine

module pfh_fx_ucode_store
  import pfh_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 4,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input  logic               clk,
    input  logic               rst_n,
           pfh_ucode_if.engine ucode,
    output logic               write_done,

    // Running program, from the fetch registers
    input logic  running,
    input logic  e1_valid,
    input logic  step_last,
    input upc_t  e1_pc,
    input logic  next_valid,
    input upc_t  next_pc,
    input logic  run_bank,
    input slot_t run_slot,

    // Next message and the result contexts in use
    input logic                 start_ready,
    input logic                 start_unknown,
    input upc_t                 start_pc,
    input logic                 start_bank,
    input slot_t                start_slot,
    input logic  [   CTX_W-1:0] free_ctx,
    input logic  [CONTEXTS-1:0] ctx_valid,

    // Buffer room and the message input ready
    input  logic room_now,
    input  logic room_at_start,
    output logic msg_ready,

    // Microword, the cycle after its fetch
    output uword_t fetch_data,
    output logic   fetch_stolen,

    // Jump table write, taking the buffers' lookup cycle
    output logic                    jt_write,
    output logic      [JADDR_W-1:0] jt_addr,
    output jt_entry_t               jt_data
);

  localparam int unsigned UWORDS = 1 << UADDR_W;

  // Pending CSR writes
  logic                 uc_seen;
  logic                 jt_seen;
  logic                 uc_take;
  logic                 jt_take;
  logic                 uc_pending;
  logic   [UADDR_W-1:0] uc_addr;
  uword_t               uc_data;
  logic                 jt_pending;
  logic                 uc_write;

  // Take each request once, whether the CSR pulses it or holds it until every engine is done
  assign uc_take = ucode.uc_valid && !uc_seen;
  assign jt_take = ucode.jt_valid && !jt_seen;

  // A pending write takes the next cycle of its RAM from a fetch or from a new message
  assign uc_write = uc_pending;
  assign jt_write = jt_pending;
  assign fetch_stolen = uc_write;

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

  // Choose the next fetch address with the microword's own opcode as the last select,
  // as the microword arrives late from the RAM. The fetch registers follow the same
  // choice. Every other term comes from registers of the fetch, the buffers and the
  // result contexts.
  logic               word_next;
  logic               park_fetch;
  logic               start_first;
  upc_t               word_pc;
  logic [UADDR_W-1:0] other_addr;
  logic               fetch_en;
  logic [UADDR_W-1:0] fetch_addr;

  always_comb begin
    word_next = e1_valid && !step_last && (fetch_data.seq_op != SEQ_END);
    park_fetch = running && !e1_valid && next_valid;
    start_first = (!running || e1_valid) && start_ready && !ctx_valid[free_ctx] && !start_unknown;

    word_pc = (fetch_data.seq_op == SEQ_JUMP) ? fetch_data.target : e1_pc + 1'b1;
    other_addr = start_first ? {start_bank, start_slot, start_pc} : {run_bank, run_slot, next_pc};
    fetch_en = !uc_write && (word_next || park_fetch || start_first);
    fetch_addr = word_next ? {run_bank, run_slot, word_pc} : other_addr;
  end

  // Take a message when it can start as soon as its jump table entry is read, so that no
  // message waits out a whole program. A jump table write holds off the message for its
  // cycle. The room flags are registers, reset low, so the ready is low in reset.
  assign msg_ready = !jt_pending &&
      (room_now || (room_at_start && (!running || (e1_valid && fetch_data.seq_op == SEQ_END))));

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

endmodule
