// Acceptance target tests

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>

#include "Vpfh_top.h"
#include "frame_parse.h"
#include "tests.h"

#ifndef PFH_WITHOUT_MODEL
#include "pfh_model.h"
#endif

extern "C" {
#include "pfh_regs.h"
}

namespace {

constexpr uint64_t kLatencyLimit = 40;
constexpr double kCyclesPerNs = 0.425;
constexpr unsigned kStoreHeaderBytes = 32;
constexpr unsigned kBlockBytes = 64;
constexpr unsigned kWireOverhead = 8 + 4 + 12;

using UnitKey = std::pair<uint64_t, unsigned>;

double target_gbps(const Bench &bench) { return bench.shape.lines == 8 ? 25.0 : 10.0; }

unsigned a_line(const Bench &bench, unsigned feed) { return bench.shape.lines == 8 ? 2 * feed : 0; }

std::vector<uint8_t> payload_of(const std::vector<uint8_t> &bytes, const ParsedFrame &parsed) {
  return std::vector<uint8_t>(bytes.begin() + parsed.payload_offset,
                              bytes.begin() + parsed.payload_offset + parsed.payload_length);
}

uint64_t unit_mask(const FeedFormat &format) { return format.sequence.wide ? ~0ull : 0xFFFFFFFFull; }

// Both lines at line rate, B skewed, each line losing frames from its own generator
std::map<unsigned, MacSettings> target_settings(Bench &bench, uint64_t b_skew, double loss) {
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = target_gbps(bench);
    if (line.first % 2) mac.skew_cycles = b_skew;

    // Draw exactly the loss fraction of the line's frames at random places
    std::mt19937_64 draw(bench.seed * 0x9E3779B97F4A7C15ull + line.first + 1);
    std::vector<unsigned> order(line.second.size());
    for (unsigned n = 0; n < order.size(); ++n) order[n] = n;
    std::shuffle(order.begin(), order.end(), draw);
    size_t count = size_t(std::lround(loss * double(order.size())));
    mac.lose.insert(order.begin(), order.begin() + long(count));
    if (loss > 0)
      printf("  line %u loses %zu of %zu frames, drawn from seed %" PRIu64 "\n", line.first, mac.lose.size(),
             line.second.size(), bench.seed);
    settings[line.first] = mac;
  }
  return settings;
}

bool begin_targets(Bench &bench, uint32_t ctrl) {
  bench.reset();
  if (!bench.load_case("targets")) return false;
  bench.note("configuring");
  return bench.standard_setup(ctrl);
}

// Send every line, then wait for the block to go quiet
void send_lines(Bench &bench, const std::map<unsigned, MacSettings> &settings, uint64_t limit) {
  bench.note("sending frames");
  bench.start_lines(settings);
  uint64_t start = bench.cycle();
  uint64_t next_report = start + 20000;
  bench.run_until(
      [&] {
        if (bench.cycle() >= next_report) {
          printf("  cycle %" PRIu64 ": %zu frames sent, %zu records\n", bench.cycle() - start, bench.log.frames.size(),
                 bench.records.size());
          next_report += 20000;
        }
        return bench.idle_inputs();
      },
      limit, "the lines to finish");
  printf("  lines finished after %" PRIu64 " cycles, %zu records so far\n", bench.cycle() - start,
         bench.records.size());
  bench.drain(2000, limit);
}


// Fail on any beat a line MAC had to hold back
void check_overruns(Bench &bench) {
  uint64_t total = 0;
  for (unsigned line = 0; line < bench.shape.lines; ++line) {
    uint64_t cycles = bench.macs[line]->overrun_cycles;
    if (cycles) printf("  line %u: %" PRIu64 " cycles with a beat not taken\n", line, cycles);
    total += cycles;
  }
  printf("  line overruns: %" PRIu64 " cycles\n", total);
  if (total) bench.fail("s_line_tready was low with a beat waiting, an overrun at a real MAC");
}

