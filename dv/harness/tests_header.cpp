// Header order and 64-bit sequence tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "frame_parse.h"
#include "tests.h"
#include "verilated.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr unsigned kFeed = 0;
constexpr uint64_t kSession = 7;
constexpr uint64_t kQuietCycles = 300;
constexpr uint64_t kTrialLimit = 20000;
constexpr unsigned kMostPause = 20;
constexpr unsigned kMostLag = 3;

// Beat that completes the header: payload byte HDR_LEN - 1, or the last datagram byte when the payload is shorter
size_t header_beat(const std::vector<uint8_t> &bytes, uint32_t hdr_len) {
  ParsedFrame parsed = parse_frame(bytes);
  size_t used = std::min<size_t>(hdr_len, parsed.payload_length);
  return (parsed.payload_offset + used - 1) / 8;
}

// Let a designer see the records behind a failing checker with +assertions_off. The list never uses it.
void assertion_switch(Bench &bench) {
  if (!*bench.context->commandArgsPlusMatch("assertions_off")) return;
  bench.context->assertOn(false);
  bench.fail("checker assertions are off for this run");
}

// Load bin64 microcode, set the 20-byte header and enable feed 0 with FIRST_SEEN under the stall policy
bool pause_setup(Bench &bench, const std::string &case_name) {
  bench.reset();
  if (!bench.load_case(case_name)) return false;
  bench.note("configuring feed 0: HDR_LEN 20, per-message numbering, stall policy, FIRST_SEEN set");
  MicroProgram program;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/bin64.uc", program, error)) {
    bench.fail(error);
    return false;
  }
  assertion_switch(bench);
  bool good = bench.load_microcode(kFeed, program);
  good &= bench.configure_feed(kFeed, hdr20_format(), PFH_FEED_CTRL_FIRST_SEEN, 0, 4250, 42500);
  good &= bench.program_match(bench.case_match);
  good &= bench.enable_feed(kFeed, true);
  bench.server.settings.enabled = false;

  // Pace well above line rate, so that every beat follows the one before unless a pause is asked for
  MacSettings pacing;
  pacing.gbps = 200.0;
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());
  return good;
}

// Find a frame that a trial sent, searching the log from the trial's start
const LineFrame *sent_frame(Bench &bench, size_t from, unsigned line, const std::vector<uint8_t> &bytes) {
  for (size_t i = from; i < bench.log.frames.size(); ++i)
    if (bench.log.frames[i].line == line && bench.log.frames[i].bytes == bytes) return &bench.log.frames[i];
  return nullptr;
}

// What a trial must show: the one record of its unit, with the winning copy's source and ingress time
struct Winner {
  std::string trial;
  uint64_t unit = 0;
  unsigned source = 0;
  uint64_t time = 0;
};

void check_winners(Bench &bench, const std::vector<Winner> &winners) {
  std::map<uint64_t, std::vector<const Record *>> by_unit;
  for (auto &record : bench.records)
    if (record.feed() == kFeed && record.kind() == PFH_KIND_MESSAGE) by_unit[record.sequence()].push_back(&record);
  unsigned wrong = 0;
  for (auto &winner : winners) {
    auto &found = by_unit[winner.unit];
    std::string problem;
    if (found.size() != 1) {
      problem = std::to_string(found.size()) + " records of unit " + std::to_string(winner.unit);
    } else if (found[0]->source() != winner.source || found[0]->time() != winner.time || found[0]->flags() != 0) {
      char text[160];
      snprintf(text, sizeof text, "unit %" PRIu64 " from source %u time 0x%" PRIx64 " flags 0x%x, expected source %u "
               "time 0x%" PRIx64 " flags 0", winner.unit, found[0]->source(), found[0]->time(), found[0]->flags(),
               winner.source, winner.time);
      problem = text;
    }
    if (problem.empty()) continue;

    // Print every wrong trial, since a designer needs the whole pattern
    ++wrong;
    printf("  wrong: %s: %s\n", winner.trial.c_str(), problem.c_str());
  }
  printf("  %zu trials, %u decided out of header order or lost\n", winners.size(), wrong);
  if (wrong)
    bench.fail(std::to_string(wrong) + " of " + std::to_string(winners.size()) + " trials out of header order");
}

// Send two line copies, the leading one pausing right after its header beat, and report the premise
struct PairTrial {
  unsigned lead = 0;
  unsigned pause = 0;
  unsigned lag = 0;
};

bool send_pair(Bench &bench, const PairTrial &trial, const std::vector<uint8_t> &lead_bytes,
               const std::vector<uint8_t> &other_bytes, Winner &winner) {
  unsigned other = 1 - trial.lead;
  uint32_t hdr_len = hdr20_format().hdr_len;
  size_t lead_beat = header_beat(lead_bytes, hdr_len);
  size_t other_beat = header_beat(other_bytes, hdr_len);
  uint64_t start = bench.cycle() + 16;
  uint64_t lead_header = start + lead_beat;
  size_t from = bench.log.frames.size();
  bench.macs[trial.lead]->append(lead_bytes, start, false, {{lead_beat + 1, trial.pause}});
  bench.macs[other]->append(other_bytes, lead_header + trial.lag - other_beat, false);
  if (!bench.drain(kQuietCycles, kTrialLimit)) return false;

  // Check the premise at the ports
  const LineFrame *lead_frame = sent_frame(bench, from, trial.lead, lead_bytes);
  const LineFrame *other_frame = sent_frame(bench, from, other, other_bytes);
  if (!lead_frame || !other_frame) {
    bench.fail(winner.trial + ": a copy was not sent");
    return false;
  }
  uint64_t header = lead_frame->beat_cycles.at(lead_beat);
  bool reached = lead_frame->beat_cycles.at(lead_beat + 1) == header + trial.pause + 1 &&
                 other_frame->beat_cycles.at(other_beat) == header + trial.lag;
  if (!reached) {
    bench.fail(winner.trial + ": the copies missed their header cycles");
    return false;
  }

  printf("  %s: headers at cycles %" PRIu64 " and %" PRIu64 ", line %u resumes at %" PRIu64 "\n", winner.trial.c_str(),
         header, header + trial.lag, trial.lead, header + trial.pause + 1);

  // Take the earlier header, and the lower line when both complete in one cycle
  bool lead_wins = trial.lag > 0 || trial.lead < other;
  winner.source = lead_wins ? trial.lead : other;
  winner.time = lead_wins ? lead_frame->tod : other_frame->tod;
  return true;
}

// Frames of the case's line 0 pcap carry a tag and IPv4 options, those of line 1 neither
const char *shape_name(unsigned shape) { return shape == 0 ? "tagged" : "plain"; }

std::string trial_name(const char *kind, unsigned lead, unsigned shape, unsigned pause, unsigned lag) {
  return std::string(kind) + " line " + std::to_string(lead) + " " + shape_name(shape) + " pause " +
         std::to_string(pause) + " lag " + std::to_string(lag);
}

}  // namespace

// Two copies race for header order while the leading line pauses after its header beat, as the first
// packets after an enable
void test_pause_first(Bench &bench) {
  if (!pause_setup(bench, "pause_order")) return;
  const auto &line0 = bench.case_lines.at(0);
  const auto &line1 = bench.case_lines.at(1);
  uint64_t first = case_param(bench, "first_unit");
  std::vector<Winner> winners;

  // Send 7000 on line 0 with tvalid low for three cycles after beat 11, and 7001 on line 1 from four cycles later
  bench.note("sending units " + std::to_string(first) + " and " + std::to_string(first + 1) +
             " as the first packets, then each on the other line");
  uint64_t start = bench.cycle() + 16;
  size_t from = bench.log.frames.size();
  bench.macs[0]->append(line0[0].bytes, start, false, {{12, 3}});
  bench.macs[1]->append(line1[1].bytes, start + 4, false);
  bench.macs[0]->append(line0[1].bytes, start + 60, false);
  bench.macs[1]->append(line1[0].bytes, start + 60, false);
  if (!bench.drain(kQuietCycles, kTrialLimit)) return;
  const LineFrame *lead = sent_frame(bench, from, 0, line0[0].bytes);
  const LineFrame *other = sent_frame(bench, from, 1, line1[1].bytes);
  if (!lead || !other || lead->beat_cycles.at(11) != start + 11 || lead->beat_cycles.at(12) != start + 15 ||
      other->beat_cycles.at(8) != start + 12) {
    bench.fail("the first packets missed their header cycles");
    return;
  }
  printf("  line 0 header beat at cycle %" PRIu64 ", line 1 header beat at %" PRIu64 "\n", lead->beat_cycles.at(11),
         other->beat_cycles.at(8));
  winners.push_back({"first packets", first, 0, lead->tod});
  winners.push_back({"first packets", first + 1, 1, other->tod});

  // Both lines carry the next unit in the same timing, after the feed is enabled again
  bench.note("disabling and enabling feed 0, then sending unit " + std::to_string(first + 2) + " on both lines");
  if (!bench.enable_feed(kFeed, false) || !bench.enable_feed(kFeed, true)) return;
  Winner same{"one unit after the enable", first + 2};
  if (!send_pair(bench, {0, 3, 1}, line0[2].bytes, line1[2].bytes, same)) return;
  winners.push_back(same);

  // Repeat the one-unit case with the feed already running
  bench.note("sending unit " + std::to_string(first + 3) + " on both lines in the same timing");
  Winner steady{"one unit while running", first + 3};
  if (!send_pair(bench, {0, 3, 1}, line0[3].bytes, line1[3].bytes, steady)) return;
  winners.push_back(steady);

  check_winners(bench, winners);
  final_checks(bench);
}

