// Declarations that fall due during a long drain

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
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
constexpr uint32_t kLowDrainThreshold = 2;

struct Context {
  const std::vector<PcapFrame> *frames_a = nullptr;
  const std::vector<PcapFrame> *frames_b = nullptr;
  const FeedFormat *format = nullptr;
  uint64_t skew = 0;
  unsigned lost = 0, fill = 0, flow = 0, packets = 0;
  uint32_t hold = 0, abandon = 0, long_abandon = 0;

  std::vector<uint64_t> units(unsigned frame) const { return units_of(*format, (*frames_a)[frame].bytes); }
  uint32_t blocks(unsigned first, unsigned end, const std::set<unsigned> &skip = {}) const {
    uint32_t total = 0;
    for (unsigned n = first; n < end; ++n)
      if (!skip.count(n)) total += blocks_of((*frames_a)[n].bytes);
    return total;
  }
};

Context load_context(Bench &bench) {
  Context context;
  context.frames_a = &bench.case_lines.at(line_a_of(kFeed));
  context.frames_b = &bench.case_lines.at(line_b_of(kFeed));
  context.format = find_format(bench.case_formats.at(kFeed));
  context.skew = case_param(bench, "b_skew_cycles");
  context.lost = unsigned(case_param(bench, "lost_both"));
  context.fill = unsigned(case_param(bench, "fill"));
  context.flow = unsigned(case_param(bench, "flow_frames"));
  context.packets = unsigned(case_param(bench, "packets"));
  context.hold = uint32_t(case_param(bench, "hold"));
  context.abandon = uint32_t(case_param(bench, "abandon"));
  context.long_abandon = uint32_t(case_param(bench, "long_abandon"));
  return context;
}

// Send frames [first, end) on A and [first_b, end) on B, both at line rate
// with B lagging, and wait until both lines are idle
void send_both(Bench &bench, const Context &context, unsigned first, unsigned end, unsigned first_b,
               const std::set<unsigned> &lose_a = {}) {
  send_frames(bench, line_a_of(kFeed), first, end, lose_a);
  if (first_b < end) {
    MacSettings lagging;
    lagging.gbps = line_gbps(bench);
    lagging.skew_cycles = context.skew;
    bench.macs[line_b_of(kFeed)]->load(*context.frames_b, lagging, bench.cycle() + 16, first_b, end);
  }
  wait_idle(bench, 300);
}

MacSettings lagging_line(Bench &bench, const Context &context) {
  MacSettings lagging;
  lagging.gbps = line_gbps(bench);
  lagging.lose = {context.lost};
  lagging.skew_cycles = context.skew;
  return lagging;
}

// Check that the frames sent while the drain is held still were all taken in
void expect_flow(Bench &bench, uint32_t held, uint32_t expected, const std::string &what, bool line_b = true) {
  expect_held(bench, held, expected, what + ", so a packet waited for the drain");
  expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  if (line_b) expect_no_line_drop(bench, kFeed, line_b_of(kFeed));
  uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DROPPED));
  if (dropped) bench.fail("feed 0 counted " + std::to_string(dropped) + " packets dropped for lack of store room");
}

// Release the record output, send the rest on both lines and let the block go quiet
void finish_lines(Bench &bench, const Context &context, unsigned next_a, unsigned next_b, unsigned end,
                  uint64_t settle) {
  bench.note("releasing the record output and sending the rest");
  bench.sink_ready = 1.0;
  send_both(bench, context, next_a, end, next_b);
  bench.run(settle);
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  expect_no_line_drop(bench, kFeed, line_b_of(kFeed));
}

// Index of the first record of the feed that matches, or the record count
size_t find_record(const Bench &bench, const std::function<bool(const Record &)> &match) {
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  for (size_t n = 0; n < bench.records.size(); ++n)
    if (bench.records[n].feed() == kFeed && bench.records[n].epoch == epoch && match(bench.records[n])) return n;
  return bench.records.size();
}

// A store crosses HIGH_WATER behind a frame lost on both lines, and its
// drain is held still by the record output. A alone then loses a frame, and
// a store behind it crosses again, so its gap is declared during the drain.
// B's copy of that frame comes after the crossing and is late, and the
// frames of both lines behind it must be stored while the drain waits.
void test_declare_quota(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const uint32_t quota = uint32_t(case_param(bench, "quota"));
  const uint32_t high_water = uint32_t(case_param(bench, "high_water"));
  const unsigned lost = context.lost;
  bench.note("configuring, stall policy, QUOTA " + std::to_string(quota) + ", HIGH_WATER " + std::to_string(high_water));
  if (!setup_feeds(bench, 0, context.hold, context.long_abandon,
                   {{PFH_REG_QUOTA(kFeed), quota}, {PFH_REG_HIGH_WATER(kFeed), high_water}}))
    bench.abort_test("configuration refused");
  bench.server.settings.enabled = false;

  // Find the first store of the held run that leaves fewer than HIGH_WATER blocks free
  unsigned crossing = lost + 1;
  while (crossing < context.packets && context.blocks(lost + 1, crossing + 1) + high_water <= quota) ++crossing;
  if (crossing + context.flow + 8 > context.packets) bench.abort_test("the case is too short for the quota");
  printf("  the store of frame %u should cross HIGH_WATER, %u blocks behind the gap\n", crossing,
         context.blocks(lost + 1, crossing + 1));

  // Send up to the crossing and stall the output once its gap record has left
  bench.note("sending frames 0 to " + std::to_string(crossing + 1) + " on both lines, both losing frame " +
             std::to_string(lost));
  const unsigned line_b = line_b_of(kFeed);
  send_frames(bench, line_a_of(kFeed), 0, crossing + 2, {lost});
  bench.macs[line_b]->load(*context.frames_b, lagging_line(bench, context), bench.cycle() + 16, 0, crossing + 2);
  stall_after_gap_record(bench, 200000, "the gap record of the first crossing");
  const std::vector<uint64_t> first_gap = context.units(lost);
  const size_t first_record = find_record(bench, [](const Record &r) { return r.kind() == PFH_KIND_GAP; });
  if (bench.records[first_record].index() != PFH_CAUSE_QUOTA ||
      bench.records[first_record].field64(PFH_REC_BODY) != first_gap.front())
    bench.fail("the first gap record is not the quota declaration of frame " + std::to_string(lost) +
               ", so the case misses its scenario: " + bench.records[first_record].describe());
  wait_idle(bench, 500);
  const uint32_t stalled = read_held_still(bench);

  // Open a gap that A alone loses, and store behind it up to the next crossing
  const unsigned alone = crossing + 2;
  unsigned behind_end = alone + 1;
  while (behind_end < context.packets && stalled + context.blocks(alone + 1, behind_end) + high_water <= quota)
    ++behind_end;
  bench.note("A loses frame " + std::to_string(alone) + " and sends frames " + std::to_string(alone + 1) + " to " +
             std::to_string(behind_end - 1) + ", the last of which should cross HIGH_WATER");
  send_frames(bench, line_a_of(kFeed), alone + 1, behind_end);
  wait_idle(bench, 300);
  const uint32_t behind = context.blocks(alone + 1, behind_end);
  expect_held(bench, read_held(bench, "after A's frames behind the gap"), stalled + behind,
              "after A's frames behind the gap, so a store waited for the drain");

  // B's copy of the lost frame comes after the crossing, and both lines go on at line rate
  const unsigned flow_end = behind_end + context.flow;
  if (flow_end + 8 > context.packets) bench.abort_test("the case is too short for the frames behind the gap");
  bench.note("B sends frames " + std::to_string(alone) + " to " + std::to_string(flow_end - 1) + " and A frames " +
             std::to_string(behind_end) + " to " + std::to_string(flow_end - 1) + ", the output still stalled");
  send_both(bench, context, behind_end, flow_end, alone);
  const uint32_t flowed = context.blocks(alone + 1, flow_end);
  if (stalled + flowed > quota) bench.fail("the frames sent during the stall do not fit in the quota");
  expect_flow(bench, read_held(bench, "after both lines' frames"), stalled + flowed, "after both lines' frames");
  const uint64_t late = bench.read64(PFH_REG_SRC_CNT_LO(line_b, PFH_CNT_LATE));
  printf("  line B counted %" PRIu64 " late copies\n", late);
  if (late != 1) bench.fail("line B counted " + std::to_string(late) + " late copies, expected its copy of frame " +
                            std::to_string(alone));

  finish_lines(bench, context, flow_end, flow_end, context.packets, 2000);

  // Work out the records from the stimulus
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> declared = context.units(alone);
  for (uint64_t unit : declared) expected.delivered.erase(unit);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, declared.front(), declared.size()});
  check_units(bench, kFeed, expected);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA && r.field64(PFH_REC_BODY) == declared.front();
      },
      "gap record of cause quota for the frame that A alone lost");
}

