// Pigeonhole-FH reference model

#ifndef PFH_MODEL_H
#define PFH_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "pfh_regs.h"

namespace pfh {

// Build parameters
struct Build {
  unsigned lines = 8;
  unsigned feeds = 4;
  unsigned engines = 4;
  unsigned store_blocks = 4096;

  unsigned store_kib() const { return store_blocks / 16; }
  static Build large() { return Build{8, 4, 4, 4096}; }
  static Build small() { return Build{2, 1, 1, 512}; }
};

// Timing tolerance of the block
//
// The model decides a packet in the cycle of the beat that holds payload
// byte HDR_LEN - 1, or in the cycle of the frame's last beat for a store
// decision, which holds up the feed's later packets until then. Packets
// whose headers complete in one cycle go in line order, the recovery input
// last. A deadline acts in the cycle it falls due, and an emitted packet
// ends in the cycle of its last beat. The block may act up to 64 cycles
// later on either, so a test keeps any two of these events of one feed at
// least kRaceGuard apart where their order matters. The model adds a
// warning when a decision falls inside that window.
constexpr uint64_t kDecisionSlack = 64;
constexpr uint64_t kDeadlineSlack = 64;
constexpr uint64_t kRaceGuard = kDecisionSlack + kDeadlineSlack;

// Source indices for counters and records
constexpr unsigned kSourceRecovery = PFH_SRC_RECOVERY;
constexpr unsigned kSources = 9;

// Normalized record
struct Record {
  std::array<uint8_t, PFH_REC_BYTES> bytes{};

  static Record from_bytes(const uint8_t* data);

  unsigned kind() const { return bytes[PFH_REC_KIND]; }
  unsigned flags() const { return bytes[PFH_REC_FLAGS]; }
  unsigned feed() const { return bytes[PFH_REC_FEED_SOURCE] & 0xFu; }
  unsigned source() const { return bytes[PFH_REC_FEED_SOURCE] >> 4; }
  unsigned slot() const { return bytes[PFH_REC_SLOT] & 0x7u; }
  unsigned type() const { return bytes[PFH_REC_TYPE]; }
  unsigned action() const { return bytes[PFH_REC_ACTION]; }
  unsigned index() const;  // message index or cause
  uint64_t sequence() const;
  uint64_t time() const;
  uint64_t body_word(unsigned word) const;  // body bytes 8w to 8w+7

  void set_kind(unsigned value) { bytes[PFH_REC_KIND] = uint8_t(value); }
  void set_flags(unsigned value) { bytes[PFH_REC_FLAGS] = uint8_t(value); }
  void set_feed_source(unsigned feed, unsigned source);
  void set_slot(unsigned value) { bytes[PFH_REC_SLOT] = uint8_t(value & 0x7u); }
  void set_type(unsigned value) { bytes[PFH_REC_TYPE] = uint8_t(value); }
  void set_action(unsigned value) { bytes[PFH_REC_ACTION] = uint8_t(value); }
  void set_index(unsigned value);
  void set_sequence(uint64_t value);
  void set_time(uint64_t value);
  void set_body_word(unsigned word, uint64_t value);

  // Print every header field and the body in hex
  std::string str() const;

  // Empty when equal, otherwise names the first differing field with both values
  std::string diff(const Record& actual) const;

  bool operator==(const Record& other) const { return bytes == other.bytes; }
  bool operator!=(const Record& other) const { return bytes != other.bytes; }
};

// Recovery request (four beats on m_req)
struct Request {
  unsigned feed = 0;
  uint64_t session = 0;
  uint64_t first = 0;
  uint64_t count = 0;

