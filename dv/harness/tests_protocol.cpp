// Protocol model counterexample tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <vector>

#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr unsigned kLineA = 0;
constexpr unsigned kLineB = 1;
constexpr unsigned kSourceNone = 0xF;

void expect_value(Bench &bench, const std::string &what, uint64_t seen, uint64_t expected) {
  printf("  %s: %" PRIu64 ", expected %" PRIu64 "\n", what.c_str(), seen, expected);
  if (seen != expected) bench.fail(what + " reads " + std::to_string(seen) + ", expected " + std::to_string(expected));
}

// Start the planned lines
uint64_t start_planned(Bench &bench) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    if (line.first == kLineB) mac.skew_cycles = case_param(bench, "b_skew_cycles");
    settings[line.first] = mac;
  }
  bench.note("sending frames");
  uint64_t start = bench.cycle() + 16;
  bench.start_lines(settings);
  return start;
}

}  // namespace

// Recovered split into the last table entry
void test_split_give_back(Bench &bench) {
  bench.reset();
  if (!bench.load_case("split_give_back")) return;
  bench.note("configuring");
  if (!bench.standard_setup(PFH_FEED_CTRL_PUBLISH, 1500, 20000)) return;
  bench.server.settings.enabled = false;
  const uint64_t unit = case_param(bench, "split_unit");
  const uint64_t start = start_planned(bench);

  // Check the table before the split
  const uint64_t recovered_cycle = start + case_param(bench, "recovered_cycle");
  bench.run_until([&] { return bench.cycle() >= recovered_cycle - 300; }, recovered_cycle, "the recovered copy");
  uint32_t state = bench.read(PFH_REG_STATE(0));
  unsigned published = 0;
  for (auto &record : bench.records) published += record.kind() == PFH_KIND_GAP;
  printf("  before the split: %u open gaps, %u gap records\n", PFH_STATE_OPEN_GAPS(state), published);
  if (PFH_STATE_OPEN_GAPS(state) != 15 || published != 15)
    bench.fail("the feed does not have 15 published gaps, so the case misses its scenario");

  // Return a broken copy of the unit
  const FeedFormat &format = *bench.feeds.at(0).format;
  std::vector<uint8_t> broken;
  for (auto &frame : bench.case_feeds.at(0)) {
    std::vector<uint8_t> payload = payload_of(frame.bytes);
    if (view_payload(format, payload).sequence == unit) broken = payload;
  }
  if (broken.empty()) bench.abort_test("no copy of unit " + std::to_string(unit));
  broken[format.hdr_len + format.len_offset] = 120;
  bench.server.queue_packet(0, broken, recovered_cycle, false);
  bench.note("recovered copy of unit " + std::to_string(unit) + " queued");

  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  uint64_t recovered_end = bench.log.recovered.empty() ? 0 : bench.log.recovered.back().beat_cycles.back();
  bench.run_until([&] { return bench.cycle() >= recovered_cycle + 20000; }, 40000, "the abandon deadlines");
  bench.drain(4000, 400000);

  // Check the records after the error
  const Record *error = nullptr, *after = nullptr;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    if (!error && record.kind() == PFH_KIND_ERROR) error = &record;
    else if (error && !after && record.kind() != PFH_KIND_MESSAGE) after = &record;
  }
  if (!error) {
    bench.fail("no error record of the broken recovered copy");
  } else {
    printf("  error record: %s\n", error->describe().c_str());
    if (error->source() != PFH_SOURCE_RECOVERY || error->index() != PFH_CAUSE_LEN_PAST_END ||
        error->sequence() != unit || error->field64(PFH_REC_BODY) != unit || error->field64(PFH_REC_BODY + 8) != 1)
      bench.fail("the error record does not give back unit " + std::to_string(unit) + " from the recovery input");
  }
  if (!after) {
    bench.fail("no record follows the error record of the broken copy");
  } else {
    printf("  next inserted record: %s\n", after->describe().c_str());
    if (after->kind() != PFH_KIND_ABANDON || after->index() != PFH_CAUSE_TABLE_FULL || after->sequence() != unit ||
        after->field64(PFH_REC_BODY) != unit || after->field64(PFH_REC_BODY + 8) != 1 ||
        after->source() != kSourceNone)
      bench.fail("the record after the error record is not an abandoned-gap record of cause gap table full for unit " +
                 std::to_string(unit));
  }

  // Check requests, late copies and fills
  for (auto &request : bench.log.requests)
    if (request.cycle > recovered_end && request.first <= unit && unit < request.first + request.count)
      bench.fail("recovery request for units " + std::to_string(request.first) + " to " +
                 std::to_string(request.first + request.count - 1) + " after the give-up");
  for (uint64_t neighbour : {unit - 1, unit, unit + 1}) {
    unsigned from_b = 0, other = 0;
    for (auto &record : bench.records) {
      if (record.feed() != 0 || record.kind() != PFH_KIND_MESSAGE || record.sequence() != neighbour) continue;
      bool out_of_order = record.flags() & PFH_FLAG_OUT_OF_ORDER;
      (record.source() == kLineB && out_of_order ? from_b : other)++;
    }
    unsigned want = neighbour == unit ? 0 : 1;
    if (from_b != want || other)
      bench.fail("unit " + std::to_string(neighbour) + " left " + std::to_string(from_b) +
                 " times out of order from B and " + std::to_string(other) + " times otherwise, expected " +
                 std::to_string(want) + " and 0");
  }
  unsigned gap_records = 0;
  for (auto &record : bench.records)
    gap_records += record.feed() == 0 && (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON);
  expect_value(bench, "feed 0 late counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_LATE)), 1);
  expect_value(bench, "line B late counter", bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_LATE)), 1);
  expect_value(bench, "gap and abandoned-gap records", gap_records, 15 + 14 + 1);
  expect_value(bench, "feed 0 gaps counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_GAPS)), gap_records);
  final_checks(bench);
}

