// Helpers for tests of fills behind a drain

#pragma once

#include <cstddef>
#include <cstdint>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "formats.h"

namespace drain {

unsigned line_a_of(unsigned feed);
unsigned line_b_of(unsigned feed);
uint32_t payload_length(const std::vector<uint8_t> &bytes);
std::vector<uint64_t> units_of(const FeedFormat &format, const std::vector<uint8_t> &bytes);
unsigned blocks_of(const std::vector<uint8_t> &bytes);
uint64_t header_cycle(const FeedFormat &format, const LineFrame &frame);
const LineFrame *logged_frame(const Bench &bench, const FeedFormat &format, unsigned line, uint64_t unit);
bool setup_feeds(Bench &bench, uint32_t ctrl, uint32_t hold, uint32_t abandon,
                 const std::vector<std::pair<uint32_t, uint32_t>> &extra);
bool lines_idle(const Bench &bench);
void expect_no_line_drop(Bench &bench, unsigned feed, unsigned line);

struct GapRecord {
  unsigned kind, cause;
  uint64_t first, count;
};

struct ErrorRecord {
  unsigned cause;
  uint64_t sequence, first, count;
};

// What a feed must emit, worked out from the stimulus
struct Expected {
  std::set<uint64_t> delivered;     // units some line or the host delivered
  std::set<uint64_t> out_of_order;  // units that must carry the out-of-order flag
  std::set<uint64_t> recovered;     // units that must carry the recovered flag
  std::vector<GapRecord> gaps;      // every gap and abandoned-gap record, in order
  std::vector<ErrorRecord> errors;  // every error record, in order
  size_t first_record = 0;          // window of the bench's records to check
  size_t end_record = SIZE_MAX;
};

void check_units(Bench &bench, unsigned feed, const Expected &expected);
void add_line_units(Bench &bench, unsigned feed, const FeedFormat &format, Expected &expected);
std::pair<uint64_t, uint64_t> record_span(const Bench &bench, unsigned feed, uint64_t first, uint64_t end);

uint32_t read_held(Bench &bench, const std::string &when, unsigned feed = 0);
void expect_held(Bench &bench, uint32_t seen, uint32_t expected, const std::string &what);
void send_frames(Bench &bench, unsigned line, unsigned first, unsigned end, const std::set<unsigned> &lose = {});
void wait_idle(Bench &bench, uint64_t extra);

// Feed 0 setup for a drain held still by a stalled record output
struct StallSetup {
  uint32_t ctrl, hold, abandon;
  std::vector<std::pair<uint32_t, uint32_t>> extra;
  unsigned lost, fill;
  MacSettings lagging;
  uint32_t held_run;
  bool answer_requests = false;
};

uint32_t stall_drain(Bench &bench, const StallSetup &setup);
void stall_after_gap_record(Bench &bench, uint64_t limit, const std::string &what);
uint32_t read_held_still(Bench &bench);

}  // namespace drain
