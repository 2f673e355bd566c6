// Held mode and reset tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <sstream>

#include "Vpfh_top.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr unsigned kLineA = 0;
constexpr unsigned kLineB = 1;

// Line settings at line rate, with line B behind by the case's skew
std::map<unsigned, MacSettings> skewed_settings(Bench &bench) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    if (line.first == kLineB) mac.skew_cycles = case_param(bench, "b_skew_cycles");
    settings[line.first] = mac;
  }
  return settings;
}

// Whether a line has sent pcap frame number since the phase began
bool logged(const Bench &bench, size_t phase_start, unsigned line, unsigned number) {
  for (size_t i = phase_start; i < bench.log.frames.size(); ++i)
    if (bench.log.frames[i].line == line && bench.log.frames[i].number == number) return true;
  return false;
}

void expect_equal(Bench &bench, const std::string &what, uint64_t seen, uint64_t expected) {
  if (seen == expected) return;
  char text[80];
  snprintf(text, sizeof text, " reads 0x%" PRIx64 ", expected 0x%" PRIx64, seen, expected);
  bench.fail(what + text);
}

unsigned epoch_now(const Bench &bench) { return unsigned(bench.log.reset_low_cycles.size()); }

// Configure and enable the feed while the lines are paused
void configure_pair(Bench &bench, uint32_t hold, uint32_t abandon) {
  for (auto &mac : bench.macs) mac->pause_until(UINT64_MAX);
  if (!bench.standard_setup(0, hold, abandon)) bench.abort_test("configuration refused");
  printf("  feed enabled at cycle %" PRIu64 ", hold %u, abandon %u\n", bench.cycle(), hold, abandon);
}

// Send pcap frames [0, end) of both lines, skipping the given frame numbers
void send_pair(Bench &bench, unsigned end, const std::set<unsigned> &lose_a, const std::set<unsigned> &lose_b,
               uint64_t b_skew) {
  uint64_t start = bench.cycle() + 200;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = line.first % 2 ? lose_b : lose_a;
    if (line.first % 2) mac.skew_cycles = b_skew;
    bench.macs[line.first]->pause_until(0);
    bench.macs[line.first]->load(line.second, mac, start, 0, end);
  }
}

// Stop new frames, let the ones under way end, and return once every line is idle
void pause_lines(Bench &bench) {
  for (auto &mac : bench.macs) mac->pause_until(UINT64_MAX);
  bench.run_until(
      [&] {
        for (auto &mac : bench.macs)
          if (!mac->between_frames()) return false;
        return true;
      },
      5000, "the frames under way to end");
}

// Read HELD of feed 0 and fail when the case did not reach held data
void expect_held(Bench &bench, const std::string &what) {
  uint32_t held = bench.read(PFH_REG_HELD(0)) & 0x1FFF;
  printf("  feed 0 holds %u blocks %s\n", held, what.c_str());
  if (held == 0) bench.fail("feed 0 holds no block " + what + ", so the case misses its scenario");
}

// Every output stays low and every register reads its reset value
void check_after_reset(Bench &bench) {
  const uint64_t quiet_end = bench.cycle() + 200;
  unsigned records = 0, requests = 0;
  bench.run_until(
      [&] {
        records += bench.top->m_rec_tvalid != 0;
        requests += bench.top->m_req_tvalid != 0;
        return bench.cycle() >= quiet_end;
      },
      1000, "200 cycles after reset");
  if (records)
    bench.fail("m_rec_tvalid high in " + std::to_string(records) + " cycles after reset with no feed enabled");
  if (requests)
    bench.fail("m_req_tvalid high in " + std::to_string(requests) + " cycles after reset with no feed enabled");

  // Store and feed status
  uint32_t free_blocks = bench.read(PFH_REG_STORE_FREE) & 0x1FFF;
  printf("  after reset: STORE_FREE %u of %u blocks\n", free_blocks, bench.shape.store_blocks());
  expect_equal(bench, "STORE_FREE after reset", free_blocks, bench.shape.store_blocks());
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) {
    std::string name = "feed " + std::to_string(feed) + " ";
    expect_equal(bench, name + "FEED_CTRL after reset", bench.read(PFH_REG_FEED_CTRL(feed)), 0);
    expect_equal(bench, name + "HELD after reset", bench.read(PFH_REG_HELD(feed)) & 0x1FFF, 0);
    uint32_t state = bench.read(PFH_REG_STATE(feed));
    expect_equal(bench, name + "open gaps after reset", PFH_STATE_OPEN_GAPS(state), 0);
    expect_equal(bench, name + "FLUSHING after reset", state & PFH_STATE_FLUSHING, 0);
    expect_equal(bench, name + "NEXT_SEQ after reset", bench.read64(PFH_REG_NEXT_SEQ_LO(feed)), 0);
    expect_equal(bench, name + "SESSION after reset", bench.read64(PFH_REG_SESSION_LO(feed)), 0);
  }

  // Counters
  unsigned nonzero = 0;
  for (unsigned source = 0; source <= PFH_SRC_RECOVERY; ++source) {
    if (source >= bench.shape.lines && source != PFH_SRC_RECOVERY) continue;
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      if (bench.read64(PFH_REG_SRC_CNT_LO(source, k)) && nonzero++ < 5)
        bench.fail("source " + std::to_string(source) + " counter " + std::to_string(k) + " is not zero after reset");
  }
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      if (bench.read64(PFH_REG_FEED_CNT_LO(feed, k)) && nonzero++ < 5)
        bench.fail("feed " + std::to_string(feed) + " counter " + std::to_string(k) + " is not zero after reset");
  printf("  after reset: %u counters not zero\n", nonzero);
}

