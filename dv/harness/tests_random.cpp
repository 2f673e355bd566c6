// Random wire formats

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "Vpfh_top.h"
#include "tests.h"

#ifndef PFH_WITHOUT_MODEL
#include "pfh_model.h"
#endif

extern "C" {
#include "pfh_regs.h"
}

#ifdef PFH_WITHOUT_MODEL

void test_random_formats(Bench &bench) {
  bench.fail("the reference model was not built into this testbench, so no random format was compared");
}

#else

namespace {

const double kAgreementTarget = 0.95;
const uint32_t kHold = 4250;
const uint32_t kAbandon = 42500;

struct RandomCase {
  unsigned number = 0;
  uint64_t seed = 0;
  unsigned feed = 0;
  unsigned slot = 0;
  unsigned line_a = 0;
  unsigned line_b = 0;
  uint32_t ctrl = 0;
  uint32_t step_limit = PFH_STEP_LIMIT_RESET;
  uint32_t min_len = 0;
  uint32_t hdr_session = 0;
  uint32_t hdr_seq = 0;
  uint32_t hdr_count = 0;
  uint32_t framing = 0;
  uint64_t first_seq = 0;
  uint64_t skew = 0;
  unsigned ready = 100;
  uint64_t errors_a = 0;
  std::string description;
};

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// Read the case list written by gen_random.py
bool read_cases(const std::string &path, std::vector<RandomCase> &cases, std::vector<MatchEntry> &match,
                std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string text;
  int line_number = 0;
  while (std::getline(file, text)) {
    ++line_number;
    std::istringstream stream(text);
    std::string key;
    if (!(stream >> key) || key[0] == '#') continue;
    if (key == "match") {
      MatchEntry entry;
      std::string group, side;
      unsigned a, b, c, d;
      if (!(stream >> entry.index >> group >> entry.port >> entry.feed >> side) ||
          sscanf(group.c_str(), "%u.%u.%u.%u", &a, &b, &c, &d) != 4) {
        error = path + ":" + std::to_string(line_number) + ": bad match entry";
        return false;
      }
      entry.group = a << 24 | b << 16 | c << 8 | d;
      entry.side_b = side == "B";
      match.push_back(entry);
      continue;
    }
    if (key != "case") {
      error = path + ":" + std::to_string(line_number) + ": unknown line";
      return false;
    }

    // Key and value pairs up to the free-text description
    RandomCase item;
    std::map<std::string, uint64_t> values;
    std::string name = "case";
    std::string value;
    while (stream >> value) {
      char *end = nullptr;
      values[name] = strtoull(value.c_str(), &end, 0);
      if (*end) {
        error = path + ":" + std::to_string(line_number) + ": bad value of " + name;
        return false;
      }
      if (!(stream >> name) || name == "desc") break;
    }
    std::getline(stream, item.description);
    const char *needed[] = {"case",     "seed",   "feed",    "slot",        "ctrl",    "first_seq",
                            "step_limit", "skew", "line_a",  "line_b",      "min_len", "hdr_session",
                            "hdr_seq",  "hdr_count", "framing", "ready",   "errors_a"};
    for (const char *field : needed)
      if (!values.count(field)) {
        error = path + ":" + std::to_string(line_number) + ": no " + field;
        return false;
      }
    item.number = unsigned(values["case"]);
    item.seed = values["seed"];
    item.feed = unsigned(values["feed"]);
    item.slot = unsigned(values["slot"]);
    item.ctrl = uint32_t(values["ctrl"]);
    item.first_seq = values["first_seq"];
    item.step_limit = uint32_t(values["step_limit"]);
    item.skew = values["skew"];
    item.line_a = unsigned(values["line_a"]);
    item.line_b = unsigned(values["line_b"]);
    item.min_len = uint32_t(values["min_len"]);
    item.hdr_session = uint32_t(values["hdr_session"]);
    item.hdr_seq = uint32_t(values["hdr_seq"]);
    item.hdr_count = uint32_t(values["hdr_count"]);
    item.framing = uint32_t(values["framing"]);
    item.ready = unsigned(values["ready"]);
    item.errors_a = values["errors_a"];
    if (!item.description.empty() && item.description[0] == ' ') item.description.erase(0, 1);
    cases.push_back(item);
  }
  return true;
}

// Hands the model what the bench logged since the last call, in cycle order
class Replay {
 public:
  explicit Replay(Bench &bench) : bench_(bench), model(build_of(bench.shape)) {}

