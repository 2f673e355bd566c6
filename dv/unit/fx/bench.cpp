// Extraction engine unit bench

#include "bench.h"

#include <cstdio>
#include <cstdlib>

#include "Vpfh_fx_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace fxtb {

namespace {

// Write the coverage data from Verilator's exit callback too. A failed assertion
// ends the run through exit() from inside eval, which skips the Bench destructor.
void write_coverage_on_exit(void* context) {
#if VM_COVERAGE
  static_cast<VerilatedContext*>(context)->coveragep()->write();
#else
  (void)context;
#endif
}

constexpr uint64_t kWriteTimeout = 2000;
// Longest test is about 160,000 cycles, so a run past this bound is hung
constexpr uint64_t kWatchdogCycles = 2000000;

// Width of one slot_cfg_t in the packed slot_cfg port
constexpr unsigned kSlotConfigBits = 7;

void set_byte(uint32_t* words, unsigned k, uint8_t value) {
  unsigned shift = 8 * (k % 4);
  words[k / 4] = (words[k / 4] & ~(0xFFu << shift)) | (uint32_t(value) << shift);
}

uint8_t get_byte(const uint32_t* words, unsigned k) { return uint8_t(words[k / 4] >> (8 * (k % 4))); }

}  // namespace

std::vector<uint8_t> text(const std::string& characters) {
  return std::vector<uint8_t>(characters.begin(), characters.end());
}

std::string hex(const std::vector<uint8_t>& bytes) {
  std::string out;
  char buffer[4];
  for (uint8_t b : bytes) {
    std::snprintf(buffer, sizeof buffer, "%02x", b);
    if (!out.empty()) out += ' ';
    out += buffer;
  }
  return out;
}

Bench::Bench(int argc, char** argv, uint64_t seed)
    : context_(new VerilatedContext), random_(seed) {
  context_->commandArgs(argc, argv);
  top_.reset(new Vpfh_fx_tb(context_.get()));
  Verilated::addExitCb(write_coverage_on_exit, context_.get());
  top_->clk = 0;
  top_->rst_n = 0;
  top_->msg_valid = 0;
  top_->res_ready = 0;
  top_->uc_valid = 0;
  top_->jt_valid = 0;
  top_->active_bank = 0;
  set_step_limit(PFH_STEP_LIMIT_RESET);
  for (unsigned s = 0; s < kSlots; ++s) set_type_offset(s, 0);
}

