// Top-level tests

#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <set>
#include <sstream>

#include "Vpfh_top.h"
#include "frame_parse.h"

extern "C" {
#include "pfh_regs.h"
}

// Case helpers shared by the test files

uint64_t case_param(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + name + " is missing");
  return strtoull(found->second.c_str(), nullptr, 0);
}

std::vector<uint64_t> case_list(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) bench.abort_test("case parameter " + name + " is missing");
  std::vector<uint64_t> values;
  std::istringstream stream(found->second);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(strtoull(item.c_str(), nullptr, 0));
  return values;
}

double line_gbps(const Bench &bench) { return bench.shape.lines == 8 ? 25.0 : 10.0; }

std::vector<uint8_t> payload_of(const std::vector<uint8_t> &bytes) {
  ParsedFrame parsed = parse_frame(bytes);
  return std::vector<uint8_t>(bytes.begin() + parsed.payload_offset,
                              bytes.begin() + parsed.payload_offset + parsed.payload_length);
}

std::vector<uint64_t> frame_units(const FeedFormat &format, const PcapFrame &frame) {
  PayloadView view = view_payload(format, payload_of(frame.bytes));
  std::vector<uint64_t> units;
  for (unsigned i = 0; i < view.message_offset.size(); ++i) units.push_back(view.sequence + i);
  return units;
}

namespace {

std::string hex(uint32_t value) {
  char text[16];
  snprintf(text, sizeof text, "0x%05x", value);
  return text;
}

void expect_equal(Bench &bench, const std::string &what, uint64_t seen, uint64_t expected) {
  if (seen != expected) {
    char text[64];
    snprintf(text, sizeof text, " is 0x%" PRIx64 ", expected 0x%" PRIx64, seen, expected);
    bench.fail(what + text);
  }
}

uint64_t param(Bench &bench, const std::string &name, uint64_t fallback) {
  auto found = bench.case_params.find(name);
  return found == bench.case_params.end() ? fallback : strtoull(found->second.c_str(), nullptr, 0);
}

// Line settings for a feed pair: side A on its own line, B skewed
std::map<unsigned, MacSettings> pair_settings(Bench &bench, uint64_t b_skew) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = line_gbps(bench);
    if (line.first % 2) mac.skew_cycles = b_skew;
    settings[line.first] = mac;
  }
  return settings;
}

// Send the case, let the block go quiet and run every end-of-test check
void run_traffic(Bench &bench, const std::map<unsigned, MacSettings> &settings, uint64_t limit) {
  bench.note("sending frames");
  bench.start_lines(settings);
  uint64_t start = bench.cycle();
  bench.run_until([&] { return bench.idle_inputs(); }, limit, "the lines to finish");
  printf("  lines finished after %" PRIu64 " cycles, %zu records so far\n", bench.cycle() - start,
         bench.records.size());
  bench.drain(2000, limit);
}

// Standard start for case-driven tests
bool begin_case(Bench &bench, const std::string &name, uint32_t ctrl = 0) {
  bench.reset();
  if (!bench.load_case(name)) return false;
  bench.note("configuring");
  return bench.standard_setup(ctrl);
}

}  // namespace

void final_checks(Bench &bench) {
  if (bench.records.empty()) bench.fail("the block emitted no record");

  // Read every counter, so that the replay compares them with the model
  bench.note("reading counters");
  for (unsigned source = 0; source < bench.shape.lines; ++source)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(source, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k));
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_FEED_CNT_LO(feed, k));
  bench.note("checking invariants");
  bench.check_invariants();
  bench.check_next_seq_coverage();
  bench.check_store_balance();
  bench.note("comparing with the model");
  bench.compare_with_model();
  bench.note("checking matches against tshark");
  bench.check_match_with_tshark();
}

// Fail when the model's own records never reach the case's scenario
void expect_model_reaches(Bench &bench, const std::function<bool(const Record &)> &match, const std::string &what) {
  if (!bench.model_ran) return;
  for (auto &record : bench.model_records)
    if (match(record)) return;
  bench.fail("the case does not reach its scenario in the model: no " + what);
}

