// Field-extraction engine

module pfh_fx_engine
  import pfh_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          pfh_cfg_if.unit           cfg,
          pfh_ucode_if.engine       ucode,
          pfh_engine_done_if.engine done,
          pfh_msg_if.dst            msg,
          pfh_res_if.src            res
);

  localparam int unsigned BUFFERS = 3;
  localparam int unsigned PTR_W = $clog2(BUFFERS);
  localparam int unsigned FINDS = XSLOTS + 2;
  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned WINDOW = 32;
  localparam int unsigned FIELD_BYTES = 9;
  localparam int unsigned POS_W = MSG_LEN_W;
  localparam int unsigned ADDR_W = MSG_LEN_W + 1;
  localparam logic [POS_W-1:0] POS_MAX = '1;

  // Buffer state, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      BUFFERS-1:0]      buf_full;
  logic      [        PTR_W-1:0]      load_ptr;
  logic      [        PTR_W-1:0]      run_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Message buffers
  logic                               start_ready;
  logic                               start_unknown;
  upc_t                               start_pc;
  logic                               start_bank;
  slot_t                              start_slot;
  logic                               room_now;
  logic                               room_at_start;
  msg_meta_t                          alloc_meta;
  logic      [              7:0]      alloc_type;
  logic      [       MSG_DW-1:0]      run_data;
  logic      [    MSG_LEN_W-1:0]      run_len;
  logic      [MSG_MAX_BYTES-1:0]      run_stops;
  logic      [MSG_MAX_BYTES-1:0][6:0] run_before;
  logic      [        POS_W-1:0]      run_total;

  // Microcode store and fetch registers
  uword_t                             uw;
  logic                               fetch_stolen;
  logic                               jt_write;
  logic      [      JADDR_W-1:0]      jt_addr;
  jt_entry_t                          jt_data;
  logic                               running;
  logic                               e1_valid;
  logic                               step_last;
  upc_t                               e1_pc;
  logic                               next_valid;
  upc_t                               next_pc;
  logic                               run_bank;
  slot_t                              run_slot;
  logic      [        CTX_W-1:0]      free_ctx;
  logic                               alloc_valid;
  logic      [        CTX_W-1:0]      alloc_ctx;
  logic                               alloc_unknown;
  logic      [     CONTEXTS-1:0]      ctx_valid;

  pfh_fx_ucode_store #(
      .CONTEXTS(CONTEXTS)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .ucode        (ucode),
      .write_done   (done.wr_done),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .e1_pc        (e1_pc),
      .next_valid   (next_valid),
      .next_pc      (next_pc),
      .run_bank     (run_bank),
      .run_slot     (run_slot),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .free_ctx     (free_ctx),
      .ctx_valid    (ctx_valid),
      .room_now     (room_now),
      .room_at_start(room_at_start),
      .msg_ready    (msg.ready),
      .fetch_data   (uw),
      .fetch_stolen (fetch_stolen),
      .jt_write     (jt_write),
      .jt_addr      (jt_addr),
      .jt_data      (jt_data)
  );

  // Execution state
  logic     [   CTX_W-1:0]                    run_ctx;
  logic     [   POS_W-1:0]                    cursor;
  logic     [   POS_W-1:0]                    field_count;
  logic                                       pend_valid;
  logic     [   POS_W-1:0]                    pend_amount;

  // Second execute stage
  logic                                       e2_valid;
  logic                                       e2_last;
  logic                                       e2_step_error;
  logic     [   CTX_W-1:0]                    e2_ctx;
  xslot_t                                     e2_slot            [XSLOTS];
  logic     [  XSLOTS-1:0][FIELD_BYTES*8-1:0] e2_field;
  logic     [  XSLOTS-1:0][  FIELD_BYTES-1:0] e2_field_in_msg;
  conv_op_e                                   e2_conv_op;
  logic                                       e2_conv_field_mode;
  logic     [         4:0]                    e2_conv_len;
  logic     [         4:0]                    e2_conv_scale;
  logic     [         5:0]                    e2_conv_dest;
  logic     [WINDOW*8-1:0]                    e2_window;
  logic     [  WINDOW-1:0]                    e2_window_in_msg;
  seq_op_e                                    e2_seq_op;
  cond_e                                      e2_cond;
  logic     [         1:0]                    e2_cmp_slot;
  logic     [         7:0]                    e2_imm;
  upc_t                                       e2_target;
  adv_e                                       e2_adv_kind;
  logic     [         5:0]                    e2_adv_amount;

  // First stage
  logic                                       taken;
  logic                                       e1_live;
  logic                                       e1_last;
  logic                                       e1_step_error;
  logic     [         5:0]                    conv_length;

  // Cursor advance
  logic                                       conv_pending_now;
  logic                                       len_to_cursor;
  logic                                       len_to_pend;
  logic     [     POS_W:0]                    cursor_sum;
  logic     [   POS_W-1:0]                    cursor_now;
  logic     [   POS_W-1:0]                    pend_now;
  logic     [   POS_W-1:0]                    late_fixed;
  logic     [     POS_W:0]                    base_pos;
  logic     [     POS_W:0]                    moved;
  logic     [   POS_W-1:0]                    next_cursor;

  pfh_fx_msg_buffers #(
      .BUFFERS (BUFFERS),
      .CONTEXTS(CONTEXTS)
  ) u_buffers (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .msg_valid    (msg.valid),
      .msg_ready    (msg.ready),
      .msg_meta     (msg.meta),
      .msg_data     (msg.data),
      .jt_write     (jt_write),
      .jt_addr      (jt_addr),
      .jt_data      (jt_data),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .seq_op       (uw.seq_op),
      .fetch_stolen (fetch_stolen),
      .taken        (taken),
      .free_ctx     (free_ctx),
      .ctx_valid    (ctx_valid),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .room_now     (room_now),
      .room_at_start(room_at_start),
      .alloc_meta   (alloc_meta),
      .alloc_type   (alloc_type),
      .run_data     (run_data),
      .run_len      (run_len),
      .run_stops    (run_stops),
      .run_before   (run_before),
      .run_total    (run_total),
      .buf_full     (buf_full),
      .load_ptr     (load_ptr),
      .run_ptr      (run_ptr)
  );

  pfh_fx_fetch #(
      .CONTEXTS(CONTEXTS)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_limit   (cfg.step_limit),
      .start_ready  (start_ready),
      .start_unknown(start_unknown),
      .start_pc     (start_pc),
      .start_bank   (start_bank),
      .start_slot   (start_slot),
      .ctx_valid    (ctx_valid),
      .seq_op       (uw.seq_op),
      .jump_target  (uw.target),
      .fetch_stolen (fetch_stolen),
      .taken        (taken),
      .taken_target (e2_target),
      .running      (running),
      .e1_valid     (e1_valid),
      .step_last    (step_last),
      .e1_pc        (e1_pc),
      .next_valid   (next_valid),
      .next_pc      (next_pc),
      .run_bank     (run_bank),
      .run_slot     (run_slot),
      .run_ctx      (run_ctx),
      .free_ctx     (free_ctx),
      .alloc_valid  (alloc_valid),
      .alloc_ctx    (alloc_ctx),
      .alloc_unknown(alloc_unknown)
  );

  // End the running microword as the fetch does, discarding it behind a taken branch
  always_comb begin
    e1_live = e1_valid && !taken;
    e1_last = e1_valid && ((uw.seq_op == SEQ_END) || step_last) && !taken;
    e1_step_error = e1_last && (uw.seq_op != SEQ_END);
  end

  // Advance the second stage and hold a converted-length advance for the next microword.
  // The converter registers its length, so the length lands a cycle after the amount: on
  // the cursor when the next microword has run, or else on the held advance.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_valid      <= 1'b0;
      pend_valid    <= 1'b0;
      len_to_cursor <= 1'b0;
      len_to_pend   <= 1'b0;
    end else begin
      e2_valid      <= e1_live;
      len_to_cursor <= conv_pending_now && e1_live && !e1_last;
      if (e1_last || e1_live) begin
        pend_valid  <= 1'b0;
        len_to_pend <= 1'b0;
      end else if (conv_pending_now) begin
        pend_valid  <= 1'b1;
        len_to_pend <= 1'b1;
      end else begin
        len_to_pend <= 1'b0;
      end
    end
  end

  // Add the length that arrived this cycle
  always_comb begin
    cursor_sum = (POS_W + 1)'(cursor) + (len_to_cursor ? (POS_W + 1)'(conv_length) : '0);
    cursor_now = cursor_sum[POS_W] ? POS_MAX : cursor_sum[POS_W-1:0];
    pend_now   = pend_amount + (len_to_pend ? POS_W'(conv_length) : '0);
  end

  // Count the stops before the cursor. A field advance that finds no field leaves the
  // cursor at the end, where the total counts every stop, so no later field is found.
  assign field_count = (cursor_now >= POS_W'(MSG_MAX_BYTES)) ? run_total :
      POS_W'(run_before[cursor_now[6:0]]);

  // Find the field starts each slot, the converter and a field advance ask for
  logic [FINDS-1:0][ADDR_W-1:0] find_index;
  logic [FINDS-1:0][ POS_W-1:0] find_start;

  always_comb begin
    for (int s = 0; s < XSLOTS; s++) begin
      find_index[s] = ADDR_W'(field_count) + ADDR_W'(uw.slot[s].offset) - 1'b1;
    end
    find_index[XSLOTS]   = ADDR_W'(field_count) + ADDR_W'(uw.conv.offset) - 1'b1;
    find_index[XSLOTS+1] = {1'b0, field_count} + ADDR_W'(uw.adv_amount) - 1'b1;
  end

  for (genvar f = 0; f < FINDS; f++) begin : g_find
    pfh_fx_field_find u_find (
        .stops       (run_stops),
        .stops_before(run_before),
        .index       (find_index[f]),
        .start       (find_start[f])
    );
  end

  // Read address of a slot or of the converter
  function automatic logic [ADDR_W-1:0] read_addr(logic field_mode, logic [5:0] offset,
                                                  logic [POS_W-1:0] field_start);
    if (!field_mode) return ADDR_W'(cursor_now) + ADDR_W'(offset);
    if (offset == '0) return ADDR_W'(cursor_now);
    return ADDR_W'(field_start);
  endfunction

  // Gather each slot's bytes and the converter window
  logic [XSLOTS-1:0][FIELD_BYTES*8-1:0] e1_field;
  logic [XSLOTS-1:0][FIELD_BYTES-1:0] e1_field_in_msg;
  logic [XSLOTS-1:0][ADDR_W-1:0] e1_slot_addr;
  logic [ADDR_W-1:0] e1_conv_addr;
  logic [WINDOW*8-1:0] e1_window;
  logic [WINDOW-1:0] e1_window_in_msg;

  always_comb begin
    for (int s = 0; s < XSLOTS; s++) begin
      e1_slot_addr[s] = read_addr(uw.slot[s].field_mode, uw.slot[s].offset, find_start[s]);
    end
    e1_conv_addr = read_addr(uw.conv.field_mode, uw.conv.offset, find_start[XSLOTS]);
  end

  for (genvar s = 0; s < XSLOTS; s++) begin : g_gather
    pfh_fx_gather #(
        .OUT_BYTES(FIELD_BYTES)
    ) u_gather (
        .data      (run_data),
        .len       (run_len),
        .addr      (e1_slot_addr[s]),
        .out_data  (e1_field[s]),
        .out_in_msg(e1_field_in_msg[s])
    );
  end

  pfh_fx_gather #(
      .OUT_BYTES(WINDOW)
  ) u_conv_gather (
      .data      (run_data),
      .len       (run_len),
      .addr      (e1_conv_addr),
      .out_data  (e1_window),
      .out_in_msg(e1_window_in_msg)
  );

  // Advance the cursor. A converted-length advance lands after the next microword.
  always_comb begin
    conv_pending_now = e2_valid && !e2_last && (e2_adv_kind == ADV_CONV);
    if (conv_pending_now) begin
      late_fixed = POS_W'(e2_adv_amount);
    end else if (pend_valid) begin
      late_fixed = pend_now;
    end else begin
      late_fixed = '0;
    end

    // Sum the late terms apart, so the field search meets one adder
    if (uw.adv_kind == ADV_FIELDS && uw.adv_amount != '0) begin
      base_pos = (POS_W + 1)'(find_start[XSLOTS+1]);
    end else if (uw.adv_kind == ADV_BYTES) begin
      base_pos = (POS_W + 1)'(cursor_now) + (POS_W + 1)'(uw.adv_amount);
    end else begin
      base_pos = (POS_W + 1)'(cursor_now);
    end
    moved = base_pos + (POS_W + 1)'(late_fixed);
    next_cursor = moved[POS_W] ? POS_MAX : moved[POS_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor <= '0;
    end else if (e1_last) begin
      cursor <= '0;
    end else if (e1_live) begin
      cursor <= next_cursor;
    end else begin
      cursor <= cursor_now;
    end
  end

  // Hold the advance of a converted-length microword that no microword followed
  always_ff @(posedge clk) begin
    if (conv_pending_now && !e1_live) begin
      pend_amount <= POS_W'(e2_adv_amount);
    end else if (len_to_pend) begin
      pend_amount <= pend_now;
    end
  end

  // Pass the microword to the second stage
  always_ff @(posedge clk) begin
    e2_last <= e1_last;
    e2_step_error <= e1_step_error;
    e2_ctx <= run_ctx;
    for (int s = 0; s < XSLOTS; s++) begin
      e2_slot[s] <= uw.slot[s];
    end
    e2_field <= e1_field;
    e2_field_in_msg <= e1_field_in_msg;
    e2_conv_op <= uw.conv.op;
    e2_conv_field_mode <= uw.conv.field_mode;
    e2_conv_len <= uw.conv.len;
    e2_conv_scale <= uw.conv.scale;
    e2_conv_dest <= uw.conv.dest;
    e2_window <= e1_window;
    e2_window_in_msg <= e1_window_in_msg;
    e2_seq_op <= uw.seq_op;
    e2_cond <= uw.cond;
    e2_cmp_slot <= uw.cmp_slot;
    e2_imm <= uw.imm;
    e2_target <= uw.target;
    e2_adv_kind <= uw.adv_kind;
    e2_adv_amount <= uw.adv_amount;
  end

  // Decode each slot
  logic [XSLOTS-1:0][63:0] byte_value;
  logic [XSLOTS-1:0]       byte_error;
  logic [XSLOTS-1:0][63:0] stop_value;
  logic [XSLOTS-1:0]       stop_error;
  logic [XSLOTS-1:0][63:0] slot_value;
  logic [XSLOTS-1:0]       slot_error;

  for (genvar s = 0; s < XSLOTS; s++) begin : g_slot
    /* verilator lint_off PINCONNECTEMPTY */
    // Slot values keep their sign only through the extension
    pfh_fx_bytes u_bytes (
        .bytes     (e2_field[s][63:0]),
        .in_msg    (e2_field_in_msg[s][7:0]),
        .width_m1  (e2_slot[s].width_m1),
        .big_endian(e2_slot[s].big_endian),
        .sign      (e2_slot[s].sign),
        .value     (byte_value[s]),
        .negative  (),
        .error     (byte_error[s])
    );

    pfh_fx_stopbit u_stopbit (
        .bytes   (e2_field[s]),
        .in_msg  (e2_field_in_msg[s]),
        .sign    (e2_slot[s].sign),
        .value   (stop_value[s]),
        .negative(),
        .count   (),
        .error   (stop_error[s])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign slot_value[s] = e2_slot[s].field_mode ? stop_value[s] : byte_value[s];
    // Flag only slots that write the body or feed a branch compare
    assign slot_error[s] = (e2_slot[s].field_mode ? stop_error[s] : byte_error[s]) &&
        (e2_slot[s].dest < 6'(BODY_BYTES) ||
         (e2_seq_op == SEQ_BRANCH && e2_cmp_slot == 2'(s)));
  end

  // Resolve a branch
  logic [63:0] compare_value;
  logic        compare_high;
  logic        condition;

  always_comb begin
    compare_value = slot_value[e2_cmp_slot];
    compare_high  = (compare_value[63:8] != '0);
    case (e2_cond)
      COND_EQ: condition = !compare_high && (compare_value[7:0] == e2_imm);
      COND_NE: condition = compare_high || (compare_value[7:0] != e2_imm);
      COND_LT: condition = !compare_high && (compare_value[7:0] < e2_imm);
      default: condition = compare_high || (compare_value[7:0] >= e2_imm);
    endcase
    taken = e2_valid && !e2_last && (e2_seq_op == SEQ_BRANCH) && condition;
  end

  // Place slot values in the body, higher slots last
  logic [    XSLOTS-1:0][          63:0] slot_lanes;
  logic [    XSLOTS-1:0][BODY_BYTES-1:0] slot_enable;
  logic [    BODY_W-1:0]                 word_bytes;
  logic [BODY_BYTES-1:0]                 word_enable;

  for (genvar s = 0; s < XSLOTS; s++) begin : g_place
    pfh_fx_place u_place (
        .value   (slot_value[s]),
        .dest    (e2_slot[s].dest),
        .width_m1(e2_slot[s].width_m1),
        .lanes   (slot_lanes[s]),
        .enable  (slot_enable[s])
    );
  end

  always_comb begin
    word_bytes  = '0;
    word_enable = '0;
    for (int s = 0; s < XSLOTS; s++) begin
      for (int j = 0; j < BODY_BYTES; j++) begin
        if (slot_enable[s][j]) word_bytes[8*j+:8] = slot_lanes[s][8*(j%8)+:8];
      end
      word_enable = word_enable | slot_enable[s];
    end
  end

  // Converter
  logic             conv_out_valid;
  logic [     63:0] conv_out_value;
  logic             conv_out_error;
  logic [CTX_W+5:0] conv_out_tag;
  logic             conv_early_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the context of an early result is used
  logic [CTX_W+5:0] conv_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  pfh_fx_converter #(
      .TAG_W (CTX_W + 6),
      .WINDOW(WINDOW)
  ) u_converter (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (e2_valid),
      .in_op        (e2_conv_op),
      .in_field_mode(e2_conv_field_mode),
      .in_len       (e2_conv_len),
      .in_scale     (e2_conv_scale),
      .in_window    (e2_window),
      .in_in_msg    (e2_window_in_msg),
      .in_tag       ({e2_ctx, e2_conv_dest}),
      .length       (conv_length),
      .early_valid  (conv_early_valid),
      .early_tag    (conv_early_tag),
      .out_valid    (conv_out_valid),
      .out_value    (conv_out_value),
      .out_error    (conv_out_error),
      .out_tag      (conv_out_tag)
  );

  // Result contexts
  logic  done_valid;
  slot_t done_slot;
  logic  done_bank;

  pfh_fx_results #(
      .CONTEXTS(CONTEXTS)
  ) u_results (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_ctx        (alloc_ctx),
      .alloc_unknown    (alloc_unknown),
      .alloc_meta       (alloc_meta),
      .alloc_type       (alloc_type),
      .ctx_valid        (ctx_valid),
      .word_valid       (e2_valid),
      .word_ctx         (e2_ctx),
      .word_bytes       (word_bytes),
      .word_enable      (word_enable),
      .word_field_error (slot_error != '0),
      .word_action_valid(e2_seq_op != SEQ_BRANCH && e2_cond[0]),
      .word_action      (e2_imm),
      .word_last        (e2_last),
      .word_step_error  (e2_step_error),
      .word_conv        (e2_conv_op != CONV_NONE),
      .conv_early_valid (conv_early_valid),
      .conv_early_ctx   (conv_early_tag[CTX_W+5:6]),
      .conv_valid       (conv_out_valid),
      .conv_ctx         (conv_out_tag[CTX_W+5:6]),
      .conv_dest        (conv_out_tag[5:0]),
      .conv_value       (conv_out_value),
      .conv_error       (conv_out_error),
      .res              (res),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .done_bank        (done_bank)
  );

  assign done.done_valid = done_valid;
  assign done.done_slot  = done_slot;
  assign done.done_bank  = done_bank;

endmodule