// Common start of the other declarations: a frame lost on both lines is
// given up or published at its deadline, and its drain is held still
uint32_t start_stalled(Bench &bench, const Context &context, bool publish, uint32_t abandon,
                       const std::vector<std::pair<uint32_t, uint32_t>> &extra = {}) {
  uint32_t held_run = context.blocks(context.lost + 1, context.fill);
  StallSetup setup{publish ? PFH_FEED_CTRL_PUBLISH : 0u, context.hold, abandon, extra, context.lost, context.fill,
                   lagging_line(bench, context), held_run};
  return stall_drain(bench, setup);
}

// Open a second gap behind the stalled drain: both lines lose the next
// frame, and A sends the one after it
void open_second_gap(Bench &bench, const Context &context, uint32_t stalled, const std::string &loss) {
  const unsigned next = context.fill;
  bench.note("both lines lose frame " + std::to_string(next) + loss + ", A sends frame " + std::to_string(next + 1));
  send_frames(bench, line_a_of(kFeed), next + 1, next + 2);
  wait_idle(bench, 300);
  expect_held(bench, read_held(bench, "after A's frame behind the gap"), stalled + context.blocks(next + 1, next + 2),
              "after A's frame behind the gap");
}

// Check that the first record of a fill leaves after a given inserted record
void expect_fill_follows(Bench &bench, uint64_t fill_unit, const std::function<bool(const Record &)> &inserted,
                         const std::string &what) {
  const size_t gap = find_record(bench, inserted);
  const size_t filled = find_record(bench, [&](const Record &r) {
    return r.kind() == PFH_KIND_MESSAGE && r.sequence() == fill_unit;
  });
  printf("  %s at record %zu, first record of the fill (unit %" PRIu64 ") at record %zu\n", what.c_str(), gap,
         fill_unit, filled);
  if (gap >= bench.records.size() || filled >= bench.records.size() || filled < gap)
    bench.fail("the records of the fill of unit " + std::to_string(fill_unit) + " do not follow the " + what);
}

// An abandon deadline under the stall policy falls due during the drain.
// Nothing behind it lies in a gap, so it must all be decided meanwhile.
void test_declare_abandon(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const uint32_t stalled = start_stalled(bench, context, false, context.abandon);

  open_second_gap(bench, context, stalled, "");
  bench.note("waiting past the gap's abandon deadline with the output stalled");
  bench.run(context.abandon + 300);

  const unsigned flow_end = next + 2 + context.flow;
  bench.note("both lines send frames " + std::to_string(next + 2) + " to " + std::to_string(flow_end - 1));
  send_both(bench, context, next + 2, flow_end, next + 1);
  expect_flow(bench, read_held(bench, "after both lines' frames"), stalled + context.blocks(next + 1, flow_end),
              "after both lines' frames");

  finish_lines(bench, context, flow_end, flow_end, context.packets, 2000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost), second_gap = context.units(next);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, second_gap.front(), second_gap.size()});
  check_units(bench, kFeed, expected);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_ABANDON && r.field64(PFH_REC_BODY) == second_gap.front();
      },
      "gap record of the second gap");
}

