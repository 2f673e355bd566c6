// Reset edge tests

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>

#include "Vpfh_top.h"
#include "bench.h"
#include "frame_parse.h"
#include "tests.h"

extern "C" {
#include "pfh_regs.h"
}

// Reset one cycle after a frame's first beat, and a frame starting in the first cycle after reset
void test_reset_first_beat(Bench &bench) {
  bench.reset();
  if (!bench.load_case("pair")) return;
  bench.note("configuring");
  if (!bench.standard_setup()) return;
  const std::vector<uint8_t> &first = bench.case_lines.at(0).front().bytes;
  const std::vector<uint8_t> &second = bench.case_lines.at(1).front().bytes;

  // Reset in the cycle after line 0 takes the first beat of a frame
  bench.note("starting a frame on line 0");
  bench.macs[0]->append(first, bench.cycle() + 10, false);
  bench.run_until([&] { return (bench.top->s_line_tvalid & 1) != 0; }, 1000, "the first beat on line 0");
  const unsigned reset_cycles = 8;
  uint64_t reset_low = bench.cycle();
  uint64_t reset_end = reset_low + reset_cycles;
  bench.macs[1]->append(second, reset_end, false);
  bench.reset(reset_cycles);
  printf("  reset from cycle %" PRIu64 ", first cycle after it %" PRIu64 "\n", reset_low, reset_end);
  bench.run(100);

  // Check where the two frames fell
  for (auto &frame : bench.log.frames) {
    if (frame.beat_cycles.empty()) continue;
    printf("  line %u frame %u: first beat at cycle %" PRIu64 ", last at %" PRIu64 "\n", frame.line, frame.number,
           frame.beat_cycles.front(), frame.beat_cycles.back());
    if (frame.line == 0 && (frame.beat_cycles.front() + 1 != reset_low || frame.beat_cycles.back() < reset_end))
      bench.fail("line 0's frame does not straddle the reset from the cycle before it");
    if (frame.line == 1 && frame.beat_cycles.front() != reset_end)
      bench.fail("line 1's frame did not start in the first cycle after reset");
  }
  if (bench.log.frames.size() != 2) bench.fail("expected two frames around the reset");

  // Read the line counters before the block is configured again
  bench.note("reading the line counters");
  for (unsigned line = 0; line < 2; ++line)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(line, k));

  // Configure again and run the pair case, which must go through untouched
  bench.note("configuring again and sending the pair case");
  bench.standard_setup();
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
    if (line.first % 2) mac.skew_cycles = 150;
    settings[line.first] = mac;
  }
  bench.start_lines(settings);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 200000);

  final_checks(bench);
}

// The traffic that follows reset_traffic's reset, without a reset: the feed starts 21 units late
void test_start_gap(Bench &bench) {
  bench.reset();
  if (!bench.load_case("pair")) return;
  bench.note("configuring");
  if (!bench.standard_setup()) return;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
    if (line.first % 2) mac.skew_cycles = 150;
    for (unsigned n = 0; n < 21; ++n) mac.lose.insert(n);
    settings[line.first] = mac;
  }
  bench.note("sending the pair case without its first 21 packets");
  bench.start_lines(settings);
  bench.run_until([&] { return bench.idle_inputs(); }, 400000, "the lines to finish");
  bench.drain(2000, 200000);

  final_checks(bench);
}

namespace {

// Read every counter of the lines, the recovery input and the feeds
std::map<uint32_t, uint64_t> read_counters(Bench &bench) {
  std::map<uint32_t, uint64_t> values;
  for (unsigned source = 0; source < bench.shape.lines; ++source)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      values[PFH_REG_SRC_CNT_LO(source, k)] = bench.read64(PFH_REG_SRC_CNT_LO(source, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
    values[PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k)] = bench.read64(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k));
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k)
      values[PFH_REG_FEED_CNT_LO(feed, k)] = bench.read64(PFH_REG_FEED_CNT_LO(feed, k));
  return values;
}

// Fail unless the first frame of each line in the epoch has the given payload lengths
void expect_first_payloads(Bench &bench, unsigned epoch, const std::map<unsigned, std::set<uint32_t>> &lengths) {
  uint64_t from = bench.log.reset_high_cycles.at(epoch - 1);
  for (auto &entry : lengths) {
    const LineFrame *first = nullptr;
    for (auto &frame : bench.log.frames)
      if (frame.line == entry.first && !frame.beat_cycles.empty() && frame.beat_cycles.front() >= from) {
        first = &frame;
        break;
      }
    ParsedFrame parsed = first ? parse_frame(first->bytes) : ParsedFrame();
    if (!first || !parsed.udp || !entry.second.count(parsed.payload_length)) {
      bench.fail("line " + std::to_string(entry.first) + " did not open reset epoch " + std::to_string(epoch) +
                 " with the case's frame");
      continue;
    }
    printf("  line %u: first frame after reset %u is %zu bytes with a UDP payload of %u bytes, first beat at cycle "
           "%" PRIu64 "\n",
           entry.first, epoch, first->bytes.size(), parsed.payload_length, first->beat_cycles.front());
  }
}

}  // namespace

