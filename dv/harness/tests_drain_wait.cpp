// Packets that could wait behind a drain

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <sstream>
#include <utility>

#include "drain_helpers.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

using namespace drain;

constexpr unsigned kFeed = 0;


struct CounterPoll {
  uint64_t cycle;
  bool dropped;  // the dropped counter, else the packets counter
  uint32_t value;
};

// Poll a line's packets and dropped counters in turn until every line is idle
std::vector<CounterPoll> poll_until_idle(Bench &bench, unsigned line, uint64_t limit) {
  bench.axil.settings = AxilSettings{0, 0, 0};
  std::vector<CounterPoll> polls;
  uint32_t dropped = 0;
  const uint64_t start = bench.cycle();
  while (!lines_idle(bench)) {
    if (bench.cycle() > start + limit) bench.abort_test("the lines did not finish");
    bool drops = polls.size() % 2;
    uint32_t value = bench.read(PFH_REG_SRC_CNT_LO(line, drops ? PFH_CNT_DROPPED : PFH_CNT_PACKETS));
    polls.push_back({bench.log.accesses.back().address_cycle, drops, value});
    if (drops && value != dropped) {
      printf("  cycle %" PRIu64 ": line %u dropped %u frames, %u admitted\n", polls.back().cycle, line, value,
             polls[polls.size() - 2].value);
      dropped = value;
    }
  }
  bench.axil.settings = AxilSettings();
  return polls;
}

// Mark the frames of a line that found no FIFO room. Each frame adds one to
// the packets or the dropped counter, in the order the frames arrive. While
// the polls come closer together than the frames' headers, no two frames
// are counted between two neighbouring polls, so the frames counted by a
// poll all come after those counted by the poll before it.
void place_line_drops(Bench &bench, unsigned line, const std::vector<CounterPoll> &polls, uint64_t total) {
  if (!total) return;
  std::vector<LineFrame *> frames;
  for (auto &frame : bench.log.frames)
    if (frame.line == line) frames.push_back(&frame);
  uint64_t closest = UINT64_MAX, widest = 0;
  for (size_t i = 1; i < frames.size(); ++i)
    closest = std::min(closest, frames[i]->beat_cycles.front() - frames[i - 1]->beat_cycles.front());
  for (size_t i = 1; i < polls.size(); ++i) widest = std::max(widest, polls[i].cycle - polls[i - 1].cycle);
  std::vector<bool> dropped;
  uint32_t last[2] = {0, 0};
  for (auto &poll : polls) {
    for (uint32_t n = last[poll.dropped]; n < poll.value; ++n) dropped.push_back(poll.dropped);
    last[poll.dropped] = poll.value;
  }
  printf("  line %u: frames at least %" PRIu64 " cycles apart, polls at most %" PRIu64 " apart, %zu frames "
         "counted while polling, %u of them dropped of %" PRIu64 "\n",
         line, closest, widest, dropped.size(), last[1], total);
  if (widest >= closest || last[1] != total || dropped.size() > frames.size()) {
    bench.fail("line " + std::to_string(line) + " dropped " + std::to_string(total) +
               " frames that the counter polls cannot place");
    return;
  }
  std::vector<unsigned> numbers;
  for (size_t i = 0; i < dropped.size(); ++i)
    if (dropped[i]) {
      frames[i]->no_fifo_room = true;
      numbers.push_back(frames[i]->number);
    }
  std::string text;
  for (size_t i = 0; i < numbers.size(); ++i) {
    size_t end = i;
    while (end + 1 < numbers.size() && numbers[end + 1] == numbers[end] + 1) ++end;
    text += (text.empty() ? "" : ", ") + std::to_string(numbers[i]);
    if (end > i) text += " to " + std::to_string(numbers[end]);
    i = end;
  }
  printf("  line %u frames without FIFO room: %s\n", line, text.c_str());
}

