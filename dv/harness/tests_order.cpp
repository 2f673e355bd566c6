// Multi-engine ordering tests

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>

#include "bench.h"
#include "frame_parse.h"
#include "tests.h"

#ifndef PFH_WITHOUT_MODEL
#include "pfh_model.h"
#endif

extern "C" {
#include "pfh_regs.h"
}

void expect_model_reaches(Bench &bench, const std::function<bool(const Record &)> &match, const std::string &what);

namespace {

uint64_t order_param(Bench &bench, const std::string &name) {
  auto found = bench.case_params.find(name);
  if (found == bench.case_params.end()) {
    bench.fail("case parameter " + name + " is missing");
    return 0;
  }
  return strtoull(found->second.c_str(), nullptr, 0);
}

// Raise every action code of a program, so that its records show which bank ran them
MicroProgram with_actions_raised(MicroProgram program, uint32_t amount) {
  for (auto &word : program.words) {
    bool writes_action = microword_get(word, PFH_UW_SEQ_OP, 2) != PFH_SEQ_BRANCH &&
                         (microword_get(word, PFH_UW_COND, 2) & PFH_COND_WRITE_ACTION);
    if (writes_action) microword_put(word, PFH_UW_IMM, 8, microword_get(word, PFH_UW_IMM, 8) + amount);
  }
  return program;
}

// Write a program into a slot's shadow bank, returning the refused writes
unsigned write_shadow(Bench &bench, unsigned slot, const MicroProgram &program) {
  unsigned refused = 0;
  for (uint32_t p = 0; p < program.words.size(); ++p)
    for (uint32_t w = 0; w < 4; ++w)
      refused += bench.write(PFH_REG_UC(slot, p, w), program.words[p][w]) != PFH_RESP_OKAY;
  for (auto &entry : program.jump_table)
    refused += bench.write(PFH_REG_JT(slot, entry.first), PFH_JT_ENTRY(entry.second)) != PFH_RESP_OKAY;
  return refused;
}

// Count the places where a message needs far fewer microwords than the one before it on its feed
std::map<unsigned, unsigned> overtaking_pairs(Bench &bench, const MicroProgram &program) {
  std::map<unsigned, unsigned> pairs;
#ifdef PFH_WITHOUT_MODEL
  bench.fail("the reference model was not built into this testbench, so the microcode was not run");
  (void)program;
#else
  pfh::Engine engine;
  for (uint32_t pc = 0; pc < program.words.size(); ++pc) {
    pfh::Microword word;
    std::copy(program.words[pc].begin(), program.words[pc].end(), word.word.begin());
    engine.write_microword(0, 0, pc, word);
  }
  for (auto &entry : program.jump_table) engine.write_jump(0, 0, entry.first, PFH_JT_ENTRY(entry.second));
  const FeedFormat *format = find_format("le32");
  std::map<unsigned, unsigned> shortest, longest;
  for (auto &line : bench.case_lines) {
    if (line.first % 2) continue;
    unsigned feed = line.first / 2;
    unsigned previous = 0;
    for (auto &frame : line.second) {
      ParsedFrame parsed = parse_frame(frame.bytes);
      std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                   frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
      PayloadView view = view_payload(*format, payload);
      for (size_t i = 0; i < view.message_offset.size(); ++i) {
        std::vector<uint8_t> message(payload.begin() + view.message_offset[i],
                                     payload.begin() + view.message_offset[i] + view.message_length[i]);
        unsigned steps = engine.run(message, 0, 0, program.type_offset, PFH_STEP_LIMIT_RESET).steps;
        if (previous >= steps + 10) ++pairs[feed];
        shortest[feed] = shortest.count(feed) ? std::min(shortest[feed], steps) : steps;
        longest[feed] = std::max(longest[feed], steps);
        previous = steps;
      }
    }
  }
  for (auto &entry : pairs)
    printf("  feed %u: programs of %u to %u microwords, %u messages at least 10 shorter than the one before\n",
           entry.first, shortest[entry.first], longest[entry.first], entry.second);
#endif
  return pairs;
}

void read_every_counter(Bench &bench) {
  for (unsigned source = 0; source < bench.shape.lines; ++source)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(source, k));
  for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, k));
  for (unsigned feed = 0; feed < bench.shape.feeds; ++feed)
    for (unsigned k = 0; k < PFH_CNT_KINDS; ++k) bench.read64(PFH_REG_FEED_CNT_LO(feed, k));
}

}  // namespace