// Register map through the header
void test_reg_map(Bench &bench) {
  bench.reset();
  const BuildShape &shape = bench.shape;

  bench.note("identification and build");
  expect_equal(bench, "ID", bench.read(PFH_REG_ID), PFH_ID_VALUE);
  uint32_t build = bench.read(PFH_REG_BUILD);
  expect_equal(bench, "BUILD lines", PFH_BUILD_LINES(build), shape.lines);
  expect_equal(bench, "BUILD feeds", PFH_BUILD_FEEDS(build), shape.feeds);
  expect_equal(bench, "BUILD engines", PFH_BUILD_ENGINES(build), shape.engines);
  expect_equal(bench, "BUILD store KiB", PFH_BUILD_STORE_KIB(build), shape.store_kib);

  bench.note("reset values");
  expect_equal(bench, "STEP_LIMIT", bench.read(PFH_REG_STEP_LIMIT), PFH_STEP_LIMIT_RESET);
  expect_equal(bench, "STORE_FREE", bench.read(PFH_REG_STORE_FREE), shape.store_blocks());
  expect_equal(bench, "BANK_ACTIVE", bench.read(PFH_REG_BANK_ACTIVE), 0);
  for (unsigned feed = 0; feed < shape.feeds; ++feed) {
    std::string name = "feed " + std::to_string(feed) + " ";
    expect_equal(bench, name + "FEED_CTRL", bench.read(PFH_REG_FEED_CTRL(feed)), 0);
    // Reset quota is an equal share less the block kept ready for the feed
    expect_equal(bench, name + "QUOTA", bench.read(PFH_REG_QUOTA(feed)),
                 shape.store_blocks() / shape.feeds - 1);
    expect_equal(bench, name + "DRAIN_THRESHOLD", bench.read(PFH_REG_DRAIN_THRESHOLD(feed)),
                 PFH_DRAIN_THRESHOLD_RESET);
    expect_equal(bench, name + "HIGH_WATER", bench.read(PFH_REG_HIGH_WATER(feed)), PFH_HIGH_WATER_RESET);
    expect_equal(bench, name + "HELD", bench.read(PFH_REG_HELD(feed)), 0);
    for (uint32_t offset : {0x04u, 0x08u, 0x0Cu, 0x10u, 0x14u, 0x18u, 0x1Cu, 0x30u, 0x34u})
      expect_equal(bench, name + "register " + hex(offset), bench.read(PFH_FEED_BASE(feed) + offset), 0);
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      expect_equal(bench, name + "counter " + std::to_string(k), bench.read64(PFH_REG_FEED_CNT_LO(feed, k)), 0);
  }
  for (unsigned source = 0; source <= PFH_SRC_RECOVERY; ++source) {
    if (source >= shape.lines && source != PFH_SRC_RECOVERY) continue;
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      expect_equal(bench, "source " + std::to_string(source) + " counter " + std::to_string(k),
                   bench.read64(PFH_REG_SRC_CNT_LO(source, k)), 0);
  }

  bench.note("read-write and read-only fields");
  expect_equal(bench, "STEP_LIMIT write", bench.write(PFH_REG_STEP_LIMIT, 0x1A5), PFH_RESP_OKAY);
  expect_equal(bench, "STEP_LIMIT readback", bench.read(PFH_REG_STEP_LIMIT), 0xA5);
  bench.write(PFH_REG_STEP_LIMIT, PFH_STEP_LIMIT_RESET);
  for (uint32_t address : {PFH_REG_ID, PFH_REG_BUILD, PFH_REG_STORE_FREE, PFH_REG_BANK_ACTIVE}) {
    uint32_t before = bench.read(address);
    bench.write(address, ~before);
    expect_equal(bench, "read-only " + hex(address) + " after a write", bench.read(address), before);
  }
  for (uint32_t address : {PFH_REG_NEXT_SEQ_LO(0), PFH_REG_SESSION_LO(0), PFH_REG_STATE(0), PFH_REG_HELD(0),
                           PFH_REG_SRC_CNT_LO(0, 0), PFH_REG_FEED_CNT_LO(0, 0)}) {
    uint32_t before = bench.read(address);
    bench.write(address, ~before);
    expect_equal(bench, "read-only " + hex(address) + " after a write", bench.read(address), before);
  }

  bench.note("unmapped addresses and write-only windows");
  std::vector<uint32_t> unmapped = {0x00008, 0x00014, 0x0002C, 0x00104, 0x03000, PFH_FEED_BASE(0) + 0x58,
                                    PFH_FEED_BASE(0) + 0x2C, PFH_FEED_BASE(shape.feeds), 0x06000, 0x3FFFC,
                                    PFH_REG_FEED_CNT_LO(shape.feeds, 0), PFH_REG_MATCH_CTRL(0) + 4};
  if (shape.lines < 8) unmapped.push_back(PFH_REG_SRC_CNT_LO(shape.lines, 0));
  for (uint32_t address : unmapped) {
    unsigned response = 0;
    bench.read(address, &response);
    expect_equal(bench, "read response of unmapped " + hex(address), response, PFH_RESP_SLVERR);
    expect_equal(bench, "write response of unmapped " + hex(address), bench.write(address, 0x12345678),
                 PFH_RESP_SLVERR);
  }
  for (uint32_t address : {PFH_REG_BANK_SWAP, PFH_REG_JT(0, 0), PFH_REG_UC(0, 0, 0), PFH_REG_UC(7, 511, 3)}) {
    unsigned response = 0;
    bench.read(address, &response);
    expect_equal(bench, "read response of write-only " + hex(address), response, PFH_RESP_SLVERR);
  }

  bench.note("absent feed");
  unsigned absent = shape.feeds;
  for (uint32_t address : {PFH_REG_FEED_CTRL(absent), PFH_REG_HOLD(absent), PFH_REG_NEXT_SEQ_LO(absent)}) {
    expect_equal(bench, "write to absent feed " + hex(address), bench.write(address, 1), PFH_RESP_SLVERR);
    unsigned response = 0;
    bench.read(address, &response);
    expect_equal(bench, "read of absent feed " + hex(address), response, PFH_RESP_SLVERR);
  }

  bench.note("feed register write while enabled");
  const FeedFormat *format = find_format("bin64");
  bench.configure_feed(0, *format, 0, 1, 4250, 42500);
  bench.enable_feed(0, true);
  for (uint32_t offset = 0x04; offset <= 0x34; offset += 4) {
    if (offset == 0x2C || offset == 0x38 || offset == 0x3C) continue;
    uint32_t address = PFH_FEED_BASE(0) + offset;
    uint32_t before = bench.read(address);
    expect_equal(bench, "write to " + hex(address) + " while enabled", bench.write(address, before ^ 0x5),
                 PFH_RESP_SLVERR);
    expect_equal(bench, hex(address) + " after the refused write", bench.read(address), before);
  }
  bench.enable_feed(0, false);
  expect_equal(bench, "HOLD write while disabled", bench.write(PFH_REG_HOLD(0), 8500), PFH_RESP_OKAY);
  expect_equal(bench, "HOLD readback", bench.read(PFH_REG_HOLD(0)), 8500);

  bench.note("comparing every read with the model");
  bench.compare_with_model();
}

// Match entry staging: a staged address takes effect only on MATCH_CTRL
void test_match_stage(Bench &bench) {
  bench.reset();
  if (!bench.load_case("stage")) return;
  const FeedFormat *format = find_format("bin64");
  MicroProgram program;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/bin64.uc", program, error)) {
    bench.fail(error);
    return;
  }
  bench.load_microcode(0, program);
  bench.configure_feed(0, *format, 0, 1, 4250, 42500);
  bench.program_match({bench.case_match[0]});
  bench.enable_feed(0, true);
  const auto &frames = bench.case_lines.at(0);
  unsigned line = 0;

  // Frame 0 goes to the committed group, frame 1 to 239.7.7.7
  auto send = [&](unsigned index) {
    bench.macs[line]->append(frames[index].bytes, bench.cycle(), false);
    bench.run_until([&] { return bench.macs[line]->idle(); }, 5000, "frame " + std::to_string(index));
    bench.run(200);
  };
  send(0);
  send(1);
  uint64_t admitted = bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS));
  expect_equal(bench, "packets admitted before staging", admitted, 1);

  bench.note("staging 239.7.7.7 without a commit");
  bench.write(PFH_REG_MATCH_GROUP(0), 239u << 24 | 7u << 16 | 7u << 8 | 7u);
  send(3);
  expect_equal(bench, "packets admitted with a staged entry", bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS)),
               1);
  send(2);
  expect_equal(bench, "packets admitted from the old group", bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS)),
               2);

  bench.note("committing through MATCH_CTRL");
  bench.write(PFH_REG_MATCH_CTRL(0), PFH_MATCH_CTRL_FEED(0) | PFH_MATCH_CTRL_VALID);
  send(5);
  expect_equal(bench, "packets admitted after the commit", bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS)),
               3);
  send(4);
  expect_equal(bench, "packets admitted from the replaced group",
               bench.read64(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS)), 3);
  bench.drain(1000, 20000);
  bench.compare_with_model();
}