// Fail for every frame a line dropped for lack of FIFO room
// Lagging line at full line rate behind a long drain
void run_line(Bench &bench, bool publish) {
  bench.reset();
  if (!bench.load_case(publish ? "wait_line_publish" : "wait_line_stall")) return;
  const uint32_t hold = uint32_t(case_param(bench, "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const uint64_t both_first = case_param(bench, "both_first"), both_count = case_param(bench, "both_count");
  const std::vector<uint64_t> fills = case_list(bench, "fills");
  const unsigned line_a = line_a_of(kFeed), line_b = line_b_of(kFeed);
  bench.note(publish ? "configuring, publish-through" : "configuring, stall policy");
  if (!setup_feeds(bench, publish ? PFH_FEED_CTRL_PUBLISH : 0, hold, abandon, {})) return;
  bench.server.settings.enabled = false;
  const FeedFormat &format = *bench.feeds.at(kFeed).format;

  // Send both lines at line rate and poll line B's counters
  std::map<unsigned, MacSettings> settings;
  for (unsigned line : {line_a, line_b}) {
    settings[line].gbps = line_gbps(bench);
    if (line == line_b) settings[line].skew_cycles = case_param(bench, "b_skew_cycles");
  }
  const uint64_t start = bench.cycle() + 16;
  bench.note("sending frames and polling line B's packets and dropped counters");
  bench.start_lines(settings);
  std::vector<CounterPoll> polls = poll_until_idle(bench, line_b, 400000);
  const uint64_t last_deadline = start + case_param(bench, "opened_cycle") + abandon + 1000;
  if (bench.cycle() < last_deadline)
    bench.run_until([&] { return bench.cycle() >= last_deadline; }, uint64_t(abandon) + 2000, "the abandon deadline");
  bench.drain(2000, 400000);

  // Count the drops and hand them to the model
  expect_no_line_drop(bench, kFeed, line_a);
  expect_no_line_drop(bench, kFeed, line_b);
  place_line_drops(bench, line_b, polls, bench.read64(PFH_REG_SRC_CNT_LO(line_b, PFH_CNT_DROPPED)));

  // Check that each fill on line B came while the held run drained
  const uint64_t both_end = both_first + both_count;
  auto run = record_span(bench, kFeed, both_end, fills.front());
  printf("  held run behind units %" PRIu64 " to %" PRIu64 " drained from cycle %" PRIu64 " to %" PRIu64 "\n",
         both_first, both_end - 1, run.first, run.second);
  const LineFrame *first_fill = logged_frame(bench, format, line_b, fills.front());
  if (!first_fill) bench.abort_test("line B never sent its copy of unit " + std::to_string(fills.front()));
  for (uint64_t unit : fills) {
    const LineFrame *fill = logged_frame(bench, format, line_b, unit);
    if (!fill) continue;
    std::vector<uint64_t> units = units_of(format, fill->bytes);
    if (fill->no_fifo_room) {
      printf("  B's fill of units %" PRIu64 " to %" PRIu64 ": header at cycle %" PRIu64 ", found no FIFO room\n",
             units.front(), units.back(), header_cycle(format, *fill));
      continue;
    }
    auto left = record_span(bench, kFeed, units.front(), units.back() + 1);
    printf("  B's fill of units %" PRIu64 " to %" PRIu64 ": header at cycle %" PRIu64 ", last beat at %" PRIu64
           ", records from %" PRIu64 " to %" PRIu64 "\n",
           units.front(), units.back(), header_cycle(format, *fill), fill->beat_cycles.back(), left.first,
           left.second);
  }
  if (run.second <= header_cycle(format, *first_fill))
    bench.fail("the held run had drained when B's first fill completed its header, so the case misses its scenario");

  // Work out the records from the stimulus
  Expected expected;
  add_line_units(bench, kFeed, format, expected);
  if (publish) {
    const uint64_t older = case_param(bench, "older_lost"), older_count = case_param(bench, "older_count");
    const LineFrame *late = logged_frame(bench, format, line_b, older);
    if (!late) bench.abort_test("line B never sent its late copy of unit " + std::to_string(older));
    printf("  B's late copy of the published units %" PRIu64 " to %" PRIu64 ": header at cycle %" PRIu64 "\n", older,
           older + older_count - 1, header_cycle(format, *late));
    if (run.second <= header_cycle(format, *late))
      bench.fail("the held run had drained when B's late copy arrived, so the case misses its scenario");
    for (uint64_t unit = older; unit < older + older_count; ++unit) expected.out_of_order.insert(unit);
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, older, older_count});
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, both_first, both_count});
    expected.gaps.push_back({PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, both_first, both_count});
  } else {
    expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, both_first, both_count});
  }
  check_units(bench, kFeed, expected);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == fills.front() && r.source() == line_b;
      },
      "record of B's first fill");
}

