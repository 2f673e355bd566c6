// Random held-mode stress under loss

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>

#include "frame_parse.h"
#include "tests.h"
#include "verilated.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr double kCyclesPerNs = 0.425;
constexpr unsigned kWireOverhead = 8 + 4 + 12;
constexpr unsigned kStoreHeaderBytes = 32;
constexpr unsigned kBlockBytes = 64;

// Twice the block's decision and deadline slack, the least distance kept
// between a deadline and any packet that could fill its gap
constexpr uint64_t kMargin = 256;

// Mid-run counter reads, which the model compares where it can place them
constexpr uint64_t kReadEvery = 5000;

using UnitKey = std::pair<uint64_t, unsigned>;

enum class Answer { AtOnce, Late, AfterAbandon, Never };

const char *answer_name(Answer answer) {
  switch (answer) {
    case Answer::AtOnce: return "at once";
    case Answer::Late: return "late";
    case Answer::AfterAbandon: return "after the abandon deadline";
    default: return "never";
  }
}

struct StoredPacket {
  uint64_t session;
  uint64_t first;
  uint64_t units;
  std::vector<uint8_t> payload;
};

struct FeedPlan {
  unsigned feed = 0;
  unsigned line_a = 0;
  unsigned line_b = 0;
  const FeedFormat *format = nullptr;
  uint64_t first_seq = 1;
  bool publish = false;
  uint32_t hold = 0;
  uint32_t abandon = 0;
  uint64_t skew = 0;
  double load = 1.0;
  double loss_a = 0;
  double loss_b = 0;
  Answer answer = Answer::AtOnce;
  uint64_t answer_delay = 0;
  uint32_t quota = 0;
  bool small_quota = false;
  unsigned session_from = 0;  // first frame of the second session, 0 for none
  uint64_t disable_at = 0;    // cycles from the first frame, 0 for no disable
  std::set<unsigned> lost_a, lost_b, errors_a, errors_b;
  std::vector<uint64_t> times;  // frame start from the first frame, in cycles
  std::vector<StoredPacket> server_copy;
};

struct PendingAnswer {
  uint64_t due;
  unsigned feed;
  const std::vector<uint8_t> *payload;
};

uint64_t unit_mask(const FeedFormat &format) { return format.sequence.wide ? ~0ull : 0xFFFFFFFFull; }

std::vector<uint8_t> udp_payload_of(const std::vector<uint8_t> &bytes) {
  ParsedFrame parsed = parse_frame(bytes);
  if (!parsed.udp) return {};
  return std::vector<uint8_t>(bytes.begin() + parsed.payload_offset,
                              bytes.begin() + parsed.payload_offset + parsed.payload_length);
}

// Offset of unit a from unit b in the feed's sequence width
int64_t unit_offset(const FeedFormat &format, uint64_t a, uint64_t b) {
  uint64_t difference = (a - b) & unit_mask(format);
  if (format.sequence.wide) return int64_t(difference);
  return int64_t(int32_t(uint32_t(difference)));
}

double uniform(std::mt19937_64 &draw, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(draw);
}

uint64_t between(std::mt19937_64 &draw, uint64_t low, uint64_t high) {
  return high <= low ? low : low + draw() % (high - low + 1);
}

// Cycles of one frame on the wire at a rate
double wire_cycles(const std::vector<uint8_t> &bytes, double gbps) {
  double wire = double(std::max<size_t>(bytes.size(), 60) + kWireOverhead);
  return wire * 8.0 / gbps * kCyclesPerNs;
}

// Store blocks a feed takes per cycle at full line rate
double full_rate_blocks(const std::vector<PcapFrame> &frames, double gbps) {
  double blocks = 0, cycles = 0;
  for (auto &frame : frames) {
    size_t payload = udp_payload_of(frame.bytes).size();
    blocks += double((kStoreHeaderBytes + payload + kBlockBytes - 1) / kBlockBytes);
    cycles += wire_cycles(frame.bytes, gbps);
  }
  return cycles > 0 ? blocks / cycles : 0;
}

// Give a frame the second session's ID, one above the first
void next_session(std::vector<uint8_t> &bytes, const FeedFormat &format) {
  ParsedFrame parsed = parse_frame(bytes);
  const HeaderField &field = format.session;
  unsigned width = field.wide ? 8 : 4;
  uint8_t *payload = bytes.data() + parsed.payload_offset;
  uint64_t value = field.read(payload) + 1;
  for (unsigned k = 0; k < width; ++k) {
    unsigned shift = field.big_endian ? 8 * (width - 1 - k) : 8 * k;
    payload[field.offset + k] = uint8_t(value >> shift);
  }
}

// Lose a burst of consecutive frames on one line
void lose_burst(std::mt19937_64 &draw, size_t frames, unsigned longest, std::set<unsigned> &lost) {
  unsigned length = unsigned(between(draw, 2, longest));
  unsigned start = unsigned(between(draw, 1, frames - length - 1));
  for (unsigned n = start; n < start + length; ++n) lost.insert(n);
}