  // Returns the address and a description of every response or read the model predicts otherwise
  std::vector<std::pair<uint32_t, std::string>> catch_up() {
    enum Kind { ResetLow, ResetHigh, Access, Frame, Recovered };
    struct Event {
      uint64_t cycle;
      int kind;
      size_t index;
    };
    std::vector<Event> events;
    const StimulusLog &log = bench_.log;
    for (; resets_low_ < log.reset_low_cycles.size(); ++resets_low_)
      events.push_back({log.reset_low_cycles[resets_low_], ResetLow, resets_low_});
    for (; resets_high_ < log.reset_high_cycles.size(); ++resets_high_)
      events.push_back({log.reset_high_cycles[resets_high_], ResetHigh, resets_high_});
    // A FEED_CTRL write takes effect when its response is valid
    for (; accesses_ < log.accesses.size(); ++accesses_) {
      const RegisterAccess &access = log.accesses[accesses_];
      uint64_t cycle = access.write ? std::max(access.address_cycle, access.data_cycle) : access.address_cycle;
      for (unsigned feed = 0; feed < bench_.shape.feeds; ++feed)
        if (access.write && access.address == PFH_REG_FEED_CTRL(feed)) cycle = access.response_valid_cycle;
      events.push_back({cycle, Access, accesses_});
    }
    for (; frames_ < log.frames.size(); ++frames_)
      if (!log.frames[frames_].beat_cycles.empty())
        events.push_back({log.frames[frames_].beat_cycles[0], Frame, frames_});
    for (; recovered_ < log.recovered.size(); ++recovered_)
      events.push_back({log.recovered[recovered_].prefix_cycle, Recovered, recovered_});
    std::stable_sort(events.begin(), events.end(), [](const Event &a, const Event &b) {
      return a.cycle != b.cycle ? a.cycle < b.cycle : a.kind < b.kind;
    });

    std::vector<std::pair<uint32_t, std::string>> differences;
    for (const Event &event : events) {
      if (event.cycle > 0 && event.cycle - 1 > model.now()) model.advance_to(event.cycle - 1);
      switch (event.kind) {
        case ResetLow:
          model.reset();
          break;
        case Access: {
          const RegisterAccess &access = log.accesses[event.index];
          // A bank write or an enable that the block may answer either way takes its answer
          if (access.write && !model.write_predictable(access.address, access.data)) {
            model.write_reg_seen(access.address, access.data, access.response);
          } else if (access.write) {
            uint32_t response = model.write_reg(access.address, access.data);
            if (response != access.response)
              differences.push_back({access.address, "write of " + hex(access.data) + " to " + hex(access.address) +
                                                         " answered " + std::to_string(access.response) + ", model " +
                                                         std::to_string(response)});
          } else {
            bool predictable = model.reg_predictable(access.address);
            uint32_t response = 0;
            uint32_t data = model.read_reg(access.address, &response);
            if (predictable && (response != access.response || (response == PFH_RESP_OKAY && data != access.data)))
              differences.push_back({access.address, "read of " + hex(access.address) + " gave " +
                                                         hex(access.data) + " resp " + std::to_string(access.response) +
                                                         ", model " + hex(data) + " resp " + std::to_string(response)});
            for (unsigned feed = 0; feed < bench_.shape.feeds; ++feed)
              if (access.address == PFH_REG_STATE(feed) && access.response == PFH_RESP_OKAY &&
                  !(access.data & PFH_STATE_FLUSHING) && model.flushing(feed))
                model.flush_seen_done(feed);
          }
          break;
        }
        case Frame: {
          const LineFrame &frame = log.frames[event.index];
          model.line_frame(frame.line, frame.bytes, frame.beat_cycles, frame.frame_error, frame.tod);
          break;
        }
        case Recovered: {
          const RcvPacket &packet = log.recovered[event.index];
          model.recovered_packet(packet.feed, packet.payload, packet.beat_cycles, packet.error, packet.tod);
          break;
        }
        default:
          break;
      }
    }
    if (bench_.cycle() > model.now()) model.advance_to(bench_.cycle());
    return differences;
  }