// Reset with the lines between frames, drop the frames not yet sent and check the reset state
void reset_between_frames(Bench &bench, const std::string &what) {
  pause_lines(bench);
  bench.sink_ready = 1.0;
  printf("  reset at cycle %" PRIu64 " %s, m_rec_tvalid %u, m_req_tvalid %u, %zu records so far\n", bench.cycle(),
         what.c_str(), unsigned(bench.top->m_rec_tvalid), unsigned(bench.top->m_req_tvalid), bench.records.size());
  bench.reset(8);
  for (auto &mac : bench.macs) mac->abort();
  check_after_reset(bench);
}

// First cycle of each epoch in which a FEED_CTRL write enabled a feed
std::vector<uint64_t> first_enables(const Bench &bench) {
  std::vector<uint64_t> enables(bench.log.reset_low_cycles.size() + 1, UINT64_MAX);
  for (auto &access : bench.log.accesses) {
    if (!access.write || !(access.data & PFH_FEED_CTRL_ENABLE) || access.response != PFH_RESP_OKAY) continue;
    bool feed_ctrl = false;
    for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) feed_ctrl |= access.address == PFH_REG_FEED_CTRL(feed);
    if (!feed_ctrl) continue;
    unsigned epoch = unsigned(std::upper_bound(bench.log.reset_low_cycles.begin(), bench.log.reset_low_cycles.end(),
                                               access.response_valid_cycle) -
                              bench.log.reset_low_cycles.begin());
    enables[epoch] = std::min(enables[epoch], access.response_valid_cycle);
  }
  return enables;
}

// Nothing of the traffic before a reset may leave after it
void check_no_old_output(Bench &bench) {
  std::vector<uint64_t> enables = first_enables(bench);
  unsigned reports = 0;
  for (auto &record : bench.records) {
    if (record.epoch == 0) continue;
    uint64_t reset_end = bench.log.reset_high_cycles.at(record.epoch - 1);
    bool stamped = record.kind() == PFH_KIND_MESSAGE || record.kind() == PFH_KIND_ERROR;
    if (record.accept_cycle < enables[record.epoch] && reports++ < 5)
      bench.fail("record left after reset " + std::to_string(record.epoch) + " before any feed was enabled: " +
                 record.describe());
    else if (stamped && record.time() < bench.tod_base + reset_end && reports++ < 5)
      bench.fail("record after reset " + std::to_string(record.epoch) + " carries an ingress time from before it: " +
                 record.describe());
  }
  for (auto &request : bench.log.requests)
    if (request.epoch > 0 && request.cycle < enables[request.epoch] && reports++ < 5)
      bench.fail("recovery request of feed " + std::to_string(request.feed) + " left after reset " +
                 std::to_string(request.epoch) + " before any feed was enabled");
  printf("  %zu records and %zu requests over %zu resets checked against the traffic before each reset\n",
         bench.records.size(), bench.log.requests.size(), bench.log.reset_low_cycles.size());
}