// Fail on any dropped or malformed count at a line or a feed
void check_no_drops(Bench &bench) {
  uint64_t dropped = 0, malformed = 0;
  for (unsigned source = 0; source < bench.shape.lines; ++source) {
    uint64_t line_dropped = bench.read64(PFH_REG_SRC_CNT_LO(source, PFH_CNT_DROPPED));
    if (line_dropped) printf("  line %u: %" PRIu64 " frames dropped\n", source, line_dropped);
    dropped += line_dropped;
    malformed += bench.read64(PFH_REG_SRC_CNT_LO(source, PFH_CNT_MALFORMED));
  }
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed) {
    dropped += bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
    malformed += bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_MALFORMED));
  }
  printf("  dropped counts %" PRIu64 ", malformed counts %" PRIu64 " over every line and feed\n", dropped, malformed);
  if (dropped) bench.fail("packets were dropped at line rate");
  if (malformed) bench.fail("packets were counted as malformed at line rate");
}

// Microwords each feed's messages execute, from the model's engine
bool count_microwords(Bench &bench, std::map<unsigned, uint64_t> &words, std::map<unsigned, uint64_t> &messages) {
#ifdef PFH_WITHOUT_MODEL
  bench.fail("the reference model was not built in, so the engine load cannot be derived");
  return false;
#else
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    const FeedFormat &format = *find_format(entry.second);
    const MicroProgram &program = bench.programs.at(format.name);
    pfh::Engine engine;
    for (uint32_t pc = 0; pc < program.words.size(); ++pc) {
      pfh::Microword word;
      std::copy(program.words[pc].begin(), program.words[pc].end(), word.word.begin());
      engine.write_microword(0, 0, pc, word);
    }
    for (unsigned type = 0; type < PFH_JT_ENTRIES; ++type) engine.write_jump(0, 0, type, 0);
    for (auto &jump : program.jump_table) engine.write_jump(0, 0, jump.first, PFH_JT_ENTRY(jump.second));
    for (auto &frame : bench.case_lines.at(a_line(bench, feed))) {
      ParsedFrame parsed = parse_frame(frame.bytes);
      std::vector<uint8_t> payload = payload_of(frame.bytes, parsed);
      PayloadView view = view_payload(format, payload);
      for (size_t i = 0; i < view.message_offset.size(); ++i) {
        std::vector<uint8_t> message(payload.begin() + view.message_offset[i],
                                     payload.begin() + view.message_offset[i] + view.message_length[i]);
        pfh::EngineResult result = engine.run(message, 0, 0, program.type_offset, PFH_STEP_LIMIT_RESET);
        words[feed] += result.steps;
        messages[feed] += 1;
      }
    }
  }
  return true;
#endif
}