 private:
  static pfh::Build build_of(const BuildShape &shape) {
    pfh::Build build;
    build.lines = shape.lines;
    build.feeds = shape.feeds;
    build.engines = shape.engines;
    build.store_blocks = shape.store_blocks();
    return build;
  }

  Bench &bench_;
  size_t resets_low_ = 0, resets_high_ = 0, accesses_ = 0, frames_ = 0, recovered_ = 0;

 public:
  pfh::Model model;
};

// Runs the cases of one build in one simulation
class RandomRun {
 public:
  explicit RandomRun(Bench &bench) : bench_(bench), replay_(bench) {}

  bool load(const std::string &folder) {
    folder_ = folder;
    std::string error;
    if (!read_cases(folder + "/cases.txt", cases_, match_, error)) {
      bench_.fail(error + " (run gen_random.py first)");
      return false;
    }
    if (cases_.empty() || match_.empty()) {
      bench_.fail(folder + "/cases.txt holds no case or no match entry");
      return false;
    }
    return true;
  }

  // Keep one case, to debug it alone
  void keep_only(unsigned number) {
    std::vector<RandomCase> kept;
    for (auto &item : cases_)
      if (item.number == number) kept.push_back(item);
    cases_ = kept;
    printf("  running case %u alone\n", number);
  }

  void run() {
    auto start = std::chrono::steady_clock::now();
    bench_.watchdog_cycles = 2000000 + 60000 * uint64_t(cases_.size());
    restart();

    // Run consecutive cases of distinct feeds and slots together
    for (size_t first = 0; first < cases_.size();) {
      std::vector<const RandomCase *> group = {&cases_[first]};
      while (first + group.size() < cases_.size() && group.size() < bench_.shape.feeds) {
        const RandomCase &next = cases_[first + group.size()];
        bool clash = false;
        for (const RandomCase *item : group)
          clash |= item->feed == next.feed || item->slot == next.slot || item->step_limit != next.step_limit;
        if (clash) break;
        group.push_back(&next);
      }
      first += group.size();

      std::vector<std::string> results = run_group(group);
      bool missed = false;
      for (size_t i = 0; i < group.size(); ++i) {
        const RandomCase &item = *group[i];
        if (results[i].empty()) {
          ++agreed_;
          continue;
        }
        missed = true;
        misses_.push_back("case " + std::to_string(item.number) + " seed " + std::to_string(item.seed) + " (" +
                          item.description + "): " + results[i]);
        printf("  case %u MISS: %s\n", item.number, results[i].c_str());
      }

      // Start the next group from reset, so that one miss cannot spread
      if (missed) restart();
    }
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    report(seconds);
  }

 private:
  // Reset, then restore the match table
  void restart() {
    bench_.reset();
    bench_.program_match(match_);
    enabled_.clear();
  }

