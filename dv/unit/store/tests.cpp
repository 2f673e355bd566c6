// Reorder store unit tests

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "bench.h"

using namespace storetb;

namespace {

// Space the links of long setup chains to one per four cycles on each feed. Back-to-back links on every feed
// are the subject of link_burst and would stop these tests at the link queue assertion.
constexpr unsigned kSetupLinkGap = 3;

unsigned length_for_blocks(Bench& bench, unsigned count) {
  unsigned low = count == 1 ? 1 : (count - 1) * kBlockBytes - kDescBytes + 1;
  unsigned high = std::min(count * kBlockBytes - kDescBytes, kMaxLength);
  return low + bench.below(high - low + 1);
}

// Mixed sizes with weight on beat and block edges
unsigned random_length(Bench& bench) {
  static const unsigned edges[] = {1,  2,  15, 16, 17,  31,  32,  33,  47,   48,   63,   64,   65,  95,
                                   96, 97, 160, 161, 255, 256, 257, 1000, 1023, 1024, 2015, 2016, 2047, 2048};
  unsigned pick = bench.below(100);
  if (pick < 25) return edges[bench.below(sizeof(edges) / sizeof(edges[0]))];
  if (pick < 80) return 1 + bench.below(200);
  if (pick < 95) return 1 + bench.below(800);
  return 1 + bench.below(kMaxLength);
}

// Random traffic on every source and feed
struct Traffic {
  Bench& bench;
  double take_prob = 0.3;
  double drain_prob = 0.05;
  double written_only = 0.5;
  double prefix_prob = 0.6;
  unsigned max_run = 12;
  unsigned max_chain = 24;
  unsigned append_weight = 4;
  unsigned prepend_weight = 1;
  unsigned insert_weight = 1;
  unsigned target = 1000;
  unsigned budget = 0;
  std::function<unsigned()> size;
  std::vector<std::deque<PacketPtr>> chain;
  std::vector<unsigned> next_length;
  unsigned issued = 0;
  bool closing = false;
  std::map<std::string, unsigned> counts;

  explicit Traffic(Bench& b) : bench(b), chain(b.feeds), next_length(b.feeds, 0) {
    budget = b.blocks / b.feeds * 3 / 4;
    size = [this]() { return random_length(bench); };
  }

  void clear() {
    for (auto& list : chain) list.clear();
    std::fill(next_length.begin(), next_length.end(), 0);
  }

  void place(unsigned feed, const PacketPtr& packet) {
    auto& list = chain[feed];
    unsigned h = packet->handle;
    if (list.empty()) {
      list.push_back(packet);
      return;
    }
    unsigned total = append_weight + prepend_weight + (list.size() > 1 ? insert_weight : 0);
    unsigned pick = bench.below(total);
    if (pick < append_weight) {
      bench.link(feed, list.back()->handle, h);
      list.push_back(packet);
      ++counts["append"];
    } else if (pick < append_weight + prepend_weight) {
      bench.link(feed, h, list.front()->handle);
      list.push_front(packet);
      ++counts["prepend"];
    } else {
      unsigned at = 1 + bench.below(unsigned(list.size()) - 1);
      bench.link(feed, list[at - 1]->handle, h);
      bench.link(feed, h, list[at]->handle);
      list.insert(list.begin() + at, packet);
      ++counts["insert"];
    }
  }

  void start_drain(unsigned feed, bool everything) {
    auto& list = chain[feed];
    unsigned length = unsigned(list.size());
    unsigned first = 0;
    unsigned last = length - 1;
    if (!everything) {
      first = bench.uniform() < prefix_prob ? 0 : bench.below(length);
      last = std::min(length - 1, first + bench.below(max_run));
      if (bench.uniform() < written_only) {
        unsigned end = first;
        while (end <= last && list[end]->written) ++end;
        if (end == first) return;
        last = end - 1;
      }
    }
    std::vector<PacketPtr> run(list.begin() + first, list.begin() + last + 1);
    bench.drain(feed, run);
    list.erase(list.begin() + first, list.begin() + last + 1);
    ++counts[first == 0 ? "prefix" : "middle"];
    if (first > 0 && first < list.size()) {
      bench.link(feed, list[first - 1]->handle, list[first]->handle);
      ++counts["relink"];
    }
  }

  void tick() {
    for (unsigned f = 0; f < bench.feeds; ++f) {
      // Place taken packets
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        bench.assign(packet, next_length[f], bench.below(bench.sources));
        next_length[f] = 0;
        bench.write(packet);
        place(f, packet);
      }

      // Take the next handle
      if (!closing && issued < target && bench.take_wanted[f] == 0 && chain[f].size() < max_chain) {
        if (next_length[f] == 0) next_length[f] = size();
        if (bench.committed_blocks(f) + blocks_for(next_length[f]) <= budget && bench.uniform() < take_prob) {
          bench.take_wanted[f] = 1;
          ++issued;
        }
      }

      // Start a drain
      if (!chain[f].empty() && bench.links_idle(f) && bench.take_wanted[f] == 0 && bench.taken[f].empty()) {
        bool full = chain[f].size() >= max_chain || bench.committed_blocks(f) + 40 > budget;
        if (closing || full || bench.uniform() < drain_prob) start_drain(f, closing);
      }
    }
  }