void test_wait_line_stall(Bench &bench) { run_line(bench, false); }
void test_wait_line_publish(Bench &bench) { run_line(bench, true); }

// A recovered fill of feed 0's oldest gap during a long drain, with other feeds' recovered packets behind it
void test_wait_recovered(Bench &bench) {
  bench.reset();
  if (!bench.load_case("wait_recovered")) return;
  const uint32_t hold = uint32_t(case_param(bench, "hold"));
  const uint32_t abandon = uint32_t(case_param(bench, "abandon"));
  const uint64_t both_first = case_param(bench, "both_first"), both_count = case_param(bench, "both_count");
  const uint64_t fill_first = case_param(bench, "fill_first"), fill_count = case_param(bench, "fill_count");
  bench.note("configuring four feeds, stall policy, recovery answers after 100 cycles");
  if (!setup_feeds(bench, 0, hold, abandon, {})) return;
  bench.server.settings.delay_cycles = 100;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    settings[line.first].gbps = line_gbps(bench);
    if (line.first % 2) settings[line.first].skew_cycles = case_param(bench, "b_skew_cycles");
  }
  bench.note("sending frames");
  bench.start_lines(settings);
  bench.run_until([&] { return lines_idle(bench) && bench.server.idle(); }, 400000, "the lines and the host");
  bench.drain(2000, 400000);
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) {
    expect_no_line_drop(bench, feed, line_a_of(feed));
    expect_no_line_drop(bench, feed, line_b_of(feed));
  }

  // Find feed 0's drain and its recovered fill
  auto run = record_span(bench, 0, both_first + both_count, fill_first);
  auto fill_left = record_span(bench, 0, fill_first, fill_first + fill_count);
  printf("  feed 0: held run drained from cycle %" PRIu64 " to %" PRIu64 ", recovered fill records from %" PRIu64
         " to %" PRIu64 "\n",
         run.first, run.second, fill_left.first, fill_left.second);
  std::map<unsigned, const RcvPacket *> packet_of;
  for (auto &packet : bench.log.recovered)
    if (!packet_of.count(packet.feed)) packet_of[packet.feed] = &packet;
  if (!packet_of.count(0)) bench.abort_test("feed 0 got no recovered packet");
  printf("  feed 0: recovered fill taken from cycle %" PRIu64 " to %" PRIu64 "\n", packet_of[0]->prefix_cycle,
         packet_of[0]->beat_cycles.back());
  if (packet_of[0]->beat_cycles.back() >= run.second)
    bench.fail("feed 0's recovered fill arrived after its held run had drained, so the case misses its scenario");

  // Check that the other feeds' recovered packets did not wait for feed 0's drain
  for (unsigned feed = 1; feed < bench.shape.feeds; ++feed) {
    if (!packet_of.count(feed)) {
      bench.fail("feed " + std::to_string(feed) + " got no recovered packet, so the case misses its scenario");
      continue;
    }
    const RcvPacket &packet = *packet_of[feed];
    uint64_t first_record = UINT64_MAX;
    for (auto &record : bench.records)
      if (record.feed() == feed && record.source() == PFH_SOURCE_RECOVERY)
        first_record = std::min(first_record, record.valid_cycle);
    printf("  feed %u: recovered packet taken from cycle %" PRIu64 " to %" PRIu64 ", first record at %" PRIu64
           " (%" PRId64 " cycles before feed 0's drain ended)\n",
           feed, packet.prefix_cycle, packet.beat_cycles.back(), first_record,
           int64_t(run.second) - int64_t(first_record));
    if (packet.beat_cycles.back() + 1000 > run.second)
      bench.fail("feed " + std::to_string(feed) +
                 "'s recovered packet arrived less than 1,000 cycles before feed 0's drain ended, so the case misses "
                 "its scenario");
    else if (first_record >= run.second)
      bench.fail("feed " + std::to_string(feed) +
                 ": the records of its recovered packet waited for feed 0's drain, from cycle " +
                 std::to_string(packet.beat_cycles.back()) + " to " + std::to_string(first_record));
  }

  // Check every feed's units from the stimulus
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) {
    const FeedFormat &format = *bench.feeds.at(feed).format;
    Expected expected;
    add_line_units(bench, feed, format, expected);
    for (auto &packet : bench.log.recovered) {
      if (packet.feed != feed) continue;
      PayloadView view = view_payload(format, packet.payload);
      for (unsigned i = 0; i < view.message_offset.size(); ++i) {
        expected.delivered.insert(view.sequence + i);
        expected.recovered.insert(view.sequence + i);
      }
    }
    if (feed == 0) expected.gaps.push_back({PFH_KIND_GAP, PFH_CAUSE_ABANDON, both_first, both_count});
    check_units(bench, feed, expected);
  }
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.feed() == 0 && r.kind() == PFH_KIND_MESSAGE && r.sequence() == fill_first &&
               r.source() == PFH_SOURCE_RECOVERY;
      },
      "record of feed 0's recovered fill");
}

