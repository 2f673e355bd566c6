// Recovery FIFO and output share tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <sstream>

#include "Vpfh_top.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr unsigned kStoreHeaderBytes = 32;
constexpr unsigned kBlockBytes = 64;
constexpr uint64_t kEmptyFifoMargin = 1000;

std::set<unsigned> case_set(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + name + " is missing");
  std::set<unsigned> values;
  std::istringstream stream(found->second);
  std::string item;
  while (std::getline(stream, item, ',')) values.insert(unsigned(strtoul(item.c_str(), nullptr, 0)));
  return values;
}

// Send frames on both lines
void send_both(Bench &bench, unsigned first, unsigned end, const std::set<unsigned> &lost) {
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = lost;
    if (line.first % 2) mac.skew_cycles = 150;
    bench.macs[line.first]->load(line.second, mac, bench.cycle() + 16, first, end);
  }
}

bool lines_idle(const Bench &bench) {
  for (auto &mac : bench.macs)
    if (!mac->idle()) return false;
  return true;
}

// Recovered packet at the ports
struct RecoveredPacket {
  uint64_t unit = 0;
  size_t bytes = 0;
  uint64_t offered = 0;         // first cycle its prefix beat was presented
  uint64_t refused = 0;         // cycles a presented beat waited on s_rcv_tready
  size_t bytes_before_wait = 0;  // payload bytes taken before the first wait
  uint64_t last_record = 0;     // acceptance of its last record, 0 if none
  unsigned records = 0;
};

std::vector<RecoveredPacket> recovered_packets(Bench &bench) {
  const FeedFormat &format = *bench.feeds.at(0).format;
  std::vector<RecoveredPacket> packets;
  uint64_t previous_end = 0;
  for (auto &logged : bench.log.recovered) {
    RecoveredPacket packet;
    packet.unit = view_payload(format, logged.payload).sequence;
    packet.bytes = logged.payload.size();

    // The server presents every beat as soon as it may, so a later acceptance is a wait
    uint64_t due = 0;
    for (auto &request : bench.log.requests) {
      uint64_t at = request.cycle + bench.server.settings.delay_cycles;
      bool covers = packet.unit - request.first < request.count;
      if (request.feed == logged.feed && covers && at <= logged.prefix_cycle) due = std::max(due, at);
    }
    packet.offered = std::max(due, previous_end + 1);
    packet.refused = logged.prefix_cycle - packet.offered;
    packet.bytes_before_wait = packet.refused ? 0 : packet.bytes;
    for (size_t beat = 1; beat < logged.beat_cycles.size(); ++beat) {
      uint64_t wait = logged.beat_cycles[beat] - logged.beat_cycles[beat - 1] - 1;
      if (wait && !packet.refused) packet.bytes_before_wait = (beat - 1) * 8;
      packet.refused += wait;
    }
    previous_end = logged.beat_cycles.back();

    for (auto &record : bench.records)
      if (record.kind() == PFH_KIND_MESSAGE && record.feed() == logged.feed && record.sequence() == packet.unit &&
          record.source() == PFH_SOURCE_RECOVERY) {
        ++packet.records;
        packet.last_record = std::max(packet.last_record, record.accept_cycle);
      }
    packets.push_back(packet);
  }
  return packets;
}

// Check the lost packets' messages
void check_recovered_messages(Bench &bench, const std::set<unsigned> &lost) {
  const FeedFormat &format = *bench.feeds.at(0).format;
  unsigned reports = 0;
  size_t messages = 0;
  for (unsigned number : lost) {
    PayloadView view = view_payload(format, payload_of(bench.case_feeds.at(0).at(number).bytes));
    std::map<unsigned, unsigned> seen;
    for (auto &record : bench.records) {
      if (record.kind() != PFH_KIND_MESSAGE || record.feed() != 0 || record.sequence() != view.sequence) continue;
      ++seen[record.index()];
      bool recovered = record.source() == PFH_SOURCE_RECOVERY && (record.flags() & PFH_FLAG_RECOVERED);
      if (!recovered && reports++ < 5) bench.fail("lost packet's message left without the recovery input: " +
                                                  record.describe());
    }
    for (unsigned index = 0; index < view.message_offset.size(); ++index) {
      ++messages;
      auto found = seen.find(index);
      unsigned count = found == seen.end() ? 0 : found->second;
      if (count != 1 && reports++ < 5)
        bench.fail("message " + std::to_string(index) + " of unit " + std::to_string(view.sequence) + " left " +
                   std::to_string(count) + " times");
    }
  }
  printf("  %zu messages of %zu lost packets checked, %u faults\n", messages, lost.size(), reports);
}

}  // namespace

