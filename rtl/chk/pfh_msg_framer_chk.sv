// Message framer checker

module pfh_msg_framer_chk
  import pfh_pkg::*;
#(
    parameter  int unsigned BEAT_W        = 10,
    parameter  int unsigned QUEUE_DEPTH   = 4,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Feed path
    input logic                 in_valid,
    input logic                 in_ready,
    input logic [  PATH_DW-1:0] in_data,
    input logic [PATH_NB_W-1:0] in_nbytes,
    input logic                 in_first,
    input logic                 in_last,
    input logic                 in_error,
    input logic                 in_insert,
    input logic                 in_fence,

    // Skid entry and window loads
    input logic skid_valid,
    input logic load_first,
    input logic load_insert,

    // Outputs
    input logic                     msg_valid,
    input logic                     msg_ready,
    input msg_meta_t                msg_meta,
    input logic        [MSG_DW-1:0] msg_data,
    input logic                     ins_valid,
    input logic                     ins_ready,
    input ins_meta_t                ins_meta,
    input logic                     end_valid,
    input logic                     end_ready,
    input end_report_t              end_report,

    // Internal state
    input logic                        emit_msg,
    input logic                        emit_ins,
    input logic                        act_end,
    input logic                        act_fault,
    input logic                        last_error,
    input logic                        fault_defer,
    input logic                        end_load,
    input logic                        frame_record,
    input ticket_t                     output_ticket,
    input logic                        tail_record,
    input logic                        empty_unit,
    input logic                        discard,
    input ticket_t                     ticket,
    input logic                        walk_active,
    input logic    [       BEAT_W-1:0] walk_target_beat,
    input logic    [QUEUE_COUNT_W-1:0] walk_count,
    input logic                        old_valid,
    input logic    [       BEAT_W-1:0] old_no
);

  localparam int unsigned OPEN_W = 4;

  ticket_t              issued;
  ticket_t              last_msg_ticket;
  logic                 msg_seen;
  logic    [OPEN_W-1:0] open_packets;
  logic                 packet_start;
  logic                 end_fire;
  logic                 any_start;
  logic                 end_owed;
  logic                 packet_ended;
  logic                 fault_owed;
  logic                 end_room;
  logic                 short_waiting;
  logic                 short_loaded;
  ticket_t              short_ticket;
  logic                 short_left;

  // Stream rules on every port
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      {in_data, in_nbytes, in_first, in_last, in_error}
  ));

  a_skid_full :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !in_ready);

  a_in_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |-> in_nbytes == PATH_NB_W'(
      PATH_BYTES
  ));

  a_in_control_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_first && (in_insert || in_fence) |-> in_last);

  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_meta
  ) && $stable(
      msg_data
  ));

  a_ins_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && !ins_ready |=> ins_valid && $stable(
      ins_meta
  ));

  a_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=> end_valid && $stable(
      end_report
  ));

  // Message lengths
  a_msg_length :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_meta.len != '0 && msg_meta.len <= MSG_LEN_W'(
      MSG_MAX_BYTES
  ));

  // One record a cycle, each with the next ticket
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(emit_msg && emit_ins));

  a_next_ticket :
  assert property (@(posedge clk) disable iff (!rst_n) (emit_msg || emit_ins) |-> ticket == issued);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued          <= '0;
      msg_seen        <= 1'b0;
      last_msg_ticket <= '0;
    end else begin
      if (emit_msg || emit_ins) begin
        issued <= issued + 1'b1;
      end
      if (msg_valid && msg_ready) begin
        msg_seen        <= 1'b1;
        last_msg_ticket <= msg_meta.ticket;
      end
    end
  end

  a_msg_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && msg_ready && msg_seen |-> ticket_t'(
      msg_meta.ticket - last_msg_ticket
  ) != '0 && ticket_t'(
      msg_meta.ticket - last_msg_ticket
  ) < ticket_t'(1 << (TICKET_W - 1)));

  // A count mismatch after a complete range gives nothing back
  a_tail_record :
  assert property (@(posedge clk) disable iff (!rst_n) act_end && tail_record |=> end_valid && ins_valid
      && !end_report.short_end && ins_meta.index == CAUSE_COUNT_MISMATCH);

  // An empty per-packet unit gives no record and ends complete
  a_empty_no_record :
  assert property (@(posedge clk) disable iff (!rst_n) empty_unit && old_valid |-> !emit_msg && !emit_ins);

  a_empty_end :
  assert property (@(posedge clk) disable iff (!rst_n) act_end && empty_unit && !discard |=> end_valid
      && !end_report.short_end && end_report.next_idx > end_report.last_idx);

  // Walker queue and window
  a_walk_queue :
  assert property (@(posedge clk) disable iff (!rst_n) walk_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_walk_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active && old_valid |-> BEAT_W'(
      walk_target_beat - old_no
  ) < BEAT_W'(1 << (BEAT_W - 1)));

  // Every packet and fence gets one end report
  assign packet_start = load_first && !load_insert;
  assign end_fire = end_valid && end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_packets <= '0;
    end else begin
      open_packets <= open_packets + OPEN_W'(packet_start) - OPEN_W'(end_fire);
    end
  end

  a_end_matches_packet :
  assert property (@(posedge clk) disable iff (!rst_n) open_packets <= OPEN_W'(3));

  // Exactly one end report for each packet and fence, made before the next one starts
  assign any_start = load_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_owed     <= 1'b0;
      packet_ended <= 1'b0;
    end else begin
      if (any_start) begin
        end_owed     <= packet_start;
        packet_ended <= 1'b0;
      end else if (end_load) begin
        end_owed     <= 1'b0;
        packet_ended <= 1'b1;
      end
    end
  end

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_load |-> end_owed);

  a_end_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) any_start |-> !end_owed || end_load);

  // A packet places no record after its end report
  a_no_record_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) packet_ended |-> !emit_msg && !emit_ins);

  // A framing fault reports the end with its error record, or in the first cycle the end register
  // is free, unless a frame error record follows it
  assign end_room = !end_valid || end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_owed <= 1'b0;
    end else if (end_load) begin
      fault_owed <= 1'b0;
    end else if (act_fault && !last_error) begin
      fault_owed <= 1'b1;
    end
  end

  a_fault_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((act_fault && !last_error) || fault_owed) && end_room |-> end_load);

  a_fault_then_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fault_defer && end_load |-> act_end && frame_record);

  // A packet that ends on a fault or a frame error is taken by the tracker no later than the
  // cycle its last record can be accepted at the output, which is the cycle after the record
  // sequencer takes its ticket
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_waiting <= 1'b0;
      short_loaded  <= 1'b0;
      short_ticket  <= '0;
    end else if ((act_fault && !last_error) || (act_end && frame_record)) begin
      short_waiting <= 1'b1;
      short_loaded  <= end_load;
      short_ticket  <= ticket;
    end else begin
      if (end_load) short_loaded <= 1'b1;
      if (short_loaded && end_fire) begin
        short_waiting <= 1'b0;
        short_loaded  <= 1'b0;
      end
    end
  end

  assign short_left = ticket_t'(output_ticket - short_ticket - 1'b1) < ticket_t'(1 << (TICKET_W - 1));

  a_short_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n) short_waiting && short_left |->
      short_loaded && end_fire);

  a_end_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_report.fence |-> end_report.next_idx >= end_report.first_idx
      && end_report.next_idx <= idx_t'(end_report.last_idx + 1'b1));