enum class Probe { SlowFill, SlowFillFew, FillDeadline, Arrived, Split, Quota, Published };

// output is stalled. The drain then stays under way and nothing leaves the store.
void run_probe(Bench &bench, Probe probe) {
  bench.reset();
  if (!bench.load_case("wait_probe")) return;
  const unsigned line_a = line_a_of(kFeed), line_b = line_b_of(kFeed);
  const unsigned lost = unsigned(case_param(bench, "lost_both"));
  const unsigned fill = unsigned(case_param(bench, "fill"));
  const bool publish = probe == Probe::Published;
  const bool short_hold = probe == Probe::FillDeadline;
  const uint32_t hold = uint32_t(case_param(bench, short_hold ? "short_hold" : "hold"));
  const std::string abandon_name = publish ? "long_abandon" : short_hold ? "short_abandon" : "abandon";
  const uint32_t abandon = uint32_t(case_param(bench, abandon_name));
  const auto &frames_a = bench.case_lines.at(line_a);
  const auto &frames_b = bench.case_lines.at(line_b);
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));

  // Blocks of the held run behind the frame lost on both lines
  uint32_t held_run = 0;
  for (unsigned n = lost + 1; n < fill; ++n) held_run += blocks_of(frames_a[n].bytes);
  const uint32_t fill_blocks = blocks_of(frames_a[fill].bytes), next_blocks = blocks_of(frames_a[fill + 1].bytes);

  // Place DRAIN_THRESHOLD against the held blocks
  std::vector<std::pair<uint32_t, uint32_t>> extra;
  uint32_t threshold = PFH_DRAIN_THRESHOLD_RESET;
  if (probe == Probe::SlowFill || probe == Probe::FillDeadline || probe == Probe::Split) threshold = 8;
  if (probe == Probe::SlowFillFew || probe == Probe::Arrived) threshold = 4095;
  extra.push_back({PFH_REG_DRAIN_THRESHOLD(kFeed), threshold});
  printf("  held run of frames %u to %u takes %u blocks, fill frame %u takes %u, frame %u takes %u, "
         "DRAIN_THRESHOLD %u\n",
         lost + 1, fill - 1, held_run, fill, fill_blocks, fill + 1, next_blocks, threshold);
  MacSettings lagging;
  lagging.gbps = line_gbps(bench);
  lagging.lose = {lost};
  lagging.skew_cycles = case_param(bench, "b_skew_cycles");

  // Hold a run behind a frame lost on both lines, start its drain and stall the output
  StallSetup setup{publish ? PFH_FEED_CTRL_PUBLISH : 0u, hold, abandon, extra, lost, fill, lagging, held_run};

  // Measure what a stalled drain leaves held, then place the quota so that the fill does not fit
  uint32_t quota = 0;
  if (probe == Probe::Quota) {
    bench.note("first pass: measuring the blocks left held in a stalled drain");
    const uint32_t measured = stall_drain(bench, setup);
    bench.sink_ready = 1.0;
    bench.reset();
    quota = std::max(held_run + 1, measured + next_blocks + 1);
    extra.push_back({PFH_REG_QUOTA(kFeed), quota});
    extra.push_back({PFH_REG_HIGH_WATER(kFeed), 1});
    printf("  second pass with QUOTA %u and HIGH_WATER 1\n", quota);
  }
  setup.extra = extra;
  const uint32_t stalled = stall_drain(bench, setup);

  // Send the packets behind the fill, then the fill itself
  uint32_t before_fill = stalled;
  unsigned next_a = fill + 2, next_b = fill + 1;
  const size_t fill_beats = (frames_b[fill].bytes.size() + 7) / 8;
  const bool slow = probe == Probe::SlowFill || probe == Probe::SlowFillFew || probe == Probe::FillDeadline;
  uint64_t opened = 0;
  if (slow || probe == Probe::Quota) {
    bench.note("A sends frame " + std::to_string(fill + 1) + ", which opens a gap for frame " + std::to_string(fill));
    send_frames(bench, line_a, fill + 1, fill + 2);
    wait_idle(bench, 300);
    opened = bench.log.frames.back().beat_cycles.back();
    before_fill = read_held(bench, "after A's frame " + std::to_string(fill + 1));
    if (before_fill != stalled + next_blocks)
      bench.fail("A's frame " + std::to_string(fill + 1) + " was not stored, so the case misses its scenario");
    if (probe == Probe::Quota && before_fill + fill_blocks <= quota)
      bench.fail("the fill fits in the quota, so the case misses its scenario");
  }
  if (slow) {
    const uint64_t pause = probe == Probe::FillDeadline ? 1000 : 400;
    bench.note("B sends its copy of frame " + std::to_string(fill) + " with " + std::to_string(pause) +
               " idle cycles before its last beat");
    if (probe != Probe::SlowFillFew && before_fill < threshold)
      bench.fail("fewer than DRAIN_THRESHOLD blocks are held, so the case misses its scenario");
    if (probe == Probe::SlowFillFew && before_fill >= threshold)
      bench.fail("DRAIN_THRESHOLD blocks are held, so the case misses its scenario");
    bench.macs[line_b]->append(frames_b[fill].bytes, bench.cycle() + 16, false, {{fill_beats - 1, pause}});
    bench.run(250);
    read_held(bench, "while the fill waits for its last beat");
    wait_idle(bench, 300);
    uint32_t after = read_held(bench, "after the fill's last beat");
    if (probe == Probe::SlowFillFew)
      expect_held(bench, after, before_fill, "after the fill's last beat, so the fill was stored");
    else
      expect_held(bench, after, before_fill + fill_blocks, "after the fill's last beat, so the fill was not stored");
  }

  // The gap's hold deadline falls while its fill waits for its last byte, so the gap is requested
  if (probe == Probe::FillDeadline) {
    const LineFrame &waiting = bench.log.frames.back();
    const uint64_t header = header_cycle(format, waiting), last = waiting.beat_cycles.back();
    const uint64_t due_first = opened + hold, due_last = opened + 64 + hold + 64;
    printf("  gap of frame %u opened by A's frame %u, whose last beat was at cycle %" PRIu64 ", so its hold deadline "
           "acts from %" PRIu64 " to %" PRIu64 "; the fill's header at %" PRIu64 ", its last beat at %" PRIu64 "\n",
           fill, fill + 1, opened, due_first, due_last, header, last);
    if (due_first < header + 128 || due_last + 128 > last)
      bench.fail("the hold deadline is not 128 cycles clear of the fill's header and last beat, so the case misses "
                 "its scenario");
    const std::vector<uint64_t> units = units_of(format, frames_b[fill].bytes);
    unsigned requests = 0;
    for (auto &request : bench.log.requests) {
      if (request.first != units.front()) continue;
      ++requests;
      printf("  request for units %" PRIu64 " to %" PRIu64 " at cycle %" PRIu64 "\n", request.first,
             request.first + request.count - 1, request.cycle);
      if (request.count != units.size() || request.cycle < header || request.cycle > last)
        bench.fail("feed 0 request for the fill's gap names units " + std::to_string(request.first) + " to " +
                   std::to_string(request.first + request.count - 1) + " at cycle " + std::to_string(request.cycle) +
                   ", not the gap's units while the fill waits");
    }
    if (requests != 1)
      bench.fail("feed 0 request for the fill's gap was sent " + std::to_string(requests) +
                 " times while the fill waited for its last byte, expected once");
  }
  if (probe == Probe::Quota) {
    bench.note("B sends its copy of frame " + std::to_string(fill) + ", which does not fit in the quota");
    send_frames(bench, line_b, fill, fill + 1);
    wait_idle(bench, 300);
    expect_held(bench, read_held(bench, "after the fill"), before_fill, "after the fill, so the fill was stored");
  } else if (probe == Probe::Arrived) {
    bench.note("A sends frame " + std::to_string(fill + 1) + " with a long wait before its last beat, and B's copy " +
               "of frame " + std::to_string(fill) + " arrives whole meanwhile");
    const size_t next_beats = (frames_a[fill + 1].bytes.size() + 7) / 8;
    const uint64_t wait = bench.shape.lines == 8 ? 600 : 1200;
    bench.macs[line_a]->append(frames_a[fill + 1].bytes, bench.cycle() + 16, false, {{next_beats - 1, wait}});
    bench.macs[line_b]->append(frames_b[fill].bytes, bench.cycle() + 116, false);
    wait_idle(bench, 300);
    const LineFrame *slow = nullptr, *whole = nullptr;
    for (auto &frame : bench.log.frames) {
      if (frame.line == line_a && frame.bytes == frames_a[fill + 1].bytes) slow = &frame;
      if (frame.line == line_b && frame.bytes == frames_b[fill].bytes) whole = &frame;
    }
    if (!slow || !whole) bench.abort_test("the probe frames were not sent");
    printf("  A's frame %u: header at cycle %" PRIu64 ", last beat at %" PRIu64 "; B's fill: header at %" PRIu64
           ", last beat at %" PRIu64 "\n",
           fill + 1, header_cycle(format, *slow), slow->beat_cycles.back(), header_cycle(format, *whole),
           whole->beat_cycles.back());
    if (header_cycle(format, *whole) <= header_cycle(format, *slow) ||
        whole->beat_cycles.back() >= slow->beat_cycles.back())
      bench.fail("B's fill did not arrive whole behind A's header, so the case misses its scenario");
    expect_held(bench, read_held(bench, "after both"), stalled + next_blocks + fill_blocks,
                "after both, so the fill that had arrived whole was not stored");
  } else if (probe == Probe::Published) {
    bench.note("B sends its copy of frame " + std::to_string(lost) + ", a fill of the published gap");
    send_frames(bench, line_b, lost, lost + 1);
    wait_idle(bench, 300);
    expect_held(bench, read_held(bench, "after the fill of the published gap"),
                stalled + blocks_of(frames_b[lost].bytes), "after the fill of the published gap, so it was not stored");
    next_a = fill;
    next_b = fill;
  } else if (probe == Probe::Split) {
    bench.note("A sends frame " + std::to_string(fill + 2) + ", then B fills the start of the gap and then the rest");
    send_frames(bench, line_a, fill + 2, fill + 3);
    wait_idle(bench, 300);
    before_fill = read_held(bench, "after A's frame " + std::to_string(fill + 2));
    if (before_fill != stalled + blocks_of(frames_a[fill + 2].bytes))
      bench.fail("A's frame " + std::to_string(fill + 2) + " was not stored, so the case misses its scenario");
    if (before_fill < threshold)
      bench.fail("fewer than DRAIN_THRESHOLD blocks are held, so the case misses its scenario");
    send_frames(bench, line_b, fill, fill + 1);
    wait_idle(bench, 300);
    uint32_t start_filled = read_held(bench, "after B's fill of the gap's start");
    expect_held(bench, start_filled, before_fill + fill_blocks,
                "after the fill of the gap's start, so it was not stored");
    send_frames(bench, line_b, fill + 1, fill + 2);
    wait_idle(bench, 300);
    expect_held(bench, read_held(bench, "after B's fill of the rest"), start_filled + next_blocks,
                "after the fill of the rest, so it was not stored");
    next_a = fill + 3;
    next_b = fill + 2;
  }
  uint64_t store_dropped = bench.read64(PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DROPPED));
  if (store_dropped)
    bench.fail("feed 0 counted " + std::to_string(store_dropped) + " packets dropped for lack of store room");

  // Release the output and send the rest
  bench.note("releasing the record output and sending the rest");
  bench.sink_ready = 1.0;
  if (probe == Probe::Arrived) next_b = fill + 1;
  send_frames(bench, line_a, next_a, unsigned(frames_a.size()));
  bench.macs[line_b]->load(frames_b, lagging, bench.cycle() + 16, next_b, unsigned(frames_b.size()));
  wait_idle(bench, 0);
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_a);
  expect_no_line_drop(bench, kFeed, line_b);

  // Check the records from the stimulus
  Expected expected;
  add_line_units(bench, kFeed, format, expected);
  std::vector<uint64_t> given_up = units_of(format, frames_a[lost].bytes);
  expected.gaps.push_back(
      {PFH_KIND_GAP, publish ? PFH_CAUSE_HOLD_EXPIRY : PFH_CAUSE_ABANDON, given_up.front(), given_up.size()});
  if (publish) expected.out_of_order.insert(given_up.begin(), given_up.end());
  check_units(bench, kFeed, expected);
  final_checks(bench);
  const uint64_t fill_unit = units_of(format, frames_a[publish ? lost : fill].bytes).front();
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == fill_unit && r.source() == line_b;
      },
      "record of B's fill");
}

