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

// Skew at which the leading line's frame errors are allowed, so that the
// lagging copy never meets the errored packet still in flight
constexpr uint64_t kErrorSkew = 600;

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
  std::set<unsigned> lost_a, lost_b, errors_a;
  std::vector<uint64_t> times;  // frame start from the first frame, in cycles
  std::vector<StoredPacket> server_copy;
};

struct PendingAnswer {
  uint64_t due;
  unsigned feed;
  const std::vector<uint8_t> *payload;
};

uint64_t unit_mask(const FeedFormat &format) { return format.sequence.wide ? ~0ull : 0xFFFFFFFFull; }

std::vector<uint8_t> payload_of(const std::vector<uint8_t> &bytes) {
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
    size_t payload = payload_of(frame.bytes).size();
    blocks += double((kStoreHeaderBytes + payload + kBlockBytes - 1) / kBlockBytes);
    cycles += wire_cycles(frame.bytes, gbps);
  }
  return cycles > 0 ? blocks / cycles : 0;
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

  // Policy and timers
  plan.publish = draw() % 2;
  plan.hold = uint32_t(between(draw, 800, 4250));
  plan.abandon = plan.hold + uint32_t(between(draw, 2400, 6000));

  // Skew from none to the edge of the hold window
  unsigned skew_kind = unsigned(draw() % 5);
  uint64_t widest = plan.hold - kMargin;
  plan.skew = skew_kind == 0 ? 0 : skew_kind == 1 ? widest : between(draw, 0, widest);

  // Load that keeps the longest hold inside the quota with room to spare
  uint32_t quota = bench.shape.store_blocks() / bench.shape.feeds - 1;
  double room = double(quota - PFH_HIGH_WATER_RESET - 64);
  double held_cycles = 2.5 * double(plan.abandon + plan.skew);
  double most = std::min(1.0, room / (held_cycles * full_rate_blocks(frames, gbps)));
  plan.load = most * uniform(draw, 0.6, 1.0);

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
  unsigned both = unsigned(between(draw, 1, 3));
  for (unsigned k = 0; k < both; ++k) {
    std::set<unsigned> burst;
    lose_burst(draw, frames.size(), 3, burst);
    plan.lost_a.insert(burst.begin(), burst.end());
    plan.lost_b.insert(burst.begin(), burst.end());
  }

  // Frame errors on the leading line, when it leads by enough
  std::set<unsigned> errors;
  if (plan.skew >= kErrorSkew && draw() % 2) {
    double rate = uniform(draw, 0.002, 0.01);
    for (unsigned n = 1; n < frames.size(); ++n)
      if (!plan.lost_a.count(n) && uniform(draw, 0, 1) < rate) errors.insert(n);
  }

  // Recovery server answers, placed well clear of the hold and abandon deadlines
  plan.answer = Answer(draw() % 4);
  uint32_t span = plan.abandon - plan.hold;
  if (plan.answer == Answer::AtOnce) plan.answer_delay = between(draw, 20, 300);
  if (plan.answer == Answer::Late) plan.answer_delay = between(draw, span / 4, span / 2);
  if (plan.answer == Answer::AfterAbandon) plan.answer_delay = span + between(draw, 1000, 3000);

  // Place every frame at the feed's load
  double offset = 0;
  for (auto &frame : frames) {
    plan.times.push_back(uint64_t(offset));
    offset += wire_cycles(frame.bytes, gbps) / plan.load;
  }

  // Keep a frame error only where the feed is certain to be in direct mode.
  // A packet that arrives while a held run drains is stored or emitted
  // behind the drain depending on how far the drain has got, and a frame
  // error makes the two differ at the ports.
  uint64_t settled = plan.skew + plan.abandon + plan.answer_delay + 4000;
  std::set<unsigned> upsets = plan.lost_a;
  for (unsigned n : errors) {
    auto before = upsets.lower_bound(n);
    if (before != upsets.begin() && plan.times[n] - plan.times[*std::prev(before)] < settled) continue;
    plan.errors_a.insert(n);
    upsets.insert(n);
  }

  // Server's own copy of every packet
  for (auto &frame : bench.case_feeds.at(feed)) {
    std::vector<uint8_t> payload = payload_of(frame.bytes);
    PayloadView view = view_payload(*plan.format, payload);
    if (!view.header_ok) continue;
    uint64_t units = plan.format->per_packet ? 1 : view.count;
    if (units) plan.server_copy.push_back({view.session, view.sequence, units, payload});
  }
  return plan;
}

