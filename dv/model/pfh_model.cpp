// Pigeonhole-FH transaction-level model

#include <algorithm>
#include <cstdio>
#include <limits>
#include <map>
#include <queue>
#include <set>
#include <stdexcept>
#include <tuple>

#include "pfh_choices.h"
#include "pfh_model.h"

namespace pfh {

namespace {

constexpr unsigned kMaxGaps = 16;
constexpr unsigned kRememberedRanges = 8;
constexpr unsigned kStoreHeaderBytes = 32;
constexpr unsigned kBlockBytes = 64;
constexpr unsigned kMaxMessageBytes = 128;
constexpr unsigned kReleaseGrain = 16;
constexpr unsigned kFeedBlockBytes = 256;
constexpr unsigned kMaxRecoveredPayload = 2048;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
constexpr uint64_t kFlushCyclesPerBlock = 8;
constexpr uint64_t kFlushCycles = 1000;
constexpr size_t kVerdictQueue = 4;
constexpr size_t kRequestQueue = 4;
constexpr size_t kRequestsWaiting = kRequestQueue + 1;  // the queue and the request at m_req
constexpr size_t kArrivalsKept = 64;
constexpr size_t kEmittedKept = 256;
constexpr uint64_t kHalfRange = uint64_t(1) << 63;

// Serial order of 64-bit units
bool before(uint64_t a, uint64_t b) { return int64_t(a - b) < 0; }
uint64_t serial_min(uint64_t a, uint64_t b) { return before(a, b) ? a : b; }
uint64_t serial_max(uint64_t a, uint64_t b) { return before(a, b) ? b : a; }

struct SerialLess {
  bool operator()(uint64_t a, uint64_t b) const { return before(a, b); }
};

uint64_t read_field(const std::vector<uint8_t>& data, size_t offset, unsigned width,
                    bool big_endian) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned shift = big_endian ? 8 * (width - 1 - i) : 8 * i;
    value |= uint64_t(data[offset + i]) << shift;
  }
  return value;
}

unsigned read_be16(const std::vector<uint8_t>& frame, size_t offset) {
  return (unsigned(frame[offset]) << 8) | frame[offset + 1];
}

// Register field masks
constexpr uint32_t kMaskHdrSession = 0x73Fu;
constexpr uint32_t kMaskHdrOther = 0x33Fu;
constexpr uint32_t kMaskFraming = 0xFF077FFFu;
constexpr uint32_t kMaskMsg = 0x7FFu;
constexpr uint32_t kMaskHold = 0xFFFFFu;
constexpr uint32_t kMaskAbandon = 0xFFFFFFu;
constexpr uint32_t kMaskBlocks = 0x1FFFu;
constexpr uint32_t kMaskFeedCtrl = 0xFu;
constexpr uint32_t kMaskMatchCtrl = 0x80000103u;

// Feed register offsets inside the feed block
enum FeedOffset : uint32_t {
  kFeedCtrl = 0x00,
  kHdrSession = 0x04,
  kHdrSeq = 0x08,
  kHdrCount = 0x0C,
  kFraming = 0x10,
  kMsg = 0x14,
  kHold = 0x18,
  kAbandon = 0x1C,
  kQuota = 0x20,
  kDrainThreshold = 0x24,
  kHighWater = 0x28,
  kFirstSeqLo = 0x30,
  kFirstSeqHi = 0x34,
  kNextSeqLo = 0x40,
  kNextSeqHi = 0x44,
  kSessionLo = 0x48,
  kSessionHi = 0x4C,
  kState = 0x50,
  kHeld = 0x54,
};

}  // namespace

// Packet in flight
struct Packet {
  uint64_t id = 0;
  unsigned source = 0;
  unsigned feed = 0;
  std::vector<uint8_t> payload;
  bool frame_error = false;
  uint64_t tod = 0;
  uint64_t header_cycle = 0;
  uint64_t last_cycle = 0;
  std::vector<uint64_t> beat_cycle;
  size_t payload_offset = 0;  // bytes ahead of the payload in the beats

  bool decoded = false;
  bool malformed = false;
  uint64_t session_id = 0;
  uint64_t raw_sequence = 0;
  bool wide_sequence = false;
  uint64_t count = 0;

  bool counted = false;
  bool extended = false;
  bool accepted = false;
  bool deferred = false;
  uint64_t first = 0;
  uint64_t units = 0;
  uint64_t resume = 0;
  unsigned blocks = 0;
  unsigned held_runs = 0;
  bool holds_blocks = false;
  bool stored_in_drain = false;
  uint64_t pending_at = 0;  // decision that stored it in a pending session

  // Last cycle the block may leave the packet undecided while packets of
  // other sources go first, and the later copy it waits for
  bool order_checked = false;
  uint64_t free_until = 0;
  bool yielded = false;
  bool yielding = false;
  std::pair<unsigned, uint64_t> yields_to{0, 0};
  // Waits for the end of the fill in flight instead of a copy
  bool waits_fill_end = false;
};
using PacketPtr = std::shared_ptr<Packet>;

struct Gap {
  uint64_t start = 0;
  uint64_t end = 0;
  bool requested = false;
  bool published = false;
  uint64_t hold_at = 0;
  uint64_t abandon_at = 0;
  uint64_t order = 0;
  uint64_t request = 0;  // the feed's requests up to its own since the reset
  // Named by a quota declaration that waits for a short end in flight, so
  // its units count as abandoned until the declaration acts
  bool named = false;
};

// Emitted or drained run, kept while the block may not have ended it
struct EmittedRun {
  PacketPtr packet;
  uint64_t first = 0;
  uint64_t end = 0;
  bool drained = false;
  bool out_of_order = false;
};

struct HeldRun {
  uint64_t end = 0;
  PacketPtr packet;
};

// Entry of the feed output order
struct OutItem {
  bool is_packet = false;
  Record record;
  PacketPtr packet;
  uint64_t first = 0;
  uint64_t end = 0;
  bool out_of_order = false;
  bool drained = false;
  bool stored = false;  // the block may have stored it behind a drain and taken it from the store
  unsigned slot = 0;
  unsigned bank = 0;
  uint64_t ready = 0;
  uint64_t engine_from = 0;  // last byte of the range's last message, before which the bank stays busy
  // Deadlines of the gap an in-order fill came from
  bool fills_gap = false;
  uint64_t hold_at = 0;
  uint64_t abandon_at = 0;
  // Framed, with the end not yet taken by the tracker, and whether it gives units back
  bool ending = false;
  bool gives_back = false;
  uint64_t back_from = 0;
  uint64_t ends_by = 0;  // release count its last record brings
};

struct FeedRegs {
  uint32_t ctrl = 0;
  uint32_t hdr_session = 0;
  uint32_t hdr_seq = 0;
  uint32_t hdr_count = 0;
  uint32_t framing = 0;
  uint32_t msg = 0;
  uint32_t hold = 0;
  uint32_t abandon = 0;
  uint32_t quota = 0;
  uint32_t drain_threshold = PFH_DRAIN_THRESHOLD_RESET;
  uint32_t high_water = PFH_HIGH_WATER_RESET;
  uint32_t first_lo = 0;
  uint32_t first_hi = 0;
  uint32_t next_hi_latch = 0;
  uint32_t session_hi_latch = 0;

  bool enabled() const { return ctrl & PFH_FEED_CTRL_ENABLE; }
  bool publish() const { return ctrl & PFH_FEED_CTRL_PUBLISH; }
  bool per_packet() const { return ctrl & PFH_FEED_CTRL_PER_PACKET; }
  bool first_seen() const { return ctrl & PFH_FEED_CTRL_FIRST_SEEN; }
  uint64_t first_sequence() const { return (uint64_t(first_hi) << 32) | first_lo; }
  unsigned hdr_len() const { return framing & 0xFFu; }
  unsigned len_offset() const { return (framing >> 8) & 0x7Fu; }
  unsigned len_width() const { return (framing >> 16) & 0x3u; }
  bool len_big_endian() const { return (framing >> 18) & 1u; }
  unsigned len_adjust() const { return framing >> 24; }
  unsigned min_message() const { return msg & 0xFFu; }
  unsigned slot() const { return (msg >> 8) & 0x7u; }
};

struct FeedState {
  bool session_valid = false;
  uint64_t session = 0;
  bool changing = false;
  uint64_t new_session = 0;
  uint64_t new_start = 0;
  uint64_t change_deadline = 0;
  std::vector<PacketPtr> pending_new;
  std::map<uint64_t, uint64_t, SerialLess> pending_units;
  unsigned pending_blocks = 0;
  std::set<uint64_t> closed;

  uint64_t next = 0;
  std::vector<Gap> gaps;
  std::map<uint64_t, HeldRun, SerialLess> held;
  std::map<uint64_t, uint64_t, SerialLess> abandoned;
  std::deque<std::pair<uint64_t, uint64_t>> remembered;
  unsigned held_blocks = 0;
  uint64_t gap_order = 0;
  uint64_t requests_made = 0;

  std::deque<OutItem> out;
  std::vector<PacketPtr> deferred;
  uint64_t last_deadline = kNever;
  unsigned quota_waiting = 0;  // quota declarations due that wait for the packets in flight

  // Window around the cycle a session end falls due in which an old-session
  // copy may be a duplicate or late in the block, and the drops of the last
  // kDecisionSlack cycles before it opens
  uint64_t window_session = 0;
  uint64_t window_from = kNever;
  uint64_t window_to = kNever;
  std::deque<std::pair<uint64_t, std::pair<unsigned, unsigned>>> recent_drops;

  // Packets waiting for their last byte hold up the packets whose headers
  // completed after their own, and a deferred packet holds up the later
  // packets of its own source
  std::map<uint64_t, PacketPtr> blockers;
  std::deque<PacketPtr> waiting;

  // Recent emitted runs, and packets that let a later copy go first
  std::deque<EmittedRun> emitted;
  std::vector<PacketPtr> yielding;
  // Source and ingress time of every packet with records placed in the feed's order
  std::set<std::pair<unsigned, uint64_t>> placed;
};

// Record released to the testbench, and the bank its engine run used
struct Departure {
  bool uses_bank = false;
  unsigned slot = 0;
  unsigned bank = 0;
  bool drained = false;  // drained, or possibly stored behind a drain
  uint64_t packet = 0;
  unsigned blocks = 0;  // store blocks of such a packet, freed by the time its last record leaves
};

struct MatchEntry {
  uint32_t group = 0;
  uint32_t port = 0;
  uint32_t ctrl = 0;
  uint32_t staged_group = 0;
  uint32_t staged_port = 0;
};

struct DecisionEvent {
  uint64_t cycle;
  unsigned source;
  uint64_t id;
  bool last_byte;
  PacketPtr packet;

  bool operator>(const DecisionEvent& other) const {
    if (cycle != other.cycle) return cycle > other.cycle;
    if (source != other.source) return source > other.source;
    if (id != other.id) return id > other.id;
    return last_byte > other.last_byte;
  }
};

// Segment of units with one state
struct Segment {
  enum Kind { none, held, gap, abandoned } kind = none;
  int gap_index = -1;
  uint64_t end = 0;
};

struct Run {
  bool found = false;
  uint64_t start = 0;
  uint64_t end = 0;
  int gap_index = -1;
};

struct Model::Impl {
  Model& model;
  const Build build;

  uint32_t step_limit = PFH_STEP_LIMIT_RESET;
  uint32_t bank_active = 0;
  std::array<uint32_t, PFH_PROTO_SLOTS> slot_cfg{};
  std::array<MatchEntry, PFH_MATCH_ENTRIES> match{};
  std::vector<FeedRegs> regs;
  std::array<uint32_t, 3> uc_stage{};
  std::array<std::array<uint64_t, Engine::kBanks>, PFH_PROTO_SLOTS> bank_settle{};
  std::vector<std::array<uint32_t, 3>> uc_stage_slot;

  std::vector<FeedState> feeds;
  std::vector<uint64_t> last_disabled_drop;
  std::vector<uint64_t> flush_until;
  std::vector<std::deque<Record>> records;
  std::vector<std::deque<Request>> requests;
  bool follow_output = false;
  std::vector<std::deque<Departure>> departing;
  std::vector<uint64_t> departed_ahead;
  // A deferred copy was decided again at a packet end whose records have not
  // all left. Its verdict is known once the release count reaches
  // redecision_until and kDecisionSlack cycles have passed.
  std::vector<uint64_t> released_count;
  std::vector<uint64_t> departed_count;
  std::vector<bool> redecision_open;
  std::vector<uint64_t> redecision_until;
  std::vector<uint64_t> redecision_settled;
  bool seen_known = false;
  // The block may count an event up to kDecisionSlack cycles after the model
  uint64_t counters_settled = 0;
  std::set<std::pair<unsigned, uint64_t>> seen_packets;
  std::set<std::pair<unsigned, uint64_t>> seen_quota;  // feed and first unit of quota gap records

  // The block's records by packet (source and ingress time) and by feed and
  // unit, the recent arrivals of every source, and how long each source may
  // leave its head undecided
  struct CopySeen {
    size_t first = 0;  // position of the packet's first record in the output
    uint64_t first_left = 0;
    uint64_t last_left = 0;
  };
  bool copies_known = false;
  std::map<std::pair<unsigned, uint64_t>, CopySeen> copies_seen;
  std::map<std::pair<unsigned, uint64_t>, std::vector<std::pair<unsigned, uint64_t>>> unit_copies;
  std::array<std::deque<PacketPtr>, kSources> arrivals;
  std::map<std::pair<unsigned, uint64_t>, PacketPtr> by_copy;
  std::array<uint64_t, kSources> source_free_until{};
  // Block's order of each feed, for gap records near a decision. A packet is
  // keyed by reset epoch, record source and ingress time.
  using PacketKey = std::tuple<unsigned, unsigned, uint64_t>;
  struct SeenInserted {
    long position = 0;
    unsigned epoch = 0;
    unsigned kind = 0;
    unsigned cause = 0;
    uint64_t first = 0;
    uint64_t count = 0;
    bool claimed = false;
  };
  struct SeenOrder {
    bool known = false;
    std::vector<std::pair<long, PacketKey>> packets;  // position of each packet's first record
    std::vector<SeenInserted> inserted;
    std::vector<SeenRequest> requests;
    size_t pending_from = 0;
  };
  std::vector<SeenOrder> seen_order;
  std::map<PacketKey, std::weak_ptr<Packet>> received;
  unsigned epoch = 0;
  // Packet whose record comes last before each quota gap record, keyed like seen_quota
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> quota_after;
  // Feed and position of each packet's first record in the block's output, and the packets of each feed by it
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> first_record;
  std::vector<std::map<uint64_t, std::pair<unsigned, uint64_t>>> record_order;
  std::array<Counters, kSources> source_counts{};
  std::vector<Counters> feed_counts;
  std::array<Counters, kSources> source_either{};
  std::vector<Counters> feed_either;
  std::map<uint32_t, uint32_t> counter_latch;

  std::priority_queue<DecisionEvent, std::vector<DecisionEvent>, std::greater<DecisionEvent>>
      events;
  // Cycle a gap opened by the current decision takes its deadlines from
  uint64_t gap_opened_at = kNever;
  uint64_t next_packet_id = 0;
  uint64_t reset_cycle = 0;

  Impl(Model& owner, const Build& b)
      : model(owner),
        build(b),
        regs(b.feeds),
        uc_stage_slot(PFH_PROTO_SLOTS),
        feeds(b.feeds),
        last_disabled_drop(b.feeds, kNever),
        flush_until(b.feeds, 0),
        records(b.feeds),
        requests(b.feeds),
        departing(b.feeds),
        departed_ahead(b.feeds, 0),
        released_count(b.feeds, 0),
        departed_count(b.feeds, 0),
        redecision_open(b.feeds, false),
        redecision_until(b.feeds, 0),
        redecision_settled(b.feeds, 0),
        feed_counts(b.feeds),
        feed_either(b.feeds) {
    reset();
    reset_cycle = 0;
  }

  uint64_t now() const { return model.now_; }

  void warn(const std::string& text) {
    model.warnings_.push_back("cycle " + std::to_string(now()) + ": " + text);
  }

  // Reset control state
  void reset() {
    step_limit = PFH_STEP_LIMIT_RESET;
    bank_active = 0;
    slot_cfg.fill(0);
    match.fill(MatchEntry{});
    uc_stage.fill(0);
    for (auto& stage : uc_stage_slot) stage.fill(0);
    for (auto& slot : bank_settle) slot.fill(0);
    for (FeedRegs& r : regs) {
      r = FeedRegs{};
      r.quota = build.store_blocks / build.feeds - 1;
    }
    // Released records and requests stay queued for the testbench, the rest is lost
    for (unsigned f = 0; f < build.feeds; ++f) {
      feeds[f] = FeedState{};
      feed_counts[f] = Counters{};
      feed_either[f] = Counters{};
      last_disabled_drop[f] = kNever;
      flush_until[f] = 0;
      clear_departures(f);
    }
    source_counts.fill(Counters{});
    source_either.fill(Counters{});
    for (auto& queue : arrivals) queue.clear();
    source_free_until.fill(0);
    counter_latch.clear();
    events = decltype(events)();
    reset_cycle = now() + 1;
  }

  // Stamp inserted records
  Record inserted_record(unsigned f, unsigned kind, unsigned cause, uint64_t sequence,
                         uint64_t word0, uint64_t word1) {
    Record record;
    record.set_kind(kind);
    record.set_feed_source(f, PFH_SOURCE_NONE);
    if (choice::kInsertedRecordsCarrySlot) record.set_slot(regs[f].slot());
    record.set_index(cause);
    record.set_sequence(sequence);
    record.set_body_word(0, word0);
    record.set_body_word(1, word1);
    return record;
  }

