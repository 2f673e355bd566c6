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

// STEP_LIMIT written again and again while programs that never end run
void test_step_limit(Bench &bench) {
  bench.reset();
  if (!bench.load_case("step_limit")) return;
  MicroProgram spin;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/le32_spin.uc", spin, error)) {
    bench.fail(error);
    return;
  }
  bench.programs["le32"] = spin;
  bench.note("configuring with le32_spin");
  if (!bench.standard_setup()) return;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) settings[line.first].gbps = line_gbps(bench);
  bench.note("sending frames and writing STEP_LIMIT up from 1 to 20, down from 20 to 1, and 64 after each");
  bench.start_lines(settings);

  // Write the limit in rounds until the last frame is in
  std::vector<uint32_t> round;
  for (uint32_t value = 1; value <= 20; ++value) round.push_back(value);
  round.push_back(PFH_STEP_LIMIT_RESET);
  for (uint32_t value = 20; value >= 1; --value) round.push_back(value);
  round.push_back(PFH_STEP_LIMIT_RESET);
  unsigned writes = 0, refused = 0;
  auto lines_idle = [&] {
    for (auto &mac : bench.macs)
      if (!mac->idle()) return false;
    return true;
  };
  while (!lines_idle()) {
    for (uint32_t value : round) {
      refused += bench.write(PFH_REG_STEP_LIMIT, value) != PFH_RESP_OKAY;
      ++writes;
    }
  }
  expect_equal(bench, "STEP_LIMIT after the last write", bench.read(PFH_REG_STEP_LIMIT), PFH_STEP_LIMIT_RESET);
  bench.drain(2000, 200000);
  printf("  %u STEP_LIMIT writes, %u refused\n", writes, refused);
  if (refused) bench.fail("STEP_LIMIT writes refused");

  // Check that every message ends with its own step-limit error record and nothing else
  const FeedFormat &format = *bench.feeds.at(0).format;
  std::set<uint64_t> units;
  for (auto &frame : bench.log.frames) {
    PayloadView view = view_of(format, frame);
    if (!view.framing_ok) bench.fail("line frame " + std::to_string(frame.number) + " does not frame");
    for (uint64_t i = 0; i < view.count; ++i) units.insert(view.sequence + i);
  }
  std::map<uint64_t, unsigned> errors;
  unsigned other = 0;
  for (auto &record : bench.records) {
    if (record.kind() == PFH_KIND_ERROR && record.index() == PFH_CAUSE_STEP_LIMIT) {
      errors[record.sequence()]++;
    } else if (other++ < 5) {
      bench.fail("record other than a step-limit error: " + record.describe());
    }
  }
  unsigned missing = 0, repeated = 0;
  for (uint64_t unit : units) {
    missing += errors.count(unit) == 0;
    repeated += errors.count(unit) && errors[unit] > 1;
  }
  printf("  %zu messages, %zu with a step-limit error record, %u missing, %u repeated, %u other records\n",
         units.size(), errors.size(), missing, repeated, other);
  if (missing || repeated || errors.size() != units.size()) bench.fail("messages without exactly one step-limit error");
  if (units.size() != 6 * bench.case_lines.begin()->second.size()) bench.fail("not every frame reached the block");

  // Check that the writes fell while messages ran
  uint64_t first_beat = bench.log.frames.empty() ? 0 : bench.log.frames.front().beat_cycles.front();
  uint64_t last_record = bench.records.empty() ? 0 : bench.records.back().valid_cycle;
  unsigned during = 0;
  for (auto &access : bench.log.accesses)
    during += access.write && access.address == PFH_REG_STEP_LIMIT && access.data_cycle > first_beat &&
              access.data_cycle < last_record;
  printf("  %u writes between the first line beat and the last record\n", during);
  if (during < round.size()) bench.fail("fewer than one round of writes fell while messages ran");
  expect_equal(bench, "feed 0 errors counter", bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_ERRORS)), units.size());
  final_checks(bench);
}