  void run(uint64_t limit) {
    uint64_t start = bench.cycle;
    uint64_t report = bench.cycle + 20000;
    while (issued < target && bench.cycle - start < limit) {
      tick();
      bench.step();
      if (bench.cycle >= report) {
        report += 20000;
        status("traffic");
      }
    }
    if (issued < target) bench.fail("traffic issued only " + std::to_string(issued) + " packets in its cycle limit", "timeout");
  }

  void close(uint64_t limit) {
    closing = true;
    bench.run_until(
        [this]() {
          tick();
          for (const auto& list : chain)
            if (!list.empty()) return false;
          return bench.idle();
        },
        limit, "every packet to be drained and handed back");
    closing = false;
  }

  void status(const std::string& what) {
    std::string text = what + ": " + std::to_string(bench.written_packets) + " written, " +
                       std::to_string(bench.drained_packets) + " drained, " + std::to_string(bench.handbacks) +
                       " handed back, free " + std::to_string(bench.free_blocks());
    bench.progress(text);
  }

  void summary() {
    std::string text = "links and runs:";
    for (const auto& entry : counts) text += " " + entry.first + " " + std::to_string(entry.second);
    bench.progress(text);
  }
};

void expect_empty(Bench& bench, const std::string& where) {
  bench.quiet_check(where);
  if (bench.free_blocks() != bench.blocks || bench.live_packets() != 0)
    bench.fail(where + ": free_blocks is " + std::to_string(bench.free_blocks()) + " with " +
               std::to_string(bench.live_packets()) + " packets held, expected an empty store", "free_idle");
}

// Accesses on every port in the first cycle after reset
void first_cycle_access(Bench& bench, unsigned round) {
  bench.peek();
  std::vector<PacketPtr> packets;
  std::vector<unsigned> sources;
  for (unsigned f = 0; f < bench.feeds; ++f) {
    if (!bench.handle_valid(f)) {
      bench.fail("ctl[" + std::to_string(f) + "] offers no handle in the first cycle after reset", "first_cycle");
      continue;
    }
    PacketPtr packet = bench.claim(f);
    unsigned source = (f + round * bench.feeds) % bench.sources;
    bench.assign(packet, 1 + bench.below(300), source);
    bench.write(packet);
    bench.drain(f, {packet});
    packets.push_back(packet);
    sources.push_back(source);
  }
  auto saved = bench.write_valid_prob;
  std::fill(bench.write_valid_prob.begin(), bench.write_valid_prob.end(), 1.0);
  bench.step();
  bench.write_valid_prob = saved;
  for (size_t i = 0; i < packets.size(); ++i) {
    unsigned f = packets[i]->feed;
    if (!bench.took_last(f)) bench.fail("ctl[" + std::to_string(f) + "] take not accepted in the first cycle", "first_cycle");
    if (!bench.started_last(f)) bench.fail("drain[" + std::to_string(f) + "] start not accepted in the first cycle", "first_cycle");
    if (!bench.wrote_last(sources[i]))
      bench.fail("wr[" + std::to_string(sources[i]) + "] first beat not accepted in the first cycle", "first_cycle");
  }
}

bool test_empty(Bench& bench) {
  bench.reset(2);
  bench.progress("checking the empty store");
  std::vector<unsigned> offered;
  for (unsigned f = 0; f < bench.feeds; ++f) {
    if (!bench.handle_valid(f)) bench.fail("ctl[" + std::to_string(f) + "] offers no handle after reset", "reset");
    offered.push_back(bench.offered_handle(f));
  }
  std::sort(offered.begin(), offered.end());
  if (std::adjacent_find(offered.begin(), offered.end()) != offered.end())
    bench.fail("two feeds offer the same handle after reset", "handle");
  if (bench.free_blocks() != bench.blocks)
    bench.fail("free_blocks is " + std::to_string(bench.free_blocks()) + " after reset", "reset");
  bench.steps(500);

  // Drain packets that are not written yet
  bench.progress("starting drains of unwritten packets");
  for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = 1;
  bench.run_until(
      [&]() {
        for (unsigned f = 0; f < bench.feeds; ++f)
          if (bench.taken[f].empty()) return false;
        return true;
      },
      100, "one handle on every feed");
  std::vector<PacketPtr> packets;
  for (unsigned f = 0; f < bench.feeds; ++f) {
    if (bench.taken[f].empty()) continue;
    PacketPtr packet = bench.taken[f].front();
    bench.taken[f].pop_front();
    bench.assign(packet, 1, f % bench.sources);
    bench.drain(f, {packet});
    packets.push_back(packet);
  }
  bench.steps(300);
  for (const auto& packet : packets) bench.write(packet);
  bench.run_until([&]() { return bench.idle(); }, 2000, "one-byte packets to drain");
  expect_empty(bench, "after one-byte packets");

  // Drain one packet of each edge size
  bench.progress("one packet at a time");
  const unsigned sizes[] = {1, 16, 17, 32, 33, 96, 97, 2016, 2017, 2048};
  unsigned turn = 0;
  for (unsigned length : sizes) {
    unsigned f = turn % bench.feeds;
    bench.take_wanted[f] = 1;
    bench.run_until([&]() { return !bench.taken[f].empty(); }, 100, "a handle");
    if (bench.taken[f].empty()) break;
    PacketPtr packet = bench.taken[f].front();
    bench.taken[f].pop_front();
    bench.assign(packet, length, turn % bench.sources);
    bench.write(packet);
    bench.drain(f, {packet});
    bench.run_until([&]() { return bench.idle(); }, 4000, "a packet of " + std::to_string(length) + " bytes");
    expect_empty(bench, "after " + std::to_string(length) + " bytes");
    ++turn;
  }
  return bench.finish("empty");
}

