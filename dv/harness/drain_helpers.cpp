// Helpers for tests of fills behind a drain

#include "drain_helpers.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <sstream>

#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace drain {

unsigned line_a_of(unsigned feed) { return 2 * feed; }
unsigned line_b_of(unsigned feed) { return 2 * feed + 1; }

uint32_t payload_length(const std::vector<uint8_t> &bytes) { return parse_frame(bytes).payload_length; }

std::vector<uint64_t> units_of(const FeedFormat &format, const std::vector<uint8_t> &bytes) {
  ParsedFrame parsed = parse_frame(bytes);
  std::vector<uint8_t> payload(bytes.begin() + parsed.payload_offset,
                               bytes.begin() + parsed.payload_offset + parsed.payload_length);
  PayloadView view = view_payload(format, payload);
  std::vector<uint64_t> units;
  for (unsigned i = 0; i < view.message_offset.size(); ++i) units.push_back(view.sequence + i);
  return units;
}

// Store blocks that a packet takes when it is stored as one run
unsigned blocks_of(const std::vector<uint8_t> &bytes) { return (32 + payload_length(bytes) + 63) / 64; }

// Cycle at which a logged frame's header completed at the port
uint64_t header_cycle(const FeedFormat &format, const LineFrame &frame) {
  size_t byte = parse_frame(frame.bytes).payload_offset + format.hdr_len - 1;
  return frame.beat_cycles.at(byte / 8);
}

const LineFrame *logged_frame(const Bench &bench, const FeedFormat &format, unsigned line, uint64_t unit) {
  for (auto &frame : bench.log.frames) {
    if (frame.line != line || frame.beat_cycles.empty()) continue;
    const std::vector<uint64_t> units = units_of(format, frame.bytes);
    if (!units.empty() && units.front() == unit) return &frame;
  }
  return nullptr;
}

// Load the case's programs and feeds, write the extra feed registers, then enable
bool setup_feeds(Bench &bench, uint32_t ctrl, uint32_t hold, uint32_t abandon,
                 const std::vector<std::pair<uint32_t, uint32_t>> &extra) {
  bool good = true;
  for (auto &entry : bench.case_formats) {
    const FeedFormat *format = find_format(entry.second);
    if (!bench.programs.count(format->name)) {
      MicroProgram program;
      std::string error;
      if (!assemble_microcode(bench.source_root + "/dv/tests/cases/" + format->microcode, program, error)) {
        bench.fail(error);
        return false;
      }
      bench.programs[format->name] = program;
    }
    good &= bench.load_microcode(entry.first, bench.programs[format->name]);
    good &= bench.configure_feed(entry.first, *format, ctrl, case_param(bench, "first_seq"), hold, abandon);
  }
  for (auto &write : extra) {
    if (bench.write(write.first, write.second) == PFH_RESP_OKAY) continue;
    bench.fail("write of " + std::to_string(write.second) + " to feed register " + std::to_string(write.first) +
               " refused");
    good = false;
  }
  good &= bench.program_match(bench.case_match);
  for (auto &entry : bench.case_formats) good &= bench.enable_feed(entry.first, true);

  // Give the recovery server its copies
  for (auto &entry : bench.case_feeds) {
    std::vector<std::vector<uint8_t>> payloads;
    for (auto &frame : entry.second) {
      ParsedFrame parsed = parse_frame(frame.bytes);
      if (parsed.udp)
        payloads.emplace_back(frame.bytes.begin() + parsed.payload_offset,
                              frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    }
    bench.server.add_feed(entry.first, *find_format(bench.case_formats[entry.first]), payloads);
  }
  printf("  feeds enabled at cycle %" PRIu64 ", hold %u, abandon %u, %zu extra register writes\n", bench.cycle(),
         hold, abandon, extra.size());
  return good;
}

bool lines_idle(const Bench &bench) {
  for (auto &mac : bench.macs)
    if (!mac->idle()) return false;
  return true;
}

void expect_no_line_drop(Bench &bench, unsigned feed, unsigned line) {
  uint64_t dropped = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
  uint64_t malformed = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_MALFORMED));
  printf("  line %u: %" PRIu64 " dropped, %" PRIu64 " malformed, %" PRIu64 " overrun cycles\n", line, dropped,
         malformed, bench.macs[line]->overrun_cycles);
  if (dropped)
    bench.fail("feed " + std::to_string(feed) + " line " + std::to_string(line) + " dropped " +
               std::to_string(dropped) + " frames for lack of FIFO room");
  if (malformed) bench.fail("line " + std::to_string(line) + " counted malformed frames");
  if (bench.macs[line]->overrun_cycles)
    bench.fail("s_line_tready was low with a beat waiting on line " + std::to_string(line));
}



