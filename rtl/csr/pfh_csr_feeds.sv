// Per-feed registers

module pfh_csr_feeds
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    localparam int unsigned FEED_SEL_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write port
    input  logic                  wr_valid,
    input  logic [FEED_SEL_W-1:0] wr_feed,
    input  logic [           5:0] wr_offset,
    input  logic [          31:0] wr_data,
    output logic                  wr_known,
    output logic                  wr_locked,

    // Read port
    input  logic [FEED_SEL_W-1:0] rd_feed,
    input  logic [           5:0] rd_offset,
    output logic                  rd_known,
    output logic [          31:0] rd_word,
    output logic [          31:0] rd_upper,
    output logic                  rd_pair_low,
    output logic                  rd_pair_high,

    output feed_cfg_t           feed_cfg[NUM_FEEDS],
           pfh_status_if.reader status
);

  localparam logic [QUOTA_W-1:0] QUOTA_RESET = QUOTA_W'(STORE_BLOCKS / NUM_FEEDS - 1);
  localparam logic [QUOTA_W-1:0] DRAIN_THRESHOLD_RESET = QUOTA_W'(32);
  localparam logic [QUOTA_W-1:0] HIGH_WATER_RESET = QUOTA_W'(48);

  // Feed register word offsets
  typedef enum logic [5:0] {
    FREG_CTRL         = 6'h00,
    FREG_HDR_SESSION  = 6'h01,
    FREG_HDR_SEQ      = 6'h02,
    FREG_HDR_COUNT    = 6'h03,
    FREG_FRAMING      = 6'h04,
    FREG_MSG          = 6'h05,
    FREG_HOLD         = 6'h06,
    FREG_ABANDON      = 6'h07,
    FREG_QUOTA        = 6'h08,
    FREG_DRAIN        = 6'h09,
    FREG_HIGH_WATER   = 6'h0A,
    FREG_FIRST_SEQ_LO = 6'h0C,
    FREG_FIRST_SEQ_HI = 6'h0D,
    FREG_NEXT_SEQ_LO  = 6'h10,
    FREG_NEXT_SEQ_HI  = 6'h11,
    FREG_SESSION_LO   = 6'h12,
    FREG_SESSION_HI   = 6'h13,
    FREG_STATE        = 6'h14,
    FREG_HELD         = 6'h15
  } feed_reg_e;

  function automatic logic feed_reg_known(logic [5:0] offset);
    case (offset)
      FREG_CTRL, FREG_HDR_SESSION, FREG_HDR_SEQ, FREG_HDR_COUNT, FREG_FRAMING, FREG_MSG,
      FREG_HOLD, FREG_ABANDON, FREG_QUOTA, FREG_DRAIN, FREG_HIGH_WATER, FREG_FIRST_SEQ_LO,
      FREG_FIRST_SEQ_HI, FREG_NEXT_SEQ_LO, FREG_NEXT_SEQ_HI, FREG_SESSION_LO, FREG_SESSION_HI,
      FREG_STATE, FREG_HELD:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Check the offsets, status words refuse writes
  assign wr_known = feed_reg_known(wr_offset) && wr_offset < FREG_NEXT_SEQ_LO;
  assign rd_known = feed_reg_known(rd_offset);

  // Refuse descriptor writes while the feed is enabled, and an enable while it still flushes
  assign wr_locked = (feed_cfg[wr_feed].enable && wr_offset >= FREG_HDR_SESSION &&
                      wr_offset <= FREG_FIRST_SEQ_HI) ||
      (wr_offset == FREG_CTRL && wr_data[0] && status.feed_flushing[wr_feed]);

  // Pair the low and high words of 64-bit status
  assign rd_pair_low = rd_offset == FREG_NEXT_SEQ_LO || rd_offset == FREG_SESSION_LO;
  assign rd_pair_high = rd_offset == FREG_NEXT_SEQ_HI || rd_offset == FREG_SESSION_HI;

  // Update registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        feed_cfg[f] <= '0;
        feed_cfg[f].quota_blocks <= QUOTA_RESET;
        feed_cfg[f].drain_threshold <= DRAIN_THRESHOLD_RESET;
        feed_cfg[f].high_water <= HIGH_WATER_RESET;
      end
    end else if (wr_valid) begin
      case (wr_offset)
        FREG_CTRL: begin
          feed_cfg[wr_feed].enable     <= wr_data[0];
          feed_cfg[wr_feed].policy     <= policy_e'(wr_data[1]);
          feed_cfg[wr_feed].numbering  <= numbering_e'(wr_data[2]);
          feed_cfg[wr_feed].first_seen <= wr_data[3];
        end
        FREG_HDR_SESSION: begin
          feed_cfg[wr_feed].session.offset     <= wr_data[5:0];
          feed_cfg[wr_feed].session.wide       <= wr_data[8];
          feed_cfg[wr_feed].session.big_endian <= wr_data[9];
          feed_cfg[wr_feed].session.present    <= wr_data[10];
        end
        FREG_HDR_SEQ: begin
          feed_cfg[wr_feed].seq.offset     <= wr_data[5:0];
          feed_cfg[wr_feed].seq.wide       <= wr_data[8];
          feed_cfg[wr_feed].seq.big_endian <= wr_data[9];
        end
        FREG_HDR_COUNT: begin
          feed_cfg[wr_feed].count.offset     <= wr_data[5:0];
          feed_cfg[wr_feed].count.wide       <= wr_data[8];
          feed_cfg[wr_feed].count.big_endian <= wr_data[9];
        end
        FREG_FRAMING: begin
          feed_cfg[wr_feed].hdr_len        <= wr_data[7:0];
          feed_cfg[wr_feed].len_offset     <= wr_data[14:8];
          feed_cfg[wr_feed].len_width      <= wr_data[17:16];
          feed_cfg[wr_feed].len_big_endian <= wr_data[18];
          feed_cfg[wr_feed].len_adjust     <= wr_data[31:24];
        end
        FREG_MSG: begin
          feed_cfg[wr_feed].min_msg_len <= wr_data[7:0];
          feed_cfg[wr_feed].slot        <= wr_data[10:8];
        end
        FREG_HOLD: feed_cfg[wr_feed].hold_cycles <= wr_data[HOLD_W-1:0];
        FREG_ABANDON: feed_cfg[wr_feed].abandon_cycles <= wr_data[ABANDON_W-1:0];
        FREG_QUOTA: feed_cfg[wr_feed].quota_blocks <= wr_data[QUOTA_W-1:0];
        FREG_DRAIN: feed_cfg[wr_feed].drain_threshold <= wr_data[QUOTA_W-1:0];
        FREG_HIGH_WATER: feed_cfg[wr_feed].high_water <= wr_data[QUOTA_W-1:0];
        FREG_FIRST_SEQ_LO: feed_cfg[wr_feed].first_seq[31:0] <= wr_data;
        FREG_FIRST_SEQ_HI: feed_cfg[wr_feed].first_seq[63:32] <= wr_data;
        default: ;
      endcase
    end
  end

  // Select the read data
  always_comb begin
    rd_word  = '0;
    rd_upper = '0;
    case (rd_offset)
      FREG_CTRL: begin
        rd_word[0] = feed_cfg[rd_feed].enable;
        rd_word[1] = feed_cfg[rd_feed].policy;
        rd_word[2] = feed_cfg[rd_feed].numbering;
        rd_word[3] = feed_cfg[rd_feed].first_seen;
      end
      FREG_HDR_SESSION: begin
        rd_word[5:0] = feed_cfg[rd_feed].session.offset;
        rd_word[8]   = feed_cfg[rd_feed].session.wide;
        rd_word[9]   = feed_cfg[rd_feed].session.big_endian;
        rd_word[10]  = feed_cfg[rd_feed].session.present;
      end
      FREG_HDR_SEQ: begin
        rd_word[5:0] = feed_cfg[rd_feed].seq.offset;
        rd_word[8]   = feed_cfg[rd_feed].seq.wide;
        rd_word[9]   = feed_cfg[rd_feed].seq.big_endian;
      end
      FREG_HDR_COUNT: begin
        rd_word[5:0] = feed_cfg[rd_feed].count.offset;
        rd_word[8]   = feed_cfg[rd_feed].count.wide;
        rd_word[9]   = feed_cfg[rd_feed].count.big_endian;
      end
      FREG_FRAMING: begin
        rd_word[7:0]   = feed_cfg[rd_feed].hdr_len;
        rd_word[14:8]  = feed_cfg[rd_feed].len_offset;
        rd_word[17:16] = feed_cfg[rd_feed].len_width;
        rd_word[18]    = feed_cfg[rd_feed].len_big_endian;
        rd_word[31:24] = feed_cfg[rd_feed].len_adjust;
      end
      FREG_MSG: begin
        rd_word[7:0]  = feed_cfg[rd_feed].min_msg_len;
        rd_word[10:8] = feed_cfg[rd_feed].slot;
      end
      FREG_HOLD: rd_word[HOLD_W-1:0] = feed_cfg[rd_feed].hold_cycles;
      FREG_ABANDON: rd_word[ABANDON_W-1:0] = feed_cfg[rd_feed].abandon_cycles;
      FREG_QUOTA: rd_word[QUOTA_W-1:0] = feed_cfg[rd_feed].quota_blocks;
      FREG_DRAIN: rd_word[QUOTA_W-1:0] = feed_cfg[rd_feed].drain_threshold;
      FREG_HIGH_WATER: rd_word[QUOTA_W-1:0] = feed_cfg[rd_feed].high_water;
      FREG_FIRST_SEQ_LO: rd_word = feed_cfg[rd_feed].first_seq[31:0];
      FREG_FIRST_SEQ_HI: rd_word = feed_cfg[rd_feed].first_seq[63:32];
      FREG_NEXT_SEQ_LO, FREG_NEXT_SEQ_HI: begin
            rd_word  = status.next_seq[rd_feed][31:0];
            rd_upper = status.next_seq[rd_feed][63:32];
          end
      FREG_SESSION_LO, FREG_SESSION_HI: begin
            rd_word  = status.session[rd_feed][31:0];
            rd_upper = status.session[rd_feed][63:32];
          end
      FREG_STATE: begin
            rd_word[0]    = status.feed_direct[rd_feed];
            rd_word[1]    = status.feed_flushing[rd_feed];
            rd_word[12:8] = status.open_gaps[rd_feed];
          end
      FREG_HELD: rd_word[QUOTA_W-1:0] = status.held_blocks[rd_feed];
      default: ;
    endcase
  end

endmodule