  void insert(unsigned f, const Record& record) {
    OutItem item;
    item.record = record;
    feeds[f].out.push_back(item);
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)
      ++feed_counts[f][PFH_CNT_GAPS];
    if (record.kind() == PFH_KIND_ERROR) ++feed_counts[f][PFH_CNT_ERRORS];
  }

  void gap_record(unsigned f, const Gap& gap, unsigned cause) {
    unsigned kind = gap.published ? PFH_KIND_ABANDON : PFH_KIND_GAP;
    insert(f, inserted_record(f, kind, cause, gap.start, gap.start, gap.end - gap.start));
  }

  // Release a record, noting the bank it holds until it leaves the block
  void release(unsigned f, const Record& record, const Departure& departure = Departure{}) {
    records[f].push_back(record);
    if (!follow_output) return;
    ++released_count[f];
    if (departed_ahead[f] > 0) {
      --departed_ahead[f];
      return;
    }
    departing[f].push_back(departure);
  }

  void record_left(unsigned f) {
    if (departing[f].empty())
      ++departed_ahead[f];
    else
      departing[f].pop_front();
    ++departed_count[f];
    FeedState& fs = feeds[f];
    if (redecision_open[f] && departed_count[f] >= redecision_until[f]) {
      redecision_open[f] = false;
      redecision_settled[f] = now() + 1 + kDecisionSlack;
    }

    // An open end is taken at the latest when the packet's last record leaves
    if (!fs.out.empty() && fs.out.front().ending && departed_count[f] >= fs.out.front().ends_by) {
      take_end(f);
      flush(f);
    }
    take_early_end(f);
  }

  // A packet has ended by the departure of its last record, which can come
  // before its last beat when a framing fault ends it early. The head packet
  // is then framed at once, so that a packet decided after that departure
  // is not queued behind it. Only a packet that gives units back is taken,
  // because any other end leaves the same records at its last beat.
  void take_early_end(unsigned f) {
    FeedState& fs = feeds[f];
    if (fs.out.empty() || !fs.out.front().is_packet || fs.out.front().ending) return;
    const OutItem& item = fs.out.front();
    if (!before(now(), item.ready) || item.packet->frame_error) return;
    FrameResult dry = frame(f, item, true);
    if (!dry.give_back || departed_count[f] < released_count[f] + dry.records) return;
    resolve_head(f);
    flush(f);
  }

  void clear_departures(unsigned f) {
    departing[f].clear();
    departed_ahead[f] = 0;
    released_count[f] = 0;
    departed_count[f] = 0;
    redecision_open[f] = false;
    redecision_settled[f] = 0;
  }

  // A deferred copy's verdict may still be pending in the block
  bool redecision_pending(unsigned f) const {
    return redecision_open[f] || now() < redecision_settled[f];
  }

  // Blocks of drained packets, and of packets the block may have stored behind
  // a drain, that the block may not have read out yet. Such a packet's blocks
  // are free at the latest when its last record leaves.
  unsigned draining_blocks(unsigned f) const {
    std::set<uint64_t> packets;
    unsigned blocks = 0;
    for (const OutItem& item : feeds[f].out) {
      if (item.is_packet && (item.drained || item.stored) && packets.insert(item.packet->id).second)
        blocks += item.packet->blocks;
    }
    for (const Departure& departure : departing[f]) {
      if (departure.drained && packets.insert(departure.packet).second) blocks += departure.blocks;
    }
    return blocks;
  }

  // A drain of the feed may be under way from the action that queues stored
  // packets until the last of them has ended, and it has ended at the latest
  // when its last record leaves. A packet stored behind the drain, or a stored
  // fill of a published gap, extends it until its own end. The ports show
  // neither point, so the model takes a drain as possible while a drained or
  // possibly stored packet of the feed is in flight or has records out.
  bool drain_may_be_under_way(unsigned f) const {
    if (!follow_output) return false;
    for (const OutItem& item : feeds[f].out) {
      if (item.is_packet && (item.drained || item.stored)) return true;
    }
    for (const Departure& departure : departing[f]) {
      if (departure.drained) return true;
    }
    return false;
  }

  // Whether the block may store a packet of its run behind a drain. It must
  // fit in the quota with the blocks certainly held, and it must have fully
  // arrived at the block's decision, which follows the model's by up to
  // kDecisionSlack cycles, or find at least DRAIN_THRESHOLD blocks of the
  // feed held, counting every block the drain may not have read out.
  bool may_store_behind_drain(unsigned f, const Packet& packet) const {
    if (!drain_may_be_under_way(f)) return false;
    const FeedRegs& r = regs[f];
    unsigned held = this->held(f);
    if (held + packet.blocks > r.quota) return false;
    bool arrived = packet.last_cycle <= now() + kDecisionSlack;
    return arrived || held + draining_blocks(f) >= r.drain_threshold;
  }

  // A packet with a frame error that the block may store behind a drain is
  // lost when stored and releases its first messages when emitted. The model
  // takes the block's choice from whether any record of the packet left.
  bool stored_behind_drain(unsigned f, Packet& packet) {
    if (packet.stored_in_drain) return true;
    if (!packet.frame_error || !may_store_behind_drain(f, packet)) return false;
    if (!seen_known) {
      warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) +
           " with a frame error decided while a drain may be under way, taken as emitted");
      return false;
    }
    packet.stored_in_drain = !seen_packets.count({packet.source, packet.tod});
    return packet.stored_in_drain;
  }

  void flush(unsigned f) {
    FeedState& fs = feeds[f];
    while (!fs.out.empty() && !fs.out.front().is_packet) {
      release(f, fs.out.front().record);
      fs.out.pop_front();
    }
  }

  // Classify units
  Segment segment(const FeedState& fs, uint64_t unit) const {
    Segment seg;
    uint64_t end = unit + (uint64_t(1) << 62);

    auto abandoned = fs.abandoned.upper_bound(unit);
    if (abandoned != fs.abandoned.begin()) {
      auto previous = std::prev(abandoned);
      if (before(unit, previous->second)) {
        seg.kind = Segment::abandoned;
        seg.end = previous->second;
        return seg;
      }
    }
    if (abandoned != fs.abandoned.end()) end = serial_min(end, abandoned->first);

    for (size_t i = 0; i < fs.gaps.size(); ++i) {
      const Gap& gap = fs.gaps[i];
      if (!before(unit, gap.start) && before(unit, gap.end) && gap.named) {
        seg.kind = Segment::abandoned;
        seg.end = serial_min(gap.end, end);
        return seg;
      }
      if (!before(unit, gap.start) && before(unit, gap.end)) {
        seg.kind = Segment::gap;
        seg.gap_index = int(i);
        seg.end = serial_min(gap.end, end);
        return seg;
      }
      if (before(unit, gap.start)) end = serial_min(end, gap.start);
    }

    auto held = fs.held.upper_bound(unit);
    if (held != fs.held.begin()) {
      auto previous = std::prev(held);
      if (before(unit, previous->second.end)) {
        seg.kind = Segment::held;
        seg.end = previous->second.end;
        return seg;
      }
    }
    if (held != fs.held.end()) end = serial_min(end, held->first);

    // End a stretch at or past P where units start to precede P, or the start
    // of the gap whose in-order fill is in flight
    const OutItem* fill = gap_fill(fs);
    if (before(unit, fs.next))
      end = serial_min(end, fs.next);
    else if (fill && before(unit, fill->first))
      end = serial_min(end, fs.next + kHalfRange);
    else
      end = serial_min(end, (fill ? fill->first : fs.next) + kHalfRange);
    seg.end = end;
    return seg;
  }

  // The in-order fill in flight that closes the oldest gap, if any
  const OutItem* gap_fill(const FeedState& fs) const {
    for (const OutItem& item : fs.out)
      if (item.is_packet && item.fills_gap) return &item;
    return nullptr;
  }

  // Half the range is measured from P, or from the start of a gap whose fill
  // is still in flight, because the gap closes only when the fill ends
  bool ahead_of_next(const FeedState& fs, uint64_t unit) const {
    if (before(unit, fs.next)) return false;
    const OutItem* fill = gap_fill(fs);
    return !fill || !before(unit, fill->first);
  }

  // Units that precede P and lie in no gap count as emitted
  bool useful(const FeedState& fs, uint64_t unit, const Segment& seg) const {
    if (seg.kind == Segment::gap) return true;
    return seg.kind == Segment::none && ahead_of_next(fs, unit);
  }

  Run find_run(const FeedState& fs, uint64_t from, uint64_t limit) const {
    Run run;
    uint64_t unit = from;
    while (before(unit, limit)) {
      Segment seg = segment(fs, unit);
      if (useful(fs, unit, seg)) {
        run.found = true;
        run.start = unit;
        run.end = serial_min(seg.end, limit);
        run.gap_index = seg.gap_index;
        return run;
      }
      unit = seg.end;
    }
    return run;
  }

  // Merge abandoned ranges, and remember the range of each of the last records that abandoned units
  void abandon_units(FeedState& fs, uint64_t start, uint64_t end) {
    if (!before(start, end)) return;
    fs.remembered.push_back({start, end});
    if (fs.remembered.size() > kRememberedRanges) fs.remembered.pop_front();
    fs.abandoned[start] = end;
    auto it = fs.abandoned.find(start);
    if (it != fs.abandoned.begin()) {
      auto previous = std::prev(it);
      if (!before(previous->second, start)) {
        previous->second = serial_max(previous->second, it->second);
        fs.abandoned.erase(it);
        it = previous;
      }
    }
    auto following = std::next(it);
    while (following != fs.abandoned.end() && !before(it->second, following->first)) {
      it->second = serial_max(it->second, following->second);
      following = fs.abandoned.erase(following);
    }
  }

  // Keep the gap table
  void sort_gaps(FeedState& fs) {
    std::sort(fs.gaps.begin(), fs.gaps.end(),
              [](const Gap& a, const Gap& b) { return before(a.start, b.start); });
  }

  void add_gap(unsigned f, uint64_t start, uint64_t end, bool published, const OutItem* rejoined = nullptr) {
    FeedState& fs = feeds[f];
    Gap gap;
    gap.start = start;
    gap.end = end;
    gap.published = published;
    uint64_t opened = gap_opened_at == kNever ? now() : gap_opened_at;
    gap.hold_at = opened + regs[f].hold;
    gap.abandon_at = opened + regs[f].abandon;
    if (gap.hold_at < now())
      warn("feed " + std::to_string(f) + " gap of a pending session passed its hold deadline before the change ended");
    if (rejoined) {
      gap.hold_at = rejoined->hold_at;
      gap.abandon_at = rejoined->abandon_at;
    }
    gap.order = ++fs.gap_order;
    fs.gaps.push_back(gap);
    sort_gaps(fs);
    enforce_table(f);
  }

  void enforce_table(unsigned f) {
    FeedState& fs = feeds[f];
    while (fs.gaps.size() > kMaxGaps) {
      size_t oldest = 0;
      for (size_t i = 1; i < fs.gaps.size(); ++i) {
        if (fs.gaps[i].order < fs.gaps[oldest].order) oldest = i;
      }
      Gap gap = fs.gaps[oldest];
      gap_record(f, gap, PFH_CAUSE_TABLE_FULL);
      abandon_units(fs, gap.start, gap.end);
      fs.gaps.erase(fs.gaps.begin() + long(oldest));
      settle(f);
    }
  }

  void split_gap(unsigned f, int index, uint64_t start, uint64_t end) {
    FeedState& fs = feeds[f];
    Gap gap = fs.gaps[size_t(index)];
    bool left = before(gap.start, start);
    bool right = before(end, gap.end);
    if (!left && !right) {
      fs.gaps.erase(fs.gaps.begin() + index);
    } else if (left && !right) {
      fs.gaps[size_t(index)].end = start;
    } else if (!left && right) {
      fs.gaps[size_t(index)].start = end;
    } else {
      fs.gaps[size_t(index)].end = start;
      Gap upper = gap;
      upper.start = end;
      fs.gaps.push_back(upper);
      sort_gaps(fs);
      enforce_table(f);
    }
  }

  // Open a gap for every missing stretch between from and to that no gap covers
  void open_missing_gaps(unsigned f, uint64_t from, uint64_t to, const OutItem* rejoined = nullptr) {
    FeedState& fs = feeds[f];
    std::vector<std::pair<uint64_t, uint64_t>> stretches;
    uint64_t unit = from;
    while (before(unit, to)) {
      Segment seg = segment(fs, unit);
      uint64_t end = serial_min(seg.end, to);
      // Join a stretch to the one before it, because segments stop every 2^62 units
      if (seg.kind == Segment::none && ahead_of_next(fs, unit)) {
        if (!stretches.empty() && stretches.back().second == unit)
          stretches.back().second = end;
        else
          stretches.push_back({unit, end});
      }
      unit = end;
    }
    for (const auto& stretch : stretches) add_gap(f, stretch.first, stretch.second, false, rejoined);
  }

  // Place units given back by a packet that ended short
  void open_given_back(unsigned f, uint64_t from, uint64_t to, const OutItem* rejoined) {
    FeedState& fs = feeds[f];
    if (!rejoined && fs.gaps.size() >= kMaxGaps) join_full_table(f, from, to);
    open_missing_gaps(f, from, to, rejoined);
  }

  // With 16 entries the first missing stretch joins the oldest gap that is not published and
  // takes its deadlines. Clear its request so that a hold deadline already passed acts again at
  // once and the request covers the joined units.
  void join_full_table(unsigned f, uint64_t from, uint64_t to) {
    FeedState& fs = feeds[f];
    uint64_t unit = from;
    while (before(unit, to)) {
      Segment seg = segment(fs, unit);
      if (seg.kind == Segment::none && ahead_of_next(fs, unit)) break;
      unit = serial_min(seg.end, to);
    }
    if (!before(unit, to)) return;
    uint64_t stretch_end = serial_min(segment(fs, unit).end, to);

    for (Gap& gap : fs.gaps) {
      if (gap.published) continue;
      if (gap.start != stretch_end) break;
      gap.start = unit;
      gap.requested = false;
      return;
    }
    warn("feed " + std::to_string(f) + " units given back at " + std::to_string(unit) +
         " with 16 gaps open lie apart from the oldest gap that is not published, so the 17th gap rule is applied");
  }

  // Drain what lies in order at P
  // An in-order fill that closes the oldest gap is in flight, so the gap is still being filled
  bool filling(const FeedState& fs) const { return gap_fill(fs) != nullptr; }

  void settle(unsigned f) {
    FeedState& fs = feeds[f];
    // The held run behind a gap drains only once the fill that closes it has ended
    if (filling(fs)) return;
    for (;;) {
      auto held = fs.held.find(fs.next);
      if (held != fs.held.end()) {
        PacketPtr packet = held->second.packet;
        uint64_t end = held->second.end;
        fs.held.erase(held);
        release_run(fs, packet);
        emit_item(f, packet, fs.next, end, false, now());
        fs.out.back().drained = true;
        fs.emitted.back().drained = true;
        fs.next = end;
        continue;
      }
      bool moved = false;
      for (const Gap& gap : fs.gaps) {
        if (gap.published && gap.start == fs.next) {
          fs.next = gap.end;
          moved = true;
          break;
        }
      }
      if (moved) continue;
      auto abandoned = fs.abandoned.upper_bound(fs.next);
      if (abandoned != fs.abandoned.begin()) {
        auto previous = std::prev(abandoned);
        if (before(fs.next, previous->second)) {
          fs.next = previous->second;
          continue;
        }
      }
      break;
    }
  }

  void release_run(FeedState& fs, const PacketPtr& packet) {
    if (--packet->held_runs == 0 && packet->holds_blocks) {
      fs.held_blocks -= packet->blocks;
      packet->holds_blocks = false;
    }
  }

  void emit_item(unsigned f, const PacketPtr& packet, uint64_t first, uint64_t end,
                 bool out_of_order, uint64_t ready, const Gap* filled = nullptr) {
    OutItem item;
    if (filled) {
      item.fills_gap = true;
      item.hold_at = filled->hold_at;
      item.abandon_at = filled->abandon_at;
    }
    item.is_packet = true;
    item.packet = packet;
    item.first = first;
    item.end = end;
    item.out_of_order = out_of_order;
    item.slot = regs[f].slot();
    item.bank = (bank_active >> item.slot) & 1u;
    item.ready = std::max(ready, now());
    item.engine_from = range_done_cycle(f, *packet, first, end);
    feeds[f].out.push_back(item);
    note_emitted(f, item);
    feeds[f].placed.insert({packet->source, packet->tod});
  }

  // Cycle of the beat holding the last byte of the range's last message. A
  // message's engine run can read any of its bytes, so it cannot complete
  // earlier. A range that does not frame cleanly takes the packet's last beat.
  uint64_t range_done_cycle(unsigned f, const Packet& packet, uint64_t first, uint64_t end) const {
    const FeedRegs& r = regs[f];
    const std::vector<uint8_t>& payload = packet.payload;
    size_t position = r.hdr_len();
    size_t done = 0;
    for (uint64_t index = 0; index < packet.count && !r.per_packet(); ++index) {
      uint64_t unit = packet.first + index;
      if (!before(unit, end)) break;
      int64_t length = r.len_adjust();
      if (r.len_width() != PFH_LEN_FIXED) {
        static const unsigned widths[] = {0, 1, 2, 4};
        unsigned width = widths[r.len_width()];
        if (position + r.len_offset() + width > payload.size()) return packet.last_cycle;
        length = int64_t(read_field(payload, position + r.len_offset(), width, r.len_big_endian())) +
                 int8_t(uint8_t(r.len_adjust()));
      }
      if (length <= 0 || position + size_t(length) > payload.size()) return packet.last_cycle;
      position += size_t(length);
      if (!before(unit, first)) done = position;
    }
    if (done == 0 || packet.frame_error) return packet.last_cycle;
    size_t beat = (packet.payload_offset + done - 1) / 8;
    return beat < packet.beat_cycle.size() ? std::min(packet.beat_cycle[beat], packet.last_cycle) : packet.last_cycle;
  }

  // A bank stays busy until the last message of its packets completes. That
  // happens no earlier than the message's last byte and no later than its
  // record leaving the block. Between the two the bank's state is unknown.
  // Without the record departures the model takes kRaceGuard cycles after
  // the packet's end instead.
  bool bank_busy(unsigned slot, unsigned bank) const {
    for (const FeedState& fs : feeds) {
      for (const OutItem& item : fs.out) {
        if (item.is_packet && item.slot == slot && item.bank == bank && now() < item.engine_from) return true;
      }
    }
    return false;
  }

  bool bank_settling(unsigned slot, unsigned bank) const {
    if (bank_busy(slot, bank)) return false;
    if (now() < bank_settle[slot][bank]) return true;
    for (unsigned f = 0; f < build.feeds; ++f) {
      for (const OutItem& item : feeds[f].out) {
        if (item.is_packet && item.slot == slot && item.bank == bank) return true;
      }
      for (const Departure& departure : departing[f]) {
        if (departure.uses_bank && departure.slot == slot && departure.bank == bank) return true;
      }
    }
    return false;
  }

  unsigned shadow_bank(unsigned slot) const { return ((bank_active >> slot) & 1u) ^ 1u; }

  uint32_t busy_mask() const {
    uint32_t mask = 0;
    for (unsigned s = 0; s < PFH_PROTO_SLOTS; ++s) {
      if (bank_busy(s, shadow_bank(s)) || bank_settling(s, shadow_bank(s))) mask |= 1u << s;
    }
    return mask;
  }

  uint32_t settling_mask() const {
    uint32_t mask = 0;
    for (unsigned s = 0; s < PFH_PROTO_SLOTS; ++s) {
      if (bank_settling(s, shadow_bank(s))) mask |= 1u << s;
    }
    return mask;
  }

  // Writes whose response depends on when a settling bank frees
  bool write_predictable(uint32_t addr, uint32_t data) const {
    Address a = decode_address(addr);
    switch (a.reg) {
      case Reg::bank_swap: {
        uint32_t slots = data & 0xFFu;
        return (busy_mask() & slots & ~settling_mask()) != 0 || (settling_mask() & slots) == 0;
      }
      case Reg::jump:
        return !bank_settling(a.index, shadow_bank(a.index));
      case Reg::microcode:
        return !bank_settling(a.index, shadow_bank(a.index));
      case Reg::feed:
        return a.sub != kFeedCtrl || !(data & PFH_FEED_CTRL_ENABLE) || !flushing(a.index) ||
               regs[a.index].enabled();
      default:
        return true;
    }
  }

  // Decode the application header
  void decode(unsigned f, Packet& packet) {
    const FeedRegs& r = regs[f];
    const std::vector<uint8_t>& payload = packet.payload;
    packet.decoded = true;
    unsigned hdr_len = r.hdr_len();
    if (payload.empty() || payload.size() < hdr_len) {
      packet.malformed = true;
      return;
    }
    auto field = [&](uint32_t reg, uint64_t& value, bool& wide) {
      unsigned offset = reg & 0x3Fu;
      wide = (reg >> 8) & 1u;
      unsigned width = wide ? 8 : 4;
      if (offset + width > payload.size()) return false;
      value = read_field(payload, offset, width, (reg >> 9) & 1u);
      return true;
    };
    bool wide = false;
    if ((r.hdr_session >> 10) & 1u) {
      if (!field(r.hdr_session, packet.session_id, wide)) packet.malformed = true;
      if (choice::kSessionIdIs32Bits) packet.session_id &= 0xFFFFFFFFu;
    }
    if (!field(r.hdr_seq, packet.raw_sequence, packet.wide_sequence)) packet.malformed = true;
    if (!field(r.hdr_count, packet.count, wide)) packet.malformed = true;
    if (packet.malformed) return;
    if (packet.count > 0xFFFFFFFFull) {
      packet.malformed = true;
      return;
    }
    uint64_t room = payload.size() - hdr_len;
    if (packet.count * r.min_message() > room) {
      packet.malformed = true;
      return;
    }
    packet.blocks = unsigned((kStoreHeaderBytes + payload.size() + kBlockBytes - 1) / kBlockBytes);
  }

  // First unit of a session when FIRST_SEEN is set
  uint64_t first_seen_unit(const Packet& packet, const FeedRegs& r) const {
    if (packet.wide_sequence || choice::kFirstSeenExtendsAgainstFirstSeq)
      return extend(packet, r.first_sequence());
    return packet.raw_sequence & 0xFFFFFFFFu;
  }

  uint64_t extend(const Packet& packet, uint64_t reference) const {
    if (packet.wide_sequence) return packet.raw_sequence;
    int32_t delta = int32_t(uint32_t(packet.raw_sequence) - uint32_t(reference));
    return reference + uint64_t(int64_t(delta));
  }

  // Count events
  void count(unsigned f, const Packet& packet, unsigned k) {
    ++feed_counts[f][k];
    ++source_counts[packet.source][k];
    if (k != PFH_CNT_DUPLICATES && k != PFH_CNT_LATE) return;

    // Note old-session drops near a session end
    FeedState& fs = feeds[f];
    bool open = fs.window_from != kNever && packet.session_id == fs.window_session;
    if (open && now() >= fs.window_from && (fs.window_to == kNever || now() <= fs.window_to)) {
      count_either(f, packet.source, k);
    } else if (fs.changing && packet.session_id == fs.session) {
      while (!fs.recent_drops.empty() && fs.recent_drops.front().first + kDecisionSlack < now())
        fs.recent_drops.pop_front();
      fs.recent_drops.push_back({now(), {packet.source, k}});
    }
  }

  void count_either(unsigned f, unsigned source, unsigned k) {
    ++feed_either[f][k];
    ++source_either[source][k];
  }

  // Open the window of a session end that falls due now, from cycle from.
  // The block's end falls due up to kDeadlineSlack cycles after the model's,
  // and a copy decided up to kDecisionSlack cycles before can be late in the
  // block. Outside the window an old-session copy is decided as the model's
  // end gives, because from the cycle the end falls due the old session's
  // packets are decided as if it had acted, however long it waits.
  void open_window(unsigned f, uint64_t from) {
    FeedState& fs = feeds[f];
    if (fs.window_from != kNever && fs.window_session == fs.session) return;
    fs.window_session = fs.session;
    fs.window_from = from;
    fs.window_to = now() + 1 + kDeadlineSlack;
    for (const auto& drop : fs.recent_drops)
      if (drop.first >= from) count_either(f, drop.second.first, drop.second.second);
    fs.recent_drops.clear();
  }

  void accept(unsigned f, Packet& packet) {
    if (packet.accepted) return;
    packet.accepted = true;
    if (packet.source == kSourceRecovery) ++feed_counts[f][PFH_CNT_RECOVERED];
  }

  bool in_remembered_range(const FeedState& fs, const Packet& packet) const {
    uint64_t end = packet.first + packet.units;
    for (const auto& range : fs.remembered) {
      if (before(range.first, end) && before(packet.first, range.second)) return true;
    }
    for (const Gap& gap : fs.gaps) {
      if (gap.named && before(gap.start, end) && before(packet.first, gap.end)) return true;
    }
    return false;
  }

  // Overlapped units of drained packets and out-of-order emits count as emitted while no in-order
  // cut-through packet is in flight
  bool overlaps_unresolved(const FeedState& fs, const Packet& packet) const {
    uint64_t end = packet.first + packet.units;
    bool overlaps = false;
    bool cut_through = false;
    for (const OutItem& item : fs.out) {
      if (!item.is_packet || item.packet.get() == &packet) continue;
      if (before(item.first, end) && before(packet.first, item.end)) overlaps = true;
      if (!item.drained && !item.out_of_order) cut_through = true;
    }
    return overlaps && cut_through;
  }

  bool within_high_water(unsigned f, unsigned held) const {
    const FeedRegs& r = regs[f];
    uint64_t total = uint64_t(held) + r.high_water;
    return choice::kHighWaterInclusive ? total >= r.quota : total > r.quota;
  }

  void schedule(const PacketPtr& packet, uint64_t cycle, bool last_byte) {
    events.push(DecisionEvent{cycle, packet->source, packet->id, last_byte, packet});
    if (last_byte && packet->feed < build.feeds) feeds[packet->feed].blockers[packet->id] = packet;
  }

  // Decide in header order, one packet at a time
  void take_decision(const DecisionEvent& event) {
    unsigned f = event.packet->feed;
    FeedState& fs = feeds[f];
    if (!event.last_byte && event.packet->yielded) {
      end_yield(f, event.packet);
      pump(f);
      return;
    }
    if (!event.last_byte) {
      fs.waiting.push_back(event.packet);
      pump(f);
      take_fill_end_when_placed(f);
      return;
    }
    end_before(f, *event.packet);
    fs.blockers.erase(event.packet->id);
    warn_if_racing(f, *event.packet);
    decide(f, event.packet, true);
    pump(f);
    take_fill_end_when_placed(f);
  }

  bool source_deferred(const FeedState& fs, unsigned source) const {
    for (const PacketPtr& packet : fs.deferred) {
      if (packet->source == source) return true;
    }
    for (const PacketPtr& packet : fs.yielding) {
      if (packet->source == source) return true;
    }
    return false;
  }

  // Header order, lower source first within a cycle
  static bool header_before(const Packet& a, const Packet& b) {
    if (a.header_cycle != b.header_cycle) return a.header_cycle < b.header_cycle;
    if (a.source != b.source) return a.source < b.source;
    return a.id < b.id;
  }

  bool held_by_tail_wait(const FeedState& fs, const Packet& packet) const {
    for (const auto& blocker : fs.blockers) {
      if (header_before(*blocker.second, packet)) return true;
    }
    return false;
  }

  // Decide waiting packets whose source has nothing earlier undecided, in header order
  void pump(unsigned f) {
    FeedState& fs = feeds[f];
    release_yields(f);
    std::set<unsigned> held_sources;
    for (auto it = fs.waiting.begin(); it != fs.waiting.end();) {
      PacketPtr packet = *it;
      if (held_by_tail_wait(fs, *packet)) break;
      if (held_sources.count(packet->source) || source_deferred(fs, packet->source)) {
        held_sources.insert(packet->source);
        ++it;
        continue;
      }
      // Taking a short end decides the waiting packets again from the start
      if (end_before(f, *packet)) return;

      // Act on a deadline first where the block placed its record ahead of this late decision
      for (Deadline deadline = next_deadline(f); deadline_first(f, deadline); deadline = next_deadline(f)) {
        claim_seen_record(f, deadline);
        run_deadline(f, deadline);
        take_fill_end_when_placed(f);
      }
      size_t position = size_t(it - fs.waiting.begin());
      fs.waiting.erase(it);
      warn_if_racing(f, *packet);
      decide(f, packet, false, true);
      release_yields(f);
      it = fs.waiting.begin() + long(position);
    }
  }

  // Decision order of copies where the specification leaves it free
  //
  // A packet X that the block may keep undecided lets a copy Y of its first
  // useful unit from another source go first, when the block's records show
  // Y's copy of that unit and no record of X ahead of Y's. X may be kept
  // undecided while it may be deferred (an overlapped packet and an in-order
  // cut-through packet of the feed may not have ended at its header), while
  // its source may hold four verdicts not carried out, or while an earlier
  // packet of its source may be kept undecided in these ways. A packet has
  // ended at the latest when its last record leaves, and its verdicts are
  // carried out by then. A packet without a record has its verdict carried
  // out by the time the next packet of its source with a record has ended,
  // because a source carries out its verdicts in order. X then waits, holding
  // back its own source, until Y is decided or the bound has passed.
  void note_arrival(const PacketPtr& packet) {
    std::deque<PacketPtr>& queue = arrivals[packet->source];
    queue.push_back(packet);
    if (queue.size() > kArrivalsKept) queue.pop_front();
    by_copy[{packet->source, packet->tod}] = packet;
  }

  void note_emitted(unsigned f, const OutItem& item) {
    std::deque<EmittedRun>& runs = feeds[f].emitted;
    runs.push_back(EmittedRun{item.packet, item.first, item.end, item.drained, item.out_of_order});
    if (runs.size() > kEmittedKept) runs.pop_front();
  }

  const CopySeen* copy_seen(unsigned source, uint64_t time) const {
    auto found = copies_seen.find({source, time});
    return found == copies_seen.end() ? nullptr : &found->second;
  }

  // Latest cycle by which the packet's verdicts have been carried out
  uint64_t carried_out_by(const Packet& packet) const {
    auto next = copies_seen.lower_bound({packet.source, packet.tod});
    if (next == copies_seen.end() || next->first.first != packet.source) return kNever;
    return next->second.last_left;
  }

  uint64_t order_free_until(unsigned f, const Packet& packet, bool deferral = true) const {
    if (!copies_known) return 0;
    const FeedState& fs = feeds[f];
    uint64_t header = packet.header_cycle;
    uint64_t until = 0;

    // Check for a deferral the block may make
    uint64_t end = packet.first + packet.units;
    bool cut_through = false;
    uint64_t overlapped = 0;
    for (const EmittedRun& run : fs.emitted) {
      if (run.packet.get() == &packet) continue;
      const CopySeen* seen = copy_seen(run.packet->source, run.packet->tod);
      if (!seen || seen->last_left < header) continue;
      if (!run.drained && !run.out_of_order) cut_through = true;
      if (before(run.first, end) && before(packet.first, run.end))
        overlapped = std::max(overlapped, seen->last_left + kDecisionSlack);
    }
    if (cut_through && deferral) until = std::max(until, overlapped);

    // Check for four verdicts of the source that may not be carried out
    std::vector<uint64_t> pending;
    for (const PacketPtr& earlier : arrivals[packet.source]) {
      if (earlier->id >= packet.id) break;
      uint64_t by = carried_out_by(*earlier);
      if (by >= header) pending.push_back(by);
    }
    if (pending.size() >= kVerdictQueue) {
      std::sort(pending.begin(), pending.end(), std::greater<uint64_t>());
      uint64_t room = pending[kVerdictQueue - 1];
      until = std::max(until, room == kNever ? kNever : room + kDecisionSlack);
    }

    // Check for an earlier packet of the source that may still wait
    if (source_free_until[packet.source] >= header) until = std::max(until, source_free_until[packet.source]);
    return until >= header ? until : 0;
  }

  bool yields_to_copy(unsigned f, const PacketPtr& pointer) {
    FeedState& fs = feeds[f];
    Packet& packet = *pointer;
    if (!copies_known || packet.yielded || packet.free_until == 0 || packet.free_until < now()) return false;

    // A packet with a frame error that waits for its last byte is lost, which
    // leaves the same records in header order, so it never waits for a copy
    if (packet.frame_error) return false;
    Run run = find_run(fs, packet.resume, packet.first + packet.units);
    if (!run.found) return false;
    return yields_to_copy_of(f, pointer, run.start);
  }

  // A packet of a new session is never deferred, but its source can hold four verdicts
  // Keep this bound off the packet unless it waits, because once the change has ended at its
  // decision the packet can still be deferred as a packet of the current session
  bool yields_in_change(unsigned f, const PacketPtr& pointer, uint64_t first) {
    Packet& packet = *pointer;
    if (!copies_known || packet.yielded || packet.frame_error) return false;
    uint64_t until = order_free_until(f, packet, false);
    uint64_t& source_until = source_free_until[packet.source];
    source_until = std::max(source_until, until);
    if (until == 0 || until < now()) return false;
    uint64_t kept = packet.free_until;
    packet.free_until = until;
    if (yields_to_copy_of(f, pointer, first)) return true;
    packet.free_until = kept;
    return false;
  }

  // Wait for the copy of the unit that the block took first
  bool yields_to_copy_of(unsigned f, const PacketPtr& pointer, uint64_t unit) {
    FeedState& fs = feeds[f];
    Packet& packet = *pointer;
    auto copies = unit_copies.find({f, unit});
    if (copies == unit_copies.end()) return false;
    const std::pair<unsigned, uint64_t> own{packet.source, packet.tod};
    for (const auto& copy : copies->second) {
      if (copy == own) return false;
    }
    const CopySeen* own_seen = copy_seen(packet.source, packet.tod);
    for (const auto& copy : copies->second) {
      if (copy.first == packet.source) continue;
      const CopySeen* other = copy_seen(copy.first, copy.second);
      if (own_seen && own_seen->first < other->first) continue;

      // Take only a copy whose header has completed within the bound
      auto found = by_copy.find(copy);
      if (found == by_copy.end() || found->second->feed != f || packet.free_until < found->second->header_cycle)
        continue;
      if (copy_settled(f, copy)) continue;

      // Wait for the copy, at the latest until the bound or the copy's first record
      packet.yielded = true;
      packet.yielding = true;
      packet.yields_to = copy;
      fs.yielding.push_back(pointer);
      uint64_t wake = std::min(packet.free_until, std::max(other->first_left, now()));
      events.push(DecisionEvent{wake + 1, packet.source, packet.id, false, pointer});
      warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) + " from source " +
           std::to_string(packet.source) + " waits for the copy of unit " + std::to_string(unit) +
           " from source " + std::to_string(copy.first) + " that the block took first, free until cycle " +
           (packet.free_until == kNever ? std::string("unbounded") : std::to_string(packet.free_until)));
      return true;
    }
    return false;
  }

  // A fill of the oldest gap ends when the tracker takes its end report,
  // after its last byte has been read, and the held run behind the gap drains
  // from then on. An out-of-order fill whose header completed before that end
  // may still be decided after it, within the decision bound, and is then
  // placed behind the drained run. Where the block's records show the first
  // drained packet ahead of this fill, the fill waits for the end, holding
  // back its own source, at the latest until the bound.
  bool waits_for_fill_end(unsigned f, const PacketPtr& pointer) {
    FeedState& fs = feeds[f];
    Packet& packet = *pointer;
    if (!seen_known || packet.yielded || packet.accepted) return false;
    auto held = fs.held.find(fs.next);
    if (held == fs.held.end()) return false;
    const OutItem* fill = nullptr;
    for (const OutItem& item : fs.out) {
      if (item.is_packet && item.fills_gap) fill = &item;
    }
    uint64_t bound = packet.header_cycle + kDecisionSlack;
    if (!fill || fill->ready > bound || bound < now()) return false;
    auto own = first_record.find({packet.source, packet.tod});
    const Packet& drained = *held->second.packet;
    auto ahead = first_record.find({drained.source, drained.tod});
    if (own == first_record.end() || ahead == first_record.end() || ahead->second.second > own->second.second)
      return false;

    packet.yielded = true;
    packet.yielding = true;
    packet.waits_fill_end = true;
    fs.yielding.push_back(pointer);
    events.push(DecisionEvent{bound + 1, packet.source, packet.id, false, pointer});
    warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) + " from source " +
         std::to_string(packet.source) + " waits for the end of the fill of unit " + std::to_string(fill->first) +
         ", as the block placed the drained run first");
    return true;
  }

  // A packet X that the block may keep undecided likewise lets a packet Y of
  // the feed from another source go first, when Y's header completed after
  // X's and within the bound, and the block's records show Y's first record
  // ahead of X's. Y need not hold any unit of X. Only a run that starts at P
  // or fills a published gap has its records placed at its decision, so only
  // then does the block's output show the order of the decisions.
  bool yields_to_later(unsigned f, const PacketPtr& pointer) {
    FeedState& fs = feeds[f];
    Packet& packet = *pointer;
    if (!copies_known || packet.yielded || packet.free_until == 0 || packet.free_until < now()) return false;
    if (packet.frame_error) return false;
    const CopySeen* own_seen = copy_seen(packet.source, packet.tod);
    if (!own_seen) return false;
    Run run = find_run(fs, packet.resume, packet.first + packet.units);
    if (!run.found) return false;
    bool published = run.gap_index >= 0 && fs.gaps[size_t(run.gap_index)].published;
    if (run.start != fs.next && !published) return false;

    // Take the later packet whose first record leaves first
    const Packet* ahead = nullptr;
    const CopySeen* ahead_seen = nullptr;
    for (unsigned source = 0; source < kSources; ++source) {
      if (source == packet.source) continue;
      for (const PacketPtr& other : arrivals[source]) {
        if (other->feed != f || !before(packet.header_cycle, other->header_cycle) ||
            packet.free_until < other->header_cycle)
          continue;
        const CopySeen* seen = copy_seen(other->source, other->tod);
        if (!seen || seen->first > own_seen->first || (ahead_seen && seen->first > ahead_seen->first)) continue;
        if (copy_settled(f, {other->source, other->tod})) continue;
        ahead = other.get();
        ahead_seen = seen;
      }
    }
    if (!ahead) return false;

    // Wait for it, at the latest until the bound or its first record
    packet.yielded = true;
    packet.yielding = true;
    packet.yields_to = {ahead->source, ahead->tod};
    fs.yielding.push_back(pointer);
    uint64_t wake = std::min(packet.free_until, std::max(ahead_seen->first_left, now()));
    events.push(DecisionEvent{wake + 1, packet.source, packet.id, false, pointer});
    warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) + " from source " +
         std::to_string(packet.source) + " waits for packet " + std::to_string(ahead->id) + " from source " +
         std::to_string(ahead->source) + " that the block took first, free until cycle " +
         (packet.free_until == kNever ? std::string("unbounded") : std::to_string(packet.free_until)));
    return true;
  }

  // The copy has been decided, and is neither deferred nor waiting
  bool copy_settled(unsigned f, const std::pair<unsigned, uint64_t>& copy) const {
    auto found = by_copy.find(copy);
    if (found == by_copy.end()) return false;
    const Packet& other = *found->second;
    return other.counted && !other.deferred && !other.yielding && !feeds[f].blockers.count(other.id);
  }

  void end_yield(unsigned f, const PacketPtr& packet) {
    FeedState& fs = feeds[f];
    if (!packet->yielding) return;
    packet->yielding = false;

    // A disable or reset has thrown the packet away
    auto found = std::find(fs.yielding.begin(), fs.yielding.end(), packet);
    if (found == fs.yielding.end()) return;
    fs.yielding.erase(found);
    decide(f, packet, !before(now(), packet->last_cycle));
  }

  void release_yields(unsigned f) {
    FeedState& fs = feeds[f];
    for (size_t i = 0; i < fs.yielding.size();) {
      PacketPtr packet = fs.yielding[i];
      bool settled = packet->waits_fill_end ? !filling(fs) : copy_settled(f, packet->yields_to);
      if (!settled) {
        ++i;
        continue;
      }
      end_yield(f, packet);
      i = 0;
    }
  }

  void records_seen(const std::vector<Model::RecordSeen>& seen) {
    copies_known = true;
    copies_seen.clear();
    unit_copies.clear();
    for (size_t i = 0; i < seen.size(); ++i) {
      const Model::RecordSeen& record = seen[i];
      std::pair<unsigned, uint64_t> copy{record.source, record.time};
      auto entry = copies_seen.emplace(copy, CopySeen{i, record.left, record.left});
      entry.first->second.first_left = std::min(entry.first->second.first_left, record.left);
      entry.first->second.last_left = std::max(entry.first->second.last_left, record.left);
      if (record.kind != PFH_KIND_MESSAGE) continue;
      std::vector<std::pair<unsigned, uint64_t>>& copies = unit_copies[{record.feed, record.unit}];
      if (copies.empty() || copies.back() != copy) copies.push_back(copy);
    }
  }

  // Whether the block's records hold the quota declaration that the model
  // would make now, for a check that drained blocks may decide
  bool quota_record_seen(unsigned f) {
    FeedState& fs = feeds[f];
    const Gap* gap = quota_gap(fs);
    if (!gap) return false;
    if (!seen_known) {
      warn("feed " + std::to_string(f) + " quota check with drained blocks held, taken without them");
      return false;
    }

    // Under the stall policy the declaration waits for a short end in flight
    // and then acts on the units given back in front of the gap it named
    uint64_t back_from = 0;
    uint64_t declared = gap->start;
    if (!regs[f].publish() && !seen_quota.count({f, declared}) && short_end_in_flight(f, &back_from))
      declared = back_from;
    if (!seen_quota.count({f, declared})) return false;

    // The block places the declaration after the records of the packet ahead of it, and after the
    // records of deadlines that acted while it waited for a drain
    auto ahead = quota_after.find({f, declared});
    if (ahead != quota_after.end() && fs.placed.count(ahead->second) == 0) return false;
    return !deadline_before_quota(f, declared);
  }

  // Oldest unpublished gap with held data behind it that no waiting declaration names
  Gap* quota_gap(FeedState& fs) {
    for (Gap& gap : fs.gaps) {
      if (gap.published || gap.named || fs.held.lower_bound(gap.end) == fs.held.end()) continue;
      return &gap;
    }
    return nullptr;
  }

  // First packet in flight that will end short, and the first unit it gives back
  bool short_end_in_flight(unsigned f, uint64_t* back_from = nullptr) {
    for (const OutItem& item : feeds[f].out) {
      if (!item.is_packet) continue;
      FrameResult result;
      if (item.ending) {
        result.give_back = item.gives_back;
        result.back_from = item.back_from;
      } else {
        result = frame(f, item, true);
      }
      if (!result.give_back) continue;
      if (back_from) *back_from = result.back_from;
      return true;
    }
    return false;
  }

  // An unclaimed hold-expiry or abandon record of the block that lies between the quota gap record of
  // the gap and the record of the packet placed last before it
  bool deadline_before_quota(unsigned f, uint64_t start) const {
    if (f >= seen_order.size() || !seen_order[f].known) return false;
    const SeenOrder& seen = seen_order[f];
    long quota = -1;
    for (const SeenInserted& record : seen.inserted) {
      if (record.epoch == epoch && record.kind == PFH_KIND_GAP && record.cause == PFH_CAUSE_QUOTA &&
          record.first == start) {
        quota = record.position;
        break;
      }
    }
    if (quota < 0) return false;
    long from = -1;
    for (const auto& entry : seen.packets) {
      if (entry.first < quota && std::get<0>(entry.second) == epoch) from = entry.first;
    }
    for (const SeenInserted& record : seen.inserted) {
      if (record.claimed || record.epoch != epoch || record.position <= from || record.position >= quota) continue;
      if (record.cause == PFH_CAUSE_HOLD_EXPIRY || record.cause == PFH_CAUSE_ABANDON) return true;
    }
    return false;
  }

  // Whether a packet the model would store has no record in the block's
  // output, for a quota check that drained blocks may decide
  bool packet_unseen(unsigned f, const Packet& packet) {
    if (!seen_known) {
      warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) +
           " met the quota while drained blocks may be held, taken as stored");
      return false;
    }
    return !seen_packets.count({packet.source, packet.tod});
  }

  // Declare the oldest gap with held data behind it, cause quota
  bool declare_for_quota(unsigned f) {
    FeedState& fs = feeds[f];
    Gap* named = quota_gap(fs);
    if (!named) return false;

    // Under the stall policy a declaration due while a packet in flight will
    // end short names its gap and waits, because the units given back form a
    // gap in front of it, and the declaration then acts on the gap its rule
    // names at that time
    if (!regs[f].publish() && (fs.quota_waiting > 0 || short_end_in_flight(f))) {
      named->named = true;
      ++fs.quota_waiting;
      return true;
    }
    return act_for_quota(f);
  }

  bool act_for_quota(unsigned f) {
    FeedState& fs = feeds[f];
    for (size_t index = 0; index < fs.gaps.size(); ++index) {
      Gap& gap = fs.gaps[index];
      if (gap.published || gap.named) continue;
      auto held = fs.held.lower_bound(gap.end);
      if (held == fs.held.end()) continue;
      gap_record(f, gap, PFH_CAUSE_QUOTA);
      if (regs[f].publish()) {
        gap.published = true;
      } else {
        // Under the stall policy the declared gap is given up, as at its abandon deadline
        Gap copy = gap;
        abandon_units(fs, copy.start, copy.end);
        fs.gaps.erase(fs.gaps.begin() + long(index));
      }
      settle(f);
      return true;
    }
    return false;
  }

  // Act on the waiting quota declarations once no packet of the feed is in
  // flight. Each takes the gap its rule names now, and a gap named before
  // that is no longer the one stays open with its deadlines.
  void check_declarations(unsigned f) {
    FeedState& fs = feeds[f];
    if (fs.quota_waiting == 0 || packet_in_flight(fs)) return;
    for (Gap& gap : fs.gaps) gap.named = false;
    unsigned waiting = fs.quota_waiting;
    fs.quota_waiting = 0;
    for (unsigned i = 0; i < waiting; ++i) act_for_quota(f);
  }

  // Change session
  void complete_change(unsigned f, uint64_t new_session, uint64_t new_start) {
    FeedState& fs = feeds[f];
    uint64_t old_session = fs.session;

    // Open the window here for an end by deadline or by the quota, which falls due now
    open_window(f, now() > kDecisionSlack ? now() - kDecisionSlack : 0);

    // Declare what the old session still misses
    fs.quota_waiting = 0;
    while (!fs.gaps.empty()) {
      Gap gap = fs.gaps.front();
      gap_record(f, gap, PFH_CAUSE_SESSION);
      abandon_units(fs, gap.start, gap.end);
      fs.gaps.erase(fs.gaps.begin());
      settle(f);
    }
    while (!fs.held.empty() && !filling(fs)) {
      fs.next = fs.held.begin()->first;
      settle(f);
    }
    if (!fs.held.empty()) warn("feed " + std::to_string(f) + " session ended with a fill in flight and data held");

    insert(f, inserted_record(f, PFH_KIND_SESSION, PFH_CAUSE_SESSION, new_start, old_session,
                              new_session));

    // Start the new session
    fs.closed.insert(old_session);
    fs.session = new_session;
    fs.next = new_start;
    fs.abandoned.clear();
    fs.remembered.clear();
    fs.changing = false;
    std::vector<PacketPtr> pending;
    pending.swap(fs.pending_new);
    fs.pending_units.clear();
    fs.pending_blocks = 0;

    // Decide the stored packets again, and date the gaps they open from their first decision,
    // which decided them against the new session's units as in a current session
    for (const PacketPtr& packet : pending) {
      gap_opened_at = packet->pending_at;
      decide(f, packet, true);
      gap_opened_at = kNever;
    }
  }

  void new_session_packet(unsigned f, const PacketPtr& packet, bool last_byte) {
    FeedState& fs = feeds[f];
    if (!last_byte && before(now(), packet->last_cycle)) {
      schedule(packet, packet->last_cycle, true);
      return;
    }
    if (packet->frame_error) return;

    // Drop a copy with nothing beyond the new session's held units
    if (!packet->extended) {
      packet->extended = true;
      packet->first = extend(*packet, fs.new_start);
      packet->units = regs[f].per_packet() ? 1 : packet->count;
      packet->resume = packet->first;
    }
    std::vector<std::pair<uint64_t, uint64_t>> useful = unheld_new_units(fs, *packet);
    if (useful.empty()) {
      count(f, *packet, PFH_CNT_DUPLICATES);
      return;
    }

    // The new session's data lies behind every old gap, so the quota rule
    // declares the oldest unpublished one, and with none left the old session ends
    if (within_high_water(f, fs.held_blocks + fs.pending_blocks + packet->blocks)) {
      bool declared = false;
      for (size_t index = 0; index < fs.gaps.size(); ++index) {
        Gap& gap = fs.gaps[index];
        if (gap.published) continue;
        gap_record(f, gap, PFH_CAUSE_QUOTA);
        if (regs[f].publish()) {
          gap.published = true;
        } else {
          // Under the stall policy the declared gap is given up
          Gap copy = gap;
          abandon_units(fs, copy.start, copy.end);
          fs.gaps.erase(fs.gaps.begin() + long(index));
        }
        declared = true;
        break;
      }
      settle(f);
      bool unpublished = false;
      for (const Gap& gap : fs.gaps) unpublished = unpublished || !gap.published;
      if ((!declared || !unpublished) && !filling(fs)) {
        complete_change(f, fs.new_session, fs.new_start);
        decide(f, packet, true);
        return;
      }
    }
    if (fs.held_blocks + fs.pending_blocks + packet->blocks > regs[f].quota) {
      ++feed_counts[f][PFH_CNT_DROPPED];
      return;
    }
    fs.pending_new.push_back(packet);
    packet->pending_at = now();
    fs.pending_blocks += packet->blocks;
    packet->resume = useful.front().first;
    for (const auto& range : useful) fs.pending_units[range.first] = range.second;
  }

  // Units of a packet that lie less than 2^63 past the new session's start,
  // not before it, and that no stored packet of the pending session holds yet
  std::vector<std::pair<uint64_t, uint64_t>> unheld_new_units(const FeedState& fs,
                                                               const Packet& packet) const {
    std::vector<std::pair<uint64_t, uint64_t>> ranges;
    uint64_t unit = packet.first;
    uint64_t end = packet.first + packet.units;
    if (before(unit, fs.new_start)) {
      if (!before(fs.new_start, end)) return ranges;
      unit = fs.new_start;
    }
    end = serial_min(end, fs.new_start + kHalfRange);
    while (before(unit, end)) {
      auto held = fs.pending_units.upper_bound(unit);
      if (held != fs.pending_units.begin() && before(unit, std::prev(held)->second)) {
        unit = std::prev(held)->second;
        continue;
      }
      uint64_t stop = end;
      if (held != fs.pending_units.end()) stop = serial_min(stop, held->first);
      ranges.push_back({unit, stop});
      unit = stop;
    }
    return ranges;
  }

  // An early end of the change acts up to kDeadlineSlack cycles late in the
  // block, like a deadline, so decisions near it are flagged
  void check_session(unsigned f) {
    FeedState& fs = feeds[f];
    if (!session_end_due(fs)) return;

    open_window(f, now() > kDecisionSlack ? now() - kDecisionSlack : 0);
    if (end_waits(f)) return;
    fs.last_deadline = now();
    complete_change(f, fs.new_session, fs.new_start);
  }

  // Nothing of the old session is missing, so the end of the change is due
  bool session_end_due(const FeedState& fs) const {
    return fs.changing && fs.gaps.empty() && !filling(fs);
  }

  // The end of a session may wait until every packet emitted before it fell due has ended.
  // The block does, and until then copies of emitted old-session units are duplicates.
  bool end_waits(unsigned f) const {
    return follow_output && (packet_in_flight(feeds[f]) || departed_count[f] < released_count[f]);
  }

  bool packet_in_flight(const FeedState& fs) const {
    for (const OutItem& item : fs.out) {
      if (item.is_packet) return true;
    }
    return false;
  }

  // Decide a packet
  void decide(unsigned f, const PacketPtr& pointer, bool last_byte, bool may_yield = false) {
    FeedState& fs = feeds[f];
    const FeedRegs& r = regs[f];
    Packet& packet = *pointer;
    if (!r.enabled()) {
      last_disabled_drop[f] = now();
      return;
    }

    // Count the packet once
    if (!packet.decoded) decode(f, packet);
    if (!packet.counted) {
      packet.counted = true;
      ++feed_counts[f][PFH_CNT_PACKETS];
      if (packet.malformed) count(f, packet, PFH_CNT_MALFORMED);
    }

    // Drop malformed packets and heartbeats
    if (packet.malformed) return;
    if (!r.per_packet() && packet.count == 0) return;

    // Check the session
    if (!fs.session_valid) {
      fs.session_valid = true;
      fs.session = packet.session_id;
      fs.next = r.first_seen() ? first_seen_unit(packet, r) : r.first_sequence();
    }
    if (packet.session_id != fs.session) {
      if (fs.changing && packet.session_id == fs.new_session) {
        if (may_yield && yields_in_change(f, pointer, extend(packet, fs.new_start))) return;
        new_session_packet(f, pointer, last_byte);
        return;
      }
      if (fs.changing || fs.closed.count(packet.session_id)) {
        count(f, packet, PFH_CNT_LATE);
        return;
      }
      uint64_t start = r.first_seen() ? extend(packet, fs.next) : r.first_sequence();

      // Let a copy that the block took first start the change where the order is free
      if (may_yield && yields_in_change(f, pointer, extend(packet, r.first_seen() ? fs.next : r.first_sequence())))
        return;

      // With nothing missing the end falls due at this decision, and copies
      // whose headers completed earlier were decided before it
      if (fs.gaps.empty() && !filling(fs)) open_window(f, now());

      // The old session's held data drains behind a fill in flight, so the change waits for it
      if (fs.gaps.empty() && !filling(fs) && !end_waits(f)) {
        complete_change(f, packet.session_id, start);
      } else {
        fs.changing = true;
        fs.new_session = packet.session_id;
        fs.new_start = start;
        fs.change_deadline = now() + r.hold;
        new_session_packet(f, pointer, last_byte);
        return;
      }
    }
    if (!packet.extended) {
      packet.extended = true;
      packet.first = extend(packet, fs.next);
      packet.units = r.per_packet() ? 1 : packet.count;
      packet.resume = packet.first;
    }

    // Drop the old session's packets as late once its end is due
    if (session_end_due(fs)) {
      open_window(f, now() > kDecisionSlack ? now() - kDecisionSlack : 0);
      count(f, packet, PFH_CNT_LATE);
      return;
    }

    // Note how long the block may leave it undecided
    if (!packet.order_checked) {
      packet.order_checked = true;
      packet.free_until = order_free_until(f, packet);
      uint64_t& source_until = source_free_until[packet.source];
      source_until = std::max(source_until, packet.free_until);
    }

    // Wait for an emitted packet it overlaps
    if (overlaps_unresolved(fs, packet)) {
      if (!packet.deferred) {
        packet.deferred = true;
        fs.deferred.push_back(pointer);
      }
      return;
    }

    // Let a later copy that the block took go first where the order is free
    if (may_yield && (yields_to_copy(f, pointer) || yields_to_later(f, pointer))) return;

    bool quota_declared = false;
    uint64_t limit = packet.first + packet.units;
    for (;;) {
      Run run = find_run(fs, packet.resume, limit);
      if (!run.found) {
        if (!packet.accepted) {
          bool late = in_remembered_range(fs, packet);
          count(f, packet, late ? PFH_CNT_LATE : PFH_CNT_DUPLICATES);
        }
        return;
      }

      // Fill a published gap out of order once the last byte is in
      if (run.gap_index >= 0 && fs.gaps[size_t(run.gap_index)].published) {
        if (!last_byte && before(now(), packet.last_cycle)) {
          schedule(pointer, packet.last_cycle, true);
          return;
        }
        if (packet.frame_error) return;
        if (waits_for_fill_end(f, pointer)) return;
        bool stored = may_store_behind_drain(f, packet);
        long publication = publication_waiting(fs, fs.gaps[size_t(run.gap_index)]);
        split_gap(f, run.gap_index, run.start, run.end);
        emit_item(f, pointer, run.start, run.end, true, packet.last_cycle);
        fs.out.back().stored = stored;
        size_t item = fs.out.size() - 1;
        if (publication >= 0 && !choice::kWaitingPublicationFillAtDecision) item = place_after(fs, item, publication);
        accept(f, packet);
        packet.resume = run.end;
        if (stored) declare_after_fill(f, item);
        continue;
      }

      // Emit at P in direct mode or at the oldest open gap
      bool in_order = run.start == fs.next && (run.gap_index >= 0 || direct_mode(f));
      if (in_order && stored_behind_drain(f, packet)) {
        // A fill stored with a frame error is lost like any packet to be stored
        if (run.gap_index < 0) {
          in_order = false;
        } else {
          if (!last_byte && before(now(), packet.last_cycle)) schedule(pointer, packet.last_cycle, true);
          return;
        }
      }
      if (in_order && run.gap_index >= 0 && fill_waits(f, packet, run)) {
        schedule(pointer, packet.last_cycle, true);
        return;
      }
      if (in_order) {
        // A fill that reaches the end of its gap marks the gap as being filled
        Gap filled;
        bool whole = false;
        if (run.gap_index >= 0) {
          filled = fs.gaps[size_t(run.gap_index)];
          whole = !before(run.end, filled.end);
          split_gap(f, run.gap_index, run.start, run.end);
        }
        bool stored = may_store_behind_drain(f, packet);
        bool closed = stored && whole && fill_closed_in_block(f, pointer, run, filled);
        emit_item(f, pointer, run.start, run.end, false, packet.last_cycle, whole && !closed ? &filled : nullptr);
        fs.out.back().stored = stored;
        size_t item = fs.out.size() - 1;
        if (closed) {
          fs.out.back().drained = true;
          fs.emitted.back().drained = true;
        }
        accept(f, packet);
        fs.next = run.end;
        packet.resume = run.end;
        settle(f);
        if (stored && run.gap_index >= 0) declare_after_fill(f, item);
        continue;
      }

      // Store ahead of P once the last byte is in
      if (!last_byte && before(now(), packet.last_cycle)) {
        schedule(pointer, packet.last_cycle, true);
        return;
      }
      if (packet.frame_error) return;
      unsigned need = packet.holds_blocks ? 0 : packet.blocks;
      unsigned held = fs.held_blocks + fs.pending_blocks;

      // The block still counts the blocks of a drain it has not read out, so
      // where they could change a check the model follows the block's records
      unsigned unread = draining_blocks(f);
      bool high = within_high_water(f, held + need);
      bool unread_high = !high && unread && within_high_water(f, held + need + unread);
      bool full = held + need > r.quota;
      if (!full && unread && held + need + unread > r.quota) full = packet_unseen(f, packet);

      // A packet that does not fit declares ahead of it and is decided once more
      if (full) {
        if (!quota_declared && (high || (unread_high && quota_record_seen(f)))) {
          quota_declared = true;
          if (declare_for_quota(f)) continue;
        }
        ++feed_counts[f][PFH_CNT_DROPPED];
        return;
      }
      if (run.gap_index >= 0)
        split_gap(f, run.gap_index, run.start, run.end);
      else
        open_missing_gaps(f, fs.next, run.start);
      fs.held[run.start] = HeldRun{run.end, pointer};
      ++packet.held_runs;
      if (!packet.holds_blocks) {
        packet.holds_blocks = true;
        fs.held_blocks += packet.blocks;
      }
      accept(f, packet);
      packet.resume = run.end;
      settle(f);

      // Declare once the packet is stored, so that the gap it opened counts as
      // a gap with held data behind it
      if (!quota_declared && (high || (unread_high && quota_record_seen(f)))) {
        quota_declared = true;
        declare_for_quota(f);
      }
    }
  }

  // Position in the feed's output order of the gap record that published the
  // gap, while that record still waits there behind a packet in flight. The
  // declaration behind it then still waits in the block for the flight window.
  long publication_waiting(const FeedState& fs, const Gap& gap) const {
    bool in_flight = false;
    for (size_t i = 0; i < fs.out.size(); ++i) {
      const OutItem& item = fs.out[i];
      if (item.is_packet) {
        in_flight = true;
        continue;
      }
      const Record& record = item.record;
      if (!in_flight || record.kind() != PFH_KIND_GAP) continue;
      if (record.index() != PFH_CAUSE_QUOTA && record.index() != PFH_CAUSE_HOLD_EXPIRY) continue;
      uint64_t first = record.body_word(0);
      if (!before(gap.start, first) && before(gap.start, first + record.body_word(1))) return long(i);
    }
    return -1;
  }

  // Move an output item to right behind the record at position, and return its new index
  size_t place_after(FeedState& fs, size_t index, long position) {
    OutItem item = fs.out[index];
    fs.out.erase(fs.out.begin() + long(index));
    fs.out.insert(fs.out.begin() + position + 1, item);
    return size_t(position + 1);
  }

  // A fill stored behind a drain leaves fewer than HIGH_WATER blocks free and
  // declares the oldest unpublished gap left after its decision. The block
  // closes a gap that the fill reaches the end of at once, so the held run
  // behind it drains ahead of the declaration. Whether the fill was stored is
  // not seen at the ports, so the model declares only where the block's
  // records hold that declaration.
  void declare_after_fill(unsigned f, size_t item) {
    FeedState& fs = feeds[f];
    if (!within_high_water(f, held(f) + draining_blocks(f))) return;
    const Gap* declared = quota_gap(fs);
    if (!declared) return;
    if (!seen_known) {
      warn("feed " + std::to_string(f) + " fill that may be stored behind a drain met the high-water mark, "
           "taken as emitted");
      return;
    }
    if (!seen_quota.count({f, declared->start})) return;

    // Close the filled gap now, as the block did when it stored the fill
    if (item < fs.out.size() && fs.out[item].is_packet && fs.out[item].fills_gap) {
      fs.out[item].fills_gap = false;
      settle(f);
    }
    if (quota_record_seen(f)) declare_for_quota(f);
  }

  // A fill of the oldest gap stored behind a drain closes its gap at its
  // decision, and the held run behind the gap drains right behind it, so a
  // fill that ends short at its drain discards that run. Emitted, it leaves
  // the gap being filled and the run held. The two differ only in that case,
  // where the run's first packet has no record in the block's output, so the
  // model takes the block's choice from that packet.
  bool fill_closed_in_block(unsigned f, const PacketPtr& packet, const Run& run, const Gap& filled) {
    const FeedState& fs = feeds[f];
    auto held = fs.held.find(filled.end);
    if (held == fs.held.end() || !seen_known) return false;
    const Packet& behind = *held->second.packet;
    if (seen_packets.count({behind.source, behind.tod})) return false;

    // Only a fill that ends short discards the run
    OutItem item;
    item.is_packet = true;
    item.packet = packet;
    item.first = run.start;
    item.end = run.end;
    item.slot = regs[f].slot();
    item.bank = (bank_active >> item.slot) & 1u;
    return frame(f, item, true).give_back;
  }

  // A fill of the oldest gap that may be stored waits in the block for its
  // last byte, and a deadline of its gap that falls due meanwhile acts first.
  // The model emits the fill at its header, which marks the gap as being
  // filled, unless the block's requests or records show such a deadline
  // acting on the fill's first unit. It then waits for the last byte too.
  bool fill_waits(unsigned f, const Packet& packet, const Run& run) {
    if (!before(now(), packet.last_cycle) || !may_store_behind_drain(f, packet)) return false;
    const Gap& gap = feeds[f].gaps[size_t(run.gap_index)];
    uint64_t until = packet.last_cycle + kDecisionSlack;
    bool hold = !gap.requested && gap.hold_at <= until;
    if (!hold && abandon_due(f, gap) > until) return false;

    auto covers = [&run](uint64_t first, uint64_t count) {
      return !before(run.start, first) && before(run.start, first + count);
    };
    if (f < seen_order.size()) {
      const SeenOrder& seen = seen_order[f];
      for (const SeenRequest& request : seen.requests) {
        if (hold && request.epoch == epoch && request.last_cycle >= gap.hold_at + PFH_REQ_BEATS - 1 &&
            covers(request.first, request.count))
          return true;
      }
      for (const SeenInserted& record : seen.inserted) {
        bool deadline = record.cause == PFH_CAUSE_HOLD_EXPIRY || record.cause == PFH_CAUSE_ABANDON;
        if (!record.claimed && record.epoch == epoch && deadline && covers(record.first, record.count))
          return true;
      }
    }
    warn("feed " + std::to_string(f) + " fill packet " + std::to_string(packet.id) +
         " may wait for its last byte behind a drain while a deadline of its gap falls due, taken as emitted");
    return false;
  }

  void redecide_deferred(unsigned f) {
    FeedState& fs = feeds[f];
    std::vector<PacketPtr> waiting;
    waiting.swap(fs.deferred);

    // The block ends the packet as late as its last record's departure, so the verdicts below
    // are known only once those records have left
    if (!waiting.empty() && follow_output && departed_count[f] < released_count[f]) {
      redecision_open[f] = true;
      redecision_until[f] = released_count[f];
    }
    for (const PacketPtr& packet : waiting) {
      packet->deferred = false;
      decide(f, packet, !before(now(), packet->last_cycle), true);
    }
  }

  // Frame one emitted or drained run
  struct FrameResult {
    bool give_back = false;
    uint64_t back_from = 0;
    unsigned records = 0;
  };

  Record message_header(unsigned f, const OutItem& item, unsigned kind) {
    const Packet& packet = *item.packet;
    Record record;
    record.set_kind(kind);
    unsigned flags = 0;
    if (packet.source == kSourceRecovery) flags |= PFH_FLAG_RECOVERED;
    if (item.out_of_order) flags |= PFH_FLAG_OUT_OF_ORDER;
    record.set_flags(flags);
    record.set_feed_source(f, packet.source == kSourceRecovery ? PFH_SOURCE_RECOVERY
                                                               : packet.source);
    record.set_slot(item.slot);
    record.set_time(packet.tod);
    return record;
  }

  // A dry run releases no record and only reports whether the run ends short
  FrameResult frame(unsigned f, const OutItem& item, bool dry = false) {
    const FeedRegs& r = regs[f];
    const Packet& packet = *item.packet;
    const std::vector<uint8_t>& payload = packet.payload;
    const bool per_packet = r.per_packet();
    const uint64_t first = item.first;
    const uint64_t end = item.end;
    const size_t size = payload.size();
    const size_t release_limit =
        packet.frame_error ? kReleaseGrain * ((size - 1) / kReleaseGrain) : size;
    const bool reaches_end = per_packet || end == packet.first + packet.units;
    FrameResult result;
    uint64_t released = 0;
    Departure departure;
    departure.drained = item.drained || item.stored;
    departure.packet = packet.id;
    departure.blocks = departure.drained ? packet.blocks : 0;
    Departure engine_use = departure;
    engine_use.uses_bank = true;
    engine_use.slot = item.slot;
    engine_use.bank = item.bank;

    // A packet unit stands once any of its messages has left, to avoid repeating records
    auto fault = [&](unsigned cause, uint64_t unit, bool gives_back = true) {
      Record record = message_header(f, item, PFH_KIND_ERROR);
      record.set_index(cause);
      record.set_sequence(unit);
      uint64_t back_from = per_packet ? first : serial_max(first, unit);
      if (per_packet && released > 0) gives_back = false;
      if (cause == PFH_CAUSE_FRAME_ERROR) {
        record.set_flags(record.flags() | PFH_FLAG_FRAME_ERROR);
        record.set_body_word(0, first);
        record.set_body_word(1, per_packet ? (released > 0 ? 1 : 0) : released);
      } else if (!gives_back) {
        record.set_body_word(0, end);
        record.set_body_word(1, 0);
      } else {
        record.set_body_word(0, back_from);
        record.set_body_word(1, before(back_from, end) ? end - back_from : 0);
      }
      if (!dry) insert_direct(f, record, departure);
      ++result.records;
      if (gives_back && before(back_from, end)) {
        result.give_back = true;
        result.back_from = back_from;
      }
    };

    if (packet.count == 0) return result;
    size_t position = r.hdr_len();
    for (uint64_t index = 0; index < packet.count; ++index) {
      uint64_t unit = per_packet ? first : packet.first + index;
      if (!per_packet && !before(unit, end)) {
        if (packet.frame_error && choice::kFrameErrorRecordWhenAllReleased)
          fault(PFH_CAUSE_FRAME_ERROR, unit, false);
        return result;
      }
      bool inside = per_packet || !before(unit, first);

      // Find the message length
      if (packet.frame_error && position >= release_limit) {
        fault(PFH_CAUSE_FRAME_ERROR, unit);
        return result;
      }
      if (position >= size) {
        fault(PFH_CAUSE_COUNT_MISMATCH, unit);
        return result;
      }
      int64_t length = 0;
      size_t field_span = 0;
      if (r.len_width() == PFH_LEN_FIXED) {
        length = r.len_adjust();
      } else {
        static const unsigned widths[] = {0, 1, 2, 4};
        unsigned width = widths[r.len_width()];
        field_span = r.len_offset() + width;
        size_t field_end = position + field_span;
        if (packet.frame_error && field_end > release_limit) {
          fault(PFH_CAUSE_FRAME_ERROR, unit);
          return result;
        }
        if (field_end > size) {
          fault(PFH_CAUSE_LEN_PAST_END, unit);
          return result;
        }
        length = int64_t(read_field(payload, position + r.len_offset(), width, r.len_big_endian())) +
                 int8_t(uint8_t(r.len_adjust()));
      }
      if (choice::kNonPositiveLengthIsZero ? length <= 0 : length == 0) {
        fault(PFH_CAUSE_ZERO_LEN, unit);
        if (packet.frame_error) fault(PFH_CAUSE_FRAME_ERROR, unit);
        return result;
      }

      // A message shorter than its own length field is a length past end, which a frame error replaces
      if (length < int64_t(field_span)) {
        fault(packet.frame_error ? PFH_CAUSE_FRAME_ERROR : PFH_CAUSE_LEN_PAST_END, unit);
        return result;
      }
      if (packet.frame_error && position + size_t(length) > release_limit) {
        fault(PFH_CAUSE_FRAME_ERROR, unit);
        return result;
      }
      if (position + size_t(length) > size) {
        fault(PFH_CAUSE_LEN_PAST_END, unit);
        return result;
      }

      // Report an oversize message
      if (length > int64_t(kMaxMessageBytes)) {
        if (inside) {
          Record record = message_header(f, item, PFH_KIND_ERROR);
          record.set_index(PFH_CAUSE_OVERSIZE);
          record.set_sequence(unit);
          record.set_body_word(0, unit);
          record.set_body_word(1, 0);
          if (!dry) insert_direct(f, record, departure);
          ++result.records;
          if (!per_packet || released == 0) ++released;
        }
        position += size_t(length);
        continue;
      }

      // Run the engine
      if (inside) {
        const uint8_t* message = payload.data() + position;
        unsigned type_offset = slot_cfg[item.slot] & PFH_SLOT_CFG_TYPE_OFFSET_MASK;
        EngineResult outcome =
            model.engine_.run(message, size_t(length), item.slot, item.bank, type_offset, step_limit);
        Record record = message_header(f, item, outcome.error ? PFH_KIND_ERROR : PFH_KIND_MESSAGE);
        record.set_type(outcome.type);
        record.set_sequence(unit);
        if (outcome.error) {
          record.set_index(outcome.cause);
        } else {
          record.set_action(outcome.action);
          record.set_index(unsigned(index));
          if (outcome.field_error) record.set_flags(record.flags() | PFH_FLAG_FIELD_ERROR);
          for (unsigned i = 0; i < PFH_REC_BODY_BYTES; ++i) record.bytes[PFH_REC_BODY + i] = outcome.body[i];
        }
        if (!dry) insert_direct(f, record, engine_use);
        ++result.records;
        if (!per_packet || released == 0) ++released;
      }
      position += size_t(length);
    }

    // Check bytes after the counted messages
    if (packet.frame_error) {
      if (choice::kFrameErrorRecordWhenAllReleased)
        fault(PFH_CAUSE_FRAME_ERROR, per_packet ? first : packet.first + packet.count, false);
    } else if (position != size && (reaches_end || !choice::kTrailingBytesNeedRangeEnd)) {
      uint64_t unit = per_packet ? first : packet.first + packet.count - 1;
      Record record = message_header(f, item, PFH_KIND_ERROR);
      record.set_index(PFH_CAUSE_COUNT_MISMATCH);
      record.set_sequence(unit);
      record.set_body_word(0, end);
      record.set_body_word(1, 0);
      if (!dry) insert_direct(f, record, departure);
      ++result.records;
    }
    return result;
  }

  // Records of the item being resolved go straight out, it is at the head
  void insert_direct(unsigned f, const Record& record, const Departure& departure = Departure{}) {
    release(f, record, departure);
    if (record.kind() == PFH_KIND_ERROR) ++feed_counts[f][PFH_CNT_ERRORS];
  }

  // With no free gap entry, units an out-of-order emit did not release are
  // given up at once, so no request names them and a later copy is late
  void give_up_returned(unsigned f, const OutItem& back) {
    FeedState& fs = feeds[f];
    insert(f, inserted_record(f, PFH_KIND_ABANDON, PFH_CAUSE_TABLE_FULL, back.first, back.first,
                              back.end - back.first));
    abandon_units(fs, back.first, back.end);
  }

  // A packet that ends short may report its end as late as the departure of
  // its last record, and a packet of the feed decided before then sees it
  // still in flight. A packet that follows its range in order is then emitted
  // behind it and discarded at the end without a record. The model keeps the
  // end open while those records are out and takes the block's choice from
  // the records of the packets that follow the range: the end came before
  // the first of them that has a record. For any other packet the two orders
  // give the same outcome, so it is decided with the end still open.
  bool end_may_wait(unsigned f) const {
    return follow_output && seen_known && departed_count[f] < released_count[f];
  }

  // A fill of the oldest gap may likewise end as late as the departure of its
  // last record, and the held run behind the gap drains only then. A packet
  // decided before that end whose records are placed at its decision, such as
  // an out-of-order fill, leaves ahead of the drained records. The model keeps
  // the end open while the block's output holds, between the fill and the
  // first drained packet, records of a packet of the feed that the model has
  // not placed yet, and takes the end once it has placed them.
  bool fill_end_may_wait(unsigned f, const OutItem& item) const {
    const FeedState& fs = feeds[f];
    auto held = fs.held.find(fs.next);
    return item.fills_gap && end_may_wait(f) && held != fs.held.end() &&
           (unplaced_between(f, *item.packet, *held->second.packet) ||
            deadline_between(f, *item.packet, *held->second.packet));
  }

  // A deadline that acts before the fill's end places its record ahead of the drained run. Find an
  // unclaimed hold-expiry or abandon record of the block between the fill and the first drained
  // packet.
  bool deadline_between(unsigned f, const Packet& fill, const Packet& drained) const {
    if (f >= seen_order.size() || !seen_order[f].known) return false;
    const SeenOrder& seen = seen_order[f];
    PacketKey fill_key = packet_key(fill), drained_key = packet_key(drained);
    long from = -1, to = -1;
    for (const auto& entry : seen.packets) {
      if (entry.second == fill_key) from = entry.first;
      if (entry.second == drained_key) to = entry.first;
    }
    if (from < 0 || to < 0) return false;
    for (const SeenInserted& record : seen.inserted) {
      if (record.claimed || record.epoch != epoch || record.position <= from || record.position >= to) continue;
      if (record.cause == PFH_CAUSE_HOLD_EXPIRY || record.cause == PFH_CAUSE_ABANDON) return true;
    }
    return false;
  }

  bool unplaced_between(unsigned f, const Packet& fill, const Packet& drained) const {
    auto from = first_record.find({fill.source, fill.tod});
    auto to = first_record.find({drained.source, drained.tod});
    if (from == first_record.end() || to == first_record.end() || f >= record_order.size()) return false;
    const auto& order = record_order[f];
    for (auto it = order.upper_bound(from->second.second); it != order.end() && it->first < to->second.second; ++it)
      if (!feeds[f].placed.count(it->second)) return true;
    return false;
  }

  void take_fill_end_when_placed(unsigned f) {
    FeedState& fs = feeds[f];
    if (fs.out.empty() || !fs.out.front().ending || fs.out.front().gives_back) return;
    auto held = fs.held.find(fs.next);
    if (held != fs.held.end() && (unplaced_between(f, *fs.out.front().packet, *held->second.packet) ||
                                  deadline_between(f, *fs.out.front().packet, *held->second.packet)))
      return;
    take_end(f);
  }

  bool end_came_first(unsigned f, Packet& packet) {
    const FeedState& fs = feeds[f];
    if (!fs.out.front().gives_back) return false;
    if (!seen_packets.count({packet.source, packet.tod})) return false;
    if (!packet.decoded) decode(f, packet);
    if (packet.malformed || packet.session_id != fs.session || (!regs[f].per_packet() && packet.count == 0))
      return false;
    // Take only a packet that would be queued behind the short packet, because
    // a stored one leaves records either way
    uint64_t first = packet.extended ? packet.first : extend(packet, fs.next);
    return !before(first, fs.out.front().end) && !before(fs.next, first);
  }

  void take_end(unsigned f) {
    FeedState& fs = feeds[f];
    OutItem item = fs.out.front();
    fs.out.pop_front();
    item.ending = false;
    FrameResult result;
    result.give_back = item.gives_back;
    result.back_from = item.back_from;
    finish_end(f, item, result);
  }

  // Take an open end before deciding the packet when the block did
  bool end_before(unsigned f, Packet& packet) {
    FeedState& fs = feeds[f];
    if (fs.out.empty() || !fs.out.front().ending || !end_came_first(f, packet)) return false;
    take_end(f);
    return true;
  }

  // Frame the head item and take back what it gives
  void resolve_head(unsigned f) {
    FeedState& fs = feeds[f];
    OutItem item = fs.out.front();
    fs.out.pop_front();
    FrameResult result = frame(f, item);
    if (!follow_output) {
      uint64_t& settle = bank_settle[item.slot][item.bank];
      settle = std::max(settle, now() + kRaceGuard);
    }
    if ((result.give_back && end_may_wait(f)) || (!result.give_back && fill_end_may_wait(f, item))) {
      item.ending = true;
      item.gives_back = result.give_back;
      item.back_from = result.back_from;
      item.ends_by = released_count[f];
      fs.out.push_front(item);
      return;
    }
    finish_end(f, item, result);
  }

  void finish_end(unsigned f, const OutItem& item, const FrameResult& result) {
    FeedState& fs = feeds[f];
    if (result.give_back && item.fills_gap && item.stored && !seen_known)
      warn("feed " + std::to_string(f) + " fill packet " + std::to_string(item.packet->id) +
           " that may be stored behind a drain ended short, taken as emitted");
    OutItem rejoined;
    uint64_t given_end = result.back_from;
    if (result.give_back) {
      std::vector<OutItem> returned;
      OutItem head = item;
      head.first = result.back_from;
      returned.push_back(head);
      for (auto it = fs.out.begin(); it != fs.out.end();) {
        if (it->is_packet) {
          returned.push_back(*it);
          it = fs.out.erase(it);
        } else {
          ++it;
        }
      }
      for (const OutItem& back : returned) {
        if (back.out_of_order && fs.gaps.size() >= kMaxGaps)
          give_up_returned(f, back);
        else if (back.out_of_order)
          add_gap(f, back.first, back.end, true);
        else if (before(back.first, fs.next))
          fs.next = back.first;
        if (!back.out_of_order) given_end = serial_max(given_end, back.end);
        if (back.fills_gap && !rejoined.fills_gap) rejoined = back;
      }
    }

    flush(f);
    if (item.fills_gap && !result.give_back) this->settle(f);
    redecide_deferred(f);
    pump(f);

    // Units given back and not refilled form a fresh gap, whether or not data is held beyond
    // them, or rejoin the gap that their given-back fill was closing and keep its deadlines
    if (result.give_back) {
      uint64_t frontier = serial_max(fs.next, given_end);
      for (const auto& held : fs.held) frontier = serial_max(frontier, held.second.end);
      for (const Gap& gap : fs.gaps) {
        if (!gap.published) frontier = serial_max(frontier, gap.end);
      }
      open_given_back(f, fs.next, frontier, rejoined.fills_gap ? &rejoined : nullptr);
    }
    flush(f);
  }

  // Find and run deadlines
  struct Deadline {
    uint64_t cycle = kNever;
    int kind = 0;  // 0 hold, 1 abandon, 2 session
    size_t gap = 0;
  };

  // Under the stall policy an abandon deadline acts only once no gap lies in front of its gap,
  // because its gap record must not pass a unit still missing ahead of it
  bool abandon_waits(unsigned f, size_t index) const {
    return !regs[f].publish() && index > 0;
  }

  // Under publish-through a hold deadline sends its request at once but issues its gap record
  // only once no unpublished gap lies in front, for the same reason. The gap being filled counts.
  bool hold_records(unsigned f, size_t index) const {
    const FeedState& fs = feeds[f];
    if (!regs[f].publish() || fs.gaps[index].published || filling(fs) || short_end_ahead(fs)) return false;
    for (size_t i = 0; i < index; ++i) {
      if (!fs.gaps[i].published) return false;
    }
    return true;
  }

  // A declaration waits until no emitted unit of the feed is in flight. Take the wait only for an
  // in-order packet that will end short, because every other end leaves the same records as a
  // declaration at the deadline, and the units it gives back then lie in front of every gap.
  bool short_end_ahead(const FeedState& fs) const {
    for (const OutItem& item : fs.out) {
      if (!item.is_packet || item.drained || item.out_of_order) continue;
      if (item.ending ? item.gives_back : item.packet->frame_error) return true;
    }
    return false;
  }

  // Under the stall policy a gap's request is queued before its gap record. The request queue holds
  // four entries, and one more request can wait at m_req, so the feed's k-th request is queued no
  // earlier than the departure of its (k-5)-th and no later than its own first beat. Gives that window
  // from the block's requests, or zeros.
  std::pair<uint64_t, uint64_t> request_queued(unsigned f, const Gap& gap) const {
    if (regs[f].publish() || f >= seen_order.size() || gap.request == 0) return {0, 0};
    if (seen_order[f].requests.size() <= kRequestsWaiting) return {0, 0};
    std::vector<const SeenRequest*> sent;
    for (const SeenRequest& request : seen_order[f].requests)
      if (request.epoch == epoch) sent.push_back(&request);

    // Find the gap's own request, or count the model's requests where the block sent none
    size_t position = size_t(gap.request - 1);
    const SeenRequest* own = nullptr;
    for (size_t i = 0; i < sent.size(); ++i) {
      if (sent[i]->last_cycle < gap.hold_at + PFH_REQ_BEATS - 1) continue;
      if (before(gap.start, sent[i]->first) || !before(gap.start, sent[i]->first + sent[i]->count)) continue;
      position = i;
      own = sent[i];
      break;
    }
    if (position < kRequestsWaiting || position - kRequestsWaiting >= sent.size()) return {0, 0};
    uint64_t room = sent[position - kRequestsWaiting]->last_cycle;
    uint64_t latest = own ? std::max(room, own->last_cycle - (PFH_REQ_BEATS - 1)) : room + kDeadlineSlack;
    return {room, latest};
  }

  // Stall abandon deadline, held back until the gap's request can have been queued
  uint64_t abandon_due(unsigned f, const Gap& gap) const {
    return std::max(gap.abandon_at, request_queued(f, gap).first);
  }

  Deadline next_deadline(unsigned f) const {
    const FeedState& fs = feeds[f];
    Deadline best;
    if (!regs[f].enabled()) return best;
    // A declaration waits for the fill of the oldest gap to end, a request or a published gap's
    // abandon does not
    bool wait = filling(fs);
    bool short_end = short_end_ahead(fs) || fs.quota_waiting > 0;
    for (size_t i = 0; i < fs.gaps.size(); ++i) {
      const Gap& gap = fs.gaps[i];
      if (gap.named) continue;
      bool declares = !gap.published && (wait || short_end);
      if (gap.hold_at < best.cycle && (!gap.requested || hold_records(f, i)))
        best = Deadline{gap.hold_at, 0, i};
      uint64_t abandon = abandon_due(f, gap);
      if (abandon < best.cycle && !declares && !abandon_waits(f, i)) best = Deadline{abandon, 1, i};
    }
    if (fs.changing && fs.change_deadline < best.cycle && !wait) best = Deadline{fs.change_deadline, 2, 0};
    return best;
  }

  void run_deadline(unsigned f, const Deadline& deadline) {
    FeedState& fs = feeds[f];
    fs.last_deadline = now();
    if (deadline.kind == 2) {
      complete_change(f, fs.new_session, fs.new_start);
      return;
    }
    Gap& gap = fs.gaps[deadline.gap];
    if (deadline.kind == 0) {
      if (!gap.requested) {
        gap.request = ++fs.requests_made;
        requests[f].push_back(Request{f, fs.session, gap.start, gap.end - gap.start});
      }
      gap.requested = true;
      if (hold_records(f, deadline.gap)) {
        gap_record(f, gap, PFH_CAUSE_HOLD_EXPIRY);
        gap.published = true;
        settle(f);
      }
      return;
    }
    Gap copy = gap;
    gap_record(f, copy, PFH_CAUSE_ABANDON);
    abandon_units(fs, copy.start, copy.end);
    fs.gaps.erase(fs.gaps.begin() + long(deadline.gap));
    settle(f);
  }

  // Flag a decision too close to a deadline of its feed for the order to be known
  void warn_if_racing(unsigned f, const Packet& packet) {
    const FeedState& fs = feeds[f];
    if (!regs[f].enabled()) return;
    auto near = [this](uint64_t cycle) {
      uint64_t distance = cycle > now() ? cycle - now() : now() - cycle;
      return cycle != kNever && distance < kRaceGuard;
    };
    bool racing = near(fs.last_deadline) || (fs.changing && near(fs.change_deadline));
    for (const Gap& gap : fs.gaps) {
      if ((!gap.requested && near(gap.hold_at)) || near(abandon_due(f, gap))) racing = true;
    }

    // Flag a decision while a due declaration waits for a short end, because the block holds it back
    bool short_end = short_end_ahead(fs);
    for (const Gap& gap : fs.gaps) {
      bool due = (regs[f].publish() && gap.hold_at <= now()) || gap.abandon_at <= now();
      if (short_end && !gap.published && due) racing = true;
    }
    if (racing) {
      warn("feed " + std::to_string(f) + " packet " + std::to_string(packet.id) +
           " decided within the timing tolerance of a deadline");
    }
  }

  // Block order near gap deadlines
  //
  // The block may decide a packet up to kDecisionSlack cycles after its
  // header completed, and the decision that opened a gap as well, so a gap
  // deadline falls due in the block up to that much after the model's cycle.
  // A request of the gap that left at cycle r shows that its hold deadline
  // had fallen due by the request's first beat, which narrows the reach. A
  // deadline that issues a record is taken in the block's order against the
  // decisions of its feed inside that window and in the model's order
  // everywhere else.

  static PacketKey packet_key(unsigned epoch_of, const Packet& packet) {
    unsigned source = packet.source == kSourceRecovery ? PFH_SOURCE_RECOVERY : packet.source;
    return PacketKey{epoch_of, source, packet.tod};
  }

  PacketKey packet_key(const Packet& packet) const { return packet_key(epoch, packet); }

  bool follows_block(unsigned f, const Deadline& deadline) const {
    if (f >= seen_order.size() || !seen_order[f].known || deadline.kind == 2) return false;
    return deadline.kind == 1 || hold_records(f, deadline.gap);
  }

  // Latest cycle at which the block's deadline can fall due
  uint64_t deadline_reach(unsigned f, const Deadline& deadline) const {
    const Gap& gap = feeds[f].gaps[deadline.gap];
    uint64_t slack = kDecisionSlack;
    for (const SeenRequest& request : seen_order[f].requests) {
      if (request.epoch != epoch || request.last_cycle < gap.hold_at + PFH_REQ_BEATS - 1) continue;
      if (before(gap.start, request.first) || !before(gap.start, request.first + request.count)) continue;
      slack = std::min(slack, request.last_cycle - (PFH_REQ_BEATS - 1) - gap.hold_at);
      break;
    }
    if (deadline.kind == 1 && deadline.cycle > gap.abandon_at)
      return std::max(gap.abandon_at + slack, request_queued(f, gap).second);
    return deadline.cycle + slack;
  }

  // First unclaimed record of the deadline's kind and cause in this epoch that overlaps its gap
  long seen_record(unsigned f, const Deadline& deadline) const {
    const Gap& gap = feeds[f].gaps[deadline.gap];
    unsigned kind = gap.published ? PFH_KIND_ABANDON : PFH_KIND_GAP;
    unsigned cause = deadline.kind == 0 ? PFH_CAUSE_HOLD_EXPIRY : PFH_CAUSE_ABANDON;
    const std::vector<SeenInserted>& inserted = seen_order[f].inserted;
    for (size_t i = 0; i < inserted.size(); ++i) {
      const SeenInserted& record = inserted[i];
      if (record.claimed || record.epoch != epoch || record.kind != kind || record.cause != cause) continue;
      if (before(record.first, gap.end) && before(gap.start, record.first + record.count)) return long(i);
    }
    return -1;
  }

  void claim_seen_record(unsigned f, const Deadline& deadline) {
    long index = seen_record(f, deadline);
    if (index >= 0) seen_order[f].inserted[size_t(index)].claimed = true;
  }

  // A packet still to be decided, deferred, or waiting for its last byte
  bool undecided(const PacketKey& key) const {
    auto found = received.find(key);
    if (found == received.end()) return true;
    PacketPtr packet = found->second.lock();
    if (!packet) return false;
    if (!packet->counted || packet->deferred) return true;
    return packet->feed < build.feeds && feeds[packet->feed].blockers.count(packet->id) != 0;
  }

  // Position of the block's first record of the feed's first undecided packet
  long first_undecided(unsigned f) {
    SeenOrder& seen = seen_order[f];
    while (seen.pending_from < seen.packets.size()) {
      const auto& entry = seen.packets[seen.pending_from];
      if (std::get<0>(entry.second) >= epoch && undecided(entry.second)) return entry.first;
      ++seen.pending_from;
    }
    return std::numeric_limits<long>::max();
  }

  // Hold a due deadline back while the block placed a packet the model has
  // not decided yet ahead of its record, or has no record for it, until the
  // block's deadline must have fallen due
  bool deadline_waits(unsigned f, const Deadline& deadline) {
    if (!follows_block(f, deadline) || now() >= deadline_reach(f, deadline)) return false;
    long record = seen_record(f, deadline);
    long position = record < 0 ? std::numeric_limits<long>::max() : seen_order[f].inserted[size_t(record)].position;
    return first_undecided(f) < position;
  }

  // Act on a deadline up to kDecisionSlack cycles early, ahead of a decision
  // that the block may have taken that late, when the block placed no
  // undecided packet ahead of its record
  bool deadline_first(unsigned f, const Deadline& deadline) {
    if (deadline.cycle == kNever || !follows_block(f, deadline)) return false;
    if (deadline.cycle <= now() || deadline.cycle > now() + kDecisionSlack) return false;
    long record = seen_record(f, deadline);
    return record >= 0 && first_undecided(f) > seen_order[f].inserted[size_t(record)].position;
  }

  // Run events in cycle order
  void advance_to(uint64_t target) {
    for (unsigned f = 0; f < build.feeds; ++f) {
      check_declarations(f);
      check_session(f);
      flush(f);
    }
    for (;;) {
      uint64_t best = kNever;
      int phase = 3;
      unsigned feed = 0;
      Deadline deadline;

      for (unsigned f = 0; f < build.feeds; ++f) {
        const FeedState& fs = feeds[f];
        if (fs.out.empty() || !fs.out.front().is_packet || fs.out.front().ending) continue;
        uint64_t cycle = std::max(fs.out.front().ready, now());
        if (cycle < best || (cycle == best && phase > 0)) {
          best = cycle;
          phase = 0;
          feed = f;
        }
      }
      for (unsigned f = 0; f < build.feeds; ++f) {
        Deadline candidate = next_deadline(f);
        if (candidate.cycle == kNever) continue;
        uint64_t cycle = std::max(candidate.cycle, now());
        if (cycle == now() && deadline_waits(f, candidate)) cycle = deadline_reach(f, candidate);
        if (cycle < best || (cycle == best && phase > 1)) {
          best = cycle;
          phase = 1;
          feed = f;
          deadline = candidate;
        }
      }
      if (!events.empty()) {
        uint64_t cycle = std::max(events.top().cycle, now());
        if (cycle < best) {
          best = cycle;
          phase = 2;
        }
      }
      if (best == kNever || best > target) break;

      // Judge the wait of a deadline that follows the block in the cycle it falls due
      if (phase == 1 && best > now() && follows_block(feed, deadline)) {
        model.now_ = best;
        continue;
      }
      model.now_ = best;

      // Act on a deadline ahead of a decision where the block placed its record first
      if (phase == 2 && events.top().packet->feed < build.feeds) {
        unsigned f = events.top().packet->feed;
        Deadline candidate = next_deadline(f);
        if (deadline_first(f, candidate)) {
          phase = 1;
          feed = f;
          deadline = candidate;
        }
      }
      if (phase == 1 && follows_block(feed, deadline)) claim_seen_record(feed, deadline);

      uint64_t counted = counter_sum();
      if (phase == 0) {
        resolve_head(feed);
      } else if (phase == 1) {
        run_deadline(feed, deadline);
        take_fill_end_when_placed(feed);
      } else {
        DecisionEvent event = events.top();
        events.pop();
        if (event.packet->feed < build.feeds) take_decision(event);
      }
      for (unsigned f = 0; f < build.feeds; ++f) {
        check_declarations(f);
        check_session(f);
        flush(f);
      }
      if (counter_sum() != counted) counters_settled = std::max(counters_settled, now() + kDecisionSlack + 1);
    }
    if (target > model.now_) model.now_ = target;
  }

  uint64_t counter_sum() const {
    uint64_t sum = 0;
    for (const Counters& counts : source_counts)
      for (uint64_t value : counts.value) sum += value;
    for (const Counters& counts : feed_counts)
      for (uint64_t value : counts.value) sum += value;
    return sum;
  }

  // Filter a line frame
  void line_frame(unsigned line, const std::vector<uint8_t>& frame,
                  const std::vector<uint64_t>& beat_cycle, bool frame_error, uint64_t tod,
                  bool fifo_room) {
    Counters& counts = source_counts[line];
    size_t length = frame.size();
    if (beat_cycle.size() * 8 < length || beat_cycle.empty()) {
      warn("line " + std::to_string(line) + " frame has too few beat cycles");
      return;
    }

    // The filter counts the frame by its last beat, the model at once
    counters_settled = std::max(counters_settled, beat_cycle.back() + kDecisionSlack + 1);

    // Keep only the beats after a reset that cut the frame
    if (beat_cycle.front() < reset_cycle && beat_cycle.back() >= reset_cycle) {
      size_t first = size_t(std::lower_bound(beat_cycle.begin(), beat_cycle.end(), reset_cycle) -
                            beat_cycle.begin());
      std::vector<uint8_t> rest(frame.begin() + long(first * 8), frame.end());
      std::vector<uint64_t> rest_cycles(beat_cycle.begin() + long(first), beat_cycle.end());
      size_t admitted = counts[PFH_CNT_PACKETS];
      line_frame(line, rest, rest_cycles, frame_error, tod, fifo_room);
      if (counts[PFH_CNT_PACKETS] != admitted)
        warn("line " + std::to_string(line) +
             " frame cut by reset was given whole and its remainder passed the filter, so its time of day "
             "is that of the cut first beat");
      return;
    }

    // Skip the Ethernet header and tags
    size_t l2 = 14;
    if (length < 14) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }
    unsigned ethertype = read_be16(frame, 12);
    for (unsigned tag = 0; tag < 2 && (ethertype == 0x8100 || ethertype == 0x88A8); ++tag) {
      if (length < l2 + 4) {
        ++counts[PFH_CNT_MALFORMED];
        return;
      }
      ethertype = read_be16(frame, l2 + 2);
      l2 += 4;
    }
    if (length < l2 + 20) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }

    // Check IPv4 in the order of the filter table
    const uint8_t* ip = frame.data() + l2;
    if (ethertype != 0x0800 || (ip[0] >> 4) != 4) {
      ++counts[PFH_CNT_DROPPED];
      return;
    }
    unsigned ihl = ip[0] & 0xFu;
    if (ihl < 5 || length < l2 + ihl * 4) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }
    uint32_t sum = 0;
    for (unsigned i = 0; i < ihl * 2; ++i) sum += (unsigned(ip[2 * i]) << 8) | ip[2 * i + 1];
    while (sum >> 16) sum = (sum & 0xFFFFu) + (sum >> 16);
    if (sum != 0xFFFFu) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }
    unsigned total = (unsigned(ip[2]) << 8) | ip[3];
    if (total < ihl * 4 + 8) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }
    unsigned fragment = (unsigned(ip[6]) << 8) | ip[7];
    if (fragment & 0x3FFFu) {
      ++counts[PFH_CNT_DROPPED];
      return;
    }
    if (ip[9] != 17) {
      ++counts[PFH_CNT_DROPPED];
      return;
    }
    size_t udp = l2 + ihl * 4;
    if (length < udp + 8) {
      if (choice::kShortUdpHeaderIsMalformed) ++counts[PFH_CNT_MALFORMED];
      return;
    }
    unsigned udp_length = read_be16(frame, udp + 4);
    if (udp_length < 8 || udp_length > total - ihl * 4) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }

    // Look up the match table, lowest index first
    uint32_t group = (uint32_t(ip[16]) << 24) | (uint32_t(ip[17]) << 16) |
                     (uint32_t(ip[18]) << 8) | ip[19];
    unsigned port = read_be16(frame, udp + 2);
    int hit = -1;
    for (unsigned i = 0; i < PFH_MATCH_ENTRIES; ++i) {
      const MatchEntry& entry = match[i];
      if ((entry.ctrl & PFH_MATCH_CTRL_VALID) && entry.group == group && entry.port == port) {
        hit = int(i);
        break;
      }
    }
    if (hit < 0) {
      ++counts[PFH_CNT_DROPPED];
      return;
    }

    // No FIFO room, so the tracker never sees the packet
    if (!fifo_room) {
      ++counts[PFH_CNT_DROPPED];
      return;
    }

    // Admit the packet, cut short if the frame ends early
    auto packet = std::make_shared<Packet>();
    packet->id = next_packet_id++;
    packet->source = line;
    packet->feed = PFH_MATCH_CTRL_FEED(match[size_t(hit)].ctrl);
    packet->tod = tod;
    size_t payload_start = udp + 8;
    size_t payload_end = payload_start + (udp_length - 8);
    packet->frame_error = frame_error;
    ++counts[PFH_CNT_PACKETS];
    if (payload_end > length) {
      payload_end = length;
      packet->frame_error = true;
      ++counts[PFH_CNT_MALFORMED];
    }
    packet->payload.assign(frame.begin() + long(payload_start), frame.begin() + long(payload_end));
    packet->last_cycle = beat_cycle[(length - 1) / 8];
    packet->beat_cycle = beat_cycle;
    packet->payload_offset = payload_start;
    packet->header_cycle = header_cycle(packet->feed, packet->payload.size(), payload_start, 0,
                                        beat_cycle, packet->last_cycle);
    submit(packet);
  }

  uint64_t header_cycle(unsigned feed, size_t payload_size, size_t payload_start, size_t beat_base,
                        const std::vector<uint64_t>& beat_cycle, uint64_t last_cycle) const {
    if (payload_size == 0 || feed >= build.feeds) return last_cycle;
    size_t hdr_len = regs[feed].hdr_len();
    size_t byte = std::min(hdr_len == 0 ? size_t(1) : hdr_len, payload_size) - 1;
    size_t beat = beat_base + (payload_start + byte) / 8;
    return beat < beat_cycle.size() ? beat_cycle[beat] : last_cycle;
  }

  void submit(const PacketPtr& packet) {
    received[packet_key(*packet)] = packet;
    if (packet->header_cycle < now())
      warn("packet " + std::to_string(packet->id) + " header completed before the model time");
    note_arrival(packet);
    schedule(packet, packet->header_cycle, false);
  }

  // Take a recovered packet
  void recovered_packet(unsigned feed, const std::vector<uint8_t>& payload,
                        const std::vector<uint64_t>& beat_cycle, bool error, uint64_t tod) {
    Counters& counts = source_counts[kSourceRecovery];
    if (beat_cycle.size() < 1 + (payload.size() + 7) / 8) {
      warn("recovered packet has too few beat cycles");
      return;
    }
    counters_settled = std::max(counters_settled, beat_cycle.back() + kDecisionSlack + 1);
    // Host software must abandon a packet cut by reset, so its remaining beats are outside the contract
    if (beat_cycle.front() < reset_cycle && beat_cycle.back() >= reset_cycle) {
      warn("recovered packet cut by reset was continued after it instead of being abandoned");
      return;
    }
    if (feed >= build.feeds) {
      ++counts[PFH_CNT_MALFORMED];
      return;
    }
    if (payload.size() > kMaxRecoveredPayload) warn("recovered payload exceeds 2,048 bytes");
    ++counts[PFH_CNT_PACKETS];
    auto packet = std::make_shared<Packet>();
    packet->id = next_packet_id++;
    packet->source = kSourceRecovery;
    packet->feed = feed;
    packet->payload = payload;
    packet->frame_error = error;
    packet->tod = tod;
    packet->last_cycle = beat_cycle.back();
    packet->beat_cycle = beat_cycle;
    packet->payload_offset = 8;
    // A recovered header counts as complete at the last beat, where the block learns the length
    packet->header_cycle = packet->last_cycle;
    submit(packet);
  }

  // Throw away the feed's work at the disable point
  void disable_feed(unsigned f) {
    FeedState& fs = feeds[f];

    // Records of packets still in flight may have left before the disable point
    if (!fs.out.empty()) {
      warn("feed " + std::to_string(f) +
           " disabled with emitted packets or queued records in flight, so its records and counters depend on timing");
      while (!fs.out.empty()) {
        OutItem item = fs.out.front();
        fs.out.pop_front();
        if (item.is_packet && !item.ending) {
          frame(f, item);
          uint64_t& settle = bank_settle[item.slot][item.bank];
          settle = std::max(settle, now() + kRaceGuard);
        } else {
          release(f, item.record);
        }
      }
    }

    // Records the block discards never leave, and the flush bound covers their banks
    clear_departures(f);

    // Held blocks return at the drain rate, so the flush ends within a bound. Messages of the feed
    // still inside the engines keep their bank busy until then.
    unsigned blocks = held(f);
    flush_until[f] = now() + kFlushCyclesPerBlock * blocks + kFlushCycles;
    for (uint64_t& settle : bank_settle[regs[f].slot()]) settle = std::max(settle, flush_until[f]);
    fs = FeedState{};
  }

  bool flushing(unsigned f) const { return now() < flush_until[f]; }

  // Clear the tracker on enable
  void enable_feed(unsigned f) {
    FeedState& fs = feeds[f];
    std::deque<OutItem> out;
    out.swap(fs.out);
    fs = FeedState{};
    fs.out.swap(out);
    fs.next = regs[f].first_sequence();
  }

  // Decode register addresses
  enum class Reg {
    unmapped,
    id,
    build,
    step_limit,
    store_free,
    bank_active,
    bank_busy,
    bank_swap,
    slot_cfg,
    match,
    feed,
    source_counter,
    feed_counter,
    jump,
    microcode,
  };

  struct Address {
    Reg reg = Reg::unmapped;
    unsigned index = 0;
    unsigned sub = 0;
    unsigned word = 0;
  };

  Address decode_address(uint32_t addr) const {
    Address a;
    if ((addr & 3u) || addr > 0x3FFFFu) return a;
    switch (addr) {
      case PFH_REG_ID: a.reg = Reg::id; return a;
      case PFH_REG_BUILD: a.reg = Reg::build; return a;
      case PFH_REG_STEP_LIMIT: a.reg = Reg::step_limit; return a;
      case PFH_REG_STORE_FREE: a.reg = Reg::store_free; return a;
      case PFH_REG_BANK_ACTIVE: a.reg = Reg::bank_active; return a;
      case PFH_REG_BANK_BUSY: a.reg = Reg::bank_busy; return a;
      case PFH_REG_BANK_SWAP: a.reg = Reg::bank_swap; return a;
      default: break;
    }
    if (addr >= PFH_REG_SLOT_CFG(0) && addr < PFH_REG_SLOT_CFG(PFH_PROTO_SLOTS)) {
      if ((addr - PFH_REG_SLOT_CFG(0)) % 8 == 0) {
        a.reg = Reg::slot_cfg;
        a.index = (addr - PFH_REG_SLOT_CFG(0)) / 8;
      }
      return a;
    }
    if (addr >= PFH_REG_MATCH_GROUP(0) && addr < PFH_REG_MATCH_GROUP(PFH_MATCH_ENTRIES)) {
      unsigned sub = (addr - PFH_REG_MATCH_GROUP(0)) % 16;
      if (sub < 12) {
        a.reg = Reg::match;
        a.index = (addr - PFH_REG_MATCH_GROUP(0)) / 16;
        a.sub = sub;
      }
      return a;
    }
    if (addr >= PFH_FEED_BASE(0) && addr < PFH_FEED_BASE(build.feeds)) {
      unsigned offset = (addr - PFH_FEED_BASE(0)) % kFeedBlockBytes;
      bool known = offset <= kHighWater || offset == kFirstSeqLo || offset == kFirstSeqHi ||
                   (offset >= kNextSeqLo && offset <= kHeld);
      if (known) {
        a.reg = Reg::feed;
        a.index = (addr - PFH_FEED_BASE(0)) / kFeedBlockBytes;
        a.sub = offset;
      }
      return a;
    }
    if (addr >= PFH_REG_SRC_CNT_LO(0, 0) && addr < PFH_REG_SRC_CNT_LO(kSources, 0)) {
      unsigned source = (addr - PFH_REG_SRC_CNT_LO(0, 0)) / 64;
      if (source < build.lines || source == kSourceRecovery) {
        a.reg = Reg::source_counter;
        a.index = source;
        a.sub = ((addr - PFH_REG_SRC_CNT_LO(0, 0)) % 64) / 8;
        a.word = (addr % 8) / 4;
      }
      return a;
    }
    if (addr >= PFH_REG_FEED_CNT_LO(0, 0) && addr < PFH_REG_FEED_CNT_LO(build.feeds, 0)) {
      a.reg = Reg::feed_counter;
      a.index = (addr - PFH_REG_FEED_CNT_LO(0, 0)) / 64;
      a.sub = ((addr - PFH_REG_FEED_CNT_LO(0, 0)) % 64) / 8;
      a.word = (addr % 8) / 4;
      return a;
    }
    if (addr >= PFH_REG_JT(0, 0) && addr < PFH_REG_JT(PFH_PROTO_SLOTS, 0)) {
      a.reg = Reg::jump;
      a.index = (addr - PFH_REG_JT(0, 0)) / 1024;
      a.sub = ((addr - PFH_REG_JT(0, 0)) % 1024) / 4;
      return a;
    }
    if (addr >= PFH_REG_UC(0, 0, 0) && addr < PFH_REG_UC(PFH_PROTO_SLOTS, 0, 0)) {
      a.reg = Reg::microcode;
      a.index = (addr - PFH_REG_UC(0, 0, 0)) / 8192;
      a.sub = ((addr - PFH_REG_UC(0, 0, 0)) % 8192) / 16;
      a.word = (addr % 16) / 4;
      return a;
    }
    return a;
  }

  // A refusal decided inside the settling window is taken from the response seen
  uint32_t write(uint32_t addr, uint32_t data, int seen = -1) {
    Address a = decode_address(addr);
    const uint32_t error = PFH_RESP_SLVERR;
    bool settled = seen < 0 || write_predictable(addr, data);
    auto refused = [&](bool busy) { return settled ? busy : seen != int(PFH_RESP_OKAY); };
    switch (a.reg) {
      case Reg::step_limit:
        step_limit = data & 0xFFu;
        return PFH_RESP_OKAY;
      case Reg::slot_cfg:
        slot_cfg[a.index] = data & PFH_SLOT_CFG_TYPE_OFFSET_MASK;
        return PFH_RESP_OKAY;
      case Reg::bank_swap: {
        uint32_t slots = data & 0xFFu;
        if (refused((busy_mask() & slots) != 0)) return error;
        bank_active ^= slots;
        return PFH_RESP_OKAY;
      }
      case Reg::match: {
        MatchEntry& entry = match[a.index];
        if (a.sub == 0) entry.staged_group = data;
        if (a.sub == 4) entry.staged_port = data & 0xFFFFu;
        if (a.sub == 8) {
          entry.group = entry.staged_group;
          entry.port = entry.staged_port;
          entry.ctrl = data & kMaskMatchCtrl;
        }
        return PFH_RESP_OKAY;
      }
      case Reg::feed:
        return write_feed(a.index, a.sub, data, settled ? -1 : seen);
      case Reg::jump: {
        unsigned shadow = ((bank_active >> a.index) & 1u) ^ 1u;
        if (refused(bank_busy(a.index, shadow) || bank_settling(a.index, shadow))) return error;
        model.engine_.write_jump(a.index, shadow, a.sub, data & 0x3FFu);
        return PFH_RESP_OKAY;
      }
      case Reg::microcode: {
        unsigned shadow = ((bank_active >> a.index) & 1u) ^ 1u;
        if (refused(bank_busy(a.index, shadow) || bank_settling(a.index, shadow))) return error;
        auto& stage = choice::kSharedMicrowordStaging ? uc_stage : uc_stage_slot[a.index];
        if (a.word < 3) {
          stage[a.word] = data;
          return PFH_RESP_OKAY;
        }
        Microword uw;
        uw.word = {stage[0], stage[1], stage[2], data};
        model.engine_.write_microword(a.index, shadow, a.sub, uw);
        return PFH_RESP_OKAY;
      }
      case Reg::unmapped:
        return error;
      default:
        return choice::kReadOnlyWriteIsError ? error : PFH_RESP_OKAY;
    }
  }

  uint32_t write_feed(unsigned f, unsigned offset, uint32_t data, int seen = -1) {
    FeedRegs& r = regs[f];
    if (offset == kFeedCtrl) {
      bool was_enabled = r.enabled();
      bool enabling = !was_enabled && (data & PFH_FEED_CTRL_ENABLE);
      bool refused = seen >= 0 ? seen != int(PFH_RESP_OKAY) : enabling && flushing(f);
      if (enabling && refused) return PFH_RESP_SLVERR;
      r.ctrl = data & kMaskFeedCtrl;
      if (was_enabled && !r.enabled()) disable_feed(f);
      // The block may decide a packet up to kDecisionSlack cycles late, so one
      // dropped just before the enable may be taken by the block
      uint64_t dropped = last_disabled_drop[f];
      if (!was_enabled && r.enabled() && dropped != kNever && now() - dropped < kRaceGuard)
        warn("feed " + std::to_string(f) + " enabled within the timing tolerance of a packet dropped while disabled");
      if (!was_enabled && r.enabled() && choice::kEnableResetsTracker) enable_feed(f);
      return PFH_RESP_OKAY;
    }
    if (offset >= kNextSeqLo) return choice::kReadOnlyWriteIsError ? PFH_RESP_SLVERR : PFH_RESP_OKAY;
    if (r.enabled()) return PFH_RESP_SLVERR;
    switch (offset) {
      case kHdrSession: r.hdr_session = data & kMaskHdrSession; break;
      case kHdrSeq: r.hdr_seq = data & kMaskHdrOther; break;
      case kHdrCount: r.hdr_count = data & kMaskHdrOther; break;
      case kFraming: r.framing = data & kMaskFraming; break;
      case kMsg: r.msg = data & kMaskMsg; break;
      case kHold: r.hold = data & kMaskHold; break;
      case kAbandon: r.abandon = data & kMaskAbandon; break;
      case kQuota: r.quota = data & kMaskBlocks; break;
      case kDrainThreshold: r.drain_threshold = data & kMaskBlocks; break;
      case kHighWater: r.high_water = data & kMaskBlocks; break;
      case kFirstSeqLo: r.first_lo = data; break;
      case kFirstSeqHi: r.first_hi = data; break;
      default: return PFH_RESP_SLVERR;
    }
    return PFH_RESP_OKAY;
  }

  uint32_t read(uint32_t addr, uint32_t& resp) {
    Address a = decode_address(addr);
    resp = PFH_RESP_OKAY;
    switch (a.reg) {
      case Reg::id: return PFH_ID_VALUE;
      case Reg::build:
        return (build.lines & 0xFu) | ((build.feeds & 0xFu) << 4) | ((build.engines & 0xFu) << 8) |
               ((build.store_kib() & 0xFFFFu) << 16);
      case Reg::step_limit: return step_limit;
      case Reg::store_free: return store_free() & kMaskBlocks;
      case Reg::bank_active: return bank_active;
      case Reg::bank_busy: return busy_mask();
      case Reg::slot_cfg: return slot_cfg[a.index];
      case Reg::match: {
        const MatchEntry& entry = match[a.index];
        if (a.sub == 0) return entry.staged_group;
        if (a.sub == 4) return entry.staged_port;
        return entry.ctrl;
      }
      case Reg::feed: return read_feed(a.index, a.sub);
      case Reg::source_counter: return read_counter(addr, a.word, source_value(a.index, a.sub));
      case Reg::feed_counter: return read_counter(addr, a.word, feed_counts[a.index][a.sub]);
      default:
        resp = PFH_RESP_SLVERR;
        return 0;
    }
  }

  // Source counters that are not kept read 0
  uint64_t source_value(unsigned source, unsigned k) const {
    if (k == PFH_CNT_GAPS || k == PFH_CNT_RECOVERED || k == PFH_CNT_ERRORS) return 0;
    return source_counts[source][k];
  }

  uint32_t read_counter(uint32_t addr, unsigned word, uint64_t value) {
    uint32_t low_addr = addr & ~7u;
    value &= (uint64_t(1) << 48) - 1;
    if (word == 0) {
      counter_latch[low_addr] = uint32_t(value >> 32);
      return uint32_t(value);
    }
    return counter_latch[low_addr] & 0xFFFFu;
  }

  uint32_t read_feed(unsigned f, unsigned offset) {
    FeedRegs& r = regs[f];
    const FeedState& fs = feeds[f];
    switch (offset) {
      case kFeedCtrl: return r.ctrl;
      case kHdrSession: return r.hdr_session;
      case kHdrSeq: return r.hdr_seq;
      case kHdrCount: return r.hdr_count;
      case kFraming: return r.framing;
      case kMsg: return r.msg;
      case kHold: return r.hold;
      case kAbandon: return r.abandon;
      case kQuota: return r.quota;
      case kDrainThreshold: return r.drain_threshold;
      case kHighWater: return r.high_water;
      case kFirstSeqLo: return r.first_lo;
      case kFirstSeqHi: return r.first_hi;
      case kNextSeqLo:
        r.next_hi_latch = uint32_t(fs.next >> 32);
        return uint32_t(fs.next);
      case kNextSeqHi: return r.next_hi_latch;
      case kSessionLo:
        r.session_hi_latch = uint32_t(fs.session >> 32);
        return uint32_t(fs.session);
      case kSessionHi: return r.session_hi_latch;
      case kState:
        return (direct_mode(f) ? PFH_STATE_DIRECT : 0u) | (flushing(f) ? PFH_STATE_FLUSHING : 0u) |
               (unsigned(fs.gaps.size()) << 8);
      case kHeld: return held(f) & kMaskBlocks;
      default: return 0;
    }
  }

  // Published gaps lie below P and no longer hold the feed
  bool direct_mode(unsigned f) const {
    const FeedState& fs = feeds[f];
    for (const Gap& gap : fs.gaps) {
      if (!gap.published) return false;
    }
    return fs.held.empty() && fs.pending_new.empty();
  }
  unsigned held(unsigned f) const { return feeds[f].held_blocks + feeds[f].pending_blocks; }

  unsigned store_free() const {
    unsigned used = 0;
    for (unsigned f = 0; f < build.feeds; ++f) used += held(f);
    return build.store_blocks - used;
  }

  // Treat a deadline close to now like traffic, the block may not have acted yet
  bool feed_in_flight(unsigned f) const {
    auto near = [this](uint64_t cycle) {
      if (cycle == kNever) return false;
      uint64_t distance = cycle > now() ? cycle - now() : now() - cycle;
      return distance < kRaceGuard;
    };
    const FeedState& fs = feeds[f];
    return !fs.out.empty() || !fs.waiting.empty() || near(fs.last_deadline) || near(next_deadline(f).cycle);
  }

  bool in_flight() const {
    if (!events.empty()) return true;
    for (unsigned f = 0; f < build.feeds; ++f) {
      if (feed_in_flight(f)) return true;
    }
    return false;
  }

  // The block reads a drained packet out of the store while its records are
  // produced, which can take thousands of cycles. The model drains at once,
  // so the store's state is known only once the drained records have left.
  bool draining(unsigned f) const {
    for (const Departure& departure : departing[f]) {
      if (departure.drained) return true;
    }
    return false;
  }

  // A feed's status follows only its own packets, decisions, deadlines and drains
  bool feed_status_in_flight(unsigned f) const {
    if (feed_in_flight(f) || draining(f) || redecision_pending(f)) return true;
    auto queue = events;
    for (; !queue.empty(); queue.pop()) {
      if (queue.top().packet->feed == f) return true;
    }
    return false;
  }

  bool any_flushing() const {
    for (unsigned f = 0; f < build.feeds; ++f) {
      if (flushing(f)) return true;
    }
    return false;
  }

  bool predictable(uint32_t addr) const {
    Address a = decode_address(addr);
    switch (a.reg) {
      case Reg::bank_busy:
        return !in_flight() && settling_mask() == 0;
      case Reg::store_free: {
        for (unsigned f = 0; f < build.feeds; ++f) {
          if (draining(f)) return false;
        }
        return !in_flight() && !any_flushing();
      }
      case Reg::source_counter:
      case Reg::feed_counter:
        for (unsigned f = 0; f < build.feeds; ++f) {
          if (redecision_pending(f)) return false;
        }

        // Gap and error records are counted as the block places them, which an output stall delays
        if (a.reg == Reg::feed_counter && (a.sub == PFH_CNT_GAPS || a.sub == PFH_CNT_ERRORS) &&
            !departing[a.index].empty())
          return false;
        return !in_flight() && now() >= counters_settled;
      case Reg::feed:
        if (a.sub >= kNextSeqLo) return !feed_status_in_flight(a.index) && !flushing(a.index);
        return true;
      default:
        return true;
    }
  }
};