// The leading line pauses 1 to 20 cycles after its header beat, and the other copy's header follows 0 to 3
// cycles later. Each line leads with both frame shapes, so the header byte lands at both offsets in its beat.
void test_pause_sweep(Bench &bench) {
  if (!pause_setup(bench, "pause_order")) return;
  uint64_t first = case_param(bench, "first_unit");
  std::vector<Winner> winners;
  size_t index = 0;
  for (unsigned swapped = 0; swapped < 2; ++swapped)
    for (unsigned lead = 0; lead < 2; ++lead) {
      unsigned shape = lead ^ swapped;
      bench.note("line " + std::to_string(lead) + " leading with " + shape_name(shape) + " frames");
      for (unsigned pause = 1; pause <= kMostPause; ++pause)
        for (unsigned lag = 0; lag <= kMostLag; ++lag, ++index) {
          Winner winner{trial_name("pair", lead, shape, pause, lag), first + index};
          const std::vector<uint8_t> &lead_bytes = bench.case_lines.at(shape).at(index).bytes;
          const std::vector<uint8_t> &other_bytes = bench.case_lines.at(1 - shape).at(index).bytes;
          if (!send_pair(bench, {lead, pause, lag}, lead_bytes, other_bytes, winner)) return;
          winners.push_back(winner);
        }
    }
  check_winners(bench, winners);
  final_checks(bench);
}

// A recovered copy of the unit ends one cycle or a few after the leading line's header beat, and the line
// pauses 1 to 20 cycles after that beat
void test_pause_recovered(Bench &bench) {
  if (!pause_setup(bench, "pause_order")) return;
  const auto &copies = bench.case_feeds.at(kFeed);
  uint64_t first = case_param(bench, "first_unit");
  uint32_t hdr_len = hdr20_format().hdr_len;
  std::vector<Winner> winners;
  size_t index = 0;
  for (unsigned swapped = 0; swapped < 2; ++swapped)
    for (unsigned lead = 0; lead < 2; ++lead) {
      unsigned shape = lead ^ swapped;
      bench.note("line " + std::to_string(lead) + " with " + shape_name(shape) + " frames against the recovery input");
      for (unsigned pause = 1; pause <= kMostPause; ++pause)
        for (unsigned lag = 0; lag <= kMostLag; ++lag, ++index) {
          Winner winner{trial_name("recovered", lead, shape, pause, lag), first + index};
          const std::vector<uint8_t> &bytes = bench.case_lines.at(shape).at(index).bytes;
          std::vector<uint8_t> payload = payload_of(copies.at(index).bytes);
          size_t beat = header_beat(bytes, hdr_len);
          uint64_t start = bench.cycle() + 16;
          uint64_t recovered_last = start + beat + lag;
          size_t frames_from = bench.log.frames.size();
          size_t recovered_from = bench.log.recovered.size();
          bench.macs[lead]->append(bytes, start, false, {{beat + 1, pause}});
          bench.server.queue_packet(kFeed, payload, recovered_last - (payload.size() + 7) / 8, false);
          if (!bench.drain(kQuietCycles, kTrialLimit)) return;

          // Check the premise, then expect the line copy, whose header completed first
          const LineFrame *line = sent_frame(bench, frames_from, lead, bytes);
          if (!line || bench.log.recovered.size() != recovered_from + 1) {
            bench.fail(winner.trial + ": a copy was not sent");
            return;
          }
          uint64_t header = line->beat_cycles.at(beat);
          if (line->beat_cycles.at(beat + 1) != header + pause + 1 ||
              bench.log.recovered.back().beat_cycles.back() != header + lag) {
            bench.fail(winner.trial + ": the copies missed their header cycles");
            return;
          }
          printf("  %s: line header at cycle %" PRIu64 ", recovered last beat at %" PRIu64 "\n", winner.trial.c_str(),
                 header, header + lag);
          winner.source = lead;
          winner.time = line->tod;
          winners.push_back(winner);
        }
    }
  check_winners(bench, winners);
  final_checks(bench);
}

// A kept frame whose UDP datagram ends before its IPv4 payload, in the beat that completes the header, races
// a copy of the next unit on the other line
void test_pause_trailer(Bench &bench) {
  if (!pause_setup(bench, "pause_trailer")) return;
  uint64_t first = case_param(bench, "first_unit");
  size_t kept = size_t(case_param(bench, "kept"));
  uint32_t hdr_len = hdr20_format().hdr_len;
  std::vector<Winner> winners;
  size_t index = 0;
  for (unsigned lead = 0; lead < 2; ++lead) {
    unsigned other = 1 - lead;
    const auto &lead_line = bench.case_lines.at(lead);
    const auto &other_line = bench.case_lines.at(other);
    for (size_t head = 0; head < kept; ++head) {
      ParsedFrame parsed = parse_frame(lead_line.at(head).bytes);
      printf("  line %u: datagram with %u payload bytes and %zu bytes after it\n", lead, parsed.payload_length,
             lead_line.at(head).bytes.size() - parsed.payload_offset - parsed.payload_length);
      for (unsigned lag = 0; lag <= kMostLag; ++lag, ++index) {
        Winner winner{"trailer line " + std::to_string(lead) + " frame " + std::to_string(head) + " lag " +
                          std::to_string(lag),
                      first + index};
        const std::vector<uint8_t> &head_bytes = lead_line.at(head).bytes;
        const std::vector<uint8_t> &copy_bytes = lead_line.at(kept + index).bytes;
        const std::vector<uint8_t> &other_bytes = other_line.at(kept + index).bytes;
        size_t head_beat = header_beat(head_bytes, hdr_len);
        size_t other_beat = header_beat(other_bytes, hdr_len);
        uint64_t start = bench.cycle() + 16;
        size_t from = bench.log.frames.size();

        // Follow the kept frame with the leading line's own copy of the unit
        bench.macs[lead]->append(head_bytes, start, false);
        bench.macs[lead]->append(copy_bytes, start, false);
        bench.macs[other]->append(other_bytes, start + head_beat + lag - other_beat, false);
        if (!bench.drain(kQuietCycles, kTrialLimit)) return;
        const LineFrame *head_frame = sent_frame(bench, from, lead, head_bytes);
        const LineFrame *other_frame = sent_frame(bench, from, other, other_bytes);
        if (!head_frame || !other_frame || !sent_frame(bench, from, lead, copy_bytes)) {
          bench.fail(winner.trial + ": a frame was not sent");
          return;
        }
        if (other_frame->beat_cycles.at(other_beat) != head_frame->beat_cycles.at(head_beat) + lag) {
          bench.fail(winner.trial + ": the frames missed their header cycles");
          return;
        }
        printf("  %s: kept frame header at cycle %" PRIu64 ", other header at %" PRIu64 ", kept frame ends at %" PRIu64
               "\n", winner.trial.c_str(), head_frame->beat_cycles.at(head_beat),
               other_frame->beat_cycles.at(other_beat), head_frame->beat_cycles.back());
        winner.source = other;
        winner.time = other_frame->tod;
        winners.push_back(winner);
      }
    }
  }
  check_winners(bench, winners);
  final_checks(bench);
}

