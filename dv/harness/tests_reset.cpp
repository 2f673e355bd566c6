// Reset edge tests

#include <cinttypes>
#include <cstdio>

#include "Vpfh_top.h"
#include "bench.h"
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
