// Reorder store writer

module pfh_store_writer
  import pfh_pkg::*;
#(
    localparam int unsigned BLOCK_DW = BLOCK_BYTES * 8
) (
    input logic clk,
    input logic rst_n,

    // Packet beats from the source
    pfh_path_if.dst in,

    // Block allocation
    output logic alloc_req,
    input  logic alloc_grant,
    input  blk_t alloc_blk,

    // Block write
    output logic                write_req,
    output blk_t                write_blk,
    output logic [BLOCK_DW-1:0] write_data,
    input  logic                write_grant,

    // Block link write
    output logic link_req,
    output blk_t link_from,
    output blk_t link_to,
    input  logic link_grant,

    // Completion mark of a whole packet
    output logic mark_req,
    output blk_t mark_blk,
    input  logic mark_grant
);

  localparam int unsigned LANES = BLOCK_BYTES / PATH_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DESC_W = HELD_DESC_BYTES * 8;
  localparam int unsigned DESC_LANES = HELD_DESC_BYTES / PATH_BYTES;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int unsigned BLKCNT_W = LEN_W - BLOCK_SHIFT + 2;
  localparam int unsigned ADDR_DEPTH = 3;
  localparam int unsigned DATA_DEPTH = 2;
  localparam int unsigned ADDR_CNT_W = $clog2(ADDR_DEPTH + 1);
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);

  typedef struct packed {
    logic                last;
    blk_t                handle;
    logic [BLOCK_DW-1:0] data;
  } pending_t;

  logic                        active;
  logic       [    LANE_W-1:0] lane;
  logic       [  BLKCNT_W-1:0] blocks_after;
  logic       [  BLKCNT_W-1:0] to_alloc;
  blk_t                        handle;
  blk_t                        last_alloc;
  logic       [  BLOCK_DW-1:0] stage;

  logic                        link_valid;
  logic                        mark_valid;

  logic                        beat;
  logic                        start;
  logic       [    LANE_W-1:0] beat_lane;
  logic                        completes;
  logic       [  BLOCK_DW-1:0] stage_next;
  held_desc_t                  desc;
  logic       [  BLKCNT_W-1:0] packet_blocks;

  logic                        addr_in_ready;
  logic                        addr_out_valid;
  blk_t                        addr_in_data;
  logic                        addr_push;
  blk_t                        addr_head;
  logic                        data_in_ready;
  logic                        data_out_valid;
  pending_t                    data_in;
  pending_t                    data_head;
  logic                        needs_room;
  logic                        write_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy outputs are not needed, the ready flags suffice.
  logic       [ADDR_CNT_W-1:0] addr_count;
  logic       [DATA_CNT_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a beat
  assign needs_room = !active || (lane == LANE_W'(LANES - 1)) || (blocks_after == '0);
  assign in.ready = rst_n && (!needs_room || data_in_ready) && (active || addr_in_ready) &&
      (active || to_alloc == '0);
  assign beat = in.valid && in.ready;
  assign start = beat && !active;
  assign beat_lane = active ? lane : LANE_W'(DESC_LANES);
  assign completes = beat && (in.last || beat_lane == LANE_W'(LANES - 1));

  // Build the held descriptor from the packet header
  always_comb begin
    desc = '0;
    desc.count = in.meta.count;
    desc.flags = in.meta.flags;
    desc.src = in.meta.src;
    desc.pay_len = in.meta.pay_len;
    desc.first_idx = in.meta.first_idx;
    desc.last_idx = in.meta.last_idx;
    desc.ingress_time = in.meta.ingress_time;
    desc.seq = in.meta.seq;
  end

  // Count blocks of the packet, descriptor included
  assign packet_blocks = BLKCNT_W'((32'(in.meta.pay_len) + HELD_DESC_BYTES + BLOCK_BYTES - 1) >>
                                   BLOCK_SHIFT);

  // Place the beat in the staging block
  always_comb begin
    stage_next = stage;
    if (!active) stage_next[DESC_W-1:0] = desc;
    stage_next[int'(beat_lane)*PATH_DW+:PATH_DW] = in.data;
  end

  // Track the packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      lane         <= '0;
      blocks_after <= '0;
      to_alloc     <= '0;
      handle       <= '0;
      last_alloc   <= '0;
    end else begin
      if (beat) begin
        active <= !in.last;
        lane   <= beat_lane + 1'b1;
        if (start) begin
          handle <= in.meta.handle;
          blocks_after <= packet_blocks - 1'b1;
        end else if (completes && !in.last) begin
          blocks_after <= blocks_after - 1'b1;
        end
      end
      if (start) begin
        to_alloc   <= packet_blocks - 1'b1;
        last_alloc <= in.meta.handle;
      end else if (alloc_grant) begin
        to_alloc   <= to_alloc - 1'b1;
        last_alloc <= alloc_blk;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) stage <= stage_next;
  end

  // Queue block addresses, the handle first
  assign addr_push = start || alloc_grant;
  assign addr_in_data = start ? in.meta.handle : alloc_blk;

  pfh_fifo #(
      .WIDTH($bits(blk_t)),
      .DEPTH(ADDR_DEPTH)
  ) u_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (addr_push),
      .in_ready (addr_in_ready),
      .in_data  (addr_in_data),
      .out_valid(addr_out_valid),
      .out_ready(write_done),
      .out_data (addr_head),
      .count    (addr_count)
  );

  // Ask for the next block once the address queue has room
  assign alloc_req = rst_n && (to_alloc != '0) && addr_in_ready && !link_valid && !mark_valid;

  // Queue finished blocks
  always_comb begin
    data_in.last   = in.last;
    data_in.handle = active ? handle : in.meta.handle;
    data_in.data   = stage_next;
  end

  pfh_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (completes),
      .in_ready (data_in_ready),
      .in_data  (data_in),
      .out_valid(data_out_valid),
      .out_ready(write_done),
      .out_data (data_head),
      .count    (data_count)
  );

  // Write a block once its address is known
  assign write_req  = data_out_valid && addr_out_valid && !(data_head.last && mark_valid);
  assign write_blk  = addr_head;
  assign write_data = data_head.data;
  assign write_done = write_req && write_grant;

  // Link each new block behind the previous one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
      link_from  <= '0;
      link_to    <= '0;
    end else if (alloc_grant) begin
      link_valid <= 1'b1;
      link_from  <= last_alloc;
      link_to    <= alloc_blk;
    end else if (link_grant) begin
      link_valid <= 1'b0;
    end
  end

  assign link_req = link_valid;

  // Mark the packet whole after its last block and links are written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
      mark_blk   <= '0;
    end else if (write_done && data_head.last) begin
      mark_valid <= 1'b1;
      mark_blk   <= data_head.handle;
    end else if (mark_grant) begin
      mark_valid <= 1'b0;
    end
  end

  assign mark_req = mark_valid && !link_valid;

endmodule