// Pull rst_n low for the next clock edge only. With edge_aligned it falls and rises right after
// an edge, as a flop on the same clock drives it, and otherwise in the low half of the cycle.
void reset_pulse(Bench &bench, bool edge_aligned) {
  if (!edge_aligned) {
    bench.reset(1);
    return;
  }
  bench.hold_reset(true);
  bench.top->rst_n = 0;
  bench.top->eval();
  bench.tick();
  bench.hold_reset(false);
  bench.top->rst_n = 1;
  bench.top->eval();
}

// Configure the case's feeds and start its lines well after the enable, because a packet whose
// header completes within the decision slack of the enable may be taken or not
void start_case(Bench &bench, std::map<unsigned, uint64_t> &enables) {
  bench.note("configuring");
  for (auto &mac : bench.macs) mac->pause_until(UINT64_MAX);
  if (!bench.standard_setup()) bench.abort_test("configuration refused");
  uint64_t enabled = bench.cycle();
  enables[unsigned(bench.log.reset_low_cycles.size())] = enabled;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    settings[line.first].gbps = line_gbps(bench);
    if (line.first % 2) settings[line.first].skew_cycles = 200;
  }
  for (auto &mac : bench.macs) mac->pause_until(enabled + 128);
  bench.start_lines(settings);
}

// Stall the output until packets wait in the line FIFOs, then give one reset pulse
void pulse_under_stall(Bench &bench, bool edge_aligned, std::map<unsigned, uint64_t> &enables) {
  start_case(bench, enables);
  size_t before = bench.records.size();
  bench.run_until([&] { return bench.records.size() >= before + 40; }, 200000, "40 records");

  // Stall the output and check that packets wait in front of the trackers
  bench.note("stalling m_rec_tready");
  bench.sink_ready = 0.0;
  bench.run(3000);
  uint64_t admitted = 0, decided = 0;
  for (unsigned line = 0; line < bench.shape.lines; ++line)
    admitted += bench.read(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS));
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) decided += bench.read(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_PACKETS));
  printf("  stalled: %" PRIu64 " packets admitted to the line FIFOs, %" PRIu64 " reached the trackers, m_rec_tvalid %u\n",
         admitted, decided, unsigned(bench.top->m_rec_tvalid));
  if (!bench.top->m_rec_tvalid || admitted <= decided)
    bench.fail("no packet waits in a line FIFO behind the stalled output, so the case misses its scenario");

  // Reset for one edge, then a read, a write and a recovered packet in the first cycle after it.
  // The lines start no new frame, so only the frames that the reset cuts go on.
  for (auto &mac : bench.macs) mac->pause_until(UINT64_MAX);
  bench.axil.settings = AxilSettings{0, 0, 0};
  reset_pulse(bench, edge_aligned);
  const uint64_t release = bench.cycle();
  printf("  rst_n low for the edge ending cycle %" PRIu64 ", %s\n", bench.log.reset_low_cycles.back(),
         edge_aligned ? "falling and rising with clock edges" : "falling and rising between edges");
  if (bench.log.reset_high_cycles.back() != release || release != bench.log.reset_low_cycles.back() + 1)
    bench.fail("the reset was not exactly one cycle long");
  bench.sink_ready = 1.0;
  bench.axil.post_read(PFH_REG_STEP_LIMIT);
  bench.axil.post_write(PFH_REG_HOLD(0), 4250);
  const PcapFrame &copy = bench.case_feeds.at(0).front();
  ParsedFrame parsed = parse_frame(copy.bytes);
  bench.server.queue_packet(0, std::vector<uint8_t>(copy.bytes.begin() + parsed.payload_offset,
                                                    copy.bytes.begin() + parsed.payload_offset + parsed.payload_length),
                            release, false);
  size_t recovered_before = bench.log.recovered.size();
  bench.run_until([&] { return bench.axil.idle() && bench.server.idle(); }, 2000, "the first-cycle accesses");
  bench.axil.settings = AxilSettings();
  for (size_t i = bench.log.accesses.size() - 2; i < bench.log.accesses.size(); ++i) {
    const RegisterAccess &access = bench.log.accesses[i];
    const char *kind = access.write ? "write" : "read";
    printf("  first-cycle %s of 0x%05x accepted at cycle %" PRIu64 ", answered %u with 0x%x\n", kind, access.address,
           access.address_cycle, access.response, access.data);
    if (access.address_cycle != release || (access.write && access.data_cycle != release))
      bench.fail(std::string(kind) + " not accepted in the first cycle after the reset");
    expect_equal(bench, std::string("first-cycle ") + kind + " response", access.response, PFH_RESP_OKAY);
    if (!access.write) expect_equal(bench, "STEP_LIMIT in the first cycle", access.data, PFH_STEP_LIMIT_RESET);
  }
  if (bench.log.recovered.size() != recovered_before + 1) {
    bench.fail("s_rcv did not take the recovered packet");
  } else {
    uint64_t prefix = bench.log.recovered.back().prefix_cycle;
    printf("  first-cycle recovered packet: prefix beat accepted at cycle %" PRIu64 "\n", prefix);
    if (prefix != release) bench.fail("s_rcv did not take the prefix beat in the first cycle after the reset");
  }

  // Let the frames cut by the reset end and drop the rest
  bench.run_until(
      [&] {
        for (auto &mac : bench.macs)
          if (!mac->between_frames()) return false;
        return true;
      },
      5000, "the frames under way to end");
  for (auto &mac : bench.macs) mac->abort();
}

