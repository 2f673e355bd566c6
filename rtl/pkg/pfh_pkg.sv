// Pigeonhole-FH shared definitions

package pfh_pkg;

  // Build limits
  localparam int unsigned LINES_MAX = 8;
  localparam int unsigned FEEDS_MAX = 4;
  localparam int unsigned ENGINES_MAX = 4;

  // Common widths
  localparam int unsigned SRC_W = 4;
  localparam int unsigned FEED_W = 2;
  localparam int unsigned SEQ_W = 64;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned SESSION_W = 64;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LEN_W = 12;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned TICKET_W = 8;
  localparam int unsigned CYC_W = 32;
  localparam int unsigned LINE_DW = 64;
  localparam int unsigned LINE_KW = LINE_DW / 8;
  localparam int unsigned PATH_DW = 128;
  localparam int unsigned PATH_BYTES = PATH_DW / 8;
  localparam int unsigned PATH_NB_W = 5;

  // Line FIFO and store geometry
  localparam int unsigned FIFO_BYTES = 4096;
  localparam int unsigned BLOCK_BYTES = 64;
  localparam int unsigned BLK_W = 12;
  localparam int unsigned HELD_DESC_BYTES = 32;
  localparam int unsigned HDR_CAPTURE_BYTES = 64;

  // Sequencing core
  localparam int unsigned GAPS_PER_FEED = 16;
  localparam int unsigned HOLD_W = 20;
  localparam int unsigned ABANDON_W = 24;
  localparam int unsigned QUOTA_W = 13;

  // Match table
  localparam int unsigned MATCH_ENTRIES = 64;
  localparam int unsigned MATCH_IDX_W = 6;

  // Extraction engines and microcode
  localparam int unsigned PROTO_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned UPC_W = 9;
  localparam int unsigned UWORD_W = 128;
  localparam int unsigned UADDR_W = 1 + SLOT_W + UPC_W;
  localparam int unsigned JT_ENTRIES = 256;
  localparam int unsigned JT_W = 10;
  localparam int unsigned JADDR_W = 1 + SLOT_W + 8;
  localparam int unsigned MSG_MAX_BYTES = 128;
  localparam int unsigned MSG_DW = MSG_MAX_BYTES * 8;
  localparam int unsigned MSG_LEN_W = 8;
  localparam int unsigned WINDOW_BYTES = 64;
  localparam int unsigned XSLOTS = 4;
  localparam int unsigned DEST_NONE = 63;
  localparam int unsigned STEP_LIMIT_W = 8;

  // Records
  localparam int unsigned REC_BYTES = 64;
  localparam int unsigned REC_W = REC_BYTES * 8;
  localparam int unsigned REC_HDR_BYTES = 24;
  localparam int unsigned BODY_BYTES = REC_BYTES - REC_HDR_BYTES;
  localparam int unsigned BODY_W = BODY_BYTES * 8;

  // Source nibble of a record
  localparam logic [3:0] REC_SRC_RECOVERY = 4'hE;
  localparam logic [3:0] REC_SRC_NONE = 4'hF;

  // Counters
  localparam int unsigned CNT_W = 48;
  localparam int unsigned CNT_KINDS = 8;

  // Recovery request
  localparam int unsigned REQ_BEATS = 4;
  localparam logic [7:0] REQ_TAG = 8'hA5;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [SRC_W-1:0] src_t;
  typedef logic [FEED_W-1:0] feed_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [BLK_W-1:0] blk_t;
  typedef logic [CYC_W-1:0] cyc_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [UPC_W-1:0] upc_t;

  // Record kinds
  typedef enum logic [3:0] {
    REC_MESSAGE = 4'd0,
    REC_GAP     = 4'd1,
    REC_ABANDON = 4'd2,
    REC_SESSION = 4'd3,
    REC_ERROR   = 4'd4
  } rec_kind_e;

  // Record flag bits
  localparam int unsigned FLAG_RECOVERED = 0;
  localparam int unsigned FLAG_OUT_OF_ORDER = 1;
  localparam int unsigned FLAG_FIELD_ERROR = 2;
  localparam int unsigned FLAG_FRAME_ERROR = 3;
  typedef logic [7:0] flags_t;

  // Causes carried in the index field of gap, abandon, session and error records
  typedef enum logic [15:0] {
    CAUSE_NONE          = 16'd0,
    CAUSE_HOLD_EXPIRY   = 16'd1,
    CAUSE_ABANDON       = 16'd2,
    CAUSE_QUOTA         = 16'd3,
    CAUSE_TABLE_FULL    = 16'd4,
    CAUSE_SESSION       = 16'd5,
    CAUSE_LEN_PAST_END  = 16'd16,
    CAUSE_ZERO_LEN      = 16'd17,
    CAUSE_COUNT_MISMATCH = 16'd18,
    CAUSE_OVERSIZE      = 16'd19,
    CAUSE_UNKNOWN_TYPE  = 16'd20,
    CAUSE_STEP_LIMIT    = 16'd21,
    CAUSE_FRAME_ERROR   = 16'd22
  } cause_e;

  // Normalized record, byte 0 in bits 7:0
  typedef struct packed {
    logic [BODY_W-1:0] body;
    time_t             ingress_time;
    seq_t              seq;
    logic [15:0]       index;
    logic [7:0]        action;
    logic [7:0]        msg_type;
    logic [4:0]        reserved;
    slot_t             slot;
    logic [3:0]        source;
    logic [3:0]        feed;
    flags_t            flags;
    logic [3:0]        reserved_kind;
    rec_kind_e         kind;
  } record_t;

  // Counter kinds
  typedef enum logic [2:0] {
    CNT_PACKETS    = 3'd0,
    CNT_DUPLICATES = 3'd1,
    CNT_GAPS       = 3'd2,
    CNT_RECOVERED  = 3'd3,
    CNT_LATE       = 3'd4,
    CNT_DROPPED    = 3'd5,
    CNT_MALFORMED  = 3'd6,
    CNT_ERRORS     = 3'd7
  } cnt_kind_e;
  typedef logic [CNT_KINDS-1:0] cnt_evt_t;

  // Feed policies and modes
  typedef enum logic {
    POLICY_STALL   = 1'b0,
    POLICY_PUBLISH = 1'b1
  } policy_e;

  typedef enum logic {
    NUMBER_PER_MESSAGE = 1'b0,
    NUMBER_PER_PACKET  = 1'b1
  } numbering_e;

  // Application header field
  typedef struct packed {
    logic       present;
    logic [5:0] offset;
    logic       wide;
    logic       big_endian;
  } hdr_field_t;

  // Per-feed configuration
  typedef struct packed {
    logic             enable;
    policy_e          policy;
    numbering_e       numbering;
    logic             first_seen;
    hdr_field_t       session;
    hdr_field_t       seq;
    hdr_field_t       count;
    logic [7:0]       hdr_len;
    logic [6:0]       len_offset;
    logic [1:0]       len_width;
    logic             len_big_endian;
    logic [7:0]       len_adjust;
    logic [7:0]       min_msg_len;
    slot_t            slot;
    logic [HOLD_W-1:0]    hold_cycles;
    logic [ABANDON_W-1:0] abandon_cycles;
    logic [QUOTA_W-1:0]   quota_blocks;
    logic [QUOTA_W-1:0]   drain_threshold;
    logic [QUOTA_W-1:0]   high_water;
    seq_t             first_seq;
  } feed_cfg_t;

  // Per-protocol-slot configuration
  typedef struct packed {
    logic [6:0] type_offset;
  } slot_cfg_t;

  // Match table entry
  typedef struct packed {
    logic        valid;
    logic [31:0] group;
    logic [15:0] port;
    feed_t       feed;
    logic        side_b;
  } match_entry_t;

  // Lookup result
  typedef struct packed {
    logic  hit;
    feed_t feed;
    logic  side_b;
  } match_result_t;

  // Packet start from the filter to its line FIFO
  typedef struct packed {
    feed_t feed;
    logic  side_b;
    len_t  pay_len;
    time_t ingress_time;
  } pkt_start_t;

  // Packet descriptor from a header decoder to the trackers
  typedef struct packed {
    feed_t      feed;
    logic       side_b;
    logic       recovery;
    session_t   session;
    seq_t       seq;
    logic       seq_wide;
    logic [COUNT_W-1:0] count;
    len_t       pay_len;
    time_t      ingress_time;
    cyc_t       stamp;
    logic       malformed;
  } pkt_desc_t;

  // Verdict from a tracker to a source
  typedef enum logic [1:0] {
    ACT_DROP  = 2'd0,
    ACT_STORE = 2'd1,
    ACT_FEED  = 2'd2
  } action_e;

  // Descriptor written at the front of a held packet, 32 bytes
  typedef struct packed {
    logic [37:0] reserved;
    logic [COUNT_W-1:0] count;
    logic [1:0]  session_tag;
    flags_t      flags;
    src_t        src;
    len_t        pay_len;
    idx_t        first_idx;
    idx_t        last_idx;
    time_t       ingress_time;
    seq_t        seq;
  } held_desc_t;

  typedef struct packed {
    action_e    action;
    logic       last;
    feed_t      feed;
    blk_t       handle;
    logic [QUOTA_W-1:0] blocks;
    held_desc_t desc;
  } verdict_t;

  // Feed command queue
  typedef enum logic [1:0] {
    CMD_EMIT   = 2'd0,
    CMD_DRAIN  = 2'd1,
    CMD_INSERT = 2'd2,
    CMD_FENCE  = 2'd3
  } cmd_kind_e;

  typedef struct packed {
    rec_kind_e   kind;
    logic [15:0] cause;
    seq_t        first;
    logic [63:0] count;
    logic [63:0] aux;
  } ins_rec_t;

  typedef struct packed {
    cmd_kind_e kind;
    src_t      src;
    logic [COUNT_W-1:0] count;
    idx_t      first_idx;
    idx_t      last_idx;
    seq_t      seq;
    time_t     ingress_time;
    flags_t    flags;
    blk_t      head;
    blk_t      tail;
    ins_rec_t  ins;
  } cmd_t;

  // Drain command for a held run
  function automatic cmd_t drain_command(blk_t head, blk_t tail);
    cmd_t c;
    c = '0;
    c.kind = CMD_DRAIN;
    c.head = head;
    c.tail = tail;
    return c;
  endfunction

  // Packet header on the feed path, valid with its first beat
  typedef struct packed {
    logic     fence;
    logic     insert;
    ins_rec_t ins;
    logic     from_store;
    src_t     src;
    logic [COUNT_W-1:0] count;
    idx_t     first_idx;
    idx_t     last_idx;
    seq_t     seq;
    time_t    ingress_time;
    flags_t   flags;
    blk_t     handle;
    len_t     pay_len;
  } path_meta_t;

  // End report from a framer to its tracker
  typedef struct packed {
    logic fence;
    logic from_store;
    logic out_of_order;
    src_t src;
    blk_t handle;
    logic short_end;
    logic frame_error;
    seq_t seq;
    idx_t first_idx;
    idx_t next_idx;
    idx_t last_idx;
  } end_report_t;

  // Framed message metadata
  typedef struct packed {
    feed_t       feed;
    ticket_t     ticket;
    logic [3:0]  source;
    slot_t       slot;
    logic        bank;
    seq_t        seq;
    idx_t        index;
    time_t       ingress_time;
    flags_t      flags;
    logic [MSG_LEN_W-1:0] len;
  } msg_meta_t;

  // Inserted record at the record sequencer
  typedef struct packed {
    feed_t    feed;
    ticket_t  ticket;
    logic [3:0] source;
    slot_t    slot;
    seq_t     seq;
    idx_t     index;
    time_t    ingress_time;
    flags_t   flags;
    ins_rec_t rec;
  } ins_meta_t;

  // Engine result
  typedef struct packed {
    msg_meta_t         meta;
    rec_kind_e         kind;
    logic [15:0]       cause;
    logic [7:0]        msg_type;
    logic [7:0]        action;
    logic              field_error;
    logic [BODY_W-1:0] body;
  } eng_result_t;

  // Microword extract slot
  typedef struct packed {
    logic [5:0] offset;
    logic       field_mode;
    logic       sign;
    logic       big_endian;
    logic [2:0] width_m1;
    logic [5:0] dest;
  } xslot_t;

  // Converter operations
  typedef enum logic [1:0] {
    CONV_NONE    = 2'd0,
    CONV_ASCII   = 2'd1,
    CONV_VARINT  = 2'd2,
    CONV_BINARY  = 2'd3
  } conv_op_e;

  typedef struct packed {
    conv_op_e   op;
    logic       field_mode;
    logic [5:0] offset;
    logic [4:0] len;
    logic [4:0] scale;
    logic [5:0] dest;
  } conv_slot_t;

  // Sequencing part of a microword
  typedef enum logic [1:0] {
    SEQ_NEXT   = 2'd0,
    SEQ_END    = 2'd1,
    SEQ_BRANCH = 2'd2,
    SEQ_JUMP   = 2'd3
  } seq_op_e;

  typedef enum logic [1:0] {
    COND_EQ = 2'd0,
    COND_NE = 2'd1,
    COND_LT = 2'd2,
    COND_GE = 2'd3
  } cond_e;

  typedef enum logic [1:0] {
    ADV_NONE   = 2'd0,
    ADV_BYTES  = 2'd1,
    ADV_FIELDS = 2'd2,
    ADV_CONV   = 2'd3
  } adv_e;

  typedef struct packed {
    logic [5:0]     adv_amount;
    adv_e           adv_kind;
    upc_t           target;
    logic [7:0]     imm;
    logic [1:0]     cmp_slot;
    cond_e          cond;
    seq_op_e        seq_op;
    conv_slot_t     conv;
    xslot_t [XSLOTS-1:0] slot;
  } uword_t;

  // Jump table entry
  typedef struct packed {
    logic valid;
    upc_t start;
  } jt_entry_t;

  // Converter request and result
  typedef struct packed {
    conv_op_e   op;
    logic [4:0] scale;
    logic [4:0] len;
    logic [MSG_LEN_W-1:0] start;
    logic [5:0] dest;
  } conv_req_t;

  // Serial-number comparison of two 64-bit sequences: a precedes b
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // Ingress filter header fields passed from the parser to the checks
  localparam int unsigned INGRESS_BEAT_W = 4;
  localparam int unsigned INGRESS_WIDX_W = INGRESS_BEAT_W + 2;

  typedef struct packed {
    logic                      e_known;
    logic [INGRESS_WIDX_W-1:0] e_half;
    logic [3:0]                ihl;
    logic                      offset6;
    logic [15:0]               ethertype;
    logic [3:0]                version;
    logic [15:0]               total_len;
    logic [15:0]               frag;
    logic [7:0]                protocol;
    logic [15:0]               udp_len;
  } ingress_check_t;

  // RAM macro selection for the wrappers
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;
  localparam int unsigned RAM_KINDS_MAX = 8;

  // One macro of a wrapper's catalog, area in 0.001 um2 from the macro libraries
  typedef struct packed {
    logic [15:0] width;
    logic [15:0] depth;
    logic [31:0] area;
  } ram_macro_t;

  typedef ram_macro_t [RAM_KINDS_MAX-1:0] ram_catalog_t;

  // Narrow words share a macro word as write-masked lanes, a power of two of them
  function automatic int unsigned ram_lanes(int unsigned macro_width, int unsigned width,
                                            bit masked);
    int unsigned lanes;
    lanes = 1;
    if (masked) begin
      while (2 * lanes * width <= macro_width) lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  // Count the macros of one tiling
  function automatic longint unsigned ram_tiles(int unsigned macro_width, int unsigned macro_depth,
                                                int unsigned width, int unsigned depth, bit masked);
    longint unsigned lanes;
    longint unsigned words;
    longint unsigned cols;
    longint unsigned rows;
    lanes = longint'(ram_lanes(macro_width, width, masked));
    words = (longint'(depth) + lanes - 1) / lanes;
    cols  = (lanes * longint'(width) + longint'(macro_width) - 1) / longint'(macro_width);
    rows  = (words + longint'(macro_depth) - 1) / longint'(macro_depth);
    return cols * rows;
  endfunction

  // Pick the smallest tiling, and among tilings within 0.1 percent the fewest macros
  function automatic int unsigned ram_pick(ram_catalog_t catalog, int unsigned kinds,
                                           int unsigned width, int unsigned depth, bit masked);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned best_tiles;
    longint unsigned tiles;
    longint unsigned area;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      tiles = ram_tiles(int'(catalog[kind].width), int'(catalog[kind].depth), width, depth, masked);
      area = tiles * longint'(catalog[kind].area);
      if (kind == 0 || area * 1000 < best_area * 999 ||
          (area * 1000 <= best_area * 1001 && tiles < best_tiles)) begin
        best = kind;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
