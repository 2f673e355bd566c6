// Short ends ahead of later packets

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <utility>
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
constexpr uint32_t kHold = 4000;
constexpr uint32_t kAbandon = 9000;
constexpr uint64_t kNextLead = 30;

struct Run {
  Bench &bench;
  const FeedFormat &format;
  unsigned epoch = 0;
};

// Load the bin64 program and enable feed 0 with FIRST_SEEN under the stall policy, the host never answering
bool setup(Bench &bench, const std::string &case_name, const FeedFormat &format) {
  bench.reset();
  if (!bench.load_case(case_name)) return false;
  bench.note("configuring feed 0: " + format.name + ", stall policy, FIRST_SEEN set, hold " + std::to_string(kHold) +
             ", abandon " + std::to_string(kAbandon));
  MicroProgram program;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/bin64.uc", program, error)) {
    bench.fail(error);
    return false;
  }
  bool good = bench.load_microcode(kFeed, program);
  good &= bench.configure_feed(kFeed, format, PFH_FEED_CTRL_FIRST_SEEN, 0, kHold, kAbandon);
  good &= bench.program_match(bench.case_match);
  good &= bench.enable_feed(kFeed, true);
  bench.server.settings.enabled = false;
  return good;
}

// Line and pcap frame number of a frame the case names as side:index
std::pair<unsigned, unsigned> named(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + name + " is missing");
  const std::string &text = found->second;
  unsigned side = unsigned(strtoul(text.c_str(), nullptr, 10));
  unsigned number = unsigned(strtoul(text.c_str() + text.find(':') + 1, nullptr, 10));
  return {side == 0 ? line_a_of(kFeed) : line_b_of(kFeed), number};
}

// Queue a named frame on its line, at line rate from the given cycle
void send(Bench &bench, const std::string &name, uint64_t earliest, bool frame_error = false) {
  auto where = named(bench, name);
  MacSettings mac;
  mac.gbps = line_gbps(bench);
  if (frame_error) mac.error = {where.second};
  bench.macs[where.first]->load(bench.case_lines.at(where.first), mac, earliest, where.second, where.second + 1);
}

// Queue a named frame so that its header completes about lead cycles after the given cycle
void send_header_at(Bench &bench, const FeedFormat &format, const std::string &name, uint64_t from,
                    uint64_t lead) {
  auto where = named(bench, name);
  const PcapFrame &frame = bench.case_lines.at(where.first).at(where.second);
  double beats_per_cycle = line_gbps(bench) * 1e9 / 8.0 / 425e6 / 8.0;
  uint64_t header_beat = (parse_frame(frame.bytes).payload_offset + format.hdr_len - 1) / 8;
  uint64_t ahead = uint64_t(double(header_beat) / beats_per_cycle);
  send(bench, name, std::max(bench.cycle() + 1, from + lead - std::min(ahead, lead)));
}

void send_now(Bench &bench, const std::string &name, uint64_t extra = 300) {
  send(bench, name, bench.cycle() + 16);
  wait_idle(bench, extra);
}

const LineFrame &sent(Bench &bench, const std::string &name) {
  auto where = named(bench, name);
  for (auto it = bench.log.frames.rbegin(); it != bench.log.frames.rend(); ++it)
    if (it->line == where.first && it->number == where.second) return *it;
  bench.abort_test("frame " + name + " was never sent");
}

uint64_t first_unit(const FeedFormat &format, const LineFrame &frame) {
  return view_payload(format, payload_of(frame.bytes)).sequence;
}

uint64_t message_count(const FeedFormat &format, const LineFrame &frame) {
  return view_payload(format, payload_of(frame.bytes)).count;
}

