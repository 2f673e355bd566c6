// Tracker command queue synthesis wrapper

module pfh_seq_queue_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4,
    /* verilator lint_on UNUSEDPARAM */

    // Match the tracker's own queue settings
    localparam int unsigned QUEUE_DEPTH  = 8,
    localparam int unsigned DECIDE_LEVEL = QUEUE_DEPTH - 4,
    localparam int unsigned QUEUE_CNT_W  = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    output logic                     cmd_valid,
    input  logic                     cmd_ready,
    output cmd_t                     cmd_data,
    input  logic                     push0,
    input  logic                     push1,
    input  cmd_t                     push0_cmd,
    input  cmd_t                     push1_cmd,
    input  logic                     extend_request,
    input  blk_t                     extend_tail,
    input  logic                     load_stage,
    input  logic                     start_end,
    input  logic [GAPS_PER_FEED-1:0] gap_valid,
    input  logic [GAPS_PER_FEED-1:0] gap_newer,
    input  logic [GAPS_PER_FEED-1:0] gap_next_valid,
    input  logic [GAPS_PER_FEED-1:0] gap_prev_valid,
    input  blk_t [GAPS_PER_FEED-1:0] gap_next,
    input  blk_t [GAPS_PER_FEED-1:0] gap_prev,
    input  logic [GAPS_PER_FEED-1:0] is_unpub,
    input  logic                     list_valid,
    input  blk_t                     list_tail,
    input  logic                     parked_run,
    input  blk_t                     parked_head,
    input  blk_t                     parked_tail,
    input  logic                     pending,
    input  logic                     new_list_valid,
    input  blk_t                     new_head,
    input  blk_t                     new_tail,
    output logic [  QUEUE_CNT_W-1:0] queue_count,
    output logic                     queue_room,
    output logic                     extend_ready,
    output blk_t                     last_tail,
    output logic                     flush_capture,
    output logic                     flush_active,
    output logic                     flush_done
);

  pfh_cmd_if commands ();
  blk_t gap_next_array[GAPS_PER_FEED];
  blk_t gap_prev_array[GAPS_PER_FEED];

  // Connect the command queue output
  assign cmd_valid      = commands.valid;
  assign commands.ready = cmd_ready;
  assign cmd_data       = commands.cmd;

  // Unpack the gap links
  for (genvar index = 0; index < GAPS_PER_FEED; index++) begin : g_gap
    assign gap_next_array[index] = gap_next[index];
    assign gap_prev_array[index] = gap_prev[index];
  end

  pfh_seq_queue #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .DECIDE_LEVEL(DECIDE_LEVEL)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .cmd           (commands),
      .push0         (push0),
      .push1         (push1),
      .push0_cmd     (push0_cmd),
      .push1_cmd     (push1_cmd),
      .extend_request(extend_request),
      .extend_tail   (extend_tail),
      .load_stage    (load_stage),
      .start_end     (start_end),
      .gap_valid     (gap_valid),
      .gap_newer     (gap_newer),
      .gap_next_valid(gap_next_valid),
      .gap_prev_valid(gap_prev_valid),
      .gap_next      (gap_next_array),
      .gap_prev      (gap_prev_array),
      .is_unpub      (is_unpub),
      .list_valid    (list_valid),
      .list_tail     (list_tail),
      .parked_run    (parked_run),
      .parked_head   (parked_head),
      .parked_tail   (parked_tail),
      .pending       (pending),
      .new_list_valid(new_list_valid),
      .new_head      (new_head),
      .new_tail      (new_tail),
      .queue_count   (queue_count),
      .queue_room    (queue_room),
      .extend_ready  (extend_ready),
      .last_tail     (last_tail),
      .flush_capture (flush_capture),
      .flush_active  (flush_active),
      .flush_done    (flush_done)
  );
endmodule
