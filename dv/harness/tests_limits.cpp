// Deadline, step limit and reset pulse tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>

#include "Vpfh_top.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

// Slack the specification gives a decision after its trigger and a deadline after it falls due
constexpr uint64_t kDecisionSlack = 64;
constexpr uint64_t kDeadlineSlack = 64;

// Latency target, used as the way from an inserted record's action to m_rec_tvalid
constexpr uint64_t kRecordPath = 40;

constexpr uint32_t kQuotaHold = 4000;
constexpr uint32_t kQuotaAbandon = 9000;
constexpr uint32_t kQuotaBlocks = 60;
constexpr uint32_t kQuotaHighWater = 20;

double line_gbps(const Bench &bench) { return bench.shape.lines == 8 ? 25.0 : 10.0; }

uint64_t case_param(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + name + " is missing");
  return strtoull(found->second.c_str(), nullptr, 0);
}

void expect_equal(Bench &bench, const std::string &what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  char text[96];
  snprintf(text, sizeof text, " reads 0x%" PRIx64 ", expected 0x%" PRIx64, seen, expected);
  bench.fail(what + text);
}

// Payload view of a logged line frame, or an empty view when it holds no UDP payload
PayloadView view_of(const FeedFormat &format, const LineFrame &frame, uint32_t *payload_length = nullptr) {
  ParsedFrame parsed = parse_frame(frame.bytes);
  if (!parsed.udp) return PayloadView();
  if (payload_length) *payload_length = parsed.payload_length;
  std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                               frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
  return view_payload(format, payload);
}

// First cycle of every recovery request's beat 0 on m_req, sampled before each clock
struct RequestWatch {
  std::vector<uint64_t> starts;
  bool open = false;

  void sample(Bench &bench) {
    bool valid = bench.top->m_req_tvalid && !bench.in_reset();
    if (valid && bench.server.request_beats() == 0 && !open) {
      starts.push_back(bench.cycle());
      open = true;
    }
    if (!valid || bench.server.request_beats() > 0) open = false;
  }
};