// Every output stays low and every register and counter reads its reset value
void check_reset_state(Bench &bench) {
  const uint64_t reset_low = bench.log.reset_low_cycles.back();
  unsigned valid_cycles = 0;
  const uint64_t quiet_end = bench.cycle() + 200;
  bench.run_until(
      [&] {
        valid_cycles += bench.top->m_rec_tvalid || bench.top->m_req_tvalid;
        return bench.cycle() >= quiet_end;
      },
      1000, "200 quiet cycles");
  if (valid_cycles) bench.fail("a record or request was valid after the reset with no feed enabled");

  // Read the block registers
  const BuildShape &shape = bench.shape;
  expect_equal(bench, "ID", bench.read(PFH_REG_ID), PFH_ID_VALUE);
  expect_equal(bench, "STEP_LIMIT", bench.read(PFH_REG_STEP_LIMIT), PFH_STEP_LIMIT_RESET);
  expect_equal(bench, "STORE_FREE", bench.read(PFH_REG_STORE_FREE) & 0x1FFF, shape.store_blocks());
  expect_equal(bench, "BANK_ACTIVE", bench.read(PFH_REG_BANK_ACTIVE), 0);
  expect_equal(bench, "BANK_BUSY", bench.read(PFH_REG_BANK_BUSY), 0);
  for (unsigned slot = 0; slot < PFH_PROTO_SLOTS; ++slot)
    expect_equal(bench, "SLOT_CFG " + std::to_string(slot), bench.read(PFH_REG_SLOT_CFG(slot)), 0);
  unsigned match_nonzero = 0;
  for (unsigned entry = 0; entry < PFH_MATCH_ENTRIES; ++entry)
    for (uint32_t address : {PFH_REG_MATCH_GROUP(entry), PFH_REG_MATCH_PORT(entry), PFH_REG_MATCH_CTRL(entry)})
      if (bench.read(address) && match_nonzero++ < 5) bench.fail("match register " + std::to_string(address) + " not zero");

  // Read the feed registers, with HOLD of feed 0 as written in the first cycle
  for (unsigned feed = 0; feed < shape.feeds; ++feed) {
    std::string name = "feed " + std::to_string(feed) + " ";
    expect_equal(bench, name + "FEED_CTRL", bench.read(PFH_REG_FEED_CTRL(feed)), 0);
    for (uint32_t offset : {0x04u, 0x08u, 0x0Cu, 0x10u, 0x14u, 0x1Cu, 0x30u, 0x34u}) {
      char text[48];
      snprintf(text, sizeof text, "register +0x%02x", offset);
      expect_equal(bench, name + text, bench.read(PFH_FEED_BASE(feed) + offset), 0);
    }
    expect_equal(bench, name + "HOLD", bench.read(PFH_REG_HOLD(feed)), feed == 0 ? 4250 : 0);
    expect_equal(bench, name + "QUOTA", bench.read(PFH_REG_QUOTA(feed)), shape.store_blocks() / shape.feeds - 1);
    expect_equal(bench, name + "DRAIN_THRESHOLD", bench.read(PFH_REG_DRAIN_THRESHOLD(feed)), PFH_DRAIN_THRESHOLD_RESET);
    expect_equal(bench, name + "HIGH_WATER", bench.read(PFH_REG_HIGH_WATER(feed)), PFH_HIGH_WATER_RESET);
    expect_equal(bench, name + "NEXT_SEQ", bench.read64(PFH_REG_NEXT_SEQ_LO(feed)), 0);
    expect_equal(bench, name + "SESSION", bench.read64(PFH_REG_SESSION_LO(feed)), 0);
    uint32_t state = bench.read(PFH_REG_STATE(feed));
    expect_equal(bench, name + "open gaps", PFH_STATE_OPEN_GAPS(state), 0);
    expect_equal(bench, name + "FLUSHING", state & PFH_STATE_FLUSHING, 0);
    expect_equal(bench, name + "HELD", bench.read(PFH_REG_HELD(feed)) & 0x1FFF, 0);
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      expect_equal(bench, name + "counter " + std::to_string(k), bench.read64(PFH_REG_FEED_CNT_LO(feed, k)), 0);
  }

  // Read the source counters. With the match table cleared, every frame that goes on after the reset fails
  // the filter once, and the rest of a frame cut by the reset counts as a new frame. The recovered packet
  // of the first cycle counts only as a packet of the recovery input, because its feed is disabled.
  std::map<unsigned, unsigned> cut;
  for (auto &frame : bench.log.frames)
    if (!frame.beat_cycles.empty() && frame.beat_cycles.back() >= reset_low) cut[frame.line]++;
  for (unsigned source = 0; source <= PFH_SRC_RECOVERY; ++source) {
    if (source >= shape.lines && source != PFH_SRC_RECOVERY) continue;
    std::string name = "source " + std::to_string(source) + " counter ";
    uint64_t filtered = 0;
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) {
      uint64_t value = bench.read64(PFH_REG_SRC_CNT_LO(source, k));
      bool first_cycle_packet = source == PFH_SRC_RECOVERY && k == PFH_CNT_PACKETS;
      if (k == PFH_CNT_DROPPED || k == PFH_CNT_MALFORMED) filtered += value;
      else expect_equal(bench, name + std::to_string(k), value, first_cycle_packet ? 1 : 0);
    }
    expect_equal(bench, name + "dropped plus malformed", filtered, source < shape.lines ? cut[source] : 0);
  }
  unsigned cut_frames = 0;
  for (auto &entry : cut) cut_frames += entry.second;
  printf("  reset state read, %u frames went on after the reset\n", cut_frames);
}