Bench::~Bench() {
  Verilated::removeExitCb(write_coverage_on_exit, context_.get());
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

// Checks

void Bench::fail(const std::string& what) {
  ++errors_;
  if (errors_ <= print_limit) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  if (errors_ == print_limit + 1) std::printf("  further errors not printed\n");
}

void Bench::check(bool ok, const std::string& what) {
  if (!ok) fail(what);
}

// Clock

void Bench::step() {
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  sample();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (in_reset_) ++reset_edges_;
  if (context_->gotFinish()) fail("simulation finished early");

  // End a hung test as a failure
  if (cycle_ > kWatchdogCycles) {
    std::printf("  error at cycle %llu: cycle watchdog of %llu cycles\n", (unsigned long long)cycle_,
                (unsigned long long)kWatchdogCycles);
    std::fflush(stdout);
    write_coverage_on_exit(context_.get());
    std::exit(1);
  }

  drive_message();
  drive_write();
  top_->res_ready = (random_() % 100) < ready_percent;
}

void Bench::sample() {
  if (in_reset_) {
    // Give the first reset edge time to clear the outputs
    if (reset_edges_ > 0) {
      check(!top_->msg_ready, "msg.ready high in reset");
      check(!top_->res_valid, "res.valid high in reset");
      check(!top_->wr_done, "wr_done high in reset");
    }
    return;
  }

  // Result side first, so a message accepted now is never its own result
  if (top_->res_valid) {
    if (in_flight_.empty()) {
      fail("result with no message in flight");
    } else {
      Pending& front = in_flight_.front();
      if (!front.seen_valid) {
        front.seen_valid = true;
        front.first_valid = cycle_;
      }
      if (top_->res_ready) {
        compare(front);
        ++results;
        if (keep_completed) completed.push_back(front);
        in_flight_.pop_front();
      }
    }
  }

  // Message side
  if (cycle_ == released_at_) first_cycle_taken = top_->msg_valid && top_->msg_ready;
  if (top_->msg_valid && top_->msg_ready) {
    Pending pending;
    pending.message = current_;
    pending.expected = model_.run(current_.bytes, current_.slot, current_.bank,
                                  type_offset_[current_.slot], step_limit_);
    pending.accepted = cycle_;
    if (pending.expected.error) ++expected_errors[pending.expected.cause == PFH_CAUSE_STEP_LIMIT];
    if (pending.expected.field_error) ++expected_field_errors;
    if (pending.expected.action) ++expected_actions;
    in_flight_.push_back(pending);
    ++issued_[current_.slot][current_.bank];
    ++accepted;
    offering_ = false;
  }

  // Completion reports for bank use
  if (top_->done_valid) {
    unsigned slot = top_->done_slot;
    unsigned bank = top_->done_bank;
    ++done_[slot][bank];
    check(done_[slot][bank] <= issued_[slot][bank],
          "completion of slot " + std::to_string(slot) + " bank " + std::to_string(bank) +
              " without a message");
  }

  // CSR write completion
  if (top_->wr_done) {
    if (!writing_) {
      fail("wr_done with no write open");
    } else {
      writing_ = false;
      write_gap_ = true;
    }
  }
  if (writing_ && cycle_ - write_started_ > kWriteTimeout) {
    fail("write not done after " + std::to_string(kWriteTimeout) + " cycles");
    writing_ = false;
    write_gap_ = true;
  }
}

void Bench::drive_message() {
  if (offering_ || in_reset_) return;
  top_->msg_valid = 0;
  if (to_send_.empty()) return;
  if ((random_() % 100) >= valid_percent) return;

  current_ = to_send_.front();
  to_send_.pop_front();
  offering_ = true;

  // Fill the bytes past the message end with junk the engine must ignore
  uint32_t* data = top_->msg_data.data();
  for (unsigned k = 0; k < kMessageMax; ++k) {
    uint8_t value = k < current_.bytes.size() ? current_.bytes[k] : uint8_t(random_());
    set_byte(data, k, value);
  }
  top_->msg_valid = 1;
  top_->msg_len = uint8_t(current_.bytes.size());
  top_->msg_feed = current_.feed;
  top_->msg_ticket = current_.ticket;
  top_->msg_source = current_.source;
  top_->msg_slot = current_.slot;
  top_->msg_bank = current_.bank;
  top_->msg_seq = current_.seq;
  top_->msg_index = current_.index;
  top_->msg_time = current_.time;
  top_->msg_flags = current_.flags;
}

void Bench::drive_write() {
  if (writing_ || in_reset_) return;
  top_->uc_valid = 0;
  top_->jt_valid = 0;

  // Leave one idle cycle between writes, as the CSR does
  if (write_gap_) {
    write_gap_ = false;
    return;
  }
  if (writes_.empty()) return;

  Write write = writes_.front();
  writes_.pop_front();
  if (write.jump) {
    model_.write_jump(write.slot, write.bank, write.address, write.entry);
    top_->jt_addr = (write.bank << 11) | (write.slot << 8) | (write.address & 0xFFu);
    top_->jt_data = write.entry & 0x3FFu;
    top_->jt_valid = 1;
  } else {
    model_.write_microword(write.slot, write.bank, write.address, write.word);
    top_->uc_addr = (write.bank << 12) | (write.slot << 9) | (write.address & 0x1FFu);
    for (unsigned w = 0; w < 4; ++w) top_->uc_data[w] = write.word.word[w];
    top_->uc_valid = 1;
  }
  writing_ = true;
  write_started_ = cycle_;
}

void Bench::compare(const Pending& pending) {
  const Message& m = pending.message;
  const pfh::EngineResult& e = pending.expected;
  std::string where = "message seq " + std::to_string(m.seq) + " [" + hex(m.bytes) + "]: ";
  std::string problems;
  auto field = [&](const char* name, uint64_t seen, uint64_t expected) {
    if (seen != expected) {
      char buffer[128];
      std::snprintf(buffer, sizeof buffer, " %s %llx expected %llx;", name, (unsigned long long)seen,
                    (unsigned long long)expected);
      problems += buffer;
    }
  };

  // Result fields
  field("kind", top_->res_kind, e.error ? PFH_KIND_ERROR : PFH_KIND_MESSAGE);
  field("cause", top_->res_cause, e.error ? e.cause : 0);
  field("type", top_->res_msg_type, e.type);
  field("action", top_->res_action, e.action);
  field("field_error", top_->res_field_error, e.field_error);
  for (unsigned k = 0; k < PFH_REC_BODY_BYTES; ++k) {
    uint8_t seen = get_byte(top_->res_body.data(), k);
    if (seen != e.body[k]) {
      field(("body[" + std::to_string(k) + "]").c_str(), seen, e.body[k]);
    }
  }

  // Metadata passed through
  field("feed", top_->res_feed, m.feed);
  field("ticket", top_->res_ticket, m.ticket);
  field("source", top_->res_source, m.source);
  field("slot", top_->res_slot, m.slot);
  field("bank", top_->res_bank, m.bank);
  field("seq", top_->res_seq, m.seq);
  field("index", top_->res_index, m.index);
  field("time", top_->res_time, m.time);
  field("flags", top_->res_flags, m.flags);
  field("len", top_->res_len, m.bytes.size());

  if (problems.empty()) return;
  bool only_flag = problems.find(';') == problems.rfind(';') && problems.find("field_error") != std::string::npos;
  if (only_flag) ++flag_only;
  fail(where + problems);
  if (errors_ <= 6) dump(m);
}

void Bench::dump(const Message& m) {
  unsigned type_offset = type_offset_[m.slot];
  unsigned type = type_offset < m.bytes.size() ? m.bytes[type_offset] : 0;
  uint32_t entry = model_.jump(m.slot, m.bank, type);
  std::printf("    slot %u bank %u type offset %u step limit %u type %02x entry %03x\n", m.slot, m.bank, type_offset,
              step_limit_, type, entry);
  unsigned pc = entry & 0x1FFu;
  for (unsigned k = 0; k < 12; ++k) {
    const pfh::Microword& word = model_.microword(m.slot, m.bank, pc + k);
    std::printf("    pc %3u %s\n", (pc + k) & 0x1FFu, describe(word).c_str());
    if (word.field(PFH_UW_SEQ_OP, 2) == PFH_SEQ_END || word.field(PFH_UW_SEQ_OP, 2) == PFH_SEQ_JUMP) break;
  }
}

std::string describe(const pfh::Microword& word) {
  static const char* ops[] = {"next", "end", "branch", "jump"};
  static const char* advances[] = {"none", "bytes", "fields", "conv"};
  static const char* converters[] = {"none", "ascii", "varint", "binary"};
  std::string out;
  char buffer[160];
  for (unsigned k = 0; k < 4; ++k) {
    unsigned lsb = PFH_UW_SLOT_LSB(k);
    std::snprintf(buffer, sizeof buffer, "s%u{dest %u w %u %s%s%s off %u} ", k,
                  unsigned(word.field(lsb + PFH_UW_SLOT_DEST, 6)), unsigned(word.field(lsb + PFH_UW_SLOT_WIDTH, 3)) + 1,
                  word.field(lsb + PFH_UW_SLOT_BIG_ENDIAN, 1) ? "be " : "",
                  word.field(lsb + PFH_UW_SLOT_SIGN, 1) ? "signed " : "",
                  word.field(lsb + PFH_UW_SLOT_FIELD_MODE, 1) ? "field" : "byte",
                  unsigned(word.field(lsb + PFH_UW_SLOT_OFFSET, 6)));
    out += buffer;
  }
  unsigned c = PFH_UW_CONV_LSB;
  std::snprintf(buffer, sizeof buffer, "conv{%s dest %u scale %u len %u off %u %s} ",
                converters[word.field(c + PFH_UW_CONV_OP, 2)], unsigned(word.field(c + PFH_UW_CONV_DEST, 6)),
                unsigned(word.field(c + PFH_UW_CONV_SCALE, 5)), unsigned(word.field(c + PFH_UW_CONV_LEN, 5)),
                unsigned(word.field(c + PFH_UW_CONV_OFFSET, 6)),
                word.field(c + PFH_UW_CONV_FIELD_MODE, 1) ? "field" : "byte");
  out += buffer;
  std::snprintf(buffer, sizeof buffer, "%s cond %u cmp %u imm %u target %u adv %s %u",
                ops[word.field(PFH_UW_SEQ_OP, 2)], unsigned(word.field(PFH_UW_COND, 2)),
                unsigned(word.field(PFH_UW_CMP_SLOT, 2)), unsigned(word.field(PFH_UW_IMM, 8)),
                unsigned(word.field(PFH_UW_TARGET, 9)), advances[word.field(PFH_UW_ADV_KIND, 2)],
                unsigned(word.field(PFH_UW_ADV_AMOUNT, 6)));
  out += buffer;
  return out;
}

// Reset

void Bench::reset(unsigned cycles) {
  in_reset_ = true;
  reset_edges_ = 0;
  top_->rst_n = 0;
  top_->msg_valid = 0;
  top_->uc_valid = 0;
  top_->jt_valid = 0;
  offering_ = false;
  writing_ = false;
  write_gap_ = false;
  in_flight_.clear();
  for (unsigned s = 0; s < kSlots; ++s) {
    for (unsigned b = 0; b < kBanks; ++b) issued_[s][b] = done_[s][b] = 0;
  }
  for (unsigned i = 0; i < cycles; ++i) step();

  // Release reset and offer any queued message and write in the very next cycle
  in_reset_ = false;
  top_->rst_n = 1;
  released_at_ = cycle_;
  unsigned saved = valid_percent;
  valid_percent = 100;
  drive_message();
  drive_write();
  valid_percent = saved;
}

void Bench::reset_in_traffic(unsigned cycles) {
  if (offering_) std::printf("  message seq %llu on the bus is dropped by reset\n", (unsigned long long)current_.seq);
  std::printf("  reset with %zu results in flight\n", in_flight_.size());
  reset(cycles);
}

// Configuration

void Bench::set_type_offset(unsigned slot, unsigned offset) {
  type_offset_[slot] = offset & 0x7Fu;
  uint64_t flat = 0;
  for (unsigned s = 0; s < kSlots; ++s) flat |= uint64_t(type_offset_[s]) << (kSlotConfigBits * s);
  top_->slot_cfg = flat;
}

void Bench::set_step_limit(unsigned limit) {
  step_limit_ = limit & 0xFFu;
  top_->step_limit = step_limit_;
}

void Bench::set_active_bank(unsigned slot, unsigned bank) {
  active_bank_ = (active_bank_ & ~(1u << slot)) | ((bank & 1u) << slot);
  top_->active_bank = active_bank_;
}

// Microcode

bool Bench::write_sync(const Write& write) {
  writes_.push_back(write);
  uint64_t start = cycle_;
  while (!writes_.empty() || writing_ || write_gap_) {
    step();
    if (cycle_ - start > 4 * kWriteTimeout) {
      fail("microcode write queue stuck");
      writes_.clear();
      return false;
    }
  }
  return true;
}

void Bench::write_microword(unsigned slot, unsigned bank, unsigned pc, const pfh::Microword& word) {
  Write write;
  write.slot = slot;
  write.bank = bank;
  write.address = pc & 0x1FFu;
  write.word = word;
  write_sync(write);
}

void Bench::write_jump(unsigned slot, unsigned bank, unsigned type, uint32_t entry) {
  Write write;
  write.jump = true;
  write.slot = slot;
  write.bank = bank;
  write.address = type & 0xFFu;
  write.entry = entry;
  write_sync(write);
}

unsigned Bench::load(unsigned slot, unsigned bank, unsigned pc, const std::vector<pfh::Microword>& program) {
  for (const pfh::Microword& word : program) write_microword(slot, bank, pc++, word);
  return pc & 0x1FFu;
}

void Bench::jump_all(unsigned slot, unsigned bank, uint32_t entry) {
  for (unsigned t = 0; t < PFH_JT_ENTRIES; ++t) write_jump(slot, bank, t, entry);
}

void Bench::clear_bank(unsigned slot, unsigned bank) {
  pfh::Microword zero;
  for (unsigned pc = 0; pc < PFH_UC_WORDS; ++pc) write_microword(slot, bank, pc, zero);
  jump_all(slot, bank, 0);
}

void Bench::clear_all() {
  for (unsigned s = 0; s < kSlots; ++s) {
    for (unsigned b = 0; b < kBanks; ++b) clear_bank(s, b);
  }
}

// Traffic

Message Bench::make_message(std::vector<uint8_t> bytes, unsigned slot, unsigned bank) {
  Message m;
  m.bytes = std::move(bytes);
  m.feed = random_() & 3u;
  m.ticket = random_() & 0xFFu;
  m.source = random_() & 0xFu;
  m.slot = slot;
  m.bank = bank;
  m.seq = random_();
  m.index = random_() & 0xFFFFu;
  m.time = random_();
  m.flags = random_() & 0xFFu;
  return m;
}

bool Bench::drain(uint64_t timeout) {
  uint64_t start = cycle_;
  while (!to_send_.empty() || offering_ || !in_flight_.empty() || !writes_.empty() || writing_) {
    step();
    if (cycle_ - start > timeout) {
      fail("drain timed out with " + std::to_string(in_flight_.size()) + " results in flight and " +
           std::to_string(to_send_.size()) + " messages unsent");
      return false;
    }
  }

  // Every accepted message reports its completion
  for (unsigned i = 0; i < 32; ++i) step();
  for (unsigned s = 0; s < kSlots; ++s) {
    for (unsigned b = 0; b < kBanks; ++b) {
      check(done_[s][b] == issued_[s][b],
            "slot " + std::to_string(s) + " bank " + std::to_string(b) + " completed " +
                std::to_string(done_[s][b]) + " of " + std::to_string(issued_[s][b]) + " messages");
    }
  }
  return true;
}

}  // namespace fxtb