// Full recovered packets against the recovery FIFO
void test_recovery_full(Bench &bench) {
  bench.reset();
  if (!bench.load_case("recovery_full")) return;
  bench.note("configuring");
  if (!bench.standard_setup(0, 1000, 400000)) return;
  bench.server.settings.delay_cycles = 3000;
  const std::set<unsigned> single = case_set(bench, "lost_single");
  const std::set<unsigned> burst = case_set(bench, "lost_burst");
  const std::set<unsigned> mixed = case_set(bench, "lost_mixed");
  std::set<unsigned> lost = single;
  lost.insert(burst.begin(), burst.end());
  lost.insert(mixed.begin(), mixed.end());
  auto all_recovered = [&](size_t count) { return bench.log.recovered.size() >= count && bench.server.idle(); };

  // Recover one full packet
  bench.note("round 1: one full packet");
  send_both(bench, 0, *burst.begin() - 10, lost);
  bench.run_until([&] { return lines_idle(bench) && all_recovered(single.size()); }, 200000,
                  "the first recovered packet");
  bench.drain(2000, 200000);

  // Stall the output once the burst's request has left, so the first
  // recovered packet stays in the FIFO while the next ones arrive
  bench.note("round 2: six full packets with the record output stalled");
  const uint64_t burst_unit = 1 + *burst.begin();
  send_both(bench, *burst.begin() - 10, *mixed.begin() - 10, lost);
  bench.run_until(
      [&] {
        for (auto &request : bench.log.requests)
          if (request.first == burst_unit) return lines_idle(bench);
        return false;
      },
      200000, "the request for the burst");
  bench.sink_ready = 0.0;
  const uint64_t stall_start = bench.cycle();
  const uint64_t stall_end = stall_start + bench.server.settings.delay_cycles + 300 * burst.size() + 3000;
  while (!bench.server.idle() && bench.cycle() < stall_end) bench.tick();
  size_t taken = bench.log.recovered.size() - single.size();
  printf("  output stalled from cycle %" PRIu64 " to %" PRIu64 ", %zu of %zu burst packets taken whole\n",
         stall_start, bench.cycle(), taken, burst.size());
  if (bench.server.idle())
    bench.fail("the recovery input took the whole burst behind a stalled output, so the case misses its scenario");

  // Count the packets at the tracker
  bench.run(100);
  uint64_t reached = bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_PACKETS));
  uint64_t read_cycle = 0;
  for (auto &access : bench.log.accesses)
    if (!access.write && access.address == PFH_REG_FEED_CNT_LO(0, PFH_CNT_PACKETS)) read_cycle = access.address_cycle;
  uint64_t surely = bench.log.frames.size(), maybe = bench.log.frames.size();
  for (auto &packet : bench.log.recovered) {
    surely += packet.beat_cycles.back() + 64 <= read_cycle;
    maybe += packet.beat_cycles.back() <= read_cycle;
  }
  printf("  feed 0 packets counter %" PRIu64 " at cycle %" PRIu64 ", %" PRIu64 " line and recovered packets complete"
         " 64 cycles before\n",
         reached, read_cycle, surely);
  if (reached < surely || reached > maybe)
    bench.fail("feed 0 counted " + std::to_string(reached) + " packets at the tracker, expected " +
               std::to_string(surely) + (maybe > surely ? " to " + std::to_string(maybe) : std::string()));

  // Release the output
  bench.sink_ready = 1.0;
  const uint64_t release = bench.cycle();
  bench.run_until([&] { return all_recovered(single.size() + burst.size()); }, 50000,
                  "the burst to be taken once the output runs");
  printf("  burst taken %" PRIu64 " cycles after the output ran again\n", bench.cycle() - release);
  bench.drain(2000, 200000);

  // Recover the mixed round
  bench.note("round 3: full and short packets with m_rec_tready high in 30% of cycles");
  bench.sink_ready = 0.3;
  send_both(bench, *mixed.begin() - 10, ~0u, lost);
  bench.run_until([&] { return lines_idle(bench) && all_recovered(lost.size()); }, 400000,
                  "the last recovered packet");
  bench.drain(4000, 400000);
  bench.sink_ready = 1.0;

  // Check every wait on s_rcv_tready
  std::vector<RecoveredPacket> packets = recovered_packets(bench);
  uint64_t earlier_done = 0;
  bool earlier_open = false;
  unsigned empty_fifo = 0, stall_waits = 0;
  for (auto &packet : packets) {
    bool empty = !earlier_open && packet.offered >= earlier_done + kEmptyFifoMargin;
    printf("  unit %" PRIu64 ": %zu bytes, offered at cycle %" PRIu64 ", %" PRIu64
           " cycles waited, %zu bytes taken before the first wait, last record at %" PRIu64 "%s\n",
           packet.unit, packet.bytes, packet.offered, packet.refused, packet.bytes_before_wait, packet.last_record,
           empty ? ", recovery FIFO empty" : "");
    if (empty) {
      ++empty_fifo;
      if (packet.refused)
        bench.fail("unit " + std::to_string(packet.unit) + " waited " + std::to_string(packet.refused) +
                   " cycles on s_rcv_tready with no earlier recovered packet left in the block");
    }
    if (packet.refused && packet.offered < release) ++stall_waits;
    if (packet.records == 0) earlier_open = true;
    earlier_done = std::max(earlier_done, packet.last_record);
  }
  printf("  %u packets offered to an empty recovery FIFO, %u waited behind the stalled output\n", empty_fifo,
         stall_waits);
  if (empty_fifo < 3) bench.fail("fewer than three recovered packets met an empty recovery FIFO");
  if (!stall_waits) bench.fail("no recovered packet waited behind the stalled output");

  check_recovered_messages(bench, lost);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == burst_unit + burst.size() - 1 && r.index() == 50 &&
               (r.flags() & PFH_FLAG_RECOVERED);
      },
      "record of the last message of the burst's last packet");
}

