// Reorder store unit bench

#ifndef PFH_STORE_BENCH_H
#define PFH_STORE_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

class VerilatedContext;
class Vpfh_store_tb;

namespace storetb {

constexpr unsigned kBeatBytes = 16;
constexpr unsigned kBlockBytes = 64;
constexpr unsigned kDescBytes = 32;
constexpr unsigned kMaxLength = 2048;

unsigned blocks_for(unsigned length);

// Stored packet as the reference sees it
struct Packet {
  unsigned feed = 0;
  unsigned handle = 0;
  unsigned length = 0;
  unsigned blocks = 1;
  uint64_t seq = 0;
  uint64_t time = 0;
  unsigned first_idx = 0;
  unsigned last_idx = 0;
  unsigned src = 0;
  unsigned flags = 0;
  uint32_t count = 0;
  std::vector<uint8_t> payload;
  unsigned source = 0;
  bool assigned = false;
  bool started = false;
  bool written = false;
  bool settled = false;
  bool returned = false;
};
using PacketPtr = std::shared_ptr<Packet>;

// Accepted beats of one port, for throughput
struct Meter {
  bool any = false;
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t bytes = 0;
  uint64_t beats = 0;
  void clear() { *this = Meter(); }
  void add(uint64_t cycle, unsigned nbytes);
  double rate() const;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv);
  ~Bench();

  const unsigned sources;
  const unsigned feeds;
  const unsigned blocks;
  const unsigned banks;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  unsigned errors = 0;
  unsigned print_limit = 12;
  bool trace = false;
  std::map<std::string, unsigned> kinds;

  // Stimulus knobs
  std::vector<double> write_valid_prob;
  std::vector<double> drain_ready_prob;
  unsigned link_gap = 0;

  // Handle supply: tests ask for handles and collect them from taken
  std::vector<unsigned> take_wanted;
  std::vector<std::deque<PacketPtr>> taken;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  unsigned below(unsigned n) { return n ? unsigned(rng() % n) : 0; }

  void assign(const PacketPtr& packet, unsigned length, unsigned source);
  void write(const PacketPtr& packet);
  void link(unsigned feed, unsigned from, unsigned to);
  void drain(unsigned feed, const std::vector<PacketPtr>& run);
  PacketPtr claim(unsigned feed);
  void peek();

  void step();
  void steps(uint64_t count);
  void reset(unsigned cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  bool writes_idle() const;
  bool links_idle(unsigned feed) const;
  bool feed_idle(unsigned feed) const;
  bool idle() const;
  unsigned live_packets() const { return live_count; }
  unsigned committed_blocks(unsigned feed) const { return committed[feed]; }
  unsigned free_blocks() const;
  void quiet_check(const std::string& where);
  bool handle_valid(unsigned feed) const;
  unsigned offered_handle(unsigned feed) const;
  bool write_ready(unsigned source) const;
  bool start_ready(unsigned feed) const;

  // Transfers of the last cycle
  bool took_last(unsigned feed) const { return took[feed]; }
  bool wrote_last(unsigned source) const { return wrote[source]; }
  bool started_last(unsigned feed) const { return started[feed]; }

  void fail(const std::string& message, const std::string& kind);
  void progress(const std::string& message) const;
  bool finish(const std::string& test);

  std::vector<Meter> write_meter;
  std::vector<Meter> drain_meter;
  uint64_t accepted_starts = 0;
  uint64_t drained_packets = 0;
  uint64_t written_packets = 0;
  uint64_t handbacks = 0;

 private:
  struct Writer {
    std::deque<PacketPtr> queue;
    bool valid = false;
    unsigned beat = 0;
    uint64_t junk[6] = {};
  };
  struct Run {
    std::vector<PacketPtr> packets;
  };
  struct Reader {
    std::deque<Run> starts;
    std::deque<PacketPtr> expected;
    unsigned beat = 0;
    std::deque<PacketPtr> handback;
    bool prev_valid = false;
    bool prev_ready = false;
    std::vector<uint64_t> prev_fields;
  };
  std::vector<unsigned> link_wait;
  struct Supply {
    bool prev_valid = false;
    bool prev_take = false;
    unsigned prev_handle = 0;
  };

  void drive();
  void sample();
  void apply();
  void check_reset_outputs();
  void clear_reference();
  void release(const PacketPtr& packet);
  std::vector<uint64_t> drain_fields(unsigned feed) const;
  void check_beat(unsigned feed);

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpfh_store_tb> top;
  bool in_reset = false;
  unsigned reset_cycle = 0;

  std::vector<Writer> writers;
  std::vector<Reader> readers;
  std::vector<Supply> supply;
  std::vector<std::deque<std::pair<unsigned, unsigned>>> links;

  // Reference state
  std::vector<PacketPtr> owner;
  std::vector<int> next;
  std::vector<unsigned> committed;
  unsigned live_count = 0;
  unsigned extras_high = 0;
  unsigned extras_low = 0;

  // Transfers seen at the sample point
  std::vector<bool> took;
  std::vector<unsigned> took_handle;
  std::vector<bool> wrote;
  std::vector<bool> started;
  std::vector<bool> linked;
  std::vector<PacketPtr> claims;
  std::vector<PacketPtr> returning;
};

}  // namespace storetb

#endif