// A hold deadline under publish-through falls due during the drain. A's
// frames behind the gap lie in no gap and must be stored meanwhile. B's fill
// of the published gap comes during the drain and must leave after the gap
// record with the out-of-order flag.
void test_declare_hold_publish(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const uint32_t stalled = start_stalled(bench, context, true, context.long_abandon);

  open_second_gap(bench, context, stalled, " for now");
  bench.note("waiting past the gap's hold deadline with the output stalled");
  bench.run(context.hold + 300);

  const unsigned flow_end = next + 2 + context.flow;
  bench.note("A sends frames " + std::to_string(next + 2) + " to " + std::to_string(flow_end - 1));
  send_both(bench, context, next + 2, flow_end, flow_end);
  expect_flow(bench, read_held(bench, "after A's frames"), stalled + context.blocks(next + 1, flow_end),
              "after A's frames", false);
  bench.note("B sends its copy of frame " + std::to_string(next) + ", a fill of the published gap");
  bench.macs[line_b_of(kFeed)]->append((*context.frames_b)[next].bytes, bench.cycle() + 16, false);
  wait_idle(bench, 300);
  read_held(bench, "after B's fill");

  finish_lines(bench, context, flow_end, next + 1, context.packets, context.long_abandon + 1000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost), second_gap = context.units(next);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, second_gap.front(), second_gap.size()});
  expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  expected.out_of_order.insert(second_gap.begin(), second_gap.end());
  check_units(bench, kFeed, expected);

  // Check that the fill's records follow the gap record
  expect_fill_follows(
      bench, second_gap.front(),
      [&](const Record &r) { return r.kind() == PFH_KIND_GAP && r.field64(PFH_REC_BODY) == second_gap.front(); },
      "gap record of frame " + std::to_string(next));
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == second_gap.front() && r.source() == line_b_of(kFeed) &&
               (r.flags() & PFH_FLAG_OUT_OF_ORDER);
      },
      "out-of-order record of B's fill");
}

// A session change starts during the drain, and nothing of the old session
// is missing, so its end falls due at once. The next session's packets lie
// in no gap and must be stored while the end waits.
void test_declare_session(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next_session = unsigned(case_param(bench, "next_session"));
  const unsigned session_count = unsigned(case_param(bench, "next_session_count"));
  const uint32_t stalled = start_stalled(bench, context, false, context.abandon);

  const unsigned flow_end = next_session + context.flow;
  bench.note("both lines send frames " + std::to_string(next_session) + " to " + std::to_string(flow_end - 1) +
             " of the next session");
  send_both(bench, context, next_session, flow_end, next_session);
  expect_flow(bench, read_held(bench, "after the next session's frames"),
              stalled + context.blocks(next_session, flow_end), "after the next session's frames");

  finish_lines(bench, context, flow_end, flow_end, next_session + session_count, 2000);
  const size_t session = find_record(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; });
  if (session == bench.records.size()) bench.abort_test("feed 0 emitted no session record");
  printf("  session record at record %zu, cycle %" PRIu64 "\n", session, bench.records[session].valid_cycle);

  // Check the old session, then the new one
  Expected old_session;
  const std::vector<uint64_t> first_gap = context.units(context.lost);
  old_session.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  for (unsigned n = 0; n < context.fill; ++n)
    if (n != context.lost)
      for (uint64_t unit : context.units(n)) old_session.delivered.insert(unit);
  old_session.end_record = session;
  check_units(bench, kFeed, old_session);
  Expected new_session;
  for (unsigned n = next_session; n < next_session + session_count; ++n)
    for (uint64_t unit : context.units(n)) new_session.delivered.insert(unit);
  new_session.first_record = session + 1;
  check_units(bench, kFeed, new_session);
  final_checks(bench);
  expect_model_reaches(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; }, "session record");
}

// A alone opens 17 gaps during the drain, so the 17th declares the oldest
// with cause gap table full. The declared gap's entry is freed at once, so the
// packet that opens the 17th gap and A's frames behind it must be stored while
// the drain is held still
struct TableFull {
  std::set<unsigned> gaps;
  uint64_t opened_cycle = 0;
};

TableFull open_table_full(Bench &bench, const Context &context, uint32_t stalled, unsigned flow_end) {
  const unsigned next = context.fill;
  TableFull opened;
  std::set<unsigned> &gaps = opened.gaps;
  for (unsigned k = 0; k < 17; ++k) gaps.insert(next + 2 * k);
  const unsigned opened_end = next + 34;
  bench.note("A sends frames " + std::to_string(next) + " to " + std::to_string(opened_end - 1) +
             ", losing every other one from frame " + std::to_string(next));
  send_frames(bench, line_a_of(kFeed), next, opened_end, gaps);
  wait_idle(bench, 300);
  opened.opened_cycle = bench.cycle();
  expect_flow(bench, read_held(bench, "after the 17 gaps"), stalled + context.blocks(next, opened_end, gaps),
              "after the 17 gaps");

  bench.note("A sends frames " + std::to_string(opened_end) + " to " + std::to_string(flow_end - 1));
  send_frames(bench, line_a_of(kFeed), opened_end, flow_end);
  wait_idle(bench, 300);
  expect_flow(bench, read_held(bench, "after A's frames"), stalled + context.blocks(next, flow_end, gaps),
              "after A's frames");
  return opened;
}

// B's copies of the 17 frames come after the gaps' hold deadlines
void test_declare_table_full(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const unsigned flow_end = next + 34 + unsigned(case_param(bench, "table_flow_frames"));
  const uint32_t stalled = start_stalled(bench, context, false, context.long_abandon);
  const TableFull opened = open_table_full(bench, context, stalled, flow_end);
  const std::set<unsigned> &gaps = opened.gaps;

  // Send B's copies once every gap has sent its request, whenever the fills are decided
  bench.note("waiting past the hold deadlines of the gaps, then B sends its copies of the 17 frames");
  bench.run_until([&] { return bench.cycle() >= opened.opened_cycle + context.hold + 300; }, uint64_t(context.hold) + 1000,
                  "the hold deadlines");

  for (unsigned n : gaps) bench.macs[line_b_of(kFeed)]->append((*context.frames_b)[n].bytes, bench.cycle() + 16, false);
  wait_idle(bench, 300);

  finish_lines(bench, context, flow_end, flow_end, context.packets, 2000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost), oldest = context.units(next);
  for (uint64_t unit : oldest) expected.delivered.erase(unit);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_TABLE_FULL, oldest.front(), oldest.size()});
  check_units(bench, kFeed, expected);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_TABLE_FULL && r.field64(PFH_REC_BODY) == oldest.front();
      },
      "gap record of cause gap table full");
}