bool test_first_cycle(Bench& bench) {
  for (unsigned round = 0; round < 6; ++round) {
    unsigned cycles = 2 + bench.below(7);
    bench.progress("reset for " + std::to_string(cycles) + " cycles, round " + std::to_string(round));
    bench.reset(cycles);
    first_cycle_access(bench, round);
    bench.run_until([&]() { return bench.idle(); }, 4000, "first-cycle packets to drain");
    expect_empty(bench, "round " + std::to_string(round));
  }
  return bench.finish("first_cycle");
}

bool test_random(Bench& bench, const std::string& name, double valid_low, double valid_high, double ready_low,
                 double ready_high, unsigned target) {
  bench.reset(2);
  for (auto& prob : bench.write_valid_prob) prob = valid_low + (valid_high - valid_low) * bench.uniform();
  for (auto& prob : bench.drain_ready_prob) prob = ready_low + (ready_high - ready_low) * bench.uniform();
  Traffic traffic(bench);
  traffic.target = target;
  bench.progress("random traffic, " + std::to_string(target) + " packets");
  traffic.run(4000000);
  traffic.close(400000);
  traffic.status("closed");
  traffic.summary();
  expect_empty(bench, "end");
  return bench.finish(name);
}

bool test_one_block(Bench& bench) {
  bench.reset(2);
  for (auto& prob : bench.write_valid_prob) prob = 0.3 + 0.7 * bench.uniform();
  for (auto& prob : bench.drain_ready_prob) prob = 0.3 + 0.7 * bench.uniform();
  Traffic traffic(bench);
  traffic.target = bench.feeds == 1 ? 3000 : 8000;
  traffic.size = [&]() { return 1 + bench.below(kBlockBytes - kDescBytes); };
  bench.progress("random traffic of one-block packets");
  traffic.run(2000000);
  traffic.close(200000);
  traffic.status("closed");
  expect_empty(bench, "end");
  return bench.finish("one_block");
}

bool test_links(Bench& bench) {
  bench.reset(2);
  Traffic traffic(bench);
  traffic.target = bench.feeds == 1 ? 800 : 2000;
  traffic.size = [&]() { return 1 + bench.below(96); };
  traffic.append_weight = 2;
  traffic.prepend_weight = 2;
  traffic.insert_weight = 3;
  traffic.prefix_prob = 0.4;
  traffic.max_chain = 40;
  traffic.drain_prob = 0.03;
  traffic.take_prob = 0.6;
  for (auto& prob : bench.drain_ready_prob) prob = 0.8;
  bench.progress("append, prepend, insert and split");
  traffic.run(2000000);
  traffic.close(200000);
  traffic.summary();
  expect_empty(bench, "end");
  return bench.finish("links");
}

bool test_early_drain(Bench& bench) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;

  // Write a run backwards after its drain has started
  bench.progress("drains started before the writes");
  for (unsigned round = 0; round < 4; ++round) {
    std::vector<std::vector<PacketPtr>> runs(bench.feeds);
    for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = 8;
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (bench.taken[f].size() < 8) return false;
          return true;
        },
        400, "eight handles on every feed");
    for (unsigned f = 0; f < bench.feeds; ++f) {
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        bench.assign(packet, random_length(bench), bench.below(bench.sources));
        if (!runs[f].empty()) bench.link(f, runs[f].back()->handle, packet->handle);
        runs[f].push_back(packet);
      }
    }
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (!bench.links_idle(f)) return false;
          return true;
        },
        100, "links");
    for (unsigned f = 0; f < bench.feeds; ++f) bench.drain(f, runs[f]);
    bench.steps(200);
    for (unsigned f = 0; f < bench.feeds; ++f)
      for (auto packet = runs[f].rbegin(); packet != runs[f].rend(); ++packet) bench.write(*packet);
    for (auto& prob : bench.write_valid_prob) prob = 0.3;
    bench.run_until([&]() { return bench.idle(); }, 200000, "late-written runs to drain");
    expect_empty(bench, "round " + std::to_string(round));
  }

  // Random traffic that drains unwritten packets
  bench.progress("random drains of unwritten packets");
  bench.link_gap = 0;
  Traffic traffic(bench);
  traffic.target = bench.feeds == 1 ? 500 : 1500;
  traffic.written_only = 0.0;
  traffic.drain_prob = 0.3;
  for (auto& prob : bench.write_valid_prob) prob = 0.25;
  traffic.run(2000000);
  traffic.close(400000);
  expect_empty(bench, "end");
  return bench.finish("early_drain");
}