// Catch-up under a small output share
void test_catch_up_share(Bench &bench) {
  bench.reset();
  if (!bench.load_case("output_share")) return;
  bench.note("configuring");
  if (!bench.standard_setup(0, 4250, 42500)) return;
  bench.server.settings.enabled = false;
  const uint64_t lag = 2000;

  // Lose on one line only
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = 25.0;
    unsigned feed = line.first / 2;
    bool side_b = line.first % 2;
    if (side_b) mac.skew_cycles = feed == 0 ? lag : 200;
    if (feed == 0) mac.lose = side_b ? std::set<unsigned>{40, 90, 130} : std::set<unsigned>{20, 60, 61, 110};
    else mac.lose = side_b ? std::set<unsigned>{100 + 5 * feed} : std::set<unsigned>{50 + 7 * feed};
    settings[line.first] = mac;
  }
  printf("  feed 0 line B lags by %" PRIu64 " cycles, the other B lines by 200\n", lag);

  // Collect the delivered messages
  std::map<unsigned, std::set<std::pair<uint64_t, unsigned>>> delivered;
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    const FeedFormat &format = *find_format(entry.second);
    const auto &frames = bench.case_lines.at(2 * feed);
    for (unsigned n = 0; n < frames.size(); ++n) {
      if (settings[2 * feed].lose.count(n) && settings[2 * feed + 1].lose.count(n)) continue;
      PayloadView view = view_payload(format, payload_of(frames[n].bytes));
      for (unsigned i = 0; i < view.message_offset.size(); ++i) delivered[feed].insert({view.sequence, i});
    }
  }

  bench.note("sending frames");
  bench.start_lines(settings);
  uint64_t start = bench.cycle();
  bench.run_until([&] { return lines_idle(bench); }, 400000, "the lines to finish");
  printf("  lines finished after %" PRIu64 " cycles, %zu records so far\n", bench.cycle() - start,
         bench.records.size());
  bench.drain(2000, 400000);

  // Measure each catch-up of feed 0
  const FeedFormat &format = *bench.feeds.at(0).format;
  std::map<unsigned, const LineFrame *> sent_a, sent_b;
  for (auto &frame : bench.log.frames) {
    if (frame.line == 0) sent_a[frame.number] = &frame;
    if (frame.line == 1) sent_b[frame.number] = &frame;
  }
  uint64_t most_blocks = 0;
  double least_share = 1.0, least_busy = 1.0;
  for (unsigned loss : settings[0].lose) {
    if (!sent_b.count(loss)) continue;
    uint64_t fill_end = sent_b[loss]->beat_cycles.back();
    uint64_t blocks = 0;
    for (unsigned n = loss + 1; sent_a.count(n) && sent_a[n]->beat_cycles.back() < fill_end; ++n) {
      ParsedFrame parsed = parse_frame(sent_a[n]->bytes);
      blocks += (kStoreHeaderBytes + parsed.payload_length + kBlockBytes - 1) / kBlockBytes;
    }

    // Measure output use after the fill
    uint64_t fill_unit = view_payload(format, payload_of(sent_b[loss]->bytes)).sequence;
    uint64_t window_start = UINT64_MAX;
    for (auto &record : bench.records)
      if (record.feed() == 0 && record.kind() == PFH_KIND_MESSAGE && record.sequence() == fill_unit)
        window_start = std::min(window_start, record.accept_cycle);
    if (window_start == UINT64_MAX) continue;
    const uint64_t window = 4000;
    uint64_t all = 0, own = 0;
    for (auto &record : bench.records)
      if (record.accept_cycle >= window_start && record.accept_cycle < window_start + window) {
        ++all;
        own += record.feed() == 0;
      }
    double busy = double(all) / window, share = all ? double(own) / all : 0.0;
    printf("  loss of A frame %u: %" PRIu64 " blocks stored before B's copy, output %.2f busy and feed 0 %.2f of it"
           " in the %" PRIu64 " cycles after the fill\n",
           loss, blocks, busy, share, window);
    most_blocks = std::max(most_blocks, blocks);
    least_share = std::min(least_share, share);
    least_busy = std::min(least_busy, busy);
  }
  uint32_t threshold = bench.read(PFH_REG_DRAIN_THRESHOLD(0)) & 0x1FFF;
  if (most_blocks < 4 * threshold)
    bench.fail("feed 0 stored fewer than four times DRAIN_THRESHOLD blocks, so the case misses its scenario");
  if (least_busy < 0.7) bench.fail("the record output was less than 70% busy in a catch-up, so the case misses its scenario");

  // Check drops and delivery
  uint64_t dropped = 0, malformed = 0, overruns = 0;
  for (unsigned line = 0; line < bench.shape.lines; ++line) {
    uint64_t line_dropped = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
    if (line_dropped) printf("  line %u: %" PRIu64 " frames dropped\n", line, line_dropped);
    dropped += line_dropped;
    malformed += bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_MALFORMED));
    overruns += bench.macs[line]->overrun_cycles;
  }
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed)
    dropped += bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
  printf("  %" PRIu64 " dropped, %" PRIu64 " malformed, %" PRIu64 " overrun cycles over every line and feed\n",
         dropped, malformed, overruns);
  if (dropped || malformed || overruns) bench.fail("frames were lost inside the block at the sustained load");
  for (auto &entry : delivered) {
    unsigned feed = entry.first;
    std::map<std::pair<uint64_t, unsigned>, unsigned> seen;
    unsigned reports = 0;
    for (auto &record : bench.records) {
      if (record.feed() != feed) continue;
      if (record.kind() != PFH_KIND_MESSAGE) {
        if (reports++ < 5) bench.fail("feed " + std::to_string(feed) + " inserted a record: " + record.describe());
        continue;
      }
      ++seen[{record.sequence(), record.index()}];
    }
    size_t missing = 0, repeated = 0;
    for (auto &key : entry.second) {
      auto found = seen.find(key);
      if (found == seen.end()) ++missing;
      else if (found->second > 1) ++repeated;
    }
    printf("  feed %u: %zu messages delivered, %zu missing, %zu repeated\n", feed, entry.second.size(), missing,
           repeated);
    if (missing || repeated)
      bench.fail("feed " + std::to_string(feed) + " lost or repeated messages that a line delivered");
  }
  final_checks(bench);
}


