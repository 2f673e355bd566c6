// Extraction engine unit bench

#ifndef PFH_FX_BENCH_H
#define PFH_FX_BENCH_H

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "pfh_model.h"

class VerilatedContext;
class Vpfh_fx_tb;

namespace fxtb {

constexpr unsigned kMessageMax = 128;
constexpr unsigned kSlots = PFH_PROTO_SLOTS;
constexpr unsigned kBanks = 2;

// Message and the metadata the framer attaches to it
struct Message {
  std::vector<uint8_t> bytes;
  unsigned feed = 0;
  unsigned ticket = 0;
  unsigned source = 0;
  unsigned slot = 0;
  unsigned bank = 0;
  uint64_t seq = 0;
  unsigned index = 0;
  uint64_t time = 0;
  unsigned flags = 0;
};

// Message in flight with the model's verdict
struct Pending {
  Message message;
  pfh::EngineResult expected;
  uint64_t accepted = 0;
  uint64_t first_valid = 0;
  bool seen_valid = false;
};

// Shadow-bank write as the CSR issues it
struct Write {
  bool jump = false;
  unsigned slot = 0;
  unsigned bank = 0;
  unsigned address = 0;  // pc or type
  pfh::Microword word;
  uint32_t entry = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed);
  ~Bench();

  std::mt19937_64& random() { return random_; }
  uint64_t cycle() const { return cycle_; }
  unsigned errors() const { return errors_; }
  pfh::Engine& model() { return model_; }

  // Checks
  void fail(const std::string& what);
  void check(bool ok, const std::string& what);

  // Clock and reset
  void step();
  void reset(unsigned cycles = 4);
  void reset_in_traffic(unsigned cycles);

  // Configuration, applied while the engine is idle
  void set_type_offset(unsigned slot, unsigned offset);
  void set_step_limit(unsigned limit);
  void set_active_bank(unsigned slot, unsigned bank);
  unsigned type_offset(unsigned slot) const { return type_offset_[slot]; }
  unsigned step_limit() const { return step_limit_; }

  // Microcode, written to the block and the model
  void write_microword(unsigned slot, unsigned bank, unsigned pc, const pfh::Microword& word);
  void write_jump(unsigned slot, unsigned bank, unsigned type, uint32_t entry);
  unsigned load(unsigned slot, unsigned bank, unsigned pc, const std::vector<pfh::Microword>& program);
  void jump_all(unsigned slot, unsigned bank, uint32_t entry);
  void clear_bank(unsigned slot, unsigned bank);
  void clear_all();

  // Queue a write to go out alongside traffic
  void queue_write(const Write& write) { writes_.push_back(write); }

  // Traffic
  void send(const Message& message) { to_send_.push_back(message); }
  bool drain(uint64_t timeout = 200000);
  Message make_message(std::vector<uint8_t> bytes, unsigned slot = 0, unsigned bank = 0);

  // Traffic shape, as percentages
  unsigned valid_percent = 100;
  unsigned ready_percent = 100;

  // Filled for performance checks
  std::vector<Pending> completed;
  bool keep_completed = false;
  uint64_t results = 0;
  uint64_t accepted = 0;
  unsigned print_limit = 12;

  // Mismatches where only the field-error flag differs
  unsigned flag_only = 0;

  // Expected outcomes seen, to show what a test reached
  unsigned expected_errors[2] = {};  // unknown type, step limit
  unsigned expected_field_errors = 0;
  unsigned expected_actions = 0;

  // Message taken in the first cycle after the last reset
  bool first_cycle_taken = false;

  // Message on the bus
  bool offering() const { return offering_; }

 private:
  void drive_message();
  void drive_write();
  void sample();
  void compare(const Pending& pending);
  void dump(const Message& message);
  bool write_sync(const Write& write);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpfh_fx_tb> top_;
  std::mt19937_64 random_;
  pfh::Engine model_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  unsigned type_offset_[kSlots] = {};
  unsigned step_limit_ = PFH_STEP_LIMIT_RESET;
  unsigned active_bank_ = 0;

  std::deque<Message> to_send_;
  std::deque<Pending> in_flight_;
  Message current_;
  bool offering_ = false;
  bool in_reset_ = false;
  unsigned reset_edges_ = 0;
  uint64_t released_at_ = 0;
  bool hold_traffic_ = false;

  std::deque<Write> writes_;
  bool writing_ = false;
  bool write_gap_ = false;
  uint64_t write_started_ = 0;

  unsigned issued_[kSlots][kBanks] = {};
  unsigned done_[kSlots][kBanks] = {};
};

// Microword fields in readable form
std::string describe(const pfh::Microword& word);

// Message byte helpers
std::vector<uint8_t> text(const std::string& characters);
std::string hex(const std::vector<uint8_t>& bytes);

}  // namespace fxtb

#endif