// Run until an error record of the feed from index from has left, of the given cause if any, and return its index
size_t await_error(Bench &bench, size_t from, const std::string &what, int cause = -1) {
  size_t found = SIZE_MAX;
  bench.run_until(
      [&] {
        for (size_t n = from; n < bench.records.size(); ++n)
          if (bench.records[n].feed() == kFeed && bench.records[n].kind() == PFH_KIND_ERROR &&
              (cause < 0 || bench.records[n].index() == unsigned(cause))) {
            found = n;
            return true;
          }
        return false;
      },
      20000, what);
  if (found == SIZE_MAX) bench.abort_test("no " + what);
  printf("  %s left at cycle %" PRIu64 ": %s\n", what.c_str(), bench.records[found].accept_cycle,
         bench.records[found].describe().c_str());
  return found;
}

// The copy each message record must come from
struct Winner {
  unsigned line;
  uint64_t tod;
  unsigned index;
};

// Unit, and message index under per-packet numbering
using Key = std::pair<uint64_t, unsigned>;

// Expect messages [from, to) of a frame. Under per-message numbering each message is a unit.
void expect_messages(std::map<Key, Winner> &winners, const FeedFormat &format, const LineFrame &frame,
                     unsigned from, unsigned to) {
  uint64_t first = first_unit(format, frame);
  for (unsigned index = from; index < to; ++index) {
    Key key = format.per_packet ? Key{first, index} : Key{first + index, 0};
    winners[key] = {frame.line, frame.tod, index};
  }
}

void expect_frame(std::map<Key, Winner> &winners, const FeedFormat &format, const LineFrame &frame) {
  expect_messages(winners, format, frame, 0, unsigned(message_count(format, frame)));
}

// Check every record of the feed against the winners and error records worked out from the stimulus
void check_output(Bench &bench, const FeedFormat &format, const std::map<Key, Winner> &winners,
                  const std::vector<ErrorRecord> &errors, const std::vector<unsigned> &error_sources) {
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  unsigned reports = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 8) bench.fail(text);
  };
  std::map<Key, unsigned> seen;
  size_t next_error = 0;
  Key last{0, 0};
  bool have = false;
  unsigned wrong_copy = 0;
  for (auto &record : bench.records) {
    if (record.feed() != kFeed || record.epoch != epoch) continue;
    if (record.kind() == PFH_KIND_ERROR) {
      bool wanted = next_error < errors.size() && record.index() == errors[next_error].cause &&
                    record.sequence() == errors[next_error].sequence &&
                    record.field64(PFH_REC_BODY) == errors[next_error].first &&
                    record.field64(PFH_REC_BODY + 8) == errors[next_error].count &&
                    record.source() == error_sources[next_error];
      if (wanted) {
        ++next_error;
      } else {
        report("feed 0 record " + std::to_string(&record - &bench.records[0]) +
               ": error record the stimulus does not call for here: " + record.describe());
      }
      continue;
    }
    if (record.kind() != PFH_KIND_MESSAGE) {
      report("feed 0 record " + std::to_string(&record - &bench.records[0]) +
             ": the stimulus calls for no inserted record but error records: " + record.describe());
      continue;
    }
    Key key{record.sequence(), format.per_packet ? record.index() : 0};
    ++seen[key];
    if (have && (format.per_packet ? key <= last : key.first <= last.first))
      report("feed 0 record " + std::to_string(&record - &bench.records[0]) +
             ": message out of order: " + record.describe());
    last = key;
    have = true;
    auto winner = winners.find(key);
    if (winner == winners.end()) {
      report("feed 0 record " + std::to_string(&record - &bench.records[0]) +
             ": message the first copies do not hold: " + record.describe());
      continue;
    }
    const Winner &want = winner->second;
    if (record.source() != want.line || record.time() != want.tod || record.index() != want.index ||
        record.flags() != 0) {
      ++wrong_copy;
      char text[240];
      snprintf(text, sizeof text,
               "feed 0 record %zu: unit %" PRIu64 " message %u from line %u time 0x%" PRIx64
               " flags 0x%x, expected the first copy, message %u from line %u time 0x%" PRIx64 " flags 0",
               size_t(&record - &bench.records[0]), key.first, record.index(), record.source(), record.time(),
               record.flags(), want.index, want.line, want.tod);
      report(text);
    }
  }
  size_t missing = 0, repeated = 0;
  for (auto &entry : winners) {
    auto found = seen.find(entry.first);
    missing += found == seen.end();
    repeated += found != seen.end() && found->second > 1;
  }
  printf("  feed 0: %zu messages expected, %zu missing, %zu repeated, %u from another copy, %zu of %zu error "
         "records\n",
         winners.size(), missing, repeated, wrong_copy, next_error, errors.size());
  if (missing) report("feed 0: " + std::to_string(missing) + " expected messages were never emitted");
  if (repeated) report("feed 0: " + std::to_string(repeated) + " messages were emitted more than once");
  if (next_error != errors.size())
    report("feed 0 issued " + std::to_string(next_error) + " of the " + std::to_string(errors.size()) +
           " error records the stimulus calls for");
}

