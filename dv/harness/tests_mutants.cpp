// Directed tests for single faults

#include <map>

#include "tests.h"

// Fill the start of a gap that directly follows a given-back gap
void test_give_back_fill(Bench &bench) {
  bench.reset();
  if (!bench.load_case("le32_pair")) return;
  bench.note("configuring");
  if (!bench.standard_setup()) return;
  bench.server.settings.delay_cycles = 3000;

  // Cut packet 40 on line A and lose it on B, then lose packet 41 on A only
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = bench.shape.lines == 8 ? 25.0 : 10.0;
    if (line.first % 2) {
      mac.skew_cycles = 400;
      mac.lose.insert(40);
    } else {
      mac.error.insert(40);
      mac.lose.insert(41);
    }
    settings[line.first] = mac;
  }

  bench.note("sending frames");
  bench.start_lines(settings);
  bench.run_until([&] { return bench.idle_inputs(); }, 2000000, "the lines to finish");
  bench.drain(20000, 400000);
  if (bench.log.requests.empty()) bench.fail("no recovery request for the given-back units");
  final_checks(bench);
}
