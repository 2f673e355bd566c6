// Skewed lines behind a long held drain

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>
#include <sstream>

#include "drain_helpers.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr double kCyclesPerNs = 0.425;
constexpr double kLineLoss = 0.01;

std::string unit_span(const std::vector<uint64_t> &units) {
  if (units.empty()) return "no units";
  if (units.size() == 1) return "unit " + std::to_string(units.front());
  return "units " + std::to_string(units.front()) + " to " + std::to_string(units.back());
}

// Start of a pcap frame in cycles from the line's first frame
uint64_t frame_start(const std::vector<PcapFrame> &frames, unsigned n) {
  return uint64_t(double(frames.at(n).time_ns - frames.front().time_ns) * kCyclesPerNs);
}

unsigned first_frame_from(Bench &bench, const std::vector<PcapFrame> &frames, unsigned from, uint64_t cycle) {
  for (unsigned n = from; n < frames.size(); ++n)
    if (frame_start(frames, n) >= cycle) return n;
  bench.abort_test("the case holds no frame from cycle " + std::to_string(cycle));
}

// A frame lost on both lines of feed 0, the start of the drain behind its
// gap, and the frames that only B carries while that drain runs
struct Episode {
  unsigned lost_both = 0;
  uint64_t drain_start = 0;
  std::vector<unsigned> a_only;
};

struct CountRead {
  uint64_t cycle;
  bool dropped;  // the dropped counter, else the packets counter
  uint32_t value;
};

// Exact packets and dropped counts of a line at one read
struct Anchor {
  long index;
  uint32_t packets, dropped;
};

// Mark the frames of a line that found no FIFO room. Every frame adds one to
// the line's packets or dropped counter in arrival order. A packets read
// whose neighbouring dropped reads agree gives both counts exactly, and the
// drops between two such reads must form one run, placed by the packets
// count read inside it.
bool place_drop_runs(Bench &bench, unsigned line, const std::vector<CountRead> &reads, uint32_t packets,
                     uint32_t dropped) {
  std::vector<LineFrame *> frames;
  for (auto &frame : bench.log.frames)
    if (frame.line == line) frames.push_back(&frame);
  std::vector<Anchor> anchors{{-1, 0, 0}};
  for (size_t i = 1; i + 1 < reads.size(); ++i)
    if (!reads[i].dropped && reads[i - 1].dropped && reads[i + 1].dropped && reads[i - 1].value == reads[i + 1].value)
      anchors.push_back({long(i), reads[i].value, reads[i - 1].value});
  anchors.push_back({long(reads.size()), packets, dropped});

  for (size_t k = 0; k + 1 < anchors.size(); ++k) {
    const Anchor &before = anchors[k], &after = anchors[k + 1];
    if (after.dropped == before.dropped) continue;
    if (after.dropped < before.dropped || after.packets < before.packets) return false;
    uint32_t first = before.packets + before.dropped;
    if (after.packets != before.packets) {
      std::set<uint32_t> inside;
      for (long j = before.index + 1; j < after.index; ++j) {
        if (reads[j].dropped || j == 0 || j + 1 >= long(reads.size())) continue;
        if (reads[j - 1].value > before.dropped && reads[j + 1].value < after.dropped) inside.insert(reads[j].value);
      }
      if (inside.size() != 1) return false;
      first = *inside.begin() + before.dropped;
    }
    uint32_t count = after.dropped - before.dropped;
    if (first + count > frames.size()) return false;
    for (uint32_t n = first; n < first + count; ++n) frames[n]->no_fifo_room = true;
    printf("  line %u dropped frames %u to %u, which began from cycle %" PRIu64 " to %" PRIu64 "\n", line,
           frames[first]->number, frames[first + count - 1]->number, frames[first]->beat_cycles.front(),
           frames[first + count - 1]->beat_cycles.front());
  }
  return true;
}

// What the lines delivered of one feed
struct FeedUnits {
  std::map<uint64_t, unsigned> delivered;  // unit to its frame
  std::set<uint64_t> lost_both;
  uint64_t last_delivered = 0;
};

FeedUnits feed_units(Bench &bench, unsigned feed, unsigned line_a, const std::set<unsigned> &lost_a,
                     const std::set<unsigned> &lost_b, unsigned end) {
  FeedUnits units;
  const FeedFormat &format = *find_format(bench.case_formats.at(feed));
  const auto &frames = bench.case_lines.at(line_a);
  for (unsigned n = 0; n < end; ++n)
    for (uint64_t unit : frame_units(format, frames[n])) {
      if (lost_a.count(n) && lost_b.count(n)) {
        units.lost_both.insert(unit);
      } else {
        units.delivered[unit] = n;
        units.last_delivered = std::max(units.last_delivered, unit);
      }
    }

  // Leave out the units below the session's start. With FIRST_SEEN the session
  // starts at the first packet to arrive on either line, and the lower line
  // goes first within a cycle.
  const LineFrame *first = nullptr;
  for (auto &frame : bench.log.frames) {
    if ((frame.line != line_a && frame.line != line_a + 1) || frame.lost || frame.beat_cycles.empty()) continue;
    if (!first || frame.beat_cycles.front() < first->beat_cycles.front() ||
        (frame.beat_cycles.front() == first->beat_cycles.front() && frame.line < first->line))
      first = &frame;
  }
  if (first) {
    uint64_t start = frame_units(format, frames.at(first->number)).front();
    for (auto it = units.delivered.begin(); it != units.delivered.end();)
      it = it->first < start ? units.delivered.erase(it) : std::next(it);
    for (auto it = units.lost_both.begin(); it != units.lost_both.end();)
      it = *it < start ? units.lost_both.erase(it) : std::next(it);
    if (start > 1) printf("  feed %u: the session starts at unit %" PRIu64 ", the first to arrive\n", feed, start);
  }
  return units;
}

