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
const std::vector<TestEntry> &timer_tests();