bool test_short_runs(Bench& bench) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;
  for (auto& prob : bench.drain_ready_prob) prob = 1.0;

  // Drain runs of one-block packets on every feed at once, writing each run's packets in a
  // random order while the readers ask for their marks
  bench.progress("runs of one-block packets drained on every feed while written");
  const unsigned each = std::min(16u, bench.blocks / bench.feeds / 4);
  for (unsigned round = 0; round < 8; ++round) {
    std::vector<std::vector<PacketPtr>> runs(bench.feeds);
    for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = each;
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (bench.taken[f].size() < each) return false;
          return true;
        },
        400, "handles on every feed");
    for (unsigned f = 0; f < bench.feeds; ++f) {
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        bench.assign(packet, 1 + bench.below(kBlockBytes - kDescBytes), bench.below(bench.sources));
        if (!runs[f].empty()) bench.link(f, runs[f].back()->handle, packet->handle);
        runs[f].push_back(packet);
      }
    }
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (!bench.links_idle(f)) return false;
          return true;
        },
        100, "links");

    // Write a random share first, start every drain, then write the rest in a random order
    std::vector<PacketPtr> later;
    for (unsigned f = 0; f < bench.feeds; ++f) {
      for (const auto& packet : runs[f]) {
        if (bench.below(2) == 0) bench.write(packet);
        else later.push_back(packet);
      }
    }
    for (auto& prob : bench.write_valid_prob) prob = 1.0;
    bench.run_until([&]() { return bench.writes_idle(); }, 20000, "the first writes");
    for (unsigned f = 0; f < bench.feeds; ++f) bench.drain(f, runs[f]);
    for (size_t i = later.size(); i > 1; --i) std::swap(later[i - 1], later[bench.below(unsigned(i))]);
    for (const auto& packet : later) bench.write(packet);
    bench.run_until([&]() { return bench.idle(); }, 200000, "the runs to drain");
    expect_empty(bench, "round " + std::to_string(round));
  }

  // Measure the drain of fully written runs on every feed at once
  for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = each;
  bench.run_until(
      [&]() {
        for (unsigned f = 0; f < bench.feeds; ++f)
          if (bench.taken[f].size() < each) return false;
        return true;
      },
      400, "handles on every feed");
  std::vector<std::vector<PacketPtr>> runs(bench.feeds);
  for (unsigned f = 0; f < bench.feeds; ++f) {
    while (!bench.taken[f].empty()) {
      PacketPtr packet = bench.taken[f].front();
      bench.taken[f].pop_front();
      bench.assign(packet, kBlockBytes - kDescBytes, f % bench.sources);
      if (!runs[f].empty()) bench.link(f, runs[f].back()->handle, packet->handle);
      runs[f].push_back(packet);
      bench.write(packet);
    }
  }
  bench.run_until(
      [&]() {
        for (unsigned f = 0; f < bench.feeds; ++f)
          if (!bench.links_idle(f)) return false;
        return bench.writes_idle();
      },
      20000, "the measured writes and links");
  for (unsigned f = 0; f < bench.feeds; ++f) {
    bench.drain_meter[f].clear();
    bench.drain(f, runs[f]);
  }
  bench.run_until([&]() { return bench.idle(); }, 200000, "the measured runs");
  for (unsigned f = 0; f < bench.feeds; ++f) {
    char text[160];
    std::snprintf(text, sizeof(text), "feed %u drained %.3f bytes/cycle of 32-byte one-block packets", f,
                  bench.drain_meter[f].rate());
    bench.progress(text);
  }
  expect_empty(bench, "end");
  return bench.finish("short_runs");
}