// Draw everything about one feed from the test's seed
FeedPlan draw_plan(Bench &bench, std::mt19937_64 &draw, unsigned feed, double gbps) {
  FeedPlan plan;
  plan.feed = feed;
  plan.line_a = bench.shape.lines == 8 ? 2 * feed : 0;
  plan.line_b = plan.line_a + 1;
  plan.format = find_format(bench.case_formats.at(feed));
  auto first = bench.case_params.find("first_seq_" + std::to_string(feed));
  if (first == bench.case_params.end()) bench.abort_test("case lacks first_seq_" + std::to_string(feed));
  plan.first_seq = strtoull(first->second.c_str(), nullptr, 0);
  const std::vector<PcapFrame> &frames = bench.case_lines.at(plan.line_a);

  // Timers that keep the longest hold at line rate inside the quota
  plan.publish = draw() % 2;
  plan.load = 1.0;
  plan.quota = bench.shape.store_blocks() / bench.shape.feeds - 1;
  double rate = full_rate_blocks(frames, gbps);
  double room = double(plan.quota - PFH_HIGH_WATER_RESET - 64);
  uint64_t budget = std::max<uint64_t>(3000, uint64_t(room / (2.0 * rate)));
  plan.hold = uint32_t(between(draw, 800, std::min<uint64_t>(4250, budget / 2)));
  plan.abandon = plan.hold + uint32_t(between(draw, 1200, std::max<uint64_t>(1200, budget - plan.hold)));

  // Skew from none to the edge of the hold window
  unsigned skew_kind = unsigned(draw() % 5);
  uint64_t widest = plan.hold - kMargin;
  plan.skew = skew_kind == 0 ? 0 : skew_kind == 1 ? widest : between(draw, 0, widest);

  // A feed with a small quota meets the high-water mark behind a long loss,
  // at most 40% of the hold time after the loss, to stay clear of the hold deadline
  plan.small_quota = draw() % 3 == 0;
  if (plan.small_quota)
    plan.quota = uint32_t(PFH_HIGH_WATER_RESET + rate * double(plan.hold) * uniform(draw, 0.2, 0.4));

  // Independent loss per line, bursts, and units lost on both lines
  plan.loss_a = uniform(draw, 0.005, 0.03);
  plan.loss_b = uniform(draw, 0.005, 0.03);
  for (unsigned n = 1; n < frames.size(); ++n) {
    if (uniform(draw, 0, 1) < plan.loss_a) plan.lost_a.insert(n);
    if (uniform(draw, 0, 1) < plan.loss_b) plan.lost_b.insert(n);
  }
  unsigned bursts = unsigned(draw() % 3);
  for (unsigned k = 0; k < bursts; ++k) {
    bool on_a = draw() % 2;
    lose_burst(draw, frames.size(), 8, on_a ? plan.lost_a : plan.lost_b);
  }
  unsigned both = unsigned(between(draw, 1, 3)) + (plan.small_quota ? 2 : 0);
  for (unsigned k = 0; k < both; ++k) {
    std::set<unsigned> burst;
    lose_burst(draw, frames.size(), plan.small_quota && k == 0 ? 12 : 3, burst);
    plan.lost_a.insert(burst.begin(), burst.end());
    plan.lost_b.insert(burst.begin(), burst.end());
  }

  // Frame errors on either line, anywhere in the run
  if (draw() % 2) {
    double rate_a = uniform(draw, 0.002, 0.01);
    double rate_b = uniform(draw, 0.0, 0.005);
    for (unsigned n = 1; n < frames.size(); ++n) {
      if (!plan.lost_a.count(n) && uniform(draw, 0, 1) < rate_a) plan.errors_a.insert(n);
      if (!plan.lost_b.count(n) && uniform(draw, 0, 1) < rate_b) plan.errors_b.insert(n);
    }
  }

  // A session change in mid-run, with the last old packet and the first new
  // one whole on A. A lost last packet would end the old session unseen, and
  // the second session starts at its first packet.
  if (draw() % 3 == 0) {
    plan.session_from = unsigned(between(draw, frames.size() / 3, 2 * frames.size() / 3));
    for (unsigned n : {plan.session_from - 1, plan.session_from}) {
      plan.lost_a.erase(n);
      plan.errors_a.erase(n);
    }
  }

  // Recovery server answers, placed well clear of the hold and abandon deadlines
  plan.answer = Answer(draw() % 4);
  uint32_t span = plan.abandon - plan.hold;
  if (plan.answer == Answer::AtOnce) plan.answer_delay = between(draw, 20, 300);
  if (plan.answer == Answer::Late) plan.answer_delay = between(draw, span / 4, span / 2);
  if (plan.answer == Answer::AfterAbandon) plan.answer_delay = span + between(draw, 1000, 3000);

  // A disable in mid-run, enabled again once the flush is over. The feed
  // then starts at its first packet, because FIRST_SEQ lies behind.
  if (!plan.session_from && draw() % 4 == 0) plan.disable_at = 1;

  // Place every frame at line rate
  double offset = 0;
  for (auto &frame : frames) {
    plan.times.push_back(uint64_t(offset));
    offset += wire_cycles(frame.bytes, gbps) / plan.load;
  }

  if (plan.disable_at) plan.disable_at = plan.times[between(draw, frames.size() / 4, frames.size() / 2)];

  // Server's own copy of every packet, in the session the lines carry
  const std::vector<PcapFrame> &copies = bench.case_feeds.at(feed);
  for (unsigned n = 0; n < copies.size(); ++n) {
    std::vector<uint8_t> bytes = copies[n].bytes;
    if (plan.session_from && n >= plan.session_from) next_session(bytes, *plan.format);
    std::vector<uint8_t> payload = udp_payload_of(bytes);
    PayloadView view = view_payload(*plan.format, payload);
    if (!view.header_ok) continue;
    uint64_t units = plan.format->per_packet ? 1 : view.count;
    if (units) plan.server_copy.push_back({view.session, view.sequence, units, payload});
  }
  return plan;
}