// Records a cycle, engine load and latency of a lossless run
void report_throughput(Bench &bench) {
  uint64_t first_beat = UINT64_MAX, last_record = 0;
  for (auto &frame : bench.log.frames)
    if (!frame.beat_cycles.empty()) first_beat = std::min(first_beat, frame.beat_cycles.front());
  std::map<unsigned, uint64_t> per_feed;
  uint64_t message_records = 0;
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_MESSAGE) continue;
    ++message_records;
    ++per_feed[record.feed()];
    last_record = std::max(last_record, record.valid_cycle);
  }
  if (!message_records || first_beat == UINT64_MAX) {
    bench.fail("no message record to measure");
    return;
  }
  uint64_t window = last_record + 1 - first_beat;
  printf("  throughput, %s build, make test: %" PRIu64 " message records in %" PRIu64
         " cycles from the first line beat to the last record, %.3f records a cycle\n",
         compiled_build_name(), message_records, window, double(message_records) / double(window));
  for (auto &entry : per_feed)
    printf("    feed %u (%s): %" PRIu64 " records, %.3f a cycle\n", entry.first,
           bench.case_formats[entry.first].c_str(), entry.second, double(entry.second) / double(window));

  // Engine load is the microwords the model's engine runs for every message,
  // one microword a cycle, over the engine-cycles of the same window
  std::map<unsigned, uint64_t> words, messages;
  if (count_microwords(bench, words, messages)) {
    uint64_t all_words = 0, all_messages = 0;
    for (auto &entry : words) {
      printf("    feed %u: %.2f microwords a message\n", entry.first,
             double(entry.second) / double(std::max<uint64_t>(1, messages[entry.first])));
      all_words += entry.second;
      all_messages += messages[entry.first];
    }
    printf("  engine busy fraction, %s build, make test: %.3f (%" PRIu64 " microwords of %" PRIu64
           " messages over %u engines x %" PRIu64 " cycles)\n",
           compiled_build_name(), double(all_words) / double(window * bench.shape.engines), all_words, all_messages,
           bench.shape.engines, window);
  }

  // Check every message against the limit
  size_t expected = 0;
  for (auto &entry : bench.case_formats) {
    auto found = bench.case_params.find("messages_" + std::to_string(entry.first));
    if (found == bench.case_params.end())
      bench.fail("case lacks the message count of feed " + std::to_string(entry.first));
    else
      expected += strtoull(found->second.c_str(), nullptr, 0);
  }
  std::vector<LatencySample> samples = bench.message_latency();
  uint64_t worst = 0, total = 0;
  size_t over = 0;
  for (auto &sample : samples) {
    worst = std::max(worst, sample.cycles);
    total += sample.cycles;
    over += sample.cycles > kLatencyLimit;
  }
  printf("  full-rate latency, %s build, make test: %zu of %zu messages measured, worst %" PRIu64
         " cycles, mean %.1f, limit %" PRIu64 ", %zu over\n",
         compiled_build_name(), samples.size(), expected, worst, samples.empty() ? 0.0 : double(total) / samples.size(),
         kLatencyLimit, over);
  if (samples.size() != expected) bench.fail("not every message was measured");
  if (over) bench.fail(std::to_string(over) + " messages took more than 40 cycles");
}

// Units every feed must deliver, and the units lost on both lines
struct Delivery {
  std::map<unsigned, std::set<UnitKey>> delivered;
  std::map<unsigned, std::set<uint64_t>> lost_both;
};

Delivery expected_delivery(Bench &bench, const std::map<unsigned, MacSettings> &settings) {
  Delivery delivery;
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    const FeedFormat &format = *find_format(entry.second);
    unsigned line_a = a_line(bench, feed), line_b = line_a + 1;
    const auto &frames = bench.case_lines.at(line_a);
    uint64_t mask = unit_mask(format);
    for (unsigned n = 0; n < frames.size(); ++n) {
      ParsedFrame parsed = parse_frame(frames[n].bytes);
      PayloadView view = view_payload(format, payload_of(frames[n].bytes, parsed));
      bool lost = settings.at(line_a).lose.count(n) && settings.at(line_b).lose.count(n);
      for (unsigned i = 0; i < view.message_offset.size(); ++i) {
        uint64_t unit = (format.per_packet ? view.sequence : view.sequence + i) & mask;
        if (lost) delivery.lost_both[feed].insert(unit);
        else delivery.delivered[feed].insert({unit, format.per_packet ? i : 0});
      }
    }
  }
  return delivery;
}