  // Clear a jump table bank the first time it is used, since its RAM is not reset
  void load_program(const RandomCase &item, const MicroProgram &program, std::vector<std::string> &faults) {
    uint32_t active = bench_.read(PFH_REG_BANK_ACTIVE);
    unsigned shadow = ((active >> item.slot) & 1) ^ 1;
    uint64_t waited = 0;
    while ((bench_.read(PFH_REG_BANK_BUSY) >> item.slot) & 1) {
      if (++waited > 200) {
        faults.push_back("BANK_BUSY of slot " + std::to_string(item.slot) + " stays set between cases");
        return;
      }
      bench_.run(50);
    }
    unsigned refused = 0;
    for (uint32_t p = 0; p < program.words.size(); ++p)
      for (uint32_t w = 0; w < 4; ++w)
        refused += bench_.write(PFH_REG_UC(item.slot, p, w), program.words[p][w]) != PFH_RESP_OKAY;
    std::set<unsigned> &valid = jump_valid_[item.slot][shadow];
    bool first_use = !cleared_[item.slot][shadow];
    for (unsigned type = 0; type < PFH_JT_ENTRIES; ++type) {
      auto entry = program.jump_table.find(type);
      if (entry != program.jump_table.end())
        refused += bench_.write(PFH_REG_JT(item.slot, type), PFH_JT_ENTRY(entry->second)) != PFH_RESP_OKAY;
      else if (first_use || valid.count(type))
        refused += bench_.write(PFH_REG_JT(item.slot, type), 0) != PFH_RESP_OKAY;
    }
    cleared_[item.slot][shadow] = true;
    valid.clear();
    for (auto &entry : program.jump_table) valid.insert(entry.first);
    refused += bench_.write(PFH_REG_SLOT_CFG(item.slot), program.type_offset) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_BANK_SWAP, 1u << item.slot) != PFH_RESP_OKAY;
    if (refused) faults.push_back(std::to_string(refused) + " microcode writes refused");
  }