// B's copy of one frame fills a gap while the drain is held still, and the
// lines then send more frames than a line FIFO holds. Every
// one of them must be stored while the output stays stalled. With A alone
// sending them, the fill may also be emitted behind the drain, where it
// keeps its place in B's FIFO until the output is released.
unsigned send_fill_and_flow(Bench &bench, const Context &context, uint32_t held, unsigned fill_frame,
                            bool both_lines = true) {
  const unsigned first = context.fill + 2, flow_end = first + context.flow;
  if (flow_end + 8 > context.packets) bench.abort_test("the case is too short for the frames behind the fill");
  bench.note("B sends its copy of frame " + std::to_string(fill_frame) + ", then " +
             (both_lines ? "both lines send" : "A sends") + " frames " + std::to_string(first) + " to " +
             std::to_string(flow_end - 1) + ", the output still stalled");
  bench.macs[line_b_of(kFeed)]->append((*context.frames_b)[fill_frame].bytes, bench.cycle() + 16, false);
  send_both(bench, context, first, flow_end, both_lines ? first : flow_end);
  const uint32_t stored = held + context.blocks(first, flow_end);
  const uint32_t fill_blocks = context.blocks(fill_frame, fill_frame + 1);
  const uint32_t seen = read_held(bench, "after the fill and the frames behind it");
  if (both_lines) {
    expect_flow(bench, seen, stored + fill_blocks, "after the fill and both lines' frames");
  } else {
    // Accept the fill stored or emitted behind the drain
    printf("  HELD would read %u with the fill emitted behind the drain, %u with it stored\n", stored,
           stored + fill_blocks);
    expect_flow(bench, seen, seen == stored ? stored : stored + fill_blocks, "after the fill and A's frames", false);
  }
  return flow_end;
}

bool gap_of(const Record &record, unsigned kind, unsigned cause, uint64_t first) {
  return record.kind() == kind && record.index() == cause && record.field64(PFH_REC_BODY) == first;
}

// A hold deadline under publish-through falls due while the drain is held
// still, and B's copy of a published gap comes before the gap record can
// leave. The fill must not hold back the frames behind it, and it must leave
// after the gap record with the out-of-order flag. B's copy is either of the
// gap that the waiting deadline publishes, or of the first gap, published
// before that deadline fell due, in which case frame 44 stays lost and its
// gap is later abandoned.
void run_published_fill(Bench &bench, bool earlier_gap) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const unsigned fill_frame = earlier_gap ? context.lost : next;
  const uint32_t stalled = start_stalled(bench, context, true, context.long_abandon);
  open_second_gap(bench, context, stalled, earlier_gap ? "" : " for now");
  bench.note("waiting past the hold deadline of frame " + std::to_string(next) + "'s gap with the output stalled");
  bench.run(context.hold + 300);
  const unsigned flow_end =
      send_fill_and_flow(bench, context, stalled + context.blocks(next + 1, next + 2), fill_frame);

  finish_lines(bench, context, flow_end, flow_end, context.packets, context.long_abandon + 1000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost), second_gap = context.units(next);
  const std::vector<uint64_t> &filled = earlier_gap ? first_gap : second_gap;
  const std::vector<uint64_t> &abandoned = earlier_gap ? second_gap : first_gap;
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, second_gap.front(), second_gap.size()});
  expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, abandoned.front(), abandoned.size()});
  expected.out_of_order.insert(filled.begin(), filled.end());
  check_units(bench, kFeed, expected);
  expect_fill_follows(
      bench, filled.front(),
      [&](const Record &r) { return gap_of(r, PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, second_gap.front()); },
      "hold expiry record of frame " + std::to_string(next));
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == filled.front() && r.source() == line_b_of(kFeed) &&
               (r.flags() & PFH_FLAG_OUT_OF_ORDER);
      },
      earlier_gap ? "out-of-order record of B's fill of the first gap" : "out-of-order record of B's fill");
}

void test_declare_pub_hold(Bench &bench) { run_published_fill(bench, false); }
void test_declare_published_fill(Bench &bench) { run_published_fill(bench, true); }

enum class HeadFill { kStored, kEmitted, kEmittedAlone };

// Under publish-through the abandon deadline of the published first gap
// falls due while its drain is held still, and its abandoned-gap record
// names that gap. B's copy of frame 44 then fills the oldest gap that is not
// published, so its records are placed at its decision and must follow the
// abandoned-gap record. A low DRAIN_THRESHOLD has the fill stored, and both
// lines send the frames behind it. With DRAIN_THRESHOLD at reset the fill
// can be emitted behind the drain and hold B's FIFO, so A alone sends them.
// The last form sends the same frames at the same cycles with the abandon
// time long enough that no declaration is due meanwhile.
void run_head_fill(Bench &bench, HeadFill form) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const bool stored = form == HeadFill::kStored, declared = form != HeadFill::kEmittedAlone;
  std::vector<std::pair<uint32_t, uint32_t>> extra;
  if (stored) extra.push_back({PFH_REG_DRAIN_THRESHOLD(kFeed), kLowDrainThreshold});
  const uint32_t abandon = declared ? context.abandon : context.long_abandon;
  const uint32_t stalled = start_stalled(bench, context, true, abandon, extra);
  if (stored && stalled < kLowDrainThreshold)
    bench.abort_test("the stalled drain holds fewer blocks than DRAIN_THRESHOLD, so the case misses its scenario");
  const std::vector<uint64_t> first_gap = context.units(context.lost), second_gap = context.units(next);
  const size_t published =
      find_record(bench, [&](const Record &r) { return gap_of(r, PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, first_gap.front()); });
  if (published == bench.records.size()) bench.abort_test("no hold expiry record of frame " + std::to_string(context.lost));

  // The hold deadline acted within 64 cycles of falling due, so an abandon deadline of 4,000 cycles is due by then
  const uint64_t fill_cycle = bench.records[published].valid_cycle + context.abandon - context.hold + 300;
  open_second_gap(bench, context, stalled, " for now");
  bench.note("waiting with the output stalled until cycle " + std::to_string(fill_cycle) +
             (declared ? ", past the abandon deadline of frame " + std::to_string(context.lost) + "'s gap"
                       : ", when no deadline is due"));
  bench.run_until([&] { return bench.cycle() >= fill_cycle; }, uint64_t(context.abandon) + 1000, "the fill's cycle");
  const unsigned flow_end =
      send_fill_and_flow(bench, context, stalled + context.blocks(next + 1, next + 2), next, stored);

  finish_lines(bench, context, flow_end, stored ? flow_end : next + 2, context.packets,
               declared ? 2000 : context.long_abandon + 1000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  check_units(bench, kFeed, expected);
  if (declared)
    expect_fill_follows(
        bench, second_gap.front(),
        [&](const Record &r) { return gap_of(r, PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, first_gap.front()); },
        "abandoned-gap record of frame " + std::to_string(context.lost));
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == second_gap.front() && r.source() == line_b_of(kFeed) &&
               !(r.flags() & PFH_FLAG_OUT_OF_ORDER);
      },
      "in-order record of B's fill of the second gap");
}

