// Drain and feed disable tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr unsigned kLineA = 0;
constexpr unsigned kLineB = 1;

// Cycle in which the line port took the beat that completes the application header
uint64_t header_cycle(const LineFrame &frame, const FeedFormat &format) {
  ParsedFrame parsed = parse_frame(frame.bytes);
  if (!parsed.udp || parsed.payload_length == 0) return 0;
  size_t byte = parsed.payload_offset + std::min<size_t>(std::max<uint32_t>(format.hdr_len, 1), parsed.payload_length) - 1;
  return byte / 8 < frame.beat_cycles.size() ? frame.beat_cycles[byte / 8] : 0;
}

bool begin_feed_case(Bench &bench, const std::string &name) {
  bench.reset();
  if (!bench.load_case(name)) return false;
  bench.note("configuring");
  if (!bench.standard_setup(0, 100000, 200000)) return false;
  bench.server.settings.enabled = false;
  return true;
}

std::map<unsigned, MacSettings> feed_lines(Bench &bench, uint64_t b_skew) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
    if (line.first == kLineB) mac.skew_cycles = b_skew;
    settings[line.first] = mac;
  }
  return settings;
}

void wait_quiet(Bench &bench, uint64_t limit) {
  uint64_t start = bench.cycle();
  bench.run_until([&] { return bench.idle_inputs(); }, limit, "the lines to finish");
  printf("  lines finished after %" PRIu64 " cycles, %zu records so far\n", bench.cycle() - start,
         bench.records.size());
  bench.drain(2000, limit);
}

// Line A stores a run behind a loss, line B fills it and sends copies of the run while it drains
void run_drain_copies(Bench &bench, double sink_ready) {
  if (!begin_feed_case(bench, "drain_copies")) return;
  const uint64_t stored_first = case_param(bench, "stored_first");
  const uint64_t stored_end = case_param(bench, "stored_end");
  const unsigned copies = unsigned(case_param(bench, "copies"));
  bench.sink_ready = sink_ready;
  printf("  record output ready %.2f of the cycles\n", sink_ready);
  bench.note("sending frames");
  bench.start_lines(feed_lines(bench, case_param(bench, "b_skew_cycles")));
  wait_quiet(bench, 2000000);

  // Find when the last record of the stored run left the block
  uint64_t drained_until = 0;
  for (auto &record : bench.records)
    if (record.feed() == 0 && record.kind() == PFH_KIND_MESSAGE && record.source() == kLineA &&
        record.sequence() >= stored_first && record.sequence() < stored_end)
      drained_until = std::max(drained_until, record.accept_cycle);

  // Count B's copies whose header completed before then
  const FeedFormat &format = *bench.feeds.at(0).format;
  unsigned during = 0;
  uint64_t reach_cycle = 0;
  for (auto &frame : bench.log.frames) {
    if (frame.line != kLineB || frame.number == 0) continue;
    uint64_t cycle = header_cycle(frame, format);
    if (frame.number <= copies && cycle && cycle < drained_until) ++during;
    if (frame.number == copies + 1) reach_cycle = cycle;
  }
  printf("  stored run drained until cycle %" PRIu64 ", %u of %u copies decided before, reaching copy at cycle %" PRIu64
         "\n",
         drained_until, during, copies, reach_cycle);
  if (!drained_until) bench.fail("no record of the stored run came from line A");
  if (sink_ready < 1.0 && (during < copies || !reach_cycle || reach_cycle >= drained_until))
    bench.fail("the copies did not all reach the block while the stored run drained, so the case misses its scenario");

  // Read the counters of both lines, which the replay compares with the model
  for (unsigned line : {kLineA, kLineB})
    printf("  line %u: %" PRIu64 " duplicates, %" PRIu64 " dropped\n", line,
           bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DUPLICATES)),
           bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED)));
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.sequence() == stored_end && r.source() == kLineB; },
      "record of the first new unit from line B");
}

void test_drain_copies(Bench &bench) { run_drain_copies(bench, 1.0); }
void test_drain_copies_stall(Bench &bench) { run_drain_copies(bench, 0.1); }

// First unit of copy n of feed 0
uint64_t copy_unit(Bench &bench, unsigned n) {
  const std::vector<uint8_t> &bytes = bench.case_feeds.at(0).at(n).bytes;
  ParsedFrame parsed = parse_frame(bytes);
  std::vector<uint8_t> payload(bytes.begin() + parsed.payload_offset,
                               bytes.begin() + parsed.payload_offset + parsed.payload_length);
  return view_payload(*bench.feeds.at(0).format, payload).sequence;
}

// Append copy n of feed 0 to a line
void send_copy(Bench &bench, unsigned line, unsigned n, uint64_t cycle) {
  const std::vector<PcapFrame> &copies = bench.case_feeds.at(0);
  if (n >= copies.size()) bench.abort_test("feed 0 has no copy " + std::to_string(n));
  bench.macs[line]->append(copies[n].bytes, cycle, false);
}