bool test_reserve(Bench& bench) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;
  unsigned each = std::min(200u, bench.blocks / bench.feeds / 2);
  for (unsigned round = 0; round < 3; ++round) {
    bench.progress("taking " + std::to_string(each) + " handles on every feed, round " + std::to_string(round));
    uint64_t begin = bench.cycle;
    for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = each;
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (bench.take_wanted[f]) return false;
          return true;
        },
        20 * each, "handle takes");
    bench.progress("took " + std::to_string(each * bench.feeds) + " handles in " +
                   std::to_string(bench.cycle - begin) + " cycles");
    bench.quiet_check("after the takes");
    if (bench.free_blocks() != bench.blocks - each * bench.feeds)
      bench.fail("free_blocks is " + std::to_string(bench.free_blocks()) + " after " +
                 std::to_string(each * bench.feeds) + " takes", "free_idle");

    // Write and drain what was reserved
    for (unsigned f = 0; f < bench.feeds; ++f) {
      std::vector<PacketPtr> run;
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        unsigned count = 1 + bench.below(std::min(3u, (bench.blocks / bench.feeds - each) / each + 1));
        bench.assign(packet, length_for_blocks(bench, count), bench.below(bench.sources));
        bench.write(packet);
        if (!run.empty()) bench.link(f, run.back()->handle, packet->handle);
        run.push_back(packet);
      }
      bench.run_until([&]() { return bench.links_idle(f); }, 1000, "links");
      unsigned at = 0;
      while (at < run.size()) {
        unsigned length = 1 + bench.below(32);
        unsigned end = std::min(unsigned(run.size()), at + length);
        bench.drain(f, std::vector<PacketPtr>(run.begin() + at, run.begin() + end));
        at = end;
      }
    }
    bench.run_until([&]() { return bench.idle(); }, 200000, "reserved packets to drain");
    expect_empty(bench, "round " + std::to_string(round));
  }
  return bench.finish("reserve");
}

bool test_sizes(Bench& bench) {
  bench.reset(2);
  std::vector<unsigned> lengths;
  for (unsigned length = 1; length <= kMaxLength; ++length) lengths.push_back(length);
  std::shuffle(lengths.begin(), lengths.end(), bench.rng);
  Traffic traffic(bench);
  traffic.target = unsigned(lengths.size());
  size_t at = 0;
  traffic.size = [&]() { return lengths[at++ % lengths.size()]; };
  for (auto& prob : bench.write_valid_prob) prob = 0.9;
  for (auto& prob : bench.drain_ready_prob) prob = 0.9;
  bench.progress("every length from 1 to 2048 bytes");
  traffic.run(4000000);
  traffic.close(400000);
  traffic.status("closed");
  expect_empty(bench, "end");
  return bench.finish("sizes");
}

bool test_reset_traffic(Bench& bench) {
  bench.reset(2);
  Traffic traffic(bench);
  for (auto& prob : bench.write_valid_prob) prob = 0.7;
  for (auto& prob : bench.drain_ready_prob) prob = 0.7;
  for (unsigned round = 0; round < 4; ++round) {
    traffic.target = traffic.issued + 150 + bench.below(300);
    traffic.run(1000000);
    traffic.status("before reset " + std::to_string(round));
    unsigned cycles = 2 + bench.below(7);
    bench.progress("reset for " + std::to_string(cycles) + " cycles in mid-traffic");
    bench.reset(cycles);
    traffic.clear();
    first_cycle_access(bench, round);
  }
  traffic.target = traffic.issued + 400;
  traffic.run(1000000);
  traffic.close(400000);
  traffic.status("closed");
  expect_empty(bench, "end");
  return bench.finish("reset_traffic");
}

bool test_short_reset(Bench& bench) {
  bench.reset(2);
  Traffic traffic(bench);
  for (auto& prob : bench.write_valid_prob) prob = 0.7;
  for (auto& prob : bench.drain_ready_prob) prob = 0.7;
  for (unsigned round = 0; round < 4; ++round) {
    traffic.target = traffic.issued + 100 + bench.below(200);
    traffic.run(1000000);
    bench.progress("one-cycle reset in mid-traffic, round " + std::to_string(round));
    bench.reset(1);
    traffic.clear();
    first_cycle_access(bench, round);
  }
  traffic.close(400000);
  expect_empty(bench, "end");
  return bench.finish("short_reset");
}

bool test_link_burst(Bench& bench, unsigned burst, unsigned gap) {
  bench.reset(2);
  bench.link_gap = gap;
  for (unsigned phase = 0; phase < 2; ++phase) {
    unsigned used = phase == 0 ? 1 : bench.feeds;
    bench.progress(std::to_string(burst) + " links back to back on " + std::to_string(used) + " feeds");
    std::vector<std::vector<PacketPtr>> runs(bench.feeds);
    for (unsigned f = 0; f < used; ++f) bench.take_wanted[f] = burst + 1;
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < used; ++f)
            if (bench.take_wanted[f]) return false;
          return true;
        },
        40 * burst, "handle takes");
    for (unsigned f = 0; f < used; ++f) {
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        bench.assign(packet, 1 + bench.below(100), bench.below(bench.sources));
        if (!runs[f].empty()) bench.link(f, runs[f].back()->handle, packet->handle);
        runs[f].push_back(packet);
      }
    }
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < used; ++f)
            if (!bench.links_idle(f)) return false;
          return true;
        },
        10 * burst + 100, "links");
    for (unsigned f = 0; f < used; ++f) {
      for (const auto& packet : runs[f]) bench.write(packet);
      bench.drain(f, runs[f]);
    }
    bench.run_until([&]() { return bench.idle(); }, 100000, "linked runs to drain");
    expect_empty(bench, "phase " + std::to_string(phase));
  }
  return bench.finish("link_burst");
}

