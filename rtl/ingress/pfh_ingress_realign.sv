// Ingress payload realigner

module pfh_ingress_realign
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Second stage beat
    input logic               v2_valid,
    input logic               v2_decide,
    input logic               v2_reached,
    input logic               v2_last,
    input logic               v2_user,
    input logic [        3:0] v2_nkeep,
    input logic [LINE_DW-1:0] v2_data,
    input logic               v2_offset6,
    input logic [  LEN_W-1:0] v2_pay_len,
    input cyc_t               v2_stamp,

    // Admission of the frame decided a cycle earlier
    input logic decision,
    input logic admit,

    // Frame cut short on its decision beat or on a later admitted beat
    output logic cut_first,
    output logic cut_later,

    // FIFO beats
    output logic               beat_valid,
    output logic [LINE_DW-1:0] beat_data,
    output logic [        3:0] beat_bytes,
    output logic               beat_last,
    output logic               beat_error,
    output cyc_t               beat_stamp_early,
    output cyc_t               beat_stamp_late,
    output logic [        3:0] beat_split,

    // Payload bytes held for a later FIFO beat
    output logic               held_valid,
    output logic [LINE_DW-1:0] held_data,
    output logic [        3:0] held_bytes,
    output logic               held_last,
    output cyc_t               held_stamp_early,
    output cyc_t               held_stamp_late,
    output logic [        3:0] held_split
);

  logic               pay_active;
  logic               offset6;
  logic [  LEN_W-1:0] rem;
  logic [       47:0] carry;
  logic               fin_valid;
  logic               fin_ready;
  logic               fin_wait;
  logic               fin_error;
  logic [LINE_DW-1:0] fin_data;
  logic [        3:0] fin_bytes;
  cyc_t               carry_stamp;
  cyc_t               fin_stamp_early;
  cyc_t               fin_stamp_late;
  logic [        3:0] fin_split;
  logic [        3:0] fin_new_split;

  logic               first_take;
  logic               use_offset6;
  logic               take;
  logic               gate;
  logic               pass;
  logic [        3:0] lane_lo;
  logic [        3:0] lane_hi;
  logic [  LEN_W-1:0] want;
  logic [        3:0] avail;
  logic [        3:0] carry_n;
  logic [        4:0] total;
  logic [LINE_DW-1:0] joined;
  logic [LINE_DW-1:0] shifted;
  logic               complete;
  logic               cut_short;
  logic               beat_a;
  logic               fin_new;
  logic [LINE_DW-1:0] fin_new_data;
  logic [        3:0] fin_new_bytes;
  logic               fin_new_out;
  logic               fin_held_out;
  logic               cancel;

  // Place the beat's payload bytes
  // The realigner runs a stage ahead of the decision. It starts a frame tentatively on its decision
  // beat and drops that frame's output in the next cycle if the frame is not admitted, so steady
  // beats reach the FIFO three cycles after the line and only the first beat waits four.
  always_comb begin
    first_take = v2_valid && v2_decide && v2_reached;
    use_offset6 = v2_decide ? v2_offset6 : offset6;
    take = first_take || (v2_valid && !v2_decide && pay_active);
    gate = v2_valid && !v2_decide && decision;
    pass = !gate || admit;
    cancel = decision && !admit;
    lane_lo = first_take ? (use_offset6 ? 4'd6 : 4'd2) : 4'd0;
    lane_hi = v2_last ? v2_nkeep : 4'd8;
    want = first_take ? v2_pay_len : rem;
    carry_n = first_take ? 4'd0 : (use_offset6 ? 4'd2 : 4'd6);
    avail = (LEN_W'(lane_hi - lane_lo) < want) ? (lane_hi - lane_lo) : 4'(want);
    total = 5'(carry_n) + 5'(avail);
    joined = use_offset6 ? {v2_data[47:0], carry[15:0]} : {v2_data[15:0], carry[47:0]};
    shifted = use_offset6 ? (v2_data >> 48) : (v2_data >> 16);
    complete = take && (LEN_W'(avail) == want);
    cut_short = take && !complete && v2_last;

    beat_a = 1'b0;
    fin_new = 1'b0;
    fin_new_data = joined;
    fin_new_bytes = 4'(total);
    fin_new_split = carry_n;
    if (complete || cut_short) begin
      fin_new = 1'b1;
      if (first_take) begin
        fin_new_data = shifted;
      end else if (total > 5'd8) begin
        beat_a = pass;
        fin_new_data = shifted;
        fin_new_bytes = 4'(total - 5'd8);
        fin_new_split = '0;
      end
    end else if (take && !first_take) begin
      beat_a = pass;
    end

    // Send a final beat once the frame has ended, its frame is admitted and no full beat needs the cycle
    fin_new_out = fin_new && !first_take && v2_last && pass && !beat_a;
    fin_held_out = fin_valid && !beat_a && (!fin_wait || admit)
        && (fin_ready || (v2_valid && v2_last));
  end

  assign cut_first = first_take && cut_short;
  assign cut_later = cut_short && !first_take && pass;

  // Track the frame and the held final beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_active <= 1'b0;
      fin_valid  <= 1'b0;
      fin_ready  <= 1'b0;
      fin_wait   <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= beat_a || fin_new_out || fin_held_out;

      if (first_take) pay_active <= !(complete || cut_short);
      else if (cancel || complete || cut_short) pay_active <= 1'b0;

      if (fin_new && !fin_new_out && (first_take || pass)) begin
        fin_valid <= 1'b1;
        fin_wait  <= first_take;
        fin_ready <= v2_last;
      end else if (fin_held_out || (fin_wait && cancel)) begin
        fin_valid <= 1'b0;
        fin_wait  <= 1'b0;
        fin_ready <= 1'b0;
      end else begin
        if (admit) fin_wait <= 1'b0;
        if (fin_valid && v2_valid && v2_last) fin_ready <= 1'b1;
      end
    end
  end

  // Carry bytes and drive the FIFO beat
  always_ff @(posedge clk) begin
    if (first_take) offset6 <= v2_offset6;
    if (take) begin
      carry       <= shifted[47:0];
      rem         <= want - LEN_W'(avail);
      carry_stamp <= v2_stamp;
    end
    if (fin_new && !fin_new_out) begin
      fin_data        <= fin_new_data;
      fin_bytes       <= fin_new_bytes;
      fin_stamp_early <= carry_stamp;
      fin_stamp_late  <= v2_stamp;
      fin_split       <= fin_new_split;
      fin_error       <= cut_short || (v2_last && v2_user);
    end else if (fin_valid && v2_valid && v2_last) begin
      fin_error <= fin_error || v2_user;
    end
    if (beat_a) begin
      beat_data        <= joined;
      beat_bytes       <= 4'd8;
      beat_last        <= 1'b0;
      beat_error       <= 1'b0;
      beat_stamp_early <= carry_stamp;
      beat_stamp_late  <= v2_stamp;
      beat_split       <= carry_n;
    end else if (fin_new_out) begin
      beat_data        <= fin_new_data;
      beat_bytes       <= fin_new_bytes;
      beat_last        <= 1'b1;
      beat_error       <= cut_short || v2_user;
      beat_stamp_early <= carry_stamp;
      beat_stamp_late  <= v2_stamp;
      beat_split       <= fin_new_split;
    end else if (fin_held_out) begin
      beat_data        <= fin_data;
      beat_bytes       <= fin_bytes;
      beat_last        <= 1'b1;
      beat_error       <= fin_error || (!fin_ready && v2_user);
      beat_stamp_early <= fin_stamp_early;
      beat_stamp_late  <= fin_stamp_late;
      beat_split       <= fin_split;
    end
  end

  // Show the bytes held for a later FIFO beat
  always_comb begin
    held_valid = fin_valid || pay_active;
    held_last  = fin_valid;
    if (fin_valid) begin
      held_data        = fin_data;
      held_bytes       = fin_bytes;
      held_stamp_early = fin_stamp_early;
      held_stamp_late  = fin_stamp_late;
      held_split       = fin_split;
    end else begin
      held_data        = LINE_DW'(carry);
      held_bytes       = offset6 ? 4'd2 : 4'd6;
      held_stamp_early = carry_stamp;
      held_stamp_late  = carry_stamp;
      held_split       = held_bytes;
    end
  end

endmodule