// Resets around held data, a drain, a stalled output, a recovery under way and a flush
void test_reset_held(Bench &bench) {
  bench.reset();
  if (!bench.load_case("pair")) return;
  const unsigned lost = 40;

  // Held data waiting behind a gap that no one fills
  bench.note("phase 1: reset while held data waits");
  bench.server.settings.enabled = false;
  configure_pair(bench, 100000, 200000);
  size_t phase_start = bench.log.frames.size();
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return logged(bench, phase_start, kLineA, 60); }, 200000, "line A frame 60");
  bench.run(300);
  expect_held(bench, "before the reset");
  reset_between_frames(bench, "with held data waiting");

  // Drain under way after the recovered packet, with a slow output
  bench.note("phase 2: reset in the drain after the recovered packet");
  bench.server.settings.enabled = true;
  bench.server.settings.delay_cycles = 300;
  configure_pair(bench, 3000, 100000);
  phase_start = bench.log.frames.size();
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return logged(bench, phase_start, kLineA, 60); }, 200000, "line A frame 60");
  pause_lines(bench);
  size_t recovered_at = 0;
  bench.run_until(
      [&] {
        for (size_t i = recovered_at; i < bench.records.size(); ++i)
          if (bench.records[i].epoch == epoch_now(bench) && (bench.records[i].flags() & PFH_FLAG_RECOVERED)) {
            recovered_at = i + 1;
            return true;
          }
        recovered_at = bench.records.size();
        return false;
      },
      200000, "the recovered packet's record");
  bench.sink_ready = 0.05;
  bench.run_until([&] { return bench.records.size() >= recovered_at + 6; }, 200000, "six records of the drain");
  expect_held(bench, "in the drain");
  reset_between_frames(bench, "in the drain");

  // A recovered packet cut after its prefix beat, which host software abandons
  bench.note("phase 3: reset with a recovered packet half taken");
  bench.server.settings.valid = 0.1;
  configure_pair(bench, 1000, 100000);
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return bench.server.mid_packet(); }, 200000, "a recovered packet under way");
  bench.run(20);
  if (!bench.server.mid_packet())
    bench.fail("the recovered packet ended before the reset, so the case misses its scenario");
  reset_between_frames(bench, "with a recovered packet half taken");
  bench.server.settings.valid = 1.0;

  // Records queued behind a stalled output while a fill drains the held run
  bench.note("phase 4: reset with the record output stalled");
  bench.server.settings.enabled = false;
  configure_pair(bench, 100000, 200000);
  phase_start = bench.log.frames.size();
  send_pair(bench, 80, {lost}, {}, 3000);
  bench.run_until([&] { return logged(bench, phase_start, kLineA, 60); }, 200000, "line A frame 60");
  bench.sink_ready = 0.0;
  bench.run(300);
  expect_held(bench, "before the fill");
  bench.run_until([&] { return logged(bench, phase_start, kLineB, lost + 1); }, 200000,
                  "line B's fill and the frame after it");
  pause_lines(bench);
  bench.run(500);
  if (!bench.top->m_rec_tvalid) bench.fail("no record waits at the stalled output, so the case misses its scenario");
  reset_between_frames(bench, "with records queued at the stalled output");

  // A recovery request waiting unaccepted on m_req
  bench.note("phase 5: reset with a recovery request waiting");
  bench.server.settings.enabled = true;
  bench.server.settings.ready = 0.0;
  configure_pair(bench, 1000, 100000);
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return bench.top->m_req_tvalid != 0; }, 200000, "a recovery request");
  bench.run(300);
  if (!bench.top->m_req_tvalid) bench.fail("the recovery request no longer waits, so the case misses its scenario");
  reset_between_frames(bench, "with a recovery request waiting");

  // A request cut after its first beats
  bench.note("phase 6: reset with a recovery request partly sent");
  configure_pair(bench, 1000, 100000);
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return bench.top->m_req_tvalid != 0; }, 200000, "a recovery request");
  bench.server.settings.ready = 1.0;
  bench.run_until([&] { return bench.server.request_beats() >= 2; }, 100, "two request beats");
  bench.server.settings.ready = 0.0;
  bench.run(20);
  if (bench.server.request_beats() != 2 || !bench.top->m_req_tvalid)
    bench.fail("the request is not held after two beats, so the case misses its scenario");
  reset_between_frames(bench, "with a recovery request partly sent");
  bench.server.settings.ready = 1.0;

  // A disabled feed still returning its held blocks
  bench.note("phase 7: reset while a disabled feed flushes");
  bench.server.settings.enabled = false;
  configure_pair(bench, 100000, 200000);
  phase_start = bench.log.frames.size();
  send_pair(bench, 80, {lost}, {lost}, 150);
  bench.run_until([&] { return logged(bench, phase_start, kLineA, 60); }, 200000, "line A frame 60");
  pause_lines(bench);
  bench.run(300);
  expect_held(bench, "before the disable");
  FeedSetup &setup = bench.feeds[0];
  if (bench.write(PFH_REG_FEED_CTRL(0), setup.ctrl) != PFH_RESP_OKAY) bench.fail("disable of feed 0 refused");
  setup.enabled = false;
  if (!(bench.read(PFH_REG_STATE(0)) & PFH_STATE_FLUSHING))
    bench.fail("FLUSHING reads 0 right after the disable, so the case misses its scenario");
  reset_between_frames(bench, "while feed 0 flushes");
  bench.server.settings.enabled = true;

  // Fresh traffic with losses on both lines, compared record for record
  bench.note("phase 8: the whole pair case after the last reset");
  bench.server.settings.delay_cycles = 1500;
  configure_pair(bench, 4250, 42500);
  send_pair(bench, ~0u, {lost, 90, 120}, {lost, 90, 151}, 150);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(20000, 400000);

  check_no_old_output(bench);
  final_checks(bench);
}

// Start a directed le32 case under the given policy, with its line B skew
void run_planned(Bench &bench, const std::string &name, uint32_t policy, uint32_t hold, uint32_t abandon) {
  bench.reset();
  if (!bench.load_case(name)) bench.abort_test("no case " + name);
  bench.note("configuring");
  if (!bench.standard_setup(policy, hold, abandon)) bench.abort_test("configuration refused");
  std::map<unsigned, MacSettings> settings = skewed_settings(bench);
  bench.note("sending frames");
  bench.start_lines(settings);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 400000);
}

bool model_has(Bench &bench, unsigned kind, uint64_t sequence, unsigned source, unsigned flags) {
  for (auto &record : bench.model_records)
    if (record.kind() == kind && record.sequence() == sequence && record.source() == source &&
        (record.flags() & flags) == flags)
      return true;
  return false;
}

