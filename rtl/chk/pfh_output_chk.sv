// Record stream order checker

module pfh_output_chk #(
    parameter int unsigned NUM_FEEDS = 4,
    parameter int unsigned AXIL_AW   = 18
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      511:0] m_rec_tdata,
    input logic               m_rec_tvalid,
    input logic               m_rec_tready,
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic               s_axil_awvalid,
    input logic               s_axil_awready,
    input logic [       31:0] s_axil_wdata,
    input logic               s_axil_wvalid,
    input logic               s_axil_wready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready
);

  localparam int unsigned FeedW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam int unsigned SeqW = 64;
  localparam int unsigned IndexW = 16;

  // Record header fields
  localparam int unsigned KindLsb = 0;
  localparam int unsigned FlagsLsb = 8;
  localparam int unsigned FeedLsb = 16;
  localparam int unsigned IndexLsb = 48;
  localparam int unsigned SeqLsb = 64;
  localparam int unsigned FlagOutOfOrder = 1;
  localparam logic [7:0] KindMessage = 8'd0;
  localparam logic [7:0] KindSession = 8'd3;

  // Feed control registers
  localparam int unsigned FeedBase = 'h2000;
  localparam int unsigned FeedStride = 256;
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlPerPacket = 2;

  logic [          7:0]             kind;
  logic [          7:0]             flags;
  logic [          3:0]             feed;
  logic [   IndexW-1:0]             index;
  logic [     SeqW-1:0]             sequence_now;
  logic                             accepted;
  logic                             live;
  logic                             session;
  logic                             feed_known;

  logic [NUM_FEEDS-1:0]             have;
  logic [NUM_FEEDS-1:0][  SeqW-1:0] last_sequence;
  logic [NUM_FEEDS-1:0][IndexW-1:0] last_index;

  logic [     SeqW-1:0]             delta;
  logic [    FeedW-1:0]             slot;
  logic                             increases;
  logic                             unused_fields;

  logic [  AXIL_AW-1:0]             write_address;
  logic [         31:0]             write_data;
  logic [NUM_FEEDS-1:0]             ctrl_write;
  logic [NUM_FEEDS-1:0]             enabled;
  logic [NUM_FEEDS-1:0]             per_packet;
  logic [NUM_FEEDS-1:0]             restart;

  // Decode the accepted record
  assign unused_fields = ^{m_rec_tdata[511:SeqLsb+SeqW], m_rec_tdata[IndexLsb-1:FeedLsb+4]};
  assign kind = m_rec_tdata[KindLsb+:8];
  assign flags = m_rec_tdata[FlagsLsb+:8];
  assign feed = m_rec_tdata[FeedLsb+:4];
  assign index = m_rec_tdata[IndexLsb+:IndexW];
  assign sequence_now = m_rec_tdata[SeqLsb+:SeqW];
  assign accepted = m_rec_tvalid && m_rec_tready;
  assign feed_known = 32'(feed) < NUM_FEEDS;
  assign slot = feed_known ? feed[FeedW-1:0] : '0;
  assign live = accepted && feed_known && kind == KindMessage && !flags[FlagOutOfOrder];
  assign session = accepted && feed_known && kind == KindSession;

  // Compare serially against the feed's last live record, which precedes the
  // new unit when bit 63 of their difference is set. A run can end 2^63 units
  // past a unit emitted before a gap record, and that unit precedes it too.
  // The index orders records of one unit only under per-packet numbering, so
  // under per-message numbering a repeated unit fails whatever its index.
  assign delta = last_sequence[slot] - sequence_now;
  assign increases = !have[slot] || delta[SeqW-1] ||
      (per_packet[slot] && delta == '0 && index > last_index[slot]);

  // Capture register writes from the slave ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address <= '0;
      write_data <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_address <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) write_data <= s_axil_wdata;
    end
  end

  // Find accepted writes of each feed's control register
  always_comb begin
    ctrl_write = '0;
    for (int unsigned f = 0; f < NUM_FEEDS; f++) begin
      ctrl_write[f] = s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00 &&
          32'(write_address) == FeedBase + FeedStride * f;
    end
  end

  // Restart a feed enabled again, because its units restart at FIRST_SEQ
  assign restart = ctrl_write & ~enabled & {NUM_FEEDS{write_data[CtrlEnable]}};

  // Follow each feed's enable and numbering mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= '0;
      per_packet <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FEEDS; f++) begin
        if (ctrl_write[f]) begin
          enabled[f] <= write_data[CtrlEnable];
          per_packet[f] <= write_data[CtrlPerPacket];
        end
      end
    end
  end

  // Track the last live unit of every feed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have <= '0;
      last_sequence <= '0;
      last_index <= '0;
    end else begin
      have <= have & ~restart;
      if (session) begin
        have[slot] <= 1'b0;
      end else if (live) begin
        have[slot] <= 1'b1;
        last_sequence[slot] <= sequence_now;
        last_index[slot] <= index;
      end
    end
  end

  // Live units of a feed strictly increase, each at most once
  live_units_increase :
  assert property (@(posedge clk) disable iff (!rst_n) !live || increases)
  else
    $error(
        "feed %0d live record unit %0d index %0d does not follow unit %0d index %0d",
        feed,
        sequence_now,
        index,
        last_sequence[slot],
        last_index[slot]
    );

  // Every record names a feed of the build
  record_feed_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted || feed_known)
  else $error("record names feed %0d outside the build", feed);

endmodule

bind pfh_top pfh_output_chk #(
    .NUM_FEEDS(NUM_FEEDS),
    .AXIL_AW  (AXIL_AW)
) u_output_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_rec_tdata   (m_rec_tdata),
    .m_rec_tvalid  (m_rec_tvalid),
    .m_rec_tready  (m_rec_tready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready)
);