// One-cycle resets under a stalled output, with the edge and between edges, then ordinary traffic
void test_reset_pulse(Bench &bench) {
  bench.reset();
  if (!bench.load_case("reset_pulse")) return;
  bench.server.settings.enabled = false;

  std::map<unsigned, uint64_t> enables;

  bench.note("phase 1: reset pulse falling with a clock edge");
  pulse_under_stall(bench, true, enables);
  check_reset_state(bench);

  bench.note("phase 2: reset pulse falling between edges");
  pulse_under_stall(bench, false, enables);
  check_reset_state(bench);

  bench.note("phase 3: the whole case after the last reset");
  start_case(bench, enables);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 200000);

  // Check that nothing of the traffic before a reset leaves after it
  const unsigned last = unsigned(bench.log.reset_low_cycles.size());
  unsigned early = 0, after = 0;
  for (auto &record : bench.records) {
    if (record.epoch == 0) continue;
    after += record.epoch == last;
    uint64_t reset_end = bench.log.reset_high_cycles.at(record.epoch - 1);
    bool stamped = record.kind() == PFH_KIND_MESSAGE || record.kind() == PFH_KIND_ERROR;
    bool before_enable = !enables.count(record.epoch) || record.accept_cycle < enables[record.epoch];
    if ((before_enable || (stamped && record.time() < bench.tod_base + reset_end)) && early++ < 5)
      bench.fail("record from before a reset or before the enable: " + record.describe());
  }
  printf("  %u records after the last reset\n", after);
  if (!after) bench.fail("no record after the last reset");
  final_checks(bench);
}