// A drained packet breaks at its third message while line B's copy is good
void test_drained_framing(Bench &bench) {
  bench.server.settings.delay_cycles = 500;
  run_planned(bench, "drained_framing", 0, 3000, 6000);
  bench.drain(8000, 200000);
  final_checks(bench);
  if (!bench.model_ran) return;

  // Round 1 copies were duplicates, so the server fills. Round 2 copies come after the give-back.
  std::vector<uint64_t> broken = case_list(bench, "broken_units");
  for (unsigned round = 0; round < broken.size(); ++round) {
    uint64_t cut = broken[round] + 2;
    expect_model_reaches(
        bench,
        [&](const Record &r) {
          return r.kind() == PFH_KIND_ERROR && r.index() == PFH_CAUSE_LEN_PAST_END && r.sequence() == cut &&
                 r.source() == kLineA;
        },
        "length past end record at unit " + std::to_string(cut) + " from line A");
    unsigned source = round == 0 ? PFH_SOURCE_RECOVERY : kLineB;
    unsigned flags = round == 0 ? PFH_FLAG_RECOVERED : 0;
    for (uint64_t unit = cut; unit < broken[round] + 10; ++unit)
      if (!model_has(bench, PFH_KIND_MESSAGE, unit, source, flags))
        bench.fail("the case does not reach its scenario in the model: unit " + std::to_string(unit) +
                   " is not refilled from source " + std::to_string(source));
  }
}

// An out-of-order emit breaks at its third message under publish-through
void test_ooo_framing(Bench &bench) {
  bench.server.settings.enabled = false;
  run_planned(bench, "ooo_framing", PFH_FEED_CTRL_PUBLISH, 1500, 4000);
  bench.drain(8000, 200000);
  final_checks(bench);
  if (!bench.model_ran) return;

  // Round 1 is refilled by B out of order, round 2 is abandoned
  std::vector<uint64_t> broken = case_list(bench, "broken_units");
  for (uint64_t first : broken) {
    uint64_t cut = first + 2;
    expect_model_reaches(
        bench,
        [&](const Record &r) {
          return r.kind() == PFH_KIND_ERROR && r.index() == PFH_CAUSE_LEN_PAST_END && r.sequence() == cut &&
                 r.source() == kLineA;
        },
        "length past end record at unit " + std::to_string(cut) + " from line A");
  }
  for (uint64_t unit = broken[0] + 2; unit < broken[0] + 5; ++unit)
    if (!model_has(bench, PFH_KIND_MESSAGE, unit, kLineB, PFH_FLAG_OUT_OF_ORDER))
      bench.fail("the case does not reach its scenario in the model: unit " + std::to_string(unit) +
                 " is not refilled out of order from line B");
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_ABANDON && r.field64(PFH_REC_BODY) == broken[1] + 2 &&
               r.field64(PFH_REC_BODY + 8) == 3;
      },
      "abandoned-gap record of the three units given back in round 2");
}

// Drained per-packet packets that break after two messages and at the first
void test_drained_framing_packet(Bench &bench) {
  bench.server.settings.enabled = false;
  run_planned(bench, "drained_framing_packet", 0, 3000, 6000);
  final_checks(bench);
  if (!bench.model_ran) return;

  // Check that the model reaches both outcomes
  std::vector<uint64_t> broken = case_list(bench, "broken_units");
  for (uint64_t unit : broken)
    expect_model_reaches(
        bench,
        [&](const Record &r) {
          return r.kind() == PFH_KIND_ERROR && r.index() == PFH_CAUSE_LEN_PAST_END && r.sequence() == unit &&
                 r.source() == kLineA;
        },
        "length past end record of packet " + std::to_string(unit) + " from line A");
  auto model_message = [&](uint64_t unit, unsigned index, unsigned source) {
    for (auto &record : bench.model_records)
      if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == unit && record.index() == index &&
          record.source() == source)
        return true;
    return false;
  };
  if (!model_message(broken[0], 1, kLineA) || model_message(broken[0], 2, kLineA) ||
      model_message(broken[0], 2, kLineB))
    bench.fail("the case does not reach its scenario in the model: packet " + std::to_string(broken[0]) +
               " should keep only its first two messages");
  for (unsigned index = 0; index < 3; ++index)
    if (!model_message(broken[1], index, kLineB))
      bench.fail("the case does not reach its scenario in the model: packet " + std::to_string(broken[1]) +
                 " message " + std::to_string(index) + " is not refilled from line B");
}

// Frame errors on packets to be stored or emitted out of order, which count as lost
void run_held_frame_error(Bench &bench, uint32_t policy, const std::set<unsigned> &lose_a,
                          const std::set<unsigned> &error_a, const std::set<unsigned> &error_b) {
  bench.reset();
  if (!bench.load_case("pair")) return;
  bench.note("configuring");
  if (!bench.standard_setup(policy, policy ? 1000 : 20000, 40000)) return;
  bench.server.settings.delay_cycles = 1500;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    mac.lose = line.first == kLineA ? lose_a : std::set<unsigned>();
    mac.error = line.first == kLineA ? error_a : error_b;
    if (line.first == kLineB) mac.skew_cycles = 1500;
    settings[line.first] = mac;
  }
  bench.note("sending frames");
  bench.start_lines(settings);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(20000, 400000);
  final_checks(bench);
}

bool model_message_from(Bench &bench, uint64_t unit, unsigned source, unsigned flags) {
  return model_has(bench, PFH_KIND_MESSAGE, unit, source, flags);
}