// Every unit a line delivered leaves exactly once, live, and no gap record
// covers it. Units lost on both lines are left to the recovery server.
void check_delivery(Bench &bench, const Delivery &delivery) {
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    const FeedFormat &format = *find_format(entry.second);
    uint64_t mask = unit_mask(format);
    static const std::set<UnitKey> no_units;
    static const std::set<uint64_t> no_losses;
    const std::set<UnitKey> &delivered = delivery.delivered.count(feed) ? delivery.delivered.at(feed) : no_units;
    const std::set<uint64_t> &lost = delivery.lost_both.count(feed) ? delivery.lost_both.at(feed) : no_losses;
    std::map<UnitKey, unsigned> seen;
    unsigned reports = 0, gap_records = 0, lost_covered = 0;
    auto report = [&](const std::string &text) {
      if (reports++ < 5) bench.fail("feed " + std::to_string(feed) + " " + text);
    };
    for (auto &record : bench.records) {
      if (record.feed() != feed) continue;
      if (record.kind() == PFH_KIND_MESSAGE) {
        UnitKey key{record.sequence() & mask, format.per_packet ? record.index() : 0};
        ++seen[key];
        if (delivered.count(key) && (record.flags() & PFH_FLAG_OUT_OF_ORDER))
          report("emitted a unit a line delivered out of order: " + record.describe());
        if (!delivered.count(key) && !lost.count(key.first)) report("emitted a unit nobody sent: " + record.describe());
      } else if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON) {
        ++gap_records;
        uint64_t first = record.field64(PFH_REC_BODY);
        uint64_t count = record.field64(PFH_REC_BODY + 8);
        for (uint64_t i = 0; i < count; ++i) {
          uint64_t unit = (first + i) & mask;
          if (lost.count(unit)) {
            ++lost_covered;
            continue;
          }
          report("gap record covers unit " + std::to_string(unit) + " that a line delivered: " + record.describe());
          break;
        }
      } else {
        report("unexpected record: " + record.describe());
      }
    }
    size_t missing = 0, repeated = 0;
    for (auto &key : delivered) {
      auto found = seen.find(key);
      if (found == seen.end()) ++missing;
      else if (found->second > 1) ++repeated;
    }
    printf("  feed %u: %zu messages delivered by a line, %zu missing, %zu repeated, %zu units lost on both lines, "
           "%u gap records covering %u of them\n",
           feed, delivered.size(), missing, repeated, lost.size(), gap_records, lost_covered);
    if (missing) report(std::to_string(missing) + " messages a line delivered were never emitted");
    if (repeated) report(std::to_string(repeated) + " messages were emitted more than once");
  }
}

// Blocks a feed's stored packets take per cycle at line rate
double store_blocks_per_cycle(Bench &bench, unsigned feed) {
  uint64_t blocks = 0;
  double cycles = 0;
  for (auto &frame : bench.case_lines.at(a_line(bench, feed))) {
    ParsedFrame parsed = parse_frame(frame.bytes);
    blocks += (kStoreHeaderBytes + parsed.payload_length + kBlockBytes - 1) / kBlockBytes;
    double wire = double(std::max<size_t>(frame.bytes.size(), 60) + kWireOverhead);
    cycles += wire * 8.0 / target_gbps(bench) * kCyclesPerNs;
  }
  return cycles > 0 ? double(blocks) / cycles : 0.0;
}

// Write a feed's hold and abandon times while it is disabled
void set_hold(Bench &bench, unsigned feed, uint32_t hold, uint32_t abandon) {
  bench.enable_feed(feed, false);
  bench.write(PFH_REG_HOLD(feed), hold);
  bench.write(PFH_REG_ABANDON(feed), abandon);
  bench.enable_feed(feed, true);
}

}  // namespace

// Every feed at line rate on both lines, mixed message sizes, output always ready
void test_full_rate(Bench &bench) {
  if (!begin_targets(bench, 0)) return;
  std::map<unsigned, MacSettings> settings = target_settings(bench, 0, 0.0);
  send_lines(bench, settings, 2000000);
  check_overruns(bench);
  check_no_drops(bench);
  report_throughput(bench);
  final_checks(bench);
}

// Skew between the lines of every pair, 1% independent loss per line, publish-through
void test_skew_loss(Bench &bench, double skew_fraction) {
  const uint32_t hold = 4250;
  if (!begin_targets(bench, PFH_FEED_CTRL_PUBLISH)) return;
  uint64_t skew = skew_fraction < 1.0 ? uint64_t(hold * skew_fraction) : hold - 200;
  printf("  hold %u cycles, B skewed by %" PRIu64 " cycles\n", hold, skew);
  bench.server.settings.delay_cycles = 1500;
  std::map<unsigned, MacSettings> settings = target_settings(bench, skew, 0.01);
  Delivery delivery = expected_delivery(bench, settings);
  send_lines(bench, settings, 2000000);
  bench.drain(50000, 400000);
  check_overruns(bench);
  check_no_drops(bench);
  check_delivery(bench, delivery);
  final_checks(bench);
}