namespace {

struct ExpectedRecord {
  unsigned kind = PFH_KIND_MESSAGE;
  uint64_t sequence = 0;
  unsigned source = 0;
  uint64_t time = 0;
  uint64_t count = 0;  // gap records only
  unsigned flags = 0;
  unsigned cause = PFH_CAUSE_ABANDON;
  uint64_t old_session = 0;  // session records only
  uint64_t new_session = 0;
};

// Compare one reset epoch's records of the feed with a list worked from the specification
void expect_epoch_records(Bench &bench, unsigned epoch, const std::vector<ExpectedRecord> &expected,
                          const std::string &what) {
  std::vector<const Record *> got;
  for (auto &record : bench.records)
    if (record.epoch == epoch && record.feed() == kFeed) got.push_back(&record);
  size_t mismatches = 0;
  for (size_t i = 0; i < std::max(got.size(), expected.size()); ++i) {
    std::string problem;
    if (i >= got.size()) {
      problem = "missing";
    } else if (i >= expected.size()) {
      problem = "unexpected " + got[i]->describe();
    } else {
      const Record &record = *got[i];
      const ExpectedRecord &want = expected[i];
      bool same = record.kind() == want.kind && record.sequence() == want.sequence;
      if (want.kind == PFH_KIND_MESSAGE)
        same = same && record.source() == want.source && record.time() == want.time && record.flags() == want.flags;
      else if (want.kind == PFH_KIND_SESSION)
        same = same && record.index() == PFH_CAUSE_SESSION && record.source() == PFH_SOURCE_NONE &&
               record.field64(24) == want.old_session && record.field64(32) == want.new_session;
      else
        same = same && record.index() == want.cause && record.source() == PFH_SOURCE_NONE &&
               record.field64(24) == want.sequence && record.field64(32) == want.count;
      if (!same) problem = "got " + record.describe();
    }
    if (problem.empty()) continue;
    if (++mismatches <= 8) {
      char text[96];
      if (i < expected.size())
        snprintf(text, sizeof text, "kind %u unit %" PRIu64 ": ", expected[i].kind, expected[i].sequence);
      else
        snprintf(text, sizeof text, "beyond the %zu expected: ", expected.size());
      bench.fail(what + ", record " + std::to_string(i) + ", expected " + text + problem);
    }
  }
  printf("  %s: %zu records, %zu expected, %zu differ\n", what.c_str(), got.size(), expected.size(), mismatches);
}

void add_messages(std::vector<ExpectedRecord> &list, uint64_t first, uint64_t count, const LineFrame &frame) {
  for (uint64_t unit = first; unit < first + count; ++unit)
    list.push_back({PFH_KIND_MESSAGE, unit, frame.line, frame.tod});
}

// Configure the loaded case's feed under the stall policy, or another given in FEED_CTRL bits, with no recovery
// answers and the lines at line rate
bool stall_setup(Bench &bench, uint32_t hold, uint32_t abandon, uint32_t policy = 0) {
  if (!bench.standard_setup(policy, hold, abandon)) return false;
  bench.server.settings.enabled = false;
  MacSettings pacing;
  pacing.gbps = line_gbps(bench);
  for (auto &mac : bench.macs) mac->load({}, pacing, bench.cycle());
  return true;
}

// First missing unit and number of units of one recovery request
struct ExpectedRequest {
  uint64_t first = 0;
  uint64_t count = 0;
};

// Compare one reset epoch's requests of the feed with a list worked from the specification. Unordered
// lists are compared sorted, for requests whose order the specification leaves free.
void expect_requests(Bench &bench, unsigned epoch, std::vector<ExpectedRequest> expected, const std::string &what,
                     bool ordered = true, uint64_t session = kSession) {
  std::vector<ExpectedRequest> got;
  unsigned wrong = 0;
  for (auto &request : bench.log.requests) {
    if (request.epoch != epoch) continue;
    got.push_back({request.first, request.count});
    wrong += request.feed != kFeed || request.session != session;
  }
  auto by_first = [](const ExpectedRequest &a, const ExpectedRequest &b) { return a.first < b.first; };
  if (!ordered) {
    std::sort(got.begin(), got.end(), by_first);
    std::sort(expected.begin(), expected.end(), by_first);
  }
  bool same = got.size() == expected.size() && !wrong;
  for (size_t i = 0; same && i < got.size(); ++i)
    same = got[i].first == expected[i].first && got[i].count == expected[i].count;
  if (same) return;
  std::string text = what + ": " + std::to_string(got.size()) + " recovery requests, expected";
  if (expected.empty()) text += " none";
  for (auto &request : expected) {
    char item[64];
    snprintf(item, sizeof item, " 0x%" PRIx64 "+%" PRIu64, request.first, request.count);
    text += item;
  }
  if (wrong) text += ", " + std::to_string(wrong) + " of another feed or session";
  bench.fail(text);
}

// Counter read and the value the specification gives it
struct ExpectedCounter {
  std::string name;
  uint32_t address = 0;
  uint64_t value = 0;
};

void expect_counters(Bench &bench, const std::string &what, const std::vector<ExpectedCounter> &counters) {
  for (auto &counter : counters) {
    uint64_t value = bench.read64(counter.address);
    printf("  %s %" PRIu64 "\n", counter.name.c_str(), value);
    if (value != counter.value)
      bench.fail(what + ": " + counter.name + " counted " + std::to_string(value) + ", expected " +
                 std::to_string(counter.value));
  }
}

// Duplicates of both lines and of the feed, late copies and gap records, where only gap records are counted
std::vector<ExpectedCounter> copy_counters(uint64_t gaps) {
  return {{"line 0 duplicates", PFH_REG_SRC_CNT_LO(0, PFH_CNT_DUPLICATES), 0},
          {"line 1 duplicates", PFH_REG_SRC_CNT_LO(1, PFH_CNT_DUPLICATES), 0},
          {"feed duplicates", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DUPLICATES), 0},
          {"feed late", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_LATE), 0},
          {"feed gaps", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_GAPS), gaps}};
}

// Run one gap case: a run, a lost run, the run behind it, a far packet, then the other line's fill
void run_far_case(Bench &bench, const std::string &name, bool first_case) {
  if (first_case) {
    bench.reset();
    if (!bench.load_case("seq64")) return;
  } else {
    bench.reset();
  }
  unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  bench.note(name + ": configuring feed 0 with 64-bit sequences, HOLD 3,000, ABANDON 6,000, stall policy");
  if (first_case) assertion_switch(bench);
  if (!stall_setup(bench, 3000, 6000)) return;

  // Find the far packet of this case
  std::string value = bench.case_params.count(name) ? bench.case_params[name] : "";
  size_t colon = value.find(':');
  if (colon == std::string::npos) bench.abort_test("case parameter " + name + " is missing");
  unsigned far_index = unsigned(strtoul(value.c_str(), nullptr, 0));
  uint64_t far_unit = strtoull(value.c_str() + colon + 1, nullptr, 0);
  uint64_t p0 = case_param(bench, "first_seq");
  const auto &line_a = bench.case_lines.at(0);
  const auto &line_b = bench.case_lines.at(1);
  bool beyond = int64_t(far_unit - p0) > 0;
  printf("  P0 0x%" PRIx64 ", far packet at 0x%" PRIx64 " (P0 %s 0x%" PRIx64 ")\n", p0, far_unit, beyond ? "+" : "-",
         beyond ? far_unit - p0 : p0 - far_unit);

  // Lose P0+10 to P0+19 on line 0, and let line 1 fill them after the far packet
  uint64_t start = bench.cycle() + 20;
  size_t from = bench.log.frames.size();
  bench.macs[0]->append(line_a.at(0).bytes, start, false);
  bench.macs[0]->append(line_a.at(1).bytes, start + 300, false);
  bench.macs[0]->append(line_a.at(far_index).bytes, start + 700, false);
  bench.macs[1]->append(line_b.at(0).bytes, start + 1100, false);
  bench.run_until([&] { return bench.idle_inputs(); }, 10000, "the lines to finish");
  bench.run(6000 + 2000);
  bench.drain(2000, 100000);
  std::vector<const LineFrame *> sent;
  for (auto *bytes : {&line_a.at(0).bytes, &line_a.at(1).bytes, &line_a.at(far_index).bytes})
    sent.push_back(sent_frame(bench, from, 0, *bytes));
  sent.push_back(sent_frame(bench, from, 1, line_b.at(0).bytes));
  for (auto *frame : sent)
    if (!frame) {
      bench.fail(name + ": a frame was not sent");
      return;
    }

  // Work out the records from the specification: the fill, the held run, and for a far packet ahead its gap
  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, *sent[0]);
  add_messages(expected, p0 + 10, 10, *sent[3]);
  add_messages(expected, p0 + 20, 10, *sent[1]);
  if (beyond) {
    expected.push_back({PFH_KIND_GAP, p0 + 30, PFH_SOURCE_NONE, 0, far_unit - (p0 + 30)});
    add_messages(expected, far_unit, 5, *sent[2]);
  }
  expect_epoch_records(bench, epoch, expected, name);

  // Expect one request for the second gap when the far packet lies ahead, and none behind
  std::vector<ExpectedRequest> requests;
  if (beyond) requests.push_back({p0 + 30, far_unit - (p0 + 30)});
  expect_requests(bench, epoch, requests, name);

  // A far packet behind P holds no useful unit, so it is a duplicate of line 0
  expect_counters(bench, name,
                  {{"line 0 duplicates", PFH_REG_SRC_CNT_LO(0, PFH_CNT_DUPLICATES), beyond ? 0u : 1u},
                   {"feed gap records", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_GAPS), beyond ? 1u : 0u}});
}

constexpr uint32_t kBoundaryHold = 10000;
constexpr uint32_t kBoundaryAbandon = 20000;
constexpr uint64_t kBoundaryUnits = 50;

// Which copy delivered a unit
struct Delivery {
  unsigned line = 0;
  uint64_t time = 0;
};

// Check that a frame carries the given units, its header holding the low word only in a 32-bit format
bool carries_units(const FeedFormat &format, const PcapFrame &frame, uint64_t unit, uint64_t units) {
  uint64_t mask = format.sequence.wide ? ~0ull : 0xFFFFFFFFull;
  std::vector<uint64_t> found = frame_units(format, frame);
  return found.size() == units && found[0] == (unit & mask);
}