void print_plan(const FeedPlan &plan) {
  printf("  feed %u (%s): %s, hold %u, abandon %u, skew %" PRIu64 ", load %.2f, loss A %.3f B %.3f, server %s",
         plan.feed, plan.format->name.c_str(), plan.publish ? "publish-through" : "stall", plan.hold, plan.abandon,
         plan.skew, plan.load, plan.loss_a, plan.loss_b, answer_name(plan.answer));
  if (plan.answer != Answer::Never) printf(" after %" PRIu64 " cycles", plan.answer_delay);
  printf("\n");
  auto list = [](const char *what, const std::set<unsigned> &frames) {
    printf("    %s (%zu):", what, frames.size());
    for (unsigned n : frames) printf(" %u", n);
    printf("\n");
  };
  list("lost on A", plan.lost_a);
  list("lost on B", plan.lost_b);
  list("frame errors on A", plan.errors_a);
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
    PayloadView view = view_payload(format, payload_of(frames[n].bytes));
    bool whole_a = !plan.lost_a.count(n) && !plan.errors_a.count(n);
    bool whole = whole_a || !plan.lost_b.count(n);
    for (unsigned i = 0; i < view.message_offset.size(); ++i) {
      uint64_t unit = (format.per_packet ? view.sequence : view.sequence + i) & mask;
      UnitKey key{unit, format.per_packet ? i : 0};
      if (whole) delivery.delivered.insert(key);
      else delivery.missing.insert(unit);
      if (whole && format.per_packet && plan.errors_a.count(n)) delivery.may_be_lost.insert(key);
    }
  }
  return delivery;
}