  std::array<uint64_t, PFH_REQ_BEATS> beats() const;
  static Request from_beats(const uint64_t* beats);
  std::string str() const;
  bool operator==(const Request& other) const;
  bool operator!=(const Request& other) const { return !(*this == other); }
};

// Recovery request as the block sent it, with its reset epoch and the cycle
// in which its last beat was accepted
struct SeenRequest {
  unsigned epoch = 0;
  uint64_t first = 0;
  uint64_t count = 0;
  uint64_t last_cycle = 0;
};

// Counter set of one source or one feed, indexed by PFH_CNT_*
struct Counters {
  std::array<uint64_t, PFH_CNT_KINDS> value{};
  uint64_t& operator[](unsigned k) { return value[k]; }
  uint64_t operator[](unsigned k) const { return value[k]; }
};

// 128-bit microword as software writes it, bits 31:0 in word[0]
struct Microword {
  std::array<uint32_t, 4> word{};

  uint64_t field(unsigned lsb, unsigned width) const;
  void set_field(unsigned lsb, unsigned width, uint64_t value);
};

// Readable construction of microwords
//
// Every slot starts with DEST 63 (no write). The sequencer defaults to next
// with no advance.
class MicrowordBuilder {
 public:
  MicrowordBuilder();

  // Extract slots
  MicrowordBuilder& bytes(unsigned slot, unsigned dest, unsigned offset, unsigned width,
                          bool big_endian = false, bool sign = false);
  MicrowordBuilder& field(unsigned slot, unsigned dest, unsigned index, unsigned width,
                          bool sign = false);

  // Converter
  MicrowordBuilder& ascii(unsigned dest, unsigned offset, unsigned max_chars,
                          bool field_mode = false);
  MicrowordBuilder& varint(unsigned dest, unsigned offset, unsigned scale, bool sign,
                           bool field_mode = false);
  MicrowordBuilder& binary(unsigned dest, unsigned offset, unsigned width, bool big_endian,
                           bool sign, unsigned scale, bool field_mode = false);

  // Sequencer
  MicrowordBuilder& next();
  MicrowordBuilder& end();
  MicrowordBuilder& jump(unsigned target);
  MicrowordBuilder& branch(unsigned cond, unsigned cmp_slot, unsigned imm, unsigned target);
  MicrowordBuilder& action(unsigned code);  // next, jump or end only
  MicrowordBuilder& advance(unsigned kind, unsigned amount);

  Microword word() const { return uw_; }
  operator Microword() const { return uw_; }

 private:
  Microword uw_;
};

// Result of the converter slot
struct Conversion {
  int64_t value = 0;
  bool field_error = false;
  unsigned length = 0;  // converted length for the cursor advance
};

// Converter slot on its own
//
// op, len_field, scale, offset and field_mode are the converter fields of
// the microword. cursor is the byte cursor C.
Conversion convert(const uint8_t* message, size_t length, size_t cursor, unsigned op,
                   unsigned len_field, unsigned scale, unsigned offset, bool field_mode);
Conversion convert(const std::vector<uint8_t>& message, size_t cursor, unsigned op,
                   unsigned len_field, unsigned scale, unsigned offset, bool field_mode);

// Rescale v at d decimals to 1e-8 fixed point, truncating toward zero when d > 8
Conversion rescale(__int128 value, unsigned decimals);

// Outcome of one message through an engine
struct EngineResult {
  bool error = false;        // record kind error
  unsigned cause = 0;        // PFH_CAUSE_UNKNOWN_TYPE or PFH_CAUSE_STEP_LIMIT
  uint8_t type = 0;
  uint8_t action = 0;
  bool field_error = false;
  std::array<uint8_t, PFH_REC_BODY_BYTES> body{};
  unsigned steps = 0;        // microwords executed
};

// Extraction engine with its microcode and jump tables
class Engine {
 public:
  static constexpr unsigned kBanks = 2;

  Engine();

  void write_microword(unsigned slot, unsigned bank, unsigned pc, const Microword& uw);
  void write_jump(unsigned slot, unsigned bank, unsigned type, uint32_t entry);
  const Microword& microword(unsigned slot, unsigned bank, unsigned pc) const;
  uint32_t jump(unsigned slot, unsigned bank, unsigned type) const;

