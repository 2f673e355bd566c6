// Recovered-packet input

module pfh_rcv_ingress
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS = FEEDS_MAX
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                 [LINE_DW-1:0] s_tdata,
    input  logic                 [LINE_KW-1:0] s_tkeep,
    input  logic                               s_tlast,
    input  logic                               s_tuser,
    input  logic                               s_tvalid,
    output logic                               s_tready,
    input  logic                 [ TIME_W-1:0] ptp_tod,
           pfh_ingress_if.filter               out,
           pfh_cnt_evt_if.src                  cnt
);

  localparam int unsigned RCV_MAX_BYTES = 2048;
  localparam int unsigned SENT_W = $clog2(RCV_MAX_BYTES + 1);

  typedef enum logic [1:0] {
    RCV_PREFIX  = 2'd0,
    RCV_PAYLOAD = 2'd1,
    RCV_DISCARD = 2'd2
  } rcv_state_e;

  typedef struct packed {
    logic [LINE_DW-1:0] data;
    logic [LINE_KW-1:0] keep;
    logic               last;
    logic               user;
  } rcv_beat_t;

  // Port side
  logic      port_first;
  logic      admit_q;
  logic      port_open;
  logic      skid_ready;
  logic      port_fire;
  rcv_beat_t port_beat;
  time_t     prefix_tod;

  // Registered beat
  logic      beat_valid;
  logic      beat_take;
  rcv_beat_t beat;

  rcv_state_e              state;
  logic       [SENT_W-1:0] sent;
  logic                    start_q;
  pkt_start_t              start_data_q;
  logic                    empty_q;
  logic                    empty_error_q;
  cnt_evt_t                cnt_q;

  logic                    admit_ok;
  logic                    quiet;
  logic                    feed_ok;
  logic                    fire;
  logic                    prefix_fire;
  logic                    full;
  logic       [       3:0] keep_count;

  // Register the port beat. Ready comes from registers only, so no port path reaches s_tready.
  assign port_beat = '{data: s_tdata, keep: s_tkeep, last: s_tlast, user: s_tuser};
  assign port_open = !port_first || admit_q;
  assign s_tready = skid_ready && port_open;
  assign port_fire = s_tvalid && s_tready;

  pfh_skid #(
      .WIDTH($bits(rcv_beat_t))
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_tvalid && port_open),
      .in_ready (skid_ready),
      .in_data  (port_beat),
      .out_valid(beat_valid),
      .out_ready(beat_take),
      .out_data (beat)
  );

  // Take a packet only with room for the largest one, so it never waits for space midway
  assign admit_ok = (out.free_bytes >= (LEN_W + 1)'(RCV_MAX_BYTES)) && out.desc_room && !empty_q;

  // Admit the next prefix at the port only once the last packet has left no write in flight. The
  // room seen in one cycle then still holds when the prefix is taken from the register two cycles
  // later, so a beat taken at the port is always taken from the register in the next cycle. The
  // recovery decoder relies on this to stamp a header with its port cycle. Reset leaves every FIFO
  // empty, so the port admits in the first cycle after reset.
  assign quiet = !beat_valid && skid_ready && !start_q && !empty_q && !port_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_first <= 1'b1;
      admit_q    <= 1'b1;
    end else begin
      if (port_fire) port_first <= s_tlast;
      admit_q <= admit_ok && quiet;
    end
  end

  // Sample the ingress time as the port takes the prefix
  always_ff @(posedge clk) begin
    if (port_fire && port_first) prefix_tod <= ptp_tod;
  end

  assign feed_ok = (int'(beat.data[7:0]) < NUM_FEEDS);
  assign full = (sent == SENT_W'(RCV_MAX_BYTES));

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < LINE_KW; i++) begin
      keep_count = keep_count + 4'(beat.keep[i]);
    end
  end

  // Take the registered beat
  always_comb begin
    case (state)
      RCV_PREFIX:  beat_take = admit_ok;
      RCV_PAYLOAD: beat_take = out.beat_ready || (full && !beat.last);
      default:     beat_take = 1'b1;
    endcase
  end

  assign fire = beat_valid && beat_take;
  assign prefix_fire = fire && (state == RCV_PREFIX);

  // Follow the packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= RCV_PREFIX;
      sent          <= '0;
      start_q       <= 1'b0;
      empty_q       <= 1'b0;
      empty_error_q <= 1'b0;
      cnt_q         <= '0;
    end else begin
      start_q <= prefix_fire && feed_ok;
      cnt_q <= '0;
      cnt_q[CNT_PACKETS] <= prefix_fire && feed_ok;
      cnt_q[CNT_MALFORMED] <= prefix_fire && !feed_ok;
      if (empty_q && out.beat_ready) empty_q <= 1'b0;

      case (state)
        RCV_PREFIX: begin
          if (prefix_fire) begin
            sent <= '0;
            if (!feed_ok) begin
              state <= beat.last ? RCV_PREFIX : RCV_DISCARD;
            end else if (beat.last) begin
              // Send an empty packet as one zero-byte last beat
              empty_q <= 1'b1;
              empty_error_q <= beat.user;
            end else begin
              state <= RCV_PAYLOAD;
            end
          end
        end
        RCV_PAYLOAD: begin
          if (fire) begin
            if (!full) sent <= sent + SENT_W'(beat.last ? keep_count : 4'd8);
            if (beat.last) state <= RCV_PREFIX;
          end
        end
        default: begin
          if (fire && beat.last) state <= RCV_PREFIX;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prefix_fire) begin
      start_data_q.feed <= beat.data[FEED_W-1:0];
      start_data_q.side_b <= 1'b0;
      start_data_q.pay_len <= '0;
      start_data_q.ingress_time <= prefix_tod;
    end
  end

  // Forward payload beats
  // Bytes past the payload limit are dropped and the packet ends with the error flag.
  always_comb begin
    out.start_valid = start_q;
    out.start = start_data_q;
    out.beat_valid = 1'b0;
    out.beat_data = beat.data;
    out.beat_bytes = beat.last ? keep_count : 4'd8;
    out.beat_last = beat.last;
    out.beat_error = beat.last && beat.user;
    // The recovery decoder stamps the tail beat itself
    out.beat_stamp_early = '0;
    out.beat_stamp_late = '0;
    out.beat_split = '0;
    out.held_valid = 1'b0;
    out.held_data = '0;
    out.held_bytes = '0;
    out.held_last = 1'b0;
    out.held_stamp_early = '0;
    out.held_stamp_late = '0;
    out.held_split = '0;
    if (empty_q) begin
      out.beat_valid = 1'b1;
      out.beat_bytes = '0;
      out.beat_last  = 1'b1;
      out.beat_error = empty_error_q;
    end else if (state == RCV_PAYLOAD) begin
      out.beat_valid = beat_valid && (!full || beat.last);
      if (full) begin
        out.beat_bytes = '0;
        out.beat_error = 1'b1;
      end
    end
  end

  assign cnt.events = cnt_q;

endmodule
