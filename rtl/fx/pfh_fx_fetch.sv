// Engine fetch and sequencing

module pfh_fx_fetch
  import pfh_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 4,
    localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [STEP_LIMIT_W-1:0] step_limit,

    // Next message and the result contexts in use
    input logic                 start_ready,
    input logic                 start_unknown,
    input upc_t                 start_pc,
    input logic                 start_bank,
    input slot_t                start_slot,
    input logic  [CONTEXTS-1:0] ctx_valid,

    // Microword fetched the cycle before
    input seq_op_e seq_op,
    input upc_t    jump_target,
    input logic    fetch_stolen,

    // Branch resolved in the second stage
    input logic taken,
    input upc_t taken_target,

    // Running program, read by the store for the next fetch address
    output logic              running,
    output logic              e1_valid,
    output logic              step_last,
    output upc_t              e1_pc,
    output logic              next_valid,
    output upc_t              next_pc,
    output logic              run_bank,
    output slot_t             run_slot,
    output logic  [CTX_W-1:0] run_ctx,

    // Context allocation, a cycle after the message starts
    output logic [CTX_W-1:0] free_ctx,
    output logic             alloc_valid,
    output logic [CTX_W-1:0] alloc_ctx,
    output logic             alloc_unknown
);

  logic [STEP_LIMIT_W-1:0] step;
  logic                    fetch_last;
  logic                    e1_live;
  logic                    e1_last;
  logic                    alloc_ready;
  logic                    start_free;
  logic                    start_go;
  logic                    start_fetch;
  logic                    start_run;
  logic                    cur_fetch;
  upc_t                    cur_pc;
  logic                    word_next;
  logic                    park_fetch;
  logic                    start_first;
  upc_t                    word_pc;
  logic                    fetch_en;

  // Decide whether the next message starts. The store, the buffers and the engine make
  // the same decisions from the same registers, so that no decision crosses a boundary
  // between them within the cycle. A taken branch discards the microword behind it and
  // the one being fetched, and parks its target as the next fetch, so it costs two cycles.
  // A stolen cycle parks the address the same way.
  always_comb begin
    fetch_last = e1_valid && ((seq_op == SEQ_END) || step_last);
    e1_live = e1_valid && !taken;
    e1_last = fetch_last && !taken;
    alloc_ready = !ctx_valid[free_ctx];

    start_free = (!running || fetch_last) && start_ready && alloc_ready &&
                 (start_unknown || !fetch_stolen);
    start_go = start_free && !taken;
    start_fetch = start_free && !start_unknown;
    start_run = start_go && !start_unknown;
  end

  // Follow the fetch that the store issues
  always_comb begin
    word_next = e1_valid && !step_last && (seq_op != SEQ_END);
    park_fetch = running && !e1_valid && next_valid;
    start_first = (!running || e1_valid) && start_ready && alloc_ready && !start_unknown;

    cur_fetch = word_next || park_fetch;
    word_pc = (seq_op == SEQ_JUMP) ? jump_target : e1_pc + 1'b1;
    cur_pc = word_next ? word_pc : next_pc;
    fetch_en = !fetch_stolen && (word_next || park_fetch || start_first);
  end

  // Track the running message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      e1_valid <= 1'b0;
      next_valid <= 1'b0;
      step <= '0;
      step_last <= 1'b0;
      free_ctx <= '0;
      alloc_valid <= 1'b0;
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

      if (start_go) begin
        free_ctx <= free_ctx + 1'b1;
      end
      alloc_valid <= start_go;
    end
  end

  // Keep the program of the running message and the fetch address
  always_ff @(posedge clk) begin
    if (start_run) begin
      run_bank <= start_bank;
      run_slot <= start_slot;
      run_ctx  <= free_ctx;
    end
    if (taken) begin
      next_pc <= taken_target;
    end else if (cur_fetch) begin
      next_pc <= cur_pc;
    end
    if (fetch_en) begin
      e1_pc <= start_fetch ? start_pc : cur_pc;
    end
    alloc_ctx <= free_ctx;
    alloc_unknown <= start_unknown;
  end

endmodule