// Send one frame and wait until the block is quiet, so that its packet is decided before the next arrives
bool send_alone(Bench &bench, unsigned line, const std::vector<uint8_t> &bytes, LineFrame &sent) {
  size_t from = bench.log.frames.size();
  bench.macs[line]->append(bytes, bench.cycle() + 16, false);
  if (!bench.drain(kQuietCycles, kTrialLimit)) return false;
  const LineFrame *frame = sent_frame(bench, from, line, bytes);
  if (!frame) return false;
  sent = *frame;
  return true;
}

// Compare open gaps, NEXT_SEQ and direct mode with the values worked out for a step
void expect_state(Bench &bench, const std::string &step, unsigned gaps, uint64_t next, bool direct) {
  uint32_t state = bench.read(PFH_REG_STATE(kFeed));
  uint64_t seen_next = bench.read64(PFH_REG_NEXT_SEQ_LO(kFeed));
  bool seen_direct = state & PFH_STATE_DIRECT;
  printf("  %s: open gaps %u, NEXT_SEQ 0x%" PRIx64 ", %s mode\n", step.c_str(), PFH_STATE_OPEN_GAPS(state),
         seen_next, seen_direct ? "direct" : "held");
  if (PFH_STATE_OPEN_GAPS(state) != gaps || seen_next != next || seen_direct != direct) {
    char text[160];
    snprintf(text, sizeof text, "expected %u open gaps, NEXT_SEQ 0x%" PRIx64 " and %s mode", gaps, next,
             direct ? "direct" : "held");
    bench.fail(step + ": " + text);
  }
}

// Compare the tracker with the runs of missing units below the highest unit seen
void expect_tracker(Bench &bench, const std::string &step, uint64_t p0, const std::set<uint64_t> &missing,
                    uint64_t end) {
  unsigned gaps = 0;
  for (uint64_t offset : missing) gaps += !missing.count(offset - 1);
  uint64_t next = p0 + (missing.empty() ? end : *missing.begin());
  expect_state(bench, step, gaps, next, missing.empty());
}

std::string unit_text(uint64_t offset) {
  if (offset < (1u << 20)) return offset ? "P0+" + std::to_string(offset) : "P0";
  char text[32];
  snprintf(text, sizeof text, "P0+0x%" PRIx64, offset);
  return text;
}

// Cycle of the beat that completes a sent frame's header
uint64_t header_cycle(const LineFrame &sent, const FeedFormat &format) {
  return sent.beat_cycles.at(header_beat(sent.bytes, format.hdr_len));
}

// Check that the last packet was decided 128 cycles ahead of the earliest hold deadline, which follows the
// header of the packet that opened the first gap by HOLD, then run past every abandon deadline
void run_past_deadlines(Bench &bench, const std::string &what, uint64_t opened, const LineFrame &last) {
  int64_t margin = int64_t(opened + kBoundaryHold) - int64_t(last.beat_cycles.back());
  printf("  %s: the last packet ended %" PRId64 " cycles before the earliest hold deadline\n", what.c_str(), margin);
  if (margin < 128) bench.fail(what + ": the last packet came too close to the hold deadline for the case to hold");
  uint64_t past = opened + kBoundaryAbandon + 2000;
  if (bench.cycle() < past) bench.run(past - bench.cycle());
  bench.drain(2000, 100000);
}

// Line A loses P0+10 to P0+39 across a 2^32 boundary, and line B fills the gap in pieces, one at a time
void run_boundary_case(Bench &bench, const std::string &case_name) {
  bench.reset();
  if (!bench.load_case(case_name)) return;
  unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  assertion_switch(bench);
  bench.note("configuring feed 0 with HOLD 10,000, ABANDON 20,000, the stall policy and FIRST_SEEN clear");
  if (!stall_setup(bench, kBoundaryHold, kBoundaryAbandon)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = case_param(bench, "first_seq");
  std::vector<uint64_t> piece_first = case_list(bench, "piece_first");
  std::vector<uint64_t> piece_units = case_list(bench, "piece_units");
  const auto &line_a = bench.case_lines.at(0);
  const auto &line_b = bench.case_lines.at(1);

  // Check that the gap straddles a boundary and that every frame carries the units the test expects
  uint64_t boundary = (p0 | 0xFFFFFFFFull) + 1;
  if (boundary <= p0 + 10 || boundary >= p0 + 40) bench.abort_test("the case's gap does not straddle a 2^32 boundary");
  const std::vector<std::pair<uint64_t, uint64_t>> a_runs = {{0, 10}, {40, 10}};
  if (line_a.size() != a_runs.size() || line_b.size() != piece_first.size() || piece_units.size() != piece_first.size())
    bench.abort_test("the case does not hold the expected frames");
  bool frames_right = true;
  for (size_t k = 0; k < line_a.size(); ++k)
    frames_right &= carries_units(format, line_a[k], p0 + a_runs[k].first, a_runs[k].second);
  for (size_t k = 0; k < line_b.size(); ++k)
    frames_right &= carries_units(format, line_b[k], p0 + piece_first[k], piece_units[k]);
  if (!frames_right) bench.abort_test("a frame of the case does not carry the units of its step");
  printf("  %s sequences, P0 0x%" PRIx64 ", boundary 0x%" PRIx64 " at P0+%" PRIu64 "\n",
         format.sequence.wide ? "64-bit" : "32-bit", p0, boundary, boundary - p0);

  // Follow the units from the specification: which copy delivered each, and which are missing
  std::map<uint64_t, Delivery> delivered;
  std::set<uint64_t> missing;
  uint64_t end = 0;
  LineFrame sent;
  auto deliver = [&](unsigned line, const PcapFrame &frame, uint64_t first, uint64_t units, const std::string &step) {
    if (!send_alone(bench, line, frame.bytes, sent)) {
      bench.fail(step + ": the frame was not sent or the block did not go quiet");
      return false;
    }
    for (uint64_t offset = end; offset < first; ++offset) missing.insert(offset);
    for (uint64_t offset = first; offset < first + units; ++offset) {
      delivered[offset] = {line, sent.tod};
      missing.erase(offset);
    }
    end = std::max(end, first + units);
    expect_tracker(bench, step, p0, missing, end);
    return true;
  };

  // Send line A's two runs, opening the gap
  for (size_t k = 0; k < line_a.size(); ++k) {
    uint64_t first = a_runs[k].first;
    std::string step = "line A sends " + unit_text(first) + " to " + unit_text(first + a_runs[k].second - 1);
    if (!deliver(0, line_a[k], first, a_runs[k].second, step)) return;
  }
  uint64_t opened = header_cycle(sent, format);

  // Fill the gap from line B, piece by piece
  for (size_t k = 0; k < line_b.size(); ++k) {
    uint64_t first = piece_first[k];
    uint64_t last = first + piece_units[k] - 1;
    const char *side = p0 + last < boundary ? "before" : p0 + first >= boundary ? "after" : "across";
    if (!deliver(1, line_b[k], first, piece_units[k],
                 "line B sends " + unit_text(first) + " to " + unit_text(last) + " (" + side + " the boundary)"))
      return;
  }

  // Keep every piece ahead of the hold deadline of the gap that P0+40 opened, and run past its abandon deadline
  run_past_deadlines(bench, case_name, opened, sent);

  // Expect P0 to P0+49 once each, in order, from the copy that delivered them
  std::vector<ExpectedRecord> expected;
  for (uint64_t offset = 0; offset < kBoundaryUnits; ++offset) {
    auto found = delivered.find(offset);
    if (found == delivered.end()) bench.abort_test("no step delivered " + unit_text(offset));
    expected.push_back({PFH_KIND_MESSAGE, p0 + offset, found->second.line, found->second.time});
  }
  expect_epoch_records(bench, epoch, expected, case_name);

  // Expect no request, and no duplicate, late copy or gap record counted
  expect_requests(bench, epoch, {}, case_name);
  expect_counters(bench, case_name, copy_counters(0));
}

// Tracker registers after a step
struct TrackerState {
  unsigned gaps = 0;
  uint64_t next = 0;
  bool direct = true;
};

// One part of seq64_span, run after its own reset
struct SpanPart {
  std::string name;
  unsigned epoch = 0;
  uint64_t p0 = 0;
  size_t next_frame[2] = {0, 0};
  uint64_t opened = 0;
};

// Reset, set FIRST_SEQ to the part's P0 and configure feed 0 under the stall policy
bool start_span_part(Bench &bench, SpanPart &part, bool first_part, uint32_t policy = 0) {
  bench.reset();
  if (first_part && !bench.load_case("seq64_span")) return false;
  part.epoch = unsigned(bench.log.reset_low_cycles.size());
  if (first_part) assertion_switch(bench);

  // Read P0 and the part's first frame on each line
  auto found = bench.case_params.find(part.name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + part.name + " is missing");
  unsigned long long first = 0, line_a = 0, line_b = 0;
  if (sscanf(found->second.c_str(), "%llu:%llu:%llu", &first, &line_a, &line_b) != 3)
    bench.abort_test("cannot parse case parameter " + part.name);
  part.p0 = first;
  part.next_frame[0] = line_a;
  part.next_frame[1] = line_b;

  char text[160];
  snprintf(text, sizeof text, "%s: configuring feed 0 with FIRST_SEQ 0x%" PRIx64 ", HOLD 10,000, ABANDON 20,000 and "
           "the %s policy", part.name.c_str(), part.p0, policy & PFH_FEED_CTRL_PUBLISH ? "publish-through" : "stall");
  bench.note(text);
  bench.case_params["first_seq"] = std::to_string(part.p0);
  return stall_setup(bench, kBoundaryHold, kBoundaryAbandon, policy);
}

// Send the part's next frame of a line alone, once it is checked to carry the step's units, and compare the
// tracker registers afterwards
bool send_span(Bench &bench, SpanPart &part, unsigned line, uint64_t offset, uint64_t units, LineFrame &sent,
               const TrackerState &after) {
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  const auto &frames = bench.case_lines.at(line);
  std::string step = part.name + ": line " + (line ? "B" : "A") + " sends " + unit_text(offset) + " to " +
                     unit_text(offset + units - 1);
  size_t index = part.next_frame[line]++;
  if (index >= frames.size()) bench.abort_test(step + ": the case has no frame for the step");
  if (!carries_units(format, frames[index], part.p0 + offset, units))
    bench.abort_test(step + ": frame " + std::to_string(index) + " does not carry the units of the step");
  if (!send_alone(bench, line, frames[index].bytes, sent)) {
    bench.fail(step + ": the frame was not sent or the block did not go quiet");
    return false;
  }
  expect_state(bench, step, after.gaps, after.next, after.direct);
  return true;
}

// Line A's second packet ends one unit past a 2^32 boundary, and line B's packet from below the boundary
// holds the gap above it
void run_trimmed_start(Bench &bench, bool first_part) {
  SpanPart part{"trimmed_start"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  if ((p0 | 0xFFFFFFFFull) + 1 != p0 + 16) bench.abort_test("trimmed_start: P0+16 is not on a 2^32 boundary");
  printf("  P0 0x%" PRIx64 ", boundary 0x%" PRIx64 " at P0+16\n", p0, p0 + 16);

  // Send P0 to P0+16 in two packets, lose P0+17 to P0+19 and send P0+20 to P0+29
  LineFrame first, across, behind, fill;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, 10, 7, across, {0, p0 + 17, true})) return;
  if (!send_span(bench, part, 0, 20, 10, behind, {1, p0 + 17, false})) return;
  part.opened = header_cycle(behind, format);

  // Emit P0+17 to P0+19 of line B's packet, the lowest useful run, which fills the whole gap
  if (!send_span(bench, part, 1, 14, 6, fill, {0, p0 + 30, true})) return;
  run_past_deadlines(bench, part.name, part.opened, fill);

  // Expect P0 to P0+29 once each and in order
  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  add_messages(expected, p0 + 10, 7, across);
  add_messages(expected, p0 + 17, 3, fill);
  add_messages(expected, p0 + 20, 10, behind);
  expect_epoch_records(bench, part.epoch, expected, part.name);

  // Line B's packet holds useful units, so it is not a duplicate although half of it was emitted already
  expect_requests(bench, part.epoch, {}, part.name);
  expect_counters(bench, part.name, copy_counters(0));
}

