// Result contexts of one engine, released in message order

module pfh_fx_results
  import pfh_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    localparam int unsigned CTX_W = $clog2(CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // Context allocation, a cycle after the message starts
    input  logic                     alloc_valid,
    input  logic      [   CTX_W-1:0] alloc_ctx,
    input  logic                     alloc_unknown,
    input  msg_meta_t                alloc_meta,
    input  logic      [         7:0] alloc_type,
    output logic      [CONTEXTS-1:0] ctx_valid,

    // Slot writes and control of one microword
    input logic                  word_valid,
    input logic [     CTX_W-1:0] word_ctx,
    input logic [    BODY_W-1:0] word_bytes,
    input logic [BODY_BYTES-1:0] word_enable,
    input logic                  word_field_error,
    input logic                  word_action_valid,
    input logic [           7:0] word_action,
    input logic                  word_last,
    input logic                  word_step_error,
    input logic                  word_conv,

    // Converter results, announced a cycle ahead
    input logic             conv_early_valid,
    input logic [CTX_W-1:0] conv_early_ctx,
    input logic             conv_valid,
    input logic [CTX_W-1:0] conv_ctx,
    input logic [      5:0] conv_dest,
    input logic [     63:0] conv_value,
    input logic             conv_error,

    // Finished records
    pfh_res_if.src res,
    output logic done_valid,
    output slot_t done_slot,
    output logic done_bank
);

  localparam int unsigned INFLIGHT_W = 3;

  logic      [CONTEXTS-1:0]                 ctx_ended;
  logic      [CONTEXTS-1:0]                 ctx_error;
  logic      [CONTEXTS-1:0][          15:0] ctx_cause;
  logic      [CONTEXTS-1:0][INFLIGHT_W-1:0] ctx_inflight;
  msg_meta_t                                ctx_meta        [CONTEXTS];
  logic      [CONTEXTS-1:0][           7:0] ctx_type;
  logic      [CONTEXTS-1:0][           7:0] ctx_action;
  logic      [CONTEXTS-1:0]                 ctx_field_error;
  logic      [CONTEXTS-1:0][    BODY_W-1:0] ctx_body;
  logic      [CONTEXTS-1:0][BODY_BYTES-1:0] ctx_conv_mask;

  logic      [   CTX_W-1:0]                 head;
  logic                                     head_done;
  logic                                     release_head;

  assign head_done    = ctx_valid[head] && ctx_ended[head] && (ctx_inflight[head] == '0);
  assign release_head = res.valid && res.ready;

  // Place the converter result at its destination
  logic [          63:0] conv_lanes;
  logic [    BODY_W-1:0] conv_bytes;
  logic [BODY_BYTES-1:0] conv_enable;

  pfh_fx_place u_place (
      .value   (conv_value),
      .dest    (conv_dest),
      .width_m1(3'd7),
      .lanes   (conv_lanes),
      .enable  (conv_enable)
  );

  always_comb begin
    for (int j = 0; j < BODY_BYTES; j++) begin
      conv_bytes[8*j+:8] = conv_lanes[8*(j%8)+:8];
    end
  end

  // Track context state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid <= '0;
      ctx_ended <= '0;
      ctx_inflight <= '0;
      head <= '0;
    end else begin
      if (alloc_valid) begin
        ctx_valid[alloc_ctx] <= 1'b1;
        ctx_ended[alloc_ctx] <= alloc_unknown;
      end
      if (word_valid && word_last) begin
        ctx_ended[word_ctx] <= 1'b1;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (alloc_valid && alloc_ctx == CTX_W'(c)) begin
          ctx_inflight[c] <= '0;
        end else begin
          ctx_inflight[c] <= ctx_inflight[c]
              + INFLIGHT_W'(word_valid && word_conv && word_ctx == CTX_W'(c))
              - INFLIGHT_W'(conv_early_valid && conv_early_ctx == CTX_W'(c));
        end
      end
      if (release_head) begin
        ctx_valid[head] <= 1'b0;
        head <= head + 1'b1;
      end
    end
  end

  // Record contents. A body byte written by the converter is masked against later slot
  // writes, because the converter result wins over every slot write of the message.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (alloc_valid && alloc_ctx == CTX_W'(c)) begin
        ctx_meta[c] <= alloc_meta;
        ctx_type[c] <= alloc_type;
        ctx_error[c] <= alloc_unknown;
        ctx_cause[c] <= alloc_unknown ? CAUSE_UNKNOWN_TYPE : CAUSE_NONE;
        ctx_action[c] <= '0;
        ctx_field_error[c] <= 1'b0;
        ctx_body[c] <= '0;
        ctx_conv_mask[c] <= '0;
      end else begin
        if (word_valid && word_ctx == CTX_W'(c)) begin
          for (int j = 0; j < BODY_BYTES; j++) begin
            if (word_enable[j] && !ctx_conv_mask[c][j]) ctx_body[c][8*j+:8] <= word_bytes[8*j+:8];
          end
          if (word_field_error) ctx_field_error[c] <= 1'b1;
          if (word_action_valid) ctx_action[c] <= word_action;
          if (word_step_error) begin
            ctx_error[c] <= 1'b1;
            ctx_cause[c] <= CAUSE_STEP_LIMIT;
          end
        end
        if (conv_valid && conv_ctx == CTX_W'(c)) begin
          for (int j = 0; j < BODY_BYTES; j++) begin
            if (conv_enable[j]) begin
              ctx_body[c][8*j+:8] <= conv_bytes[8*j+:8];
              ctx_conv_mask[c][j] <= 1'b1;
            end
          end
          if (conv_error) ctx_field_error[c] <= 1'b1;
        end
      end
    end
  end

  // Drive the oldest record. A context counts its converter results done a cycle early,
  // so a result arriving now for the head is passed straight through and written to the
  // context at the same edge. The valid is not gated by the reset, so that rst_n reaches
  // no output port. The contexts are empty from the first reset edge, and a record taken
  // in the first cycle of a reset is lost with the rest of the engine's state.
  logic head_conv;

  assign head_conv = conv_valid && conv_ctx == head;

  always_comb begin
    res.valid = head_done;
    res.result.meta = ctx_meta[head];
    res.result.msg_type = ctx_type[head];
    res.result.cause = ctx_cause[head];
    if (ctx_error[head]) begin
      res.result.kind = REC_ERROR;
      res.result.action = '0;
      res.result.field_error = 1'b0;
      res.result.body = '0;
    end else begin
      res.result.kind = REC_MESSAGE;
      res.result.action = ctx_action[head];
      res.result.field_error = ctx_field_error[head] || (head_conv && conv_error);
      for (int j = 0; j < BODY_BYTES; j++) begin
        if (head_conv && conv_enable[j]) begin
          res.result.body[8*j+:8] = conv_bytes[8*j+:8];
        end else begin
          res.result.body[8*j+:8] = ctx_body[head][8*j+:8];
        end
      end
    end
  end

  // Report the bank use of each finished message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= release_head;
    end
  end

  always_ff @(posedge clk) begin
    done_slot <= ctx_meta[head].slot;
    done_bank <= ctx_meta[head].bank;
  end

endmodule
