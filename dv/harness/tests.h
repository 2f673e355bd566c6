// Top-level tests

#pragma once

#include <string>
#include <vector>

#include "bench.h"

struct TestEntry {
  std::string name;
  void (*run)(Bench &bench);
};

const std::vector<TestEntry> &all_tests();

// Counters, invariants, the model and tshark, at the end of a test
void final_checks(Bench &bench);
const std::vector<TestEntry> &timer_tests();