// NEXT_SEQ high word latched by the low word read
void test_latch(Bench &bench) {
  if (!begin_case(bench, "latch")) return;
  const auto &frames = bench.case_lines.at(0);
  auto send = [&](unsigned index) {
    bench.macs[0]->append(frames[index].bytes, bench.cycle(), false);
    bench.run_until([&] { return bench.macs[0]->idle(); }, 5000, "frame " + std::to_string(index));
    bench.run(300);
  };
  send(0);
  uint32_t low = bench.read(PFH_REG_NEXT_SEQ_LO(0));
  for (unsigned index = 1; index < 4; ++index) send(index);
  uint32_t high = bench.read(PFH_REG_NEXT_SEQ_HI(0));
  printf("  NEXT_SEQ low 0x%08x, then after three packets high 0x%08x\n", low, high);
  expect_equal(bench, "NEXT_SEQ low after one packet", low, 0xFFFFFFFFu);
  expect_equal(bench, "NEXT_SEQ high latched before the crossing", high, 1);
  uint64_t next = bench.read64(PFH_REG_NEXT_SEQ_LO(0));
  expect_equal(bench, "NEXT_SEQ after four packets", next, 0x200000002ull);
  for (unsigned index = 4; index < frames.size(); ++index) send(index);
  bench.drain(1000, 20000);
  final_checks(bench);
}

// An access on every port in the first cycle after reset ends
void test_first_cycle(Bench &bench) {
  bench.hold_reset(true);
  bench.run(4);
  if (!bench.load_case("pair")) return;

  // Queue one frame per line, a recovered packet and both register channels
  bench.axil.settings = AxilSettings{0, 0, 0};
  uint64_t release = bench.cycle() + 4;
  for (auto &line : bench.case_lines) bench.macs[line.first]->append(line.second[0].bytes, release, false);
  ParsedFrame parsed = parse_frame(bench.case_lines.begin()->second[0].bytes);
  const auto &first = bench.case_lines.begin()->second[0].bytes;
  bench.server.queue_packet(0, std::vector<uint8_t>(first.begin() + parsed.payload_offset,
                                                     first.begin() + parsed.payload_offset + parsed.payload_length),
                            release, false);
  bench.run(4);
  bench.hold_reset(false);
  bench.axil.post_write(PFH_REG_STEP_LIMIT, 33);
  bench.axil.post_read(PFH_REG_ID);

  bench.run_until([&] { return bench.idle_inputs(); }, 5000, "the first-cycle accesses");
  printf("  reset ends at cycle %" PRIu64 "\n", release);
  for (auto &frame : bench.log.frames) {
    printf("  line %u first beat at cycle %" PRIu64 "\n", frame.line, frame.beat_cycles[0]);
    if (frame.beat_cycles[0] != release)
      bench.fail("line " + std::to_string(frame.line) + " did not take its first beat in the first cycle");
  }
  if (bench.log.frames.size() != bench.case_lines.size()) bench.fail("not every line took its frame");
  if (bench.log.recovered.size() != 1) bench.fail("s_rcv did not take the recovered packet");
  for (auto &packet : bench.log.recovered) {
    printf("  s_rcv prefix beat at cycle %" PRIu64 "\n", packet.prefix_cycle);
    if (packet.prefix_cycle != release) bench.fail("s_rcv did not take the prefix beat in the first cycle");
  }
  for (auto &access : bench.log.accesses) {
    uint64_t cycle = access.write ? std::max(access.address_cycle, access.data_cycle) : access.address_cycle;
    printf("  %s accepted at cycle %" PRIu64 "\n", access.write ? "write" : "read", cycle);
    if (access.address_cycle != release || (access.write && access.data_cycle != release))
      bench.fail(std::string(access.write ? "write" : "read") + " was not accepted in the first cycle (cycle " +
                 std::to_string(cycle) + ", release " + std::to_string(release) + ")");
  }
  expect_equal(bench, "STEP_LIMIT written in the first cycle", bench.read(PFH_REG_STEP_LIMIT), 33);
  bench.axil.settings = AxilSettings();
  bench.drain(500, 20000);
  for (unsigned source = 0; source < bench.shape.lines; ++source)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(source, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k));
  bench.compare_with_model();
}