// Forward the public calls

Model::Model(const Build& build) : build_(build) {
  if (build.lines == 0 || build.lines > 8 || build.feeds == 0 || build.feeds > 4)
    throw std::invalid_argument("unsupported build");
  impl_ = std::make_unique<Impl>(*this, build_);
}

Model::~Model() = default;

void Model::reset() {
  impl_->reset();
  ++impl_->epoch;
}

uint32_t Model::write_reg(uint32_t addr, uint32_t data) { return impl_->write(addr, data); }

bool Model::write_predictable(uint32_t addr, uint32_t data) const {
  return impl_->write_predictable(addr, data);
}

uint32_t Model::write_reg_seen(uint32_t addr, uint32_t data, uint32_t response) {
  return impl_->write(addr, data, int(response));
}

uint32_t Model::read_reg(uint32_t addr, uint32_t* resp) {
  uint32_t response = PFH_RESP_OKAY;
  uint32_t value = impl_->read(addr, response);
  if (resp) *resp = response;
  return value;
}

bool Model::reg_predictable(uint32_t addr) const { return impl_->predictable(addr); }

void Model::line_frame(unsigned line, const std::vector<uint8_t>& frame,
                       const std::vector<uint64_t>& beat_cycle, bool frame_error, uint64_t tod,
                       bool fifo_room) {
  if (line >= build_.lines) throw std::out_of_range("line outside the build");
  impl_->line_frame(line, frame, beat_cycle, frame_error, tod, fifo_room);
}