// Print the source of every unit of a range as the block emitted it
void print_sources(Bench &bench, uint64_t first, uint64_t end) {
  std::string text;
  for (auto &record : bench.records)
    if (record.feed() == kFeed && record.kind() == PFH_KIND_MESSAGE && record.sequence() >= first &&
        record.sequence() < end)
      text += " " + std::to_string(record.sequence()) + "/" + std::to_string(record.index()) + ":line" +
              std::to_string(record.source());
  printf("  units %" PRIu64 " to %" PRIu64 " as unit/index:source:%s\n", first, end - 1, text.c_str());
}

void expect_model_source(Bench &bench, uint64_t unit, unsigned index, unsigned line) {
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == unit && r.index() == index && r.source() == line;
      },
      "record of unit " + std::to_string(unit) + " message " + std::to_string(index) + " from line " +
          std::to_string(line));
}

// Send the case's first units on line A, each emitted in order
void send_prefix(Bench &bench, const FeedFormat &format, std::map<Key, Winner> &winners) {
  bench.note("A sends the first units");
  for (unsigned n = 0; n < 3; ++n) send(bench, "prefix" + std::to_string(n), bench.cycle() + 16);
  wait_idle(bench, 300);
  for (unsigned n = 0; n < 3; ++n) expect_frame(winners, format, sent(bench, "prefix" + std::to_string(n)));
}

// Check that a packet's header completed after the error record had left
void expect_after(Bench &bench, const FeedFormat &format, const std::string &name, uint64_t error_cycle) {
  uint64_t header = header_cycle(format, sent(bench, name));
  printf("  %s: header completed at cycle %" PRIu64 ", %" PRId64 " cycles after the error record left\n",
         name.c_str(), header, int64_t(header - error_cycle));
  if (header <= error_cycle)
    bench.fail(name + "'s header completed before the error record left, so the case misses its scenario");
}