// Reset in the middle of traffic
void test_reset_traffic(Bench &bench) {
  if (!begin_case(bench, "pair")) return;
  bench.start_lines(pair_settings(bench, 150));
  bench.run_until([&] { return bench.records.size() >= 60; }, 200000, "60 records");
  bench.run_until([&] { return bench.top->s_line_tvalid & 1 && !(bench.top->s_line_tlast & 1); }, 5000,
                  "a frame in progress");
  bench.note("reset with frames in progress");
  bench.reset(12);
  uint64_t reset_low = bench.log.reset_low_cycles.back();
  uint64_t reset_end = bench.log.reset_high_cycles.back();
  printf("  reset from cycle %" PRIu64 ", first cycle after it %" PRIu64 "\n", reset_low, reset_end);
  // Hold new frames while the feeds are configured, because a packet whose
  // header completes within the decision slack of the enable may be taken or not
  bench.note("configuring again while the cut frames end");
  for (auto &mac : bench.macs) mac->pause_until(UINT64_MAX);
  bench.standard_setup();
  uint64_t enabled = bench.cycle();
  printf("  feeds enabled again at cycle %" PRIu64 "\n", enabled);
  for (auto &mac : bench.macs) mac->pause_until(enabled + 128);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 200000);

  // Name the frames cut by the reset
  unsigned cut = 0;
  for (auto &frame : bench.log.frames) {
    if (frame.beat_cycles.empty() || frame.beat_cycles.front() >= reset_low || frame.beat_cycles.back() < reset_low)
      continue;
    ++cut;
    ParsedFrame parsed = parse_frame(frame.bytes);
    uint64_t unit = parsed.udp && parsed.payload_length >= 12 ? frame.bytes[parsed.payload_offset + 4] : 0;
    for (unsigned k = 5; k < 12 && parsed.udp && parsed.payload_length >= 12; ++k)
      unit = unit << 8 | frame.bytes[parsed.payload_offset + k];
    printf("  line %u frame %u (unit %" PRIu64 ") cut by the reset: first beat at cycle %" PRIu64
           ", last at %" PRIu64 "\n",
           frame.line, frame.number, unit, frame.beat_cycles.front(), frame.beat_cycles.back());
  }
  if (cut == 0) bench.fail("no frame was in progress across the reset");

  // Check that no record after the reset carries a time from before it
  unsigned early = 0;
  for (auto &record : bench.records) {
    bool stamped = record.kind() == PFH_KIND_MESSAGE || record.kind() == PFH_KIND_ERROR;
    if (record.epoch != bench.log.reset_low_cycles.size() || !stamped) continue;
    if (record.time() < bench.tod_base + reset_end && early++ < 5)
      bench.fail("record after the reset carries an ingress time from before it: " + record.describe());
  }
  final_checks(bench);
}

// Reset in the middle of AXI4-Lite accesses
void test_reset_axil(Bench &bench) {
  bench.reset();
  Vpfh_top &dut = *bench.top;

  bench.note("reset between a write address and its data");
  bench.axil.settings = AxilSettings{0, 40, 0};
  bench.axil.post_write(PFH_REG_STEP_LIMIT, 9);
  bench.run_until([&] { return bench.axil.write_address_taken(); }, 200, "the write address");
  bench.reset(6);
  bench.axil.settings = AxilSettings();
  expect_equal(bench, "STEP_LIMIT after reset", bench.read(PFH_REG_STEP_LIMIT), PFH_STEP_LIMIT_RESET);

  bench.note("reset with a read response waiting");
  bench.axil.settings = AxilSettings{0, 0, 40};
  bench.axil.post_read(PFH_REG_ID);
  bench.run_until([&] { return bench.top->s_axil_rvalid != 0; }, 200, "the read response");
  bench.reset(6);
  if (dut.s_axil_rvalid) bench.fail("rvalid stays high after reset");

  bench.note("reset with a write response waiting");
  bench.axil.post_write(PFH_REG_HOLD(0), 4250);
  bench.run_until([&] { return bench.top->s_axil_bvalid != 0; }, 200, "the write response");
  bench.reset(6);
  bench.axil.settings = AxilSettings();
  expect_equal(bench, "HOLD after reset", bench.read(PFH_REG_HOLD(0)), 0);

  bench.note("accesses after the resets");
  for (unsigned i = 0; i < 20; ++i) {
    uint32_t value = uint32_t(bench.random() & 0xFF);
    bench.write(PFH_REG_STEP_LIMIT, value);
    expect_equal(bench, "STEP_LIMIT readback", bench.read(PFH_REG_STEP_LIMIT), value);
  }
  bench.compare_with_model();
}

// In-order traffic of one feed pair, B skewed, no loss
void test_pair(Bench &bench, const std::string &name) {
  if (!begin_case(bench, name)) return;
  run_traffic(bench, pair_settings(bench, 300), 2000000);
  final_checks(bench);
}

void test_in_order(Bench &bench) { test_pair(bench, "pair"); }
void test_le32_pair(Bench &bench) { test_pair(bench, "le32_pair"); }
void test_stopbit_pair(Bench &bench) { test_pair(bench, "stopbit_pair"); }
void test_wrap(Bench &bench) { test_pair(bench, "wrap"); }
void test_duplicates(Bench &bench) { test_pair(bench, "duplicates"); }
void test_match(Bench &bench) { test_pair(bench, "match"); }

// Both lines present one unit in the same cycle
void test_same_cycle(Bench &bench) {
  if (!begin_case(bench, "same_cycle")) return;
  run_traffic(bench, pair_settings(bench, 0), 2000000);
  unsigned from_b = 0;
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_MESSAGE && record.source() % 2) ++from_b;
  printf("  %u message records came from the B line\n", from_b);
  final_checks(bench);
}

// B delivers 100 to 109 after A delivered 100 to 104
void test_trim(Bench &bench) {
  if (!begin_case(bench, "trim")) return;
  run_traffic(bench, pair_settings(bench, param(bench, "b_delay_cycles", 400)), 2000000);
  final_checks(bench);
}

// Malformed packets on A with good copies on B
void test_malformed(Bench &bench) {
  if (!begin_case(bench, "malformed")) return;
  run_traffic(bench, pair_settings(bench, param(bench, "b_delay_cycles", 300)), 2000000);
  final_checks(bench);
}

// Framing faults and an unknown type on A, good copies on B
void test_framing(Bench &bench) {
  if (!begin_case(bench, "framing")) return;
  run_traffic(bench, pair_settings(bench, param(bench, "b_delay_cycles", 300)), 2000000);
  final_checks(bench);
  for (unsigned cause : {PFH_CAUSE_LEN_PAST_END, PFH_CAUSE_ZERO_LEN, PFH_CAUSE_OVERSIZE, PFH_CAUSE_UNKNOWN_TYPE})
    expect_model_reaches(
        bench, [&](const Record &r) { return r.kind() == PFH_KIND_ERROR && r.index() == cause; },
        "error record with cause " + std::to_string(cause));
}

// Random output backpressure. The four feeds of the large build are spaced
// so that the stalled output still outruns them, because line drops under
// overload depend on timing the model does not follow.
void test_backpressure(Bench &bench) {
  bool large = bench.shape.lines == 8;
  if (!begin_case(bench, large ? "quad" : "pair")) return;
  bench.sink_ready = 0.35;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  if (large)
    for (auto &entry : settings) entry.second.min_idle_cycles = 60;
  run_traffic(bench, settings, 4000000);
  final_checks(bench);
}