// Every delivered unit leaves exactly once, live units in order, with the
// flags and gap records the stimulus calls for
void check_units(Bench &bench, unsigned feed, const Expected &expected) {
  const std::string name = "feed " + std::to_string(feed) + " ";
  std::map<uint64_t, unsigned> seen;
  uint64_t last_unit = 0;
  bool have = false;
  unsigned reports = 0;
  size_t next_gap = 0;
  auto report = [&](const std::string &text) {
    if (reports++ < 6) bench.fail(text);
  };
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  size_t next_error = 0;
  const size_t end = std::min(expected.end_record, bench.records.size());
  for (size_t n = expected.first_record; n < end; ++n) {
    const Record &record = bench.records[n];
    if (record.feed() != feed || record.epoch != epoch) continue;
    if (record.kind() == PFH_KIND_ERROR && next_error < expected.errors.size()) {
      const ErrorRecord &error = expected.errors[next_error];
      if (record.index() == error.cause && record.sequence() == error.sequence &&
          record.field64(PFH_REC_BODY) == error.first && record.field64(PFH_REC_BODY + 8) == error.count) {
        ++next_error;
        continue;
      }
    }
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
      uint64_t first = record.field64(PFH_REC_BODY), count = record.field64(PFH_REC_BODY + 8);
      bool wanted = next_gap < expected.gaps.size() && expected.gaps[next_gap].kind == record.kind() &&
                    expected.gaps[next_gap].cause == record.index() && expected.gaps[next_gap].first == first &&
                    expected.gaps[next_gap].count == count;
      if (wanted) {
        ++next_gap;
        continue;
      }
      bool names_delivered = false;
      for (uint64_t unit = first; unit < first + count; ++unit) names_delivered |= expected.delivered.count(unit) > 0;
      report(name + (names_delivered ? "gap record covers units that a line delivered: "
                                     : "issued a gap record the stimulus does not call for: ") +
             record.describe());
      continue;
    }
    if (record.kind() != PFH_KIND_MESSAGE) {
      report(name + "emitted a record other than a message or gap record: " + record.describe());
      continue;
    }
    uint64_t unit = record.sequence();
    ++seen[unit];
    bool out_of_order = record.flags() & PFH_FLAG_OUT_OF_ORDER;
    bool recovered = record.flags() & PFH_FLAG_RECOVERED;
    if (out_of_order != (expected.out_of_order.count(unit) > 0))
      report(name + "out-of-order flag " + (out_of_order ? "set" : "clear") + " on unit " + std::to_string(unit) +
             ": " + record.describe());
    if (recovered != (expected.recovered.count(unit) > 0))
      report(name + "recovered flag " + (recovered ? "set" : "clear") + " on unit " + std::to_string(unit) + ": " +
             record.describe());
    if (out_of_order) continue;
    if (have && unit <= last_unit) report(name + "emitted a live unit out of order: " + record.describe());
    last_unit = unit;
    have = true;
  }
  if (next_gap != expected.gaps.size())
    report(name + "issued " + std::to_string(next_gap) + " of the " + std::to_string(expected.gaps.size()) +
           " gap records the stimulus calls for");
  if (next_error != expected.errors.size())
    report(name + "issued " + std::to_string(next_error) + " of the " + std::to_string(expected.errors.size()) +
           " error records the stimulus calls for");
  size_t missing = 0, repeated = 0, extra = 0;
  for (uint64_t unit : expected.delivered) {
    auto found = seen.find(unit);
    missing += found == seen.end();
    repeated += found != seen.end() && found->second > 1;
  }
  for (auto &entry : seen) extra += expected.delivered.count(entry.first) == 0;
  printf("  %s%zu units delivered, %zu missing, %zu repeated, %zu not delivered, %zu of %zu gap records\n",
         name.c_str(), expected.delivered.size(), missing, repeated, extra, next_gap, expected.gaps.size());
  if (missing) report(name + std::to_string(missing) + " messages a line delivered were never emitted");
  if (repeated) report(name + "emitted " + std::to_string(repeated) + " messages more than once");
  if (extra) report(name + "emitted " + std::to_string(extra) + " units that no line delivered");
}

// Units of every frame the lines of a feed sent since the last reset
void add_line_units(Bench &bench, unsigned feed, const FeedFormat &format, Expected &expected) {
  const uint64_t since = bench.log.reset_high_cycles.empty() ? 0 : bench.log.reset_high_cycles.back();
  for (auto &frame : bench.log.frames)
    if ((frame.line == line_a_of(feed) || frame.line == line_b_of(feed)) && frame.beat_cycles.front() >= since)
      for (uint64_t unit : units_of(format, frame.bytes)) expected.delivered.insert(unit);
}