// Programs of 1 to 35 microwords on four feeds, with a bank swap on one busy feed
void test_engine_order(Bench &bench) {
  bench.reset();
  if (!bench.load_case("engine_order")) return;
  bench.note("configuring");
  if (!bench.standard_setup()) return;

  // Put the long programs in front of every feed
  MicroProgram program;
  std::string error;
  if (!assemble_microcode(bench.source_root + "/dv/tests/cases/le32_long.uc", program, error)) {
    bench.fail(error);
    return;
  }
  std::map<unsigned, unsigned> pairs = overtaking_pairs(bench, program);
  for (auto &feed : bench.feeds)
    if (pairs[feed.first] == 0) bench.fail("feed " + std::to_string(feed.first) + " has no short message after a long one");
  bench.note("loading le32_long into every slot");
  uint32_t slots = 0;
  unsigned refused = 0;
  for (auto &feed : bench.feeds) {
    refused += write_shadow(bench, feed.first, program);
    refused += bench.write(PFH_REG_SLOT_CFG(feed.first), program.type_offset) != PFH_RESP_OKAY;
    slots |= 1u << feed.first;
  }
  refused += bench.write(PFH_REG_BANK_SWAP, slots) != PFH_RESP_OKAY;

  // Stage the raised action codes for the swapped feed
  unsigned swap_feed = unsigned(order_param(bench, "swap_feed"));
  unsigned swap_packet = unsigned(order_param(bench, "swap_packet"));
  uint64_t swap_unit = order_param(bench, "swap_unit");
  refused += write_shadow(bench, swap_feed, with_actions_raised(program, 0x10));
  if (refused) bench.fail(std::to_string(refused) + " microcode writes refused before traffic");
  uint32_t active_before = bench.read(PFH_REG_BANK_ACTIVE);

  // Send all four feeds on both lines under random output backpressure
  bench.sink_ready = 0.5;
  std::map<unsigned, MacSettings> settings;
  for (auto &line : bench.case_lines) {
    MacSettings mac;
    mac.gbps = 25.0;
    if (line.first % 2) mac.skew_cycles = 100;
    settings[line.first] = mac;
  }
  bench.note("sending frames with m_rec_tready high half the time");
  bench.start_lines(settings);

  // Swap in the pause of the swapped feed, once both of its lines have sent the packet before it
  auto sent = [&](unsigned line) {
    for (auto &frame : bench.log.frames)
      if (frame.line == line && frame.number + 1 == swap_packet) return true;
    return false;
  };
  unsigned line_a = 2 * swap_feed, line_b = line_a + 1;
  bench.run_until([&] { return sent(line_a) && sent(line_b); }, 400000, "the packets before the swap");
  bench.run(300);
  uint64_t swap_cycle = bench.cycle();
  unsigned response = bench.write(PFH_REG_BANK_SWAP, 1u << swap_feed);
  printf("  slot %u swapped at cycle %" PRIu64 ", response %u, before unit %" PRIu64 "\n", swap_feed, swap_cycle,
         response, swap_unit);
  if (response != PFH_RESP_OKAY) bench.fail("BANK_SWAP of the idle shadow bank refused");
  uint32_t active_after = bench.read(PFH_REG_BANK_ACTIVE);
  if (((active_before ^ active_after) >> swap_feed & 1) == 0) bench.fail("BANK_ACTIVE did not change at the swap");

  uint64_t start = bench.cycle();
  bench.run_until([&] { return bench.idle_inputs(); }, 2000000, "the lines to finish");
  printf("  lines finished after %" PRIu64 " more cycles, %zu records so far\n", bench.cycle() - start,
         bench.records.size());
  bench.drain(2000, 400000);

  // Keep the swap clear of the decision slack of the packets around it
  for (auto &frame : bench.log.frames)
    if ((frame.line == line_a || frame.line == line_b) && frame.number >= swap_packet &&
        frame.beat_cycles.front() < swap_cycle + 128)
      bench.fail("line " + std::to_string(frame.line) + " packet " + std::to_string(frame.number) +
                 " began within 128 cycles of the swap");

  // Every message of the swapped feed runs from the bank of its packet
  unsigned old_bank = 0, new_bank = 0, wrong = 0;
  for (auto &record : bench.records) {
    if (record.kind() != PFH_KIND_MESSAGE || record.feed() != swap_feed) continue;
    bool raised = record.action() >= 0x30;
    (raised ? new_bank : old_bank)++;
    if (raised != (record.sequence() >= swap_unit) && wrong++ < 5)
      bench.fail("message of unit " + std::to_string(record.sequence()) + " ran from the wrong bank: " +
                 record.describe());
  }
  printf("  feed %u: %u records from the old bank, %u from the new bank\n", swap_feed, old_bank, new_bank);

  bench.note("reading counters");
  read_every_counter(bench);
  bench.note("checking invariants");
  bench.check_invariants();
  bench.check_next_seq_coverage();
  bench.check_store_balance();
  bench.note("comparing with the model");
  bench.compare_with_model();
  bench.note("checking matches against tshark");
  bench.check_match_with_tshark();
  expect_model_reaches(
      bench,
      [&](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.feed() == swap_feed && r.action() >= 0x30; },
      "record of the swapped feed from the raised program");
  expect_model_reaches(
      bench, [](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.action() == 0x22; },
      "record of an add that took the long branch");
  expect_model_reaches(
      bench, [](const Record &r) { return r.kind() == PFH_KIND_MESSAGE && r.action() == 0x21; },
      "record of an add that took the short path");
}