void test_declare_head_other(Bench &bench) { run_head_fill(bench, HeadFill::kStored); }
void test_declare_head_other_emit(Bench &bench) { run_head_fill(bench, HeadFill::kEmitted); }
void test_fill_emit_stalled(Bench &bench) { run_head_fill(bench, HeadFill::kEmittedAlone); }

// Duplicate and late counts of one line and of the feed
struct CopyCounts {
  uint64_t line_duplicates = 0, line_late = 0, feed_duplicates = 0, feed_late = 0;
};

CopyCounts read_copies(Bench &bench, unsigned line, const std::string &when) {
  CopyCounts counts;
  counts.line_duplicates = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DUPLICATES));
  counts.line_late = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_LATE));
  counts.feed_duplicates = bench.read64(PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DUPLICATES));
  counts.feed_late = bench.read64(PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_LATE));
  printf("  %s: line %u %" PRIu64 " duplicates and %" PRIu64 " late, feed %" PRIu64 " duplicates and %" PRIu64
         " late\n",
         when.c_str(), line, counts.line_duplicates, counts.line_late, counts.feed_duplicates, counts.feed_late);
  return counts;
}

// Compare the counts a step added with the copies it sent
void expect_copies(Bench &bench, const CopyCounts &before, const CopyCounts &after, uint64_t late,
                   const std::string &what) {
  if (after.line_late - before.line_late != late || after.feed_late - before.feed_late != late)
    bench.fail(what + ": line and feed counted " + std::to_string(after.line_late - before.line_late) + " and " +
               std::to_string(after.feed_late - before.feed_late) + " late copies, expected " + std::to_string(late));
  if (after.line_duplicates != before.line_duplicates || after.feed_duplicates != before.feed_duplicates)
    bench.fail(what + ": line and feed counted " +
               std::to_string(after.line_duplicates - before.line_duplicates) + " and " +
               std::to_string(after.feed_duplicates - before.feed_duplicates) + " duplicates, expected none");
}

// Units of frames [first, end) of line B, whose payloads are A's before any is broken
std::vector<uint64_t> units_between(const Context &context, unsigned first, unsigned end,
                                    const std::set<unsigned> &skip = {}) {
  std::vector<uint64_t> units;
  for (unsigned n = first; n < end; ++n)
    if (!skip.count(n))
      for (uint64_t unit : units_of(*context.format, (*context.frames_b)[n].bytes)) units.push_back(unit);
  return units;
}

// The session change of declare_session, with nothing of the old session
// missing, so its end falls due at the new packet's decision and waits for
// the stalled drain. Line B's copies of an emitted frame and of a frame
// still held in the drain then belong to the session closed last.
void test_session_end_wait_dup(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next_session = unsigned(case_param(bench, "next_session"));
  const unsigned session_count = unsigned(case_param(bench, "next_session_count"));
  const unsigned line_b = line_b_of(kFeed);
  const uint32_t stalled = start_stalled(bench, context, false, context.abandon);

  // Start the change with one packet of the next session
  bench.note("A sends frame " + std::to_string(next_session) + ", the first of the next session");
  send_frames(bench, line_a_of(kFeed), next_session, next_session + 1);
  wait_idle(bench, 300);
  expect_held(bench, read_held(bench, "after the first packet of the next session"),
              stalled + context.blocks(next_session, next_session + 1), "after the first packet of the next session");

  // Send old-session copies that hold no useful unit while the end waits
  const unsigned emitted = context.lost / 2, draining = context.fill - 1;
  const CopyCounts before = read_copies(bench, line_b, "before B's copies");
  bench.note("B sends its copies of frame " + std::to_string(emitted) + ", emitted before the drain, and frame " +
             std::to_string(draining) + ", still held in the drain");
  bench.macs[line_b]->append((*context.frames_b)[emitted].bytes, bench.cycle() + 16, false);
  bench.macs[line_b]->append((*context.frames_b)[draining].bytes, bench.cycle() + 200, false);
  wait_idle(bench, 300);
  const CopyCounts after = read_copies(bench, line_b, "after B's copies");
  expect_held(bench, read_held(bench, "after B's copies"), stalled + context.blocks(next_session, next_session + 1),
              "after B's copies, so the drain and the session end still wait");
  if (find_record(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; }) != bench.records.size())
    bench.fail("the session record left with the output stalled, so the case misses its scenario");
  expect_copies(bench, before, after, 2, "B's old-session copies while the session end waits");

  finish_lines(bench, context, next_session + 1, next_session, next_session + session_count, 2000);
  const size_t session = find_record(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; });
  if (session == bench.records.size()) bench.abort_test("feed 0 emitted no session record");
  printf("  session record at record %zu, cycle %" PRIu64 "\n", session, bench.records[session].valid_cycle);

  // Check the old session, then the new one
  Expected old_session;
  const std::vector<uint64_t> first_gap = context.units(context.lost);
  old_session.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  for (uint64_t unit : units_between(context, 0, context.fill, {context.lost})) old_session.delivered.insert(unit);
  old_session.end_record = session;
  check_units(bench, kFeed, old_session);
  Expected new_session;
  for (uint64_t unit : units_between(context, next_session, next_session + session_count))
    new_session.delivered.insert(unit);
  new_session.first_record = session + 1;
  check_units(bench, kFeed, new_session);
  final_checks(bench);
  expect_model_reaches(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; }, "session record");
}

// Find the frame whose store first leaves fewer than HIGH_WATER blocks free,
// counting from a frame with blocks already held and frames left out
unsigned find_crossing(const Context &context, uint32_t held, unsigned first, const std::set<unsigned> &skip,
                       uint32_t quota, uint32_t high_water) {
  unsigned frame = first;
  while (frame < context.packets && held + context.blocks(first, frame + 1, skip) + high_water <= quota) ++frame;
  return frame;
}