// Every unit a line delivered leaves exactly once, live and in order, and no
// gap or abandoned-gap record names it. Units lost on both lines are never
// sent again, so they are never emitted, and each one below the last
// delivered unit is named by a gap record. A gap record of cause quota may
// give up units of the second set, which only the lagging line delivered,
// and those are then never emitted.
void check_delivery(Bench &bench, unsigned feed, const FeedUnits &units,
                    const std::set<uint64_t> &quota_may_give_up = {}, bool quota_publishes = false) {
  std::map<uint64_t, unsigned> seen;
  std::set<uint64_t> covered, quota_named;
  uint64_t last = 0;
  unsigned reports = 0, gap_records = 0, out_of_order = 0, published_fills = 0;
  const Record *first_named = nullptr;
  uint64_t first_named_unit = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 5) bench.fail("feed " + std::to_string(feed) + " " + text);
  };
  for (auto &record : bench.records) {
    if (record.feed() != feed) continue;
    if (record.kind() == PFH_KIND_MESSAGE) {
      uint64_t unit = record.sequence();
      if (!units.delivered.count(unit)) {
        report("emitted unit " + std::to_string(unit) + ", which no line sent whole: " + record.describe());
        continue;
      }
      ++seen[unit];
      if (quota_named.count(unit) && quota_publishes) {
        if ((record.flags() & (PFH_FLAG_OUT_OF_ORDER | PFH_FLAG_RECOVERED)) != PFH_FLAG_OUT_OF_ORDER)
          report("emitted unit " + std::to_string(unit) +
                 " of a gap published for the quota without the out-of-order flag alone: " + record.describe());
        ++published_fills;
        continue;
      }
      if ((record.flags() & (PFH_FLAG_OUT_OF_ORDER | PFH_FLAG_RECOVERED)) || unit <= last) {
        ++out_of_order;
        report("emitted unit " + std::to_string(unit) + " that a line delivered out of order, after unit " +
               std::to_string(last) + ": " + record.describe());
      }
      last = std::max(last, unit);
    } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      ++gap_records;
      uint64_t first = record.field64(PFH_REC_BODY);
      uint64_t count = record.field64(PFH_REC_BODY + 8);
      uint64_t named = 0, named_first = 0;
      for (uint64_t unit = first; unit < first + count && unit - first < 100000; ++unit) {
        if (units.lost_both.count(unit)) covered.insert(unit);
        if (!units.delivered.count(unit)) continue;
        if (record.index() == PFH_CAUSE_QUOTA && quota_may_give_up.count(unit) && !seen.count(unit)) {
          quota_named.insert(unit);
          continue;
        }
        if (!named++) named_first = unit;
      }
      if (named) {
        if (!first_named) {
          first_named = &record;
          first_named_unit = named_first;
        }
        report("gap record names " + std::to_string(named) + " units from unit " + std::to_string(named_first) +
               " that a line delivered: " + record.describe());
      }
    } else {
      report("emitted a record other than a message or a gap record: " + record.describe());
    }
  }

  // Count what is missing and what repeats
  size_t missing = 0, repeated = 0;
  uint64_t first_missing = 0;
  size_t emitted_given_up = 0;
  for (auto &entry : units.delivered) {
    auto found = seen.find(entry.first);
    if (quota_named.count(entry.first) && !quota_publishes) {
      emitted_given_up += found != seen.end();
    } else if (found == seen.end()) {
      if (!missing++) first_missing = entry.first;
    } else if (found->second > 1) {
      ++repeated;
    }
  }
  size_t uncovered = 0;
  for (uint64_t unit : units.lost_both)
    if (unit < units.last_delivered && !covered.count(unit)) ++uncovered;
  printf("  feed %u: %zu messages delivered by a line, %zu missing, %zu repeated, %u out of order, %zu units lost on "
         "both lines, %u gap records, %zu units %s for the quota\n",
         feed, units.delivered.size(), missing, repeated, out_of_order, units.lost_both.size(), gap_records,
         quota_named.size(), quota_publishes ? "published" : "given up");
  if (quota_publishes)
    printf("  feed %u: %u records of published units left with the out-of-order flag\n", feed, published_fills);
  if (emitted_given_up)
    report(std::to_string(emitted_given_up) + " units given up by a gap record of cause quota were emitted as well");
  if (missing) {
    unsigned frame = units.delivered.at(first_missing);
    printf("  feed %u: first unit a line delivered and never emitted is %" PRIu64 ", of frame %u\n", feed,
           first_missing, frame);
    report(std::to_string(missing) + " messages a line delivered were never emitted");
  }
  if (first_named)
    printf("  feed %u: first gap record naming a delivered unit names unit %" PRIu64 " and left at cycle %" PRIu64
           "\n",
           feed, first_named_unit, first_named->accept_cycle);
  if (repeated) report(std::to_string(repeated) + " messages a line delivered were emitted more than once");
  if (uncovered) report(std::to_string(uncovered) + " units lost on both lines are named by no gap record");
}