// Copy beyond a pending session's held units
void test_session_copy_trim(Bench &bench) {
  bench.reset();
  if (!bench.load_case("session_copy_trim")) return;
  bench.note("configuring");
  const uint32_t hold = 3000;
  if (!bench.standard_setup(0, hold, 30000)) return;
  bench.server.settings.enabled = false;
  const uint64_t start = start_planned(bench);

  // Read during the pending change
  const uint64_t read_cycle = start + case_param(bench, "read_cycle");
  bench.run_until([&] { return bench.cycle() >= read_cycle; }, read_cycle, "the read point");
  const FeedFormat &format = *bench.feeds.at(0).format;
  uint32_t expected_held = 0;
  for (auto &frame : bench.log.frames) {
    std::vector<uint8_t> payload = payload_of(frame.bytes);
    PayloadView view = view_payload(format, payload);
    bool held_old = view.session == 7 && view.sequence > 4;
    bool stored_new = view.session == 9 && (frame.line == kLineA ? view.sequence == 1 : view.count == 4);
    if (held_old && frame.line == kLineA) expected_held += (32 + uint32_t(payload.size()) + 63) / 64;
    if (stored_new) expected_held += (32 + uint32_t(payload.size()) + 63) / 64;
  }
  unsigned session_records = 0;
  for (auto &record : bench.records) session_records += record.kind() == PFH_KIND_SESSION;
  if (bench.log.frames.size() != 9 || session_records)
    bench.fail("the read does not fall while the change is pending with every early frame sent, so the case "
               "misses its scenario");
  expect_value(bench, "HELD during the change", bench.read(PFH_REG_HELD(0)) & 0x1FFF, expected_held);
  expect_value(bench, "line A duplicates", bench.read64(PFH_REG_SRC_CNT_LO(kLineA, PFH_CNT_DUPLICATES)), 1);
  expect_value(bench, "line B duplicates", bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES)), 3);

  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(4000, 400000);

  // Check the record order
  struct Expected {
    unsigned kind;
    uint64_t sequence;
    unsigned source;
  };
  std::vector<Expected> expected = {{PFH_KIND_MESSAGE, 1, kLineA}, {PFH_KIND_MESSAGE, 2, kLineA},
                                    {PFH_KIND_GAP, 3, kSourceNone}};
  for (uint64_t unit = 5; unit <= 8; ++unit) expected.push_back({PFH_KIND_MESSAGE, unit, kLineA});
  expected.push_back({PFH_KIND_SESSION, 1, kSourceNone});
  for (uint64_t unit = 1; unit <= 10; ++unit)
    expected.push_back({PFH_KIND_MESSAGE, unit, unit == 3 || unit == 4 ? kLineB : kLineA});
  std::vector<const Record *> seen;
  for (auto &record : bench.records)
    if (record.feed() == 0) seen.push_back(&record);
  for (size_t i = 0; i < std::max(seen.size(), expected.size()); ++i) {
    if (i >= seen.size() || i >= expected.size()) {
      bench.fail("feed 0 has " + std::to_string(seen.size()) + " records, expected " + std::to_string(expected.size()));
      break;
    }
    const Record &record = *seen[i];
    const Expected &want = expected[i];
    printf("  record %zu: %s\n", i, record.describe().c_str());
    if (record.kind() != want.kind || record.sequence() != want.sequence || record.source() != want.source) {
      bench.fail("record " + std::to_string(i) + " should be kind " + std::to_string(want.kind) + " unit " +
                 std::to_string(want.sequence) + " from source " + std::to_string(want.source));
      break;
    }
    if (record.kind() == PFH_KIND_GAP &&
        (record.index() != PFH_CAUSE_SESSION || record.field64(PFH_REC_BODY + 8) != 2))
      bench.fail("the old session's gap is not declared for two units with cause session change");
    if (record.kind() == PFH_KIND_SESSION && (record.field64(PFH_REC_BODY) != 7 || record.field64(PFH_REC_BODY + 8) != 9))
      bench.fail("the session record does not name sessions 7 and 9");
  }
  final_checks(bench);
}