// Every unit a line delivered leaves exactly once, live, and outside every
// gap record. Units no line delivered leave at most once.
void check_delivery(Bench &bench, const FeedPlan &plan, const Delivery &delivery) {
  unsigned feed = plan.feed;
  const FeedFormat &format = *plan.format;
  uint64_t mask = unit_mask(format);
  std::map<UnitKey, unsigned> seen;
  unsigned reports = 0, gap_records = 0, error_records = 0, recovered = 0, out_of_order = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 5) bench.fail("feed " + std::to_string(feed) + " " + text);
  };
  for (auto &record : bench.records) {
    if (record.feed() != feed) continue;
    if (record.kind() == PFH_KIND_MESSAGE) {
      UnitKey key{record.sequence() & mask, format.per_packet ? record.index() : 0};
      ++seen[key];
      recovered += (record.flags() & PFH_FLAG_RECOVERED) != 0;
      out_of_order += (record.flags() & PFH_FLAG_OUT_OF_ORDER) != 0;
      bool whole = delivery.delivered.count(key);
      if (whole && (record.flags() & PFH_FLAG_OUT_OF_ORDER))
        report("emitted a unit a line delivered out of order: " + record.describe());
      if (!whole && !delivery.missing.count(key.first)) report("emitted a unit nobody sent: " + record.describe());
    } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      ++gap_records;
      uint64_t first = record.field64(PFH_REC_BODY);
      uint64_t count = record.field64(PFH_REC_BODY + 8);
      for (uint64_t i = 0; i < count; ++i) {
        uint64_t unit = (first + i) & mask;
        if (delivery.missing.count(unit)) continue;
        report("gap record covers unit " + std::to_string(unit) + " that a line delivered: " + record.describe());
        break;
      }
    } else if (record.kind() == PFH_KIND_ERROR && record.index() == PFH_CAUSE_FRAME_ERROR && !plan.errors_a.empty()) {
      ++error_records;
    } else {
      report("unexpected record: " + record.describe());
    }
  }

  // Count what is missing and what repeats
  size_t missing = 0, repeated = 0, cut = 0;
  for (auto &key : delivery.delivered) {
    auto found = seen.find(key);
    if (found == seen.end() && delivery.may_be_lost.count(key)) ++cut;
    else if (found == seen.end()) ++missing;
    else if (found->second > 1) ++repeated;
  }
  for (auto &entry : seen)
    if (!delivery.delivered.count(entry.first) && entry.second > 1) ++repeated;
  printf("  feed %u: %zu messages delivered by a line, %zu missing, %zu repeated, %zu lost behind a frame error, "
         "%zu units lost on both lines, %u gap records, %u frame error records, %u recovered and %u out-of-order "
         "records\n",
         feed, delivery.delivered.size(), missing, repeated, cut, delivery.missing.size(), gap_records, error_records,
         recovered, out_of_order);
  if (missing) report(std::to_string(missing) + " messages a line delivered were never emitted");
  if (repeated) report(std::to_string(repeated) + " messages were emitted more than once");

  // Check the feed counters against the records
  uint64_t gaps = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_GAPS));
  uint64_t errors = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_ERRORS));
  uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
  uint64_t malformed = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_MALFORMED));
  if (gaps != gap_records) report("gaps counter " + std::to_string(gaps) + " differs from its gap records");
  if (errors != error_records) report("errors counter " + std::to_string(errors) + " differs from its error records");
  if (dropped) report("dropped " + std::to_string(dropped) + " packets for lack of store room inside its quota");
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
  Sink sink;
  sink.mode = unsigned(draw() % 3);
  if (sink.mode == 1) bench.sink_ready = uniform(draw, 0.7, 0.95);
  if (sink.mode == 2) {
    sink.longest = between(draw, 20, 150);
    sink.stall_start = uniform(draw, 0.001, 0.004);
  }
  bench.server.settings.enabled = false;
  bench.server.settings.ready = uniform(draw, 0.3, 1.0);
  bench.server.settings.valid = uniform(draw, 0.5, 1.0);
  const char *sink_names[] = {"always ready", "ready at random", "stalled in bursts"};
  printf("  record output %s", sink_names[sink.mode]);
  if (sink.mode == 1) printf(" in %.0f%% of cycles", 100 * bench.sink_ready);
  if (sink.mode == 2) printf(", up to %" PRIu64 " cycles at a chance of %.4f a cycle", sink.longest, sink.stall_start);
  printf(", m_req_tready %.2f, s_rcv_tvalid %.2f\n", bench.server.settings.ready, bench.server.settings.valid);

  // Configure the feeds
  bench.note("configuring");
  for (auto &plan : plans) {
    const FeedFormat &format = *plan.format;
    if (!bench.programs.count(format.name)) {
      MicroProgram program;
      std::string error;
      if (!assemble_microcode(bench.source_root + "/dv/tests/cases/" + format.microcode, program, error)) {
        bench.fail(error);
        return;
      }
      bench.programs[format.name] = program;
    }
    if (!bench.load_microcode(plan.feed, bench.programs[format.name])) return;
    uint32_t ctrl = plan.publish ? PFH_FEED_CTRL_PUBLISH : 0;
    if (!bench.configure_feed(plan.feed, format, ctrl, plan.first_seq, plan.hold, plan.abandon)) return;
  }
  if (!bench.program_match(bench.case_match)) return;
  for (auto &plan : plans)
    if (!bench.enable_feed(plan.feed, true)) return;

  // Queue every frame at its time, B behind A by the skew
  bench.note("sending frames");
  MacSettings pacing;
  pacing.gbps = gbps;
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());
  uint64_t start = bench.cycle() + 64;
  uint64_t last_frame = start;
  for (auto &plan : plans) {
    const std::vector<PcapFrame> &frames = bench.case_lines.at(plan.line_a);
    for (unsigned n = 0; n < frames.size(); ++n) {
      uint64_t at = start + plan.times[n];
      if (!plan.lost_a.count(n))
        bench.macs[plan.line_a]->append(frames[n].bytes, at, plan.errors_a.count(n) != 0);
      if (!plan.lost_b.count(n))
        bench.macs[plan.line_b]->append(bench.case_lines.at(plan.line_b)[n].bytes, at + plan.skew, false);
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
  auto step = [&] {
    sink.step(bench, draw);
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
      if (it->due > bench.cycle()) {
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
  printf("  traffic finished at cycle %" PRIu64 ", %zu records, %zu requests, %zu recovered packets\n",
         bench.cycle() - start, bench.records.size(), bench.log.requests.size(), bench.log.recovered.size());
  bench.drain(3000, 400000);

  // Check delivery per feed, then the invariants and the model
  uint64_t overruns = 0;
  for (auto &mac : bench.macs) overruns += mac->overrun_cycles;
  if (overruns) bench.fail("s_line_tready was low with a beat waiting for " + std::to_string(overruns) + " cycles");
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
    bench.cover_hits["loss_frame_errors"] += plan.errors_a.size();
    bench.cover_hits["loss_late_copies"] += bench.read64(PFH_REG_FEED_CNT_LO(plan.feed, PFH_CNT_LATE));
  }
  bench.cover_hits["loss_sink_bursts"] += sink.mode == 2;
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
  std::vector<uint8_t> recovered_payload = payload_of(frames[lost].bytes);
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