void print_plan(const FeedPlan &plan) {
  printf("  feed %u (%s): %s, hold %u, abandon %u, skew %" PRIu64 ", quota %u, loss A %.3f B %.3f, server %s",
         plan.feed, plan.format->name.c_str(), plan.publish ? "publish-through" : "stall", plan.hold, plan.abandon,
         plan.skew, plan.quota, plan.loss_a, plan.loss_b, answer_name(plan.answer));
  if (plan.answer != Answer::Never) printf(" after %" PRIu64 " cycles", plan.answer_delay);
  if (plan.session_from) printf(", second session from frame %u", plan.session_from);
  if (plan.disable_at) printf(", disabled at cycle %" PRIu64, plan.disable_at);
  printf("\n");
  auto list = [](const char *what, const std::set<unsigned> &frames) {
    printf("    %s (%zu):", what, frames.size());
    for (unsigned n : frames) printf(" %u", n);
    printf("\n");
  };
  list("lost on A", plan.lost_a);
  list("lost on B", plan.lost_b);
  list("frame errors on A", plan.errors_a);
  list("frame errors on B", plan.errors_b);
}

// Units a line delivered whole, and those no line delivered whole. Under
// per-packet numbering a packet that ends short after releasing a message is
// not given back, so the rest of a packet with a frame error on A may be lost
// although B delivered it.
struct Delivery {
  std::set<UnitKey> delivered;
  std::set<uint64_t> missing;
  std::set<UnitKey> may_be_lost;
};

Delivery expected_delivery(Bench &bench, const FeedPlan &plan) {
  Delivery delivery;
  const FeedFormat &format = *plan.format;
  uint64_t mask = unit_mask(format);
  const std::vector<PcapFrame> &frames = bench.case_lines.at(plan.line_a);
  for (unsigned n = 0; n < frames.size(); ++n) {
    PayloadView view = view_payload(format, udp_payload_of(frames[n].bytes));
    bool whole_a = !plan.lost_a.count(n) && !plan.errors_a.count(n);
    bool whole_b = !plan.lost_b.count(n) && !plan.errors_b.count(n);
    bool whole = whole_a || whole_b;
    bool errored = plan.errors_a.count(n) || plan.errors_b.count(n);
    for (unsigned i = 0; i < view.message_offset.size(); ++i) {
      uint64_t unit = (format.per_packet ? view.sequence : view.sequence + i) & mask;
      UnitKey key{unit, format.per_packet ? i : 0};
      if (whole) delivery.delivered.insert(key);
      else delivery.missing.insert(unit);
      if (whole && format.per_packet && errored) delivery.may_be_lost.insert(key);
    }
  }
  return delivery;
}