bool test_bank_conflict(Bench& bench) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;
  for (unsigned mapping = 0; mapping < 2; ++mapping) {
    unsigned want = std::min(64u, bench.blocks / bench.feeds / 4);
    for (unsigned f = 0; f < bench.feeds; ++f) bench.take_wanted[f] = want;
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (bench.take_wanted[f]) return false;
          return true;
        },
        40 * want, "handle takes");

    // Group handles by bank, read as the low bits or the high bits of the block
    auto bank_of = [&](unsigned handle) {
      return mapping == 0 ? handle % bench.banks : handle / (bench.blocks / bench.banks);
    };
    std::map<unsigned, unsigned> histogram;
    for (unsigned f = 0; f < bench.feeds; ++f)
      for (const auto& packet : bench.taken[f]) ++histogram[bank_of(packet->handle)];
    unsigned target = 0;
    for (const auto& entry : histogram)
      if (entry.second > histogram[target]) target = entry.first;
    bench.progress(std::string("bank ") + std::to_string(target) + " by the " + (mapping ? "high" : "low") +
                   " block bits holds " + std::to_string(histogram[target]) + " of the handles");

    std::vector<std::vector<PacketPtr>> hot(bench.feeds), cold(bench.feeds);
    unsigned source = 0;
    for (unsigned f = 0; f < bench.feeds; ++f) {
      while (!bench.taken[f].empty()) {
        PacketPtr packet = bench.taken[f].front();
        bench.taken[f].pop_front();
        bool same = bank_of(packet->handle) == target;
        bench.assign(packet, same ? 1 + bench.below(32) : 1, source++ % bench.sources);
        auto& run = same ? hot[f] : cold[f];
        if (!run.empty()) bench.link(f, run.back()->handle, packet->handle);
        run.push_back(packet);
      }
    }
    bench.run_until(
        [&]() {
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (!bench.links_idle(f)) return false;
          return true;
        },
        1000, "links");

    // Write every hot packet at once and drain them on every feed
    for (unsigned f = 0; f < bench.feeds; ++f)
      for (const auto& packet : hot[f]) bench.write(packet);
    bench.steps(2);
    for (unsigned f = 0; f < bench.feeds; ++f)
      if (!hot[f].empty()) bench.drain(f, hot[f]);
    uint64_t begin = bench.cycle;
    bench.run_until([&]() { return bench.idle(); }, 100000, "same-bank packets to drain");
    bench.progress("same-bank packets done in " + std::to_string(bench.cycle - begin) + " cycles");
    for (unsigned f = 0; f < bench.feeds; ++f) {
      for (const auto& packet : cold[f]) bench.write(packet);
      if (!cold[f].empty()) bench.drain(f, cold[f]);
    }
    bench.run_until([&]() { return bench.idle(); }, 100000, "other packets to drain");
    expect_empty(bench, "mapping " + std::to_string(mapping));
  }

  // Multi-block packets on every writer and reader at once
  bench.progress("every writer and reader at full rate");
  bench.link_gap = 0;
  Traffic traffic(bench);
  traffic.target = bench.feeds == 1 ? 300 : 1000;
  traffic.take_prob = 1.0;
  traffic.drain_prob = 0.2;
  traffic.size = [&]() { return 16 * (1 + bench.below(64)); };
  traffic.run(2000000);
  traffic.close(400000);
  expect_empty(bench, "end");
  return bench.finish("bank_conflict");
}

// Quotas that add up to the store less one block per feed, drawn unequal when there are several feeds
std::vector<unsigned> contract_quotas(Bench& bench) {
  unsigned total = bench.blocks - bench.feeds;
  std::vector<unsigned> quotas(bench.feeds, total / bench.feeds);
  quotas[0] += total % bench.feeds;
  for (unsigned f = 1; f < bench.feeds; ++f) {
    unsigned moved = bench.below(quotas[f] / 2);
    quotas[f] -= moved;
    quotas[0] += moved;
  }
  return quotas;
}

// Ask for one handle and write a packet of the given length to it
bool take_and_write(Bench& bench, std::vector<std::vector<PacketPtr>>& runs, unsigned feed, unsigned length) {
  bench.take_wanted[feed] = 1;
  if (!bench.run_until([&]() { return !bench.taken[feed].empty(); }, 100, "a handle on feed " + std::to_string(feed))) {
    bench.take_wanted[feed] = 0;
    return false;
  }
  PacketPtr packet = bench.taken[feed].front();
  bench.taken[feed].pop_front();
  bench.assign(packet, length, bench.below(bench.sources));
  bench.write(packet);
  if (!runs[feed].empty()) bench.link(feed, runs[feed].back()->handle, packet->handle);
  runs[feed].push_back(packet);
  return true;
}

// Every feed keeps one block ready once the others hold their whole quotas
void expect_ready_blocks(Bench& bench, const std::string& where) {
  for (unsigned f = 0; f < bench.feeds; ++f)
    if (!bench.handle_valid(f))
      bench.fail("ctl[" + std::to_string(f) + "] offers no handle " + where + " with " +
                     std::to_string(bench.free_blocks()) + " blocks free",
                 "full");
  if (bench.free_blocks() != bench.feeds)
    bench.fail(std::to_string(bench.free_blocks()) + " blocks free " + where + ", expected one ready block per feed",
               "full");
}

