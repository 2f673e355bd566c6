// Control and status registers

module pfh_csr
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES    = 8,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned NUM_ENGINES  = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    parameter int unsigned AXIL_AW      = 18
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                [AXIL_AW-1:0] s_axil_awaddr,
    input  logic                              s_axil_awvalid,
    output logic                              s_axil_awready,
    input  logic                [       31:0] s_axil_wdata,
    input  logic                [        3:0] s_axil_wstrb,
    input  logic                              s_axil_wvalid,
    output logic                              s_axil_wready,
    output logic                [        1:0] s_axil_bresp,
    output logic                              s_axil_bvalid,
    input  logic                              s_axil_bready,
    input  logic                [AXIL_AW-1:0] s_axil_araddr,
    input  logic                              s_axil_arvalid,
    output logic                              s_axil_arready,
    output logic                [       31:0] s_axil_rdata,
    output logic                [        1:0] s_axil_rresp,
    output logic                              s_axil_rvalid,
    input  logic                              s_axil_rready,
           pfh_cfg_if.csr                     cfg,
           pfh_ucode_if.csr                   ucode,
           pfh_status_if.reader               status,
           pfh_cnt_if.counters                cnt
);

  localparam int unsigned MAP_AW = 18;
  localparam logic [31:0] ID_VALUE = 32'h5046_4801;
  localparam int unsigned STORE_KIB = STORE_BLOCKS * BLOCK_BYTES / 1024;
  localparam logic [STEP_LIMIT_W-1:0] STEP_LIMIT_RESET = STEP_LIMIT_W'(64);
  localparam int unsigned SRC_ADDR_RECOVERY = 8;
  localparam int unsigned UC_STAGED = 3;
  localparam int unsigned FEED_SEL_W = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  if (AXIL_AW != MAP_AW) begin : g_bad_aw
    $error("pfh_csr decodes an 18-bit register space");
  end

  // Address decode
  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_ID,
    AREA_BUILD,
    AREA_STEP_LIMIT,
    AREA_STORE_FREE,
    AREA_BANK_ACTIVE,
    AREA_BANK_BUSY,
    AREA_BANK_SWAP,
    AREA_SLOT_CFG,
    AREA_MATCH,
    AREA_FEED,
    AREA_SRC_CNT,
    AREA_FEED_CNT,
    AREA_JUMP,
    AREA_UCODE
  } area_e;

  // Match entry word offsets
  localparam logic [1:0] MREG_GROUP = 2'd0;
  localparam logic [1:0] MREG_PORT = 2'd1;
  localparam logic [1:0] MREG_CTRL = 2'd2;

  typedef struct packed {
    area_e                  area;
    logic [MATCH_IDX_W-1:0] entry;
    logic [1:0]             word;
    feed_t                  feed;
    logic [5:0]             feed_reg;
    src_t                   counter;
    cnt_kind_e              kind;
    logic                   high;
    slot_t                  slot;
    logic [7:0]             jump_type;
    upc_t                   pc;
  } decode_t;

  // Low address bits are ignored, since accesses must be aligned words
  function automatic decode_t decode(logic [MAP_AW-1:2] addr);
    decode_t        d;
    logic    [11:0] global_offset;
    global_offset = {addr[11:2], 2'b00};
    d             = '0;
    d.area        = AREA_NONE;
    d.entry       = addr[9:4];
    d.word        = addr[3:2];
    d.feed        = addr[FEED_W+7:8];
    d.feed_reg    = addr[7:2];
    d.counter     = SRC_W'(addr[9:6]);
    d.kind        = cnt_kind_e'(addr[5:3]);
    d.high        = addr[2];
    d.slot        = addr[SLOT_W+2:3];
    d.jump_type   = addr[9:2];
    d.pc          = addr[12:4];
    if (addr[17:12] == '0) begin
      case (global_offset)
        12'h000: d.area = AREA_ID;
        12'h004: d.area = AREA_BUILD;
        12'h00C: d.area = AREA_STEP_LIMIT;
        12'h010: d.area = AREA_STORE_FREE;
        12'h020: d.area = AREA_BANK_ACTIVE;
        12'h024: d.area = AREA_BANK_BUSY;
        12'h028: d.area = AREA_BANK_SWAP;
        default: begin
          if (addr[11:6] == 6'h04 && !addr[2]) d.area = AREA_SLOT_CFG;
        end
      endcase
    end else if (addr[17:10] == 8'h04) begin
      if (addr[3:2] != 2'd3) d.area = AREA_MATCH;
    end else if (addr[17:10] == 8'h08) begin
      if (32'(addr[9:8]) < NUM_FEEDS) d.area = AREA_FEED;
    end else if (addr[17:10] == 8'h10) begin
      if (32'(addr[9:6]) < NUM_LINES) begin
        d.area = AREA_SRC_CNT;
      end else if (addr[9:6] == 4'(SRC_ADDR_RECOVERY)) begin
        d.area    = AREA_SRC_CNT;
        d.counter = SRC_W'(NUM_LINES);
      end
    end else if (addr[17:10] == 8'h14) begin
      if (32'(addr[9:6]) < NUM_FEEDS) d.area = AREA_FEED_CNT;
    end else if (addr[17:13] == 5'b00100) begin
      d.area = AREA_JUMP;
      d.slot = addr[12:10];
    end else if (addr[17:16] == 2'b01) begin
      d.area = AREA_UCODE;
      d.slot = addr[15:13];
    end
    return d;
  endfunction

  // Front end requests
  logic                          fe_wr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte address bits 1:0 are ignored
  logic      [      AXIL_AW-1:0] fe_wr_addr;
  logic      [      AXIL_AW-1:0] fe_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             31:0] fe_wr_data;
  logic                          fe_wr_done;
  logic                          fe_wr_error;
  logic                          fe_rd_valid;
  logic                          fe_rd_done;
  logic                          fe_rd_error;
  logic      [             31:0] fe_rd_data;

  // Register state
  logic      [ STEP_LIMIT_W-1:0] step_limit;
  slot_cfg_t                     slot_cfg     [  PROTO_SLOTS];
  feed_cfg_t                     feed_cfg     [    NUM_FEEDS];
  logic      [             31:0] match_group  [MATCH_ENTRIES];
  logic      [             15:0] match_port   [MATCH_ENTRIES];
  feed_t                         match_feed   [MATCH_ENTRIES];
  logic      [MATCH_ENTRIES-1:0] match_side_b;
  logic      [MATCH_ENTRIES-1:0] match_valid;
  logic      [             31:0] uc_stage     [    UC_STAGED];

  // Bank state
  logic                          swap_valid;
  logic      [  PROTO_SLOTS-1:0] swap_mask;
  logic      [  PROTO_SLOTS-1:0] active_bank;
  logic      [  PROTO_SLOTS-1:0] shadow_busy;

  // Write path
  typedef enum logic [1:0] {
    W_IDLE,
    W_EXEC,
    W_UCODE
  } wr_state_e;

  wr_state_e                   wr_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write and read paths share one decode, and each uses part of it
  decode_t                     wr_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        wr_error;
  logic      [ FEED_SEL_W-1:0] wr_feed;
  logic                        wr_feed_known;
  logic                        wr_feed_locked;
  logic                        wr_bank_busy;
  logic                        wr_ucode_go;
  logic      [NUM_ENGINES-1:0] engines_done;
  logic      [NUM_ENGINES-1:0] engines_done_next;

  // Read path
  typedef enum logic [1:0] {
    R_IDLE,
    R_SELECT,
    R_COUNTER,
    R_REPLY
  } rd_state_e;

  rd_state_e                  rd_state;
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t                    rd_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [FEED_SEL_W-1:0] rd_feed;
  logic                       rd_error;
  logic      [          31:0] rd_word;
  logic      [          31:0] rd_upper;
  logic      [          31:0] rd_feed_word;
  logic      [          31:0] rd_feed_upper;
  logic                       rd_feed_known;
  logic                       rd_feed_pair_low;
  logic                       rd_feed_pair_high;
  logic                       rd_pair_low;
  logic                       rd_pair_high;
  logic      [          31:0] rd_data_q;
  logic                       rd_error_q;
  logic                       latch_valid;
  logic      [    MAP_AW-4:0] latch_tag;
  logic      [          31:0] latch_data;
  logic                       latch_hit;
  logic                       cnt_rd_valid;
  logic                       cnt_value_valid;
  logic      [     CNT_W-1:0] cnt_value;

  // AXI4-Lite front end
  pfh_csr_axil #(
      .AXIL_AW(AXIL_AW)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_valid      (fe_wr_valid),
      .wr_addr       (fe_wr_addr),
      .wr_data       (fe_wr_data),
      .wr_done       (fe_wr_done),
      .wr_error      (fe_wr_error),
      .rd_valid      (fe_rd_valid),
      .rd_addr       (fe_rd_addr),
      .rd_done       (fe_rd_done),
      .rd_error      (fe_rd_error),
      .rd_data       (fe_rd_data)
  );

  // Bank selection
  pfh_csr_banks #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .swap_valid (swap_valid),
      .swap_mask  (swap_mask),
      .active_bank(active_bank),
      .shadow_busy(shadow_busy),
      .pkt_busy   (ucode.pkt_busy),
      .pkt_slot   (ucode.pkt_slot),
      .pkt_bank   (ucode.pkt_bank),
      .issue_valid(ucode.issue_valid),
      .issue_slot (ucode.issue_slot),
      .issue_bank (ucode.issue_bank),
      .done_valid (ucode.done_valid),
      .done_slot  (ucode.done_slot),
      .done_bank  (ucode.done_bank)
  );

  assign ucode.active_bank = active_bank;

  // Event counters
  pfh_counters #(
      .NUM_LINES(NUM_LINES),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt           (cnt),
      .rd_valid      (cnt_rd_valid),
      .rd_feed       (rd_dec.area == AREA_FEED_CNT),
      .rd_index      (rd_dec.counter),
      .rd_kind       (rd_dec.kind),
      .rd_value_valid(cnt_value_valid),
      .rd_value      (cnt_value)
  );

  // Feed registers
  pfh_csr_feeds #(
      .NUM_FEEDS   (NUM_FEEDS),
      .STORE_BLOCKS(STORE_BLOCKS)
  ) u_feeds (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_state == W_EXEC && !wr_error && wr_dec.area == AREA_FEED),
      .wr_feed     (wr_feed),
      .wr_offset   (wr_dec.feed_reg),
      .wr_data     (fe_wr_data),
      .wr_known    (wr_feed_known),
      .wr_locked   (wr_feed_locked),
      .rd_feed     (rd_feed),
      .rd_offset   (rd_dec.feed_reg),
      .rd_known    (rd_feed_known),
      .rd_word     (rd_feed_word),
      .rd_upper    (rd_feed_upper),
      .rd_pair_low (rd_feed_pair_low),
      .rd_pair_high(rd_feed_pair_high),
      .feed_cfg    (feed_cfg),
      .status      (status)
  );

  // Count cycles for every deadline and stamp
  cyc_t cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + cyc_t'(1);
  end

  // Configuration outputs
  always_comb begin
    cfg.cycle = cycle;
    cfg.step_limit = step_limit;
    for (int s = 0; s < PROTO_SLOTS; s++) cfg.slot[s] = slot_cfg[s];
    for (int f = 0; f < NUM_FEEDS; f++) begin
      cfg.feed[f] = feed_cfg[f];
      // Sequence and count fields are always present
      cfg.feed[f].seq.present = 1'b1;
      cfg.feed[f].count.present = 1'b1;
    end
  end

  // Check a write against feed enable and bank use
  assign wr_feed = FEED_SEL_W'(wr_dec.feed);
  assign wr_bank_busy = (wr_dec.area == AREA_JUMP || wr_dec.area == AREA_UCODE) &&
      shadow_busy[wr_dec.slot];

  always_comb begin
    wr_error = 1'b0;
    case (wr_dec.area)
      AREA_NONE, AREA_ID, AREA_BUILD, AREA_STORE_FREE, AREA_BANK_ACTIVE, AREA_BANK_BUSY,
      AREA_SRC_CNT, AREA_FEED_CNT:
      wr_error = 1'b1;
      AREA_BANK_SWAP: wr_error = (fe_wr_data[PROTO_SLOTS-1:0] & shadow_busy) != '0;
      // Refuse a valid entry that names a feed the build lacks
      AREA_MATCH: begin
        wr_error = wr_dec.word == MREG_CTRL && fe_wr_data[31] &&
            32'(fe_wr_data[FEED_W-1:0]) >= NUM_FEEDS;
      end
      AREA_FEED: wr_error = !wr_feed_known || wr_feed_locked;
      AREA_JUMP, AREA_UCODE: wr_error = wr_bank_busy;
      default: wr_error = 1'b0;
    endcase
  end

  assign wr_ucode_go = wr_state == W_EXEC && !wr_error &&
      (wr_dec.area == AREA_JUMP || (wr_dec.area == AREA_UCODE && wr_dec.word == 2'(UC_STAGED)));
  assign engines_done_next = engines_done | ucode.wr_done;

  assign fe_wr_done = (wr_state == W_EXEC && !wr_ucode_go) ||
      (wr_state == W_UCODE && &engines_done_next);
  assign fe_wr_error = wr_state == W_EXEC && wr_error;

  assign swap_valid = wr_state == W_EXEC && wr_dec.area == AREA_BANK_SWAP && !wr_error;
  assign swap_mask = fe_wr_data[PROTO_SLOTS-1:0];

  // Sequence the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state     <= W_IDLE;
      wr_dec       <= '0;
      engines_done <= '0;
    end else begin
      case (wr_state)
        W_IDLE: begin
          if (fe_wr_valid) begin
            wr_dec   <= decode(fe_wr_addr[MAP_AW-1:2]);
            wr_state <= W_EXEC;
          end
        end
        W_EXEC: begin
          engines_done <= '0;
          wr_state <= wr_ucode_go ? W_UCODE : W_IDLE;
        end
        W_UCODE: begin
          engines_done <= engines_done_next;
          if (&engines_done_next) wr_state <= W_IDLE;
        end
        default: wr_state <= W_IDLE;
      endcase
    end
  end

  // Update registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_limit <= STEP_LIMIT_RESET;
      for (int s = 0; s < PROTO_SLOTS; s++) slot_cfg[s] <= '0;
      match_side_b <= '0;
      match_valid  <= '0;
      for (int i = 0; i < MATCH_ENTRIES; i++) begin
        match_group[i] <= '0;
        match_port[i]  <= '0;
        match_feed[i]  <= '0;
      end
      for (int w = 0; w < UC_STAGED; w++) uc_stage[w] <= '0;
    end else if (wr_state == W_EXEC && !wr_error) begin
      case (wr_dec.area)
        AREA_STEP_LIMIT: step_limit <= fe_wr_data[STEP_LIMIT_W-1:0];
        AREA_SLOT_CFG:   slot_cfg[wr_dec.slot].type_offset <= fe_wr_data[6:0];
        AREA_MATCH: begin
          case (wr_dec.word)
            MREG_GROUP: match_group[wr_dec.entry] <= fe_wr_data;
            MREG_PORT:  match_port[wr_dec.entry] <= fe_wr_data[15:0];
            default: begin
              match_feed[wr_dec.entry]   <= fe_wr_data[FEED_W-1:0];
              match_side_b[wr_dec.entry] <= fe_wr_data[8];
              match_valid[wr_dec.entry]  <= fe_wr_data[31];
            end
          endcase
        end
        AREA_UCODE: begin
          if (wr_dec.word != 2'(UC_STAGED)) uc_stage[wr_dec.word] <= fe_wr_data;
        end
        default:         ;
      endcase
    end
  end

  // Commit a match entry for one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.mt_wr_valid <= 1'b0;
      cfg.mt_wr_index <= '0;
      cfg.mt_wr_entry <= '0;
    end else begin
      cfg.mt_wr_valid <= 1'b0;
      if (wr_state == W_EXEC && !wr_error && wr_dec.area == AREA_MATCH &&
          wr_dec.word == MREG_CTRL) begin
        cfg.mt_wr_valid <= 1'b1;
        cfg.mt_wr_index <= wr_dec.entry;
        cfg.mt_wr_entry <= '{
            valid: fe_wr_data[31],
            group: match_group[wr_dec.entry],
            port: match_port[wr_dec.entry],
            feed: fe_wr_data[FEED_W-1:0],
            side_b: fe_wr_data[8]
        };
      end
    end
  end

  // Hold a microcode or jump table write until every engine has taken it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucode.uc_valid <= 1'b0;
      ucode.uc_addr  <= '0;
      ucode.uc_data  <= '0;
      ucode.jt_valid <= 1'b0;
      ucode.jt_addr  <= '0;
      ucode.jt_data  <= '0;
    end else if (wr_ucode_go) begin
      if (wr_dec.area == AREA_UCODE) begin
        ucode.uc_valid <= 1'b1;
        ucode.uc_addr  <= {!active_bank[wr_dec.slot], wr_dec.slot, wr_dec.pc};
        ucode.uc_data  <= {fe_wr_data, uc_stage[2], uc_stage[1], uc_stage[0]};
      end else begin
        ucode.jt_valid <= 1'b1;
        ucode.jt_addr  <= {!active_bank[wr_dec.slot], wr_dec.slot, wr_dec.jump_type};
        ucode.jt_data  <= fe_wr_data[JT_W-1:0];
      end
    end else if (wr_state == W_UCODE && &engines_done_next) begin
      ucode.uc_valid <= 1'b0;
      ucode.jt_valid <= 1'b0;
    end
  end

  // Select the read data
  assign rd_feed = FEED_SEL_W'(rd_dec.feed);

  always_comb begin
    rd_word  = '0;
    rd_upper = '0;
    rd_error = 1'b0;
    case (rd_dec.area)
      AREA_ID: rd_word = ID_VALUE;
      AREA_BUILD: begin
        rd_word[3:0]   = 4'(NUM_LINES);
        rd_word[7:4]   = 4'(NUM_FEEDS);
        rd_word[11:8]  = 4'(NUM_ENGINES);
        rd_word[31:16] = 16'(STORE_KIB);
      end
      AREA_STEP_LIMIT: rd_word[STEP_LIMIT_W-1:0] = step_limit;
      AREA_STORE_FREE: rd_word[QUOTA_W-1:0] = status.free_blocks;
      AREA_BANK_ACTIVE: rd_word[PROTO_SLOTS-1:0] = active_bank;
      AREA_BANK_BUSY: rd_word[PROTO_SLOTS-1:0] = shadow_busy;
      AREA_SLOT_CFG: rd_word[6:0] = slot_cfg[rd_dec.slot].type_offset;
      AREA_MATCH: begin
        case (rd_dec.word)
          MREG_GROUP: rd_word = match_group[rd_dec.entry];
          MREG_PORT:  rd_word[15:0] = match_port[rd_dec.entry];
          default: begin
            rd_word[FEED_W-1:0] = match_feed[rd_dec.entry];
            rd_word[8] = match_side_b[rd_dec.entry];
            rd_word[31] = match_valid[rd_dec.entry];
          end
        endcase
      end
      AREA_FEED: begin
        rd_word  = rd_feed_word;
        rd_upper = rd_feed_upper;
        rd_error = !rd_feed_known;
      end
      AREA_NONE, AREA_BANK_SWAP, AREA_JUMP, AREA_UCODE: rd_error = 1'b1;
      default: ;
    endcase
  end

  // Pair the low and high words of 64-bit status and of counters. One latch serves every pair,
  // and a high word read that does not follow its own low word returns the live value.
  assign rd_pair_low = (rd_dec.area == AREA_FEED && rd_feed_pair_low) ||
      ((rd_dec.area == AREA_SRC_CNT || rd_dec.area == AREA_FEED_CNT) && !rd_dec.high);
  assign rd_pair_high = (rd_dec.area == AREA_FEED && rd_feed_pair_high) ||
      ((rd_dec.area == AREA_SRC_CNT || rd_dec.area == AREA_FEED_CNT) && rd_dec.high);
  assign latch_hit = latch_valid && latch_tag == fe_rd_addr[MAP_AW-1:3];

  assign cnt_rd_valid = rd_state == R_SELECT &&
      (rd_dec.area == AREA_SRC_CNT || rd_dec.area == AREA_FEED_CNT);

  assign fe_rd_done = rd_state == R_REPLY;
  assign fe_rd_error = rd_error_q;
  assign fe_rd_data = rd_data_q;

  // Sequence the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state    <= R_IDLE;
      rd_dec      <= '0;
      rd_data_q   <= '0;
      rd_error_q  <= 1'b0;
      latch_valid <= 1'b0;
      latch_tag   <= '0;
      latch_data  <= '0;
    end else begin
      case (rd_state)
        R_IDLE: begin
          if (fe_rd_valid) begin
            rd_dec   <= decode(fe_rd_addr[MAP_AW-1:2]);
            rd_state <= R_SELECT;
          end
        end
        R_SELECT: begin
          rd_error_q <= rd_error;
          if (cnt_rd_valid) begin
            rd_state <= R_COUNTER;
          end else begin
            rd_data_q <= (rd_pair_high && !latch_hit) ? rd_upper : rd_word;
            if (rd_pair_high && latch_hit) rd_data_q <= latch_data;
            if (rd_pair_low) begin
              latch_valid <= 1'b1;
              latch_tag   <= fe_rd_addr[MAP_AW-1:3];
              latch_data  <= rd_upper;
            end
            rd_state <= R_REPLY;
          end
        end
        R_COUNTER: begin
          if (cnt_value_valid) begin
            if (!rd_dec.high) begin
              rd_data_q   <= cnt_value[31:0];
              latch_valid <= 1'b1;
              latch_tag   <= fe_rd_addr[MAP_AW-1:3];
              latch_data  <= 32'(cnt_value[CNT_W-1:32]);
            end else if (latch_hit) begin
              rd_data_q <= latch_data;
            end else begin
              rd_data_q <= 32'(cnt_value[CNT_W-1:32]);
            end
            rd_state <= R_REPLY;
          end
        end
        R_REPLY: rd_state <= R_IDLE;
        default: rd_state <= R_IDLE;
      endcase
    end
  end

endmodule