constexpr uint32_t kStallHold = 2500;
constexpr uint32_t kStallAbandon = 3000;
constexpr unsigned kGapsPerFeed = 8;

// Requests of a feed that can wait while m_req_tready is low: four queue entries, and one at m_req
// because the specification does not say whether a request waiting there holds an entry
constexpr unsigned kRequestsWaiting = 5;

// Beat that completes a line frame's application header
constexpr size_t kHeaderBeat = 7;

// Gap of one lost packet, with the window of the decision that opens it
struct LostGap {
  unsigned feed = 0;
  unsigned packet = 0;
  uint64_t unit = 0;
  uint64_t opened_first = 0;
  uint64_t opened_last = 0;
  long request = -1;  // its place among the feed's requests
};

// Stall policy with m_req_tready low across the abandon deadlines of more gaps than the request queue holds
void test_abandon_after_request(Bench &bench) {
  bench.reset();
  if (!bench.load_case("abandon_after_request")) return;
  bench.note("configuring");
  if (!bench.standard_setup(0, kStallHold, kStallAbandon)) return;
  bench.server.settings.enabled = false;
  bench.server.settings.ready = 0.0;

  // Lose every fourth packet of every feed on both lines, a second feed two packets later
  std::vector<LostGap> gaps;
  for (auto &entry : bench.case_formats) {
    const FeedFormat &format = *bench.feeds.at(entry.first).format;
    for (unsigned n = 0; n < kGapsPerFeed; ++n) {
      LostGap gap;
      gap.feed = entry.first;
      gap.packet = 3 + 4 * n + 2 * entry.first;
      const PcapFrame &frame = bench.case_feeds.at(gap.feed).at(gap.packet);
      ParsedFrame parsed = parse_frame(frame.bytes);
      std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                   frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
      gap.unit = view_payload(format, payload).sequence;
      gaps.push_back(gap);
    }
  }
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings &mac = settings[line.first];
    mac.gbps = line_gbps(bench);
    for (auto &gap : gaps)
      if (gap.feed == line.first / 2) mac.lose.insert(gap.packet);
  }

  bench.note("sending frames with m_req_tready low");
  bench.start_lines(settings);
  RequestWatch watch;
  if (!bench.run_until([&] { watch.sample(bench); return bench.idle_inputs(); }, 200000, "the lines to finish")) return;
  const uint64_t lines_done = bench.cycle();

  // Find the window of the decision that opens each gap, from the packet after it on either line
  uint64_t last_abandon = 0, first_abandon = ~0ull;
  for (auto &gap : gaps) {
    gap.opened_first = gap.opened_last = ~0ull;
    for (auto &frame : bench.log.frames) {
      if (frame.lost || frame.beat_cycles.empty() || frame.line / 2 != gap.feed || frame.number != gap.packet + 1)
        continue;
      size_t beat = std::min(kHeaderBeat, frame.beat_cycles.size() - 1);
      gap.opened_first = std::min(gap.opened_first, frame.beat_cycles.front());
      gap.opened_last = std::min(gap.opened_last, frame.beat_cycles[beat] + kDecisionSlack);
    }
    if (gap.opened_first == ~0ull) bench.abort_test("no frame after lost packet " + std::to_string(gap.packet));
    first_abandon = std::min(first_abandon, gap.opened_first + kStallAbandon);
    last_abandon = std::max(last_abandon, gap.opened_last + kStallAbandon);
  }
  printf("  lines finished at cycle %" PRIu64 ", abandon deadlines due from %" PRIu64 " to %" PRIu64 "\n", lines_done,
         first_abandon, last_abandon);
  if (lines_done + kDecisionSlack + kDeadlineSlack > first_abandon)
    bench.abort_test("the lines are still sending at the first abandon deadline, so the case misses its timing");

  // Hold m_req_tready low well past every abandon deadline
  bench.note("waiting past the abandon deadlines");
  const uint64_t raise = last_abandon + 3000;
  if (!bench.run_until([&] { watch.sample(bench); return bench.cycle() >= raise; }, 100000, "the abandon deadlines"))
    return;
  if (!bench.top->m_req_tvalid) bench.fail("no request waits at m_req before m_req_tready rises");
  if (!bench.log.requests.empty()) bench.fail("a request was accepted while m_req_tready was low");
  unsigned held_records = 0;
  for (auto &record : bench.records) held_records += record.kind() == PFH_KIND_GAP;
  printf("  m_req_tready rises at cycle %" PRIu64 " with %u gap records out of %zu\n", raise, held_records,
         gaps.size());

  bench.note("raising m_req_tready");
  bench.server.settings.ready = 1.0;
  if (!bench.run_until([&] { watch.sample(bench); return bench.cycle() >= raise + 5000; }, 10000, "the requests"))
    return;
  bench.drain(2000, 100000);

  // Match every request to its gap, in the feed's order
  if (watch.starts.size() != bench.log.requests.size())
    bench.fail(std::to_string(bench.log.requests.size()) + " requests left but " +
               std::to_string(watch.starts.size()) + " first beats were seen");
  std::map<unsigned, std::vector<size_t>> feed_requests;
  for (size_t i = 0; i < bench.log.requests.size(); ++i) feed_requests[bench.log.requests[i].feed].push_back(i);
  for (auto &gap : gaps) {
    std::vector<size_t> &list = feed_requests[gap.feed];
    unsigned rank = 0;
    for (auto &other : gaps) rank += other.feed == gap.feed && other.unit < gap.unit;
    if (rank < list.size()) {
      const RecoveryRequest &request = bench.log.requests[list[rank]];
      if (request.first == gap.unit && request.count == 1) gap.request = long(rank);
    }
    if (gap.request < 0)
      bench.fail("feed " + std::to_string(gap.feed) + ": no request of unit " + std::to_string(gap.unit) +
                 " in the place of its gap's expiry");
  }
  for (auto &entry : feed_requests)
    if (entry.second.size() != kGapsPerFeed)
      bench.fail("feed " + std::to_string(entry.first) + ": block sent " + std::to_string(entry.second.size()) +
                 " requests, expected " + std::to_string(kGapsPerFeed));

  // Check that each request is valid within a deadline's slack once it can be queued and the one before has left
  uint64_t previous_left = raise;
  for (size_t i = 0; i < bench.log.requests.size() && i < watch.starts.size(); ++i) {
    const RecoveryRequest &request = bench.log.requests[i];
    uint64_t hold_due = 0;
    for (auto &gap : gaps)
      if (gap.feed == request.feed && gap.unit == request.first) hold_due = gap.opened_last + kStallHold;
    uint64_t limit = std::max({raise, previous_left, hold_due}) + kDeadlineSlack;
    printf("  request feed %u unit %" PRIu64 " valid at %" PRIu64 ", left at %" PRIu64 ", limit %" PRIu64 "\n",
           request.feed, request.first, watch.starts[i], request.cycle, limit);
    if (watch.starts[i] > limit)
      bench.fail("feed " + std::to_string(request.feed) + ": request of unit " + std::to_string(request.first) +
                 " valid " + std::to_string(watch.starts[i] - limit) + " cycles after its limit");
    previous_left = request.cycle;
  }

  // Check each gap record against its request and its deadline
  std::map<unsigned, const Record *> previous;
  std::map<std::pair<unsigned, uint64_t>, unsigned> given_up;
  unsigned ahead_of_request = 0;
  for (auto &record : bench.records) {
    unsigned feed = record.feed();
    const Record *prior = previous[feed];
    previous[feed] = &record;
    if (record.kind() != PFH_KIND_GAP) continue;
    uint64_t unit = record.field64(PFH_REC_BODY);
    const LostGap *found = nullptr;
    for (auto &gap : gaps)
      if (gap.feed == feed && gap.unit == unit) found = &gap;
    std::string name = "feed " + std::to_string(feed) + ": gap record of unit " + std::to_string(unit);
    if (!found || record.index() != PFH_CAUSE_ABANDON || record.field64(PFH_REC_BODY + 8) != 1) {
      bench.fail(name + " is not an abandon of one lost unit: " + record.describe());
      continue;
    }
    given_up[{feed, unit}]++;
    if (found->request < 0) {
      bench.fail(name + " accepted at cycle " + std::to_string(record.accept_cycle) + " with no request of its gap");
      continue;
    }
    size_t own_index = feed_requests[feed][size_t(found->request)];
    const RecoveryRequest &own = bench.log.requests[own_index];
    unsigned left = 0;
    for (size_t i : feed_requests[feed]) left += bench.log.requests[i].cycle < record.accept_cycle;
    uint64_t own_valid = own_index < watch.starts.size() ? watch.starts[own_index] : own.cycle - (PFH_REQ_BEATS - 1);
    uint64_t start = std::max({found->opened_last + kStallAbandon, own_valid, prior ? prior->accept_cycle : 0});
    uint64_t limit = start + kDeadlineSlack + kRecordPath;
    printf("  %s valid at %" PRIu64 ", accepted at %" PRIu64 ", request %ld of the feed left at %" PRIu64
           ", %u of the feed's requests had left, limit %" PRIu64 "\n",
           name.c_str(), record.valid_cycle, record.accept_cycle, found->request + 1, own.cycle, left, limit);
    if (left + kRequestsWaiting < unsigned(found->request + 1))
      bench.fail(name + " accepted at cycle " + std::to_string(record.accept_cycle) +
                 " while its request was still owed: it is the feed's request " +
                 std::to_string(found->request + 1) + " and only " + std::to_string(left) + " had left");
    if (own.cycle >= record.accept_cycle) ahead_of_request++;
    if (record.valid_cycle < found->opened_first + kStallAbandon) bench.fail(name + " came before its abandon deadline");
    if (record.valid_cycle > limit) bench.fail(name + " came late");
  }
  for (auto &gap : gaps)
    if (given_up[{gap.feed, gap.unit}] != 1)
      bench.fail("feed " + std::to_string(gap.feed) + ": " + std::to_string(given_up[{gap.feed, gap.unit}]) +
                 " gap records of unit " + std::to_string(gap.unit));
  printf("  %u gap records accepted before their own request had left\n", ahead_of_request);

  expect_model_reaches(
      bench, [](const Record &record) { return record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_ABANDON; },
      "gap record of cause abandon");
  final_checks(bench);
}

}  // namespace

const std::vector<TestEntry> &limit_tests() {
  static const std::vector<TestEntry> tests = {
      {"quota_request", test_quota_request},
      {"quota_request_recovered", test_quota_request_recovered},
      {"step_limit", test_step_limit},
      {"reset_pulse", test_reset_pulse},
      {"abandon_after_request", test_abandon_after_request},
  };
  return tests;
}