namespace {

constexpr double kCyclesPerNs = 0.425;
constexpr unsigned kWireOverhead = 8 + 4 + 12;

double wire_cycles(const std::vector<uint8_t> &bytes, double gbps) {
  double wire = double(std::max<size_t>(bytes.size(), 60) + kWireOverhead);
  return wire * 8.0 / gbps * kCyclesPerNs;
}

// Units of a pcap frame of the feed
struct CounterPoll {
  uint64_t cycle;
  bool dropped;  // the dropped counter, else the packets counter
  uint32_t value;
};

// Mark the frames of a line that found no FIFO room. Every frame adds one to
// the line's packets or dropped counter, in the order the frames arrive, so
// one unbroken run of drops is placed by the packets count read inside it.
bool place_drops(Bench &bench, unsigned line, const std::vector<CounterPoll> &polls, uint32_t total) {
  if (!total) return true;
  size_t first = polls.size(), last = 0;
  for (size_t i = 0; i < polls.size(); ++i) {
    if (!polls[i].dropped) continue;
    if (polls[i].value > 0 && first == polls.size()) first = i;
    if (polls[i].value < total) last = i;
  }
  std::set<uint32_t> inside;
  for (size_t i = first + 1; i < last; ++i)
    if (!polls[i].dropped) inside.insert(polls[i].value);
  if (first == polls.size() || inside.size() != 1) {
    bench.fail("line " + std::to_string(line) + " dropped " + std::to_string(total) +
               " frames that the counter polls cannot place in one run");
    return false;
  }
  uint32_t before = *inside.begin();
  uint32_t index = 0;
  std::vector<unsigned> numbers;
  for (auto &frame : bench.log.frames) {
    if (frame.line != line) continue;
    if (index >= before && index < before + total) {
      frame.no_fifo_room = true;
      numbers.push_back(frame.number);
    }
    ++index;
  }

  // Report when the packets count stopped and when the drops were seen
  uint64_t stopped = 0;
  for (size_t i = first; i-- > 0;)
    if (!polls[i].dropped && polls[i].value == before) stopped = polls[i].cycle;
  printf("  line %u packets counter read %u from cycle %" PRIu64 ", and its dropped counter rose by %u in the reads "
         "from cycle %" PRIu64 " to %" PRIu64 "\n",
         line, before, stopped, total, polls[first].cycle, polls[last + 1 < polls.size() ? last + 1 : last].cycle);
  printf("  line %u dropped frames %u to %u, the %u frames after the first %u it admitted\n", line, numbers.front(),
         numbers.back(), total, before);
  return true;
}

}  // namespace