// An empty payload opens each line after a reset and packets follow, then after a second reset payloads shorter
// than the header reach the feed with its header fields left at their reset values
void test_reset_empty(Bench &bench) {
  bench.reset();
  if (!bench.load_case("reset_empty")) return;
  unsigned short_from = unsigned(strtoul(bench.case_params["short_from"].c_str(), nullptr, 0));
  const FeedFormat &format = *find_format(bench.case_formats.at(0));
  bench.note("configuring");
  if (!bench.standard_setup()) return;
  MacSettings pacing;
  pacing.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;

  // Send the empty payloads and the feed's packets, B behind A
  bench.note("sending an empty payload on each line, then " + std::to_string(short_from - 1) + " packets");
  for (auto &line : bench.case_lines) {
    MacSettings settings = pacing;
    if (line.first % 2) settings.skew_cycles = 150;
    bench.macs[line.first]->load(line.second, settings, bench.cycle() + 16, 0, short_from);
  }
  bench.run_until([&] { return bench.idle_inputs(); }, 200000, "the lines to finish");
  bench.drain(2000, 200000);
  std::map<unsigned, std::set<uint32_t>> expected_empty;
  for (auto &line : bench.case_lines) expected_empty[line.first] = {0};
  expect_first_payloads(bench, 1, expected_empty);
  bench.note("reading counters after the packets");
  std::map<uint32_t, uint64_t> first_counts = read_counters(bench);

  // Reset, and enable the feed with only its header length written
  bench.note("resetting, and enabling feed 0 with HDR_LEN " + std::to_string(format.hdr_len) +
             " and its header fields unwritten");
  bench.reset();
  if (!bench.program_match(bench.case_match)) return;
  if (bench.write(PFH_REG_FRAMING(0), PFH_FRAMING(format.hdr_len, 0, 0, 0, 0)) != PFH_RESP_OKAY)
    bench.fail("FRAMING write refused");

  // Read the unwritten fields back, for the replay to compare with their reset values
  for (uint32_t address : std::vector<uint32_t>{PFH_REG_HDR_SESSION(0), PFH_REG_HDR_SEQ(0), PFH_REG_HDR_COUNT(0),
                                                PFH_REG_MSG(0)})
    bench.read(address);

  // Enable the feed with FIRST_SEQ left at zero
  bench.feeds[0].ctrl = 0;
  bench.feeds[0].first_seq = 0;
  if (!bench.enable_feed(0, true)) return;

  // Send the short payloads
  bench.note("sending payloads shorter than the header on each line");
  for (auto &line : bench.case_lines) {
    MacSettings settings = pacing;
    if (line.first % 2) settings.skew_cycles = 150;
    bench.macs[line.first]->load(line.second, settings, bench.cycle() + 16, short_from);
  }
  bench.run_until([&] { return bench.idle_inputs(); }, 20000, "the short payloads");
  bench.drain(2000, 20000);
  std::set<uint32_t> shorter;
  for (auto &line : bench.case_lines)
    for (size_t n = short_from; n < line.second.size(); ++n)
      shorter.insert(parse_frame(line.second[n].bytes).payload_length);
  std::map<unsigned, std::set<uint32_t>> expected_short;
  for (auto &line : bench.case_lines) expected_short[line.first] = shorter;
  expect_first_payloads(bench, 2, expected_short);
  for (uint32_t length : shorter)
    if (length >= format.hdr_len) bench.fail("a short payload of the case is not shorter than the header");
  bench.note("reading counters after the short payloads");
  std::map<uint32_t, uint64_t> second_counts = read_counters(bench);

  final_checks(bench);

  // Check that the model predicted every counter read, and that the feed counted malformed packets in both epochs
  for (auto &read : bench.unpredicted_reads)
    if (first_counts.count(read.first) && read.second >= bench.log.reset_high_cycles.front())
      bench.fail("the model could not predict the read of counter " + std::to_string(read.first) + " at cycle " +
                 std::to_string(read.second));
  uint32_t malformed = PFH_REG_FEED_CNT_LO(0, PFH_CNT_MALFORMED);
  printf("  feed 0 malformed packets: %" PRIu64 " after the empty payloads, %" PRIu64 " after the short ones\n",
         first_counts[malformed], second_counts[malformed]);
  if (!first_counts[malformed] || !second_counts[malformed])
    bench.fail("the feed counted no malformed packet in one of the epochs, so the case missed its scenario");
}