void test_held_frame_error_stall(Bench &bench) {
  // Frames 41 and 43 of A arrive while 40 is missing, so they are stored but for their errors
  run_held_frame_error(bench, 0, {40}, {41, 43}, {});
  for (uint64_t unit : {41u, 42u, 44u})
    if (bench.model_ran && !model_message_from(bench, unit, kLineB, 0))
      bench.fail("the case does not reach its scenario in the model: unit " + std::to_string(unit) +
                 " does not come from line B");
}

void test_held_frame_error_publish(Bench &bench) {
  // B's copy of the published unit 41 is emitted out of order but for its error, so the server fills it
  run_held_frame_error(bench, PFH_FEED_CTRL_PUBLISH, {40, 70}, {72}, {40});
  const unsigned recovered_late = PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER;
  if (bench.model_ran && !model_message_from(bench, 41, PFH_SOURCE_RECOVERY, recovered_late))
    bench.fail("the case does not reach its scenario in the model: unit 41 is not recovered out of order");
  if (bench.model_ran && !model_message_from(bench, 73, kLineB, 0))
    bench.fail("the case does not reach its scenario in the model: unit 73 does not come from line B");
}

// Reset while a session change is pending with the new session held, then the case again
void run_reset_session(Bench &bench, bool read_held) {
  bench.reset();
  if (!bench.load_case("session_change")) return;
  bench.server.settings.delay_cycles = 1000;

  // New-session packets held behind the old session's missing packet
  bench.note("reset with a session change pending");
  configure_pair(bench, 4250, 42500);
  size_t phase_start = bench.log.frames.size();
  send_pair(bench, ~0u, {}, {}, 200);
  bench.run_until([&] { return logged(bench, phase_start, kLineA, 40); }, 200000, "line A frame 40");
  pause_lines(bench);
  bench.run(300);

  // Work out the held blocks
  const FeedFormat &format = *bench.feeds.at(0).format;
  uint64_t first_session = 0;
  unsigned new_frames = 0, b_frames = 0;
  struct Packet {
    uint32_t bytes;
    uint64_t count;
  };
  std::map<std::pair<uint64_t, uint64_t>, Packet> packets;  // by session and first unit
  for (size_t i = phase_start; i < bench.log.frames.size(); ++i) {
    const LineFrame &frame = bench.log.frames[i];
    ParsedFrame parsed = parse_frame(frame.bytes);
    std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                 frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    PayloadView view = view_payload(format, payload);
    if (i == phase_start) first_session = view.session;
    new_frames += frame.line == kLineA && view.session != first_session;
    b_frames += frame.line == kLineB;
    packets[{view.session, view.sequence}] = {parsed.payload_length, view.count};
  }
  uint64_t missing = UINT64_MAX, next = 0;
  for (auto &packet : packets) {
    if (packet.first.first != first_session) continue;
    if (next && packet.first.second != next) {
      missing = next;
      break;
    }
    next = packet.first.second + packet.second.count;
  }
  uint32_t expected_held = 0;
  for (auto &packet : packets)
    if (packet.first.first != first_session || packet.first.second > missing)
      expected_held += (32 + packet.second.bytes + 63) / 64;
  unsigned session_records = 0;
  for (auto &record : bench.records) session_records += record.kind() == PFH_KIND_SESSION;
  printf("  %u new-session frames on line A, %u session records before the reset, old session missing from unit "
         "%" PRIu64 "\n",
         new_frames, session_records, missing);
  if (new_frames < 5 || session_records || missing == UINT64_MAX)
    bench.fail("the new session is not held behind a pending change, so the case misses its scenario");

  // Read HELD and B's duplicates
  if (read_held) {
    uint32_t held = bench.read(PFH_REG_HELD(0)) & 0x1FFF;
    uint64_t duplicates_b = bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES));
    printf("  during the change: HELD %u blocks, expected %u, line B duplicates %" PRIu64 " of %u frames\n", held,
           expected_held, duplicates_b, b_frames);
    expect_equal(bench, "HELD during the session change", held, expected_held);
    expect_equal(bench, "line B duplicates during the session change", duplicates_b, b_frames);
  }
  reset_between_frames(bench, "with a session change pending");

  // The whole case again, which must change session the same way
  bench.note("the whole case after the reset");
  configure_pair(bench, 4250, 42500);
  send_pair(bench, ~0u, {}, {}, 200);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(20000, 400000);
  check_no_old_output(bench);
  final_checks(bench);
  unsigned sessions = 0;
  for (auto &record : bench.records) sessions += record.kind() == PFH_KIND_SESSION;
  printf("  %u session records in all\n", sessions);
  expect_model_reaches(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION && r.epoch == 2; },
                       "session record after the reset");
}

