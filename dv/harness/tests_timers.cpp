// Gap timer tests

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

// Room for a deadline action to reach m_rec_tvalid once it has acted
constexpr uint64_t kActionSlack = 64;
constexpr uint64_t kRecordPath = 40;

// Cycles a line frame takes before its application header is complete
constexpr unsigned kHeaderBeat = 7;

bool begin_pair(Bench &bench, const std::string &name, uint32_t hold, uint32_t abandon) {
  bench.reset();
  if (!bench.load_case(name)) return false;
  bench.note("configuring");
  return bench.standard_setup(0, hold, abandon);
}

std::map<unsigned, MacSettings> line_settings(Bench &bench, uint64_t b_skew) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
    if (line.first % 2) mac.skew_cycles = b_skew;
    settings[line.first] = mac;
  }
  return settings;
}

void end_checks(Bench &bench) {
  bench.note("reading counters");
  for (unsigned source = 0; source < bench.shape.lines; ++source)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(source, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_FEED_CNT_LO(0, k));
  bench.note("checking invariants");
  bench.check_invariants();
  bench.check_next_seq_coverage();
  bench.check_store_balance();
  bench.note("comparing with the model");
  bench.compare_with_model();
}

// Payload and first unit of a packet of the case's feed 0
std::vector<uint8_t> payload_of(Bench &bench, unsigned packet) {
  const PcapFrame &frame = bench.case_feeds.at(0).at(packet);
  ParsedFrame parsed = parse_frame(frame.bytes);
  return std::vector<uint8_t>(frame.bytes.begin() + parsed.payload_offset,
                              frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
}

uint64_t first_unit(Bench &bench, unsigned packet) {
  return view_payload(*bench.feeds[0].format, payload_of(bench, packet)).sequence;
}

// Window in which a gap opened by line A's frame falls due
struct DueWindow {
  bool found = false;
  uint64_t earliest = 0;
  uint64_t latest = 0;
};

DueWindow due_after(Bench &bench, unsigned line, unsigned frame_number, uint64_t cycles) {
  DueWindow window;
  for (auto &frame : bench.log.frames) {
    if (frame.line != line || frame.number != frame_number || frame.lost || frame.beat_cycles.empty()) continue;
    size_t beat = std::min<size_t>(kHeaderBeat, frame.beat_cycles.size() - 1);
    window.found = true;
    window.earliest = frame.beat_cycles.front() + cycles;
    window.latest = frame.beat_cycles[beat] + kActionSlack + cycles;
  }
  return window;
}

// The gap record of a unit, and the bound on its first valid cycle: 64 cycles after the later of the
// due window and the acceptance of the record before it, plus the way to the output
const Record *check_bound(Bench &bench, uint64_t unit, unsigned cause, const DueWindow &due) {
  const Record *previous = nullptr;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    if (record.kind() == PFH_KIND_GAP && record.sequence() == unit) {
      if (record.index() != cause) bench.fail("gap record of unit " + std::to_string(unit) + " has cause " +
                                               std::to_string(record.index()));
      uint64_t start = std::max(due.latest, previous ? previous->accept_cycle : 0);
      uint64_t limit = start + kActionSlack + kRecordPath;
      printf("  gap record of unit %" PRIu64 " valid at cycle %" PRIu64 ", due from %" PRIu64 " to %" PRIu64
             ", record before it accepted at %" PRIu64 ", limit %" PRIu64 "\n",
             unit, record.valid_cycle, due.earliest, due.latest, previous ? previous->accept_cycle : 0, limit);
      if (record.valid_cycle > limit) bench.fail("gap record of unit " + std::to_string(unit) + " acted late");
      if (record.valid_cycle < due.earliest) bench.fail("gap record of unit " + std::to_string(unit) + " came early");
      return &record;
    }
    previous = &record;
  }
  bench.fail("no gap record of unit " + std::to_string(unit));
  return nullptr;
}

}  // namespace