// B's X breaks at its first message while stored behind a gap, and A's Z follows its error record
void run_behind(Bench &bench, const std::string &case_name, uint64_t lead) {
  const FeedFormat &format = hdr20_format();
  if (!setup(bench, case_name, format)) return;
  std::map<Key, Winner> winners;
  send_prefix(bench, format, winners);
  const uint64_t u = case_param(bench, "u");
  const uint64_t x_units = case_param(bench, "x_units");
  const uint64_t x_end = u + 2 + x_units;

  // Store X behind the gap [u, u+2), then Y behind X
  bench.note("B sends X, units " + std::to_string(u + 2) + " to " + std::to_string(x_end - 1) +
             ", its first message shorter than its length field");
  send_now(bench, "x");
  const uint32_t held_x = read_held(bench, "after X");
  if (held_x != blocks_of(sent(bench, "x").bytes))
    bench.fail("X was not stored behind the gap, so the case misses its scenario");
  bench.note("A sends Y, units " + std::to_string(x_end) + " and " + std::to_string(x_end + 1));
  send_now(bench, "y");
  if (read_held(bench, "after Y") != held_x + blocks_of(sent(bench, "y").bytes))
    bench.fail("Y was not stored behind X, so the case misses its scenario");

  // Fill the gap, so X and Y drain behind the fill, and start Z once X's error record has left
  bench.note("B fills units " + std::to_string(u) + " and " + std::to_string(u + 1));
  const size_t from = bench.records.size();
  send(bench, "fill", bench.cycle() + 16);
  const size_t error = await_error(bench, from, "X's error record");
  const uint64_t error_cycle = bench.records[error].accept_cycle;
  bench.note("A sends Z, units " + std::to_string(x_end + 2) + " to " + std::to_string(x_end + 5) +
             ", its header due " + std::to_string(lead) + " cycles after X's error record left");
  send_header_at(bench, format, "z", error_cycle, lead);
  wait_idle(bench, 600);
  expect_after(bench, format, "z", error_cycle);

  bench.note("B sends units " + std::to_string(u + 2) + " to " + std::to_string(x_end + 5) + " again");
  for (unsigned n = 0; n < 3; ++n) send(bench, "again" + std::to_string(n), bench.cycle() + 16);
  wait_idle(bench, 0);
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  expect_no_line_drop(bench, kFeed, line_b_of(kFeed));

  // Y was queued behind X and is given back, Z was decided after X had ended
  expect_frame(winners, format, sent(bench, "fill"));
  for (unsigned n = 0; n < 3; ++n) {
    const LineFrame &again = sent(bench, "again" + std::to_string(n));
    if (n < 2) {
      expect_frame(winners, format, again);
    } else {
      expect_messages(winners, format, again, 0, 2);
    }
  }
  expect_frame(winners, format, sent(bench, "z"));
  print_sources(bench, x_end, x_end + 6);
  check_output(bench, format, winners, {{PFH_CAUSE_LEN_PAST_END, u + 2, u + 2, x_units}}, {line_b_of(kFeed)});
  final_checks(bench);
  for (unsigned index = 0; index < 4; ++index) expect_model_source(bench, x_end + 2 + index, index, line_a_of(kFeed));
}

void test_short_end_behind(Bench &bench) { run_behind(bench, "short_end", kNextLead); }
void test_short_end_behind_late(Bench &bench) { run_behind(bench, "short_end", 70); }
void test_short_end_long(Bench &bench) { run_behind(bench, "short_end_long", 20); }

// How A's long packet S breaks, and where the next packet comes from
struct CutCase {
  bool other_line = false;
  bool zero_length = false;
  bool frame_error = false;
};