endmodule

// The walker state is compared with the encoding of WALK_MSG, because Verilator cannot reach the
// enum constant through the instance path.
bind pfh_msg_framer pfh_msg_framer_chk #(
    .BEAT_W(BEAT_W)
) u_msg_framer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in.valid),
    .in_ready        (in.ready),
    .in_data         (in.data),
    .in_nbytes       (in.nbytes),
    .in_first        (in.first),
    .in_last         (in.last),
    .in_error        (in.error),
    .in_insert       (in.meta.insert),
    .in_fence        (in.meta.fence),
    .skid_valid      (skid_valid),
    .load_first      (load && src_first),
    .load_insert     (src_meta.insert),
    .msg_valid       (msg.valid),
    .msg_ready       (msg.ready),
    .msg_meta        (msg.meta),
    .msg_data        (msg.data),
    .ins_valid       (ins.valid),
    .ins_ready       (ins.ready),
    .ins_meta        (ins.meta),
    .end_valid       (end_rep.valid),
    .end_ready       (end_rep.ready),
    .end_report      (end_rep.report),
    .emit_msg        (emit_msg),
    .emit_ins        (emit_ins),
    .act_end         (act_end),
    .act_fault       (act_fault),
    .last_error      (last_error),
    .fault_defer     (fault_defer),
    .end_load        (end_load),
    .frame_record    (frame_record),
    .output_ticket   (flush.output_ticket),
    .tail_record     (tail_record),
    .empty_unit      (empty_unit),
    .discard         (discard),
    .ticket          (ticket),
    .walk_active     (u_walker.state == 2'd1),
    .walk_target_beat(u_walker.target[0][POS_W-1:4]),
    .walk_count      (u_walker.count),
    .old_valid       (old_valid),
    .old_no          (old_no)
);
