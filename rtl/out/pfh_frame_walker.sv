// Message boundary walker

module pfh_frame_walker
  import pfh_pkg::*;
#(
    parameter  int unsigned POS_W  = LEN_W + 2,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned BEAT_W = POS_W - 4
) (
    input logic clk,
    input logic rst_n,

    // Packet start
    input logic       start,
    input logic       start_active,
    input logic [7:0] hdr_len,
    input logic [6:0] len_offset,
    input logic [1:0] len_width,
    input logic       len_big_endian,
    input logic [7:0] len_adjust,
    input idx_t       last_idx,

    // Two-beat window
    input logic                 old_valid,
    input logic [  PATH_DW-1:0] old_data,
    input logic [   BEAT_W-1:0] old_no,
    input logic [PATH_NB_W-1:0] old_nbytes,
    input logic                 old_last,
    input logic [    POS_W-1:0] old_end,
    input logic                 new_valid,
    input logic [  PATH_DW-1:0] new_data,
    input logic [   BEAT_W-1:0] new_no,
    input logic [PATH_NB_W-1:0] new_nbytes,
    input logic                 new_last,
    input logic [    POS_W-1:0] new_end,

    // Boundary queue
    input  logic                 pop,
    input  logic                 flush,
    output logic                 head_valid,
    output logic                 head_fault,
    output logic [         15:0] head_cause,
    output logic [   BEAT_W-1:0] head_trigger,
    output logic [    POS_W-1:0] head_end,
    output logic [MSG_LEN_W-1:0] head_len,
    output logic                 head_oversize,
    output logic                 head_last,
    output logic                 second_valid,
    output logic                 second_fault,
    output logic [    POS_W-1:0] second_end,

    // Window needed
    output logic hold_old
);

  localparam int unsigned FIELD_BYTES = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = POS_W + 1;
  localparam logic [SUM_W-1:0] LEN_LIMIT = SUM_W'((1 << LEN_W) - 1);

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("DEPTH must be a power of two");
  end

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_MSG,
    WALK_DONE
  } walk_state_e;

  typedef struct packed {
    logic                 fault;
    logic [15:0]          cause;
    logic [BEAT_W-1:0]    trigger;
    logic [POS_W-1:0]     msg_end;
    logic [MSG_LEN_W-1:0] len;
    logic                 oversize;
    logic                 last;
  } boundary_t;

  walk_state_e                     state;
  logic        [        POS_W-1:0] msg_start;
  logic        [        POS_W-1:0] target       [FIELD_BYTES];
  idx_t                            idx;
  idx_t                            range_last;
  logic        [              1:0] width_code;
  logic                            big_endian;
  logic        [              7:0] adjust;
  logic        [              6:0] field_offset;

  boundary_t                       queue        [      DEPTH];
  logic        [        PTR_W-1:0] rd_ptr;
  logic        [        PTR_W-1:0] wr_ptr;
  logic        [QUEUE_COUNT_W-1:0] count;
  logic        [        PTR_W-1:0] second_ptr;

  logic        [  FIELD_BYTES-1:0] need;
  logic        [  FIELD_BYTES-1:0] in_old;
  logic        [  FIELD_BYTES-1:0] in_new;
  logic        [              7:0] field_byte   [FIELD_BYTES];
  logic                            available;
  logic                            last_seen;
  logic        [        POS_W-1:0] payload_end;
  logic        [             31:0] field;
  logic                            field_huge;
  logic signed [        SUM_W-1:0] len_sum;
  logic        [              2:0] width_bytes;
  logic                            zero_len;
  logic                            short_len;
  logic                            huge_len;
  logic        [        POS_W-1:0] next_end;
  logic        [              1:0] field_last;
  logic                            push;
  boundary_t                       push_entry;
  logic                            pop_now;

  // Length field width in bytes
  always_comb begin
    unique case (width_code)
      2'd1: begin
        width_bytes = 3'd1;
        field_last  = 2'd0;
      end
      2'd2: begin
        width_bytes = 3'd2;
        field_last  = 2'd1;
      end
      2'd3: begin
        width_bytes = 3'd4;
        field_last  = 2'd3;
      end
      default: begin
        width_bytes = 3'd0;
        field_last  = 2'd0;
      end
    endcase
  end

  // Find the length field bytes in the window
  always_comb begin
    for (int j = 0; j < FIELD_BYTES; j++) begin
      logic [BEAT_W-1:0] beat;
      logic [3:0] lane;
      beat = target[j][POS_W-1:4];
      lane = target[j][3:0];
      need[j] = (j < int'(width_bytes)) || (j == 0);
      in_old[j] = old_valid && (beat == old_no) && ({1'b0, lane} < old_nbytes);
      in_new[j] = new_valid && (beat == new_no) && ({1'b0, lane} < new_nbytes);
      field_byte[j] = in_old[j] ? old_data[8*lane+:8] : new_data[8*lane+:8];
    end
    available   = &(in_old | in_new | ~need);
    last_seen   = (new_valid && new_last) || (old_valid && old_last && !new_valid);
    payload_end = new_valid ? new_end : old_end;
  end

  // Assemble the length
  always_comb begin
    unique case (width_code)
      2'd1: field = {24'd0, field_byte[0]};
      2'd2:
      field = big_endian ? {16'd0, field_byte[0], field_byte[1]}
                         : {16'd0, field_byte[1], field_byte[0]};
      2'd3:
      field = big_endian ? {field_byte[0], field_byte[1], field_byte[2], field_byte[3]}
                         : {field_byte[3], field_byte[2], field_byte[1], field_byte[0]};
      default: field = '0;
    endcase
    field_huge = |field[31:LEN_W+1];
    if (width_code == 2'd0) begin
      len_sum = signed'(SUM_W'(adjust));
    end else begin
      len_sum = signed'(SUM_W'(field[LEN_W:0])) + signed'(SUM_W'(signed'(adjust)));
    end
    zero_len = !field_huge && (len_sum <= 0);
    short_len = (width_code != 2'd0) && !field_huge && !zero_len
        && (len_sum < signed'(SUM_W'(field_offset) + SUM_W'(width_bytes)));
    huge_len = field_huge || (len_sum > signed'(LEN_LIMIT));
    next_end = huge_len ? '1 : msg_start + len_sum[POS_W-1:0];
  end

  // Build a queue entry
  always_comb begin
    push_entry = '0;
    push_entry.last = (idx == range_last);
    push_entry.msg_end = next_end;
    push_entry.trigger = target[field_last][POS_W-1:4];
    if (!available) begin
      push_entry.fault   = 1'b1;
      push_entry.trigger = new_valid ? new_no : old_no;
      push_entry.cause   = (msg_start == payload_end) ? CAUSE_COUNT_MISMATCH : CAUSE_LEN_PAST_END;
    end else if (zero_len) begin
      push_entry.fault = 1'b1;
      push_entry.cause = CAUSE_ZERO_LEN;
    end else if (short_len) begin
      // A length that ends before its own length field is treated as running past the end,
      // because the next message would start inside bytes already walked.
      push_entry.fault = 1'b1;
      push_entry.cause = CAUSE_LEN_PAST_END;
    end else begin
      push_entry.oversize = huge_len || (len_sum > signed'(SUM_W'(MSG_MAX_BYTES)));
      push_entry.len = push_entry.oversize ? '0 : len_sum[MSG_LEN_W-1:0];
    end
  end

  assign push = (state == WALK_MSG) && (count != QUEUE_COUNT_W'(DEPTH)) && !flush && !start
      && (available || last_seen);
  assign pop_now = pop && (count != '0);
  assign hold_old = (state == WALK_MSG) && old_valid && (target[0][POS_W-1:4] == old_no);

  // Walk one message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      msg_start <= '0;
      idx <= '0;
      range_last <= '0;
      width_code <= '0;
      big_endian <= 1'b0;
      adjust <= '0;
      field_offset <= '0;
      for (int j = 0; j < FIELD_BYTES; j++) begin
        target[j] <= '0;
      end
    end else if (start) begin
      logic [6:0] offset_used;
      offset_used = (len_width == 2'd0) ? 7'd0 : len_offset;
      state <= start_active ? WALK_MSG : WALK_IDLE;
      msg_start <= POS_W'(hdr_len);
      idx <= '0;
      range_last <= last_idx;
      width_code <= len_width;
      big_endian <= len_big_endian;
      adjust <= len_adjust;
      field_offset <= len_offset;
      for (int j = 0; j < FIELD_BYTES; j++) begin
        target[j] <= POS_W'(hdr_len) + POS_W'(offset_used) + POS_W'(j);
      end
    end else if (flush) begin
      if (state == WALK_MSG) begin
        state <= WALK_DONE;
      end
    end else if (push) begin
      // Stop after a length beyond any payload, as the packet ends inside that message
      if (push_entry.fault || push_entry.last || huge_len) begin
        state <= WALK_DONE;
      end
      msg_start <= next_end;
      idx <= idx + 1'b1;
      for (int j = 0; j < FIELD_BYTES; j++) begin
        target[j] <= target[j] + len_sum[POS_W-1:0];
      end
    end
  end

  // Boundary queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop_now) rd_ptr <= rd_ptr + 1'b1;
      count <= count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop_now);
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue[wr_ptr] <= push_entry;
  end

  assign second_ptr = rd_ptr + 1'b1;
  assign head_valid = (count != '0);
  assign head_fault = queue[rd_ptr].fault;
  assign head_cause = queue[rd_ptr].cause;
  assign head_trigger = queue[rd_ptr].trigger;
  assign head_end = queue[rd_ptr].msg_end;
  assign head_len = queue[rd_ptr].len;
  assign head_oversize = queue[rd_ptr].oversize;
  assign head_last = queue[rd_ptr].last;
  assign second_valid = (count > QUEUE_COUNT_W'(1));
  assign second_fault = queue[second_ptr].fault;
  assign second_end = queue[second_ptr].msg_end;

endmodule