// Full-rate input against a stalled output. Frames dropped at the lines
// depend on timing the model does not follow, so only the invariants are
// checked here.
void test_overload(Bench &bench) {
  if (!begin_case(bench, bench.shape.lines == 8 ? "quad" : "pair")) return;
  bench.sink_ready = 0.35;
  run_traffic(bench, pair_settings(bench, 200), 4000000);
  if (bench.records.empty()) bench.fail("the block emitted no record");
  bench.note("checking invariants only");
  bench.check_invariants();
  bench.check_next_seq_coverage();
  bench.check_store_balance();
}

// Latency of every message at light load
void test_latency(Bench &bench) {
  if (!begin_case(bench, "light")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 0);
  for (auto &entry : settings) entry.second.min_idle_cycles = 64;
  run_traffic(bench, settings, 2000000);
  std::vector<LatencySample> samples = bench.message_latency();
  uint64_t worst = 0, total = 0;
  for (auto &sample : samples) {
    worst = std::max(worst, sample.cycles);
    total += sample.cycles;
  }
  size_t over = std::count_if(samples.begin(), samples.end(), [](const LatencySample &s) { return s.cycles > 40; });
  size_t messages = 0;
  for (auto &frame : bench.case_lines.begin()->second) {
    ParsedFrame parsed = parse_frame(frame.bytes);
    messages += parsed.udp ? (parsed.payload_length - 16) / 32 : 0;
  }
  printf("  latency, %s build, make test: %zu of %zu messages measured, worst %" PRIu64 " cycles, mean %.1f, "
         "limit 40, %zu over\n",
         compiled_build_name(), samples.size(), messages, worst, samples.empty() ? 0.0 : double(total) / samples.size(),
         over);
  if (samples.size() != messages) bench.fail("not every message was measured");
  if (over) bench.fail(std::to_string(over) + " messages took more than 40 cycles");
  final_checks(bench);
}

// Independent 1% loss on both lines with skew, repaired by the other line.
// The patterns never drop one packet on both lines, so no gap record is due.
void test_loss_skew(Bench &bench) {
  if (!begin_case(bench, "pair")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 1500);
  for (auto &entry : settings)
    for (unsigned n = 0; n < bench.case_lines.at(entry.first).size(); ++n)
      if (entry.first % 2 ? n % 89 == 30 : n % 97 == 7) entry.second.lose.insert(n);
  run_traffic(bench, settings, 2000000);
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)
      bench.fail("gap record although one line delivered every packet: " + record.describe());
  final_checks(bench);
}

// Frame errors on the leading line, repaired by the skewed line
void test_frame_error_leading(Bench &bench) {
  if (!begin_case(bench, "pair")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 600);
  for (auto &entry : settings)
    if (entry.first % 2 == 0)
      for (unsigned n = 0; n < bench.case_lines.at(entry.first).size(); ++n)
        if (n % 23 == 4) entry.second.error.insert(n);
  run_traffic(bench, settings, 2000000);
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)
      bench.fail("gap record although the other line delivered the packet: " + record.describe());
  final_checks(bench);
}

// Packets lost on both lines, recovered through m_req and s_rcv
void test_recovery(Bench &bench, uint32_t policy) {
  if (!begin_case(bench, "pair", policy)) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  for (auto &entry : settings)
    for (unsigned n : {40u, 41u, 90u, 150u}) entry.second.lose.insert(n);
  bench.server.settings.delay_cycles = 1500;
  bench.server.settings.ready = 0.5;
  bench.server.settings.valid = 0.7;
  run_traffic(bench, settings, 2000000);
  bench.drain(20000, 400000);
  unsigned recovered = 0;
  for (auto &record : bench.records) recovered += record.kind() == PFH_KIND_MESSAGE && (record.flags() & PFH_FLAG_RECOVERED);
  printf("  %zu requests, %zu recovered packets, %u recovered records\n", bench.log.requests.size(),
         bench.log.recovered.size(), recovered);
  if (bench.log.requests.empty()) bench.fail("no recovery request for packets lost on both lines");
  final_checks(bench);
}

void test_recovery_stall(Bench &bench) { test_recovery(bench, 0); }
void test_recovery_publish(Bench &bench) { test_recovery(bench, PFH_FEED_CTRL_PUBLISH); }

// B's one packet fills the two ranges A lost
void test_two_ranges(Bench &bench) {
  if (!begin_case(bench, "two_ranges")) return;
  run_traffic(bench, pair_settings(bench, param(bench, "b_delay_cycles", 2000)), 2000000);
  final_checks(bench);
  for (uint64_t unit : {102u, 106u})
    expect_model_reaches(
        bench, [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.sequence() == unit && r.source() % 2; },
        "record of unit " + std::to_string(unit) + " from line B");
}

// New session while an old-session packet is missing on both lines
void test_session_change(Bench &bench) {
  if (!begin_case(bench, "session_change")) return;
  bench.server.settings.delay_cycles = 1000;
  run_traffic(bench, pair_settings(bench, 200), 2000000);
  bench.drain(20000, 400000);
  final_checks(bench);
  expect_model_reaches(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; }, "session record");
}

// Stall policy, a range lost on both lines and never recovered, small quota
void test_over_quota_stall(Bench &bench) {
  if (!begin_case(bench, "pair")) return;
  bench.enable_feed(0, false);
  bench.write(PFH_REG_HOLD(0), PFH_HOLD_MAX);
  bench.write(PFH_REG_ABANDON(0), PFH_HOLD_MAX);
  bench.write(PFH_REG_QUOTA(0), 96);
  bench.enable_feed(0, true);
  bench.server.settings.enabled = false;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  for (auto &entry : settings) entry.second.lose.insert(40);
  run_traffic(bench, settings, 2000000);
  final_checks(bench);
  expect_model_reaches(
      bench, [](const Record &r) { return r.kind() == PFH_KIND_GAP && r.index() == PFH_CAUSE_QUOTA; },
      "gap record with cause quota");
}