// Read the packets and dropped counters of the polled lines in turn until
// every line is idle, reporting progress as the lines run
std::map<unsigned, std::vector<CountRead>> poll_lines(Bench &bench, const std::vector<unsigned> &polled,
                                                      uint64_t start) {
  std::map<unsigned, std::vector<CountRead>> reads;
  std::map<unsigned, uint32_t> reported;
  bench.axil.settings = AxilSettings{0, 0, 0};
  uint64_t next_report = bench.cycle() + 5000;
  for (size_t turn = 0;; ++turn) {
    bool busy = false;
    for (auto &mac : bench.macs) busy |= !mac->idle();
    if (!busy) break;
    if (bench.cycle() > start + 400000) bench.abort_test("the lines did not finish");
    unsigned line = polled[(turn / 2) % polled.size()];
    bool drops = turn % 2;
    uint32_t value = bench.read(PFH_REG_SRC_CNT_LO(line, drops ? PFH_CNT_DROPPED : PFH_CNT_PACKETS));
    reads[line].push_back({bench.log.accesses.back().address_cycle, drops, value});
    if (drops && value != reported[line]) {
      if (!reported[line])
        printf("  cycle %" PRIu64 ": line %u dropped its first frame for lack of FIFO room\n",
               reads[line].back().cycle, line);
      reported[line] = value;
    }
    if (bench.cycle() >= next_report) {
      printf("  cycle %" PRIu64 ": %zu frames sent, %zu records, %zu requests\n", bench.cycle(),
             bench.log.frames.size(), bench.records.size(), bench.log.requests.size());
      next_report += 5000;
    }
  }
  bench.axil.settings = AxilSettings();
  printf("  lines finished at cycle %" PRIu64 ", %zu records so far\n", bench.cycle(), bench.records.size());
  return reads;
}

// Fail for every frame a line dropped, and place the drops of the polled
// lines for the model
void check_line_drops(Bench &bench, std::map<unsigned, std::vector<CountRead>> &reads,
                      const std::map<unsigned, std::set<unsigned>> &lost) {
  bench.note("reading the line counters");
  for (auto &line : bench.case_lines) {
    unsigned index = line.first;
    unsigned feed = bench.shape.lines == 8 ? index / 2 : 0;
    uint64_t dropped = bench.read64(PFH_REG_SRC_CNT_LO(index, PFH_CNT_DROPPED));
    uint64_t malformed = bench.read64(PFH_REG_SRC_CNT_LO(index, PFH_CNT_MALFORMED));
    uint64_t packets = bench.read64(PFH_REG_SRC_CNT_LO(index, PFH_CNT_PACKETS));
    if (bench.macs[index]->overrun_cycles)
      bench.fail("s_line_tready was low with a beat waiting on line " + std::to_string(index));
    if (malformed) bench.fail("line " + std::to_string(index) + " counted " + std::to_string(malformed) + " malformed frames");
    if (!dropped) continue;
    bench.fail("feed " + std::to_string(feed) + " line " + std::to_string(index) + " dropped " +
               std::to_string(dropped) + " frames for lack of FIFO room");
    if (reads.count(index) && place_drop_runs(bench, index, reads[index], uint32_t(packets), uint32_t(dropped))) continue;
    printf("  line %u: the counter reads do not place its %" PRIu64 " drops, so the model takes them as a count\n",
           index, dropped);
    for (auto &frame : bench.log.frames)
      if (frame.line == index) frame.no_fifo_room = false;
    bench.line_feed[index] = feed;
    bench.unplaced_drops[index] = dropped;
  }
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) {
    uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
    if (dropped)
      bench.fail("feed " + std::to_string(feed) + " dropped " + std::to_string(dropped) +
                 " packets for lack of store room");
  }

  // Report the first frame that found no FIFO room
  for (auto &frame : bench.log.frames) {
    if (!frame.no_fifo_room) continue;
    unsigned feed = bench.shape.lines == 8 ? frame.line / 2 : 0;
    const FeedFormat &line_format = *find_format(bench.case_formats.at(feed));
    printf("  first frame without FIFO room: line %u frame %u (%s of feed %u), first beat at cycle %" PRIu64
           ", %s on the other line\n",
           frame.line, frame.number, unit_span(frame_units(line_format, bench.case_lines.at(frame.line).at(frame.number))).c_str(),
           feed, frame.beat_cycles.front(), lost.count(frame.line ^ 1) && lost.at(frame.line ^ 1).count(frame.number) ? "lost" : "delivered");
    break;
  }
}

// Draw 1% loss on every line, keeping feed 0's scenario frames on lines 0 and 1
std::map<unsigned, std::set<unsigned>> draw_line_losses(const Bench &bench, unsigned end,
                                                        const std::set<unsigned> &kept) {
  std::map<unsigned, std::set<unsigned>> lost;
  for (auto &line : bench.case_lines) {
    std::mt19937_64 draw(bench.seed * 0x9E3779B97F4A7C15ull + line.first + 1);
    std::vector<unsigned> order;
    for (unsigned n = 0; n < end; ++n)
      if (line.first >= 2 || !kept.count(n)) order.push_back(n);
    std::shuffle(order.begin(), order.end(), draw);
    order.resize(size_t(std::lround(kLineLoss * end)));
    lost[line.first].insert(order.begin(), order.end());
  }
  return lost;
}

