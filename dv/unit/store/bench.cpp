// Reorder store unit bench

#include "bench.h"

#include <cstdio>
#include <algorithm>
#include <cstring>
#include <sstream>
#include <type_traits>

#include "Vpfh_store_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace storetb {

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

constexpr unsigned kBlkW = 12;
constexpr unsigned kNbW = 5;
constexpr unsigned kQuotaW = 13;
constexpr unsigned kDataW = 128;

// Read and write bit fields of ports of any width
template <class T>
std::enable_if_t<std::is_integral<T>::value, uint64_t> get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t value = uint64_t(port) >> lsb;
  return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned offset = bit % 32;
    unsigned take = std::min(32 - offset, width - done);
    uint64_t chunk = (uint64_t(port[bit / 32]) >> offset) & ((uint64_t(1) << take) - 1);
    value |= chunk << done;
    done += take;
  }
  return value;
}

template <class T>
std::enable_if_t<std::is_integral<T>::value> put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
  uint64_t word = uint64_t(port);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  port = T(word);
}

template <std::size_t N>
void put_bits(VlWide<N>& port, unsigned lsb, unsigned width, uint64_t value) {
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned offset = bit % 32;
    unsigned take = std::min(32 - offset, width - done);
    uint32_t mask = take == 32 ? 0xffffffffu : ((1u << take) - 1) << offset;
    uint32_t chunk = uint32_t((value >> done) << offset) & mask;
    port[bit / 32] = (port[bit / 32] & ~mask) | chunk;
    done += take;
  }
}

template <class T>
bool get_bit(const T& port, unsigned index) {
  return get_bits(port, index, 1) != 0;
}

template <class T>
void put_bit(T& port, unsigned index, bool value) {
  put_bits(port, index, 1, value ? 1 : 0);
}

unsigned beats_of(unsigned length) { return (length + kBeatBytes - 1) / kBeatBytes; }

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

unsigned blocks_for(unsigned length) { return (kDescBytes + length + kBlockBytes - 1) / kBlockBytes; }

void Meter::add(uint64_t cycle, unsigned nbytes) {
  if (!any) first = cycle;
  any = true;
  last = cycle;
  bytes += nbytes;
  beats += 1;
}

double Meter::rate() const { return any ? double(bytes) / double(last - first + 1) : 0.0; }

Bench::Bench(uint64_t seed, int argc, char** argv)
    : sources(PFH_SOURCES),
      feeds(PFH_FEEDS),
      blocks(PFH_BLOCKS),
      banks(PFH_BANKS),
      rng(seed),
      context(new VerilatedContext) {
  context->commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i)
    if (!std::strcmp(argv[i], "+trace")) trace = true;
  top.reset(new Vpfh_store_tb(context.get()));
  Verilated::addExitCb(write_coverage_on_exit, context.get());
  write_valid_prob.assign(sources, 1.0);
  drain_ready_prob.assign(feeds, 1.0);
  take_wanted.assign(feeds, 0);
  taken.resize(feeds);
  write_meter.resize(sources);
  drain_meter.resize(feeds);
  writers.resize(sources);
  readers.resize(feeds);
  supply.resize(feeds);
  links.resize(feeds);
  owner.resize(blocks);
  next.assign(blocks, -1);
  committed.assign(feeds, 0);
  took.assign(feeds, false);
  took_handle.assign(feeds, 0);
  wrote.assign(sources, false);
  started.assign(feeds, false);
  linked.assign(feeds, false);
  claims.resize(feeds);
  link_wait.assign(feeds, 0);
  std::printf("bench: %u sources, %u feeds, %u blocks in %u banks, seed %llu\n", sources, feeds, blocks, banks,
              (unsigned long long)seed);
}

Bench::~Bench() {
  Verilated::removeExitCb(write_coverage_on_exit, context.get());
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
}