void Model::recovered_packet(unsigned feed, const std::vector<uint8_t>& payload,
                             const std::vector<uint64_t>& beat_cycle, bool error, uint64_t tod) {
  impl_->recovered_packet(feed, payload, beat_cycle, error, tod);
}

void Model::line_headless_frame(unsigned line, const std::vector<uint8_t>& rest,
                                const std::vector<uint64_t>& beat_cycle, bool frame_error, uint64_t tod,
                                bool fifo_room) {
  if (line >= build_.lines) throw std::out_of_range("line outside the build");
  if (!beat_cycle.empty() && beat_cycle.front() < impl_->reset_cycle)
    impl_->warn("line " + std::to_string(line) + " remainder of a cut frame starts before the reset ended");
  impl_->line_frame(line, rest, beat_cycle, frame_error, tod, fifo_room);
}

void Model::advance_to(uint64_t cycle) { impl_->advance_to(cycle); }

std::deque<Record>& Model::records(unsigned feed) { return impl_->records.at(feed); }
std::deque<Request>& Model::requests(unsigned feed) { return impl_->requests.at(feed); }

const Counters& Model::source_counters(unsigned source) const {
  return impl_->source_counts.at(source);
}
const Counters& Model::feed_counters(unsigned feed) const { return impl_->feed_counts.at(feed); }