// A gap of more than 2^32 units ends two high words above a packet that fills its middle across a boundary
void run_long_gap(Bench &bench, bool first_part) {
  SpanPart part{"long_gap"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t high = p0 >> 32;
  uint64_t far = ((high + 2) << 32) + 2;
  uint64_t piece = ((high + 1) << 32) - 4;
  uint64_t piece_end = piece + 8;
  if (far - (p0 + 10) <= (1ull << 32) || uint32_t(far) >= uint32_t(piece_end - 1) || piece <= p0 + 10)
    bench.abort_test("long_gap: the case does not place the gap and the piece as the part needs");
  printf("  P0 0x%" PRIx64 ", piece 0x%" PRIx64 " to 0x%" PRIx64 ", far packet at 0x%" PRIx64 "\n", p0, piece,
         piece_end - 1, far);

  // Open a gap from P0+10 to the far packet, over two 2^32 boundaries
  LineFrame first, ahead, middle;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 5, ahead, {1, p0 + 10, false})) return;
  part.opened = header_cycle(ahead, format);

  // Store line B's piece, which does not start at the gap, and so splits it in two
  if (!send_span(bench, part, 1, piece - p0, 8, middle, {2, p0 + 10, false})) return;
  run_past_deadlines(bench, part.name, part.opened, middle);
  expect_state(bench, part.name + ": after the abandon deadlines", 0, far + 5, true);

  // Give up the front gap, drain the piece, then give up the gap behind it and drain the far packet
  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  expected.push_back({PFH_KIND_GAP, p0 + 10, PFH_SOURCE_NONE, 0, piece - (p0 + 10)});
  add_messages(expected, piece, 8, middle);
  expected.push_back({PFH_KIND_GAP, piece_end, PFH_SOURCE_NONE, 0, far - piece_end});
  add_messages(expected, far, 5, ahead);
  expect_epoch_records(bench, part.epoch, expected, part.name);

  // Both halves keep the hold deadline of the gap they came from, so the order of their requests is free
  expect_requests(bench, part.epoch, {{p0 + 10, piece - (p0 + 10)}, {piece_end, far - piece_end}}, part.name, false);
  expect_counters(bench, part.name, copy_counters(2));
}

// A gap ends exactly 2^63 units after the first unit of line B's packet, which fills the gap's head
void run_half_exact(Bench &bench, bool first_part) {
  SpanPart part{"half_exact"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t far = p0 + 8 + (1ull << 63);
  if (((far - (p0 + 10)) >> 63) != 0) bench.abort_test(part.name + ": the far packet is not ahead of P0+10");
  printf("  P0 0x%" PRIx64 ", far unit 0x%" PRIx64 ", 2^63 units after P0+8\n", p0, far);

  // Open a gap from P0+10 to the far packet
  LineFrame first, ahead, fill;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 1, ahead, {1, p0 + 10, false})) return;
  part.opened = header_cycle(ahead, format);

  // Emit P0+10 and P0+11 from line B, as P0+8 and P0+9 are emitted already, which moves the gap's start
  if (!send_span(bench, part, 1, 8, 4, fill, {1, p0 + 12, false})) return;
  run_past_deadlines(bench, part.name, part.opened, fill);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  add_messages(expected, p0 + 10, 2, fill);
  expected.push_back({PFH_KIND_GAP, p0 + 12, PFH_SOURCE_NONE, 0, far - (p0 + 12)});
  add_messages(expected, far, 1, ahead);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_state(bench, part.name + ": after the abandon deadline", 0, far + 1, true);

  // Both packets hold useful units, so neither is a duplicate
  expect_requests(bench, part.epoch, {{p0 + 12, far - (p0 + 12)}}, part.name);
  expect_counters(bench, part.name, copy_counters(1));
}

std::string hex64(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

// Units from this one on precede P0+10, and so count as emitted while P is P0+10
uint64_t middle_unit(uint64_t p0) { return p0 + 10 + (1ull << 63); }

// Compare the whole STATE word, as the parts expect no flush and no other bit
void expect_state_word(Bench &bench, const std::string &step, uint32_t expected) {
  uint32_t state = bench.read(PFH_REG_STATE(kFeed));
  printf("  %s: STATE 0x%x\n", step.c_str(), state);
  if (state != expected) {
    char text[64];
    snprintf(text, sizeof text, ": STATE 0x%x, expected 0x%x", state, expected);
    bench.fail(step + text);
  }
}

// Duplicates and late copies of both lines and of the feed, and the gap records counted
std::vector<ExpectedCounter> half_counters(uint64_t line0, uint64_t line1, uint64_t gaps) {
  return {{"line 0 duplicates", PFH_REG_SRC_CNT_LO(0, PFH_CNT_DUPLICATES), line0},
          {"line 1 duplicates", PFH_REG_SRC_CNT_LO(1, PFH_CNT_DUPLICATES), line1},
          {"feed duplicates", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_DUPLICATES), line0 + line1},
          {"line 0 late", PFH_REG_SRC_CNT_LO(0, PFH_CNT_LATE), 0},
          {"line 1 late", PFH_REG_SRC_CNT_LO(1, PFH_CNT_LATE), 0},
          {"feed late", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_LATE), 0},
          {"feed gaps", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_GAPS), gaps}};
}

