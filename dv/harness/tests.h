// Top-level tests

#pragma once

#include <functional>
#include <string>
#include <vector>

#include "bench.h"

struct TestEntry {
  std::string name;
  void (*run)(Bench &bench);
};

const std::vector<TestEntry> &all_tests();

// Case parameters, written by the case generators
uint64_t case_param(Bench &bench, const std::string &name);
std::vector<uint64_t> case_list(Bench &bench, const std::string &name);

// Line rate of the build in Gb/s
double line_gbps(const Bench &bench);

// UDP payload of a frame, and the units a frame of the feed covers
std::vector<uint8_t> payload_of(const std::vector<uint8_t> &bytes);
std::vector<uint64_t> frame_units(const FeedFormat &format, const PcapFrame &frame);

// Counters, invariants, the model and tshark, at the end of a test
void final_checks(Bench &bench);

// Fail when the model's own records never reach the case's scenario
void expect_model_reaches(Bench &bench, const std::function<bool(const Record &)> &match, const std::string &what);
const std::vector<TestEntry> &timer_tests();
const std::vector<TestEntry> &feed_tests();
const std::vector<TestEntry> &held_tests();
const std::vector<TestEntry> &limit_tests();
const std::vector<TestEntry> &header_tests();
const std::vector<TestEntry> &skew_tests();
const std::vector<TestEntry> &drain_wait_tests();
const std::vector<TestEntry> &drain_more_tests();
const std::vector<TestEntry> &short_end_tests();
const std::vector<TestEntry> &drain_declare_tests();