const Counters& Model::source_either(unsigned source) const { return impl_->source_either.at(source); }

const Counters& Model::feed_either(unsigned feed) const { return impl_->feed_either.at(feed); }

void Model::read_slack(uint32_t addr, uint32_t* below, uint32_t* above) const {
  *below = 0;
  *above = 0;
  for (unsigned k : {unsigned(PFH_CNT_DUPLICATES), unsigned(PFH_CNT_LATE)}) {
    unsigned other = k == PFH_CNT_LATE ? PFH_CNT_DUPLICATES : PFH_CNT_LATE;
    const Counters* either = nullptr;
    for (unsigned s = 0; s < kSources && !either; ++s)
      if (addr == PFH_REG_SRC_CNT_LO(s, k)) either = &impl_->source_either[s];
    for (unsigned f = 0; f < impl_->build.feeds && !either; ++f)
      if (addr == PFH_REG_FEED_CNT_LO(f, k)) either = &impl_->feed_either[f];
    if (!either) continue;
    *below = uint32_t((*either)[k]);
    *above = uint32_t((*either)[other]);
  }
}

uint64_t Model::next_sequence(unsigned feed) const { return impl_->feeds.at(feed).next; }
uint64_t Model::session(unsigned feed) const { return impl_->feeds.at(feed).session; }
unsigned Model::open_gaps(unsigned feed) const { return unsigned(impl_->feeds.at(feed).gaps.size()); }
unsigned Model::held_blocks(unsigned feed) const { return impl_->held(feed); }
bool Model::direct_mode(unsigned feed) const { return impl_->direct_mode(feed); }
bool Model::flushing(unsigned feed) const { return impl_->flushing(feed); }