void Bench::fail(const std::string& message, const std::string& kind) {
  ++errors;
  ++kinds[kind];
  if (kinds[kind] <= print_limit)
    std::printf("ERROR %s cycle %llu: %s\n", kind.c_str(), (unsigned long long)cycle, message.c_str());
  if (kinds[kind] == print_limit + 1) std::printf("ERROR %s further errors of this kind are not printed\n", kind.c_str());
}

void Bench::progress(const std::string& message) const {
  std::printf("cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
  std::fflush(stdout);
}

bool Bench::finish(const std::string& test) {
  if (errors == 0) {
    std::printf("PASS %s\n", test.c_str());
    return true;
  }
  std::string list;
  for (const auto& entry : kinds) list += (list.empty() ? "" : ",") + entry.first;
  std::printf("FAIL %s %s (%u errors)\n", test.c_str(), list.c_str(), errors);
  for (const auto& entry : kinds) std::printf("errors of kind %s: %u\n", entry.first.c_str(), entry.second);
  return false;
}

void Bench::assign(const PacketPtr& packet, unsigned length, unsigned source) {
  packet->length = length;
  packet->blocks = blocks_for(length);
  packet->seq = rng();
  packet->time = rng();
  packet->first_idx = unsigned(rng() & 0xffff);
  packet->last_idx = unsigned(rng() & 0xffff);
  packet->src = unsigned(rng() & 0xf);
  packet->flags = unsigned(rng() & 0xff);
  packet->count = uint32_t(rng());
  packet->source = source;
  packet->payload.resize(length);
  for (auto& byte : packet->payload) byte = uint8_t(rng());
  packet->assigned = true;
  committed[packet->feed] += packet->blocks - 1;
}

void Bench::write(const PacketPtr& packet) { writers[packet->source].queue.push_back(packet); }

void Bench::link(unsigned feed, unsigned from, unsigned to) { links[feed].emplace_back(from, to); }

void Bench::drain(unsigned feed, const std::vector<PacketPtr>& run) {
  readers[feed].starts.push_back(Run{run});
}

PacketPtr Bench::claim(unsigned feed) {
  auto packet = std::make_shared<Packet>();
  packet->feed = feed;
  packet->handle = offered_handle(feed);
  claims[feed] = packet;
  take_wanted[feed] += 1;
  return packet;
}

bool Bench::writes_idle() const {
  for (const auto& writer : writers)
    if (!writer.queue.empty()) return false;
  return true;
}

bool Bench::links_idle(unsigned feed) const { return links[feed].empty(); }

bool Bench::feed_idle(unsigned feed) const {
  const Reader& reader = readers[feed];
  return reader.starts.empty() && reader.expected.empty() && reader.handback.empty() && links[feed].empty();
}

bool Bench::idle() const {
  if (!writes_idle()) return false;
  for (unsigned f = 0; f < feeds; ++f)
    if (!feed_idle(f) || take_wanted[f]) return false;
  return true;
}

unsigned Bench::free_blocks() const { return unsigned(top->free_blocks); }
bool Bench::handle_valid(unsigned feed) const { return get_bit(top->handle_valid, feed); }
unsigned Bench::offered_handle(unsigned feed) const { return unsigned(get_bits(top->handle, feed * kBlkW, kBlkW)); }
bool Bench::write_ready(unsigned source) const { return get_bit(top->wr_ready, source); }
bool Bench::start_ready(unsigned feed) const { return get_bit(top->start_ready, feed); }

void Bench::peek() {
  top->rst_n = in_reset ? 0 : 1;
  top->clk = 0;
  top->eval();
}

void Bench::drive() {
  top->rst_n = in_reset ? 0 : 1;

  // Drive writer beats
  for (unsigned s = 0; s < sources; ++s) {
    Writer& writer = writers[s];
    if (!writer.valid && !writer.queue.empty() && !in_reset && uniform() < write_valid_prob[s]) {
      writer.valid = true;
      for (auto& word : writer.junk) word = rng();
    }
    put_bit(top->wr_valid, s, writer.valid);
    put_bit(top->wr_error, s, false);
    if (!writer.valid) continue;
    const Packet& packet = *writer.queue.front();
    unsigned count = beats_of(packet.length);
    unsigned beat = writer.beat;
    unsigned nbytes = beat + 1 == count ? packet.length - beat * kBeatBytes : kBeatBytes;
    for (unsigned k = 0; k < kBeatBytes; ++k) {
      uint8_t byte = k < nbytes ? packet.payload[beat * kBeatBytes + k] : uint8_t(writer.junk[k / 8] >> (8 * (k % 8)));
      put_bits(top->wr_data, s * kDataW + 8 * k, 8, byte);
    }
    put_bits(top->wr_nbytes, s * kNbW, kNbW, nbytes);
    put_bit(top->wr_first, s, beat == 0);
    put_bit(top->wr_last, s, beat + 1 == count);
    bool first = beat == 0;
    put_bits(top->wr_handle, s * kBlkW, kBlkW, first ? packet.handle : writer.junk[2]);
    put_bits(top->wr_seq, s * 64, 64, first ? packet.seq : writer.junk[3]);
    put_bits(top->wr_time, s * 64, 64, first ? packet.time : writer.junk[4]);
    put_bits(top->wr_first_idx, s * 16, 16, first ? packet.first_idx : writer.junk[5]);
    put_bits(top->wr_last_idx, s * 16, 16, first ? packet.last_idx : writer.junk[5] >> 16);
    put_bits(top->wr_pay_len, s * 12, 12, first ? packet.length : writer.junk[5] >> 32);
    put_bits(top->wr_src, s * 4, 4, first ? packet.src : writer.junk[5] >> 44);
    put_bits(top->wr_flags, s * 8, 8, first ? packet.flags : writer.junk[5] >> 48);
    put_bits(top->wr_count, s * 32, 32, first ? packet.count : writer.junk[2] >> 16);
  }

  // Drive handle takes, links and drain starts
  for (unsigned f = 0; f < feeds; ++f) {
    put_bit(top->handle_take, f, !in_reset && take_wanted[f] > 0 && get_bit(top->handle_valid, f));
    bool link = !in_reset && !links[f].empty() && link_wait[f] == 0;
    if (link_wait[f]) --link_wait[f];
    put_bit(top->link_valid, f, link);
    if (link) {
      put_bits(top->link_from, f * kBlkW, kBlkW, links[f].front().first);
      put_bits(top->link_to, f * kBlkW, kBlkW, links[f].front().second);
    }
    Reader& reader = readers[f];
    bool start = !in_reset && !reader.starts.empty();
    put_bit(top->start_valid, f, start);
    if (start) {
      put_bits(top->start_head, f * kBlkW, kBlkW, reader.starts.front().packets.front()->handle);
      put_bits(top->start_tail, f * kBlkW, kBlkW, reader.starts.front().packets.back()->handle);
    }
    put_bit(top->dr_ready, f, !in_reset && uniform() < drain_ready_prob[f]);
  }
}

std::vector<uint64_t> Bench::drain_fields(unsigned feed) const {
  std::vector<uint64_t> fields;
  for (unsigned word = 0; word < 2; ++word) fields.push_back(get_bits(top->dr_data, feed * kDataW + 64 * word, 64));
  fields.push_back(get_bits(top->dr_nbytes, feed * kNbW, kNbW));
  fields.push_back(get_bit(top->dr_first, feed));
  fields.push_back(get_bit(top->dr_last, feed));
  fields.push_back(get_bit(top->dr_error, feed));
  fields.push_back(get_bit(top->dr_from_store, feed));
  fields.push_back(get_bit(top->dr_fence, feed));
  fields.push_back(get_bit(top->dr_insert, feed));
  fields.push_back(get_bits(top->dr_handle, feed * kBlkW, kBlkW));
  fields.push_back(get_bits(top->dr_seq, feed * 64, 64));
  fields.push_back(get_bits(top->dr_time, feed * 64, 64));
  fields.push_back(get_bits(top->dr_first_idx, feed * 16, 16));
  fields.push_back(get_bits(top->dr_last_idx, feed * 16, 16));
  fields.push_back(get_bits(top->dr_pay_len, feed * 12, 12));
  fields.push_back(get_bits(top->dr_src, feed * 4, 4));
  fields.push_back(get_bits(top->dr_flags, feed * 8, 8));
  fields.push_back(get_bits(top->dr_count, feed * 32, 32));
  return fields;
}

void Bench::check_beat(unsigned feed) {
  Reader& reader = readers[feed];
  const PacketPtr packet = reader.expected.front();
  unsigned count = beats_of(packet->length);
  unsigned beat = reader.beat;
  unsigned nbytes = beat + 1 == count ? packet->length - beat * kBeatBytes : kBeatBytes;
  std::ostringstream where;
  where << "feed " << feed << " packet " << hex(packet->handle) << " (" << packet->length << " bytes) beat " << beat
        << ": ";

  auto expect = [&](const char* field, uint64_t seen, uint64_t wanted) {
    if (seen != wanted) fail(where.str() + field + " is " + hex(seen) + ", expected " + hex(wanted), "data");
  };
  expect("nbytes", get_bits(top->dr_nbytes, feed * kNbW, kNbW), nbytes);
  expect("first", get_bit(top->dr_first, feed), beat == 0);
  expect("last", get_bit(top->dr_last, feed), beat + 1 == count);
  expect("error", get_bit(top->dr_error, feed), 0);
  unsigned wrong = 0;
  int first_wrong = -1;
  for (unsigned k = 0; k < nbytes && k < kBeatBytes; ++k) {
    uint8_t seen = uint8_t(get_bits(top->dr_data, feed * kDataW + 8 * k, 8));
    if (seen != packet->payload[beat * kBeatBytes + k]) {
      if (first_wrong < 0) first_wrong = int(k);
      ++wrong;
    }
  }
  if (wrong) {
    unsigned k = unsigned(first_wrong);
    fail(where.str() + std::to_string(wrong) + " data bytes differ, byte " + std::to_string(k) + " is " +
         hex(get_bits(top->dr_data, feed * kDataW + 8 * k, 8)) + ", expected " +
         hex(packet->payload[beat * kBeatBytes + k]), "data");
  }
  if (beat == 0) {
    expect("meta.from_store", get_bit(top->dr_from_store, feed), 1);
    expect("meta.fence", get_bit(top->dr_fence, feed), 0);
    expect("meta.insert", get_bit(top->dr_insert, feed), 0);
    expect("meta.handle", get_bits(top->dr_handle, feed * kBlkW, kBlkW), packet->handle);
    expect("meta.seq", get_bits(top->dr_seq, feed * 64, 64), packet->seq);
    expect("meta.ingress_time", get_bits(top->dr_time, feed * 64, 64), packet->time);
    expect("meta.first_idx", get_bits(top->dr_first_idx, feed * 16, 16), packet->first_idx);
    expect("meta.last_idx", get_bits(top->dr_last_idx, feed * 16, 16), packet->last_idx);
    expect("meta.pay_len", get_bits(top->dr_pay_len, feed * 12, 12), packet->length);
    expect("meta.src", get_bits(top->dr_src, feed * 4, 4), packet->src);
    expect("meta.flags", get_bits(top->dr_flags, feed * 8, 8), packet->flags);
    expect("meta.count", get_bits(top->dr_count, feed * 32, 32), packet->count);
    if (!packet->written) fail(where.str() + "drained before its last beat was written", "data");
  }
  drain_meter[feed].add(cycle, nbytes);
  if (beat + 1 == count) {
    reader.expected.pop_front();
    reader.beat = 0;
    ++drained_packets;
  } else {
    reader.beat = beat + 1;
  }
}

void Bench::release(const PacketPtr& packet) {
  owner[packet->handle].reset();
  --live_count;
  committed[packet->feed] -= packet->blocks;
  if (packet->started) extras_high -= packet->blocks - 1;
  if (packet->settled) extras_low -= packet->blocks - 1;
  packet->returned = true;
  ++handbacks;
}

void Bench::check_reset_outputs() {
  for (unsigned s = 0; s < sources; ++s)
    if (get_bit(top->wr_ready, s)) fail("wr[" + std::to_string(s) + "].ready is high during reset", "reset");
  for (unsigned f = 0; f < feeds; ++f) {
    std::string name = "[" + std::to_string(f) + "]";
    if (get_bit(top->handle_valid, f)) fail("ctl" + name + ".handle_valid is high during reset", "reset");
    if (get_bit(top->handback_valid, f)) fail("ctl" + name + ".handback_valid is high during reset", "reset");
    if (get_bit(top->start_ready, f)) fail("drain" + name + ".start_ready is high during reset", "reset");
    if (get_bit(top->dr_valid, f)) fail("drain_data" + name + ".valid is high during reset", "reset");
  }
}

void Bench::sample() {
  std::fill(took.begin(), took.end(), false);
  std::fill(wrote.begin(), wrote.end(), false);
  std::fill(started.begin(), started.end(), false);
  std::fill(linked.begin(), linked.end(), false);
  returning.clear();
  if (in_reset) {
    if (reset_cycle > 0) check_reset_outputs();
    for (auto& state : supply) state = Supply();
    for (auto& reader : readers) reader.prev_valid = false;
    return;
  }

  if (trace) {
    std::printf("trace %llu: free %u", (unsigned long long)cycle, unsigned(top->free_blocks));
    for (unsigned f = 0; f < feeds; ++f) {
      if (get_bit(top->handback_valid, f))
        std::printf(" handback[%u] %s/%u", f, hex(get_bits(top->handback_handle, f * kBlkW, kBlkW)).c_str(),
                    unsigned(get_bits(top->handback_blocks, f * kQuotaW, kQuotaW)));
      if (get_bit(top->dr_valid, f))
        std::printf(" beat[%u]%s%s%s", f, get_bit(top->dr_ready, f) ? "" : " held", get_bit(top->dr_first, f) ? " first" : "",
                    get_bit(top->dr_last, f) ? " last" : "");
      if (get_bit(top->handle_take, f)) std::printf(" take[%u] %s", f, hex(offered_handle(f)).c_str());
      if (get_bit(top->start_valid, f) && get_bit(top->start_ready, f)) std::printf(" start[%u]", f);
    }
    for (unsigned s = 0; s < sources; ++s)
      if (writers[s].valid && get_bit(top->wr_ready, s)) std::printf(" wr[%u]", s);
    std::printf("\n");
  }

  // Check handbacks
  for (unsigned f = 0; f < feeds; ++f) {
    if (!get_bit(top->handback_valid, f)) continue;
    unsigned handle = unsigned(get_bits(top->handback_handle, f * kBlkW, kBlkW));
    unsigned count = unsigned(get_bits(top->handback_blocks, f * kQuotaW, kQuotaW));
    Reader& reader = readers[f];
    if (reader.handback.empty()) {
      fail("feed " + std::to_string(f) + " hands back " + hex(handle) + " with no packet drained", "handback");
      continue;
    }
    PacketPtr packet = reader.handback.front();
    reader.handback.pop_front();
    if (handle != packet->handle || count != packet->blocks)
      fail("feed " + std::to_string(f) + " hands back " + hex(handle) + " with " + std::to_string(count) +
           " blocks, expected " + hex(packet->handle) + " with " + std::to_string(packet->blocks), "handback");
    if (!packet->written) fail("feed " + std::to_string(f) + " hands back " + hex(handle) + " before it is written", "handback");
    returning.push_back(packet);
  }

  // Check the free count against the held blocks
  unsigned free = unsigned(top->free_blocks);
  unsigned low = live_count + extras_low;
  unsigned high = live_count + extras_high;
  if (free > blocks || blocks - free < low || blocks - free > high)
    fail("free_blocks is " + std::to_string(free) + " while the reference holds " + std::to_string(low) +
             (low == high ? "" : " to " + std::to_string(high)) + " of " + std::to_string(blocks) + " blocks",
         free > blocks || blocks - free < low ? "free_early" : "free_late");

  // Check the handle supply
  for (unsigned f = 0; f < feeds; ++f) {
    bool valid = get_bit(top->handle_valid, f);
    unsigned handle = offered_handle(f);
    Supply& state = supply[f];
    if (state.prev_valid && !state.prev_take && (!valid || handle != state.prev_handle))
      fail("ctl[" + std::to_string(f) + "] withdrew or changed handle " + hex(state.prev_handle) + " before the take", "protocol");
    bool take = get_bit(top->handle_take, f);
    took[f] = valid && take;
    took_handle[f] = handle;
    state.prev_valid = valid;
    state.prev_take = take;
    state.prev_handle = handle;
  }

  // Note writer, link and start transfers
  for (unsigned s = 0; s < sources; ++s) wrote[s] = writers[s].valid && get_bit(top->wr_ready, s);
  for (unsigned f = 0; f < feeds; ++f) {
    linked[f] = get_bit(top->link_valid, f);
    started[f] = !readers[f].starts.empty() && get_bit(top->start_ready, f);
  }

  // Check drained beats
  for (unsigned f = 0; f < feeds; ++f) {
    Reader& reader = readers[f];
    bool valid = get_bit(top->dr_valid, f);
    bool ready = get_bit(top->dr_ready, f);
    std::vector<uint64_t> fields;
    if (valid || reader.prev_valid) fields = drain_fields(f);
    if (reader.prev_valid && !reader.prev_ready && (!valid || fields != reader.prev_fields))
      fail("drain_data[" + std::to_string(f) + "] changed a beat before it was accepted", "protocol");
    if (valid) {
      if (reader.expected.empty()) {
        fail("drain_data[" + std::to_string(f) + "] is valid with no packet to drain", "data");
      } else {
        const PacketPtr& packet = reader.expected.front();
        if (!packet->settled && packet->started && !packet->returned &&
            std::find(returning.begin(), returning.end(), packet) == returning.end()) {
          packet->settled = true;
          extras_low += packet->blocks - 1;
        }
        if (ready) check_beat(f);
      }
    }
    reader.prev_valid = valid;
    reader.prev_ready = ready;
    reader.prev_fields = fields;
  }
}

void Bench::apply() {
  if (in_reset) return;

  // Release handed-back packets
  for (const auto& packet : returning) release(packet);
  returning.clear();

  // Hand out taken handles
  for (unsigned f = 0; f < feeds; ++f) {
    if (!took[f]) continue;
    unsigned handle = took_handle[f];
    take_wanted[f] -= 1;
    PacketPtr packet = claims[f];
    claims[f].reset();
    if (packet && packet->handle != handle) {
      fail("ctl[" + std::to_string(f) + "] handle changed from " + hex(packet->handle) + " to " + hex(handle) +
           " in the cycle of its take", "handle");
      packet.reset();
    }
    if (handle >= blocks) {
      fail("ctl[" + std::to_string(f) + "] hands out block " + hex(handle) + " beyond the store", "handle");
      continue;
    }
    if (owner[handle]) {
      fail("ctl[" + std::to_string(f) + "] hands out block " + hex(handle) + " which is still held by feed " +
           std::to_string(owner[handle]->feed), "handle");
      continue;
    }
    if (!packet) {
      packet = std::make_shared<Packet>();
      packet->feed = f;
      packet->handle = handle;
      taken[f].push_back(packet);
    }
    owner[handle] = packet;
    next[handle] = -1;
    ++live_count;
    committed[f] += 1;
  }

  // Advance writers
  for (unsigned s = 0; s < sources; ++s) {
    if (!wrote[s]) continue;
    Writer& writer = writers[s];
    PacketPtr packet = writer.queue.front();
    unsigned count = beats_of(packet->length);
    unsigned nbytes = writer.beat + 1 == count ? packet->length - writer.beat * kBeatBytes : kBeatBytes;
    if (writer.beat == 0) {
      if (owner[packet->handle] != packet) fail("bench wrote packet " + hex(packet->handle) + " it does not hold", "bench");
      packet->started = true;
      extras_high += packet->blocks - 1;
    }
    write_meter[s].add(cycle, nbytes);
    writer.valid = false;
    if (writer.beat + 1 == count) {
      packet->written = true;
      writer.queue.pop_front();
      writer.beat = 0;
      ++written_packets;
    } else {
      writer.beat += 1;
    }
  }

  // Write links
  for (unsigned f = 0; f < feeds; ++f) {
    if (!linked[f]) continue;
    next[links[f].front().first] = int(links[f].front().second);
    links[f].pop_front();
    link_wait[f] = link_gap;
  }

  // Accept drain starts
  for (unsigned f = 0; f < feeds; ++f) {
    if (!started[f]) continue;
    Reader& reader = readers[f];
    Run run = reader.starts.front();
    reader.starts.pop_front();
    for (size_t i = 0; i + 1 < run.packets.size(); ++i)
      if (next[run.packets[i]->handle] != int(run.packets[i + 1]->handle))
        fail("bench started a run on feed " + std::to_string(f) + " whose links do not follow it at " +
             hex(run.packets[i]->handle), "bench");
    for (const auto& packet : run.packets) {
      reader.expected.push_back(packet);
      reader.handback.push_back(packet);
    }
    ++accepted_starts;
  }
}

void Bench::step() {
  drive();
  top->clk = 0;
  top->eval();
  sample();
  top->clk = 1;
  top->eval();
  context->timeInc(1);
  apply();
  if (in_reset) ++reset_cycle;
  ++cycle;
}

void Bench::steps(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) step();
}