// Check that the request of the gap from a unit left after its hold deadline and before its abandon deadline,
// and its gap record after the abandon deadline, both counted from the header of the packet that opened it
void expect_deadlines(Bench &bench, const SpanPart &part, uint64_t opened, uint64_t first) {
  const RecoveryRequest *request = nullptr;
  for (auto &sent : bench.log.requests)
    if (sent.epoch == part.epoch && sent.first == first) request = &sent;
  const Record *gap = nullptr;
  for (auto &record : bench.records)
    if (record.epoch == part.epoch && record.feed() == kFeed && record.kind() == PFH_KIND_GAP &&
        record.field64(PFH_REC_BODY) == first)
      gap = &record;
  if (!request || !gap) {
    bench.fail(part.name + ": no request or no gap record of the gap from 0x" + hex64(first));
    return;
  }
  printf("  %s: gap from 0x%" PRIx64 " requested %" PRIu64 " cycles and recorded %" PRIu64
         " cycles after the header that opened it\n", part.name.c_str(), first, request->cycle - opened,
         gap->accept_cycle - opened);
  if (request->cycle < opened + kBoundaryHold || request->cycle >= opened + kBoundaryAbandon)
    bench.fail(part.name + ": the request of the gap from 0x" + hex64(first) + " did not leave at its hold deadline");
  if (gap->accept_cycle < opened + kBoundaryAbandon)
    bench.fail(part.name + ": the gap record from 0x" + hex64(first) + " left before its abandon deadline");
}

// Line A's five units from F = P0+10 + 2^63 - 2 reach past the middle. F and F+1 are stored behind a gap
// from P0+10, line B's copy right after it is a duplicate, and line B's copy once P has passed F+1 gives
// F+2 to F+4
void run_half_distance(Bench &bench, bool first_part) {
  SpanPart part{"half_distance"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t far = middle_unit(p0) - 2;
  printf("  P0 0x%" PRIx64 ", five units from F 0x%" PRIx64 ", middle 0x%" PRIx64 "\n", p0, far, far + 2);

  // Store F and F+1 behind one gap from P0+10
  LineFrame first, ahead, copy, later;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 5, ahead, {1, p0 + 10, false})) return;
  expect_state_word(bench, part.name + ": after line A's far packet", 0x100);
  part.opened = header_cycle(ahead, format);

  // Drop line B's copy, as F and F+1 are held and F+2 to F+4 precede P0+10 in no gap
  if (!send_span(bench, part, 1, far - p0, 5, copy, {1, p0 + 10, false})) return;
  expect_counters(bench, part.name + ": after line B's first copy", half_counters(0, 1, 0));
  run_past_deadlines(bench, part.name, part.opened, copy);
  expect_state(bench, part.name + ": after the abandon deadline", 0, far + 2, true);

  // Emit F+2 to F+4 from line B's later copy, as they now follow P
  if (!send_span(bench, part, 1, far - p0, 5, later, {0, far + 5, true})) return;
  bench.drain(kQuietCycles, kTrialLimit);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  expected.push_back({PFH_KIND_GAP, p0 + 10, PFH_SOURCE_NONE, 0, far - (p0 + 10)});
  add_messages(expected, far, 2, ahead);
  add_messages(expected, far + 2, 3, later);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {{p0 + 10, far - (p0 + 10)}}, part.name);
  expect_deadlines(bench, part, part.opened, p0 + 10);

  // Line A's packet and line B's later copy hold useful units and are not duplicates
  expect_counters(bench, part.name, half_counters(0, 1, 1));
}

// Line A's four units from P0+10 + 2^63 - 1 hold one useful unit, stored behind a gap of 2^63 - 1 units
void run_half_one(Bench &bench, bool first_part) {
  SpanPart part{"half_one"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t far = middle_unit(p0) - 1;
  printf("  P0 0x%" PRIx64 ", four units from 0x%" PRIx64 "\n", p0, far);

  LineFrame first, ahead;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 4, ahead, {1, p0 + 10, false})) return;
  expect_state_word(bench, part.name + ": after the far packet", 0x100);
  part.opened = header_cycle(ahead, format);
  run_past_deadlines(bench, part.name, part.opened, ahead);
  expect_state(bench, part.name + ": after the abandon deadline", 0, far + 1, true);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  expected.push_back({PFH_KIND_GAP, p0 + 10, PFH_SOURCE_NONE, 0, far - (p0 + 10)});
  add_messages(expected, far, 1, ahead);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {{p0 + 10, far - (p0 + 10)}}, part.name);
  expect_deadlines(bench, part, part.opened, p0 + 10);
  expect_counters(bench, part.name, half_counters(0, 0, 1));
}

// Line A's packets from the middle and five units after it hold no useful unit, with no gap open. The feed
// then goes on in order from P0+10.
void run_half_far(Bench &bench, bool first_part) {
  SpanPart part{"half_far"};
  if (!start_span_part(bench, part, first_part)) return;
  uint64_t p0 = part.p0;
  uint64_t middle = middle_unit(p0);
  printf("  P0 0x%" PRIx64 ", far packets at 0x%" PRIx64 " and 0x%" PRIx64 "\n", p0, middle, middle + 5);

  LineFrame first, exact, beyond, next;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, middle - p0, 5, exact, {0, p0 + 10, true})) return;
  expect_state_word(bench, part.name + ": after the packet at the middle", 0x1);
  expect_counters(bench, part.name + ": after the packet at the middle", half_counters(1, 0, 0));
  if (!send_span(bench, part, 0, middle + 5 - p0, 5, beyond, {0, p0 + 10, true})) return;
  expect_state_word(bench, part.name + ": after the packet past the middle", 0x1);
  if (!send_span(bench, part, 0, 10, 5, next, {0, p0 + 15, true})) return;
  bench.drain(kQuietCycles, kTrialLimit);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  add_messages(expected, p0 + 10, 5, next);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {}, part.name);
  expect_counters(bench, part.name, half_counters(2, 0, 0));
}

// With a gap open from P0+10 to P0+19 and P0+20 to P0+29 held, the same far packets hold no useful unit,
// although both follow P0+29. A packet from the middle less three then gives a run of three units.
void run_half_gap(Bench &bench, bool first_part) {
  SpanPart part{"half_gap"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t middle = middle_unit(p0);
  uint64_t across = middle - 3;
  printf("  P0 0x%" PRIx64 ", far packets at 0x%" PRIx64 " and 0x%" PRIx64 ", a packet across at 0x%" PRIx64 "\n",
         p0, middle, middle + 5, across);

  // Open the gap and hold P0+20 to P0+29
  LineFrame first, behind, exact, beyond, straddle;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, 20, 10, behind, {1, p0 + 10, false})) return;
  uint64_t opened = header_cycle(behind, format);

  // Drop both far packets as duplicates, the distance being taken from P
  if (!send_span(bench, part, 0, middle - p0, 5, exact, {1, p0 + 10, false})) return;
  if (!send_span(bench, part, 0, middle + 5 - p0, 5, beyond, {1, p0 + 10, false})) return;
  expect_state_word(bench, part.name + ": after the far packets", 0x100);
  expect_counters(bench, part.name + ": after the far packets", half_counters(2, 0, 0));

  // Store the three units of the last packet before the middle behind a second gap from P0+30
  if (!send_span(bench, part, 0, across - p0, 5, straddle, {2, p0 + 10, false})) return;
  expect_state_word(bench, part.name + ": after the packet across the middle", 0x200);
  uint64_t second = header_cycle(straddle, format);
  run_past_deadlines(bench, part.name, opened, straddle);
  uint64_t past = second + kBoundaryAbandon + 2000;
  if (bench.cycle() < past) bench.run(past - bench.cycle());
  bench.drain(2000, 100000);
  expect_state(bench, part.name + ": after the abandon deadlines", 0, middle, true);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  expected.push_back({PFH_KIND_GAP, p0 + 10, PFH_SOURCE_NONE, 0, 10});
  add_messages(expected, p0 + 20, 10, behind);
  expected.push_back({PFH_KIND_GAP, p0 + 30, PFH_SOURCE_NONE, 0, across - (p0 + 30)});
  add_messages(expected, across, 3, straddle);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {{p0 + 10, 10}, {p0 + 30, across - (p0 + 30)}}, part.name);
  expect_deadlines(bench, part, opened, p0 + 10);
  expect_deadlines(bench, part, second, p0 + 30);
  expect_counters(bench, part.name, half_counters(2, 0, 2));
}

// As half_distance, but line B fills P0+10 and P0+11 first, so P moves to P0+12 and the middle to F+4. Line
// B's copy of the five units from F then gives the run F+2 and F+3.
void run_half_moved(Bench &bench, bool first_part) {
  SpanPart part{"half_moved"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t far = middle_unit(p0) - 2;
  printf("  P0 0x%" PRIx64 ", five units from F 0x%" PRIx64 "\n", p0, far);

  // Store F and F+1 behind one gap from P0+10, then emit P0+10 and P0+11 from line B
  LineFrame first, ahead, fill, copy;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 5, ahead, {1, p0 + 10, false})) return;
  part.opened = header_cycle(ahead, format);
  if (!send_span(bench, part, 1, 8, 4, fill, {1, p0 + 12, false})) return;

  // Store F+2 and F+3, which now follow P, and drop F+4, which lies 2^63 units past it
  if (!send_span(bench, part, 1, far - p0, 5, copy, {1, p0 + 12, false})) return;
  expect_state_word(bench, part.name + ": after line B's copy of the far packet", 0x100);
  expect_counters(bench, part.name + ": after line B's copy of the far packet", half_counters(0, 0, 0));
  run_past_deadlines(bench, part.name, part.opened, copy);
  expect_state(bench, part.name + ": after the abandon deadline", 0, far + 4, true);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  add_messages(expected, p0 + 10, 2, fill);
  expected.push_back({PFH_KIND_GAP, p0 + 12, PFH_SOURCE_NONE, 0, far - (p0 + 12)});
  add_messages(expected, far, 2, ahead);
  add_messages(expected, far + 2, 2, copy);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {{p0 + 12, far - (p0 + 12)}}, part.name);
  expect_deadlines(bench, part, part.opened, p0 + 12);
  expect_counters(bench, part.name, half_counters(0, 0, 1));
}

