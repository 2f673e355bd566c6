// Ingress filter

module pfh_ingress_filter
  import pfh_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                   [LINE_DW-1:0] s_tdata,
    input  logic                   [LINE_KW-1:0] s_tkeep,
    input  logic                                 s_tlast,
    input  logic                                 s_tuser,
    input  logic                                 s_tvalid,
    output logic                                 s_tready,
    input  logic                   [ TIME_W-1:0] ptp_tod,
           pfh_cfg_if.unit                       cfg,
           pfh_match_req_if.filter               match_req,
           pfh_ingress_if.filter                 out,
           pfh_cnt_evt_if.src                    cnt
);

  localparam int unsigned FBYTE_W = 8;
  localparam int unsigned WORD_CNT_W = LEN_W - 2;
  localparam int unsigned SUM_W = 21;
  localparam logic [15:0] TYPE_IPV4 = 16'h0800;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  typedef enum logic [1:0] {
    CLASS_PASS      = 2'd0,
    CLASS_DROPPED   = 2'd1,
    CLASS_MALFORMED = 2'd2
  } class_e;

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

  // Parse the headers
  logic                         v2_valid;
  logic                         v2_first;
  logic                         v2_last;
  logic                         v2_user;
  logic                         v2_decide;
  logic                         v2_orphan_last;
  logic                         v2_reached;
  logic           [LINE_DW-1:0] v2_data;
  logic           [        3:0] v2_nkeep;
  logic           [FBYTE_W-1:0] v2_bytes_end;
  logic           [       17:0] v2_sum4;
  ingress_check_t               v2_hdr;
  time_t                        v2_tod;

  pfh_ingress_parse u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_tdata       (s_tdata),
      .s_tkeep       (s_tkeep),
      .s_tlast       (s_tlast),
      .s_tuser       (s_tuser),
      .s_tvalid      (s_tvalid),
      .ptp_tod       (ptp_tod),
      .match_req     (match_req),
      .v2_valid      (v2_valid),
      .v2_first      (v2_first),
      .v2_last       (v2_last),
      .v2_user       (v2_user),
      .v2_decide     (v2_decide),
      .v2_orphan_last(v2_orphan_last),
      .v2_reached    (v2_reached),
      .v2_data       (v2_data),
      .v2_nkeep      (v2_nkeep),
      .v2_bytes_end  (v2_bytes_end),
      .v2_sum4       (v2_sum4),
      .v2_hdr        (v2_hdr),
      .v2_tod        (v2_tod)
  );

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
    if (match_req.resp_valid) hit_q <= match_req.resp;
  end

  assign hit_cur = match_req.resp_valid ? match_req.resp : hit_q;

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
  logic cut_first;
  logic cut_later;

  // Stamp the beat in the second stage with the cycle it entered the port, two before the shared
  // cycle count
  cyc_t v2_stamp;

  assign v2_stamp = cfg.cycle - cyc_t'(2);

  pfh_ingress_realign u_realign (
      .clk             (clk),
      .rst_n           (rst_n),
      .v2_valid        (v2_valid),
      .v2_decide       (v2_decide),
      .v2_reached      (v2_reached),
      .v2_last         (v2_last),
      .v2_user         (v2_user),
      .v2_nkeep        (v2_nkeep),
      .v2_data         (v2_data),
      .v2_offset6      (v2_hdr.offset6),
      .v2_pay_len      (dec.pay_len),
      .v2_stamp        (v2_stamp),
      .decision        (decision),
      .admit           (admit),
      .cut_first       (cut_first),
      .cut_later       (cut_later),
      .beat_valid      (out.beat_valid),
      .beat_data       (out.beat_data),
      .beat_bytes      (out.beat_bytes),
      .beat_last       (out.beat_last),
      .beat_error      (out.beat_error),
      .beat_stamp_early(out.beat_stamp_early),
      .beat_stamp_late (out.beat_stamp_late),
      .beat_split      (out.beat_split),
      .held_valid      (out.held_valid),
      .held_data       (out.held_data),
      .held_bytes      (out.held_bytes),
      .held_last       (out.held_last),
      .held_stamp_early(out.held_stamp_early),
      .held_stamp_late (out.held_stamp_late),
      .held_split      (out.held_split)
  );

  // Register the packet start and the counts
  logic       start_q;
  pkt_start_t start_data_q;
  cnt_evt_t   cnt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v3_cut  <= 1'b0;
      start_q <= 1'b0;
      cnt_q   <= '0;
    end else begin
      start_q <= admit;
      v3_cut <= cut_first;
      cnt_q <= '0;
      cnt_q[CNT_PACKETS] <= admit;
      cnt_q[CNT_DROPPED] <= decision && (verdict_class == CLASS_DROPPED);
      cnt_q[CNT_MALFORMED] <= (decision && (verdict_class == CLASS_MALFORMED))
          || (admit && v3_cut) || cut_later || v3_orphan_last;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      start_data_q.feed <= hit_cur.feed;
      start_data_q.side_b <= hit_cur.side_b;
      start_data_q.pay_len <= v3_dec.pay_len;
      start_data_q.ingress_time <= v3_dec.tod;
    end
  end

  assign out.start_valid = start_q;
  assign out.start = start_data_q;
  assign cnt.events = cnt_q;

  // The line FIFO reserves room at admission, so its ready is only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = out.beat_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
