// More fills stored behind a drain

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "drain_helpers.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

using namespace drain;

constexpr unsigned kFeed = 0;

enum class Scenario {
  ErrorCopy,
  ErrorRecovered,
  QuotaLast,
  QuotaBehind,
  PublishedRecovered,
  ShortCount,
  ShortLength,
  Session
};

struct Context {
  Scenario scenario;
  bool publish = false;
  unsigned lost = 0, fill = 0;
  uint32_t hold = 0, abandon = 0;
  const std::vector<PcapFrame> *frames_a = nullptr;
  const std::vector<PcapFrame> *frames_b = nullptr;
  const FeedFormat *format = nullptr;
  std::vector<uint64_t> units(unsigned frame) const { return units_of(*format, (*frames_a)[frame].bytes); }
  unsigned blocks(unsigned frame) const { return blocks_of((*frames_a)[frame].bytes); }
};

// Append one of line B's frames, with the frame-error flag when asked
const LineFrame &send_b(Bench &bench, const Context &context, unsigned frame, bool error) {
  const unsigned line_b = line_b_of(kFeed);
  bench.macs[line_b]->append((*context.frames_b)[frame].bytes, bench.cycle() + 16, error);
  wait_idle(bench, 300);
  return bench.log.frames.back();
}

void expect_no_store_drop(Bench &bench) {
  uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DROPPED));
  if (dropped) bench.fail("feed 0 counted " + std::to_string(dropped) + " packets dropped for lack of store room");
}

// Line B may count the frame sent with the frame-error flag, but must drop nothing
void expect_lines_kept(Bench &bench, bool errored_on_b) {
  const unsigned line_a = line_a_of(kFeed), line_b = line_b_of(kFeed);
  expect_no_line_drop(bench, kFeed, line_a);
  if (!errored_on_b) {
    expect_no_line_drop(bench, kFeed, line_b);
    return;
  }
  uint64_t dropped = bench.read64(PFH_REG_SRC_CNT_LO(line_b, PFH_CNT_DROPPED));
  printf("  line %u: %" PRIu64 " dropped, %" PRIu64 " overrun cycles\n", line_b, dropped,
         bench.macs[line_b]->overrun_cycles);
  if (dropped) bench.fail("line B dropped " + std::to_string(dropped) + " frames for lack of FIFO room");
  if (bench.macs[line_b]->overrun_cycles) bench.fail("s_line_tready was low with a beat waiting on line B");
}

// Index of the first record of the feed that matches, or the record count
size_t find_record(const Bench &bench, size_t from, unsigned kind) {
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  for (size_t n = from; n < bench.records.size(); ++n)
    if (bench.records[n].feed() == kFeed && bench.records[n].epoch == epoch && bench.records[n].kind() == kind)
      return n;
  return bench.records.size();
}