// Every unit a line delivered leaves exactly once, live, and outside every
// gap record, unless the store quota gave it up. Units no line delivered
// leave at most once.
void check_delivery(Bench &bench, const FeedPlan &plan, const Delivery &delivery) {
  unsigned feed = plan.feed;
  if (plan.disable_at) {
    printf("  feed %u was disabled and enabled again, so the model and the invariants judge it alone\n", feed);
    return;
  }
  const FeedFormat &format = *plan.format;
  uint64_t mask = unit_mask(format);
  bool errored = !plan.errors_a.empty() || !plan.errors_b.empty();
  std::map<UnitKey, unsigned> seen;
  unsigned reports = 0, gap_records = 0, error_records = 0, recovered = 0, out_of_order = 0;
  unsigned quota_records = 0, session_records = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 5) bench.fail("feed " + std::to_string(feed) + " " + text);
  };

  // Collect the units that quota declarations gave up
  std::set<uint64_t> given_up;
  for (auto &record : bench.records) {
    bool gap = record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON;
    if (record.feed() != feed || !gap || record.index() != PFH_CAUSE_QUOTA) continue;
    uint64_t first = record.field64(PFH_REC_BODY);
    uint64_t count = record.field64(PFH_REC_BODY + 8);
    for (uint64_t i = 0; i < count && i < 100000; ++i) given_up.insert((first + i) & mask);
  }

  for (auto &record : bench.records) {
    if (record.feed() != feed) continue;
    if (record.kind() == PFH_KIND_MESSAGE) {
      UnitKey key{record.sequence() & mask, format.per_packet ? record.index() : 0};
      ++seen[key];
      recovered += (record.flags() & PFH_FLAG_RECOVERED) != 0;
      out_of_order += (record.flags() & PFH_FLAG_OUT_OF_ORDER) != 0;
      bool whole = delivery.delivered.count(key);
      if (whole && (record.flags() & PFH_FLAG_OUT_OF_ORDER) && !given_up.count(key.first))
        report("emitted a unit a line delivered out of order: " + record.describe());
      if (!whole && !delivery.missing.count(key.first)) report("emitted a unit nobody sent: " + record.describe());
    } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      ++gap_records;
      if (record.index() == PFH_CAUSE_QUOTA) {
        ++quota_records;
        continue;
      }
      uint64_t first = record.field64(PFH_REC_BODY);
      uint64_t count = record.field64(PFH_REC_BODY + 8);
      for (uint64_t i = 0; i < count; ++i) {
        uint64_t unit = (first + i) & mask;
        if (delivery.missing.count(unit) || given_up.count(unit)) continue;
        report("gap record covers unit " + std::to_string(unit) + " that a line delivered: " + record.describe());
        break;
      }
    } else if (record.kind() == PFH_KIND_ERROR && record.index() == PFH_CAUSE_FRAME_ERROR && errored) {
      ++error_records;
    } else if (record.kind() == PFH_KIND_SESSION && plan.session_from) {
      ++session_records;
    } else {
      report("unexpected record: " + record.describe());
    }
  }
  if (plan.session_from && session_records != 1)
    report("emitted " + std::to_string(session_records) + " session records for one session change");

  // Count what is missing and what repeats
  size_t missing = 0, repeated = 0, cut = 0, dropped_units = 0;
  for (auto &key : delivery.delivered) {
    auto found = seen.find(key);
    if (found == seen.end() && delivery.may_be_lost.count(key)) ++cut;
    else if (found == seen.end() && given_up.count(key.first)) ++dropped_units;
    else if (found == seen.end()) ++missing;
    else if (found->second > 1) ++repeated;
  }
  for (auto &entry : seen)
    if (!delivery.delivered.count(entry.first) && entry.second > 1) ++repeated;
  printf("  feed %u: %zu messages delivered by a line, %zu missing, %zu repeated, %zu lost behind a frame error, "
         "%zu given up to the quota, %zu units lost on both lines, %u gap records (%u of cause quota), %u frame "
         "error records, %u session records, %u recovered and %u out-of-order records\n",
         feed, delivery.delivered.size(), missing, repeated, cut, dropped_units, delivery.missing.size(), gap_records,
         quota_records, error_records, session_records, recovered, out_of_order);
  if (missing) report(std::to_string(missing) + " messages a line delivered were never emitted");
  if (repeated) report(std::to_string(repeated) + " messages were emitted more than once");

  // Check the feed counters against the records
  uint64_t gaps = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_GAPS));
  uint64_t errors = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_ERRORS));
  uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
  uint64_t malformed = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_MALFORMED));
  if (gaps != gap_records) report("gaps counter " + std::to_string(gaps) + " differs from its gap records");
  if (errors != error_records) report("errors counter " + std::to_string(errors) + " differs from its error records");
  if (dropped && !plan.small_quota)
    report("dropped " + std::to_string(dropped) + " packets for lack of store room inside its quota");
  if (malformed) report("counted " + std::to_string(malformed) + " malformed packets");
  for (unsigned line : {plan.line_a, plan.line_b}) {
    uint64_t line_dropped = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
    uint64_t line_malformed = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_MALFORMED));
    if (line_dropped || line_malformed)
      report("line " + std::to_string(line) + " dropped " + std::to_string(line_dropped) + " and counted " +
             std::to_string(line_malformed) + " malformed frames");
  }
}

// Record sink: always ready, random, or in bursts of stall
struct Sink {
  unsigned mode = 0;
  double ready = 1.0;
  double stall_start = 0;
  uint64_t stall_left = 0;
  uint64_t longest = 0;

  void step(Bench &bench, std::mt19937_64 &draw) {
    if (mode != 2) return;
    if (stall_left) {
      --stall_left;
      bench.sink_ready = 0.0;
      return;
    }
    bench.sink_ready = 1.0;
    if (uniform(draw, 0, 1) < stall_start) stall_left = between(draw, 8, longest);
  }
};

}  // namespace