void test_skew_loss_none(Bench &bench) { test_skew_loss(bench, 0.0); }
void test_skew_loss_half(Bench &bench) { test_skew_loss(bench, 0.5); }
void test_skew_loss_edge(Bench &bench) { test_skew_loss(bench, 1.0); }

// Skew a quarter past what a feed's quota holds at line rate. Stall policy, so
// every loss on the leading line is given up with cause quota and the
// lagging copy arrives late.
void test_store_envelope(Bench &bench) {
  if (!begin_targets(bench, 0)) return;
  uint32_t quota = bench.shape.store_blocks() / bench.shape.feeds - 1;
  double fill = 0;
  for (auto &entry : bench.case_formats) {
    double rate = store_blocks_per_cycle(bench, entry.first);
    double cycles = double(quota - PFH_HIGH_WATER_RESET) / rate;
    printf("  feed %u: %.4f blocks a cycle, %u blocks below the high-water mark fill in %.0f cycles\n", entry.first,
           rate, quota - PFH_HIGH_WATER_RESET, cycles);
    fill = std::max(fill, cycles);
  }
  uint64_t skew = uint64_t(std::ceil(fill * 1.25));
  uint32_t hold = uint32_t(2 * skew);
  printf("  B skewed by %" PRIu64 " cycles, hold %u cycles, abandon %u cycles\n", skew, hold, 2 * hold);
  for (auto &entry : bench.case_formats) set_hold(bench, entry.first, hold, 2 * hold);
  std::map<unsigned, MacSettings> settings = target_settings(bench, skew, 0.01);
  send_lines(bench, settings, 2000000);
  bench.drain(20000, 400000);
  check_overruns(bench);

  // Check that every gap record is a quota declaration counted on its feed
  std::map<unsigned, uint64_t> gap_records;
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_GAP && record.kind() != PFH_KIND_ABANDON) continue;
    ++gap_records[record.feed()];
    if (record.kind() != PFH_KIND_GAP || record.index() != PFH_CAUSE_QUOTA)
      bench.fail("gap record other than a quota declaration: " + record.describe());
  }
  for (auto &entry : bench.case_formats) {
    unsigned feed = entry.first;
    uint64_t gaps = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_GAPS));
    uint64_t late = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_LATE));
    uint64_t dropped = bench.read64(PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DROPPED));
    printf("  feed %u: %" PRIu64 " quota gap records, gaps counter %" PRIu64 ", late %" PRIu64 ", dropped %" PRIu64
           "\n",
           feed, gap_records[feed], gaps, late, dropped);
    if (gaps != gap_records[feed])
      bench.fail("feed " + std::to_string(feed) + " gaps counter differs from its gap records");
  }
  final_checks(bench);
  bool reached = false;
  for (auto &record : bench.model_records)
    reached |= record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_QUOTA;
  if (bench.model_ran && !reached) bench.fail("the case does not reach a quota declaration in the model");
}