// half_distance under publish-through. The hold deadline publishes the gap and P moves to F+2, so the gap's
// start lies 2^63 units behind P. Line B's P0+10 to P0+14 lie in the gap and are emitted out of order, and
// line B's copy of the far packet after the abandon deadline gives F+2 to F+4.
void run_half_publish(Bench &bench, bool first_part) {
  SpanPart part{"half_publish"};
  if (!start_span_part(bench, part, first_part, PFH_FEED_CTRL_PUBLISH)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t far = middle_unit(p0) - 2;
  printf("  P0 0x%" PRIx64 ", five units from F 0x%" PRIx64 "\n", p0, far);

  // Store F and F+1 behind one gap from P0+10, and run past the hold deadline
  LineFrame first, ahead, fill, later;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, far - p0, 5, ahead, {1, p0 + 10, false})) return;
  part.opened = header_cycle(ahead, format);
  uint64_t published = part.opened + kBoundaryHold + 1000;
  if (bench.cycle() < published) bench.run(published - bench.cycle());
  bench.drain(kQuietCycles, kTrialLimit);
  uint64_t next = bench.read64(PFH_REG_NEXT_SEQ_LO(kFeed));
  printf("  %s: after the hold deadline: NEXT_SEQ 0x%" PRIx64 "\n", part.name.c_str(), next);
  if (next != far + 2) bench.fail(part.name + ": after the hold deadline: NEXT_SEQ 0x" + hex64(next) + ", expected F+2");

  // Fill the head of the published gap from line B, ahead of the abandon deadline
  size_t index = part.next_frame[1]++;
  const auto &frames = bench.case_lines.at(1);
  if (index >= frames.size() || !carries_units(format, frames[index], p0 + 10, 5))
    bench.abort_test(part.name + ": the case has no frame of P0+10 to P0+14 on line B");
  if (!send_alone(bench, 1, frames[index].bytes, fill)) {
    bench.fail(part.name + ": line B's fill was not sent or the block did not go quiet");
    return;
  }
  if (header_cycle(fill, format) + 128 > part.opened + kBoundaryAbandon)
    bench.fail(part.name + ": the fill came too close to the abandon deadline for the case to hold");
  uint64_t past = part.opened + kBoundaryAbandon + 2000;
  if (bench.cycle() < past) bench.run(past - bench.cycle());
  bench.drain(2000, 100000);

  // Emit F+2 to F+4 from line B's copy, as they follow P
  if (!send_span(bench, part, 1, far - p0, 5, later, {0, far + 5, true})) return;
  bench.drain(kQuietCycles, kTrialLimit);

  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  expected.push_back({PFH_KIND_GAP, p0 + 10, PFH_SOURCE_NONE, 0, far - (p0 + 10), 0, PFH_CAUSE_HOLD_EXPIRY});
  add_messages(expected, far, 2, ahead);
  for (uint64_t unit = p0 + 10; unit < p0 + 15; ++unit)
    expected.push_back({PFH_KIND_MESSAGE, unit, fill.line, fill.tod, 0, PFH_FLAG_OUT_OF_ORDER});
  expected.push_back({PFH_KIND_ABANDON, p0 + 15, PFH_SOURCE_NONE, 0, far - (p0 + 15)});
  add_messages(expected, far + 2, 3, later);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {{p0 + 10, far - (p0 + 10)}}, part.name);
  expect_counters(bench, part.name, half_counters(0, 0, 2));
}

// Line B's fill of the gap P0+10 to P0+19 pauses before its last beat, so it stays in flight while line A's
// five units from P0+10 + 2^63 are decided. Measured from the gap's start they precede P0+10 and lie in no gap,
// so the packet is a duplicate of line A and is not stored.
void run_half_inflight(Bench &bench, bool first_part) {
  SpanPart part{"half_inflight"};
  if (!start_span_part(bench, part, first_part)) return;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  uint64_t p0 = part.p0;
  uint64_t middle = middle_unit(p0);
  printf("  P0 0x%" PRIx64 ", far packet at 0x%" PRIx64 "\n", p0, middle);

  // Open the gap and hold P0+20 to P0+29
  LineFrame first, behind;
  if (!send_span(bench, part, 0, 0, 10, first, {0, p0 + 10, true})) return;
  if (!send_span(bench, part, 0, 20, 10, behind, {1, p0 + 10, false})) return;

  // Start line B's fill, holding its last beat back
  const auto &frames_a = bench.case_lines.at(0), &frames_b = bench.case_lines.at(1);
  size_t fill_index = part.next_frame[1]++, far_index = part.next_frame[0]++;
  if (fill_index >= frames_b.size() || !carries_units(format, frames_b[fill_index], p0 + 10, 10) ||
      far_index >= frames_a.size() || !carries_units(format, frames_a[far_index], middle, 5))
    bench.abort_test(part.name + ": the case has no frames for the fill and the far packet");
  const std::vector<uint8_t> &fill_bytes = frames_b[fill_index].bytes;
  const size_t last_beat = (fill_bytes.size() + 7) / 8 - 1;
  bench.note(part.name + ": line B sends P0+10 to P0+19 with 3,000 idle cycles before its last beat");
  bench.macs[1]->append(fill_bytes, bench.cycle() + 16, false, {{last_beat, 3000}});
  bench.run(300);

  // Send the far packet while the fill is in flight
  bench.note(part.name + ": line A sends five units from P0+10 + 2^63");
  bench.macs[0]->append(frames_a[far_index].bytes, bench.cycle() + 16, false);
  bench.run_until([&] { return bench.macs[0]->idle(); }, 2000, "line A's far packet");
  bench.run(300);
  if (bench.macs[1]->idle())
    bench.abort_test(part.name + ": the fill ended before the far packet was decided, so the case misses its scenario");
  expect_counters(bench, part.name + ": with the fill in flight", half_counters(1, 0, 0));

  // Let the fill end, then run past any deadline a stored far packet would have
  bench.drain(kQuietCycles, kTrialLimit);
  expect_state(bench, part.name + ": after the fill", 0, p0 + 30, true);
  bench.run(kBoundaryAbandon + 2000);
  bench.drain(kQuietCycles, 100000);
  expect_state(bench, part.name + ": after the deadlines", 0, p0 + 30, true);

  const LineFrame *fill = sent_frame(bench, 0, 1, fill_bytes);
  if (!fill) bench.abort_test(part.name + ": line B's fill is not in the log");
  std::vector<ExpectedRecord> expected;
  add_messages(expected, p0, 10, first);
  add_messages(expected, p0 + 10, 10, *fill);
  add_messages(expected, p0 + 20, 10, behind);
  expect_epoch_records(bench, part.epoch, expected, part.name);
  expect_requests(bench, part.epoch, {}, part.name);
  expect_counters(bench, part.name, half_counters(1, 0, 0));
}

}  // namespace

// A packet 2^32 + 12 units ahead shares its low word with a unit of the open gap
void test_seq64_gap(Bench &bench) {
  run_far_case(bench, "far_beyond", true);
  final_checks(bench);
}

// Packets 2^31 units or more beyond a gap's end and before its start, each after a reset
void test_seq64_far(Bench &bench) {
  run_far_case(bench, "far_beyond_half", true);
  run_far_case(bench, "far_before", false);
  run_far_case(bench, "far_before_half", false);
  final_checks(bench);
}

// A gap from below a 2^32 boundary to above it, filled by the other line in pieces, with 64-bit sequences
void test_seq64_boundary(Bench &bench) {
  run_boundary_case(bench, "seq64_boundary");
  final_checks(bench);
}

// The same gap with 32-bit sequences, whose extended units cross from high word 0 to high word 1
void test_seq32_boundary(Bench &bench) {
  run_boundary_case(bench, "seq32_boundary");
  final_checks(bench);
}

// Packets compared with gap ends across 2^32 boundaries and at half the sequence range, each part after a
// reset. Run half_exact before the last part, because its NEXT_SEQ ends 2^63 + 9 units past FIRST_SEQ, which
// the coverage check of the last epoch cannot tell from a unit behind it.
void test_seq64_span(Bench &bench) {
  run_trimmed_start(bench, true);
  run_half_exact(bench, false);
  run_long_gap(bench, false);
  final_checks(bench);
}