void run_skew_drain(Bench &bench, bool publish) {
  bench.reset();
  if (!bench.load_case("skew_drain")) return;
  const uint32_t hold = uint32_t(case_param(bench, "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const uint64_t skew = case_param(bench, "b_skew_cycles");
  const unsigned first_both = unsigned(case_param(bench, "first_lost_both"));
  const uint64_t next_after = case_param(bench, "next_lost_both_after");
  const std::vector<uint64_t> a_after = case_list(bench, "a_lost_after");
  const uint64_t tail = case_param(bench, "tail_cycles");
  bench.note("configuring");
  uint32_t ctrl = PFH_FEED_CTRL_FIRST_SEEN | (publish ? PFH_FEED_CTRL_PUBLISH : 0);
  if (!bench.standard_setup(ctrl, hold, abandon)) return;
  bench.server.settings.enabled = false;
  bench.server.settings.ready = 1.0;
  bench.sink_ready = 1.0;
  printf("  %s policy on every feed, hold %u, abandon %u, QUOTA at reset, no recovered packets, B lags by %" PRIu64
         " cycles\n",
         publish ? "publish-through" : "stall", hold, abandon, skew);

  // Place both episodes on feed 0 from A's frame times. The drain behind the
  // gap starts at the deadline that gives it up or publishes it.
  const auto &frames = bench.case_lines.at(0);
  const FeedFormat &format = *find_format(bench.case_formats.at(0));
  uint64_t wait = publish ? hold : abandon;
  std::vector<Episode> episodes(2);
  unsigned from = first_both;
  for (unsigned k = 0; k < episodes.size(); ++k) {
    Episode &episode = episodes[k];
    episode.lost_both = k == 0 ? first_both : first_frame_from(bench, frames, from, episodes[0].drain_start + next_after);
    episode.drain_start = frame_start(frames, episode.lost_both + 1) + wait;
    from = episode.lost_both + 2;
    for (uint64_t after : a_after) {
      unsigned n = first_frame_from(bench, frames, from, episode.drain_start + after);
      episode.a_only.push_back(n);
      from = n + 1;
    }
  }
  unsigned end = first_frame_from(bench, frames, from, episodes.back().drain_start + a_after.back() + tail);

  // Lose 1% of every line's frames at random, independently per line, away
  // from the frames that make the episodes
  std::set<unsigned> kept;
  for (auto &episode : episodes) {
    kept.insert({episode.lost_both, episode.lost_both + 1});
    kept.insert(episode.a_only.begin(), episode.a_only.end());
  }
  std::map<unsigned, std::set<unsigned>> lost = draw_line_losses(bench, end, kept);
  for (auto &episode : episodes) {
    lost[0].insert(episode.lost_both);
    lost[1].insert(episode.lost_both);
    lost[0].insert(episode.a_only.begin(), episode.a_only.end());
  }
  for (auto &line : lost)
    printf("  line %u loses %zu of frames 0 to %u\n", line.first, line.second.size(), end - 1);
  for (unsigned k = 0; k < episodes.size(); ++k) {
    const Episode &episode = episodes[k];
    printf("  feed 0 loses frame %u (%s) on both lines, its drain starts near cycle %" PRIu64
           " of the lines, and A alone loses",
           episode.lost_both, unit_span(frame_units(format, frames[episode.lost_both])).c_str(),
           episode.drain_start);
    for (unsigned n : episode.a_only)
      printf(" frame %u (%s, from cycle %" PRIu64 ")", n, unit_span(frame_units(format, frames[n])).c_str(),
             frame_start(frames, n));
    printf("\n");
  }

  // Send every line at line rate, B behind A
  uint64_t start = bench.cycle() + 16;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = lost[line.first];
    if (line.first % 2) mac.skew_cycles = skew;
    bench.macs[line.first]->load(line.second, mac, start, 0, end);
  }
  printf("  lines start at cycle %" PRIu64 "\n", start);

  // Read the packets and dropped counters of every B line in turn while the
  // lines run, to place the frames that find no FIFO room
  bench.note("sending frames and reading the B lines' packets and dropped counters");
  std::vector<unsigned> polled;
  for (auto &line : bench.case_lines)
    if (line.first % 2) polled.push_back(line.first);
  std::map<unsigned, std::vector<CountRead>> reads = poll_lines(bench, polled, start);
  bench.drain(abandon + 2000, 4 * uint64_t(abandon) + 100000);
  check_line_drops(bench, reads, lost);

  // Report each episode at the ports and check that it reaches its scenario
  for (unsigned k = 0; k < episodes.size(); ++k) {
    const Episode &episode = episodes[k];
    unsigned fill = episode.a_only.front();
    uint64_t fill_header = 0;
    for (auto &frame : bench.log.frames)
      if (frame.line == 1 && frame.number == fill)
        fill_header = frame.beat_cycles.at((parse_frame(frame.bytes).payload_offset + format.hdr_len - 1) / 8);
    std::set<uint64_t> run_units;
    for (unsigned n = episode.lost_both + 1; n < fill; ++n)
      for (uint64_t unit : frame_units(format, frames[n])) run_units.insert(unit);
    uint64_t run_last = 0;
    for (auto &record : bench.records)
      if (record.feed() == 0 && record.kind() == PFH_KIND_MESSAGE && run_units.count(record.sequence()))
        run_last = std::max(run_last, record.accept_cycle);
    printf("  episode %u: B's fill of frame %u completed its header at cycle %" PRIu64
           ", the held run of frames %u to %u left by cycle %" PRIu64 "\n",
           k, fill, fill_header, episode.lost_both + 1, fill - 1, run_last);
    for (unsigned n : episode.a_only)
      for (auto &frame : bench.log.frames)
        if (frame.line == 1 && frame.number == n)
          printf("    B's copy of frame %u began at cycle %" PRIu64 " and %s\n", n, frame.beat_cycles.front(),
                 frame.no_fifo_room ? "found no FIFO room" : "was admitted");
    if (!fill_header || run_last <= fill_header)
      bench.fail("episode " + std::to_string(k) +
                 ": the held run had drained when B's fill completed its header, so the case misses its scenario");
  }

  // Check delivery on every feed from the stimulus alone
  bench.note("checking delivery");
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    unsigned line_a = bench.shape.lines == 8 ? 2 * feed : 0;
    check_delivery(bench, feed, feed_units(bench, feed, line_a, lost[line_a], lost[line_a + 1], end));
  }
  final_checks(bench);
  for (auto &episode : episodes) {
    uint64_t unit = frame_units(format, frames[episode.a_only.front()]).front();
    expect_model_reaches(
        bench, [&](const Record &r) { return r.feed() == 0 && r.kind() == PFH_KIND_MESSAGE && r.sequence() == unit && r.source() == 1; },
        "record of B's fill of unit " + std::to_string(unit));
  }
}