// Output ready part of the time, so the line FIFOs fill and drop packets.
// Frames go out in rounds, one per line, and the counters of every line are
// read after each round. The round's dropped count tells the model which
// frames found no FIFO room, and the model predicts everything that follows.
void test_output_stall_drop(Bench &bench) {
  if (!begin_targets(bench, 0)) return;
  bool large = bench.shape.lines == 8;
  const unsigned rounds = large ? 160 : 120;
  const uint64_t settle = 64;

  // A round's decisions fall in its first 300 (large) or 600 (small)
  // cycles. Deadlines half a period after them and recovered packets
  // another half period on stay outside the block's timing tolerance.
  const uint64_t period = large ? 768 : 1536;
  const uint32_t hold = uint32_t(period * 11 / 2);
  const uint32_t abandon = 10 * hold + uint32_t(period / 2);
  bench.server.settings.delay_cycles = period * 3 / 2;
  for (auto &entry : bench.case_formats) set_hold(bench, entry.first, hold, abandon);
  bench.sink_ready = large ? 0.17 : 0.02;
  printf("  m_rec_tready high in %.0f%% of cycles, %u rounds of %" PRIu64 " cycles, hold %u, abandon %u\n",
         100 * bench.sink_ready, rounds, period, hold, abandon);

  // Read every line's admitted and dropped counts
  AxilSettings polling{0, 0, 0};
  bench.axil.settings = polling;
  std::vector<uint64_t> admitted(bench.shape.lines), dropped(bench.shape.lines);
  auto poll = [&](std::vector<uint64_t> &now_admitted, std::vector<uint64_t> &now_dropped) {
    for (unsigned line = 0; line < bench.shape.lines; ++line) {
      now_admitted[line] = bench.read(PFH_REG_SRC_CNT_LO(line, PFH_CNT_PACKETS));
      now_dropped[line] = bench.read(PFH_REG_SRC_CNT_LO(line, PFH_CNT_DROPPED));
    }
  };
  poll(admitted, dropped);

  // Pace the MACs at line rate with no frame of their own
  for (auto &entry : target_settings(bench, 0, 0.0)) bench.macs[entry.first]->load({}, entry.second, bench.cycle());
  auto lines_idle = [&] {
    for (auto &mac : bench.macs)
      if (!mac->idle()) return false;
    return true;
  };
  uint64_t first_round = bench.cycle() + 16;

  unsigned drops = 0, both = 0, bad_rounds = 0;
  for (unsigned round = 0; round < rounds; ++round) {
    // Send frame 'round' of every line at once, both lines of a pair together
    uint64_t start = first_round + round * period;
    if (bench.cycle() > start) bench.fail("round " + std::to_string(round) + " started late");
    bench.run_until([&] { return bench.cycle() >= start; }, period, "the round start");
    for (auto &line : bench.case_lines)
      if (round < line.second.size()) bench.macs[line.first]->append(line.second[round].bytes, start, false);
    bench.run_until(lines_idle, period, "round " + std::to_string(round));
    bench.run(settle);

    std::vector<uint64_t> now_admitted(bench.shape.lines), now_dropped(bench.shape.lines);
    poll(now_admitted, now_dropped);
    std::map<unsigned, unsigned> dropped_lines;  // feed to lines dropped this round
    for (unsigned line = 0; line < bench.shape.lines; ++line) {
      if (!bench.case_lines.count(line) || round >= bench.case_lines.at(line).size()) continue;
      uint64_t taken = now_admitted[line] - admitted[line];
      uint64_t lost = now_dropped[line] - dropped[line];
      if (taken + lost != 1) {
        if (bad_rounds++ < 5)
          bench.fail("round " + std::to_string(round) + " line " + std::to_string(line) + " counted " +
                     std::to_string(taken) + " admitted and " + std::to_string(lost) + " dropped for one frame");
        continue;
      }
      if (!lost) continue;

      // Mark the line's frame of this round for the model
      for (auto it = bench.log.frames.rbegin(); it != bench.log.frames.rend(); ++it)
        if (it->line == line) {
          it->no_fifo_room = true;
          break;
        }
      ++drops;
      ++dropped_lines[line / 2];
    }
    for (auto &entry : dropped_lines) both += entry.second == 2;
    admitted = now_admitted;
    dropped = now_dropped;
  }
  bench.axil.settings = AxilSettings();
  printf("  %u frames found no FIFO room, %u of them on both lines of a pair\n", drops, both);
  bench.drain(abandon + 4000, 2000000);
  check_overruns(bench);
  final_checks(bench);
  if (!drops) bench.fail("no line FIFO filled, so the case does not reach its scenario");
}
