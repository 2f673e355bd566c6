// Ingress filter

module pfh_ingress_filter
  import pfh_pkg::*;
#(
    // Kept for the common instance signature
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES  = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned LINE_INDEX = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                   [LINE_DW-1:0] s_tdata,
    input  logic                   [LINE_KW-1:0] s_tkeep,
    input  logic                                 s_tlast,
    input  logic                                 s_tuser,
    input  logic                                 s_tvalid,
    output logic                                 s_tready,
    input  logic                   [ TIME_W-1:0] ptp_tod,
           pfh_match_if.filter                   match,
           pfh_match_req_if.filter               match_req,
           pfh_ingress_if.filter                 out,
           pfh_cnt_evt_if.src                    cnt
);

  localparam int unsigned WORDS = LINE_DW / 16;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned WIDX_W = BEAT_W + 2;
  localparam int unsigned FBYTE_W = 8;
  localparam int unsigned WORD_CNT_W = LEN_W - 2;
  localparam int unsigned SUM_W = 21;
  localparam logic [15:0] TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] TYPE_CTAG = 16'h8100;
  localparam logic [15:0] TYPE_STAG = 16'h88A8;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  typedef enum logic [1:0] {
    CLASS_PASS      = 2'd0,
    CLASS_DROPPED   = 2'd1,
    CLASS_MALFORMED = 2'd2
  } class_e;

  // Header fields of one frame
  typedef struct packed {
    logic               e_known;
    logic [WIDX_W-1:0]  e_half;
    logic               ihl_known;
    logic [3:0]         ihl;
    logic [WIDX_W-1:0]  u_half;
    logic [FBYTE_W-1:0] d_bytes;
    logic [15:0]        ethertype;
    logic [3:0]         version;
    logic [15:0]        total_len;
    logic [15:0]        frag;
    logic [7:0]         protocol;
    logic [31:0]        group;
    logic [15:0]        udp_len;
  } hdr_t;

  // Fields the checks use
  typedef struct packed {
    logic              e_known;
    logic [WIDX_W-1:0] e_half;
    logic [3:0]        ihl;
    logic              offset6;
    logic [15:0]       ethertype;
    logic [3:0]        version;
    logic [15:0]       total_len;
    logic [15:0]       frag;
    logic [7:0]        protocol;
    logic [15:0]       udp_len;
  } check_t;

  // Frame checks before the checksum, table and room
  typedef struct packed {
    class_e              early;
    class_e              late;
    logic                too_big;
    logic [LEN_W-1:0]    pay_len;
    logic [WORD_CNT_W:0] need_words;
    time_t               tod;
  } dec_t;

  // Line handshake
  // Take a beat in every cycle, the top holds the port off in reset
  assign s_tready = 1'b1;

  // Track frames across reset
  // A line that shows no valid beat during reset has no frame in progress. This flop is not cleared
  // by reset otherwise, so a frame cut by reset is recognized and dropped after it.
  logic mid_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if (!s_tvalid) mid_frame <= 1'b0;
    end else if (s_tvalid) begin
      mid_frame <= !s_tlast;
    end
  end

  // Register the line beat
  logic                in_valid;
  logic                in_first;
  logic                in_last;
  logic                in_user;
  logic  [LINE_DW-1:0] in_data;
  logic  [        3:0] in_nkeep;
  time_t               in_tod;
  logic  [        3:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < LINE_KW; i++) begin
      keep_count = keep_count + 4'(s_tkeep[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= s_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_tvalid) begin
      in_data  <= s_tdata;
      in_first <= !mid_frame;
      in_last  <= s_tlast;
      in_user  <= s_tuser;
      in_nkeep <= keep_count;
      if (!mid_frame) in_tod <= ptp_tod;
    end
  end

  // Parse stage state
  logic                frame_open;
  logic                decided;
  logic  [ BEAT_W-1:0] beat_q;
  hdr_t                hdr_q;
  time_t               frame_tod;

  logic                beat_ok;
  logic                orphan_last;
  logic  [ BEAT_W-1:0] beat_idx;
  logic  [       15:0] word        [WORDS];
  logic  [ WIDX_W-1:0] widx        [WORDS];
  hdr_t                hdr;
  logic                e_now;
  logic  [ WIDX_W-1:0] e_cur;
  logic  [ WIDX_W-1:0] rel         [WORDS];
  logic                in_ip       [WORDS];
  logic  [       17:0] sum4;
  logic  [        4:0] ihl_words;
  logic  [FBYTE_W-1:0] bytes_end;
  logic                reached;
  logic                decide;
  logic                port_seen;
  logic  [       15:0] port_word;
  time_t               tod_cur;

  assign beat_ok = in_valid && (in_first || frame_open);
  assign orphan_last = in_valid && !in_first && !frame_open && in_last;
  assign beat_idx = in_first ? '0 : beat_q;
  assign tod_cur = in_first ? in_tod : frame_tod;

  // Split the beat into network-order words
  always_comb begin
    for (int l = 0; l < WORDS; l++) begin
      word[l] = {in_data[16*l+:8], in_data[16*l+8+:8]};
      widx[l] = {beat_idx, 2'(l)};
    end
  end

  // Find the tags and the IPv4 header
  always_comb begin
    hdr   = in_first ? '0 : hdr_q;
    e_now = 1'b0;
    e_cur = hdr.e_half;
    if (!hdr.e_known) begin
      if (beat_idx == BEAT_W'(1)) begin
        if ((word[2] != TYPE_CTAG) && (word[2] != TYPE_STAG)) begin
          e_now = 1'b1;
          e_cur = WIDX_W'(7);
          hdr.ethertype = word[2];
        end
      end else if (beat_idx == BEAT_W'(2)) begin
        e_now = 1'b1;
        if ((word[0] == TYPE_CTAG) || (word[0] == TYPE_STAG)) begin
          e_cur = WIDX_W'(11);
          hdr.ethertype = word[2];
        end else begin
          e_cur = WIDX_W'(9);
          hdr.ethertype = word[0];
        end
      end
    end
    if (e_now) begin
      hdr.e_known = 1'b1;
      hdr.e_half  = e_cur;
    end

    // Capture IPv4 words
    for (int l = 0; l < WORDS; l++) begin
      in_ip[l] = (hdr.e_known || e_now) && (widx[l] >= e_cur);
      rel[l]   = widx[l] - e_cur;
      if (in_ip[l]) begin
        case (rel[l])
          WIDX_W'(0): begin
            hdr.version = word[l][15:12];
            hdr.ihl = word[l][11:8];
          end
          WIDX_W'(1): hdr.total_len = word[l];
          WIDX_W'(3): hdr.frag = word[l];
          WIDX_W'(4): hdr.protocol = word[l][7:0];
          WIDX_W'(8): hdr.group[31:16] = word[l];
          WIDX_W'(9): hdr.group[15:0] = word[l];
          default: ;
        endcase
      end
    end

    // Place the UDP header once IHL is known
    ihl_words = {hdr.ihl, 1'b0};
    if (!hdr.ihl_known && (hdr.e_known || e_now) && (widx[WORDS-1] >= e_cur)) begin
      hdr.ihl_known = 1'b1;
      hdr.u_half = hdr.e_half + WIDX_W'(ihl_words);
      hdr.d_bytes = FBYTE_W'({hdr.e_half, 1'b0}) + FBYTE_W'(8)
          + ((hdr.ihl < 4'd5) ? FBYTE_W'(20) : FBYTE_W'({hdr.ihl, 2'b00}));
    end

    // Capture UDP words, sent to the table as soon as the port is in
    port_seen = 1'b0;
    port_word = '0;
    if (hdr_q.ihl_known && !in_first) begin
      for (int l = 0; l < WORDS; l++) begin
        if (widx[l] == hdr_q.u_half + WIDX_W'(1)) begin
          port_seen = 1'b1;
          port_word = word[l];
        end
        if (widx[l] == hdr_q.u_half + WIDX_W'(2)) hdr.udp_len = word[l];
      end
    end
  end

  // Sum the header words of the beat
  always_comb begin
    sum4 = '0;
    for (int l = 0; l < WORDS; l++) begin
      if (in_ip[l] && (!hdr_q.ihl_known || in_first || (rel[l] < WIDX_W'(ihl_words)))) begin
        sum4 = sum4 + 18'(word[l]);
      end
    end
  end

  // Find the decision beat
  assign bytes_end = FBYTE_W'({beat_idx, 3'b000}) + (in_last ? FBYTE_W'(in_nkeep) : FBYTE_W'(8));
  assign reached = hdr_q.ihl_known && !in_first && (bytes_end >= hdr_q.d_bytes);
  assign decide = beat_ok && !(decided && !in_first) && (in_last || reached);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      decided    <= 1'b0;
      beat_q     <= '0;
    end else if (beat_ok) begin
      frame_open <= !in_last;
      decided    <= (decided && !in_first) || decide;
      beat_q     <= (beat_idx == '1) ? beat_idx : beat_idx + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_ok) begin
      hdr_q <= hdr;
      if (in_first) frame_tod <= in_tod;
    end
  end

  // Look up the port
  always_comb begin
    match_req.valid = beat_ok && port_seen;
    match_req.group = hdr.group;
    match_req.port  = port_word;
  end

  // Second stage registers
  logic                 v2_valid;
  logic                 v2_first;
  logic                 v2_last;
  logic                 v2_user;
  logic                 v2_decide;
  logic                 v2_orphan_last;
  logic                 v2_reached;
  logic   [LINE_DW-1:0] v2_data;
  logic   [        3:0] v2_nkeep;
  logic   [FBYTE_W-1:0] v2_bytes_end;
  logic   [       17:0] v2_sum4;
  check_t               v2_hdr;
  time_t                v2_tod;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v2_valid       <= 1'b0;
      v2_decide      <= 1'b0;
      v2_orphan_last <= 1'b0;
    end else begin
      v2_valid       <= beat_ok;
      v2_decide      <= decide;
      v2_orphan_last <= orphan_last;
    end
  end

  always_ff @(posedge clk) begin
    v2_first     <= in_first;
    v2_last      <= in_last;
    v2_user      <= in_user;
    v2_data      <= in_data;
    v2_nkeep     <= in_nkeep;
    v2_sum4      <= sum4;
    v2_reached   <= reached;
    v2_bytes_end <= bytes_end;
    if (decide) begin
      v2_hdr.e_known <= hdr.e_known;
      v2_hdr.e_half <= hdr.e_half;
      v2_hdr.ihl <= hdr.ihl;
      v2_hdr.offset6 <= hdr.u_half[1];
      v2_hdr.ethertype <= hdr.ethertype;
      v2_hdr.version <= hdr.version;
      v2_hdr.total_len <= hdr.total_len;
      v2_hdr.frag <= hdr.frag;
      v2_hdr.protocol <= hdr.protocol;
      v2_hdr.udp_len <= hdr.udp_len;
      v2_tod <= tod_cur;
    end
  end

  // Accumulate the header sum
  logic [SUM_W-1:0] acc_q;

  always_ff @(posedge clk) begin
    if (v2_valid) acc_q <= (v2_first ? '0 : acc_q) + SUM_W'(v2_sum4);
  end

  // Classify the checks around the checksum
  dec_t               dec;
  logic [FBYTE_W-1:0] e_bytes;
  logic [       15:0] ihl_bytes;
  logic [       15:0] udp_room;
  logic [       15:0] pay_wide;

  always_comb begin
    e_bytes = FBYTE_W'({v2_hdr.e_half, 1'b0});
    ihl_bytes = 16'({v2_hdr.ihl, 2'b00});
    udp_room = v2_hdr.total_len - ihl_bytes;
    pay_wide = v2_hdr.udp_len - 16'd8;

    dec = '0;
    dec.tod = v2_tod;
    dec.pay_len = pay_wide[LEN_W-1:0];
    dec.too_big = (pay_wide[15:LEN_W] != '0);
    dec.need_words = (WORD_CNT_W + 1)'((13'(pay_wide[LEN_W-1:0]) + 13'd7) >> 3);

    if (!v2_reached && !(v2_hdr.e_known && (v2_bytes_end >= e_bytes + FBYTE_W'(20)))) begin
      dec.early = CLASS_MALFORMED;
    end else if ((v2_hdr.ethertype != TYPE_IPV4) || (v2_hdr.version != 4'd4)) begin
      dec.early = CLASS_DROPPED;
    end else if ((v2_hdr.ihl < 4'd5)
        || (!v2_reached && (v2_bytes_end < e_bytes + FBYTE_W'({v2_hdr.ihl, 2'b00})))) begin
      dec.early = CLASS_MALFORMED;
    end

    if (v2_hdr.total_len < ihl_bytes + 16'd8) begin
      dec.late = CLASS_MALFORMED;
    end else if (v2_hdr.frag[13] || (v2_hdr.frag[12:0] != '0)) begin
      dec.late = CLASS_DROPPED;
    end else if (v2_hdr.protocol != PROTO_UDP) begin
      dec.late = CLASS_DROPPED;
    end else if (!v2_reached) begin
      dec.late = CLASS_MALFORMED;
    end else if ((v2_hdr.udp_len < 16'd8) || (v2_hdr.udp_len > udp_room)) begin
      dec.late = CLASS_MALFORMED;
    end
  end

  // Third stage registers
  logic v3_valid;
  logic v3_decide;
  logic v3_orphan_last;
  logic v3_cut;
  dec_t v3_dec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v3_valid       <= 1'b0;
      v3_decide      <= 1'b0;
      v3_orphan_last <= 1'b0;
    end else begin
      v3_valid       <= v2_valid;
      v3_decide      <= v2_decide;
      v3_orphan_last <= v2_orphan_last;
    end
  end

  always_ff @(posedge clk) begin
    if (v2_decide) v3_dec <= dec;
  end

  // Hold the table answer until the decision
  match_result_t hit_q;
  match_result_t hit_cur;

  always_ff @(posedge clk) begin
    if (match.resp_valid[LINE_INDEX]) hit_q <= match.resp[LINE_INDEX];
  end

  assign hit_cur = match.resp_valid[LINE_INDEX] ? match.resp[LINE_INDEX] : hit_q;

  // Decide admission
  logic   [16:0] fold;
  logic          sum_ok;
  logic          room_ok;
  class_e        verdict_class;
  logic          decision;
  logic          admit;

  always_comb begin
    fold = 17'(acc_q[15:0]) + 17'(acc_q[SUM_W-1:16]);
    sum_ok = (fold == 17'h0FFFF);
    room_ok = !v3_dec.too_big && out.desc_room && (out.free_bytes != '0)
        && ((LEN_W + 1)'({v3_dec.need_words, 3'b000}) <= out.free_bytes);
    if (v3_dec.early != CLASS_PASS) verdict_class = v3_dec.early;
    else if (!sum_ok) verdict_class = CLASS_MALFORMED;
    else if (v3_dec.late != CLASS_PASS) verdict_class = v3_dec.late;
    else if (!hit_cur.hit || !room_ok) verdict_class = CLASS_DROPPED;
    else verdict_class = CLASS_PASS;
    decision = v3_valid && v3_decide;
    admit = decision && (verdict_class == CLASS_PASS);
  end

  // Realign the payload to lane 0
  // The realigner runs a stage ahead of the decision. It starts a frame tentatively on its decision
  // beat and drops that frame's output in the next cycle if the frame is not admitted, so steady
  // beats reach the FIFO three cycles after the line and only the first beat waits four.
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

  always_comb begin
    first_take = v2_valid && v2_decide && v2_reached;
    use_offset6 = v2_decide ? v2_hdr.offset6 : offset6;
    take = first_take || (v2_valid && !v2_decide && pay_active);
    gate = v2_valid && !v2_decide && decision;
    pass = !gate || admit;
    cancel = decision && !admit;
    lane_lo = first_take ? (use_offset6 ? 4'd6 : 4'd2) : 4'd0;
    lane_hi = v2_last ? v2_nkeep : 4'd8;
    want = first_take ? dec.pay_len : rem;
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
    if (complete || cut_short) begin
      fin_new = 1'b1;
      if (first_take) begin
        fin_new_data = shifted;
      end else if (total > 5'd8) begin
        beat_a = pass;
        fin_new_data = shifted;
        fin_new_bytes = 4'(total - 5'd8);
      end
    end else if (take && !first_take) begin
      beat_a = pass;
    end

    // Send a final beat once the frame has ended, its frame is admitted and no full beat needs the cycle
    fin_new_out = fin_new && !first_take && v2_last && pass && !beat_a;
    fin_held_out = fin_valid && !beat_a && (!fin_wait || admit)
        && (fin_ready || (v2_valid && v2_last));
  end

  // Drive the FIFO
  logic                     start_q;
  pkt_start_t               start_data_q;
  logic                     beat_valid_q;
  logic       [LINE_DW-1:0] beat_data_q;
  logic       [        3:0] beat_bytes_q;
  logic                     beat_last_q;
  logic                     beat_error_q;
  cnt_evt_t                 cnt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_active   <= 1'b0;
      fin_valid    <= 1'b0;
      fin_ready    <= 1'b0;
      fin_wait     <= 1'b0;
      v3_cut       <= 1'b0;
      start_q      <= 1'b0;
      beat_valid_q <= 1'b0;
      cnt_q        <= '0;
    end else begin
      start_q <= admit;
      beat_valid_q <= beat_a || fin_new_out || fin_held_out;
      v3_cut <= first_take && cut_short;
      cnt_q <= '0;
      cnt_q[CNT_PACKETS] <= admit;
      cnt_q[CNT_DROPPED] <= decision && (verdict_class == CLASS_DROPPED);
      cnt_q[CNT_MALFORMED] <= (decision && (verdict_class == CLASS_MALFORMED))
          || (admit && v3_cut) || (cut_short && !first_take && pass) || v3_orphan_last;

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

  always_ff @(posedge clk) begin
    if (first_take) offset6 <= v2_hdr.offset6;
    if (admit) begin
      start_data_q.feed <= hit_cur.feed;
      start_data_q.side_b <= hit_cur.side_b;
      start_data_q.pay_len <= v3_dec.pay_len;
      start_data_q.ingress_time <= v3_dec.tod;
    end
    if (take) begin
      carry <= shifted[47:0];
      rem   <= want - LEN_W'(avail);
    end
    if (fin_new && !fin_new_out) begin
      fin_data  <= fin_new_data;
      fin_bytes <= fin_new_bytes;
      fin_error <= cut_short || (v2_last && v2_user);
    end else if (fin_valid && v2_valid && v2_last) begin
      fin_error <= fin_error || v2_user;
    end
    if (beat_a) begin
      beat_data_q  <= joined;
      beat_bytes_q <= 4'd8;
      beat_last_q  <= 1'b0;
      beat_error_q <= 1'b0;
    end else if (fin_new_out) begin
      beat_data_q  <= fin_new_data;
      beat_bytes_q <= fin_new_bytes;
      beat_last_q  <= 1'b1;
      beat_error_q <= cut_short || v2_user;
    end else if (fin_held_out) begin
      beat_data_q  <= fin_data;
      beat_bytes_q <= fin_bytes;
      beat_last_q  <= 1'b1;
      beat_error_q <= fin_error || (!fin_ready && v2_user);
    end
  end

  assign out.start_valid = start_q;
  assign out.start = start_data_q;
  assign out.beat_valid = beat_valid_q;
  assign out.beat_data = beat_data_q;
  assign out.beat_bytes = beat_bytes_q;
  assign out.beat_last = beat_last_q;
  assign out.beat_error = beat_error_q;
  assign cnt.events = cnt_q;

  // The line FIFO reserves room at admission, so its ready is only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = out.beat_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