// A's long packet S breaks at a middle message in cut-through, and the next packet follows its last record
void run_cut(Bench &bench, const CutCase &cut_case) {
  const FeedFormat &format = hdr20_format();
  if (!setup(bench, "short_end_cut", format)) return;
  std::map<Key, Winner> winners;
  send_prefix(bench, format, winners);
  const uint64_t v = case_param(bench, "v");
  const unsigned cut = unsigned(case_param(bench, "cut"));
  const uint64_t s_units = case_param(bench, "s_units");
  const std::string s_name = cut_case.zero_length ? "s_zero" : "s";
  const std::string next = cut_case.other_line ? "next_B" : "next_A";
  const std::string refill = cut_case.other_line ? "_A" : "_B";

  // Expect the fault's own record, and under the frame-error flag only the frame error record for a length past end
  ErrorRecord fault{cut_case.zero_length ? PFH_CAUSE_ZERO_LEN : PFH_CAUSE_LEN_PAST_END, v + cut, v + cut,
                    s_units - cut};
  std::vector<ErrorRecord> errors;
  if (!cut_case.frame_error || cut_case.zero_length) errors.push_back(fault);
  if (cut_case.frame_error) errors.push_back({PFH_CAUSE_FRAME_ERROR, v + cut, v, cut});

  bench.note("A sends S, units " + std::to_string(v) + " to " + std::to_string(v + s_units - 1) + ", message " +
             std::to_string(cut) + (cut_case.zero_length ? " of zero length" : " shorter than its length field") +
             (cut_case.frame_error ? ", with the frame-error flag" : ""));
  const size_t from = bench.records.size();
  send(bench, s_name, bench.cycle() + 16, cut_case.frame_error);
  const size_t last = cut_case.frame_error
                          ? await_error(bench, from, "S's frame error record", PFH_CAUSE_FRAME_ERROR)
                          : await_error(bench, from, "S's error record");
  const uint64_t error_cycle = bench.records[last].accept_cycle;
  bench.note(std::string(cut_case.other_line ? "B" : "A") + " sends units " + std::to_string(v + s_units) + " to " +
             std::to_string(v + s_units + 3) + ", its header due " + std::to_string(kNextLead) +
             " cycles after S's last error record left");
  send_header_at(bench, format, next, error_cycle, kNextLead);
  wait_idle(bench, 600);

  // Check that S was emitted in cut-through
  const LineFrame s = sent(bench, s_name);
  auto span = record_span(bench, kFeed, v, v + cut);
  printf("  S: first beat at cycle %" PRIu64 ", last beat at %" PRIu64 ", first record valid at %" PRIu64 "\n",
         s.beat_cycles.front(), s.beat_cycles.back(), span.first);
  if (span.first >= s.beat_cycles.back())
    bench.fail("S was not emitted in cut-through, so the case misses its scenario");
  expect_after(bench, format, next, error_cycle);

  bench.note(std::string(cut_case.other_line ? "A" : "B") + " sends units " + std::to_string(v + cut) + " to " +
             std::to_string(v + s_units + 3) + " again");
  send(bench, "again0" + refill, bench.cycle() + 16);
  send(bench, "again1" + refill, bench.cycle() + 16);
  wait_idle(bench, 0);
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_b_of(kFeed));
  if (!cut_case.frame_error) {
    expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  } else if (uint64_t dropped = bench.read64(PFH_REG_SRC_CNT_LO(line_a_of(kFeed), PFH_CNT_DROPPED))) {
    bench.fail("line A dropped " + std::to_string(dropped) + " frames for lack of FIFO room");
  }

  // S releases its first messages, the other line's copies fill the rest, and the next packet stands
  expect_messages(winners, format, s, 0, cut);
  expect_frame(winners, format, sent(bench, "again0" + refill));
  expect_messages(winners, format, sent(bench, "again1" + refill), 0, unsigned(s_units - cut - 5));
  expect_frame(winners, format, sent(bench, next));
  print_sources(bench, v + cut, v + s_units + 4);
  check_output(bench, format, winners, errors, std::vector<unsigned>(errors.size(), line_a_of(kFeed)));
  final_checks(bench);
  const unsigned next_line = cut_case.other_line ? line_b_of(kFeed) : line_a_of(kFeed);
  for (unsigned index = 0; index < 4; ++index) expect_model_source(bench, v + s_units + index, index, next_line);
}

void test_short_end_cut_same(Bench &bench) { run_cut(bench, {false, false, false}); }
void test_short_end_cut_other(Bench &bench) { run_cut(bench, {true, false, false}); }
void test_short_end_cut_zero(Bench &bench) { run_cut(bench, {true, true, false}); }
void test_short_end_cut_error(Bench &bench) { run_cut(bench, {true, false, true}); }

