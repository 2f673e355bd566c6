// Feed scheduler

module pfh_feed_sched
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC   = 9,
    parameter int unsigned NUM_FEEDS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input feed_t                feed_index,
          pfh_cfg_if.unit       cfg,
          pfh_cmd_if.sched      cmd,
          pfh_feedpath_if.sched feedpath,
          pfh_read_sel_if.sched read_sel,
          pfh_drain_if.sched    drain,
          pfh_path_if.dst       drain_data,
          pfh_path_if.src       out,
          pfh_backlog_if.sched  backlog
);

  // Queue pointers wrap, so the depth is a power of two
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CMD_CNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(CMD_DEPTH);

  if (NUM_FEEDS > (1 << FEED_W) || NUM_SRC > (1 << SRC_W)) begin : g_bad_index
    $error("pfh_feed_sched: NUM_FEEDS or NUM_SRC out of range");
  end

  typedef struct packed {
    logic [PATH_DW-1:0]   data;
    logic [PATH_NB_W-1:0] nbytes;
    logic                 first;
    logic                 last;
    logic                 error;
    path_meta_t           meta;
  } beat_t;

  // Command queue, the entry behind the head is visible to start its drain early
  cmd_t                      queue      [CMD_DEPTH];
  logic      [    PTR_W-1:0] wr_ptr;
  logic      [    PTR_W-1:0] rd_ptr;
  logic      [CMD_CNT_W-1:0] cmd_count;
  logic                      push;
  cmd_t                      head;
  cmd_kind_e                 next_kind;
  blk_t                      next_head;
  blk_t                      next_tail;
  logic      [    PTR_W-1:0] next_ptr;
  logic                      head_valid;
  logic                      next_valid;
  logic                      head_done;

  // Hold the handshakes in the cycle after reset
  // They follow a register of the reset, so that rst_n reaches no output port.
  logic running;

  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  assign cmd.ready = running && (cmd_count != CMD_CNT_W'(CMD_DEPTH));
  assign push = cmd.valid && cmd.ready;
  assign head = queue[rd_ptr];
  assign next_ptr = rd_ptr + 1'b1;
  assign next_kind = queue[next_ptr].kind;
  assign next_head = queue[next_ptr].head;
  assign next_tail = queue[next_ptr].tail;
  assign head_valid = cmd_count != '0;
  assign next_valid = cmd_count > CMD_CNT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      cmd_count <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (head_done) rd_ptr <= rd_ptr + 1'b1;
      cmd_count <= cmd_count + CMD_CNT_W'(push) - CMD_CNT_W'(head_done);
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue[wr_ptr] <= cmd.cmd;
  end

  assign backlog.pending = head_valid;

  // Discard every packet and record that starts while the feed is disabled. A packet already
  // partly sent to the framer is finished, because the framer cannot end it early.
  logic open;
  logic dropping;
  logic skip;
  logic pass;
  logic beat_last;
  logic beat_step;
  logic enable;

  // Pick this feed's enable
  always_comb begin
    enable = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (feed_index == feed_t'(f)) enable = cfg.feed[f].enable;
    end
  end

  assign skip = !open && (dropping || !enable);
  assign backlog.busy = head_valid || open || dropping || out.valid;

  logic emit_cmd;
  logic drain_cmd;
  logic single_cmd;

  assign emit_cmd   = head_valid && (head.kind == CMD_EMIT);
  assign drain_cmd  = head_valid && (head.kind == CMD_DRAIN);
  assign single_cmd = head_valid && (head.kind == CMD_INSERT || head.kind == CMD_FENCE);

  // Output register, ready is registered too
  beat_t beat_in;
  beat_t beat_out;
  logic  beat_valid;
  logic  beat_send;
  logic  beat_ready;

  pfh_skid #(
      .WIDTH($bits(beat_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_send),
      .in_ready (beat_ready),
      .in_data  (beat_in),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (beat_out)
  );

  assign out.data   = beat_out.data;
  assign out.nbytes = beat_out.nbytes;
  assign out.first  = beat_out.first;
  assign out.last   = beat_out.last;
  assign out.error  = beat_out.error;
  assign out.meta   = beat_out.meta;

  // Select the source named by an emit command
  logic                 source_valid;
  logic [  PATH_DW-1:0] source_data;
  logic [PATH_NB_W-1:0] source_nbytes;
  logic                 source_first;
  logic                 source_last;
  logic                 source_error;

  always_comb begin
    source_valid  = 1'b0;
    source_data   = '0;
    source_nbytes = '0;
    source_first  = 1'b0;
    source_last   = 1'b0;
    source_error  = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (head.src == src_t'(s)) begin
        source_valid  = feedpath.valid[s] && (feedpath.dest[s] == feed_index);
        source_data   = feedpath.data[s];
        source_nbytes = feedpath.nbytes[s];
        source_first  = feedpath.first[s];
        source_last   = feedpath.last[s];
        source_error  = feedpath.error[s];
      end
    end
  end

  assign read_sel.valid = running && emit_cmd;
  assign read_sel.src   = head.src;
  assign read_sel.ready = running && emit_cmd && pass;

  // Start each drain once, the next one as soon as the store reader is free
  logic head_started;
  logic next_started;
  logic next_drain;
  logic start_head;
  logic start_next;
  logic start_done;
  logic tail_packet;
  logic at_tail;

  assign next_drain = next_valid && (next_kind == CMD_DRAIN);
  assign start_head = drain_cmd && !head_started;
  assign start_next = next_drain && !next_started && (!drain_cmd || head_started);
  assign drain.start_valid = running && (start_head || start_next);
  assign drain.head = start_head ? head.head : next_head;
  assign drain.tail = start_head ? head.tail : next_tail;
  assign start_done = drain.start_valid && drain.start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_started <= 1'b0;
      next_started <= 1'b0;
    end else if (head_done) begin
      head_started <= next_started || (start_done && start_next);
      next_started <= 1'b0;
    end else begin
      if (start_done && start_head) head_started <= 1'b1;
      if (start_done && start_next) next_started <= 1'b1;
    end
  end

  // Follow the drained beats to the last beat of the tail packet
  assign drain_data.ready = running && drain_cmd && pass;
  assign at_tail = drain_data.first ? (drain_data.meta.handle == head.tail) : tail_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_packet <= 1'b0;
    end else if (drain_data.valid && drain_data.ready) begin
      tail_packet <= at_tail;
    end
  end

  // Build the beat of the current command
  path_meta_t command_meta;

  always_comb begin
    command_meta              = '0;
    command_meta.src          = head.src;
    command_meta.count        = head.count;
    command_meta.first_idx    = head.first_idx;
    command_meta.last_idx     = head.last_idx;
    command_meta.seq          = head.seq;
    command_meta.ingress_time = head.ingress_time;
    command_meta.flags        = head.flags;
    command_meta.ins          = head.ins;
    command_meta.insert       = head.kind == CMD_INSERT;
    command_meta.fence        = head.kind == CMD_FENCE;
  end

  assign pass = beat_ready || skip;

  always_comb begin
    beat_in       = '0;
    beat_in.meta  = command_meta;
    beat_valid    = 1'b0;
    head_done     = 1'b0;
    beat_in.first = 1'b1;
    beat_in.last  = 1'b1;
    beat_step     = 1'b0;
    if (emit_cmd) begin
      beat_valid     = source_valid;
      beat_in.data   = source_data;
      beat_in.nbytes = source_nbytes;
      beat_in.first  = source_first;
      beat_in.last   = source_last;
      beat_in.error  = source_error;
      beat_step      = source_valid && pass;
      head_done      = beat_step && source_last;
    end else if (drain_cmd) begin
      beat_valid     = drain_data.valid;
      beat_in.data   = drain_data.data;
      beat_in.nbytes = drain_data.nbytes;
      beat_in.first  = drain_data.first;
      beat_in.last   = drain_data.last;
      beat_in.error  = drain_data.error;
      beat_in.meta   = drain_data.meta;
      beat_step      = drain_data.valid && pass;
      head_done      = beat_step && drain_data.last && at_tail;
    end else if (single_cmd) begin
      beat_valid = 1'b1;
      beat_step  = pass;
      head_done  = pass;
    end
  end

  assign beat_last = beat_in.last;
  assign beat_send = beat_valid && !skip;

  // Track the packet in progress, sent or discarded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open     <= 1'b0;
      dropping <= 1'b0;
    end else if (beat_step) begin
      open     <= !skip && !beat_last;
      dropping <= skip && !beat_last;
    end
  end

endmodule