// Lose frame 20 on both lines and hold its quota declaration's drain still
// with the record output. Returns the blocks held and the first frame after
// the ones sent.
std::pair<uint32_t, unsigned> start_quota_stall(Bench &bench, const Context &context, uint32_t hold,
                                                uint32_t quota, uint32_t high_water,
                                                const std::set<unsigned> &faulty = {}) {
  bench.note("configuring, stall policy, QUOTA " + std::to_string(quota) + ", HIGH_WATER " +
             std::to_string(high_water));
  if (!setup_feeds(bench, 0, hold, context.long_abandon,
                   {{PFH_REG_QUOTA(kFeed), quota}, {PFH_REG_HIGH_WATER(kFeed), high_water}}))
    bench.abort_test("configuration refused");
  bench.server.settings.enabled = false;
  const unsigned crossing = find_crossing(context, 0, context.lost + 1, {}, quota, high_water);
  if (crossing + context.flow + 8 > context.packets) bench.abort_test("the case is too short for the quota");
  printf("  the store of frame %u should cross HIGH_WATER behind frame %u\n", crossing, context.lost);
  for (unsigned frame : faulty)
    if (frame <= context.lost || frame > crossing) bench.abort_test("a faulty frame lies outside the first drain");

  bench.note("sending frames 0 to " + std::to_string(crossing + 1) + " on both lines, both losing frame " +
             std::to_string(context.lost));
  send_frames(bench, line_a_of(kFeed), 0, crossing + 2, {context.lost});

  // Keep B's copies of a faulty frame and of every frame behind it off the line
  MacSettings lagging = lagging_line(bench, context);
  if (!faulty.empty())
    for (unsigned frame = *faulty.begin(); frame < crossing + 2; ++frame) lagging.lose.insert(frame);
  bench.macs[line_b_of(kFeed)]->load(*context.frames_b, lagging, bench.cycle() + 16, 0, crossing + 2);
  stall_after_gap_record(bench, 200000, "the gap record of the first crossing");
  const std::vector<uint64_t> first_gap = context.units(context.lost);
  const size_t first_record = find_record(bench, [](const Record &r) { return r.kind() == PFH_KIND_GAP; });
  if (bench.records[first_record].index() != PFH_CAUSE_QUOTA ||
      bench.records[first_record].field64(PFH_REC_BODY) != first_gap.front())
    bench.fail("the first gap record is not the quota declaration of frame " + std::to_string(context.lost) +
               ", so the case misses its scenario: " + bench.records[first_record].describe());
  wait_idle(bench, 500);
  const uint32_t stalled = read_held_still(bench);
  return {stalled, crossing + 2};
}

// After the first quota declaration's drain is held still, A alone loses two
// frames three apart and stores behind both until two stores in a row leave
// fewer than HIGH_WATER blocks free. As if each declaration had acted when it
// fell due, the first gives up the first gap and the second the next oldest
// gap with held data behind it, so B's copies of both frames are late.
void test_quota_two_crossings(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const uint32_t quota = uint32_t(case_param(bench, "quota"));
  const uint32_t high_water = uint32_t(case_param(bench, "high_water"));
  const unsigned line_b = line_b_of(kFeed);
  const auto start = start_quota_stall(bench, context, context.hold, quota, high_water);
  const uint32_t stalled = start.first;

  // Place the two gaps and the two crossing stores behind the second
  const unsigned first_alone = start.second, second_alone = first_alone + 3;
  const std::set<unsigned> alone = {first_alone, second_alone};
  if (stalled + context.blocks(first_alone + 1, second_alone) + high_water > quota)
    bench.abort_test("the frames between the two gaps already cross HIGH_WATER");
  const unsigned first_crossing =
      find_crossing(context, stalled, first_alone + 1, {second_alone}, quota, high_water);
  const unsigned second_crossing = first_crossing + 1;
  const uint32_t stored = context.blocks(first_alone + 1, second_crossing + 1, {second_alone});
  if (first_crossing <= second_alone || stalled + stored > quota || second_crossing + context.flow > context.packets)
    bench.abort_test("the quota does not place both crossings behind the second gap");
  printf("  the stores of frames %u and %u should leave fewer than HIGH_WATER blocks free\n", first_crossing,
         second_crossing);

  bench.note("A loses frames " + std::to_string(first_alone) + " and " + std::to_string(second_alone) +
             " and sends frames " + std::to_string(first_alone + 1) + " to " + std::to_string(second_crossing));
  send_frames(bench, line_a_of(kFeed), first_alone + 1, second_crossing + 1, {second_alone});
  wait_idle(bench, 300);
  expect_held(bench, read_held(bench, "after A's frames behind the gaps"), stalled + stored,
              "after A's frames behind the gaps, so a store waited for the drain");

  // Send B's copies of both frames after both crossings
  const CopyCounts before = read_copies(bench, line_b, "before B's copies");
  bench.note("B sends its copies of frames " + std::to_string(first_alone) + " and " + std::to_string(second_alone));
  bench.macs[line_b]->append((*context.frames_b)[first_alone].bytes, bench.cycle() + 16, false);
  bench.macs[line_b]->append((*context.frames_b)[second_alone].bytes, bench.cycle() + 200, false);
  wait_idle(bench, 300);
  const CopyCounts after = read_copies(bench, line_b, "after B's copies");
  expect_copies(bench, before, after, 2, "B's copies of the two declared gaps");

  finish_lines(bench, context, second_crossing + 1, second_crossing + 1, context.packets, 2000);

  // Expect three gap records of cause quota, one per declaration
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, first_gap.front(), first_gap.size()});
  for (unsigned frame : alone) {
    const std::vector<uint64_t> declared = context.units(frame);
    for (uint64_t unit : declared) expected.delivered.erase(unit);
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, declared.front(), declared.size()});
  }
  check_units(bench, kFeed, expected);
  final_checks(bench);
  const uint64_t second_unit = context.units(second_alone).front();
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA && r.field64(PFH_REC_BODY) == second_unit;
      },
      "gap record of cause quota for the second gap");
}