// Light load with one packet recovered, then back to cut-through latency
void test_return_to_direct(Bench &bench) {
  if (!begin_case(bench, "light")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 0);
  for (auto &entry : settings) {
    entry.second.min_idle_cycles = 64;
    entry.second.lose.insert(30);
  }
  bench.server.settings.delay_cycles = 1000;
  run_traffic(bench, settings, 2000000);
  bench.drain(20000, 400000);

  // Messages of packets well after the recovery must meet the light-load limit
  std::vector<LatencySample> samples = bench.message_latency();
  uint64_t worst = 0;
  size_t measured = 0, over = 0;
  for (auto &sample : samples) {
    if (sample.sequence < 60) continue;
    ++measured;
    worst = std::max(worst, sample.cycles);
    over += sample.cycles > 40;
  }
  printf("  latency after the recovery, %s build, make test: %zu messages, worst %" PRIu64 " cycles, limit 40\n",
         compiled_build_name(), measured, worst);
  if (measured == 0) bench.fail("no message after the recovery was measured");
  if (over) bench.fail(std::to_string(over) + " messages after the recovery took more than 40 cycles");
  bench.read(PFH_REG_STATE(0));
  final_checks(bench);
}

// Load a program into a slot's shadow bank and leave the active bank alone
unsigned load_shadow(Bench &bench, unsigned slot, const MicroProgram &program) {
  unsigned refused = 0;
  for (uint32_t p = 0; p < program.words.size(); ++p)
    for (uint32_t w = 0; w < 4; ++w)
      refused += bench.write(PFH_REG_UC(slot, p, w), program.words[p][w]) != PFH_RESP_OKAY;
  for (auto &entry : program.jump_table)
    refused += bench.write(PFH_REG_JT(slot, entry.first), PFH_JT_ENTRY(entry.second)) != PFH_RESP_OKAY;
  return refused;
}

// Bank swap inside a busy feed, between two long packets
void test_bank_swap(Bench &bench) {
  if (!begin_case(bench, "bank_swap")) return;
  MicroProgram alternate;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/bin64_alt.uc", alternate, error)) {
    bench.fail(error);
    return;
  }

  // Fill the shadow bank with the alternate program
  bench.note("loading bin64_alt into the shadow bank of slot 0");
  unsigned refused = load_shadow(bench, 0, alternate);
  if (refused) bench.fail(std::to_string(refused) + " writes to the idle shadow bank refused");
  uint32_t active_before = bench.read(PFH_REG_BANK_ACTIVE) & 1;

  // Run until the chosen packet is well under way
  unsigned swap_packet = unsigned(param(bench, "swap_packet", 3));
  unsigned line = bench.case_lines.begin()->first;
  uint32_t line_bit = 1u << line;
  bench.start_lines(pair_settings(bench, 0));
  bench.run_until([&] { return bench.log.frames.size() >= swap_packet; }, 200000, "the packets before the swap");
  bench.run_until([&] { return (bench.top->s_line_tvalid & line_bit) != 0; }, 5000, "the swap packet");
  uint64_t packet_start = bench.cycle();
  unsigned beats = 0;
  bench.run_until(
      [&] {
        beats += (bench.top->s_line_tvalid & bench.top->s_line_tready & line_bit) != 0;
        return beats >= 100;
      },
      5000, "100 beats of the swap packet");
  printf("  packet %u started at cycle %" PRIu64 ", swapping at cycle %" PRIu64 "\n", swap_packet, packet_start,
         bench.cycle());

  // Swap, then try the old bank while its packet is still arriving
  bench.note("swapping slot 0 mid-packet");
  expect_equal(bench, "BANK_SWAP response", bench.write(PFH_REG_BANK_SWAP, 1), PFH_RESP_OKAY);
  expect_equal(bench, "BANK_ACTIVE after the swap", bench.read(PFH_REG_BANK_ACTIVE) & 1, active_before ^ 1);
  uint64_t busy_write_cycle = bench.cycle();
  unsigned word_response = bench.write(PFH_REG_UC(0, 500, 3), 0);
  unsigned jump_response = bench.write(PFH_REG_JT(0, 0x41), PFH_JT_ENTRY(0));
  unsigned swap_response = bench.write(PFH_REG_BANK_SWAP, 1);
  printf("  writes to the busy bank at cycles %" PRIu64 " to %" PRIu64 ": microword %u, jump %u, swap %u\n",
         busy_write_cycle, bench.cycle(), word_response, jump_response, swap_response);
  uint64_t refused_until = bench.cycle();

  // Poll BANK_BUSY until the old bank is free
  std::vector<std::pair<uint64_t, uint32_t>> polls;
  bench.run_until(
      [&] {
        uint32_t busy = bench.read(PFH_REG_BANK_BUSY);
        polls.push_back({bench.log.accesses.back().address_cycle, busy & 1});
        return (busy & 1) == 0;
      },
      20000, "the old bank to become free");
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 200000);

  // Find the swap packet's last byte and its last record
  uint64_t swap_sequence = 1 + swap_packet;
  uint64_t last_byte = 0, last_record = 0;
  for (auto &frame : bench.log.frames)
    if (frame.line == line && frame.number == swap_packet) last_byte = frame.beat_cycles.back();
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == swap_sequence)
      last_record = std::max(last_record, record.valid_cycle);
  printf("  packet %u: last beat at cycle %" PRIu64 ", last record at cycle %" PRIu64 ", %zu BANK_BUSY reads\n",
         swap_packet, last_byte, last_record, polls.size());
  if (refused_until >= last_byte) bench.fail("the busy-bank writes did not finish before the old packet ended");
  if (polls.empty() || polls.front().second != 1) bench.fail("BANK_BUSY did not show the old bank busy after the swap");
  for (auto &poll : polls) {
    if (poll.second == 1 && last_record && poll.first > last_record)
      bench.fail("BANK_BUSY read at cycle " + std::to_string(poll.first) +
                 " still busy after the old bank's last record");
    if (poll.second == 0 && poll.first <= last_byte)
      bench.fail("BANK_BUSY read at cycle " + std::to_string(poll.first) + " free before the old packet's last beat");
  }

  // The freed bank takes writes again
  expect_equal(bench, "microword write to the freed bank", bench.write(PFH_REG_UC(0, 500, 3), 0), PFH_RESP_OKAY);

  // Every message keeps the bank of its packet
  unsigned old_bank = 0, new_bank = 0;
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_MESSAGE) continue;
    bool alternate_action = record.action() >= 0x11 && record.action() <= 0x13;
    bool expect_alternate = record.sequence() > swap_sequence;
    (alternate_action ? new_bank : old_bank)++;
    if (alternate_action != expect_alternate) {
      bench.fail("message of packet " + std::to_string(record.sequence()) + " ran from the wrong bank: " +
                 record.describe());
      break;
    }
  }
  printf("  %u records from the old bank, %u from the new bank\n", old_bank, new_bank);
  final_checks(bench);
  expect_model_reaches(
      bench,
      [&](const Record &r) {
        return r.kind() == PFH_KIND_MESSAGE && r.sequence() == swap_sequence + 1 && r.action() == 0x11;
      },
      "record of the packet after the swap from bin64_alt");
}

