// Message framer

module pfh_msg_framer
  import pfh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input feed_t                 feed,
    /* verilator lint_off UNUSEDSIGNAL */
    // The framer reads the framing and enable fields of its feed only
    input feed_cfg_t             feed_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          pfh_path_if.dst        in,
          pfh_msg_if.src         msg,
          pfh_ins_if.src         ins,
          pfh_end_if.framer      end_rep,
          pfh_ucode_if.framer    ucode,
          pfh_bank_use_if.framer bank_use,
          pfh_flush_if.framer    flush
);

  localparam int unsigned POS_W = LEN_W + 2;
  localparam int unsigned BEAT_W = POS_W - 4;
  localparam int unsigned LANES = PATH_BYTES;
  localparam int unsigned CHUNKS = MSG_MAX_BYTES / PATH_BYTES;

  typedef enum logic {
    ASM_RUN,
    ASM_DONE
  } asm_state_e;

  // Input skid entry
  logic                        in_ready_q;
  logic                        take;
  logic                        skid_valid;
  logic        [  PATH_DW-1:0] skid_data;
  logic        [PATH_NB_W-1:0] skid_nbytes;
  logic                        skid_first;
  logic                        skid_last;
  logic                        skid_error;
  path_meta_t                  skid_meta;
  logic                        src_valid;
  logic        [  PATH_DW-1:0] src_data;
  logic        [PATH_NB_W-1:0] src_nbytes;
  logic                        src_first;
  logic                        src_last;
  logic                        src_error;
  path_meta_t                  src_meta;

  // Two-beat window, older beat first
  logic                        old_valid;
  logic        [  PATH_DW-1:0] old_data;
  logic        [   BEAT_W-1:0] old_no;
  logic        [PATH_NB_W-1:0] old_nbytes;
  logic                        old_last;
  logic                        old_error;
  logic        [    POS_W-1:0] old_end;
  logic                        new_valid;
  logic        [  PATH_DW-1:0] new_data;
  logic        [   BEAT_W-1:0] new_no;
  logic        [PATH_NB_W-1:0] new_nbytes;
  logic                        new_last;
  logic                        new_error;
  logic        [    POS_W-1:0] new_end;
  logic        [   BEAT_W-1:0] load_no;
  logic                        shift;
  logic                        new_free;
  logic                        empty_after;
  logic                        load;
  logic                        release_old;
  logic        [   BEAT_W-1:0] in_no;

  // Packet context
  /* verilator lint_off UNUSEDSIGNAL */
  // The payload length and the feed-path handle fields beyond the end report are not needed here
  path_meta_t                  ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  numbering_e                  ctx_numbering;
  slot_t                       ctx_slot;
  logic                        ctx_data;
  logic                        seq_fresh;
  logic                        discard;
  logic                        discard_next;
  logic                        packet_open;
  logic        [          3:0] source;
  logic                        per_packet;
  logic                        empty_unit;
  logic                        start_empty;

  // Assembly
  asm_state_e                  asm_state;
  idx_t                        asm_idx;
  seq_t                        asm_seq;
  logic                        asm_in_range;
  logic        [    POS_W-1:0] asm_start;
  logic        [   MSG_DW-1:0] asm_data;
  logic        [   MSG_DW-1:0] place_current;
  logic        [   MSG_DW-1:0] place_next;
  logic        [   MSG_DW-1:0] msg_bytes;
  logic                        fault_seen;
  logic                        fault_defer;
  logic                        end_sent;
  idx_t                        done_next_idx;
  logic                        tail_check;
  logic                        tail_armed;
  ticket_t                     ticket;

  // Walker
  logic                        walk_start;
  logic                        walk_start_active;
  logic                        walk_pop;
  logic                        walk_flush;
  logic                        head_valid;
  logic                        head_fault;
  logic        [         15:0] head_cause;
  logic        [   BEAT_W-1:0] head_trigger;
  logic                        late_fault;
  logic                        may_frame_error;
  logic                        last_error;
  logic                        zero_first;
  logic                        fault_replaced;
  logic                        fault_waits;
  logic        [    POS_W-1:0] head_end;
  logic        [MSG_LEN_W-1:0] head_len;
  logic                        head_oversize;
  logic                        head_last;
  logic                        second_valid;
  logic                        second_fault;
  logic        [    POS_W-1:0] second_end;
  logic                        walk_hold;
  logic                        head_ends_here;
  logic                        second_ends_here;

  // Actions
  logic                        msg_free;
  logic                        ins_free;
  logic                        end_free;
  logic                        act_insert;
  logic                        act_fence;
  logic                        act_complete;
  logic                        act_fault;
  logic                        act_end;
  logic                        act_fault_end;
  logic                        end_load;
  logic                        frame_record;
  logic                        tail_record;
  logic        [         15:0] fault_cause;
  logic                        emit_msg;
  logic                        emit_ins;
  ins_meta_t                   ins_next;
  end_report_t                 end_next;
  msg_meta_t                   msg_next;

  // Give-back and release figures
  idx_t                        give_back_idx;
  seq_t                        give_back_first;
  logic        [         63:0] give_back_count;
  idx_t                        next_idx_now;
  idx_t                        released;
  logic                        kept_unit;
  seq_t                        msg_seq;

  // Bank of the packet
  logic                        bank_valid;
  logic                        bank_latched;
  logic                        bank_now;

  // Output registers
  logic                        msg_valid_q;
  msg_meta_t                   msg_meta_q;
  logic        [   MSG_DW-1:0] msg_data_q;
  logic                        ins_valid_q;
  ins_meta_t                   ins_meta_q;
  logic                        end_valid_q;
  end_report_t                 end_report_q;
  logic                        issue_fresh;

  // Place the older beat into a message image starting at a payload position
  function automatic logic [MSG_DW-1:0] place_beat(
      logic [PATH_DW-1:0] beat, logic [BEAT_W-1:0] beat_no, logic [POS_W-1:0] start,
      logic [MSG_DW-1:0] base);
    logic [PATH_DW-1:0] rotated;
    logic [ BEAT_W-1:0] distance;
    logic [        3:0] rotate;
    logic [ MSG_DW-1:0] image;
    rotate   = start[3:0];
    rotated  = PATH_DW'({beat, beat} >> (8 * rotate));
    distance = beat_no - start[POS_W-1:4];
    image    = base;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic carry;
        carry = (int'(rotate) + lane) >= LANES;
        if (carry ? (distance == BEAT_W'(chunk + 1)) : (distance == BEAT_W'(chunk))) begin
          image[8*(LANES*chunk+lane)+:8] = rotated[8*lane+:8];
        end
      end
    end
    return image;
  endfunction

  // Zero the bytes past the message length
  function automatic logic [MSG_DW-1:0] trim_bytes(logic [MSG_DW-1:0] image,
                                                   logic [MSG_LEN_W-1:0] length);
    logic [MSG_DW-1:0] trimmed;
    for (int position = 0; position < MSG_MAX_BYTES; position++) begin
      trimmed[8*position+:8] = (position < int'(length)) ? image[8*position+:8] : 8'd0;
    end
    return trimmed;
  endfunction

  // Take a beat whenever the skid entry is empty
  assign in.ready = in_ready_q;
  assign take = in.valid && in_ready_q;

  // Keep the ready in a register, so that no path runs from an output handshake or from in.first
  // to in.ready. A beat that the window cannot load waits in the skid entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      in_ready_q <= !(src_valid && !load);
      skid_valid <= src_valid && !load;
    end
  end

  // Capture the port beat while the entry is empty
  always_ff @(posedge clk) begin
    if (!skid_valid) begin
      skid_data   <= in.data;
      skid_nbytes <= in.nbytes;
      skid_first  <= in.first;
      skid_last   <= in.last;
      skid_error  <= in.error;
      skid_meta   <= in.meta;
    end
  end

  // Load from the skid entry ahead of the port
  assign src_valid  = skid_valid || take;
  assign src_data   = skid_valid ? skid_data : in.data;
  assign src_nbytes = skid_valid ? skid_nbytes : in.nbytes;
  assign src_first  = skid_valid ? skid_first : in.first;
  assign src_last   = skid_valid ? skid_last : in.last;
  assign src_error  = skid_valid ? skid_error : in.error;
  assign src_meta   = skid_valid ? skid_meta : in.meta;

  // Accept a beat into the window
  assign shift = !old_valid || release_old;
  assign new_free = !new_valid || shift;
  assign empty_after = shift && !new_valid;
  assign load = src_valid && new_free && (!src_first || empty_after);
  assign in_no = src_first ? '0 : load_no;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
      new_valid <= 1'b0;
      load_no   <= '0;
    end else begin
      if (shift) begin
        old_valid <= new_valid;
      end
      if (load) begin
        new_valid <= 1'b1;
        load_no   <= in_no + 1'b1;
      end else if (shift) begin
        new_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      old_data   <= new_data;
      old_no     <= new_no;
      old_nbytes <= new_nbytes;
      old_last   <= new_last;
      old_error  <= new_error;
      old_end    <= new_end;
    end
    if (load) begin
      new_data   <= src_data;
      new_no     <= in_no;
      new_nbytes <= src_nbytes;
      new_last   <= src_last;
      new_error  <= src_error;
      new_end    <= {in_no, 4'd0} + POS_W'(src_nbytes);
    end
  end

  // Latch the packet context with its first beat
  always_ff @(posedge clk) begin
    if (load && src_first) begin
      ctx           <= src_meta;
      ctx_numbering <= feed_cfg.numbering;
      ctx_slot      <= feed_cfg.slot;
    end
  end

  assign ctx_data          = !ctx.insert && !ctx.fence;
  assign per_packet        = (ctx_numbering == NUMBER_PER_PACKET);

  // Check for bytes after the counted messages only when the range ends at the last of them
  assign tail_check        = per_packet || (ctx.last_idx == idx_t'(ctx.count - 1'b1));
  assign source            = ctx.flags[FLAG_RECOVERED] ? REC_SRC_RECOVERY : ctx.src;

  // Walk message boundaries ahead of assembly
  assign walk_start        = load && src_first;
  assign walk_start_active = !src_meta.insert && !src_meta.fence && !discard_next && !start_empty;
  assign walk_flush        = act_end || (asm_state == ASM_DONE);
  assign walk_pop          = act_complete || (act_fault && head_fault);

  pfh_frame_walker #(
      .POS_W(POS_W)
  ) u_walker (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (walk_start),
      .start_active  (walk_start_active),
      .hdr_len       (feed_cfg.hdr_len),
      .len_offset    (feed_cfg.len_offset),
      .len_width     (feed_cfg.len_width),
      .len_big_endian(feed_cfg.len_big_endian),
      .len_adjust    (feed_cfg.len_adjust),
      .last_idx      (src_meta.last_idx),
      .old_valid     (old_valid),
      .old_data      (old_data),
      .old_no        (old_no),
      .old_nbytes    (old_nbytes),
      .old_last      (old_last),
      .old_end       (old_end),
      .new_valid     (new_valid),
      .new_data      (new_data),
      .new_no        (new_no),
      .new_nbytes    (new_nbytes),
      .new_last      (new_last),
      .new_end       (new_end),
      .pop           (walk_pop),
      .flush         (walk_flush),
      .head_valid    (head_valid),
      .head_fault    (head_fault),
      .head_cause    (head_cause),
      .head_trigger  (head_trigger),
      .head_end      (head_end),
      .head_len      (head_len),
      .head_oversize (head_oversize),
      .head_last     (head_last),
      .second_valid  (second_valid),
      .second_fault  (second_fault),
      .second_end    (second_end),
      .hold_old      (walk_hold)
  );

  // Find per-packet units without messages
  assign start_empty = (feed_cfg.numbering == NUMBER_PER_PACKET) && !src_meta.insert
      && !src_meta.fence && (src_meta.count == '0);
  assign empty_unit = per_packet && ctx_data && (ctx.count == '0);

  // Output room
  assign msg_free = !msg_valid_q || msg.ready;
  assign ins_free = !ins_valid_q || ins.ready;
  assign end_free = !end_valid_q || end_rep.ready;

  // Units given back or released
  always_comb begin
    msg_seq = per_packet ? ctx.seq : asm_seq;
    give_back_idx = asm_in_range ? asm_idx : ctx.first_idx;
    next_idx_now = (asm_state == ASM_DONE) ? done_next_idx : give_back_idx;
    released = next_idx_now - ctx.first_idx;
    kept_unit = per_packet && (released != '0);
    give_back_first = (per_packet || !asm_in_range) ? ctx.seq + seq_t'(kept_unit) : asm_seq;
    give_back_count = per_packet ? 64'(!kept_unit) : 64'(idx_t'(ctx.last_idx - give_back_idx + 1'b1));
  end

  // Decide this cycle's action on the older beat
  always_comb begin
    act_insert = 1'b0;
    act_fence = 1'b0;
    act_complete = 1'b0;
    act_fault = 1'b0;
    act_end = 1'b0;
    act_fault_end = 1'b0;
    frame_record = 1'b0;
    tail_record = 1'b0;
    fault_cause = CAUSE_LEN_PAST_END;
    release_old = 1'b0;
    head_ends_here = head_valid && !head_fault && (head_end <= old_end);
    // A length past end or a count mismatch counts as found at the end of the payload, so a frame
    // error replaces it. A zero length found before the last beat keeps its record, and the frame
    // error record follows it. A packet that can still carry the flag waits for its last beat.
    late_fault = (head_cause != CAUSE_ZERO_LEN);
    may_frame_error = !ctx.from_store && !ctx.flags[FLAG_OUT_OF_ORDER];
    last_error = (new_valid && new_last && new_error) || (old_last && old_error);
    zero_first = head_valid && head_fault && !late_fault && (head_trigger != old_no);
    fault_replaced = new_valid && new_last && new_error && (late_fault || (head_trigger == new_no));
    fault_waits = may_frame_error && !(new_valid && new_last) && !old_last;
    second_ends_here = second_valid && !second_fault && (second_end <= old_end);

    // Report a fault's end as soon as the end register is free, whether or not a beat is waiting
    if (fault_seen && !fault_defer && !end_sent && (asm_state == ASM_DONE)) begin
      act_fault_end = end_free;
    end

    if (old_valid) begin
      if (!ctx_data) begin
        act_insert  = ctx.insert && ins_free;
        act_fence   = ctx.fence && end_free;
        release_old = act_insert || act_fence;
      end else if (end_sent) begin
        release_old = 1'b1;
      end else if (discard) begin
        act_end     = old_last && end_free;
        release_old = !old_last || act_end;
      end else if (asm_state == ASM_RUN) begin
        if (old_last && old_error && !zero_first) begin
          frame_record = 1'b1;
          act_end      = end_free && ins_free;
          release_old  = act_end;
        end else begin
          if (head_valid && head_fault) begin
            act_fault   = ins_free && !fault_replaced && !fault_waits;
            fault_cause = head_cause;
          end else if (head_ends_here) begin
            act_complete = !asm_in_range || (head_oversize ? ins_free : msg_free);
          end else if (head_valid && old_last) begin
            act_fault = ins_free;
          end
          // Leave the end of a fault followed by a frame error to that record
          act_fault_end = act_fault && end_free && !last_error;
          // Keep the beat until a pending fault is reported, so that a fault found before the
          // last beat is never overtaken by a frame error on that beat.
          release_old = !old_last && !walk_hold
              && !(act_complete ? second_ends_here : head_ends_here)
              && !(act_complete && second_valid && second_fault)
              && !(head_valid && head_fault && !act_fault && !fault_replaced && !fault_waits);
        end
      end else if (fault_seen && !fault_defer) begin
        // Keep the last beat until the fault's end is reported, so that the context still names
        // this packet
        release_old = !old_last || act_fault_end;
      end else begin
        // An empty unit has nothing to frame, so it gives no record for a frame error or for bytes
        // after its header
        frame_record = old_error && !empty_unit;
        tail_record  = tail_armed && !old_error && (asm_start != old_end);
        act_end      = old_last && end_free && (!(frame_record || tail_record) || ins_free);
        release_old  = !old_last || act_end;
      end
    end
  end

  assign end_load = act_end || act_fault_end || act_fence;

  assign emit_msg = act_complete && asm_in_range && !head_oversize;
  assign emit_ins = act_insert || act_fault || (act_complete && asm_in_range && head_oversize)
      || (act_end && (frame_record || tail_record));

  // Inserted and error records
  always_comb begin
    ins_next              = '0;
    ins_next.feed         = feed;
    ins_next.ticket       = ticket;
    ins_next.source       = source;
    ins_next.slot         = ctx_slot;
    ins_next.ingress_time = ctx.ingress_time;
    ins_next.flags        = ctx.flags;
    ins_next.rec.kind     = REC_ERROR;
    if (act_insert) begin
      ins_next.source       = REC_SRC_NONE;
      ins_next.seq          = ctx.ins.first;
      ins_next.index        = ctx.ins.cause;
      ins_next.ingress_time = '0;
      ins_next.rec          = ctx.ins;
    end else if (act_fault) begin
      ins_next.seq       = msg_seq;
      ins_next.index     = fault_cause;
      ins_next.rec.cause = fault_cause;
      ins_next.rec.first = give_back_first;
      ins_next.rec.count = give_back_count;
    end else if (act_end && tail_record) begin
      // The range is complete, so nothing is given back and the body names the unit after it
      ins_next.seq       = per_packet ? ctx.seq : asm_seq - 1'b1;
      ins_next.index     = CAUSE_COUNT_MISMATCH;
      ins_next.rec.cause = CAUSE_COUNT_MISMATCH;
      ins_next.rec.first = per_packet ? ctx.seq + 1'b1 : asm_seq;
    end else if (act_end) begin
      ins_next.seq = per_packet ? ctx.seq : give_back_first;
      ins_next.index = CAUSE_FRAME_ERROR;
      ins_next.flags[FLAG_FRAME_ERROR] = 1'b1;
      ins_next.rec.cause = CAUSE_FRAME_ERROR;
      ins_next.rec.first = ctx.seq;
      ins_next.rec.count = per_packet ? 64'(released != '0) : 64'(released);
    end else begin
      ins_next.seq       = msg_seq;
      ins_next.index     = CAUSE_OVERSIZE;
      ins_next.rec.cause = CAUSE_OVERSIZE;
      ins_next.rec.first = msg_seq;
    end
  end

  // End report
  always_comb begin
    end_next              = '0;
    end_next.fence        = act_fence;
    end_next.from_store   = ctx.from_store;
    end_next.out_of_order = ctx.flags[FLAG_OUT_OF_ORDER];
    end_next.src          = ctx.src;
    end_next.handle       = ctx.handle;
    end_next.seq          = ctx.seq;
    end_next.first_idx    = ctx.first_idx;
    end_next.last_idx     = ctx.last_idx;
    end_next.frame_error  = old_error && act_end;
    if (act_fence) begin
      end_next.next_idx = ctx.first_idx;
    end else if (discard) begin
      end_next.short_end = 1'b1;
      end_next.next_idx  = ctx.first_idx;
    end else if (empty_unit) begin
      // Report index 0 as released, because the last index of an empty unit is all ones and no
      // next index can pass it
      end_next.short_end = 1'b0;
      end_next.last_idx  = '0;
      end_next.next_idx  = idx_t'(1);
    end else if (kept_unit && (fault_seen || (asm_state == ASM_RUN))) begin
      // A per-packet unit with released messages is kept, as a copy would repeat them
      end_next.short_end = 1'b0;
      end_next.next_idx  = ctx.last_idx + 1'b1;
    end else if (asm_state == ASM_RUN) begin
      end_next.short_end = 1'b1;
      end_next.next_idx  = give_back_idx;
    end else begin
      end_next.short_end = fault_seen;
      end_next.next_idx  = done_next_idx;
    end
  end

  always_comb begin
    discard_next = discard;
    if (act_fence) begin
      discard_next = 1'b0;
    end else if (act_end) begin
      discard_next = end_next.short_end;
    end
  end

  // Message images
  assign place_current = place_beat(old_data, old_no, asm_start, asm_data);
  assign place_next    = place_beat(old_data, old_no, head_end, asm_data);
  assign msg_bytes     = trim_bytes(place_current, head_len);
  assign bank_now      = bank_valid ? bank_latched : ucode.active_bank[ctx_slot];

  always_comb begin
    msg_next              = '0;
    msg_next.feed         = feed;
    msg_next.ticket       = ticket;
    msg_next.source       = source;
    msg_next.slot         = ctx_slot;
    msg_next.bank         = bank_now;
    msg_next.seq          = msg_seq;
    msg_next.index        = asm_idx;
    msg_next.ingress_time = ctx.ingress_time;
    msg_next.flags        = ctx.flags;
    msg_next.len          = head_len;
  end

  // Assembly state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asm_state     <= ASM_DONE;
      asm_idx       <= '0;
      asm_in_range  <= 1'b0;
      asm_start     <= '0;
      fault_seen    <= 1'b0;
      fault_defer   <= 1'b0;
      end_sent      <= 1'b0;
      tail_armed    <= 1'b0;
      done_next_idx <= '0;
      seq_fresh     <= 1'b0;
      discard       <= 1'b0;
      ticket        <= '0;
      bank_valid    <= 1'b0;
      bank_latched  <= 1'b0;
    end else begin
      // A disabled feed's fence is discarded, so stop waiting for it once the last packet is out
      discard <= (act_fault_end ? end_next.short_end : discard_next)
          && (feed_cfg.enable || packet_open || skid_valid || old_valid || new_valid);
      seq_fresh <= load && src_first;
      if (emit_msg || emit_ins) begin
        ticket <= ticket + 1'b1;
      end

      if (emit_msg) begin
        bank_valid   <= 1'b1;
        bank_latched <= bank_now;
      end else if (act_end || act_fault_end) begin
        bank_valid <= 1'b0;
      end

      if (act_complete) begin
        asm_idx      <= asm_idx + 1'b1;
        asm_start    <= head_end;
        asm_in_range <= asm_in_range || ((asm_idx + 1'b1) == ctx.first_idx);
        if (head_last) begin
          asm_state     <= ASM_DONE;
          tail_armed    <= tail_check;
          done_next_idx <= ctx.last_idx + 1'b1;
        end
      end
      if (act_fault) begin
        asm_state     <= ASM_DONE;
        fault_seen    <= 1'b1;
        fault_defer   <= last_error;
        done_next_idx <= give_back_idx;
      end
      if (act_fault_end) begin
        end_sent <= 1'b1;
      end

      if (load && src_first) begin
        asm_state    <= start_empty ? ASM_DONE : ASM_RUN;
        asm_idx      <= '0;
        asm_in_range <= (src_meta.first_idx == '0);
        asm_start    <= POS_W'(feed_cfg.hdr_len);
        fault_seen   <= 1'b0;
        fault_defer  <= 1'b0;
        end_sent     <= 1'b0;
        tail_armed   <= 1'b0;
        bank_valid   <= 1'b0;
      end
    end
  end

  // Running sequence of the message being assembled
  always_ff @(posedge clk) begin
    if (seq_fresh) begin
      asm_seq <= ctx.seq - SEQ_W'(ctx.first_idx);
    end else if (act_complete) begin
      asm_seq <= asm_seq + 1'b1;
    end
  end

  // Collect message bytes from the older beat
  always_ff @(posedge clk) begin
    if (old_valid && ctx_data && !discard && (asm_state == ASM_RUN)) begin
      asm_data <= act_complete ? place_next : place_current;
    end
  end

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_valid_q <= 1'b0;
      ins_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
      issue_fresh <= 1'b0;
    end else begin
      issue_fresh <= emit_msg;
      if (emit_msg) begin
        msg_valid_q <= 1'b1;
      end else if (msg.ready) begin
        msg_valid_q <= 1'b0;
      end
      if (emit_ins) begin
        ins_valid_q <= 1'b1;
      end else if (ins.ready) begin
        ins_valid_q <= 1'b0;
      end
      if (end_load) begin
        end_valid_q <= 1'b1;
      end else if (end_rep.ready) begin
        end_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_msg) begin
      msg_meta_q <= msg_next;
      msg_data_q <= msg_bytes;
    end
    if (emit_ins) begin
      ins_meta_q <= ins_next;
    end
    if (end_load) begin
      end_report_q <= end_next;
    end
  end

  // Work left for a flush. A discarded packet can leave the assembly running, so the input side
  // tells whether a packet is still open.
  logic window_busy;
  logic output_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) packet_open <= 1'b0;
    else if (take) packet_open <= !in.last;
  end

  assign window_busy          = packet_open || skid_valid || old_valid || new_valid || discard;
  assign output_busy          = msg_valid_q || ins_valid_q || end_valid_q;

  assign msg.valid            = msg_valid_q;
  assign msg.meta             = msg_meta_q;
  assign msg.data             = msg_data_q;
  assign ins.valid            = ins_valid_q;
  assign ins.meta             = ins_meta_q;
  assign end_rep.valid        = end_valid_q;
  assign end_rep.report       = end_report_q;

  // Bank use
  // A message counts as issued in its first cycle in the output register, not at its handshake,
  // so that no path runs from msg.ready to issue_valid. The output register keeps it busy as well.
  assign bank_use.pkt_busy    = bank_valid || msg_valid_q;
  assign bank_use.pkt_slot    = bank_valid ? ctx_slot : msg_meta_q.slot;
  assign bank_use.pkt_bank    = bank_valid ? bank_latched : msg_meta_q.bank;
  assign bank_use.issue_valid = issue_fresh;
  assign bank_use.issue_slot  = msg_meta_q.slot;
  assign bank_use.issue_bank  = msg_meta_q.bank;

  assign flush.framer_busy    = window_busy || output_busy;
  assign flush.framer_ticket  = ticket;

endmodule