// Disable feed 0 while it holds packets behind a gap and drains a run, then start it afresh
void test_feed_disable(Bench &bench) {
  if (!begin_feed_case(bench, "feed_disable")) return;
  const uint64_t drained_first = case_param(bench, "drained_first");
  const uint64_t drained_end = case_param(bench, "drained_end");
  bench.note("sending frames");
  std::map<unsigned, MacSettings> settings = feed_lines(bench, case_param(bench, "b_skew_cycles"));
  for (auto &entry : settings)
    if (entry.first > kLineB && entry.first % 2) entry.second.skew_cycles = 200;
  bench.start_lines(settings);

  // Stall the output once the drain behind the filled gap has started
  bench.run_until(
      [&] {
        for (auto &record : bench.records)
          if (record.feed() == 0 && record.kind() == PFH_KIND_MESSAGE && record.sequence() >= drained_first &&
              record.sequence() < drained_end)
            return true;
        return false;
      },
      200000, "the first drained record of feed 0");
  bench.sink_ready = 0.0;
  printf("  drain of feed 0 under way at cycle %" PRIu64 ", output stalled\n", bench.cycle());
  unsigned held = bench.read(PFH_REG_HELD(0)) & 0x1FFF;
  printf("  feed 0 holds %u blocks, STATE 0x%x\n", held, bench.read(PFH_REG_STATE(0)));

  // Disable, then let the output run again
  bench.note("disabling feed 0");
  FeedSetup &setup = bench.feeds[0];
  if (bench.write(PFH_REG_FEED_CTRL(0), setup.ctrl) != PFH_RESP_OKAY) bench.fail("disable of feed 0 refused");
  setup.enabled = false;
  uint64_t disable_point = bench.log.accesses.back().response_valid_cycle;
  bench.sink_ready = 1.0;
  printf("  disable point at cycle %" PRIu64 "\n", disable_point);

  // Packets of the feed arrive while it is disabled
  send_copy(bench, kLineA, 14, bench.cycle() + 200);
  send_copy(bench, kLineB, 10, bench.cycle() + 260);

  // Wait for FLUSHING to clear
  uint64_t flushed_at = 0;
  uint64_t limit = bench.cycle() + 100000;
  while (bench.cycle() < limit) {
    uint32_t state = bench.read(PFH_REG_STATE(0));
    uint32_t blocks = bench.read(PFH_REG_HELD(0)) & 0x1FFF;
    if (!(state & PFH_STATE_FLUSHING)) {
      flushed_at = bench.cycle();
      printf("  FLUSHING clear by cycle %" PRIu64 ", %" PRIu64 " cycles after the disable point, HELD %u\n", flushed_at,
             flushed_at - disable_point, blocks);
      break;
    }
    bench.run(40);
  }
  if (!flushed_at) bench.abort_test("FLUSHING of feed 0 did not clear");

  // Read the feed's status once the flush is over, and let the lines go quiet
  bench.run_until([&] { return bench.macs[kLineA]->idle() && bench.macs[kLineB]->idle(); }, 100000,
                  "the packets sent while disabled");
  bench.run(300);
  for (uint32_t address : {PFH_REG_STATE(0), PFH_REG_HELD(0), PFH_REG_STORE_FREE}) bench.read(address);
  bench.read64(PFH_REG_NEXT_SEQ_LO(0));
  bench.read64(PFH_REG_SESSION_LO(0));

  // Check what left after the disable point
  unsigned after = 0;
  for (auto &record : bench.records)
    if (record.feed() == 0 && record.accept_cycle > disable_point) ++after;
  printf("  %u records of feed 0 left after the disable point\n", after);
  if (after > 2) bench.fail(std::to_string(after) + " records of feed 0 left after the disable point, at most 2 may");

  // Enable again, and an old unit starts the feed afresh
  bench.note("enabling feed 0 again");
  setup.ctrl |= PFH_FEED_CTRL_FIRST_SEEN;
  if (!bench.enable_feed(0, true)) return;
  uint64_t restart = bench.cycle() + 200;
  send_copy(bench, kLineB, 5, restart);
  send_copy(bench, kLineA, 6, restart + 300);
  send_copy(bench, kLineB, 6, restart + 450);
  send_copy(bench, kLineA, 7, restart + 600);
  wait_quiet(bench, 2000000);

  final_checks(bench);
  const uint64_t restart_unit = copy_unit(bench, 5);
  expect_model_reaches(
      bench,
      [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.sequence() == restart_unit && r.source() == kLineB; },
      "record of an old unit from line B after the enable");
}

}  // namespace

const std::vector<TestEntry> &feed_tests() {
  static const std::vector<TestEntry> tests = {
      {"drain_copies", test_drain_copies},
      {"drain_copies_stall", test_drain_copies_stall},
      {"feed_disable", test_feed_disable},
  };
  return tests;
}