  void configure(const RandomCase &item, std::vector<std::string> &faults) {
    unsigned refused = 0;
    refused += bench_.write(PFH_REG_FEED_CTRL(item.feed), 0) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_HDR_SESSION(item.feed), item.hdr_session) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_HDR_SEQ(item.feed), item.hdr_seq) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_HDR_COUNT(item.feed), item.hdr_count) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_FRAMING(item.feed), item.framing) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_MSG(item.feed), PFH_MSG(item.min_len, item.slot)) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_HOLD(item.feed), kHold) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_ABANDON(item.feed), kAbandon) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_FIRST_SEQ_LO(item.feed), uint32_t(item.first_seq)) != PFH_RESP_OKAY;
    refused += bench_.write(PFH_REG_FIRST_SEQ_HI(item.feed), uint32_t(item.first_seq >> 32)) != PFH_RESP_OKAY;
    if (!bench_.wait_flushed(item.feed)) faults.push_back("feed did not finish flushing");
    refused += bench_.write(PFH_REG_FEED_CTRL(item.feed), item.ctrl | PFH_FEED_CTRL_ENABLE) != PFH_RESP_OKAY;
    enabled_.insert(item.feed);
    if (refused) faults.push_back(std::to_string(refused) + " feed register writes refused");
  }

  // Tick until the output has been quiet for a while, without failing the bench
  bool settle(uint64_t quiet, uint64_t limit) {
    uint64_t end = bench_.cycle() + limit;
    uint64_t last = bench_.cycle();
    size_t seen = bench_.records.size();
    while (bench_.cycle() < end) {
      bench_.tick();
      if (!bench_.idle_inputs() || bench_.records.size() != seen || bench_.top->m_rec_tvalid ||
          bench_.top->m_req_tvalid) {
        last = bench_.cycle();
        seen = bench_.records.size();
      }
      if (bench_.cycle() - last >= quiet) return true;
    }
    return false;
  }

  // The case of the group that a register address belongs to, or -1
  int owner(const std::vector<const RandomCase *> &group, uint32_t address) const {
    for (size_t i = 0; i < group.size(); ++i) {
      const RandomCase &item = *group[i];
      uint32_t feed_base = PFH_FEED_BASE(item.feed);
      uint32_t feed_counters = PFH_REG_FEED_CNT_LO(item.feed, 0);
      uint32_t slot_code = PFH_REG_UC(item.slot, 0, 0);
      uint32_t slot_jumps = PFH_REG_JT(item.slot, 0);
      bool mine = (address >= feed_base && address < feed_base + 0x100) ||
                  (address >= feed_counters && address < feed_counters + 64) ||
                  (address >= slot_code && address < slot_code + 8192) ||
                  (address >= slot_jumps && address < slot_jumps + 1024) ||
                  (address & ~3u) == PFH_REG_SLOT_CFG(item.slot);
      for (unsigned line : {item.line_a, item.line_b}) {
        uint32_t source = PFH_REG_SRC_CNT_LO(line, 0);
        mine |= address >= source && address < source + 64;
      }
      if (mine) return int(i);
    }
    return -1;
  }

  std::vector<std::string> run_group(const std::vector<const RandomCase *> &group) {
    std::vector<std::vector<std::string>> faults(group.size());
    std::vector<std::string> shared;
    std::vector<bool> ready(group.size(), false);
    for (const RandomCase *item : group) {
      printf("  case %u: seed %" PRIu64 ", feed %u, slot %u, m_rec_tready %u%%, %s\n", item->number, item->seed,
             item->feed, item->slot, item->ready, item->description.c_str());
    }
    fflush(stdout);

    // Disable the feeds of the last group
    for (unsigned feed : enabled_)
      if (bench_.write(PFH_REG_FEED_CTRL(feed), 0) != PFH_RESP_OKAY) shared.push_back("FEED_CTRL write refused");
    enabled_.clear();
    if (bench_.write(PFH_REG_STEP_LIMIT, group.front()->step_limit) != PFH_RESP_OKAY)
      shared.push_back("STEP_LIMIT write refused");

    // Assemble and load each case's program and feed
    for (size_t i = 0; i < group.size(); ++i) {
      const RandomCase &item = *group[i];
      char name[32];
      snprintf(name, sizeof name, "/case%03u", item.number);
      MicroProgram program;
      std::string error;
      if (item.line_a >= bench_.shape.lines || item.line_b >= bench_.shape.lines ||
          item.feed >= bench_.shape.feeds) {
        faults[i].push_back("case does not fit the build");
      } else if (!assemble_microcode(folder_ + name + ".uc", program, error)) {
        faults[i].push_back("microcode: " + error);
      } else {
        load_program(item, program, faults[i]);
        configure(item, faults[i]);
        ready[i] = true;
      }
    }

    // Send both lines of every case, B behind A, into the group's output backpressure
    unsigned percent = 100;
    for (const RandomCase *item : group) percent = std::min(percent, item->ready);
    bench_.sink_ready = percent / 100.0;
    size_t first_record = bench_.records.size();
    size_t first_request = bench_.log.requests.size();
    size_t first_frame = bench_.log.frames.size();
    for (size_t i = 0; i < group.size(); ++i) {
      if (!ready[i]) continue;
      const RandomCase &item = *group[i];
      for (unsigned side = 0; side < 2; ++side) {
        char name[32];
        snprintf(name, sizeof name, "/case%03u_%c.pcap", item.number, side ? 'b' : 'a');
        std::vector<PcapFrame> frames;
        std::string error;
        if (!read_pcap(folder_ + name, frames, error)) {
          faults[i].push_back("pcap: " + error);
          continue;
        }
        MacSettings settings;
        settings.gbps = bench_.shape.lines == 8 ? 25.0 : 10.0;
        settings.skew_cycles = side ? item.skew : 0;
        for (unsigned n = 0; n < 64 && !side; ++n)
          if ((item.errors_a >> n) & 1) settings.error.insert(n);
        bench_.macs[side ? item.line_b : item.line_a]->load(frames, settings, bench_.cycle() + 16);
      }
    }
    uint64_t started = bench_.cycle();
    while (!bench_.idle_inputs()) {
      if (bench_.cycle() - started > 400000) {
        for (auto &mac : bench_.macs) mac->abort();
        shared.push_back("the lines did not finish");
        break;
      }
      bench_.tick();
    }
    if (!settle(400, 200000)) shared.push_back("the output did not go quiet");
    bench_.sink_ready = 1.0;

    // Let the model's deadlines run out, if a gap is still open
    std::vector<std::pair<uint32_t, std::string>> differences;
    for (unsigned round = 0; round < 20; ++round) {
      for (auto &difference : replay_.catch_up()) differences.push_back(difference);
      bool open = false;
      for (const RandomCase *item : group)
        open |= replay_.model.open_gaps(item->feed) != 0 || replay_.model.held_blocks(item->feed) != 0;
      if (!open) break;
      bench_.run(5000);
      settle(400, 200000);
    }

    // Read the state and counters, which the replay compares
    for (const RandomCase *item : group) {
      for (unsigned line : {item->line_a, item->line_b})
        for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench_.read64(PFH_REG_SRC_CNT_LO(line, k));
      for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench_.read64(PFH_REG_FEED_CNT_LO(item->feed, k));
      bench_.read64(PFH_REG_NEXT_SEQ_LO(item->feed));
      bench_.read(PFH_REG_STATE(item->feed));
      bench_.read(PFH_REG_HELD(item->feed));
    }
    bench_.read(PFH_REG_STORE_FREE);
    for (auto &difference : replay_.catch_up()) differences.push_back(difference);
    for (auto &difference : differences) {
      int index = owner(group, difference.first);
      (index < 0 ? shared : faults[index]).push_back(difference.second);
    }
    size_t warnings = replay_.model.warnings().size();
    if (warnings > warnings_) printf("  %zu model timing warnings\n", warnings - warnings_);
    warnings_ = warnings;

    // Compare records and requests of every feed in order
    std::vector<std::string> results(group.size());
    for (unsigned feed = 0; feed < bench_.shape.feeds; ++feed) {
      int index = -1;
      for (size_t i = 0; i < group.size(); ++i)
        if (group[i]->feed == feed) index = int(i);
      bool expected_any = !replay_.model.records(feed).empty();
      std::string difference = compare_feed(feed, first_record, first_request);
      if (difference.empty() && index >= 0 && !expected_any)
        difference = "the model expects no record, so the case tested nothing";
      if (difference.empty()) continue;
      if (index < 0) shared.push_back("feed " + std::to_string(feed) + " outside the group: " + difference);
      else results[index] = difference;
    }
    for (size_t i = 0; i < group.size(); ++i) {
      ++cases_run_;
      if (!results[i].empty()) {
        describe_frames(*group[i], first_frame);
        continue;
      }
      std::vector<std::string> &list = faults[i].empty() ? shared : faults[i];
      if (list.empty()) continue;
      std::string more = list.size() > 1 ? " (and " + std::to_string(list.size() - 1) + " more)" : "";
      results[i] = list.front() + more;
    }
    return results;
  }

  // Print the case's frames with their beat cycles, to place a miss in time
  void describe_frames(const RandomCase &item, size_t first_frame) {
    for (size_t i = first_frame; i < bench_.log.frames.size(); ++i) {
      const LineFrame &frame = bench_.log.frames[i];
      if ((frame.line != item.line_a && frame.line != item.line_b) || frame.beat_cycles.empty()) continue;
      printf("    case %u line %u frame %u: %zu bytes, beats %" PRIu64 " to %" PRIu64 "%s\n", item.number, frame.line,
             frame.number, frame.bytes.size(), frame.beat_cycles.front(), frame.beat_cycles.back(),
             frame.frame_error ? ", frame error" : "");
    }
  }

  // First difference between the block and the model on one feed since the given positions
  std::string compare_feed(unsigned feed, size_t first_record, size_t first_request) {
    std::string first_difference;
    std::vector<const Record *> seen;
    for (size_t i = first_record; i < bench_.records.size(); ++i)
      if (bench_.records[i].feed() == feed) seen.push_back(&bench_.records[i]);
    std::deque<pfh::Record> &expected = replay_.model.records(feed);
    size_t count = std::min(seen.size(), expected.size());
    for (size_t i = 0; i < count && first_difference.empty(); ++i) {
      tally(expected[i]);
      ++compared_;
      pfh::Record actual = pfh::Record::from_bytes(seen[i]->bytes.data());
      std::string difference = expected[i].diff(actual);
      if (!difference.empty())
        first_difference = "feed " + std::to_string(feed) + " record " + std::to_string(i) + " differs: " +
                           difference + "\n      expected " + expected[i].str() + "\n      seen     " +
                           seen[i]->describe();
    }
    if (first_difference.empty() && seen.size() != expected.size()) {
      first_difference = "feed " + std::to_string(feed) + ": block emitted " + std::to_string(seen.size()) +
                         " records, model " + std::to_string(expected.size());
      if (seen.size() > count) first_difference += "\n      first extra " + seen[count]->describe();
      else first_difference += "\n      first missing " + expected[count].str();
    }
    expected.clear();

    std::vector<pfh::Request> sent;
    for (size_t i = first_request; i < bench_.log.requests.size(); ++i)
      if (bench_.log.requests[i].feed == feed)
        sent.push_back(pfh::Request::from_beats(bench_.log.requests[i].beats.data()));
    std::deque<pfh::Request> &wanted = replay_.model.requests(feed);
    for (size_t i = 0; i < std::min(sent.size(), wanted.size()) && first_difference.empty(); ++i)
      if (sent[i] != wanted[i])
        first_difference = "feed " + std::to_string(feed) + " request " + std::to_string(i) + " is " +
                           sent[i].str() + ", model " + wanted[i].str();
    if (first_difference.empty() && sent.size() != wanted.size())
      first_difference = "feed " + std::to_string(feed) + ": block sent " + std::to_string(sent.size()) +
                         " recovery requests, model " + std::to_string(wanted.size());
    wanted.clear();
    return first_difference;
  }

  // Count what the model expects, to show how much the cases reach
  void tally(const pfh::Record &record) {
    if (record.kind() == PFH_KIND_MESSAGE) {
      ++messages_;
      if (record.flags() & PFH_FLAG_FIELD_ERROR) ++field_errors_;
    } else if (record.kind() == PFH_KIND_ERROR) {
      ++error_causes_[record.index()];
    } else {
      ++inserted_;
    }
  }

  void report(double seconds) {
    double rate = cases_run_ ? double(agreed_) / double(cases_run_) : 0.0;
    printf("  expected records: %" PRIu64 " messages, %" PRIu64 " with the field-error flag, %" PRIu64
           " gap or session records\n",
           messages_, field_errors_, inserted_);
    for (auto &entry : error_causes_)
      printf("  expected error records of cause %u: %" PRIu64 "\n", entry.first, entry.second);
    printf("  random formats, %s build, make test: %u of %u cases agree with the model (%.1f%%), target %.0f%%, "
           "%" PRIu64 " records compared, %" PRIu64 " cycles, %.0f s\n",
           compiled_build_name(), agreed_, cases_run_, 100.0 * rate, 100.0 * kAgreementTarget, compared_,
           bench_.cycle(), seconds);
    printf("  misses: %zu\n", misses_.size());
    for (auto &miss : misses_) printf("    %s\n", miss.c_str());
    if (cases_run_ != cases_.size()) bench_.fail("only " + std::to_string(cases_run_) + " cases ran");
    if (rate < kAgreementTarget) bench_.fail("agreement below the target");
  }

  Bench &bench_;
  Replay replay_;
  std::string folder_;
  std::vector<RandomCase> cases_;
  std::vector<MatchEntry> match_;
  std::set<unsigned> enabled_;
  bool cleared_[PFH_PROTO_SLOTS][2] = {};
  std::set<unsigned> jump_valid_[PFH_PROTO_SLOTS][2];
  unsigned agreed_ = 0;
  unsigned cases_run_ = 0;
  std::vector<std::string> misses_;
  size_t warnings_ = 0;
  uint64_t compared_ = 0;
  uint64_t messages_ = 0, field_errors_ = 0, inserted_ = 0;
  std::map<unsigned, uint64_t> error_causes_;
};

}  // namespace

// Generated formats, microcode and messages against the model
void test_random_formats(Bench &bench) {
  RandomRun run(bench);
  if (!run.load(bench.build_dir + "/cases/" + compiled_build_name() + "/random")) return;
  std::string only = bench.context->commandArgsPlusMatch("case=");
  if (!only.empty()) run.keep_only(unsigned(strtoul(only.c_str() + 6, nullptr, 0)));
  run.run();
}

#endif
