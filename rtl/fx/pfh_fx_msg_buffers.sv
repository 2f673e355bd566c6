// Engine message buffers

module pfh_fx_msg_buffers
  import pfh_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 3,
    parameter  int unsigned CONTEXTS = 4,
    localparam int unsigned PTR_W    = $clog2(BUFFERS),
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input logic           clk,
    input logic           rst_n,
          pfh_cfg_if.unit cfg,

    // Message input, ready from the store
    input logic                   msg_valid,
    input logic                   msg_ready,
    input msg_meta_t              msg_meta,
    input logic      [MSG_DW-1:0] msg_data,

    // Jump table write from the store
    input logic                    jt_write,
    input logic      [JADDR_W-1:0] jt_addr,
    input jt_entry_t               jt_data,

    // Running program and the result contexts in use
    input logic                   running,
    input logic                   e1_valid,
    input logic                   step_last,
    input seq_op_e                seq_op,
    input logic                   fetch_stolen,
    input logic                   taken,
    input logic    [   CTX_W-1:0] free_ctx,
    input logic    [CONTEXTS-1:0] ctx_valid,

    // Next message to start
    output logic  start_ready,
    output logic  start_unknown,
    output upc_t  start_pc,
    output logic  start_bank,
    output slot_t start_slot,

    // Room for another message
    output logic room_now,
    output logic room_at_start,

    // Record fields of the message that started the cycle before
    output msg_meta_t       alloc_meta,
    output logic      [7:0] alloc_type,

    // Running message and its stop tables
    output logic [       MSG_DW-1:0]      run_data,
    output logic [    MSG_LEN_W-1:0]      run_len,
    output logic [MSG_MAX_BYTES-1:0]      run_stops,
    output logic [MSG_MAX_BYTES-1:0][6:0] run_before,
    output logic [    MSG_LEN_W-1:0]      run_total,

    // Buffer state
    output logic [BUFFERS-1:0] buf_full,
    output logic [  PTR_W-1:0] load_ptr,
    output logic [  PTR_W-1:0] run_ptr
);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == PTR_W'(BUFFERS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic      [      BUFFERS-1:0][MSG_DW-1:0] buf_data;
  msg_meta_t                                 buf_meta       [BUFFERS];
  logic      [      BUFFERS-1:0][       7:0] buf_type;
  logic      [      BUFFERS-1:0]             buf_type_ok;
  logic      [      BUFFERS-1:0]             buf_known;
  logic      [      BUFFERS-1:0]             buf_unknown;
  upc_t                                      buf_start      [BUFFERS];

  ptr_t                                      start_ptr;
  ptr_t                                      lookup_ptr;
  logic      [        PTR_W-1:0]             waiting;
  logic                                      lookup_pending;
  logic                                      accept;
  logic                                      capture;

  logic      [              6:0]             type_offset;
  logic      [              7:0]             in_type;
  logic                                      in_type_ok;
  logic      [       MSG_DW-1:0]             start_data;
  logic      [MSG_MAX_BYTES-1:0]             start_stops;
  logic      [MSG_MAX_BYTES-1:0][       6:0] start_before;
  logic      [    MSG_LEN_W-1:0]             start_total;
  msg_meta_t                                 start_meta;

  logic                                      lookup_en;
  logic      [      JADDR_W-1:0]             lookup_addr;
  jt_entry_t                                 lookup_data;
  logic                                      fetch_last;
  logic                                      run_done;
  logic                                      start_free;
  logic                                      start_go;
  logic                                      start_run;
  logic                                      start_error;
  logic      [      BUFFERS-1:0]             full_next;
  ptr_t                                      load_next;
  logic      [        PTR_W-1:0]             waiting_next;

  // The store takes a message only when it can start as soon as its jump table entry is
  // read, from the room flags below. A taken branch or a full set of result contexts can
  // still hold it back, which costs latency only.
  assign accept = msg_valid && msg_ready;

  // Find the type byte as the message arrives
  always_comb begin
    type_offset = cfg.slot[msg_meta.slot].type_offset;
    in_type_ok = ({1'b0, type_offset} < msg_meta.len);
    in_type = in_type_ok ? msg_data[8*type_offset+:8] : 8'd0;
  end

  // Read the jump table for every offered message, so the RAM enable does not wait for
  // the ready, which depends on the microword just read
  assign lookup_en   = msg_valid;
  assign lookup_addr = {msg_meta.bank, msg_meta.slot, in_type};

  pfh_ram_1p #(
      .WIDTH(JT_W),
      .DEPTH(1 << JADDR_W)
  ) u_jump_ram (
      .clk  (clk),
      .en   (jt_write || lookup_en),
      .we   (jt_write),
      .addr (jt_write ? jt_addr : lookup_addr),
      .wdata(jt_data),
      .rdata(lookup_data)
  );

  // Decide the start and the end of the running message as the fetch does
  always_comb begin
    fetch_last = e1_valid && ((seq_op == SEQ_END) || step_last);
    run_done = fetch_last && !taken;
    start_free = (!running || fetch_last) && start_ready && !ctx_valid[free_ctx] &&
                 (start_unknown || !fetch_stolen);
    start_go = start_free && !taken;
    start_run = start_go && !start_unknown;
    start_error = start_go && start_unknown;
  end

  // Count the stops of the next message as it starts. Only the running message keeps a
  // count table, which is loaded at the same edge as the run pointer.
  always_comb begin
    start_data = buf_data[start_ptr];
    for (int i = 0; i < MSG_MAX_BYTES; i++) begin
      start_stops[i] = (MSG_LEN_W'(i) < start_meta.len) && start_data[8*i+7];
    end
  end

  pfh_fx_stop_prefix u_prefix (
      .stops       (start_stops),
      .stops_before(start_before),
      .total       (start_total)
  );

  // Offer the oldest message, straight from the jump table in its lookup cycle
  always_comb begin
    if (buf_known[start_ptr]) begin
      start_ready   = buf_full[start_ptr];
      start_unknown = buf_unknown[start_ptr];
      start_pc      = buf_start[start_ptr];
    end else begin
      start_ready   = buf_full[start_ptr] && lookup_pending && (lookup_ptr == start_ptr);
      start_unknown = !lookup_data.valid || !buf_type_ok[start_ptr];
      start_pc      = lookup_data.start;
    end
  end

  assign start_meta = buf_meta[start_ptr];
  assign start_bank = start_meta.bank;
  assign start_slot = start_meta.slot;

  // Work out the buffer state of the next cycle
  always_comb begin
    full_next = buf_full;
    if (accept) full_next[load_ptr] = 1'b1;
    if (start_error) full_next[start_ptr] = 1'b0;
    if (run_done) full_next[run_ptr] = 1'b0;
    load_next = accept ? next_ptr(load_ptr) : load_ptr;
    waiting_next = waiting + PTR_W'(accept) - PTR_W'(start_go);
  end

  // Track buffer state, and flag the room for the store's ready in registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_full <= '0;
      buf_known <= '0;
      load_ptr <= '0;
      start_ptr <= '0;
      run_ptr <= '0;
      waiting <= '0;
      lookup_pending <= 1'b0;
      lookup_ptr <= '0;
      room_now <= 1'b0;
      room_at_start <= 1'b0;
    end else begin
      buf_full <= full_next;
      load_ptr <= load_next;
      waiting <= waiting_next;
      room_now <= !full_next[load_next] && (waiting_next == '0);
      room_at_start <= !full_next[load_next] && (waiting_next == PTR_W'(1));
      lookup_pending <= accept;
      if (accept) begin
        buf_known[load_ptr] <= 1'b0;
        lookup_ptr <= load_ptr;
      end
      if (lookup_pending) begin
        buf_known[lookup_ptr] <= 1'b1;
      end
      if (start_go) begin
        start_ptr <= next_ptr(start_ptr);
      end
      if (start_run) begin
        run_ptr <= start_ptr;
      end
    end
  end

  // Write every offered message into the free buffer, taken or not, so the wide load
  // does not wait for the ready. A copy that was not taken sits in a free buffer only.
  assign capture = msg_valid && !buf_full[load_ptr];

  // Load data and program starts, and the stop tables of the message that starts
  always_ff @(posedge clk) begin
    if (capture) begin
      buf_data[load_ptr] <= msg_data;
      buf_meta[load_ptr] <= msg_meta;
      buf_type[load_ptr] <= in_type;
      buf_type_ok[load_ptr] <= in_type_ok;
    end
    if (lookup_pending) begin
      buf_start[lookup_ptr]   <= lookup_data.start;
      buf_unknown[lookup_ptr] <= !lookup_data.valid || !buf_type_ok[lookup_ptr];
    end
    if (start_go) begin
      alloc_meta <= start_meta;
      alloc_type <= buf_type[start_ptr];
    end
    if (start_run) begin
      run_stops  <= start_stops;
      run_before <= start_before;
      run_total  <= start_total;
    end
  end

  // Limit the length to the buffer, so no byte past it reads as part of the message
  always_comb begin
    run_data = buf_data[run_ptr];
    run_len  = buf_meta[run_ptr].len;
    if (run_len > MSG_LEN_W'(MSG_MAX_BYTES)) run_len = MSG_LEN_W'(MSG_MAX_BYTES);
  end

endmodule