void test_loss_random(Bench &bench) {
  bench.reset();
  if (!bench.load_case("loss_random")) return;
  std::mt19937_64 draw(bench.seed * 0x9E3779B97F4A7C15ull + 0x105);
  double gbps = bench.shape.lines == 8 ? 25.0 : 10.0;

  // Draw every feed's plan
  std::vector<FeedPlan> plans;
  for (auto &entry : bench.case_formats) plans.push_back(draw_plan(bench, draw, entry.first, gbps));
  for (auto &plan : plans) print_plan(plan);

  // Draw the output and handshake backpressure
  // Line rate on every feed leaves the output little spare, so the stalls are milder than the loads'
  Sink sink;
  sink.mode = unsigned(draw() % 3);
  if (sink.mode == 1) bench.sink_ready = uniform(draw, 0.8, 0.97);
  if (sink.mode == 2) {
    sink.longest = between(draw, 20, 150);
    sink.stall_start = uniform(draw, 0.001, 0.003);
  }
  bench.server.settings.enabled = false;
  bench.server.settings.ready = uniform(draw, 0.3, 1.0);
  bench.server.settings.valid = uniform(draw, 0.5, 1.0);
  const char *sink_names[] = {"always ready", "ready at random", "stalled in bursts"};
  printf("  record output %s", sink_names[sink.mode]);
  if (sink.mode == 1) printf(" in %.0f%% of cycles", 100 * bench.sink_ready);
  if (sink.mode == 2) printf(", up to %" PRIu64 " cycles at a chance of %.4f a cycle", sink.longest, sink.stall_start);
  printf(", m_req_tready %.2f, s_rcv_tvalid %.2f\n", bench.server.settings.ready, bench.server.settings.valid);

  // A reset in mid-run on a quarter of the seeds, after which every feed
  // starts at its first packet
  bool with_reset = draw() % 4 == 0;
  uint64_t reset_at = 0;
  if (with_reset) {
    const FeedPlan &first = plans.front();
    reset_at = first.times[between(draw, first.times.size() / 4, first.times.size() / 2)];
    for (auto &plan : plans) plan.disable_at = 0;
    printf("  reset at cycle %" PRIu64 ", no feed disabled\n", reset_at);
  }

  // Configure the feeds, at the start and after the reset
  auto configure = [&](bool first_seen) {
    for (auto &plan : plans) {
      const FeedFormat &format = *plan.format;
      if (!bench.programs.count(format.name)) {
        MicroProgram program;
        std::string error;
        if (!assemble_microcode(bench.source_root + "/dv/tests/cases/" + format.microcode, program, error)) {
          bench.fail(error);
          return false;
        }
        bench.programs[format.name] = program;
      }
      if (!bench.load_microcode(plan.feed, bench.programs[format.name])) return false;
      uint32_t ctrl = plan.publish ? PFH_FEED_CTRL_PUBLISH : 0;
      if (plan.session_from || first_seen) ctrl |= PFH_FEED_CTRL_FIRST_SEEN;
      if (!bench.configure_feed(plan.feed, format, ctrl, plan.first_seq, plan.hold, plan.abandon)) return false;
      if (bench.write(PFH_REG_QUOTA(plan.feed), plan.quota) != PFH_RESP_OKAY) {
        bench.fail("QUOTA write refused on feed " + std::to_string(plan.feed));
        return false;
      }
    }
    if (!bench.program_match(bench.case_match)) return false;
    for (auto &plan : plans)
      if (!bench.enable_feed(plan.feed, true)) return false;
    return true;
  };
  bench.note("configuring");
  if (!configure(false)) return;

  // Queue every frame at its time, B behind A by the skew
  bench.note("sending frames at line rate");
  MacSettings pacing;
  pacing.gbps = gbps;
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());
  uint64_t start = bench.cycle() + 64;
  uint64_t last_frame = start;
  for (auto &plan : plans) {
    const std::vector<PcapFrame> &frames = bench.case_lines.at(plan.line_a);
    const std::vector<PcapFrame> &frames_b = bench.case_lines.at(plan.line_b);
    for (unsigned n = 0; n < frames.size(); ++n) {
      uint64_t at = start + plan.times[n];
      std::vector<uint8_t> bytes_a = frames[n].bytes, bytes_b = frames_b[n].bytes;
      if (plan.session_from && n >= plan.session_from) {
        next_session(bytes_a, *plan.format);
        next_session(bytes_b, *plan.format);
      }
      if (!plan.lost_a.count(n)) bench.macs[plan.line_a]->append(bytes_a, at, plan.errors_a.count(n) != 0);
      if (!plan.lost_b.count(n)) bench.macs[plan.line_b]->append(bytes_b, at + plan.skew, plan.errors_b.count(n) != 0);
      last_frame = std::max(last_frame, at + plan.skew);
    }
  }

  // Run the lines, answer requests per feed and stall the output
  std::vector<PendingAnswer> answers;
  size_t requests_seen = 0;
  uint64_t settle = 0;
  for (auto &plan : plans) settle = std::max<uint64_t>(settle, plan.abandon + 2 * plan.answer_delay);
  uint64_t quiet_from = last_frame + settle + 4000;
  uint64_t next_report = bench.cycle() + 20000;
  uint64_t next_read = bench.cycle() + kReadEvery;
  unsigned reads = 0;
  // The lines and the recovery answers of a feed pause around its disable
  // and enable, and all of them around the reset, because a packet decided
  // within the decision slack of an enable may be taken or dropped
  std::map<unsigned, unsigned> disable_step;  // 1 pausing, 2 disabled, 3 polled, 4 enabled again, 5 resumed
  std::map<unsigned, uint64_t> wait_until;
  uint64_t next_poll = 0;
  unsigned reset_step = with_reset ? 1 : 0;  // 2 pausing, 3 configured, 4 resumed
  uint64_t resume_at = 0;
  auto paused = [&](unsigned feed) {
    unsigned stage = disable_step.count(feed) ? disable_step[feed] : 0;
    return reset_step == 2 || reset_step == 3 || (stage >= 1 && stage <= 4);
  };
  auto quiet_lines = [&](const std::vector<unsigned> &lines) {
    for (unsigned line : lines)
      if (!bench.macs[line]->between_frames()) return false;
    return true;
  };
  auto step = [&] {
    sink.step(bench, draw);

    // Pause every line for the reset, reset between frames, configure again and resume
    std::vector<unsigned> all_lines;
    for (unsigned line = 0; line < bench.shape.lines; ++line) all_lines.push_back(line);
    if (reset_step == 1 && bench.cycle() >= start + reset_at) {
      for (auto &mac : bench.macs) mac->pause_until(~0ull);
      reset_step = 2;
      resume_at = bench.cycle() + 200;
    }
    if (reset_step == 2 && !quiet_lines(all_lines)) resume_at = bench.cycle() + 200;
    if (reset_step == 2 && bench.cycle() >= resume_at && bench.server.idle() && bench.axil.idle()) {
      printf("  cycle %" PRIu64 ": reset\n", bench.cycle() - start);
      bench.reset();

      // Keep the output ready while configuring, since the sink does not step meanwhile
      double ready = bench.sink_ready;
      bench.sink_ready = 1.0;
      sink.stall_left = 0;
      configure(true);
      if (sink.mode == 1) bench.sink_ready = ready;
      printf("  cycle %" PRIu64 ": configured again after the reset\n", bench.cycle() - start);
      reset_step = 3;
      resume_at = bench.cycle() + 200;
    }
    if (reset_step == 3 && bench.cycle() >= resume_at) {
      for (auto &mac : bench.macs) mac->pause_until(0);
      reset_step = 4;
    }

    // Disable a feed between its frames, poll FLUSHING, enable it again and resume
    for (auto &plan : plans) {
      if (!plan.disable_at || !bench.axil.idle()) continue;
      unsigned &stage = disable_step[plan.feed];
      uint64_t &until = wait_until[plan.feed];
      FeedSetup &setup = bench.feeds[plan.feed];
      std::vector<unsigned> lines = {plan.line_a, plan.line_b};
      if (stage == 0 && bench.cycle() >= start + plan.disable_at) {
        for (unsigned line : lines) bench.macs[line]->pause_until(~0ull);
        stage = 1;
        until = bench.cycle() + 200;
      } else if (stage == 1 && !quiet_lines(lines)) {
        until = bench.cycle() + 200;
      } else if (stage == 1 && bench.cycle() >= until && bench.server.idle()) {
        printf("  cycle %" PRIu64 ": disabling feed %u\n", bench.cycle() - start, plan.feed);
        bench.axil.post_write(PFH_REG_FEED_CTRL(plan.feed), setup.ctrl);
        setup.enabled = false;
        stage = 2;
        next_poll = bench.cycle() + 500;
      } else if ((stage == 2 || stage == 3) && bench.cycle() >= next_poll) {
        const RegisterAccess *last = nullptr;
        for (auto &access : bench.axil.completed)
          if (!access.write && access.address == PFH_REG_STATE(plan.feed)) last = &access;
        if (stage == 3 && last && !(last->data & PFH_STATE_FLUSHING)) {
          printf("  cycle %" PRIu64 ": feed %u flushed, enabling it again\n", bench.cycle() - start, plan.feed);
          setup.ctrl |= PFH_FEED_CTRL_FIRST_SEEN;
          bench.axil.post_write(PFH_REG_FEED_CTRL(plan.feed), setup.ctrl | PFH_FEED_CTRL_ENABLE);
          setup.enabled = true;
          stage = 4;
          until = bench.cycle() + 200;
        } else {
          bench.axil.post_read(PFH_REG_STATE(plan.feed));
          stage = 3;
          next_poll = bench.cycle() + 500;
        }
      } else if (stage == 4 && bench.cycle() >= until) {
        for (unsigned line : lines) bench.macs[line]->pause_until(0);
        stage = 5;
      }
    }

    // Read a few counters of every feed while traffic runs
    if (bench.cycle() >= next_read && bench.axil.idle()) {
      for (auto &plan : plans) {
        bench.axil.post_read(PFH_REG_FEED_CNT_LO(plan.feed, PFH_CNT_DUPLICATES));
        bench.axil.post_read(PFH_REG_FEED_CNT_LO(plan.feed, PFH_CNT_LATE));
        bench.axil.post_read(PFH_REG_SRC_CNT_LO(plan.line_b, PFH_CNT_DUPLICATES));
        reads += 3;
      }
      next_read = bench.cycle() + kReadEvery;
    }
    for (; requests_seen < bench.log.requests.size(); ++requests_seen) {
      const RecoveryRequest &request = bench.log.requests[requests_seen];
      const FeedPlan *plan = nullptr;
      for (auto &candidate : plans)
        if (candidate.feed == request.feed) plan = &candidate;
      if (!plan || plan->answer == Answer::Never) continue;
      for (auto &stored : plan->server_copy) {
        int64_t offset = unit_offset(*plan->format, stored.first, request.first);
        bool overlaps = offset < int64_t(request.count) && offset + int64_t(stored.units) > 0;
        if (stored.session == request.session && overlaps)
          answers.push_back({request.cycle + plan->answer_delay, plan->feed, &stored.payload});
      }
      quiet_from = std::max(quiet_from, request.cycle + plan->answer_delay + 4000);
    }
    for (auto it = answers.begin(); it != answers.end();) {
      if (it->due > bench.cycle() || paused(it->feed)) {
        ++it;
        continue;
      }
      bench.server.queue_packet(it->feed, *it->payload, bench.cycle(), false);
      it = answers.erase(it);
    }
    if (bench.cycle() >= next_report) {
      printf("  cycle %" PRIu64 ": %zu frames sent, %zu records, %zu requests, %zu recovered packets\n",
             bench.cycle() - start, bench.log.frames.size(), bench.records.size(), bench.log.requests.size(),
             bench.log.recovered.size());
      next_report += 20000;
    }
  };
  uint64_t limit = bench.cycle() + (quiet_from - bench.cycle()) * 3 + 200000;
  while (bench.cycle() < quiet_from || !answers.empty() || !bench.idle_inputs()) {
    if (bench.cycle() >= limit) {
      bench.fail("traffic did not finish by cycle " + std::to_string(limit));
      break;
    }
    step();
    bench.tick();
  }
  bench.sink_ready = 1.0;
  printf("  traffic finished at cycle %" PRIu64 ", %zu records, %zu requests, %zu recovered packets, %u counter "
         "reads in the run\n",
         bench.cycle() - start, bench.records.size(), bench.log.requests.size(), bench.log.recovered.size(), reads);
  bench.drain(3000, 400000);

  // Pass the frames dropped for lack of FIFO room to the replay as counts. The
  // counters do not say which frames they were, so the model's records stay exact.
  for (auto &plan : plans)
    for (unsigned line : {plan.line_a, plan.line_b}) {
      bench.line_feed[line] = plan.feed;
      uint64_t drops = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
      if (!drops) continue;
      bench.unplaced_drops[line] = drops;
      printf("  line %u dropped %" PRIu64 " frames for lack of FIFO room, which the model takes as a count\n", line,
             drops);
    }

  // Check delivery per feed, then the invariants and the model
  uint64_t overruns = 0;
  for (auto &mac : bench.macs) overruns += mac->overrun_cycles;
  if (overruns) bench.fail("s_line_tready was low with a beat waiting for " + std::to_string(overruns) + " cycles");
  if (with_reset)
    printf("  the feeds restarted at the reset, so the model and the invariants judge them alone\n");
  else
    for (auto &plan : plans) check_delivery(bench, plan, expected_delivery(bench, plan));

  // Count what the plans reached
  static const char *answer_points[] = {"loss_answer_at_once", "loss_answer_late", "loss_answer_after_abandon",
                                        "loss_answer_never"};
  for (auto &plan : plans) {
    bool requested = false;
    for (auto &request : bench.log.requests) requested |= request.feed == plan.feed;
    bench.cover_hits[plan.publish ? "loss_publish_feed" : "loss_stall_feed"] += 1;
    if (requested) bench.cover_hits[answer_points[unsigned(plan.answer)]] += 1;
    bench.cover_hits["loss_skew_edge"] += plan.skew == plan.hold - kMargin;
    bench.cover_hits["loss_frame_errors"] += plan.errors_a.size() + plan.errors_b.size();
    bench.cover_hits["loss_session_change"] += plan.session_from != 0;
    bench.cover_hits["loss_small_quota"] += plan.small_quota;
    bench.cover_hits["loss_feed_disable"] += plan.disable_at != 0;
    bench.cover_hits["loss_late_copies"] += bench.read64(PFH_REG_FEED_CNT_LO(plan.feed, PFH_CNT_LATE));
  }
  // Print one feed's records, to place a difference by hand
  std::string dump = bench.context->commandArgsPlusMatch("dump_feed=");
  if (!dump.empty()) {
    unsigned feed = unsigned(strtoul(dump.c_str() + 11, nullptr, 0));
    for (auto &record : bench.records)
      if (record.feed() == feed) printf("    record %s\n", record.describe().c_str());
  }
  bench.cover_hits["loss_sink_bursts"] += sink.mode == 2;
  bench.cover_hits["loss_reset"] += with_reset;
  final_checks(bench);
}