// Feed 0 crosses HIGH_WATER behind two frames lost on both lines, each time
// declaring the oldest gap, and a gap that A alone loses just before the
// second crossing is declared by a store during the second drain. Under
// publish-through the hold time is longer than the time to fill the quota,
// so the declarations publish the gaps and B's copy of the last is a fill
// that must follow its gap record.
void run_quota_drain_declare(Bench &bench, bool publish) {
  bench.reset();
  if (!bench.load_case("quota_drain")) return;
  const uint32_t hold = uint32_t(case_param(bench, publish ? "publish_hold" : "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const uint64_t skew = case_param(bench, "b_skew_cycles");
  const std::vector<uint64_t> both = case_list(bench, "lost_both");
  const unsigned apart = unsigned(case_param(bench, "a_only_apart"));
  const unsigned tail = unsigned(case_param(bench, "tail_frames"));
  bench.note("configuring");
  const uint32_t ctrl = PFH_FEED_CTRL_FIRST_SEEN | (publish ? PFH_FEED_CTRL_PUBLISH : 0);
  if (!bench.standard_setup(ctrl, hold, abandon)) return;
  bench.server.settings.enabled = false;
  bench.server.settings.ready = 1.0;
  bench.sink_ready = 1.0;
  const uint32_t quota = bench.read(PFH_REG_QUOTA(0)) & 0x1FFF;
  const uint32_t high_water = bench.read(PFH_REG_HIGH_WATER(0)) & 0x1FFF;
  printf("  %s policy on every feed, hold %u, abandon %u, QUOTA %u and HIGH_WATER %u at reset, no recovered "
         "packets, B lags by %" PRIu64 " cycles\n",
         publish ? "publish-through" : "stall", hold, abandon, quota, high_water, skew);

  // Find the stores that cross HIGH_WATER from the frames' store blocks. The
  // second crossing counts only the run behind the second gap, because the
  // run in front of it has drained by then. Frames that A alone loses are
  // stored from B's copy after the crossing, so they do not count.
  const auto &frames = bench.case_lines.at(0);
  const FeedFormat &format = *find_format(bench.case_formats.at(0));
  const unsigned first_gap = unsigned(both.at(0)), second_gap = unsigned(both.at(1));
  auto crossing_from = [&](unsigned from, const std::set<unsigned> &skip) {
    uint32_t held = 0;
    for (unsigned n = from; n < frames.size(); ++n) {
      if (skip.count(n)) continue;
      held += drain::blocks_of(frames[n].bytes);
      if (held + high_water > quota) return n;
    }
    bench.abort_test("the case never crosses HIGH_WATER");
  };
  auto last_byte = [&](unsigned n) {
    return double(frame_start(frames, n)) + double(frames[n].bytes.size()) * 8.0 / line_gbps(bench) * kCyclesPerNs;
  };
  const unsigned first_crossing = crossing_from(first_gap + 1, {second_gap});
  unsigned second_crossing = crossing_from(second_gap + 1, {});
  if (first_crossing <= second_gap || second_crossing < second_gap + 12)
    bench.abort_test("the crossings do not follow the second gap, so the case misses its scenario");

  // A alone loses two frames in front of the second crossing. B's copy of
  // the first is to be stored within a few cycles of the crossing store, so
  // that a store crosses once more before the drain frees its blocks, and
  // declares the second frame's gap before B's copy of it arrives.
  unsigned a_only = 0;
  double closest = 1e9;
  for (unsigned k = second_crossing - 8; k + apart + 1 < second_crossing; ++k) {
    unsigned crossing = crossing_from(second_gap + 1, {k, k + apart});
    if (crossing <= k + apart + 1) continue;
    double apart = last_byte(k) + double(skew) - last_byte(crossing);
    if (std::abs(apart) < std::abs(closest)) {
      closest = apart;
      a_only = k;
      second_crossing = crossing;
    }
  }
  if (!a_only) bench.abort_test("no frame in front of the second crossing suits the scenario");
  const unsigned declared = a_only + apart;
  const unsigned end = std::min<unsigned>(unsigned(frames.size()), second_crossing + tail);
  printf("  the stores of frames %u and %u should cross HIGH_WATER. A alone loses frames %u (%s) and %u (%s, from "
         "cycle %" PRIu64 " of the lines), and B's copy of frame %u ends %.0f cycles after A's frame %u\n",
         first_crossing, second_crossing, a_only, unit_span(frame_units(format, frames[a_only])).c_str(), declared,
         unit_span(frame_units(format, frames[declared])).c_str(), frame_start(frames, declared), a_only, closest,
         second_crossing);

  // Lose 1% of every line's frames at random, independently per line, away
  // from the frames that make the scenario
  std::set<unsigned> kept;
  for (unsigned n : {first_gap, first_gap + 1, second_gap, second_gap + 1}) kept.insert(n);
  for (unsigned n = a_only - 4; n <= second_crossing + 4; ++n) kept.insert(n);
  std::map<unsigned, std::set<unsigned>> lost = draw_line_losses(bench, end, kept);
  lost[0].insert({first_gap, second_gap, a_only, declared});
  lost[1].insert({first_gap, second_gap});
  for (auto &line : lost)
    printf("  line %u loses %zu of frames 0 to %u\n", line.first, line.second.size(), end - 1);

  // Send every line at line rate, B behind A
  const uint64_t start = bench.cycle() + 16;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = lost[line.first];
    if (line.first % 2) mac.skew_cycles = skew;
    bench.macs[line.first]->load(line.second, mac, start, 0, end);
  }
  printf("  lines start at cycle %" PRIu64 "\n", start);
  bench.note("sending frames and reading feed 0's line counters");
  std::map<unsigned, std::vector<CountRead>> reads = poll_lines(bench, {0, 1}, start);
  bench.drain(abandon + 2000, 4 * uint64_t(abandon) + 100000);
  check_line_drops(bench, reads, lost);

  // Report the quota declarations and B's copies of the frames A lost
  const std::vector<uint64_t> declared_units = frame_units(format, frames[declared]);
  uint64_t declared_left = 0, declared_last_beat = 0;
  for (auto &record : bench.records)
    if (record.feed() == 0 && (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)) {
      printf("  feed 0 %s record of cause %u for units %" PRIu64 " to %" PRIu64 " left at cycle %" PRIu64 "\n",
             record.kind() == PFH_KIND_GAP ? "gap" : "abandoned-gap", record.index(), record.field64(PFH_REC_BODY),
             record.field64(PFH_REC_BODY) + record.field64(PFH_REC_BODY + 8) - 1, record.accept_cycle);
      if (record.kind() == PFH_KIND_GAP && record.field64(PFH_REC_BODY) == declared_units.front())
        declared_left = record.accept_cycle;
    }
  for (auto &frame : bench.log.frames)
    if ((frame.line == 0 && frame.number == second_crossing) ||
        (frame.line == 1 && (frame.number == a_only || frame.number == declared))) {
      printf("  line %u's frame %u began at cycle %" PRIu64 ", its last beat came at %" PRIu64 " and it %s\n",
             frame.line, frame.number, frame.beat_cycles.front(), frame.beat_cycles.back(),
             frame.no_fifo_room ? "found no FIFO room" : "was admitted");
      if (frame.line == 1 && frame.number == declared) declared_last_beat = frame.beat_cycles.back();
    }

  // Check that B's copy of the published gap came while its declaration waited
  if (publish && (!declared_left || !declared_last_beat || declared_last_beat >= declared_left))
    bench.fail("B's copy of frame " + std::to_string(declared) +
               " did not arrive before the gap record that publishes it, so the case misses its scenario");

  // Check delivery on every feed from the stimulus. On feed 0 a gap record
  // of cause quota may give up units that only B delivered.
  bench.note("checking delivery");
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    unsigned line_a = bench.shape.lines == 8 ? 2 * feed : 0;
    const FeedFormat &feed_format = *find_format(entry.second);
    std::set<uint64_t> b_only;
    for (unsigned n : lost[line_a])
      if (n < end && !lost[line_a + 1].count(n))
        for (uint64_t unit : frame_units(feed_format, bench.case_lines.at(line_a).at(n))) b_only.insert(unit);
    check_delivery(bench, feed, feed_units(bench, feed, line_a, lost[line_a], lost[line_a + 1], end),
                   feed == 0 ? b_only : std::set<uint64_t>(), publish);
  }
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.feed() == 0 && r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA &&
               r.field64(PFH_REC_BODY) == declared_units.front();
      },
      "gap record of cause quota for the second frame that A alone lost");
  if (publish)
    expect_model_reaches(
        bench,
        [&](const Record &r) {
          return r.feed() == 0 && r.kind() == PFH_KIND_MESSAGE && r.sequence() == declared_units.front() &&
                 r.source() == 1 && (r.flags() & PFH_FLAG_OUT_OF_ORDER);
        },
        "out-of-order record of B's fill of the published gap");
}