// A long drain is still in flight when a later gap's abandon deadline falls due
void test_drain_deadline(Bench &bench) {
  const bool large = bench.shape.lines == 8;
  const unsigned first_lost = 20;
  const unsigned second_lost = 50;
  const uint64_t idle = 100;
  const uint64_t skew = large ? 4000 : 5000;
  const uint32_t abandon = uint32_t(skew + 600);
  if (!begin_pair(bench, "pair", abandon, abandon)) return;
  bench.server.settings.enabled = false;

  // Line A loses the first packet, line B brings it back late and loses the run up to the second.
  // The lines are spaced so that A's run is stored before the fill and the run behind the second
  // gap stays short, because line FIFO drops behind a long drain are timing the model does not follow.
  std::map<unsigned, MacSettings> settings = line_settings(bench, skew);
  for (auto &entry : settings) {
    entry.second.min_idle_cycles = idle;
    if (entry.first % 2 == 0) {
      entry.second.lose = {first_lost, second_lost};
    } else {
      for (unsigned n = first_lost + 1; n <= second_lost; ++n) entry.second.lose.insert(n);
    }
  }
  uint64_t fill_unit = first_unit(bench, first_lost);
  uint64_t gap_unit = first_unit(bench, second_lost);

  bench.note("sending frames");
  bench.start_lines(settings);

  // Slow the output once the fill leaves, so the drain behind it is still in flight at the deadline
  bench.run_until(
      [&] {
        for (auto &record : bench.records)
          if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == fill_unit) return true;
        return false;
      },
      400000, "the fill of the first gap");
  printf("  fill of unit %" PRIu64 " left at cycle %" PRIu64 ", output slowed\n", fill_unit, bench.cycle());
  bench.sink_ready = 0.01;
  DueWindow due;
  bench.run_until(
      [&] {
        due = due_after(bench, 0, second_lost + 1, abandon);
        return due.found && bench.cycle() > due.latest + 200;
      },
      400000, "the second gap's deadline");
  bench.sink_ready = 1.0;
  printf("  second gap due from cycle %" PRIu64 " to %" PRIu64 ", output restored at cycle %" PRIu64 "\n",
         due.earliest, due.latest, bench.cycle());
  bench.run_until([&] { return bench.idle_inputs(); }, 2000000, "the lines to finish");
  bench.drain(2000, 400000);

  // The drain must still be leaving after the deadline fell due
  uint64_t drained_after_due = 0;
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_MESSAGE && record.sequence() > fill_unit && record.sequence() < gap_unit &&
        record.accept_cycle > due.latest)
      ++drained_after_due;
  printf("  %" PRIu64 " drained records left after the deadline fell due\n", drained_after_due);
  if (!drained_after_due) bench.fail("the drain ended before the deadline, the case does not reach its scenario");

  check_bound(bench, gap_unit, PFH_CAUSE_ABANDON, due);
  end_checks(bench);
}

// Recovered copies of a lost packet keep ending short until the gap's abandon deadline
void test_short_fills(Bench &bench) {
  const uint32_t hold = 1000;
  const uint32_t abandon = 5000;
  if (!begin_pair(bench, "le32_pair", hold, abandon)) return;
  bench.server.settings.enabled = false;

  // Lose a packet of one message, so that a short copy never releases part of it
  unsigned lost = 40;
  while (lost + 1 < bench.case_feeds.at(0).size() &&
         view_payload(*bench.feeds[0].format, payload_of(bench, lost)).count != 1)
    ++lost;
  printf("  packet %u is lost on both lines\n", lost);

  std::map<unsigned, MacSettings> settings = line_settings(bench, 300);
  for (auto &entry : settings) entry.second.lose.insert(lost);
  uint64_t gap_unit = first_unit(bench, lost);
  std::vector<uint8_t> copy = payload_of(bench, lost);

  bench.note("sending frames");
  bench.start_lines(settings);

  // Answer every request for the gap with a copy that carries a frame error, except one that
  // would race the abandon deadline, until well past the abandon time
  const uint64_t delay = 300;
  const uint64_t margin = 250;
  size_t answered = 0;
  DueWindow due;
  bench.run_until(
      [&] {
        due = due_after(bench, 0, lost + 1, abandon);
        for (; answered < bench.log.requests.size(); ++answered) {
          const RecoveryRequest &request = bench.log.requests[answered];
          if (request.feed != 0 || request.first > gap_unit) continue;
          uint64_t arrival = bench.cycle() + delay;
          if (due.found && arrival + margin > due.earliest && arrival < due.latest + margin) {
            printf("  left the request at cycle %" PRIu64 " unanswered, its copy would race the deadline\n",
                   request.cycle);
            continue;
          }
          bench.server.queue_packet(0, copy, arrival, true);
          printf("  answered the request at cycle %" PRIu64 " with a copy that ends short\n", request.cycle);
        }
        return due.found && bench.cycle() > due.latest + 3 * abandon;
      },
      2000000, "the abandon time to pass");
  bench.run_until([&] { return bench.idle_inputs(); }, 2000000, "the lines to finish");
  bench.drain(2000, 400000);

  unsigned short_copies = 0;
  for (auto &record : bench.records)
    short_copies += record.kind() == PFH_KIND_ERROR && record.index() == PFH_CAUSE_FRAME_ERROR;
  printf("  %u copies ended short\n", short_copies);
  if (short_copies < 2) bench.fail("fewer than two copies ended short, the case does not reach its scenario");

  check_bound(bench, gap_unit, PFH_CAUSE_ABANDON, due);
  end_checks(bench);
}