// A recovered packet fills a published gap, and the next line packet at P
// completes its header while the recovered packet is still arriving. A
// recovered header counts as complete only at its last beat, so the line
// packet is decided first and its records come before the out-of-order run.
// The line header lands early in the recovered packet, or a few cycles
// before its last beat.
void run_recovered_order(Bench &bench, bool near_tail) {
  bench.reset();
  if (!bench.load_case("le32_pair")) return;
  bench.note("configuring");
  if (!bench.standard_setup(PFH_FEED_CTRL_PUBLISH, 1000, 20000)) return;
  bench.server.settings.enabled = false;
  double gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
  MacSettings pacing;
  pacing.gbps = gbps;
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());

  // Lose the longest of packets 1 to 20 on both lines, so that its recovered
  // copy takes many beats, and send the packets around it on line A
  const std::vector<PcapFrame> &frames = bench.case_lines.at(0);
  const FeedFormat &format = *find_format("le32");
  unsigned lost = 1;
  for (unsigned n = 2; n <= 20; ++n)
    if (frames[n].bytes.size() > frames[lost].bytes.size()) lost = n;
  bench.note("sending packets 0 to " + std::to_string(lost + 1) + " on line A, packet " + std::to_string(lost) +
             " lost on both lines");
  uint64_t start = bench.cycle() + 20;
  for (unsigned n = 0; n <= lost + 1; ++n)
    if (n != lost) bench.macs[0]->append(frames[n].bytes, start + 100 * n, false);
  if (!bench.run_until([&] { return !bench.log.requests.empty(); }, 10000, "the recovery request")) return;

  // Answer 300 cycles on, and aim the next packet's header at six cycles
  // after the recovered header bytes or two cycles before the last beat
  uint64_t answer = bench.cycle() + 300;
  std::vector<uint8_t> recovered_payload = udp_payload_of(frames[lost].bytes);
  uint64_t last_beat = answer + (recovered_payload.size() + 7) / 8;
  double bytes_per_cycle = gbps / 8.0 / kCyclesPerNs;
  const std::vector<uint8_t> &next = frames[lost + 2].bytes;
  ParsedFrame parsed = parse_frame(next);
  double header_cycles = double((parsed.payload_offset + format.hdr_len - 1) / 8) * 8.0 / bytes_per_cycle;
  uint64_t target = near_tail ? last_beat - 2 : answer + 8;
  uint64_t line_start = target - uint64_t(std::lround(header_cycles));
  bench.note("answering at cycle " + std::to_string(answer) + ", packet " + std::to_string(lost + 2) +
             " from cycle " + std::to_string(line_start));
  bench.server.queue_packet(0, recovered_payload, answer, false);
  bench.macs[0]->append(next, line_start, false);
  bench.drain(3000, 100000);

  // Check the premise at the ports
  if (bench.log.recovered.size() != 1 || bench.log.frames.size() != lost + 2) {
    bench.fail("expected one recovered packet and " + std::to_string(lost + 2) + " line frames");
    return;
  }
  const RcvPacket &recovered = bench.log.recovered[0];
  const LineFrame &line = bench.log.frames.back();
  size_t header_beat = 1 + (format.hdr_len - 1) / 8;
  uint64_t header_bytes = recovered.beat_cycles.at(header_beat);
  uint64_t last = recovered.beat_cycles.back();
  uint64_t line_header = line.beat_cycles.at((parsed.payload_offset + format.hdr_len - 1) / 8);
  printf("  recovered header bytes at cycle %" PRIu64 ", last beat at %" PRIu64 ", next line header at %" PRIu64
         "\n",
         header_bytes, last, line_header);
  bool reached = near_tail ? line_header < last && line_header + 4 >= last
                           : header_bytes < line_header && line_header + 8 < last;
  if (!reached) bench.fail("the next line header did not complete where the test aims it");
  final_checks(bench);
}

void test_ooo_header_order(Bench &bench) { run_recovered_order(bench, false); }
void test_recovered_tail_order(Bench &bench) { run_recovered_order(bench, true); }