  // Load a program at pc and return the pc after it
  unsigned load(unsigned slot, unsigned bank, unsigned pc, const std::vector<Microword>& program);

  EngineResult run(const uint8_t* message, size_t length, unsigned slot, unsigned bank,
                   unsigned type_offset, unsigned step_limit) const;
  EngineResult run(const std::vector<uint8_t>& message, unsigned slot, unsigned bank,
                   unsigned type_offset, unsigned step_limit) const;

 private:
  std::vector<Microword> code_;   // [slot][bank][pc]
  std::vector<uint32_t> jumps_;   // [slot][bank][type]
};

// Transaction-level model of the whole block
class Model {
 public:
  explicit Model(const Build& build);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  const Build& build() const { return build_; }

  // Synchronous reset in cycle now() + 1. RAM contents and the records and
  // requests already released stay, everything in flight is lost.
  void reset();

  // Register access, returns PFH_RESP_OKAY or PFH_RESP_SLVERR
  uint32_t write_reg(uint32_t addr, uint32_t data);
  uint32_t read_reg(uint32_t addr, uint32_t* resp = nullptr);

  // False for a write to a bank, or a swap of a slot, whose old packets have
  // ended within kRaceGuard cycles, because the bank frees when their last
  // message completes. write_reg_seen then takes the block's response, and
  // applies the write only when it was accepted.
  bool write_predictable(uint32_t addr, uint32_t data) const;
  uint32_t write_reg_seen(uint32_t addr, uint32_t data, uint32_t response);

  // False where the block's value depends on timing the model does not
  // follow: STORE_FREE, BANK_BUSY, the feed status registers and the
  // counters while traffic is in flight
  bool reg_predictable(uint32_t addr) const;

  // Line frame without preamble and FCS
  //
  // beat_cycle[k] is the clock cycle in which 8-byte beat k was accepted.
  // tod is ptp_tod in the cycle of beat 0. Frames of one line must be given
  // in order, and before advance_to passes the cycle of their header. A
  // testbench that learns a packet only at its last beat (the recovery input
  // has backpressure) keeps advance_to behind the current cycle by more than
  // the longest packet takes to arrive. fifo_room false marks a frame that
  // the block found no line FIFO room for, which the testbench learns from
  // the line's dropped counter because the room depends on drain timing.
  void line_frame(unsigned line, const std::vector<uint8_t>& frame,
                  const std::vector<uint64_t>& beat_cycle, bool frame_error, uint64_t tod,
                  bool fifo_room = true);

  // Remainder of a frame cut by reset, from its first beat after reset up to
  // tlast. The block cannot tell it from a new frame, so it is filtered like
  // any line frame and tod is ptp_tod at its own first beat. A frame given
  // whole to line_frame with beats on both sides of the last reset call is
  // cut to its remainder the same way, but keeps the tod of its first beat.
  void line_headless_frame(unsigned line, const std::vector<uint8_t>& rest,
                           const std::vector<uint64_t>& beat_cycle, bool frame_error, uint64_t tod,
                           bool fifo_room = true);

  // Recovered packet, beat_cycle[0] is the prefix beat. Host software must
  // abandon a packet that a reset cuts, so one with beats on both sides of
  // the last reset call is misuse. It gives a warning and changes nothing.
  void recovered_packet(unsigned feed, const std::vector<uint8_t>& payload,
                        const std::vector<uint64_t>& beat_cycle, bool error, uint64_t tod);

  // Record departures. After follow_record_output, the testbench calls
  // record_left for every record of the feed accepted at m_rec_tdata, in the
  // feed's order and at the cycle it was accepted. A bank is then known free
  // once the records of its last messages have left, instead of kRaceGuard
  // cycles after their packets ended.
  void follow_record_output();
  void record_left(unsigned feed);