// Feed 0 crosses HIGH_WATER behind frames 40 and 100, lost on both lines,
// under publish-through with a hold longer than the time to fill the quota.
// Line A alone loses a frame just before the store that crosses HIGH_WATER
// again and publishes frame 100's gap, which starts the long drain behind it.
// A's next packets are stored behind the new gap while that drain runs, one
// of them crosses HIGH_WATER, and B's copy of the lost frame is then a fill
// of a gap that a waiting quota declaration publishes.
void test_quota_drain_fill_pub(Bench &bench) {
  constexpr uint64_t kLookahead = 16;
  bench.reset();
  if (!bench.load_case("quota_fill")) return;
  const uint32_t hold = uint32_t(case_param(bench, "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const uint64_t skew = case_param(bench, "b_skew_cycles");
  const std::vector<uint64_t> both = case_list(bench, "lost_both");
  const uint32_t margin = uint32_t(case_param(bench, "held_margin"));
  bench.note("configuring");
  if (!bench.standard_setup(PFH_FEED_CTRL_FIRST_SEEN | PFH_FEED_CTRL_PUBLISH, hold, abandon)) return;
  bench.server.settings.enabled = false;
  bench.server.settings.ready = 1.0;
  bench.sink_ready = 1.0;
  const uint32_t quota = bench.read(PFH_REG_QUOTA(0)) & 0x1FFF;
  const uint32_t high_water = bench.read(PFH_REG_HIGH_WATER(0)) & 0x1FFF;
  printf("  publish-through policy on every feed, hold %u, abandon %u, QUOTA %u and HIGH_WATER %u at reset, no "
         "recovered packets, B lags by %" PRIu64 " cycles\n",
         hold, abandon, quota, high_water, skew);

  // Lose 1% of every line's frames at random, independently per line, away
  // from the frames lost on both lines
  const auto &frames = bench.case_lines.at(0);
  const FeedFormat &format = *find_format(bench.case_formats.at(0));
  const unsigned first_gap = unsigned(both.at(0)), second_gap = unsigned(both.at(1));
  const unsigned end = unsigned(frames.size());
  std::map<unsigned, std::set<unsigned>> lost =
      draw_line_losses(bench, end, {first_gap, first_gap + 1, second_gap, second_gap + 1});
  lost[0].insert({first_gap, second_gap});
  lost[1].insert({first_gap, second_gap});
  const uint64_t run_last = frame_units(format, frames.at(second_gap - 1)).back();
  printf("  feed 0 loses frames %u (%s) and %u (%s) on both lines\n", first_gap,
         unit_span(frame_units(format, frames[first_gap])).c_str(), second_gap,
         unit_span(frame_units(format, frames[second_gap])).c_str());

  // Send lines 1 to 7 at line rate, B behind A
  const uint64_t start = bench.cycle() + 16;
  for (auto &line : bench.case_lines) {
    if (line.first == 0) continue;
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = lost[line.first];
    if (line.first % 2) mac.skew_cycles = skew;
    bench.macs[line.first]->load(line.second, mac, start, 0, end);
  }
  printf("  lines start at cycle %" PRIu64 "\n", start);

  // Send line 0 a frame at a time, at the same times. Once the record of
  // unit run_last has left, the first drain has ended, and A alone loses the
  // next frame to start after HELD comes within the case's margin of the
  // crossing. The frame must be whole on B and its neighbour whole on A.
  // Read feed 0's line counters meanwhile, to place the frames that find no
  // FIFO room.
  bench.note("sending frames, reading feed 0's line counters and HELD, and picking A's lost frame");
  MacSettings line_a;
  line_a.gbps = line_gbps(bench);
  unsigned next = 0, a_only = 0;
  size_t checked = 0;
  uint64_t run_left = 0, armed = 0;
  uint32_t armed_held = 0;
  std::map<unsigned, std::vector<CountRead>> reads;
  bench.axil.settings = AxilSettings{0, 0, 0};
  uint64_t next_report = bench.cycle() + 5000;
  for (size_t turn = 0;; ++turn) {
    for (; !run_left && checked < bench.records.size(); ++checked) {
      const Record &record = bench.records[checked];
      if (record.feed() == 0 && record.kind() == PFH_KIND_MESSAGE && record.sequence() == run_last)
        run_left = record.accept_cycle;
    }
    while (next < end && start + frame_start(frames, next) <= bench.cycle() + kLookahead) {
      if (armed && !a_only && next > second_gap && !lost[0].count(next) && !lost[0].count(next + 1) &&
          !lost[1].count(next)) {
        a_only = next;
        lost[0].insert(a_only);
      }
      line_a.lose = lost[0];
      bench.macs[0]->load(frames, line_a, start + frame_start(frames, next), next, next + 1);
      ++next;
    }
    bool busy = next < end;
    for (auto &mac : bench.macs) busy |= !mac->idle();
    if (!busy) break;
    if (bench.cycle() > start + 400000) bench.abort_test("the lines did not finish");
    if (run_left && !armed && turn % 2) {
      uint32_t held = bench.read(PFH_REG_HELD(0)) & 0x1FFF;
      if (held + high_water + margin > quota) {
        armed = bench.log.accesses.back().address_cycle;
        armed_held = held;
      }
      continue;
    }
    unsigned line = (turn / 2) % 2;
    bool drops = turn % 2;
    uint32_t value = bench.read(PFH_REG_SRC_CNT_LO(line, drops ? PFH_CNT_DROPPED : PFH_CNT_PACKETS));
    reads[line].push_back({bench.log.accesses.back().address_cycle, drops, value});
    if (bench.cycle() >= next_report) {
      printf("  cycle %" PRIu64 ": %zu frames sent, %zu records\n", bench.cycle(), bench.log.frames.size(),
             bench.records.size());
      next_report += 5000;
    }
  }
  bench.axil.settings = AxilSettings();
  printf("  lines finished at cycle %" PRIu64 ", %zu records so far\n", bench.cycle(), bench.records.size());
  if (!a_only)
    bench.abort_test("no frame was lost on A alone, because the record of unit " + std::to_string(run_last) +
                     " never left or HELD never came within the margin");
  const std::vector<uint64_t> a_only_units = frame_units(format, frames[a_only]);
  printf("  the record of unit %" PRIu64 " left at cycle %" PRIu64 ", HELD read %u at cycle %" PRIu64
         ", and A alone loses frame %u (%s, from cycle %" PRIu64 ")\n",
         run_last, run_left, armed_held, armed, a_only, unit_span(a_only_units).c_str(),
         start + frame_start(frames, a_only));

  for (auto &line : lost)
    printf("  line %u loses %zu of frames 0 to %u\n", line.first, line.second.size(), end - 1);
  bench.drain(abandon + 2000, 4 * uint64_t(abandon) + 100000);
  check_line_drops(bench, reads, lost);

  // Report the gap records and B's copy of A's lost frame
  uint64_t declared_left = 0, fill_header = 0;
  for (auto &record : bench.records)
    if (record.feed() == 0 && (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)) {
      printf("  feed 0 %s record of cause %u for units %" PRIu64 " to %" PRIu64 " left at cycle %" PRIu64 "\n",
             record.kind() == PFH_KIND_GAP ? "gap" : "abandoned-gap", record.index(), record.field64(PFH_REC_BODY),
             record.field64(PFH_REC_BODY) + record.field64(PFH_REC_BODY + 8) - 1, record.accept_cycle);
      if (record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_QUOTA &&
          record.field64(PFH_REC_BODY) == a_only_units.front())
        declared_left = record.accept_cycle;
    }
  for (auto &frame : bench.log.frames)
    if (frame.line == 1 && frame.number == a_only) {
      fill_header = frame.beat_cycles.at((parse_frame(frame.bytes).payload_offset + format.hdr_len - 1) / 8);
      printf("  B's copy of frame %u began at cycle %" PRIu64 ", completed its header at %" PRIu64 " and %s\n",
             a_only, frame.beat_cycles.front(), fill_header, frame.no_fifo_room ? "found no FIFO room" : "was admitted");
    }
  if (!fill_header || (declared_left && fill_header >= declared_left))
    bench.fail("B's copy of frame " + std::to_string(a_only) +
               " did not complete its header before the gap record that publishes it, so the case misses its scenario");

  // Check delivery on every feed from the stimulus. On feed 0 a gap record
  // of cause quota may publish units that only B delivered.
  bench.note("checking delivery");
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    unsigned a = 2 * feed;
    const FeedFormat &feed_format = *find_format(entry.second);
    std::set<uint64_t> b_only;
    for (unsigned n : lost[a])
      if (!lost[a + 1].count(n))
        for (uint64_t unit : frame_units(feed_format, bench.case_lines.at(a).at(n))) b_only.insert(unit);
    check_delivery(bench, feed, feed_units(bench, feed, a, lost[a], lost[a + 1], end),
                   feed == 0 ? b_only : std::set<uint64_t>(), true);
  }
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.feed() == 0 && r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA &&
               r.field64(PFH_REC_BODY) == a_only_units.front();
      },
      "gap record of cause quota for the frame that A alone lost");
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.feed() == 0 && r.kind() == PFH_KIND_MESSAGE && r.sequence() == a_only_units.front() &&
               r.source() == 1 && (r.flags() & PFH_FLAG_OUT_OF_ORDER);
      },
      "out-of-order record of B's fill of the published gap");
}

void test_quota_drain_declare(Bench &bench) { run_quota_drain_declare(bench, false); }
void test_quota_drain_declare_pub(Bench &bench) { run_quota_drain_declare(bench, true); }

void test_skew_drain_stall(Bench &bench) { run_skew_drain(bench, false); }
void test_skew_drain_publish(Bench &bench) { run_skew_drain(bench, true); }

}  // namespace

const std::vector<TestEntry> &skew_tests() {
  static const std::vector<TestEntry> tests = {
      {"skew_drain_stall", test_skew_drain_stall},
      {"skew_drain_publish", test_skew_drain_publish},
      {"quota_drain_declare", test_quota_drain_declare},
      {"quota_drain_declare_pub", test_quota_drain_declare_pub},
      {"quota_drain_fill_pub", test_quota_drain_fill_pub},
  };
  return tests;
}