bool test_full_store(Bench& bench, const std::string& name, bool unequal) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;
  std::vector<unsigned> quotas(bench.feeds, bench.blocks / bench.feeds - 1);
  if (unequal) quotas = contract_quotas(bench);
  for (auto& prob : bench.write_valid_prob) prob = 0.8;
  for (unsigned round = 0; round < 2; ++round) {
    std::string text = "filling every feed to its quota, round " + std::to_string(round) + ":";
    for (unsigned quota : quotas) text += " " + std::to_string(quota);
    bench.progress(text);
    std::vector<std::vector<PacketPtr>> runs(bench.feeds);
    std::vector<unsigned> planned(bench.feeds, 0);
    std::vector<unsigned> next_blocks(bench.feeds, 0);
    auto full = [&]() {
      for (unsigned f = 0; f < bench.feeds; ++f)
        if (planned[f] < quotas[f]) return false;
      return true;
    };
    auto write_taken = [&]() {
      for (unsigned f = 0; f < bench.feeds; ++f) {
        while (!bench.taken[f].empty()) {
          PacketPtr packet = bench.taken[f].front();
          bench.taken[f].pop_front();
          bench.assign(packet, length_for_blocks(bench, next_blocks[f]), bench.below(bench.sources));
          bench.write(packet);
          if (!runs[f].empty()) bench.link(f, runs[f].back()->handle, packet->handle);
          runs[f].push_back(packet);
        }
      }
    };
    uint64_t limit = bench.cycle + 400000;
    while (!full() && bench.cycle < limit) {
      write_taken();
      for (unsigned f = 0; f < bench.feeds; ++f) {
        if (planned[f] < quotas[f] && bench.take_wanted[f] == 0 && bench.taken[f].empty()) {
          next_blocks[f] = 1 + bench.below(std::min(33u, quotas[f] - planned[f]));
          planned[f] += next_blocks[f];
          bench.take_wanted[f] = 1;
        }
      }
      bench.step();
    }
    bench.run_until(
        [&]() {
          write_taken();
          if (!bench.writes_idle()) return false;
          for (unsigned f = 0; f < bench.feeds; ++f)
            if (bench.take_wanted[f] || !bench.links_idle(f)) return false;
          return true;
        },
        200000, "the store to fill");
    unsigned held = 0, total = 0;
    for (unsigned f = 0; f < bench.feeds; ++f) {
      held += bench.committed_blocks(f);
      total += quotas[f];
    }
    bench.progress("held " + std::to_string(held) + " blocks, free_blocks " + std::to_string(bench.free_blocks()));
    bench.quiet_check("full store");
    if (held != total) bench.fail("the store filled to " + std::to_string(held) + " blocks of " + std::to_string(total), "full");
    expect_ready_blocks(bench, "at the quotas");

    // Drain everything and reuse with the quotas turned round
    for (unsigned f = 0; f < bench.feeds; ++f) {
      unsigned at = 0;
      while (at < runs[f].size()) {
        unsigned end = std::min(unsigned(runs[f].size()), at + 1 + bench.below(40));
        bench.drain(f, std::vector<PacketPtr>(runs[f].begin() + at, runs[f].begin() + end));
        at = end;
      }
    }
    bench.run_until([&]() { return bench.idle(); }, 400000, "the full store to drain");
    expect_empty(bench, "drained, round " + std::to_string(round));
    std::rotate(quotas.begin(), quotas.begin() + 1, quotas.end());
  }
  return bench.finish(name);
}

// Fill every feed to its quota with one-block packets, ending on feed 0 with a packet that needs a
// continuation block, which must not take another feed's ready block
bool test_last_block(Bench& bench) {
  bench.reset(2);
  bench.link_gap = kSetupLinkGap;
  unsigned quota = bench.blocks / bench.feeds - 1;
  std::vector<std::vector<PacketPtr>> runs(bench.feeds);
  bench.progress("filling every feed with one-block packets");
  bool ok = true;
  for (unsigned f = bench.feeds; f-- > 0 && ok;) {
    unsigned count = f == 0 ? quota - 2 : quota;
    for (unsigned i = 0; i < count && ok; ++i) ok = take_and_write(bench, runs, f, 1 + bench.below(32));
  }
  bench.run_until([&]() { return bench.writes_idle() && bench.links_idle(0); }, 100000, "the writes");
  bench.quiet_check("two blocks left in feed 0's quota");
  bench.progress("free_blocks " + std::to_string(bench.free_blocks()) + ", writing a 33-byte packet on feed 0");
  if (ok) ok = take_and_write(bench, runs, 0, 33);
  bench.run_until([&]() { return bench.writes_idle() && bench.links_idle(0); }, 1000, "the last packet");
  bench.quiet_check("full store");
  bench.progress("free_blocks " + std::to_string(bench.free_blocks()));
  expect_ready_blocks(bench, "in a store filled to its quotas");
  for (unsigned f = 0; f < bench.feeds; ++f)
    if (!runs[f].empty()) bench.drain(f, runs[f]);
  bench.run_until([&]() { return bench.idle(); }, 100000, "the store to drain");
  expect_empty(bench, "end");
  return bench.finish("last_block");
}