// Publish-through gap declared for quota, with or without a recovered answer
void run_quota_request(Bench &bench, bool answer) {
  bench.reset();
  if (!bench.load_case("quota_request")) return;
  bench.note("configuring");
  const uint32_t ctrl = PFH_FEED_CTRL_PUBLISH | PFH_FEED_CTRL_FIRST_SEEN;
  if (!bench.standard_setup(ctrl, kQuotaHold, kQuotaAbandon)) return;
  bench.enable_feed(0, false);
  expect_equal(bench, "QUOTA write response", bench.write(PFH_REG_QUOTA(0), kQuotaBlocks), PFH_RESP_OKAY);
  expect_equal(bench, "HIGH_WATER write response", bench.write(PFH_REG_HIGH_WATER(0), kQuotaHighWater),
               PFH_RESP_OKAY);
  bench.enable_feed(0, true);
  bench.server.settings.enabled = answer;
  bench.server.settings.delay_cycles = 300;
  const uint64_t lost_first = case_param(bench, "lost_first");
  const uint64_t lost_count = case_param(bench, "lost_count");
  const uint64_t resumed = lost_first + lost_count;

  // Send line A and watch m_req until the abandon time has passed
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) settings[line.first].gbps = line_gbps(bench);
  bench.note(answer ? "sending frames, the server answers after 300 cycles" : "sending frames, no answers");
  bench.start_lines(settings);
  const uint64_t start = bench.cycle();
  RequestWatch watch;
  bench.run_until(
      [&] {
        watch.sample(bench);
        return bench.idle_inputs() && bench.cycle() > start + kQuotaAbandon + 4000;
      },
      100000, "the abandon time to pass");
  bench.drain(2000, 100000);

  // Find the frame that opened the gap and the store decision that reaches the high-water mark
  const FeedFormat &format = *bench.feeds.at(0).format;
  uint64_t opened = 0;
  uint64_t inclusive_mark = 0, exclusive_mark = 0;
  uint32_t held = 0;
  for (auto &frame : bench.log.frames) {
    uint32_t payload = 0;
    PayloadView view = view_of(format, frame, &payload);
    if (!view.header_ok || view.sequence < resumed) continue;
    if (view.sequence == resumed) opened = frame.beat_cycles.back();
    held += (32 + payload + 63) / 64;
    if (!inclusive_mark && held + kQuotaHighWater >= kQuotaBlocks) inclusive_mark = frame.beat_cycles.back();
    if (!exclusive_mark && held + kQuotaHighWater > kQuotaBlocks) exclusive_mark = frame.beat_cycles.back();
  }
  if (!opened || !exclusive_mark) bench.abort_test("the case never opens the gap or reaches the high-water mark");
  printf("  gap opened by the frame ending at cycle %" PRIu64 ", high-water mark reached by the frame ending at %" PRIu64
         " or %" PRIu64 "\n",
         opened, inclusive_mark, exclusive_mark);

  // Check the quota gap record and the drain behind it
  const Record *gap = nullptr;
  const Record *abandoned = nullptr;
  uint64_t last_drained = 0;
  std::vector<const Record *> recovered;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    bool names_gap = record.field64(PFH_REC_BODY) == lost_first && record.field64(PFH_REC_BODY + 8) == lost_count;
    if (record.kind() == PFH_KIND_GAP) {
      if (gap) bench.fail("second gap record: " + record.describe());
      else gap = &record;
      if (record.index() != PFH_CAUSE_QUOTA || !names_gap || record.sequence() != lost_first)
        bench.fail("the gap record is not of cause quota for units " + std::to_string(lost_first) + " and " +
                   std::to_string(lost_first + 1) + ": " + record.describe());
    } else if (record.kind() == PFH_KIND_ABANDON) {
      if (abandoned || !names_gap || record.index() != PFH_CAUSE_ABANDON) bench.fail("abandoned-gap record " + record.describe());
      abandoned = &record;
    } else if (record.kind() == PFH_KIND_MESSAGE && record.sequence() >= resumed) {
      if (!gap) bench.fail("held unit left before the gap record: " + record.describe());
      if (record.flags()) bench.fail("held unit left with flags: " + record.describe());
      last_drained = std::max(last_drained, record.valid_cycle);
    } else if (record.kind() == PFH_KIND_MESSAGE && record.sequence() >= lost_first) {
      recovered.push_back(&record);
    }
  }
  if (!gap) {
    bench.fail("no gap record for the lost units");
  } else {
    uint64_t latest = exclusive_mark + kDecisionSlack + kDeadlineSlack + kRecordPath;
    printf("  quota gap record valid at cycle %" PRIu64 ", allowed %" PRIu64 " to %" PRIu64 "\n", gap->valid_cycle,
           inclusive_mark, latest);
    if (gap->valid_cycle < inclusive_mark) bench.fail("the quota gap record came before the high-water mark");
    if (gap->valid_cycle > latest) bench.fail("the quota gap record came late");
  }
  printf("  last held unit valid at cycle %" PRIu64 ", hold deadline due from %" PRIu64 "\n", last_drained,
         opened + kQuotaHold);
  if (last_drained >= opened + kQuotaHold) bench.fail("the held run did not drain before the hold deadline");

  // Check that the request leaves at the hold deadline and not at the declaration
  uint64_t due_first = opened + kQuotaHold;
  uint64_t due_last = opened + kDecisionSlack + kQuotaHold + kDeadlineSlack;
  for (size_t i = 0; i < watch.starts.size(); ++i)
    printf("  request beat 0 valid at cycle %" PRIu64 "\n", watch.starts[i]);
  if (bench.log.requests.size() != 1 || watch.starts.size() != 1) {
    bench.fail(std::to_string(bench.log.requests.size()) + " recovery requests, expected one");
  } else {
    const RecoveryRequest &request = bench.log.requests.front();
    if (request.feed != 0 || request.first != lost_first || request.count != lost_count)
      bench.fail("the request names feed " + std::to_string(request.feed) + " units " + std::to_string(request.first) +
                 " count " + std::to_string(request.count));
    printf("  hold deadline of the quota gap: request due from %" PRIu64 " to %" PRIu64 "\n", due_first, due_last);
    if (watch.starts.front() < due_first)
      bench.fail("the request was valid " + std::to_string(due_first - watch.starts.front()) +
                 " cycles before the hold deadline");
    if (watch.starts.front() > due_last) bench.fail("the request was valid after the hold deadline's slack");
  }

  // Check the answer or the abandon deadline
  if (answer) {
    if (abandoned) bench.fail("abandoned-gap record although the recovered copy filled the gap");
    if (recovered.size() != lost_count) bench.fail(std::to_string(recovered.size()) + " recovered records");
    for (size_t i = 0; i < recovered.size(); ++i) {
      const Record &record = *recovered[i];
      if (record.sequence() != lost_first + i || record.source() != PFH_SOURCE_RECOVERY ||
          record.flags() != (PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER))
        bench.fail("recovered record " + std::to_string(i) + " is " + record.describe());
      if (record.valid_cycle <= last_drained) bench.fail("recovered record before the drained run ended");
    }
    expect_equal(bench, "feed 0 recovered counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_RECOVERED)), 1);
  } else {
    if (!recovered.empty()) bench.fail("records of the lost units without an answer");
    uint64_t earliest = opened + kQuotaAbandon;
    uint64_t latest = opened + kDecisionSlack + kQuotaAbandon + kDeadlineSlack + kRecordPath;
    if (!abandoned) {
      bench.fail("no abandoned-gap record for the lost units");
    } else {
      printf("  abandoned-gap record valid at cycle %" PRIu64 ", allowed %" PRIu64 " to %" PRIu64 "\n",
             abandoned->valid_cycle, earliest, latest);
      if (abandoned->valid_cycle < earliest || abandoned->valid_cycle > latest)
        bench.fail("the abandoned-gap record is outside its deadline");
    }
  }
  final_checks(bench);
}

void test_quota_request(Bench &bench) { run_quota_request(bench, false); }
void test_quota_request_recovered(Bench &bench) { run_quota_request(bench, true); }

}  // namespace

const std::vector<TestEntry> &limit_tests() {
  static const std::vector<TestEntry> tests = {
      {"quota_request", test_quota_request},
      {"quota_request_recovered", test_quota_request_recovered},
  };
  return tests;
}