// An out-of-order emit breaks while the feed's gap table holds 16 entries
void test_table_give_back(Bench &bench) {
  bench.reset();
  if (!bench.load_case("table_give_back")) return;
  bench.note("configuring");
  if (!bench.standard_setup(PFH_FEED_CTRL_PUBLISH, 1500, 20000)) return;
  bench.server.settings.enabled = false;
  const uint64_t late_cycle = case_param(bench, "late_cycle");
  const uint64_t broken = case_param(bench, "broken_first");
  const uint64_t gap_first = case_param(bench, "gap_first");
  std::map<unsigned, MacSettings> settings = skewed_settings(bench);
  bench.note("sending frames");
  const uint64_t start = bench.cycle() + 16;
  bench.start_lines(settings);

  // Read the table count
  bench.run_until([&] { return bench.cycle() >= start + late_cycle - 300; }, late_cycle + 1000, "the late copy");
  uint32_t state = bench.read(PFH_REG_STATE(0));
  unsigned published = 0;
  for (auto &record : bench.records)
    published += record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_HOLD_EXPIRY;
  printf("  before the late copy: %u open gaps, %u gap records\n", PFH_STATE_OPEN_GAPS(state), published);
  if (PFH_STATE_OPEN_GAPS(state) != 16 || published != 16)
    bench.fail("the gap table does not hold 16 published gaps, so the case misses its scenario");

  // Let every abandon deadline pass
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  uint64_t broken_end = 0;
  for (auto &frame : bench.log.frames)
    if (frame.line == kLineA && frame.beat_cycles.front() >= start + late_cycle - 16) broken_end = frame.beat_cycles.back();
  bench.run_until([&] { return bench.cycle() >= start + late_cycle + 20000; }, 40000, "the abandon deadlines");
  bench.drain(4000, 400000);

  // Check the records after the error
  const Record *error = nullptr, *after = nullptr;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    if (!error && record.kind() == PFH_KIND_ERROR && record.source() == kLineA) error = &record;
    else if (error && !after && record.kind() != PFH_KIND_MESSAGE) after = &record;
  }
  const uint64_t cut = broken + 2;
  if (!error) {
    bench.fail("no error record of line A's broken copy");
  } else {
    printf("  error record: %s\n", error->describe().c_str());
    if (error->index() != PFH_CAUSE_LEN_PAST_END || error->sequence() != cut ||
        error->field64(PFH_REC_BODY) != cut || error->field64(PFH_REC_BODY + 8) != 3)
      bench.fail("the error record does not give back units " + std::to_string(cut) + " to " + std::to_string(cut + 2));
  }
  if (!after) {
    bench.fail("no record follows the error record of the broken copy");
  } else {
    printf("  next inserted record: %s\n", after->describe().c_str());
    if (after->kind() != PFH_KIND_ABANDON || after->index() != PFH_CAUSE_TABLE_FULL || after->sequence() != cut ||
        after->field64(PFH_REC_BODY) != cut || after->field64(PFH_REC_BODY + 8) != 3 ||
        after->source() != 0xF)
      bench.fail("the record after the error record is not an abandoned-gap record of cause gap table full for " +
                 std::to_string(cut) + " to " + std::to_string(cut + 2));
  }

  // Check the gap's units
  std::map<uint64_t, unsigned> from_a, from_b;
  for (auto &record : bench.records) {
    if (record.feed() != 0 || record.kind() != PFH_KIND_MESSAGE || record.sequence() < gap_first ||
        record.sequence() >= broken + 5)
      continue;
    bool out_of_order = record.flags() & PFH_FLAG_OUT_OF_ORDER;
    if (!out_of_order) bench.fail("unit of the published gap left in order: " + record.describe());
    (record.source() == kLineA ? from_a : from_b)[record.sequence()]++;
  }
  for (uint64_t unit = gap_first; unit < broken + 5; ++unit) {
    bool released = unit == broken || unit == broken + 1;
    unsigned want_a = released ? 1 : 0, want_b = unit < broken ? 1 : 0;
    if (from_a[unit] != want_a || from_b[unit] != want_b)
      bench.fail("unit " + std::to_string(unit) + " left " + std::to_string(from_a[unit]) + " times from A and " +
                 std::to_string(from_b[unit]) + " from B, expected " + std::to_string(want_a) + " and " +
                 std::to_string(want_b));
  }

  // Check requests and counters
  for (auto &request : bench.log.requests)
    if (request.cycle > broken_end && request.first < cut + 3 && cut < request.first + request.count)
      bench.fail("recovery request for units " + std::to_string(request.first) + " to " +
                 std::to_string(request.first + request.count - 1) + " after the give-up");
  uint64_t late = bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_LATE));
  uint64_t late_b = bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_LATE));
  uint64_t gaps = bench.read64(PFH_REG_FEED_CNT_LO(0, PFH_CNT_GAPS));
  unsigned gap_records = 0;
  for (auto &record : bench.records)
    gap_records += record.feed() == 0 && (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON);
  printf("  feed 0: late %" PRIu64 " (line B %" PRIu64 "), gaps counter %" PRIu64 ", %u gap and abandoned-gap records\n",
         late, late_b, gaps, gap_records);
  expect_equal(bench, "feed 0 late counter", late, 1);
  expect_equal(bench, "line B late counter", late_b, 1);
  expect_equal(bench, "feed 0 gaps counter", gaps, gap_records);
  expect_equal(bench, "gap and abandoned-gap records", gap_records, 16 + 15 + 1);
  final_checks(bench);
}