// Units given back in front of a gap that was requested but not yet published under publish-through
void test_publish_give_back_front(Bench &bench) {
  const unsigned line_a = 0;
  const unsigned line_b = 1;
  const uint32_t hold = 1500;
  const uint32_t abandon = 20000;
  bench.reset();
  if (!bench.load_case("publish_give_back_front")) return;
  bench.note("configuring feed 0 under publish-through, hold " + std::to_string(hold));
  if (!bench.standard_setup(PFH_FEED_CTRL_PUBLISH, hold, abandon)) return;
  bench.server.settings.enabled = false;
  auto param = [&](const char *name) {
    auto found = bench.case_params.find(name);
    if (found == bench.case_params.end()) bench.abort_test(std::string("case parameter ") + name + " is missing");
    return strtoull(found->second.c_str(), nullptr, 0);
  };
  const uint64_t short_first = param("short_first");
  const uint64_t given_back = param("given_back");
  const uint64_t gap_first = param("gap_first");
  const uint64_t gap_end = param("gap_end");

  // Pace the lines well above line rate, so that beats follow each other unless paused
  MacSettings pacing;
  pacing.gbps = 200.0;
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());
  const auto &frames_a = bench.case_lines.at(line_a);
  const auto &frames_b = bench.case_lines.at(line_b);

  // Send the short packet on line A with its last beat held back past the gap's hold deadline.
  // Line B's packet behind the lost range is decided while the short packet is in flight.
  const uint64_t start = bench.cycle() + 16;
  const uint64_t short_start = start + 300;
  const uint64_t behind_start = start + 600;
  const size_t short_beats = (frames_a.at(1).bytes.size() + 7) / 8;
  const size_t behind_beats = (frames_b.at(0).bytes.size() + 7) / 8;
  const uint64_t due_latest = behind_start + behind_beats - 1 + kActionSlack + hold;
  const uint64_t short_last = due_latest + 800;
  const uint64_t pause = short_last - short_start - (short_beats - 1);
  bench.note("sending units " + std::to_string(short_first) + " on, the short packet's last beat " +
             std::to_string(pause) + " cycles late with a frame error");
  bench.macs[line_a]->append(frames_a.at(0).bytes, start, false);
  bench.macs[line_a]->append(frames_a.at(1).bytes, short_start, true, {{short_beats - 1, pause}});
  bench.macs[line_b]->append(frames_b.at(0).bytes, behind_start, false);
  bench.run_until([&] { return bench.cycle() > short_last + 8; }, short_last + 2000 - bench.cycle(),
                  "the short packet's last beat");

  // Check the premise at the ports
  const LineFrame *short_frame = nullptr, *behind_frame = nullptr;
  for (auto &frame : bench.log.frames) {
    if (frame.line == line_a && frame.frame_error) short_frame = &frame;
    if (frame.line == line_b) behind_frame = &frame;
  }
  if (!short_frame || !behind_frame) bench.abort_test("the short packet or the packet behind the gap was not sent");
  const uint64_t short_end = short_frame->beat_cycles.back();
  const uint64_t decided = behind_frame->beat_cycles.back();
  printf("  packet behind the gap ended at cycle %" PRIu64 ", gap due from %" PRIu64 " to %" PRIu64
         ", short packet ended at cycle %" PRIu64 "\n",
         decided, decided + hold, decided + kActionSlack + hold, short_end);
  if (short_end != short_last || decided + kActionSlack + hold + 2 * kActionSlack > short_end)
    bench.fail("the short packet did not end well after the gap's hold deadline, so the case misses its scenario");

  // Send the last packet once the given-back units are due, and let both abandon deadlines pass
  bench.macs[line_a]->append(frames_a.at(2).bytes, short_end + hold + 1000, false);
  bench.run_until([&] { return bench.cycle() > short_end + abandon + 2000; }, 2 * abandon, "the abandon deadlines");
  bench.drain(2000, 400000);

  // Check that the old gap's request left at its own hold deadline, ahead of the short end
  const RecoveryRequest *old_request = nullptr, *front_request = nullptr;
  for (auto &request : bench.log.requests) {
    if (request.feed != 0) continue;
    if (request.first == gap_first && !old_request) old_request = &request;
    if (request.first == given_back && !front_request) front_request = &request;
  }
  if (!old_request) {
    bench.fail("no request for units " + std::to_string(gap_first) + " to " + std::to_string(gap_end - 1));
  } else {
    printf("  request of the old gap left at cycle %" PRIu64 "\n", old_request->cycle);
    if (old_request->count != gap_end - gap_first)
      bench.fail("the old gap's request names " + std::to_string(old_request->count) + " units");
    if (old_request->cycle < decided + hold) bench.fail("the old gap's request left before its hold deadline");
    if (old_request->cycle >= short_end)
      bench.fail("the old gap's request waited for the short packet's end instead of leaving at its hold deadline");
  }
  if (!front_request) {
    bench.fail("no request for the given-back unit " + std::to_string(given_back));
  } else {
    printf("  request of the given-back units left at cycle %" PRIu64 "\n", front_request->cycle);
    if (front_request->count != gap_first - given_back)
      bench.fail("the given-back units' request names " + std::to_string(front_request->count) + " units");
    if (front_request->cycle < short_end + hold)
      bench.fail("the given-back units were requested before a fresh hold time");
    if (old_request && front_request < old_request)
      bench.fail("the given-back units were requested before the old gap");
  }

  // Check that the old gap's record follows the front gap's record, at the front gap's deadline
  long error_at = -1, front_at = -1, old_at = -1, behind_at = -1;
  for (size_t i = 0; i < bench.records.size(); ++i) {
    const Record &record = bench.records[i];
    if (record.feed() != 0) continue;
    bool gap = record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_HOLD_EXPIRY;
    if (record.kind() == PFH_KIND_ERROR && record.index() == PFH_CAUSE_FRAME_ERROR && error_at < 0) error_at = long(i);
    if (gap && record.sequence() == given_back && front_at < 0) front_at = long(i);
    if (gap && record.sequence() == gap_first && old_at < 0) old_at = long(i);
    if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == gap_end && behind_at < 0) behind_at = long(i);
  }
  if (error_at < 0 || front_at < 0 || old_at < 0 || behind_at < 0) {
    bench.fail("missing record: frame error " + std::to_string(error_at) + ", front gap " + std::to_string(front_at) +
               ", old gap " + std::to_string(old_at) + ", unit " + std::to_string(gap_end) + " " +
               std::to_string(behind_at));
  } else {
    const Record &front = bench.records[size_t(front_at)];
    const Record &old = bench.records[size_t(old_at)];
    printf("  front gap record at %ld valid at cycle %" PRIu64 ", old gap record at %ld valid at cycle %" PRIu64 "\n",
           front_at, front.valid_cycle, old_at, old.valid_cycle);
    if (front.field64(PFH_REC_BODY) != given_back || front.field64(PFH_REC_BODY + 8) != gap_first - given_back)
      bench.fail("the front gap record does not name the given-back units: " + front.describe());
    if (old.field64(PFH_REC_BODY) != gap_first || old.field64(PFH_REC_BODY + 8) != gap_end - gap_first)
      bench.fail("the old gap record does not name units " + std::to_string(gap_first) + " to " +
                 std::to_string(gap_end - 1) + ": " + old.describe());
    if (!(error_at < front_at && front_at < old_at && old_at < behind_at))
      bench.fail("records out of order: frame error, front gap, old gap and unit " + std::to_string(gap_end) +
                 " at " + std::to_string(error_at) + ", " + std::to_string(front_at) + ", " + std::to_string(old_at) +
                 " and " + std::to_string(behind_at));
    if (old.valid_cycle < short_end + hold)
      bench.fail("the old gap record left before the given-back units' hold deadline");
  }
  end_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_HOLD_EXPIRY && r.sequence() == given_back;
      },
      "gap record of the given-back units");
}

const std::vector<TestEntry> &timer_tests() {
  static const std::vector<TestEntry> tests = {
      {"drain_deadline", test_drain_deadline},
      {"short_fills", test_short_fills},
      {"publish_give_back_front", test_publish_give_back_front},
  };
  return tests;
}