// Seventeen gaps open on one feed, one message a packet
void test_gap_table(Bench &bench, uint32_t policy) {
  if (!begin_case(bench, "gap_table", policy)) return;

  // Stall holds every gap. Publish-through publishes each gap before the next
  // packet, and the hold time puts its deadlines midway between packets.
  bench.enable_feed(0, false);
  bench.write(PFH_REG_HOLD(0), policy ? 2337 : 20000);
  bench.write(PFH_REG_ABANDON(0), 30000);
  bench.enable_feed(0, true);
  bench.server.settings.enabled = false;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 0);
  for (auto &entry : settings)
    for (unsigned n = 1; n <= 33; n += 2) entry.second.lose.insert(n);
  run_traffic(bench, settings, 2000000);

  // Let every abandon deadline pass
  bench.run(32000);
  bench.drain(2000, 200000);
  final_checks(bench);
  unsigned kind = policy ? PFH_KIND_ABANDON : PFH_KIND_GAP;
  expect_model_reaches(
      bench, [&](const Record &r) { return r.kind() == kind && r.index() == PFH_CAUSE_TABLE_FULL; },
      std::string(policy ? "abandoned-gap" : "gap") + " record with cause gap table full");
}

void test_gap_table_stall(Bench &bench) { test_gap_table(bench, 0); }
void test_gap_table_publish(Bench &bench) { test_gap_table(bench, PFH_FEED_CTRL_PUBLISH); }

// A deferred copy at the head of line B with B's next packet ready behind it
void test_defer_head(Bench &bench) {
  if (!begin_case(bench, "defer_head")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, param(bench, "b_skew_cycles", 68));

  // A's first long packet ends with a frame error, its second is clean
  for (auto &entry : settings)
    if (entry.first % 2 == 0) entry.second.error.insert(0);
  run_traffic(bench, settings, 2000000);
  final_checks(bench);
  expect_model_reaches(
      bench, [](const Record &r) { return r.kind() == PFH_KIND_ERROR && r.index() == PFH_CAUSE_FRAME_ERROR; },
      "frame error record");
  for (uint64_t unit : {129u, 130u, 170u})
    expect_model_reaches(
        bench, [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.sequence() == unit && r.source() % 2; },
        "record of unit " + std::to_string(unit) + " from line B");
}

// New-session data reaches the high-water mark with only the boundary left
void test_session_high_water(Bench &bench) {
  if (!begin_case(bench, "session_high_water")) return;
  const uint32_t hold = 200000;
  bench.enable_feed(0, false);
  bench.write(PFH_REG_HOLD(0), hold);
  bench.write(PFH_REG_ABANDON(0), 2 * hold);
  bench.write(PFH_REG_QUOTA(0), 96);
  bench.enable_feed(0, true);
  bench.server.settings.enabled = false;
  run_traffic(bench, pair_settings(bench, 200), 2000000);

  // The session must end long before its hold time
  uint64_t first_new = 0;
  unsigned old_packets = unsigned(param(bench, "old_packets", 20));
  for (auto &frame : bench.log.frames)
    if (frame.number == old_packets - 1 && frame.line % 2 == 0) first_new = frame.beat_cycles.front();
  uint64_t session_cycle = 0;
  for (auto &record : bench.records)
    if (record.kind() == PFH_KIND_SESSION && !session_cycle) session_cycle = record.valid_cycle;
  printf("  new session from cycle %" PRIu64 ", session record at cycle %" PRIu64 ", hold %u\n", first_new,
         session_cycle, hold);
  if (!session_cycle) bench.fail("no session record");
  else if (session_cycle - first_new >= hold) bench.fail("the old session ran its whole hold time");
  bench.read(PFH_REG_STATE(0));
  final_checks(bench);
  expect_model_reaches(bench, [](const Record &r) { return r.kind() == PFH_KIND_SESSION; }, "session record");
}

// Gap records of several feeds under output backpressure
void test_inserted_backpressure(Bench &bench) {
  if (!begin_case(bench, "quad", PFH_FEED_CTRL_PUBLISH)) return;
  bench.sink_ready = 0.35;
  bench.server.settings.delay_cycles = 1500;
  bench.server.settings.loss = 0.3;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  for (auto &entry : settings) {
    unsigned feed = entry.first / 2;
    entry.second.min_idle_cycles = 60;
    for (unsigned n : {20 + 7 * feed, 70 + 5 * feed, 120u}) entry.second.lose.insert(n);
  }
  run_traffic(bench, settings, 4000000);

  // Let every abandon deadline pass
  bench.run(45000);
  bench.drain(2000, 400000);
  std::map<unsigned, unsigned> inserted;
  for (auto &record : bench.records)
    if (record.kind() != PFH_KIND_MESSAGE) inserted[record.feed()]++;
  for (auto &entry : inserted) printf("  feed %u: %u inserted records\n", entry.first, entry.second);
  final_checks(bench);
  std::set<unsigned> feeds_with_gaps;
  for (auto &record : bench.model_records)
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) feeds_with_gaps.insert(record.feed());
  if (bench.model_ran && feeds_with_gaps.size() < 2) bench.fail("the model has gap records on fewer than two feeds");
}