// A's packet S, emitted in cut-through in direct mode, has a zero length in its second message and the
// frame-error flag on its last beat, and B sends S again once S has ended
void test_short_end_zero_error(Bench &bench) {
  const FeedFormat &format = hdr20_format();
  if (!setup(bench, "short_end_zero", format)) return;
  std::map<Key, Winner> winners;
  send_prefix(bench, format, winners);
  const uint64_t v = case_param(bench, "v");
  const unsigned cut = unsigned(case_param(bench, "cut"));
  const uint64_t s_units = case_param(bench, "s_units");

  bench.note("A sends S, units " + std::to_string(v) + " to " + std::to_string(v + s_units - 1) + ", message " +
             std::to_string(cut) + " of zero length, with the frame-error flag");
  const size_t from = bench.records.size();
  send(bench, "s", bench.cycle() + 16, true);
  await_error(bench, from, "S's zero length record", PFH_CAUSE_ZERO_LEN);
  wait_idle(bench, 600);

  // Check that S was emitted in cut-through
  const LineFrame s = sent(bench, "s");
  auto span = record_span(bench, kFeed, v, v + cut);
  printf("  S: first beat at cycle %" PRIu64 ", last beat at %" PRIu64 ", first record valid at %" PRIu64 "\n",
         s.beat_cycles.front(), s.beat_cycles.back(), span.first);
  if (span.first >= s.beat_cycles.back())
    bench.fail("S was not emitted in cut-through, so the case misses its scenario");

  bench.note("B sends units " + std::to_string(v) + " to " + std::to_string(v + s_units - 1) + " again");
  send(bench, "again", bench.cycle() + 16);
  wait_idle(bench, 0);
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  expect_no_line_drop(bench, kFeed, line_b_of(kFeed));

  // Expect S's released messages, the zero length record giving the rest back, then the frame error record
  // naming what S released, and B's copy of the rest
  expect_messages(winners, format, s, 0, cut);
  expect_messages(winners, format, sent(bench, "again"), cut, unsigned(s_units));
  const std::vector<ErrorRecord> errors = {{PFH_CAUSE_ZERO_LEN, v + cut, v + cut, s_units - cut},
                                           {PFH_CAUSE_FRAME_ERROR, v + cut, v, cut}};
  check_output(bench, format, winners, errors, {line_a_of(kFeed), line_a_of(kFeed)});

  // Check the place of S's error records and the frame-error flag
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  std::vector<const Record *> feed_records;
  for (auto &record : bench.records)
    if (record.feed() == kFeed && record.epoch == epoch && record.sequence() >= v) feed_records.push_back(&record);
  const size_t zero_at = cut, frame_error_at = cut + 1;
  auto is_error = [&](size_t at, unsigned cause) {
    return at < feed_records.size() && feed_records[at]->kind() == PFH_KIND_ERROR &&
           feed_records[at]->index() == cause;
  };
  if (feed_records.size() <= frame_error_at) {
    bench.fail("feed 0 issued " + std::to_string(feed_records.size()) + " records from unit " + std::to_string(v) +
               ", fewer than S's message records and its two error records");
  } else if (!is_error(zero_at, PFH_CAUSE_ZERO_LEN) || !is_error(frame_error_at, PFH_CAUSE_FRAME_ERROR)) {
    size_t at = is_error(zero_at, PFH_CAUSE_ZERO_LEN) ? frame_error_at : zero_at;
    bench.fail("feed 0 record " + std::to_string(feed_records[at] - &bench.records[0]) + ": expected S's " +
               std::to_string(cut) + " message records, its zero length record and its frame error record in turn, "
               "got " + feed_records[at]->describe());
  } else if (!(feed_records[frame_error_at]->flags() & PFH_FLAG_FRAME_ERROR)) {
    bench.fail("feed 0 record " + std::to_string(feed_records[frame_error_at] - &bench.records[0]) +
               ": the frame error record lacks the frame-error flag: " + feed_records[frame_error_at]->describe());
  }
  final_checks(bench);
}

