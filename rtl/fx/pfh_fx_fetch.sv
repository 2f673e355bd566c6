// Engine fetch and sequencing

module pfh_fx_fetch
  import pfh_pkg::*;
#(
    parameter int unsigned CTX_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [STEP_LIMIT_W-1:0] step_limit,

    // Next message and a result context for it
    input  logic              start_ready,
    input  logic              start_unknown,
    input  upc_t              start_pc,
    input  logic              start_bank,
    input  slot_t             start_slot,
    input  logic              alloc_ready,
    input  logic  [CTX_W-1:0] alloc_ctx,
    output logic              start_go,
    output logic              start_run,
    output logic              start_error,
    output logic              exec_free,

    // Microcode fetch, data the next cycle
    output logic                  fetch_en,
    output logic    [UADDR_W-1:0] fetch_addr,
    input  seq_op_e               seq_op,
    input  upc_t                  jump_target,
    input  logic                  fetch_stolen,

    // Branch resolved in the second stage
    input logic taken,
    input upc_t taken_target,

    // Running message and its first execute stage
    output logic             running,
    output logic             e1_live,
    output logic             e1_last,
    output logic             e1_step_error,
    output logic [CTX_W-1:0] run_ctx
);

  logic                     run_bank;
  slot_t                    run_slot;
  logic                     e1_valid;
  upc_t                     e1_pc;
  logic                     next_valid;
  upc_t                     next_pc;
  logic  [STEP_LIMIT_W-1:0] step;
  logic                     step_last;
  logic                     fetch_last;
  logic                     start_free;
  logic                     start_fetch;
  logic                     cur_fetch;
  upc_t                     cur_pc;
  logic                     word_next;
  logic                     park_fetch;
  logic                     start_first;
  upc_t                     word_pc;
  logic  [     UADDR_W-1:0] other_addr;

  // Tell the buffers when the next message can start at once
  assign exec_free = !running || (e1_valid && seq_op == SEQ_END);

  // Decide what the next fetch is. The fetch assumes that no branch is taken, because the
  // branch compare settles too late to steer the microcode address. A taken branch then
  // discards the microword behind it and the one being fetched, and parks its target as
  // the next fetch, so it costs two cycles. A stolen cycle parks the address the same way.
  always_comb begin
    fetch_last = e1_valid && ((seq_op == SEQ_END) || step_last);
    e1_live = e1_valid && !taken;
    e1_last = fetch_last && !taken;
    e1_step_error = e1_last && (seq_op != SEQ_END);

    start_free = (!running || fetch_last) && start_ready && alloc_ready &&
                 (start_unknown || !fetch_stolen);
    start_go = start_free && !taken;
    start_fetch = start_free && !start_unknown;
    start_run = start_go && !start_unknown;
    start_error = start_go && start_unknown;
  end

  // Choose the fetch address with the microword's own opcode as the last select, as the
  // microword arrives late from the RAM. Every other choice is made from earlier terms.
  always_comb begin
    word_next = e1_valid && !step_last && (seq_op != SEQ_END);
    park_fetch = running && !e1_valid && next_valid;
    start_first = (!running || e1_valid) && start_ready && alloc_ready && !start_unknown;

    cur_fetch = word_next || park_fetch;
    word_pc = (seq_op == SEQ_JUMP) ? jump_target : e1_pc + 1'b1;
    cur_pc = word_next ? word_pc : next_pc;

    other_addr = start_first ? {start_bank, start_slot, start_pc} : {run_bank, run_slot, next_pc};
    fetch_en = !fetch_stolen && (word_next || park_fetch || start_first);
    fetch_addr = word_next ? {run_bank, run_slot, word_pc} : other_addr;
  end

  // Track the running message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      e1_valid <= 1'b0;
      next_valid <= 1'b0;
      step <= '0;
      step_last <= 1'b0;
    end else begin
      if (start_run) begin
        running <= 1'b1;
      end else if (e1_last) begin
        running <= 1'b0;
      end

      e1_valid <= fetch_en && !taken;

      if (taken || (cur_fetch && fetch_stolen)) begin
        next_valid <= 1'b1;
      end else if (cur_fetch) begin
        next_valid <= 1'b0;
      end

      if (e1_last) begin
        step <= '0;
      end else if (e1_live) begin
        step <= step + 1'b1;
      end

      // Compare the step after this one with the limit a cycle ahead
      if (e1_last) begin
        step_last <= (step_limit <= STEP_LIMIT_W'(1));
      end else if (e1_live) begin
        step_last <= ({1'b0, step} + (STEP_LIMIT_W + 1)'(2) >= {1'b0, step_limit});
      end else begin
        step_last <= ({1'b0, step} + 1'b1 >= {1'b0, step_limit});
      end
    end
  end

  // Keep the program of the running message and the fetch address
  always_ff @(posedge clk) begin
    if (start_run) begin
      run_bank <= start_bank;
      run_slot <= start_slot;
      run_ctx  <= alloc_ctx;
    end
    if (taken) begin
      next_pc <= taken_target;
    end else if (cur_fetch) begin
      next_pc <= cur_pc;
    end
    if (fetch_en) begin
      e1_pc <= start_fetch ? start_pc : cur_pc;
    end
  end

endmodule