// Out-of-order emit discarded behind a short one while the table is full
void test_table_give_back_behind(Bench &bench) {
  bench.reset();
  if (!bench.load_case("table_give_back_behind")) return;
  bench.note("configuring");
  if (!bench.standard_setup(PFH_FEED_CTRL_PUBLISH, 1500, 20000)) return;
  bench.server.settings.enabled = false;
  const uint64_t late_cycle = case_param(bench, "late_cycle");
  const uint64_t broken = case_param(bench, "broken_first");
  const uint64_t cut = broken + case_param(bench, "broken_count") - 1;
  const uint64_t behind = case_param(bench, "behind_first");
  const uint64_t rest = case_param(bench, "rest_first");
  const uint64_t start = start_planned(bench);

  // Check the table before the late copies
  bench.run_until([&] { return bench.cycle() >= start + late_cycle - 300; }, late_cycle + 1000, "the late copy");
  uint32_t state = bench.read(PFH_REG_STATE(0));
  printf("  before the late copies: %u open gaps\n", PFH_STATE_OPEN_GAPS(state));
  if (PFH_STATE_OPEN_GAPS(state) != 16) bench.fail("the gap table does not hold 16 gaps, so the case misses its scenario");

  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  uint64_t broken_end = 0;
  for (auto &frame : bench.log.frames)
    if (frame.line == kLineA && frame.beat_cycles.front() >= start + late_cycle - 16) broken_end = frame.beat_cycles.back();
  bench.run_until([&] { return bench.cycle() >= start + late_cycle + 20000; }, 40000, "the abandon deadlines");
  bench.drain(4000, 400000);

  // Check the records after the error
  const Record *error = nullptr;
  std::vector<const Record *> after;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    if (!error && record.kind() == PFH_KIND_ERROR) error = &record;
    else if (error && after.size() < 2 && record.kind() != PFH_KIND_MESSAGE) after.push_back(&record);
  }
  if (!error || error->source() != kLineA || error->index() != PFH_CAUSE_LEN_PAST_END || error->sequence() != cut ||
      error->field64(PFH_REC_BODY) != cut || error->field64(PFH_REC_BODY + 8) != 1)
    bench.fail("no error record of A's copy giving back unit " + std::to_string(cut));
  const uint64_t given[2][2] = {{cut, 1}, {behind, rest - behind}};
  for (unsigned i = 0; i < 2; ++i) {
    if (i >= after.size()) {
      bench.fail("fewer than two inserted records follow the error record");
      break;
    }
    printf("  inserted record %u after the error: %s\n", i, after[i]->describe().c_str());
    if (after[i]->kind() != PFH_KIND_ABANDON || after[i]->index() != PFH_CAUSE_TABLE_FULL ||
        after[i]->field64(PFH_REC_BODY) != given[i][0] || after[i]->field64(PFH_REC_BODY + 8) != given[i][1])
      bench.fail("inserted record " + std::to_string(i) + " is not an abandoned-gap record of cause gap table full for " +
                 std::to_string(given[i][1]) + " units from " + std::to_string(given[i][0]));
  }

  // Check the units of the last gap
  std::map<uint64_t, unsigned> from_a, from_b;
  for (auto &record : bench.records) {
    if (record.feed() != 0 || record.kind() != PFH_KIND_MESSAGE || record.sequence() < behind || record.sequence() > cut)
      continue;
    if (!(record.flags() & PFH_FLAG_OUT_OF_ORDER)) bench.fail("unit of the published gap left in order: " + record.describe());
    (record.source() == kLineA ? from_a : from_b)[record.sequence()]++;
  }
  for (uint64_t unit = behind; unit <= cut; ++unit) {
    unsigned want_a = unit >= broken && unit < cut ? 1 : 0, want_b = unit >= rest && unit < broken ? 1 : 0;
    if (from_a[unit] != want_a || from_b[unit] != want_b) {
      bench.fail("unit " + std::to_string(unit) + " left " + std::to_string(from_a[unit]) + " times from A and " +
                 std::to_string(from_b[unit]) + " from B, expected " + std::to_string(want_a) + " and " +
                 std::to_string(want_b) + (unit < rest ? ", so B's first copy was not discarded behind A's" : ""));
      break;
    }
  }

  // Check requests and counters
  for (auto &request : bench.log.requests) {
    bool names_cut = request.first <= cut && cut < request.first + request.count;
    bool names_behind = request.first < rest && behind < request.first + request.count;
    if (request.cycle > broken_end && (names_cut || names_behind))
      bench.fail("recovery request for units " + std::to_string(request.first) + " to " +
                 std::to_string(request.first + request.count - 1) + " after the give-up");
  }
  unsigned gap_records = 0;
  for (auto &record : bench.records)
    gap_records += record.feed() == 0 && (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON);
  expect_value(bench, "feed 0 late counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_LATE)), 2);
  expect_value(bench, "line B late counter", bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_LATE)), 2);
  expect_value(bench, "gap and abandoned-gap records", gap_records, 16 + 15 + 2);
  expect_value(bench, "feed 0 gaps counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_GAPS)), gap_records);
  final_checks(bench);
}
