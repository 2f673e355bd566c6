// Feed scheduler checker

module pfh_feed_sched_chk
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports
    pfh_cmd_if.sched      cmd,
    pfh_drain_if.sched    drain,
    pfh_path_if.dst       drain_data,
    pfh_path_if.src       out,
    pfh_read_sel_if.sched read_sel,
    pfh_backlog_if.sched  backlog,

    // Command queue
    input logic head_valid,
    input logic head_done,
    input logic drain_cmd,
    input logic next_drain,
    input logic head_started
);

  // Sample every handshake for the stability checks
  logic cmd_held;
  cmd_t cmd_before;
  logic out_held;
  logic [PATH_DW-1:0] data_before;
  logic [PATH_NB_W-1:0] nbytes_before;
  logic first_before;
  logic last_before;
  path_meta_t meta_before;
  logic start_held;
  blk_t head_before;
  blk_t tail_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_held   <= 1'b0;
      out_held   <= 1'b0;
      start_held <= 1'b0;
    end else begin
      cmd_held   <= cmd.valid && !cmd.ready;
      out_held   <= out.valid && !out.ready;
      start_held <= drain.start_valid && !drain.start_ready;
    end
  end

  always_ff @(posedge clk) begin
    cmd_before    <= cmd.cmd;
    data_before   <= out.data;
    nbytes_before <= out.nbytes;
    first_before  <= out.first;
    last_before   <= out.last;
    meta_before   <= out.meta;
    head_before   <= drain.head;
    tail_before   <= drain.tail;
  end

  // Commands stay put until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_held |-> cmd.valid && cmd.cmd == cmd_before);

  // Outgoing beats stay put until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_held |-> out.valid && out.data == data_before && out.nbytes == nbytes_before &&
      out.first == first_before && out.last == last_before && out.meta == meta_before);

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_held |-> drain.start_valid && drain.head == head_before &&
      drain.tail == tail_before);

  // A drain starts for the head command or the one behind it, never twice
  a_start_for_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain.start_valid |-> drain_cmd || next_drain);

  a_drain_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_data.valid && drain_data.ready |-> head_started);

  a_drain_data_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_data.valid && drain_data.ready |-> drain_cmd && drain_data.meta.from_store);

  // A feed path read goes only to the selected source
  a_feedpath_selected :
  assert property (@(posedge clk) disable iff (!rst_n) read_sel.ready |-> read_sel.valid);

  // Backlog follows the command queue
  a_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) backlog.pending == head_valid);

  a_done_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_done |-> head_valid);

  // Packets leave whole, first to last
  logic in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (out.valid && out.ready) in_packet <= !out.last;
  end

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n) out.valid |-> out.first == !in_packet);

  a_out_nbytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid |-> out.nbytes <= PATH_NB_W'(PATH_BYTES));

  // Inserted records and fences are single empty beats
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && out.first && (out.meta.insert || out.meta.fence) |->
      out.last && out.nbytes == '0 && !(out.meta.insert && out.meta.fence));

endmodule

bind pfh_feed_sched pfh_feed_sched_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd         (cmd),
    .drain       (drain),
    .drain_data  (drain_data),
    .out         (out),
    .read_sel    (read_sel),
    .backlog     (backlog),
    .head_valid  (head_valid),
    .head_done   (head_done),
    .drain_cmd   (drain_cmd),
    .next_drain  (next_drain),
    .head_started(head_started)
);