void run_more(Bench &bench, Scenario scenario) {
  bench.reset();
  if (!bench.load_case("drain_more")) return;
  Context context;
  context.scenario = scenario;
  context.publish = scenario == Scenario::PublishedRecovered;
  context.lost = unsigned(case_param(bench, "lost_both"));
  context.fill = unsigned(case_param(bench, "fill"));
  const bool recovery = scenario == Scenario::ErrorRecovered || scenario == Scenario::PublishedRecovered;
  context.hold = uint32_t(case_param(bench, scenario == Scenario::ErrorRecovered ? "recovery_hold" : "hold"));
  context.abandon = uint32_t(case_param(bench, context.publish ? "long_abandon" : "abandon"));
  const unsigned line_a = line_a_of(kFeed), line_b = line_b_of(kFeed);
  context.frames_a = &bench.case_lines.at(line_a);
  context.frames_b = &bench.case_lines.at(line_b);
  context.format = find_format(bench.case_formats.at(kFeed));
  const unsigned lost = context.lost, fill = context.fill;
  const unsigned packets = unsigned(case_param(bench, "packets"));

  // Count the blocks of the held run behind the frame lost on both lines
  uint32_t held_run = 0;
  for (unsigned n = lost + 1; n < fill; ++n) held_run += context.blocks(n);
  const uint32_t fill_blocks = context.blocks(fill);
  printf("  held run of frames %u to %u takes %u blocks, fill frame %u takes %u, frame %u takes %u\n", lost + 1,
         fill - 1, held_run, fill, fill_blocks, fill + 1, context.blocks(fill + 1));

  MacSettings lagging;
  lagging.gbps = line_gbps(bench);
  lagging.lose = {lost};
  lagging.skew_cycles = case_param(bench, "b_skew_cycles");
  std::vector<std::pair<uint32_t, uint32_t>> extra = {{PFH_REG_DRAIN_THRESHOLD(kFeed), 8}};
  StallSetup setup{context.publish ? PFH_FEED_CTRL_PUBLISH : 0u, context.hold, context.abandon, extra, lost, fill,
                   lagging, held_run};

  // Place QUOTA so that the fill's store decision leaves one block free, below a HIGH_WATER of 2
  const bool quota = scenario == Scenario::QuotaLast || scenario == Scenario::QuotaBehind;
  std::vector<unsigned> ahead = {fill + 1};
  if (scenario == Scenario::QuotaBehind) ahead.push_back(fill + 3);
  uint32_t ahead_blocks = 0;
  for (unsigned frame : ahead) ahead_blocks += context.blocks(frame);
  uint32_t quota_blocks = 0;
  if (quota) {
    bench.note("first pass: measuring the blocks left held in a stalled drain");
    const uint32_t measured = stall_drain(bench, setup);
    bench.sink_ready = 1.0;
    bench.reset();
    quota_blocks = measured + ahead_blocks + fill_blocks + 1;
    printf("  second pass with QUOTA %u and HIGH_WATER 2\n", quota_blocks);
    if (quota_blocks < held_run + 2)
      bench.fail("the held run behind the first gap would cross HIGH_WATER, so the case misses its scenario");
    setup.extra.push_back({PFH_REG_QUOTA(kFeed), quota_blocks});
    setup.extra.push_back({PFH_REG_HIGH_WATER(kFeed), 2});
  }

  // Answer requests only for the recovery scenarios, late enough to land inside the stalled drain
  if (recovery) bench.server.settings.delay_cycles = context.publish ? 2500 : 100;
  setup.answer_requests = context.publish;
  const uint32_t stalled = stall_drain(bench, setup);
  const uint64_t stall_cycle = bench.cycle();
  if (scenario == Scenario::ErrorRecovered) bench.server.settings.enabled = true;

  // Store the frames ahead of the fill, opening the fill's gap
  uint32_t before_fill = stalled;
  if (!context.publish) {
    bench.note("A sends frames " + std::to_string(ahead.front()) + " to " + std::to_string(ahead.back()) +
               (scenario == Scenario::QuotaBehind ? ", losing frame " + std::to_string(fill + 2) : ""));
    send_frames(bench, line_a, fill + 1, ahead.back() + 1, {fill + 2});
    wait_idle(bench, 300);
    before_fill = read_held(bench, "after A's frames");
    if (before_fill != stalled + ahead_blocks)
      bench.fail("A's frames ahead of the fill were not stored, so the case misses its scenario");
  }
  if (quota && before_fill + fill_blocks > quota_blocks)
    bench.fail("the fill does not fit in the quota, so the case misses its scenario");

  // Start a session change behind the fill's gap
  uint32_t session_blocks = 0;
  const unsigned next_session = unsigned(case_param(bench, "next_session"));
  const unsigned session_count = unsigned(case_param(bench, "next_session_count"));
  if (scenario == Scenario::Session) {
    bench.note("A sends the first packet of the next session");
    send_frames(bench, line_a, next_session, next_session + 1);
    wait_idle(bench, 300);
    session_blocks = context.blocks(next_session);
    const uint32_t held = read_held(bench, "after the next session's first packet");
    if (held != before_fill + session_blocks)
      bench.fail("the next session's first packet was not stored, so the case misses its scenario");
    before_fill = held;
  }

  // Send the fill, or its frame-error copy first
  const bool errored = scenario == Scenario::ErrorCopy || scenario == Scenario::ErrorRecovered;
  uint32_t expected_held = before_fill + fill_blocks;
  unsigned short_frame = 0;
  if (errored) {
    bench.note("B sends its copy of frame " + std::to_string(fill) + " with the frame-error flag");
    send_b(bench, context, fill, true);
    expect_held(bench, read_held(bench, "after the errored fill"), before_fill,
                "after the errored fill, so it was not dropped as lost");
  }
  if (scenario == Scenario::ErrorRecovered) {
    bench.note("waiting for the host to answer the gap's request");
    bench.run_until([&] { return !bench.log.recovered.empty() && bench.server.idle(); }, context.hold + 3000,
                    "the recovered fill");
    bench.run(300);
    expect_held(bench, read_held(bench, "after the recovered fill"), expected_held,
                "after the recovered fill, so it was not stored");
  } else if (scenario == Scenario::PublishedRecovered) {
    bench.note("waiting for the host to answer the published gap's request");
    bench.run_until([&] { return !bench.log.recovered.empty() && bench.server.idle(); }, 6000, "the recovered fill");
    bench.run(300);
    const RcvPacket &packet = bench.log.recovered.front();
    printf("  recovered fill taken from cycle %" PRIu64 " to %" PRIu64 ", output stalled at %" PRIu64 "\n",
           packet.prefix_cycle, packet.beat_cycles.back(), stall_cycle);
    if (packet.prefix_cycle <= stall_cycle)
      bench.fail("the recovered fill arrived before the drain was held still, so the case misses its scenario");
    expected_held = stalled + context.blocks(lost);
    expect_held(bench, read_held(bench, "after the recovered fill of the published gap"), expected_held,
                "after the recovered fill of the published gap, so it was not stored");
  } else {
    if (scenario == Scenario::ShortCount || scenario == Scenario::ShortLength) {
      short_frame = unsigned(case_param(bench, scenario == Scenario::ShortCount ? "count_short" : "length_short"));
      expected_held = before_fill + blocks_of((*context.frames_b)[short_frame].bytes);
      bench.note("B sends its copy of frame " + std::to_string(fill) + " cut short after " +
                 std::to_string(case_param(bench, "fill_released")) + " messages");
      send_b(bench, context, short_frame, false);
    } else {
      bench.note("B sends its copy of frame " + std::to_string(fill));
      send_b(bench, context, fill, false);
    }
    expect_held(bench, read_held(bench, "after the fill"), expected_held, "after the fill, so it was not stored");
  }
  expect_no_store_drop(bench);

  // Release the output and let the drain finish
  bench.note("releasing the record output");
  bench.sink_ready = 1.0;
  if (short_frame) {
    bench.run_until([&] { return find_record(bench, 0, PFH_KIND_ERROR) < bench.records.size(); }, 20000,
                    "the error record of the short fill");
    bench.run(300);
  }

  // Send the rest, B's copies of the discarded units only after the give-back
  bench.note("sending the rest");
  if (scenario == Scenario::Session) {
    send_frames(bench, line_a, next_session + 1, next_session + session_count);
  } else {
    const unsigned next_a = context.publish ? fill : ahead.back() + 1;
    const unsigned next_b = context.publish ? fill : fill + 1;
    send_frames(bench, line_a, next_a, packets);
    bench.macs[line_b]->load(*context.frames_b, lagging, bench.cycle() + 16, next_b, packets);
  }
  wait_idle(bench, 0);
  bench.run(context.abandon + 1000);
  bench.drain(2000, 400000);
  expect_lines_kept(bench, errored);

  // Work out the records from the stimulus
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  std::vector<uint64_t> given_up = context.units(lost);
  expected.gaps.push_back({PFH_KIND_GAP, context.publish ? PFH_CAUSE_HOLD_EXPIRY : PFH_CAUSE_ABANDON,
                           given_up.front(), given_up.size()});
  if (context.publish) expected.out_of_order.insert(given_up.begin(), given_up.end());
  if (recovery) {
    std::vector<uint64_t> filled = context.units(context.publish ? lost : fill);
    expected.recovered.insert(filled.begin(), filled.end());
    expected.delivered.insert(filled.begin(), filled.end());
  }
  if (scenario == Scenario::QuotaBehind) {
    std::vector<uint64_t> declared = context.units(fill + 2);
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, declared.front(), declared.size()});
    for (uint64_t unit : declared) expected.delivered.erase(unit);
  }
  if (short_frame) {
    const std::vector<uint64_t> whole = context.units(fill);
    const uint64_t released = case_param(bench, "fill_released");
    const uint64_t first = whole.front() + released, count = whole.size() - released;
    const unsigned cause = scenario == Scenario::ShortCount ? PFH_CAUSE_COUNT_MISMATCH : PFH_CAUSE_LEN_PAST_END;
    expected.errors.push_back({cause, first, first, count});
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, first, count});
    for (uint64_t unit = first; unit < first + count; ++unit) expected.delivered.erase(unit);

    // Check that frame 45 was discarded behind the fill and refilled by B's copy
    const std::vector<uint64_t> behind = context.units(fill + 1);
    for (auto &record : bench.records)
      if (record.feed() == kFeed && record.kind() == PFH_KIND_MESSAGE && record.sequence() >= behind.front() &&
          record.sequence() <= behind.back() && record.source() != line_b) {
        bench.fail("frame " + std::to_string(fill + 1) + " was not discarded behind the short fill: " +
                   record.describe());
        break;
      }
  }
  if (scenario == Scenario::Session) {
    const size_t session = find_record(bench, 0, PFH_KIND_SESSION);
    if (session == bench.records.size()) bench.abort_test("feed 0 emitted no session record");
    if (find_record(bench, session + 1, PFH_KIND_SESSION) != bench.records.size())
      bench.fail("feed 0 emitted more than one session record");
    printf("  session record at index %zu, cycle %" PRIu64 "\n", session, bench.records[session].valid_cycle);

    // Check the old session up to the fill, then the new one
    Expected old_session;
    old_session.gaps = expected.gaps;
    for (unsigned n = 0; n <= fill + 1; ++n)
      if (n != lost)
        for (uint64_t unit : context.units(n)) old_session.delivered.insert(unit);
    old_session.end_record = session;
    check_units(bench, kFeed, old_session);
    Expected new_session;
    for (unsigned n = next_session; n < next_session + session_count; ++n)
      for (uint64_t unit : context.units(n)) new_session.delivered.insert(unit);
    new_session.first_record = session + 1;
    check_units(bench, kFeed, new_session);
  } else {
    check_units(bench, kFeed, expected);
  }
  final_checks(bench);

  // Check that the model saw the fill from its own source
  const unsigned source = recovery ? PFH_SOURCE_RECOVERY : line_b;
  const uint64_t fill_unit = context.units(context.publish ? lost : fill).front();
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == fill_unit && r.source() == source;
      },
      "record of the fill");
}