// Print and check latency of the message records of the given feeds
void check_latency(Bench &bench, const std::string &what, const std::set<unsigned> &feeds, size_t expected) {
  std::vector<LatencySample> samples = bench.message_latency();
  uint64_t worst = 0, total = 0;
  size_t measured = 0, over = 0;
  for (auto &sample : samples) {
    if (!feeds.count(sample.feed)) continue;
    ++measured;
    worst = std::max(worst, sample.cycles);
    total += sample.cycles;
    over += sample.cycles > 40;
  }
  printf("  %s latency, %s build, make test: %zu of %zu messages measured, worst %" PRIu64
         " cycles, mean %.1f, limit 40, %zu over\n",
         what.c_str(), compiled_build_name(), measured, expected, worst, measured ? double(total) / measured : 0.0,
         over);
  if (measured != expected) bench.fail("not every message was measured");
  if (over) bench.fail(std::to_string(over) + " messages took more than 40 cycles");
}

// Messages of the A-line frames of the given feeds, 32 bytes each after a 16-byte header
size_t bin64_messages(Bench &bench, const std::set<unsigned> &feeds, const std::map<unsigned, MacSettings> &settings) {
  size_t messages = 0;
  for (unsigned feed : feeds) {
    unsigned line = bench.shape.lines == 8 ? 2 * feed : 0;
    const auto &frames = bench.case_lines.at(line);
    for (unsigned n = 0; n < frames.size(); ++n) {
      if (settings.at(line).lose.count(n)) continue;
      ParsedFrame parsed = parse_frame(frames[n].bytes);
      messages += parsed.udp ? (parsed.payload_length - 16) / 32 : 0;
    }
  }
  return messages;
}

// Uniform 32-byte messages at full rate on every feed, both lines
void test_full_load_latency(Bench &bench) {
  if (!begin_case(bench, "full_load")) return;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  run_traffic(bench, settings, 4000000);
  std::set<unsigned> feeds;
  for (auto &entry : bench.case_formats) feeds.insert(entry.first);
  check_latency(bench, "full-load", feeds, bin64_messages(bench, feeds, settings));
  final_checks(bench);
}

// Feed 0 catches up after a recovery while the other feeds run at full rate
void test_catch_up(Bench &bench) {
  if (!begin_case(bench, "full_load")) return;
  bench.server.settings.delay_cycles = 1500;
  std::map<unsigned, MacSettings> settings = pair_settings(bench, 200);
  for (unsigned line : {0u, 1u})
    for (unsigned n = 10; n < 20; ++n) settings[line].lose.insert(n);
  run_traffic(bench, settings, 4000000);
  bench.drain(20000, 400000);
  unsigned recovered = 0;
  for (auto &record : bench.records)
    recovered += record.kind() == PFH_KIND_MESSAGE && (record.flags() & PFH_FLAG_RECOVERED);
  printf("  feed 0: %zu requests, %zu recovered packets, %u recovered records\n", bench.log.requests.size(),
         bench.log.recovered.size(), recovered);
  if (bench.log.recovered.empty()) bench.fail("feed 0 recovered nothing");
  check_latency(bench, "other feeds' catch-up", {1, 2, 3}, bin64_messages(bench, {1, 2, 3}, settings));
  final_checks(bench);
}

// Team microcode run through the model's engine
void test_microcode(Bench &bench) {
  bench.check_microcode("bin64", "pair", 3.0);
  bench.check_microcode("le32", "le32_pair", 3.0);
  bench.check_microcode("stopbit", "stopbit_pair", 3.0);
}

void test_engine_order(Bench &bench);
void test_reset_first_beat(Bench &bench);
void test_reset_empty(Bench &bench);
void test_random_formats(Bench &bench);

// Acceptance targets, in tests_targets.cpp
void test_full_rate(Bench &bench);
void test_skew_loss_none(Bench &bench);
void test_skew_loss_half(Bench &bench);
void test_skew_loss_edge(Bench &bench);
void test_store_envelope(Bench &bench);
void test_output_stall_drop(Bench &bench);
void test_start_gap(Bench &bench);
void test_give_back_fill(Bench &bench);

// Random held mode under loss, in tests_loss.cpp
void test_loss_random(Bench &bench);
void test_ooo_header_order(Bench &bench);
void test_recovered_tail_order(Bench &bench);

const std::vector<TestEntry> &all_tests() {
  static const std::vector<TestEntry> tests = {
      {"microcode", test_microcode},
      {"reg_map", test_reg_map},
      {"match_stage", test_match_stage},
      {"latch", test_latch},
      {"first_cycle", test_first_cycle},
      {"reset_traffic", test_reset_traffic},
      {"reset_axil", test_reset_axil},
      {"in_order", test_in_order},
      {"le32_pair", test_le32_pair},
      {"stopbit_pair", test_stopbit_pair},
      {"duplicates", test_duplicates},
      {"trim", test_trim},
      {"same_cycle", test_same_cycle},
      {"wrap", test_wrap},
      {"backpressure", test_backpressure},
      {"overload", test_overload},
      {"malformed", test_malformed},
      {"framing", test_framing},
      {"match", test_match},
      {"latency", test_latency},
      {"loss_skew", test_loss_skew},
      {"frame_error_leading", test_frame_error_leading},
      {"two_ranges", test_two_ranges},
      {"session_change", test_session_change},
      {"over_quota_stall", test_over_quota_stall},
      {"return_to_direct", test_return_to_direct},
      {"recovery_stall", test_recovery_stall},
      {"recovery_publish", test_recovery_publish},
      {"bank_swap", test_bank_swap},
      {"gap_table_stall", test_gap_table_stall},
      {"gap_table_publish", test_gap_table_publish},
      {"defer_head", test_defer_head},
      {"session_high_water", test_session_high_water},
      {"inserted_backpressure", test_inserted_backpressure},
      {"full_load_latency", test_full_load_latency},
      {"catch_up", test_catch_up},
      {"engine_order", test_engine_order},
      {"reset_first_beat", test_reset_first_beat},
      {"reset_empty", test_reset_empty},
      {"random_formats", test_random_formats},
      {"full_rate", test_full_rate},
      {"skew_loss_none", test_skew_loss_none},
      {"skew_loss_half", test_skew_loss_half},
      {"skew_loss_edge", test_skew_loss_edge},
      {"store_envelope", test_store_envelope},
      {"output_stall_drop", test_output_stall_drop},
      {"start_gap", test_start_gap},
      {"give_back_fill", test_give_back_fill},
      {"loss_random", test_loss_random},
      {"ooo_header_order", test_ooo_header_order},
      {"recovered_tail_order", test_recovered_tail_order},
  };
  return tests;
}