// Per-packet numbering: X is given back when it breaks at its first message and stands when it breaks later
void test_short_end_packet(Bench &bench) {
  const FeedFormat &format = *find_format("bin64");
  if (!setup(bench, "short_end_packet", format)) return;
  std::map<Key, Winner> winners;
  std::vector<ErrorRecord> errors;
  std::vector<unsigned> error_sources;
  send_prefix(bench, format, winners);
  std::vector<uint64_t> z_units;
  for (unsigned round = 0; round < 2; ++round) {
    const std::string tag = std::to_string(round);
    const uint64_t u = case_param(bench, "u" + tag);
    const unsigned cut = unsigned(case_param(bench, "cut" + tag));
    bench.note("round " + tag + ": B sends packet " + std::to_string(u + 1) + " breaking at message " +
               std::to_string(cut) + ", stored behind the gap at " + std::to_string(u));
    send_now(bench, "x" + tag);
    const uint32_t held_x = read_held(bench, "after X");
    if (held_x != blocks_of(sent(bench, "x" + tag).bytes))
      bench.fail("X was not stored behind the gap, so the case misses its scenario");
    bench.note("A sends packet " + std::to_string(u + 2));
    send_now(bench, "y" + tag);
    if (read_held(bench, "after Y") != held_x + blocks_of(sent(bench, "y" + tag).bytes))
      bench.fail("Y was not stored behind X, so the case misses its scenario");

    bench.note("B fills packet " + std::to_string(u) + ", then A sends packet " + std::to_string(u + 3) +
               " after X's error record");
    const size_t from = bench.records.size();
    send(bench, "fill" + tag, bench.cycle() + 16);
    const size_t error = await_error(bench, from, "X's error record");
    const uint64_t error_cycle = bench.records[error].accept_cycle;
    send_header_at(bench, format, "z" + tag, error_cycle, kNextLead);
    wait_idle(bench, 600);
    expect_after(bench, format, "z" + tag, error_cycle);
    bench.note("B sends packets " + std::to_string(u + 1) + " to " + std::to_string(u + 3) + " again");
    for (unsigned n = 0; n < 3; ++n) send(bench, "again" + tag + "_" + std::to_string(n), bench.cycle() + 16);
    wait_idle(bench, 600);

    // A packet that released nothing is given back with Y behind it, one that released messages stands
    expect_frame(winners, format, sent(bench, "fill" + tag));
    if (cut == 0) {
      expect_frame(winners, format, sent(bench, "again" + tag + "_0"));
      expect_frame(winners, format, sent(bench, "again" + tag + "_1"));
      errors.push_back({PFH_CAUSE_LEN_PAST_END, u + 1, u + 1, 1});
    } else {
      expect_messages(winners, format, sent(bench, "x" + tag), 0, cut);
      expect_frame(winners, format, sent(bench, "y" + tag));
      errors.push_back({PFH_CAUSE_LEN_PAST_END, u + 1, u + 2, 0});
    }
    error_sources.push_back(line_b_of(kFeed));
    expect_frame(winners, format, sent(bench, "z" + tag));
    z_units.push_back(u + 3);
    print_sources(bench, u + 1, u + 4);
  }
  bench.drain(2000, 400000);
  expect_no_line_drop(bench, kFeed, line_a_of(kFeed));
  expect_no_line_drop(bench, kFeed, line_b_of(kFeed));
  check_output(bench, format, winners, errors, error_sources);
  final_checks(bench);
  for (uint64_t unit : z_units)
    for (unsigned index = 0; index < 4; ++index) expect_model_source(bench, unit, index, line_a_of(kFeed));
}

}  // namespace

const std::vector<TestEntry> &short_end_tests() {
  static const std::vector<TestEntry> tests = {
      {"short_end_behind", test_short_end_behind},
      {"short_end_behind_late", test_short_end_behind_late},
      {"short_end_long", test_short_end_long},
      {"short_end_cut_same", test_short_end_cut_same},
      {"short_end_cut_other", test_short_end_cut_other},
      {"short_end_cut_zero", test_short_end_cut_zero},
      {"short_end_cut_error", test_short_end_cut_error},
      {"short_end_packet", test_short_end_packet},
      {"short_end_zero_error", test_short_end_zero_error},
  };
  return tests;
}