// Units given back with 16 gaps open join a requested gap
void test_table_give_back_requested(Bench &bench) {
  bench.reset();
  if (!bench.load_case("table_give_back_requested")) return;
  bench.note("configuring");
  const uint32_t hold = 1500;
  if (!bench.standard_setup(PFH_FEED_CTRL_FIRST_SEEN, hold, 9000)) return;
  bench.server.settings.enabled = false;
  const uint64_t fill_cycle = case_param(bench, "fill_cycle");
  const uint64_t given_back = case_param(bench, "given_back");
  const uint64_t gap_end = case_param(bench, "gap_end");
  std::map<unsigned, MacSettings> settings = skewed_settings(bench);
  bench.note("sending frames");
  const uint64_t start = bench.cycle() + 16;
  bench.start_lines(settings);

  // Read the table count before the fill
  bench.run_until([&] { return bench.cycle() >= start + fill_cycle - 200; }, fill_cycle + 1000, "the fill");
  uint32_t state = bench.read(PFH_REG_STATE(0));
  unsigned requested = 0;
  for (auto &request : bench.log.requests) requested += request.feed == 0;
  printf("  before the fill: %u open gaps, %u requests\n", PFH_STATE_OPEN_GAPS(state), requested);
  if (PFH_STATE_OPEN_GAPS(state) != 16 || requested != 16)
    bench.fail("the feed does not have 16 requested gaps, so the case misses its scenario");

  // Let every abandon deadline pass
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  uint64_t fill_end = 0;
  for (auto &frame : bench.log.frames)
    if (frame.line == kLineB) fill_end = frame.beat_cycles.back();
  printf("  fill from line B ended at cycle %" PRIu64 "\n", fill_end);
  bench.run_until([&] { return bench.cycle() >= start + 12000; }, 40000, "the abandon deadlines");
  bench.drain(4000, 400000);

  // Check the records of the fill
  const Record *error = nullptr, *after = nullptr;
  unsigned emitted = 0;
  for (auto &record : bench.records) {
    if (record.feed() != 0) continue;
    if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == given_back - 1) ++emitted;
    if (!error && record.kind() == PFH_KIND_ERROR && record.source() == kLineB) error = &record;
    else if (error && !after && record.kind() != PFH_KIND_MESSAGE) after = &record;
  }
  if (emitted != 1) bench.fail("unit " + std::to_string(given_back - 1) + " left " + std::to_string(emitted) + " times");
  if (!error) {
    bench.fail("no error record of line B's fill");
  } else {
    printf("  error record: %s\n", error->describe().c_str());
    if (error->index() != PFH_CAUSE_ZERO_LEN || error->sequence() != given_back ||
        error->field64(PFH_REC_BODY) != given_back || error->field64(PFH_REC_BODY + 8) != 1)
      bench.fail("the error record does not give back unit " + std::to_string(given_back) + " for a zero length");
  }

  // Check that the joined gap is requested at once, well before a fresh hold time
  unsigned joined = 0;
  for (auto &request : bench.log.requests) {
    if (request.feed != 0 || request.cycle <= fill_end || request.first > given_back ||
        given_back >= request.first + request.count)
      continue;
    ++joined;
    printf("  request for units %" PRIu64 " to %" PRIu64 " at cycle %" PRIu64 ", %" PRIu64 " cycles after the fill\n",
           request.first, request.first + request.count - 1, request.cycle, request.cycle - fill_end);
    if (request.first != given_back || request.first + request.count != gap_end)
      bench.fail("the request after the fill does not name units " + std::to_string(given_back) + " to " +
                 std::to_string(gap_end - 1));
    if (request.cycle - fill_end >= hold / 3)
      bench.fail("the request of the joined gap left " + std::to_string(request.cycle - fill_end) +
                 " cycles after the fill, not at once");
  }
  if (joined != 1)
    bench.fail(std::to_string(joined) + " requests name unit " + std::to_string(given_back) +
               " after the fill, expected 1");

  // Check that the joined gap is given up whole
  if (!after) {
    bench.fail("no record follows the error record of the fill");
  } else {
    printf("  next inserted record: %s\n", after->describe().c_str());
    if (after->kind() != PFH_KIND_GAP || after->index() != PFH_CAUSE_ABANDON || after->sequence() != given_back ||
        after->field64(PFH_REC_BODY) != given_back || after->field64(PFH_REC_BODY + 8) != gap_end - given_back)
      bench.fail("the record after the error record is not a gap record of cause abandon for units " +
                 std::to_string(given_back) + " to " + std::to_string(gap_end - 1));
  }
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_ABANDON && r.sequence() == given_back;
      },
      "gap record of the joined gap");
}

void test_reset_session(Bench &bench) { run_reset_session(bench, false); }
void test_reset_session_held(Bench &bench) { run_reset_session(bench, true); }