// Under publish-through the hold deadline of frame 20 publishes its gap and
// starts the drain, which the output then holds still. Both lines lose frame
// 44, whose hold deadline falls due during the drain and waits for it. The
// abandon deadline of frame 20 falls due later, so its abandoned-gap record
// must follow the gap record of frame 44.
void test_abandon_published_order(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const uint32_t stalled = start_stalled(bench, context, true, context.long_abandon);

  bench.note("both lines lose frame " + std::to_string(next) + ", A sends frame " + std::to_string(next + 1));
  send_frames(bench, line_a_of(kFeed), next + 1, next + 2);
  wait_idle(bench, 300);
  expect_held(bench, read_held(bench, "after A's frame behind the gap"), stalled + context.blocks(next + 1, next + 2),
              "after A's frame behind the gap");

  // Check that the second hold deadline falls due well before the first abandon deadline
  const LineFrame *first_opened = logged_frame(bench, *context.format, line_a_of(kFeed), context.units(context.lost + 1).front());
  const LineFrame *second_opened = logged_frame(bench, *context.format, line_a_of(kFeed), context.units(next + 1).front());
  if (!first_opened || !second_opened) bench.abort_test("the frames that opened the gaps are not in the log");
  const uint64_t hold_due = header_cycle(*context.format, *second_opened) + context.hold;
  const uint64_t abandon_due = header_cycle(*context.format, *first_opened) + context.long_abandon;
  printf("  hold deadline of frame %u near cycle %" PRIu64 ", abandon deadline of frame %u near cycle %" PRIu64 "\n",
         next, hold_due, context.lost, abandon_due);
  if (hold_due + 256 > abandon_due) bench.abort_test("the deadlines lie too close for the case to hold");

  bench.note("waiting past the abandon deadline of frame " + std::to_string(context.lost) + " with the output stalled");
  bench.run_until([&] { return bench.cycle() >= abandon_due + 300; }, abandon_due + 1000 - bench.cycle(),
                  "the abandon deadline");
  expect_held(bench, read_held(bench, "after both deadlines"), stalled + context.blocks(next + 1, next + 2),
              "after both deadlines, so the drain still waits");

  finish_lines(bench, context, next + 2, next + 2, context.packets, context.long_abandon + 1000);
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> first_gap = context.units(context.lost), second_gap = context.units(next);
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, second_gap.front(), second_gap.size()});
  expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, second_gap.front(), second_gap.size()});
  check_units(bench, kFeed, expected);

  // Check the order of the two records directly
  const size_t published = find_record(bench, [&](const Record &r) {
    return r.kind() == PFH_KIND_GAP && r.field64(PFH_REC_BODY) == second_gap.front();
  });
  const size_t abandoned = find_record(bench, [&](const Record &r) {
    return r.kind() == PFH_KIND_ABANDON && r.field64(PFH_REC_BODY) == first_gap.front();
  });
  printf("  gap record of frame %u at record %zu, abandoned-gap record of frame %u at record %zu\n", next, published,
         context.lost, abandoned);
  if (published >= bench.records.size() || abandoned >= bench.records.size() || abandoned < published)
    bench.fail("the abandoned-gap record of frame " + std::to_string(context.lost) +
               " does not follow the gap record of frame " + std::to_string(next) + ", whose deadline fell due first");
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) { return r.kind() == PFH_KIND_ABANDON && r.field64(PFH_REC_BODY) == first_gap.front(); },
      "abandoned-gap record of frame 20");
}

// Make the first message of a frame run past its payload, staying within 128 bytes so that it is no oversize
bool break_first_message(std::vector<uint8_t> &bytes, const FeedFormat &format) {
  const ParsedFrame parsed = parse_frame(bytes);
  const size_t length_byte = parsed.payload_offset + format.hdr_len + format.len_offset;
  const uint32_t rest = parsed.payload_length - format.hdr_len;
  if (format.len_width != PFH_LEN_1BYTE || format.len_adjust || rest + 8 > 128) return false;
  bytes[length_byte] = uint8_t(rest + 8);
  return true;
}

// The first quota declaration's drain is held still, and its last packet,
// the crossing store, has a first message that runs past its payload. B
// sends no copy of it or of the frame behind it. A alone then loses a frame
// and stores behind it until a store crosses HIGH_WATER again, so a second
// declaration names that gap and waits, and B's copy of the frame is late.
// Once the output is released, the broken packet ends short and gives back
// its units and those queued behind it, in front of the named gap. The
// waiting declaration then acts on the oldest gap with held data behind it,
// the given-back one, and the named gap stays open with its deadlines.
void test_declare_give_back(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const uint32_t quota = uint32_t(case_param(bench, "quota"));
  const uint32_t high_water = uint32_t(case_param(bench, "high_water"));
  const unsigned line_a = line_a_of(kFeed), line_b = line_b_of(kFeed);
  const uint32_t hold = 2 * context.hold;

  // Break A's frame whose store crosses first, the last of the first drain
  const unsigned first_crossing = find_crossing(context, 0, context.lost + 1, {}, quota, high_water);
  const unsigned broken = first_crossing;
  if (!break_first_message(bench.case_lines.at(line_a)[broken].bytes, *context.format))
    bench.abort_test("frame " + std::to_string(broken) + " cannot be broken");
  printf("  A's frame %u has a first message that runs past its payload\n", broken);
  const auto start = start_quota_stall(bench, context, hold, quota, high_water, {broken});
  const uint32_t stalled = start.first;

  // Open a gap that A alone loses and store behind it up to the next crossing
  const unsigned alone = start.second;
  const unsigned behind_end = find_crossing(context, stalled, alone + 1, {}, quota, high_water) + 1;
  if (behind_end + context.flow > context.packets) bench.abort_test("the case is too short for the second crossing");
  bench.note("A loses frame " + std::to_string(alone) + " and sends frames " + std::to_string(alone + 1) + " to " +
             std::to_string(behind_end - 1) + ", the last of which should cross HIGH_WATER");
  send_frames(bench, line_a, alone + 1, behind_end);
  wait_idle(bench, 300);
  expect_held(bench, read_held(bench, "after A's frames behind the gap"),
              stalled + context.blocks(alone + 1, behind_end), "after A's frames behind the gap");
  const LineFrame *opened = logged_frame(bench, *context.format, line_a, context.units(alone + 1).front());
  if (!opened) bench.abort_test("the frame that opened the gap is not in the log");
  const uint64_t hold_due = header_cycle(*context.format, *opened) + hold;

  const uint64_t declared_cycle = bench.cycle();
  const CopyCounts before = read_copies(bench, line_b, "before B's copy");
  bench.note("B sends its copy of frame " + std::to_string(alone));
  bench.macs[line_b]->append((*context.frames_b)[alone].bytes, bench.cycle() + 16, false);
  wait_idle(bench, 300);
  expect_copies(bench, before, read_copies(bench, line_b, "after B's copy"), 1, "B's copy of the declared gap");

  // Release the output and wait for the broken packet's error record
  bench.note("releasing the record output");
  bench.sink_ready = 1.0;
  const std::vector<uint64_t> broken_units = units_between(context, broken, broken + 1);
  bench.run_until(
      [&] {
        return find_record(bench, [&](const Record &r) {
                 return r.kind() == PFH_KIND_ERROR && r.sequence() == broken_units.front();
               }) != bench.records.size();
      },
      20000, "the error record of the broken frame");
  const size_t error = find_record(bench, [&](const Record &r) { return r.kind() == PFH_KIND_ERROR; });
  printf("  error record %s at cycle %" PRIu64 ", hold deadline of frame %u near cycle %" PRIu64 "\n",
         bench.records[error].describe().c_str(), bench.records[error].accept_cycle, alone, hold_due);
  if (bench.records[error].valid_cycle < declared_cycle)
    bench.abort_test("the broken frame ended before the second declaration fell due, so the case misses its scenario");
  if (bench.records[error].accept_cycle + 256 > hold_due)
    bench.abort_test("the broken frame ended too close to the hold deadline of frame " + std::to_string(alone));

  // Let the named gap reach its deadlines before any further store
  const uint64_t abandon_due = hold_due - hold + context.long_abandon;
  bench.note("waiting past the deadlines of frame " + std::to_string(alone) + " with no traffic");
  bench.run_until([&] { return bench.cycle() >= abandon_due + 300; }, abandon_due + 1000 - bench.cycle(),
                  "the abandon deadline");
  finish_lines(bench, context, behind_end, behind_end, context.packets, 2000);

  // Work out the records: the given-back units reach from the broken frame to the end of the first drain
  Expected expected;
  add_line_units(bench, kFeed, *context.format, expected);
  const std::vector<uint64_t> given_back = units_between(context, broken, alone);
  const std::vector<uint64_t> first_gap = context.units(context.lost), named = context.units(alone);
  for (uint64_t unit : given_back) expected.delivered.erase(unit);
  for (uint64_t unit : named) expected.delivered.erase(unit);
  expected.errors.push_back({PFH_CAUSE_LEN_PAST_END, broken_units.front(), broken_units.front(), broken_units.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, first_gap.front(), first_gap.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_QUOTA, given_back.front(), given_back.size()});
  expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, named.front(), named.size()});
  check_units(bench, kFeed, expected);

  // Expect one request, from the named gap's own hold deadline
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  std::vector<const RecoveryRequest *> requests;
  for (auto &request : bench.log.requests)
    if (request.epoch == epoch && request.feed == kFeed) requests.push_back(&request);
  printf("  %zu recovery requests\n", requests.size());
  if (requests.size() != 1 || requests[0]->first != named.front() || requests[0]->count != named.size())
    bench.fail("feed 0 sent " + std::to_string(requests.size()) + " requests, expected one for frame " +
               std::to_string(alone) + " alone");
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA && r.field64(PFH_REC_BODY) == given_back.front();
      },
      "gap record of cause quota for the given-back units");
}


