// Ingress header parser

module pfh_ingress_parse
  import pfh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [LINE_DW-1:0] s_tdata,
    input logic [LINE_KW-1:0] s_tkeep,
    input logic               s_tlast,
    input logic               s_tuser,
    input logic               s_tvalid,
    input logic [ TIME_W-1:0] ptp_tod,

    pfh_match_req_if.filter match_req,

    // Second stage
    output logic                         v2_valid,
    output logic                         v2_first,
    output logic                         v2_last,
    output logic                         v2_user,
    output logic                         v2_decide,
    output logic                         v2_orphan_last,
    output logic                         v2_reached,
    output logic           [LINE_DW-1:0] v2_data,
    output logic           [        3:0] v2_nkeep,
    output logic           [        7:0] v2_bytes_end,
    output logic           [       17:0] v2_sum4,
    output ingress_check_t               v2_hdr,
    output time_t                        v2_tod
);

  localparam int unsigned WORDS = LINE_DW / 16;
  localparam int unsigned BEAT_W = INGRESS_BEAT_W;
  localparam int unsigned WIDX_W = INGRESS_WIDX_W;
  localparam int unsigned FBYTE_W = 8;
  localparam logic [15:0] TYPE_CTAG = 16'h8100;
  localparam logic [15:0] TYPE_STAG = 16'h88A8;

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

  // Track the frame in progress
  // Reset clears it, so the rest of a frame cut by reset is parsed as a new frame.
  logic mid_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_frame <= 1'b0;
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

  // Register the second stage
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

endmodule