  // Sources (line, or kSourceRecovery) and ingress times of every packet
  // that has a record among the block's output, the feed and first unit of
  // every gap or abandoned-gap record of cause quota, for each of these the
  // packet whose record comes last before it in the feed's output, and the
  // feed and position of each packet's first record in the block's output. How
  // far a drain has got decides whether the block stores an in-order packet
  // or a fill with a frame error or emits it behind the drain, and whether
  // the blocks of the drain and of the packets stored behind it still count
  // against HIGH_WATER and QUOTA. Given these sets before
  // the replay, the model follows the block's choice there. Needs
  // follow_record_output.
  void packets_seen(const std::set<std::pair<unsigned, uint64_t>>& seen,
                    const std::set<std::pair<unsigned, uint64_t>>& quota = {},
                    const std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>>& quota_after = {},
                    const std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>>& first_record = {});

  // Records of the block's output that came from a packet, in output order.
  // Where the specification leaves the order of two copies of one unit free,
  // because the older copy may be deferred or wait for room in its source's
  // verdict queue, the model takes the copy that the block emitted, after
  // checking that the older copy could still be waiting when the other
  // copy's header completed.
  struct RecordSeen {
    unsigned feed = 0;
    unsigned source = 0;  // line, or kSourceRecovery
    uint64_t time = 0;    // ingress time of the packet
    unsigned kind = 0;
    uint64_t unit = 0;
    uint64_t left = 0;    // cycle the record was accepted at m_rec_tdata
  };
  void records_seen(const std::vector<RecordSeen>& seen);
  // Records of one feed in the order they left the block, each with the
  // number of resets before it, and the feed's recovery requests. Given
  // before the replay, they let the model take the block's order of a gap
  // record against the decisions that lie within the timing tolerance of
  // its deadline, and nowhere else (see the model README, Timing).
  void records_seen(unsigned feed, const std::vector<std::pair<unsigned, Record>>& order);
  void requests_seen(unsigned feed, const std::vector<SeenRequest>& sent);

  // Carry out every decision, end and deadline due up to and including cycle
  void advance_to(uint64_t cycle);
  uint64_t now() const { return now_; }

  // Expected outputs, oldest first. The harness pops what it has matched.
  // Records of a packet appear once advance_to passes its last beat, which
  // is later than the block releases them, so compare through a queue.
  std::deque<Record>& records(unsigned feed);
  std::deque<Request>& requests(unsigned feed);

  // Expected counters
  const Counters& source_counters(unsigned source) const;

  // How far below and above read_reg's value the block's read of a counter
  // may lie. A copy of old-session units decided between the earliest and the
  // latest point at which the block may end that session is a duplicate
  // before the end and late after it, so each such copy may move one count
  // between the two counters of its source and of its feed.
  void read_slack(uint32_t addr, uint32_t* below, uint32_t* above) const;
  const Counters& source_either(unsigned source) const;
  const Counters& feed_either(unsigned feed) const;
  const Counters& feed_counters(unsigned feed) const;

  // Tracker state for checks
  uint64_t next_sequence(unsigned feed) const;
  uint64_t session(unsigned feed) const;
  unsigned open_gaps(unsigned feed) const;
  unsigned held_blocks(unsigned feed) const;
  bool direct_mode(unsigned feed) const;

  // A disabled feed flushes for up to 8 cycles per held block plus 1,000
  // cycles, with m_rec_tready high and no drain of another feed. The feed's
  // status registers, STORE_FREE and an enable of the feed are not
  // predictable meanwhile. A STATE read of the block with FLUSHING clear
  // ends that window early through flush_seen_done.
  bool flushing(unsigned feed) const;
  void flush_seen_done(unsigned feed);
  unsigned store_free() const;

  // Situations inside the timing tolerance and misuse of the model
  const std::vector<std::string>& warnings() const { return warnings_; }

  Engine& engine() { return engine_; }
  const Engine& engine() const { return engine_; }

 private:
  struct Impl;

  Build build_;
  Engine engine_;
  uint64_t now_ = 0;
  std::vector<std::string> warnings_;
  std::unique_ptr<Impl> impl_;
};

}  // namespace pfh

#endif