void Model::follow_record_output() { impl_->follow_output = true; }
void Model::record_left(unsigned feed) { impl_->record_left(feed); }

void Model::packets_seen(const std::set<std::pair<unsigned, uint64_t>>& seen,
                         const std::set<std::pair<unsigned, uint64_t>>& quota,
                         const std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>>& quota_after,
                         const std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>>& first_record) {
  impl_->seen_known = true;
  impl_->seen_packets = seen;
  impl_->seen_quota = quota;
  impl_->quota_after = quota_after;
  impl_->first_record = first_record;
  impl_->record_order.assign(impl_->build.feeds, {});
  for (const auto& entry : first_record)
    if (entry.second.first < impl_->build.feeds) impl_->record_order[entry.second.first][entry.second.second] = entry.first;
}

void Model::records_seen(const std::vector<RecordSeen>& seen) { impl_->records_seen(seen); }
void Model::records_seen(unsigned feed, const std::vector<std::pair<unsigned, Record>>& order) {
  if (feed >= impl_->seen_order.size()) impl_->seen_order.resize(feed + 1);
  Impl::SeenOrder& seen = impl_->seen_order[feed];
  seen.known = true;
  seen.packets.clear();
  seen.inserted.clear();
  seen.pending_from = 0;
  std::set<Impl::PacketKey> placed;
  for (size_t i = 0; i < order.size(); ++i) {
    unsigned epoch = order[i].first;
    const Record& record = order[i].second;
    if (record.source() != PFH_SOURCE_NONE) {
      Impl::PacketKey key{epoch, record.source(), record.time()};
      if (placed.insert(key).second) seen.packets.push_back({long(i), key});
    } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      Impl::SeenInserted inserted;
      inserted.position = long(i);
      inserted.epoch = epoch;
      inserted.kind = record.kind();
      inserted.cause = record.index();
      inserted.first = record.body_word(0);
      inserted.count = record.body_word(1);
      seen.inserted.push_back(inserted);
    }
  }
}

void Model::requests_seen(unsigned feed, const std::vector<SeenRequest>& sent) {
  if (feed >= impl_->seen_order.size()) impl_->seen_order.resize(feed + 1);
  impl_->seen_order[feed].requests = sent;
}

void Model::flush_seen_done(unsigned feed) {
  uint64_t& until = impl_->flush_until.at(feed);
  until = std::min(until, now_);
}
unsigned Model::store_free() const { return impl_->store_free(); }

}  // namespace pfh