// Lagging line of a held feed at full line rate, output always ready. A frame
// lost on both lines holds the feed until its abandon deadline, and line A
// loses another frame early in the drain that follows. B's copy fills that
// gap and is emitted behind the drain.
void run_lag_drain(Bench &bench, bool lose_dropped_copy) {
  bench.reset();
  if (!bench.load_case("lag_drain")) return;
  const unsigned line_a = 0, line_b = 1;
  const uint32_t hold = uint32_t(case_param(bench, "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const unsigned both = unsigned(case_param(bench, "lost_both"));
  const uint64_t skew = case_param(bench, "b_skew_cycles");
  const uint64_t lead = case_param(bench, "fill_lead_cycles");
  const unsigned length = unsigned(case_param(bench, "frames_after"));
  const unsigned copy_after = unsigned(case_param(bench, "copy_lost_after"));
  bench.note("configuring");
  if (!bench.standard_setup(0, hold, abandon)) return;
  bench.server.settings.enabled = false;
  const FeedFormat &format = *bench.feeds.at(0).format;

  // Place A's loss the lead after the abandon deadline, timed from A's frames
  const auto &frames = bench.case_lines.at(line_a);
  const double gbps = line_gbps(bench);
  std::vector<double> starts;
  double at = 0;
  for (unsigned n = 0; n < frames.size(); ++n) {
    starts.push_back(at);
    if (n != both) at += wire_cycles(frames[n].bytes, gbps);
  }
  unsigned lost = both + 1;
  while (lost < frames.size() && starts[lost] < starts[both + 1] + abandon + lead) ++lost;
  const unsigned copy_lost = lost + copy_after;
  const unsigned end = lost + length;
  if (end > frames.size()) bench.abort_test("the case holds too few frames");
  std::set<unsigned> lose_a{both, lost};
  if (lose_dropped_copy) lose_a.insert(copy_lost);
  printf("  stall policy, hold %u, abandon %u, frames 0 to %u on both lines, both lose frame %u, A loses %u%s, "
         "B lags by %" PRIu64 " cycles\n",
         hold, abandon, end - 1, both, lost, lose_dropped_copy ? (" and " + std::to_string(copy_lost)).c_str() : "",
         skew);
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = gbps;
    mac.lose = line.first == line_a ? lose_a : std::set<unsigned>{both};
    if (line.first == line_b) mac.skew_cycles = skew;
    bench.macs[line.first]->load(line.second, mac, bench.cycle() + 16, 0, end);
  }

  // Poll line B's counters while the lines run
  bench.note("sending frames and polling line B's packets and dropped counters");
  bench.axil.settings = AxilSettings{0, 0, 0};
  std::vector<CounterPoll> polls;
  uint32_t dropped = 0;
  const uint64_t start = bench.cycle();
  while (!lines_idle(bench)) {
    if (bench.cycle() > start + 400000) bench.abort_test("the lines did not finish");
    bool drops = polls.size() % 2;
    uint32_t value = bench.read(PFH_REG_SRC_CNT_LO(line_b, drops ? PFH_CNT_DROPPED : PFH_CNT_PACKETS));
    polls.push_back({bench.log.accesses.back().address_cycle, drops, value});
    if (drops && value != dropped) {
      printf("  cycle %" PRIu64 ": line B dropped %u frames, %u admitted\n", polls.back().cycle, value,
             polls[polls.size() - 2].value);
      dropped = value;
    }
  }
  bench.axil.settings = AxilSettings();
  bench.drain(abandon + 2000, 4 * uint64_t(abandon) + 100000);

  // Check the counts of both lines and place B's drops for the model
  for (unsigned line : {line_a, line_b}) {
    uint64_t line_dropped = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
    uint64_t line_malformed = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_MALFORMED));
    printf("  line %u: %" PRIu64 " dropped, %" PRIu64 " malformed, %" PRIu64 " overrun cycles\n", line, line_dropped,
           line_malformed, bench.macs[line]->overrun_cycles);
    if (line_malformed) bench.fail("line " + std::to_string(line) + " counted malformed frames");
    if (bench.macs[line]->overrun_cycles)
      bench.fail("s_line_tready was low with a beat waiting on line " + std::to_string(line));
    if (line == line_a && line_dropped)
      bench.fail("feed 0 line 0 dropped " + std::to_string(line_dropped) + " frames on the leading line");
  }
  place_drops(bench, line_b, polls, dropped);

  // Find when the held run and B's fill left
  uint64_t fill_header = 0, fill_first = UINT64_MAX, fill_last = 0;
  std::vector<uint64_t> fill_units = frame_units(format, frames.at(lost));
  for (auto &frame : bench.log.frames)
    if (frame.line == line_b && frame.number == lost)
      fill_header = frame.beat_cycles.at((parse_frame(frame.bytes).payload_offset + format.hdr_len - 1) / 8);
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_MESSAGE || record.sequence() < fill_units.front() ||
        record.sequence() > fill_units.back())
      continue;
    fill_first = std::min(fill_first, record.valid_cycle);
    fill_last = std::max(fill_last, record.accept_cycle);
  }
  std::set<uint64_t> run_units;
  for (unsigned n = both + 1; n < lost; ++n)
    for (uint64_t unit : frame_units(format, frames.at(n))) run_units.insert(unit);
  uint64_t run_first = UINT64_MAX, run_last = 0;
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_MESSAGE && run_units.count(record.sequence())) {
      run_first = std::min(run_first, record.valid_cycle);
      run_last = std::max(run_last, record.accept_cycle);
    }
  printf("  held run of frames %u to %u drained from cycle %" PRIu64 " to %" PRIu64 "\n", both + 1, lost - 1,
         run_first, run_last);
  printf("  B's fill of frame %u completed its header at cycle %" PRIu64 ", its records left from %" PRIu64
         " to %" PRIu64 ", %" PRIu64 " cycles later\n",
         lost, fill_header, fill_first, fill_last, fill_first - fill_header);
  if (run_last <= fill_header)
    bench.fail("the held run had drained when B's fill completed its header, so the case misses its scenario");

  // Check that line B drops no frame, because the fill is stored rather than held in its FIFO
  unsigned reported_drops = 0;
  for (auto &frame : bench.log.frames) {
    if (!frame.no_fifo_room) continue;
    if (reported_drops++ < 5)
      bench.fail("feed 0 line 1 dropped frame " + std::to_string(frame.number) + ", which began at cycle " +
                 std::to_string(frame.beat_cycles.front()));
  }

  // Check that B's copy of A's second loss came while the fill waited
  for (auto &frame : bench.log.frames) {
    if (!lose_dropped_copy || frame.line != line_b || frame.number != copy_lost) continue;
    printf("  B's copy of frame %u began at cycle %" PRIu64 " and %s\n", copy_lost, frame.beat_cycles.front(),
           frame.no_fifo_room ? "found no FIFO room" : "was admitted");
    if (frame.beat_cycles.front() > fill_last)
      bench.fail("B's copy of frame " + std::to_string(copy_lost) +
                 " began after the fill's records had left, so the case misses its scenario");
  }

  // Check that every unit a line delivered leaves once, live and in order,
  // and that one gap record gives up the frame lost on both lines
  std::vector<uint64_t> given_up = frame_units(format, frames.at(both));
  std::map<uint64_t, unsigned> seen;
  uint64_t last_unit = 0;
  unsigned reports = 0, gap_records = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 5) bench.fail("feed 0 " + text);
  };
  for (auto &record : bench.records) {
    if (record.kind() == PFH_KIND_GAP && record.field64(PFH_REC_BODY) == given_up.front() &&
        record.field64(PFH_REC_BODY + 8) == given_up.size()) {
      ++gap_records;
    } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      report("gap record covers units that a line delivered: " + record.describe());
    } else if (record.kind() != PFH_KIND_MESSAGE || (record.flags() & PFH_FLAG_OUT_OF_ORDER)) {
      report("emitted a record other than a live message: " + record.describe());
    } else {
      if (record.sequence() < last_unit) report("emitted a unit out of order: " + record.describe());
      last_unit = record.sequence();
      ++seen[record.sequence()];
    }
  }
  if (gap_records != 1) report("gave " + std::to_string(gap_records) + " gap records for the frame lost on both lines");
  size_t delivered = 0, missing = 0, repeated = 0;
  for (unsigned n = 0; n < end; ++n) {
    if (n == both) continue;
    for (uint64_t unit : frame_units(format, frames.at(n))) {
      auto found = seen.find(unit);
      ++delivered;
      missing += found == seen.end();
      repeated += found != seen.end() && found->second > 1;
    }
  }
  printf("  feed 0: %zu messages delivered by a line, %zu missing, %zu repeated, %u gap records of the frame lost "
         "on both lines\n",
         delivered, missing, repeated, gap_records);
  if (missing) report(std::to_string(missing) + " messages a line delivered were never emitted");
  if (repeated) report(std::to_string(repeated) + " messages were emitted more than once");
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == fill_units.front() && r.source() == line_b;
      },
      "record of B's fill");
}

void test_lag_drain(Bench &bench) { run_lag_drain(bench, false); }
void test_lag_drain_loss(Bench &bench) { run_lag_drain(bench, true); }
