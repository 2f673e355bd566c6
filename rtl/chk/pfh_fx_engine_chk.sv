// Field-extraction engine checks

module pfh_fx_engine_chk
  import pfh_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned BUFFERS = 3,
    localparam int unsigned BUF_W   = $clog2(BUFFERS)
) (
    input logic clk,
    input logic rst_n,

    // Message input
    input logic                   msg_valid,
    input logic                   msg_ready,
    input msg_meta_t              msg_meta,
    input logic      [MSG_DW-1:0] msg_data,

    // Result output
    input logic        res_valid,
    input logic        res_ready,
    input eng_result_t res_result,

    // CSR writes
    input logic uc_valid,
    input logic jt_valid,
    input logic wr_done,

    // Buffers and execution
    input logic [     BUFFERS-1:0] buf_full,
    input logic [       BUF_W-1:0] load_ptr,
    input logic [       BUF_W-1:0] run_ptr,
    input logic                    running,
    input logic                    e1_live,
    input logic                    e1_last,
    input logic [STEP_LIMIT_W-1:0] step_limit,

    // Copies of the start and fetch decisions in the store, the fetch and the buffers
    input logic               store_fetch_en,
    input logic [UADDR_W-1:0] store_fetch_addr,
    input logic               fetch_fetch_en,
    input upc_t               fetch_pc,
    input logic               fetch_start_go,
    input logic               fetch_start_run,
    input logic               buffers_start_go,
    input logic               buffers_start_run,
    input logic               buffers_run_done
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic accept;
  logic release_result;

  assign accept = msg_valid && msg_ready;
  assign release_result = res_valid && res_ready;

  // Handshakes hold until taken
  msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_meta
  ) && $stable(
      msg_data
  ));

  res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res_result
  ));

  res_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> (res_result.kind == REC_MESSAGE && res_result.cause == CAUSE_NONE) ||
                  (res_result.kind == REC_ERROR && (res_result.cause == CAUSE_UNKNOWN_TYPE ||
                                                    res_result.cause == CAUSE_STEP_LIMIT)));

  // Results leave in the order messages arrived
  msg_meta_t             order     [DEPTH];
  logic      [PTR_W-1:0] order_in;
  logic      [PTR_W-1:0] order_out;
  logic      [  PTR_W:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_in  <= '0;
      order_out <= '0;
      in_flight <= '0;
    end else begin
      if (accept) order_in <= order_in + 1'b1;
      if (release_result) order_out <= order_out + 1'b1;
      in_flight <= in_flight + (PTR_W + 1)'(accept) - (PTR_W + 1)'(release_result);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) order[order_in] <= msg_meta;
  end

  res_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_result |-> in_flight != '0 && res_result.meta == order[order_out]);

  res_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= (PTR_W + 1)'(6));

  // A message runs at most the step limit, counted here independently. The engine compares each
  // step with the limit of the cycle before, so a message that has begun when the limit changes
  // is not checked from that cycle to its end.
  logic [  STEP_LIMIT_W:0] steps;
  logic [STEP_LIMIT_W-1:0] limit_before;
  logic                    limit_changed;
  logic                    limit_moved;

  assign limit_changed = step_limit != limit_before;

  always_ff @(posedge clk) begin
    limit_before <= step_limit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
      limit_moved <= 1'b0;
    end else if (e1_last) begin
      steps <= '0;
      limit_moved <= 1'b0;
    end else begin
      if (e1_live) steps <= steps + 1'b1;
      if (limit_changed && (e1_live || steps != '0)) limit_moved <= 1'b1;
    end
  end

  step_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    e1_live && !limit_moved && !limit_changed |-> steps == '0 || steps < {1'b0, step_limit});

  // Every copy of a decision agrees
  fetch_same :
  assert property (@(posedge clk) disable iff (!rst_n) store_fetch_en == fetch_fetch_en);

  fetch_pc_same :
  assert property (@(posedge clk) disable iff (!rst_n) store_fetch_en |=> fetch_pc == $past(
      store_fetch_addr[UPC_W-1:0]
  ));

  start_same :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffers_start_go == fetch_start_go && buffers_start_run == fetch_start_run);

  end_same :
  assert property (@(posedge clk) disable iff (!rst_n) buffers_run_done == e1_last);

  // Buffer ownership
  load_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !buf_full[load_ptr]);

  run_owns_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> buf_full[run_ptr]);

  load_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) accept && running |-> load_ptr != run_ptr);

  execute_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) e1_live |-> running);

  // One CSR write at a time, each answered once
  logic write_request;
  logic write_open;
  logic uc_seen;
  logic jt_seen;

  assign write_request = (uc_valid && !uc_seen) || (jt_valid && !jt_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_seen <= 1'b0;
      jt_seen <= 1'b0;
      write_open <= 1'b0;
    end else begin
      uc_seen <= uc_valid;
      jt_seen <= jt_valid;
      if (write_request) begin
        write_open <= 1'b1;
      end else if (wr_done) begin
        write_open <= 1'b0;
      end
    end
  end

  csr_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_request |-> !write_open && !(uc_valid && jt_valid));

  csr_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> write_open);

endmodule

bind pfh_fx_engine pfh_fx_engine_chk #(
    .BUFFERS(BUFFERS)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .msg_valid        (msg.valid),
    .msg_ready        (msg.ready),
    .msg_meta         (msg.meta),
    .msg_data         (msg.data),
    .res_valid        (res.valid),
    .res_ready        (res.ready),
    .res_result       (res.result),
    .uc_valid         (ucode.uc_valid),
    .jt_valid         (ucode.jt_valid),
    .wr_done          (done.wr_done),
    .buf_full         (buf_full),
    .load_ptr         (load_ptr),
    .run_ptr          (run_ptr),
    .running          (running),
    .e1_live          (e1_live),
    .e1_last          (e1_last),
    .step_limit       (cfg.step_limit),
    .store_fetch_en   (u_store.fetch_en),
    .store_fetch_addr (u_store.fetch_addr),
    .fetch_fetch_en   (u_fetch.fetch_en),
    .fetch_pc         (u_fetch.e1_pc),
    .fetch_start_go   (u_fetch.start_go),
    .fetch_start_run  (u_fetch.start_run),
    .buffers_start_go (u_buffers.start_go),
    .buffers_start_run(u_buffers.start_run),
    .buffers_run_done (u_buffers.run_done)
);