void test_more_error_copy(Bench &bench) { run_more(bench, Scenario::ErrorCopy); }
void test_more_error_recovered(Bench &bench) { run_more(bench, Scenario::ErrorRecovered); }
void test_more_quota_last(Bench &bench) { run_more(bench, Scenario::QuotaLast); }
void test_more_quota_behind(Bench &bench) { run_more(bench, Scenario::QuotaBehind); }
void test_more_published_recovered(Bench &bench) { run_more(bench, Scenario::PublishedRecovered); }
void test_more_short_count(Bench &bench) { run_more(bench, Scenario::ShortCount); }
void test_more_short_length(Bench &bench) { run_more(bench, Scenario::ShortLength); }
void test_more_session(Bench &bench) { run_more(bench, Scenario::Session); }

}  // namespace

const std::vector<TestEntry> &drain_more_tests() {
  static const std::vector<TestEntry> tests = {
      {"more_error_copy", test_more_error_copy},
      {"more_error_recovered", test_more_error_recovered},
      {"more_quota_last", test_more_quota_last},
      {"more_quota_behind", test_more_quota_behind},
      {"more_published_recovered", test_more_published_recovered},
      {"more_short_count", test_more_short_count},
      {"more_short_length", test_more_short_length},
      {"more_session", test_more_session},
  };
  return tests;
}