void Bench::clear_reference() {
  for (auto& writer : writers) writer = Writer();
  for (auto& reader : readers) reader = Reader();
  for (auto& queue : links) queue.clear();
  std::fill(link_wait.begin(), link_wait.end(), 0);
  for (auto& queue : taken) queue.clear();
  for (auto& packet : claims) packet.reset();
  std::fill(take_wanted.begin(), take_wanted.end(), 0);
  for (auto& packet : owner) packet.reset();
  std::fill(next.begin(), next.end(), -1);
  std::fill(committed.begin(), committed.end(), 0);
  live_count = 0;
  extras_high = 0;
  extras_low = 0;
}

void Bench::reset(unsigned cycles) {
  in_reset = true;
  reset_cycle = 0;
  clear_reference();
  steps(cycles);
  in_reset = false;
  for (auto& state : supply) state = Supply();
  peek();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what, "timeout");
  return false;
}

void Bench::quiet_check(const std::string& where) {
  steps(64);
  unsigned free = unsigned(top->free_blocks);
  unsigned expected = live_count + extras_high;
  if (free > blocks || blocks - free != expected) {
    fail(where + ": free_blocks is " + std::to_string(free) + " after 64 idle cycles, expected " +
             std::to_string(blocks - expected),
         "free_idle");
    return;
  }
  if (writes_idle()) {
    for (const auto& packet : owner)
      if (packet && packet->started && !packet->settled) packet->settled = true;
    extras_low = extras_high;
  }
}

}  // namespace storetb