void test_wait_slow_fill(Bench &bench) { run_probe(bench, Probe::SlowFill); }
void test_wait_slow_fill_few(Bench &bench) { run_probe(bench, Probe::SlowFillFew); }
void test_wait_fill_deadline(Bench &bench) { run_probe(bench, Probe::FillDeadline); }
void test_wait_arrived(Bench &bench) { run_probe(bench, Probe::Arrived); }
void test_wait_split(Bench &bench) { run_probe(bench, Probe::Split); }
void test_wait_quota(Bench &bench) { run_probe(bench, Probe::Quota); }
void test_wait_published(Bench &bench) { run_probe(bench, Probe::Published); }

}  // namespace

const std::vector<TestEntry> &drain_wait_tests() {
  static const std::vector<TestEntry> tests = {
      {"wait_line_stall", test_wait_line_stall},
      {"wait_line_publish", test_wait_line_publish},
      {"wait_recovered", test_wait_recovered},
      {"wait_slow_fill", test_wait_slow_fill},
      {"wait_slow_fill_few", test_wait_slow_fill_few},
      {"wait_fill_deadline", test_wait_fill_deadline},
      {"wait_arrived", test_wait_arrived},
      {"wait_split", test_wait_split},
      {"wait_quota", test_wait_quota},
      {"wait_published", test_wait_published},
  };
  return tests;
}