// First and last cycle at which message records of a unit range were valid and accepted
std::pair<uint64_t, uint64_t> record_span(const Bench &bench, unsigned feed, uint64_t first, uint64_t end) {
  uint64_t from = UINT64_MAX, to = 0;
  for (auto &record : bench.records) {
    if (record.feed() != feed || record.kind() != PFH_KIND_MESSAGE || record.sequence() < first ||
        record.sequence() >= end)
      continue;
    from = std::min(from, record.valid_cycle);
    to = std::max(to, record.accept_cycle);
  }
  return {from, to};
}


uint32_t read_held(Bench &bench, const std::string &when, unsigned feed) {
  uint32_t held = bench.read(PFH_REG_HELD(feed)) & 0x1FFF;
  printf("  HELD reads %u blocks %s at cycle %" PRIu64 "\n", held, when.c_str(), bench.cycle());
  return held;
}

void expect_held(Bench &bench, uint32_t seen, uint32_t expected, const std::string &what) {
  if (seen != expected)
    bench.fail("HELD reads " + std::to_string(seen) + " blocks " + what + ", expected " + std::to_string(expected));
}

// Send pcap frames [first, end) of one line, at line rate from the next cycles
void send_frames(Bench &bench, unsigned line, unsigned first, unsigned end, const std::set<unsigned> &lose) {
  MacSettings mac;
  mac.gbps = line_gbps(bench);
  mac.lose = lose;
  bench.macs[line]->load(bench.case_lines.at(line), mac, bench.cycle() + 16, first, end);
}

void wait_idle(Bench &bench, uint64_t extra) {
  bench.run_until([&] { return lines_idle(bench); }, 100000, "the lines to finish");
  bench.run(extra);
}

// Fills of the oldest gap during a drain, seen through HELD while the record

// Hold a run behind a frame lost on both lines, start its drain and stall the output
// Stall the record output once the first gap record of this epoch has left
void stall_after_gap_record(Bench &bench, uint64_t limit, const std::string &what) {
  const unsigned epoch = unsigned(bench.log.reset_low_cycles.size());
  bench.run_until(
      [&] {
        for (auto &record : bench.records)
          if (record.kind() == PFH_KIND_GAP && record.epoch == epoch) {
            bench.sink_ready = 0.0;
            return true;
          }
        return false;
      },
      limit, what);
}

// Read HELD twice, 300 cycles apart, and fail if it moves with the output stalled
uint32_t read_held_still(Bench &bench) {
  const uint32_t held = read_held(bench, "with the output stalled");
  bench.run(300);
  if (read_held(bench, "300 cycles later") != held)
    bench.fail("HELD still moves with the record output stalled, so the case misses its scenario");
  return held;
}

uint32_t stall_drain(Bench &bench, const StallSetup &setup) {
  const unsigned line_a = line_a_of(0), line_b = line_b_of(0);
  const bool publish = setup.ctrl & PFH_FEED_CTRL_PUBLISH;
  const unsigned lost = setup.lost, fill = setup.fill;
  const uint32_t abandon = setup.abandon;
  bench.note(std::string("configuring, ") + (publish ? "publish-through" : "stall policy") +
             (setup.answer_requests ? ", recovery answers" : ", no recovery answers"));
  if (!setup_feeds(bench, setup.ctrl, setup.hold, abandon, setup.extra))
    bench.abort_test("configuration refused");
  bench.server.settings.enabled = setup.answer_requests;
  bench.note("sending frames 0 to " + std::to_string(fill - 1) + " on both lines, both losing frame " +
             std::to_string(lost));
  send_frames(bench, line_a, 0, fill, {lost});
  bench.macs[line_b]->load(bench.case_lines.at(line_b), setup.lagging, bench.cycle() + 16, 0, fill);
  wait_idle(bench, 200);
  expect_held(bench, read_held(bench, "behind the gap"), setup.held_run, "behind the gap");

  // Stall once the gap record has left, so the drain stays under way
  bench.note("stalling the record output after the gap record");
  stall_after_gap_record(bench, uint64_t(abandon) + 2000, "the gap record");
  bench.run(500);
  const uint32_t held = read_held_still(bench);
  if (held == 0)
    bench.abort_test("the held run left the store before the output stalled, so the case misses its scenario");
  return held;
}

}  // namespace drain