bool test_throughput(Bench& bench, const std::string& name) {
  bench.reset(2);
  const unsigned sizes[] = {2048, 256};
  for (unsigned length : sizes) {
    unsigned count = std::min(32u, bench.blocks / 2 / blocks_for(length) - 1);
    unsigned source = 0;
    unsigned feed = 0;

    // Prefill one run
    std::vector<PacketPtr> first, second;
    bench.take_wanted[feed] = 2 * count;
    bench.run_until([&]() { return bench.take_wanted[feed] == 0; }, 20 * count, "handles");
    while (!bench.taken[feed].empty()) {
      PacketPtr packet = bench.taken[feed].front();
      bench.taken[feed].pop_front();
      bench.assign(packet, length, source);
      auto& run = first.size() < count ? first : second;
      if (!run.empty()) bench.link(feed, run.back()->handle, packet->handle);
      run.push_back(packet);
    }
    for (const auto& packet : first) bench.write(packet);
    bench.run_until([&]() { return bench.writes_idle() && bench.links_idle(feed); }, 100000, "the prefill");
    bench.steps(32);

    // Write the second run while the first drains
    bench.write_meter[source].clear();
    bench.drain_meter[feed].clear();
    for (const auto& packet : second) bench.write(packet);
    bench.drain(feed, first);
    bench.run_until([&]() { return bench.idle(); }, 200000, "the measured runs");
    double write_rate = bench.write_meter[source].rate();
    double drain_rate = bench.drain_meter[feed].rate();
    char text[200];
    std::snprintf(text, sizeof(text), "%u-byte packets: writer %.3f bytes/cycle (%llu bytes in %llu cycles), reader %.3f "
                  "bytes/cycle (%llu bytes in %llu cycles)",
                  length, write_rate, (unsigned long long)bench.write_meter[source].bytes,
                  (unsigned long long)(bench.write_meter[source].last - bench.write_meter[source].first + 1),
                  drain_rate, (unsigned long long)bench.drain_meter[feed].bytes,
                  (unsigned long long)(bench.drain_meter[feed].last - bench.drain_meter[feed].first + 1));
    bench.progress(text);
    if (write_rate < 16.0) bench.fail("writer rate below 16 bytes a cycle for " + std::to_string(length) + "-byte packets", "throughput");
    if (drain_rate < 16.0) bench.fail("reader rate below 16 bytes a cycle for " + std::to_string(length) + "-byte packets", "throughput");

    bench.drain(feed, second);
    bench.run_until([&]() { return bench.idle(); }, 200000, "the second run");
    expect_empty(bench, std::to_string(length) + "-byte packets");
  }
  return bench.finish(name);
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  unsigned count = 0;
  unsigned gap = 0;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+count=", 7)) count = unsigned(std::strtoul(argv[i] + 7, nullptr, 0));
    if (!std::strncmp(argv[i], "+gap=", 5)) gap = unsigned(std::strtoul(argv[i] + 5, nullptr, 0));
  }
  std::printf("test %s seed %llu\n", test.c_str(), (unsigned long long)seed);
  Bench bench(seed, argc, argv);
  bool ok = false;
  if (test == "empty") ok = test_empty(bench);
  else if (test == "first_cycle") ok = test_first_cycle(bench);
  else if (test == "random") ok = test_random(bench, test, 0.5, 1.0, 0.5, 1.0, bench.feeds == 1 ? 4000 : 12000);
  else if (test == "backpressure") ok = test_random(bench, test, 0.05, 0.5, 0.05, 0.5, bench.feeds == 1 ? 1500 : 4000);
  else if (test == "links") ok = test_links(bench);
  else if (test == "one_block") ok = test_one_block(bench);
  else if (test == "early_drain") ok = test_early_drain(bench);
  else if (test == "short_runs") ok = test_short_runs(bench);
  else if (test == "reserve") ok = test_reserve(bench);
  else if (test == "sizes") ok = test_sizes(bench);
  else if (test == "reset_traffic") ok = test_reset_traffic(bench);
  else if (test == "short_reset") ok = test_short_reset(bench);
  else if (test == "link_burst") ok = test_link_burst(bench, count ? count : 32, gap);
  else if (test == "last_block") ok = test_last_block(bench);
  else if (test == "bank_conflict") ok = test_bank_conflict(bench);
  else if (test == "full_store") ok = test_full_store(bench, test, true);
  else if (test == "near_full") ok = test_full_store(bench, test, false);
  else if (test == "throughput") ok = test_throughput(bench, test);
  else std::printf("FAIL %s (unknown test)\n", test.c_str());
  return ok ? 0 : 1;
}