// The feed is disabled while the table-full declaration still waits for the
// drain, and every held block, the run behind the declared gap included, must
// go back to the store
void test_declare_table_disable(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned flow_end = context.fill + 34 + unsigned(case_param(bench, "table_flow_frames"));
  const uint32_t stalled = start_stalled(bench, context, false, context.long_abandon);
  open_table_full(bench, context, stalled, flow_end);

  bench.note("disabling feed 0 with the drain still held, then releasing the record output");
  if (!bench.enable_feed(kFeed, false)) return;
  bench.sink_ready = 1.0;
  if (!bench.wait_flushed(kFeed)) return;
  bench.run(2000);
  expect_held(bench, read_held(bench, "after the flush"), 0, "after the flush");
  final_checks(bench);
}

// Under publish-through the hold deadline of frame 44's gap falls due while
// the drain is held still, and then A opens 16 more gaps. The table-full
// declaration falls due after the publication and must find frame 44's gap
// published, so that gap keeps its hold expiry record and gets an
// abandoned-gap record, and the records must match the model.
void test_declare_table_after_hold(Bench &bench) {
  bench.reset();
  if (!bench.load_case("drain_declare")) return;
  const Context context = load_context(bench);
  const unsigned next = context.fill;
  const uint32_t stalled = start_stalled(bench, context, true, context.long_abandon);
  open_second_gap(bench, context, stalled, " for now");
  bench.note("waiting past the hold deadline of frame " + std::to_string(next) + " with the output stalled");
  bench.run(context.hold + 300);

  // Open 16 more gaps behind it
  std::set<unsigned> gaps;
  for (unsigned k = 1; k <= 16; ++k) gaps.insert(next + 2 * k);
  const unsigned opened_end = next + 34;
  bench.note("A sends frames " + std::to_string(next + 2) + " to " + std::to_string(opened_end - 1) +
             ", losing every other one");
  send_frames(bench, line_a_of(kFeed), next + 2, opened_end, gaps);
  wait_idle(bench, 300);
  read_held(bench, "after the 16 gaps");

  finish_lines(bench, context, opened_end, opened_end, context.packets, context.long_abandon + 1000);
  const std::vector<uint64_t> second_gap = context.units(next);
  printf("  frame %u holds units %" PRIu64 " to %" PRIu64 "\n", next, second_gap.front(), second_gap.back());
  for (const Record &r : bench.records)
    if (r.feed() == kFeed && (r.kind() == PFH_KIND_GAP || r.kind() == PFH_KIND_ABANDON))
      printf("  record kind %u cause %u first %" PRIu64 " accepted at %" PRIu64 "\n", r.kind(), r.index(),
             r.field64(PFH_REC_BODY), r.accept_cycle);
  final_checks(bench);
}

}  // namespace

const std::vector<TestEntry> &drain_declare_tests() {
  static const std::vector<TestEntry> tests = {
      {"declare_quota", test_declare_quota},
      {"declare_abandon", test_declare_abandon},
      {"declare_hold_publish", test_declare_hold_publish},
      {"declare_session", test_declare_session},
      {"declare_table_full", test_declare_table_full},
      {"declare_pub_hold", test_declare_pub_hold},
      {"declare_published_fill", test_declare_published_fill},
      {"declare_head_other", test_declare_head_other},
      {"declare_head_other_emit", test_declare_head_other_emit},
      {"fill_emit_stalled", test_fill_emit_stalled},
      {"session_end_wait_dup", test_session_end_wait_dup},
      {"quota_two_crossings", test_quota_two_crossings},
      {"abandon_published_order", test_abandon_published_order},
      {"declare_give_back", test_declare_give_back},
      {"declare_table_disable", test_declare_table_disable},
      {"declare_table_after_hold", test_declare_table_after_hold},
  };
  return tests;
}
