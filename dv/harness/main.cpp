// Testbench entry

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tests.h"
#include "verilated.h"

double sc_time_stamp() { return 0; }

int main(int argc, char **argv) {
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    else if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }

  std::vector<TestEntry> tests = all_tests();
  tests.insert(tests.end(), timer_tests().begin(), timer_tests().end());
  tests.insert(tests.end(), feed_tests().begin(), feed_tests().end());
  tests.insert(tests.end(), held_tests().begin(), held_tests().end());
  tests.insert(tests.end(), limit_tests().begin(), limit_tests().end());
  tests.insert(tests.end(), header_tests().begin(), header_tests().end());
  tests.insert(tests.end(), skew_tests().begin(), skew_tests().end());
  tests.insert(tests.end(), drain_wait_tests().begin(), drain_wait_tests().end());
  tests.insert(tests.end(), drain_more_tests().begin(), drain_more_tests().end());
  tests.insert(tests.end(), short_end_tests().begin(), short_end_tests().end());
  tests.insert(tests.end(), drain_declare_tests().begin(), drain_declare_tests().end());

  // List the tests
  if (test.empty() || test == "list") {
    for (auto &entry : tests) printf("%s\n", entry.name.c_str());
    return test.empty() ? 2 : 0;
  }

  // A label after a dot lets the list run one test on several seeds
  std::string name = test.substr(0, test.find('.'));
  for (auto &entry : tests) {
    if (entry.name != name) continue;
    Bench bench(test, seed, argc, argv);
    try {
      entry.run(bench);
    } catch (const TestAbort &abort) {
      bench.fail("test stopped: " + abort.reason);
    }
    return bench.finish();
  }
  fprintf(stderr, "unknown test %s\n", test.c_str());
  return 2;
}