// A copy deferred behind an in-order packet emitted behind a drain, read at the edge of its bound
void test_defer_drain(Bench &bench) {
  bench.reset();
  if (!bench.load_case("defer_drain")) return;
  bench.note("configuring");
  if (!bench.standard_setup(0, 100000, 200000)) return;
  bench.server.settings.enabled = false;
  const uint64_t behind_first = case_param(bench, "behind_first");
  const uint64_t behind_last = case_param(bench, "behind_last");
  std::map<unsigned, MacSettings> settings = skewed_settings(bench);
  bench.sink_ready = 0.03;
  bench.note("sending frames with m_rec_tready high in 3% of cycles");
  bench.start_lines(settings);

  // Wait until line B's copy has its header
  const FeedFormat &format = *bench.feeds.at(0).format;
  uint64_t copy_header = 0;
  bench.run_until(
      [&] {
        for (auto &frame : bench.log.frames) {
          if (frame.line != kLineB || frame.number != 1) continue;
          size_t byte = parse_frame(frame.bytes).payload_offset + format.hdr_len - 1;
          copy_header = frame.beat_cycles.at(byte / 8);
        }
        return copy_header != 0;
      },
      200000, "line B's copy of the packet behind the drain");
  auto behind_ended = [&] {
    for (auto &record : bench.records)
      if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == behind_last && record.source() == kLineA)
        return true;
    return false;
  };

  // The packet behind the drain cannot start before the drain ends, so its copy still waits
  bench.run(100);
  if (behind_ended()) bench.abort_test("the packet behind the drain ended early, so the case misses its scenario");
  uint64_t waiting = bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES));
  const uint64_t waiting_cycle = bench.cycle();
  printf("  copy header at cycle %" PRIu64 ", line B duplicates %" PRIu64 " at cycle %" PRIu64 "\n", copy_header,
         waiting, waiting_cycle);

  // Read the copy's verdict 64 cycles after the last record of that packet is accepted
  bench.run_until(behind_ended, 400000, "the last record of the packet behind the drain");
  const uint64_t ended = bench.records.back().accept_cycle;
  bench.axil.settings = AxilSettings{0, 0, 0};
  bench.run_until([&] { return bench.cycle() >= ended + 64; }, 200, "64 cycles after the end");
  uint64_t at_edge = bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES));
  uint64_t edge_cycle = 0;
  for (auto &access : bench.log.accesses)
    if (!access.write && access.address == PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES))
      edge_cycle = access.address_cycle;
  bench.axil.settings = AxilSettings();
  bench.sink_ready = 1.0;
  printf("  packet behind the drain ended at cycle %" PRIu64 ", line B duplicates %" PRIu64
         " read at cycle %" PRIu64 " (%" PRIu64 " cycles later)\n",
         ended, at_edge, edge_cycle, edge_cycle - ended);
  if (edge_cycle < ended + 64) bench.fail("the edge read was accepted before the bound ran out");

  // Check that the copy waited behind the drain, not for any other reason
  uint64_t drain_end = 0, behind_start = UINT64_MAX;
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_MESSAGE) continue;
    if (record.sequence() < behind_first) drain_end = std::max(drain_end, record.accept_cycle);
    else if (record.sequence() <= behind_last) behind_start = std::min(behind_start, record.valid_cycle);
  }
  printf("  held run drained until cycle %" PRIu64 ", packet behind it valid from cycle %" PRIu64 "\n", drain_end,
         behind_start);
  if (behind_start <= drain_end) bench.fail("the packet behind the drain started before the drain ended");
  if (waiting_cycle >= drain_end)
    bench.fail("line B's duplicates were read after the drain ended, so the case misses its scenario");
  else if (waiting)
    bench.fail("line B's copy was decided before the drain ended, so it did not wait for the packet behind the drain");

  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 400000);
  uint64_t final_count = bench.read64(PFH_REG_SRC_CNT_LO(kLineB, PFH_CNT_DUPLICATES));
  if (at_edge != final_count)
    bench.fail("line B duplicates read " + std::to_string(at_edge) + " at the edge of the bound and " +
               std::to_string(final_count) + " at the end, so the deferred copy was decided late");
  final_checks(bench);
  expect_model_reaches(
      bench, [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.sequence() == behind_last; },
      "record of the packet behind the drain");
}

}  // namespace

void test_recovery_full(Bench &bench);
void test_catch_up_share(Bench &bench);
void test_split_give_back(Bench &bench);
void test_session_copy_trim(Bench &bench);
void test_table_give_back_behind(Bench &bench);
void test_lag_drain(Bench &bench);
void test_lag_drain_loss(Bench &bench);

const std::vector<TestEntry> &held_tests() {
  static const std::vector<TestEntry> tests = {
      {"reset_held", test_reset_held},
      {"reset_session", test_reset_session},
      {"reset_session_held", test_reset_session_held},
      {"drained_framing", test_drained_framing},
      {"ooo_framing", test_ooo_framing},
      {"defer_drain", test_defer_drain},
      {"drained_framing_packet", test_drained_framing_packet},
      {"held_frame_error_stall", test_held_frame_error_stall},
      {"held_frame_error_publish", test_held_frame_error_publish},
      {"table_give_back", test_table_give_back},
      {"recovery_full", test_recovery_full},
      {"catch_up_share", test_catch_up_share},
      {"split_give_back", test_split_give_back},
      {"session_copy_trim", test_session_copy_trim},
      {"table_give_back_behind", test_table_give_back_behind},
      {"table_give_back_requested", test_table_give_back_requested},
      {"lag_drain", test_lag_drain},
      {"lag_drain_loss", test_lag_drain_loss},
  };
  return tests;
}