// A far packet whose units lie on both sides of the point 2^63 units past P0+10, then trimmed_start for the
// same reason as in seq64_span
void test_seq64_half(Bench &bench) {
  run_half_distance(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// A far packet whose only useful unit lies 2^63 - 1 units past P0+10, then trimmed_start
void test_seq64_half_one(Bench &bench) {
  run_half_one(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// Far packets from 2^63 units past P0+10 with no gap open
void test_seq64_half_far(Bench &bench) {
  run_half_far(bench, true);
  final_checks(bench);
}

// Far packets from 2^63 units past P while a gap is open, then trimmed_start
void test_seq64_half_gap(Bench &bench) {
  run_half_gap(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// The far packet of seq64_half with P moved on by a fill before the other line's copy, then trimmed_start
void test_seq64_half_moved(Bench &bench) {
  run_half_moved(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// seq64_half under publish-through, then trimmed_start
void test_seq64_half_publish(Bench &bench) {
  run_half_publish(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// A far packet from 2^63 units past a gap's start while the gap's in-order fill is in flight, then
// trimmed_start
void test_seq64_half_inflight(Bench &bench) {
  run_half_inflight(bench, true);
  run_trimmed_start(bench, false);
  final_checks(bench);
}

// Session 0x51 gives up two long gaps, so P lies more than 2^31 units past
// FIRST_SEQ, and session 0x52 then starts from FIRST_SEQ with FIRST_SEEN
// clear. Each packet goes to A and 28 cycles later to B. Each trial starts
// A's first packet of the new session at its own offset from the abandon
// deadline of the old session's last gap, so that the trials together cover
// every cycle from 12 cycles before that deadline to 36 cycles after it.
constexpr uint32_t kFirstHold = 500;
constexpr uint32_t kFirstAbandon = 900;
constexpr uint64_t kFirstLag = 28;
constexpr uint64_t kFirstSpacing = 200;
constexpr int64_t kFirstOffsets[] = {-12, 36};

// Run one trial after its own reset, and return whether its records, requests, registers and counters are right
bool run_session_trial(Bench &bench, int64_t offset, bool first_trial) {
  const std::string name = "trial at " + std::to_string(offset);
  bench.reset();
  if (first_trial && !bench.load_case("session_first_seq")) return false;
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  if (!stall_setup(bench, kFirstHold, kFirstAbandon)) return false;
  const FeedFormat &format = *find_format(bench.case_formats.at(kFeed));
  const uint64_t first = case_param(bench, "first_seq");
  const uint64_t old_session = case_param(bench, "old_session");
  const uint64_t new_session = case_param(bench, "new_session");
  const std::vector<uint64_t> old_first = case_list(bench, "old_first");
  const auto &line_a = bench.case_lines.at(0);
  const auto &line_b = bench.case_lines.at(1);
  const std::vector<uint64_t> old_units = {4, 3, 3};
  const size_t new_packets = line_a.size() - old_units.size();

  // Check that every frame carries the units of its step
  bool frames_right = old_first.size() == old_units.size() && line_b.size() == line_a.size() && new_packets == 12;
  for (size_t k = 0; frames_right && k < line_a.size(); ++k) {
    uint64_t unit = k < old_units.size() ? old_first[k] : first + 3 * (k - old_units.size());
    uint64_t units = k < old_units.size() ? old_units[k] : 3;
    frames_right = carries_units(format, line_a[k], unit, units) && carries_units(format, line_b[k], unit, units);
  }
  if (!frames_right) bench.abort_test("a frame of the case does not carry the units of its step");

  // Send one packet to A at a cycle and to B kLag cycles later, and find A's copy once it has been sent
  auto send_pair = [&](size_t index, uint64_t at) {
    bench.macs[0]->append(line_a[index].bytes, at, false);
    bench.macs[1]->append(line_b[index].bytes, at + kFirstLag, false);
  };
  auto sent_a = [&](size_t from, size_t index) {
    const LineFrame *frame = sent_frame(bench, from, 0, line_a[index].bytes);
    if (!frame) bench.abort_test(name + ": line A's frame " + std::to_string(index) + " was not sent");
    return *frame;
  };

  // Send the old session, each jump opening a gap that its abandon deadline gives up
  std::vector<ExpectedRecord> expected;
  std::vector<ExpectedRequest> requests;
  uint64_t deadline = 0;
  for (size_t k = 0; k < old_units.size(); ++k) {
    size_t from = bench.log.frames.size();
    send_pair(k, bench.cycle() + 16);
    bench.run_until([&] { return bench.idle_inputs(); }, kTrialLimit, "the lines to finish");
    LineFrame frame = sent_a(from, k);
    if (k > 0) {
      uint64_t gap_first = old_first[k - 1] + old_units[k - 1];
      expected.push_back({PFH_KIND_GAP, gap_first, PFH_SOURCE_NONE, 0, old_first[k] - gap_first});
      requests.push_back({gap_first, old_first[k] - gap_first});
      deadline = header_cycle(frame, format) + kFirstAbandon;
    }
    add_messages(expected, old_first[k], old_units[k], frame);
    if (k + 1 == old_units.size()) break;
    if (bench.cycle() < deadline + 300) bench.run(deadline + 300 - bench.cycle());
    bench.drain(kQuietCycles, kTrialLimit);
    expect_state(bench, name + ", old session step " + std::to_string(k), 0, old_first[k] + old_units[k], true);
  }

  // Start the new session from FIRST_SEQ on A at the trial's offset from the
  // last gap's abandon deadline, then send the rest of it every kSpacing cycles
  size_t from = bench.log.frames.size();
  uint64_t start = uint64_t(int64_t(deadline) + offset);
  for (size_t j = 0; j < new_packets; ++j) send_pair(old_units.size() + j, start + j * kFirstSpacing);
  bench.run_until([&] { return bench.idle_inputs(); }, kTrialLimit * 4, "the lines to finish");
  bench.drain(2000, 100000);
  ExpectedRecord session{PFH_KIND_SESSION, first};
  session.old_session = old_session;
  session.new_session = new_session;
  expected.push_back(session);
  for (size_t j = 0; j < new_packets; ++j) add_messages(expected, first + 3 * j, 3, sent_a(from, old_units.size() + j));

  // Report when A's first packet of the new session arrived against the last gap record and the session record
  const LineFrame lead = sent_a(from, old_units.size());
  uint64_t gap_left = 0, session_left = 0;
  for (auto &record : bench.records) {
    if (record.epoch != epoch || record.feed() != kFeed) continue;
    if (record.kind() == PFH_KIND_GAP && record.sequence() == requests.back().first) gap_left = record.accept_cycle;
    if (record.kind() == PFH_KIND_SESSION) session_left = record.accept_cycle;
  }
  printf("  %s: A's first packet of the new session began at cycle %" PRIu64 ", %" PRId64
         " cycles after the last gap record left, and the session record left %" PRId64 " cycles after it began\n",
         name.c_str(), lead.beat_cycles.front(), int64_t(lead.beat_cycles.front() - gap_left),
         int64_t(session_left - lead.beat_cycles.front()));

  // Expect A's packet to lead the new session with no gap, and every copy of B to be a duplicate
  unsigned failures_before = bench.failures();
  expect_epoch_records(bench, epoch, expected, "session_first_seq " + name);
  expect_requests(bench, epoch, requests, "session_first_seq " + name, true, old_session);
  expect_state(bench, name + ", after the new session", 0, first + 3 * new_packets, true);
  expect_counters(bench, "session_first_seq " + name,
                  {{"line 0 duplicates", PFH_REG_SRC_CNT_LO(0, PFH_CNT_DUPLICATES), 0},
                   {"line 1 duplicates", PFH_REG_SRC_CNT_LO(1, PFH_CNT_DUPLICATES), line_b.size()},
                   {"feed late", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_LATE), 0},
                   {"feed gaps", PFH_REG_FEED_CNT_LO(kFeed, PFH_CNT_GAPS), old_units.size() - 1}});
  return bench.failures() == failures_before;
}

void test_session_first_seq(Bench &bench) {
  unsigned wrong = 0, trials = 0;
  for (int64_t offset = kFirstOffsets[0]; offset <= kFirstOffsets[1]; ++offset, ++trials)
    wrong += !run_session_trial(bench, offset, trials == 0);
  printf("  %u of %u trials differ from the specification\n", wrong, trials);
  final_checks(bench);
}

const std::vector<TestEntry> &header_tests() {
  static const std::vector<TestEntry> tests = {
      {"pause_first", test_pause_first},
      {"pause_sweep", test_pause_sweep},
      {"pause_recovered", test_pause_recovered},
      {"pause_trailer", test_pause_trailer},
      {"seq64_gap", test_seq64_gap},
      {"seq64_far", test_seq64_far},
      {"seq64_boundary", test_seq64_boundary},
      {"seq32_boundary", test_seq32_boundary},
      {"seq64_span", test_seq64_span},
      {"seq64_half", test_seq64_half},
      {"seq64_half_one", test_seq64_half_one},
      {"seq64_half_far", test_seq64_half_far},
      {"seq64_half_gap", test_seq64_half_gap},
      {"seq64_half_moved", test_seq64_half_moved},
      {"seq64_half_publish", test_seq64_half_publish},
      {"seq64_half_inflight", test_seq64_half_inflight},
      {"session_first_seq", test_session_first_seq},
  };
  return tests;
}
