// Top-level testbench

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "Vpfh_top.h"
#include "frame_parse.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" {
#include "pfh_regs.h"
}

BuildShape compiled_build() {
  return {PFH_NUM_LINES, PFH_NUM_FEEDS, PFH_NUM_ENGINES, PFH_STORE_KIB, PFH_STORE_BANKS};
}

const char *compiled_build_name() { return PFH_NUM_LINES == 8 ? "large" : "small"; }

namespace {

// Write the coverage files from Verilator's exit callback too. A failed assertion
// ends the run through exit() from inside eval, which skips the Bench destructor.
void write_coverage_on_exit(void *bench) { static_cast<Bench *>(bench)->save_coverage(); }

}  // namespace

// Bit access to Verilator port types
namespace {

template <std::size_t N>
void put_bits(VlWide<N> &signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) signal[bit / 32] |= mask;
    else signal[bit / 32] &= ~mask;
  }
}

template <typename T>
void put_bits(T &signal, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  uint64_t merged = (uint64_t(signal) & ~mask) | ((value << lsb) & mask);
  signal = T(merged);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N> &signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    value |= uint64_t((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename T>
uint64_t get_bits(const T &signal, unsigned lsb, unsigned width) {
  uint64_t value = uint64_t(signal) >> lsb;
  return width >= 64 ? value : value & ((1ull << width) - 1);
}

double uniform(std::mt19937_64 &random) { return std::uniform_real_distribution<double>(0.0, 1.0)(random); }

unsigned below(std::mt19937_64 &random, unsigned limit) {
  return limit == 0 ? 0 : unsigned(random() % (limit + 1));
}

bool precedes(uint64_t a, uint64_t b) { return ((a - b) >> 63) & 1; }

std::string hex_bytes(const uint8_t *bytes, size_t count) {
  std::string text;
  char buffer[4];
  for (size_t i = 0; i < count; ++i) {
    snprintf(buffer, sizeof buffer, "%02x", bytes[i]);
    text += buffer;
  }
  return text;
}

}  // namespace

uint64_t Record::field64(unsigned offset) const {
  uint64_t value = 0;
  for (int i = 7; i >= 0; --i) value = value << 8 | bytes[offset + i];
  return value;
}

std::string Record::describe() const {
  static const char *kinds[] = {"message", "gap", "abandon", "session", "error"};
  char text[256];
  snprintf(text, sizeof text, "%s feed %u src %u flags 0x%x slot %u type 0x%02x action %u index %u seq %" PRIu64
           " time 0x%" PRIx64 " valid@%" PRIu64,
           kind() < 5 ? kinds[kind()] : "kind?", feed(), source(), flags(), slot(), type(), action(), index(),
           sequence(), time(), valid_cycle);
  return std::string(text) + " body " + hex_bytes(bytes.data() + 24, 40);
}

// Line MAC model

LineMac::LineMac(unsigned line, std::mt19937_64 &random) : line_(line), random_(random) {}

void LineMac::load(const std::vector<PcapFrame> &frames, const MacSettings &settings, uint64_t start_cycle,
                   unsigned first, unsigned end) {
  settings_ = settings;
  end = std::min<unsigned>(end, unsigned(frames.size()));
  if (first >= end) return;
  uint64_t origin = frames[first].time_ns;
  for (unsigned n = first; n < end; ++n) {
    LineFrame frame;
    frame.line = line_;
    frame.number = n;
    frame.bytes = frames[n].bytes;
    frame.earliest_cycle = start_cycle + settings.skew_cycles + uint64_t((frames[n].time_ns - origin) * 0.425);
    frame.lost = settings.lose.count(n) || uniform(random_) < settings.loss;
    frame.frame_error = settings.error.count(n) || uniform(random_) < settings.frame_error;
    if (frame.lost) {
      printf("  line %u frame %u lost\n", line_, n);
      continue;
    }
    queue_.push_back(std::move(frame));
  }
  appended_ = unsigned(frames.size());
}

void LineMac::append(const std::vector<uint8_t> &bytes, uint64_t earliest_cycle, bool error,
                     const std::map<size_t, uint64_t> &pauses) {
  LineFrame frame;
  frame.pauses = pauses;
  frame.line = line_;
  frame.number = appended_++;
  frame.bytes = bytes;
  frame.earliest_cycle = earliest_cycle;
  frame.frame_error = error;
  queue_.push_back(std::move(frame));
}

void LineMac::abort() {
  queue_.clear();
  presenting_ = false;
  beat_ = 0;
}

void LineMac::drive(uint64_t cycle, bool in_reset, bool &valid, uint64_t &data, uint8_t &keep, bool &last, bool &user) {
  double rate = settings_.gbps * 1e9 / 8.0 / 425e6;
  credit_ = std::min(credit_ + rate, 16.0);
  valid = false;
  data = 0;
  keep = 0;
  last = false;
  user = false;
  if (queue_.empty()) return;

  // Start a frame when its time has come, and pace every beat at line rate
  LineFrame &frame = queue_.front();
  size_t first = beat_ * 8;
  size_t count = std::min<size_t>(8, frame.bytes.size() - first);
  if (!presenting_) {
    if (beat_ == 0 && (in_reset || cycle < frame.earliest_cycle || cycle < idle_until_ || cycle < paused_until_))
      return;
    if (beat_ > 0 && cycle < resume_at_) return;
    if (credit_ < double(count)) return;
    presenting_ = true;
  }

  // Present the current beat
  for (size_t i = 0; i < count; ++i) data |= uint64_t(frame.bytes[first + i]) << (8 * i);
  keep = uint8_t((1u << count) - 1);
  last = first + count == frame.bytes.size();
  user = last && frame.frame_error;
  valid = true;
}

void LineMac::observe(uint64_t cycle, bool accepted, uint64_t tod, std::vector<LineFrame> &done) {
  // A MAC cannot wait, so a beat left waiting is an overrun
  if (presenting_ && !accepted) ++overrun_cycles;
  if (!presenting_ || !accepted) return;
  LineFrame &frame = queue_.front();
  if (beat_ == 0) frame.tod = tod;
  frame.beat_cycles.push_back(cycle);
  size_t first = beat_ * 8;
  size_t count = std::min<size_t>(8, frame.bytes.size() - first);
  credit_ -= double(count);
  ++beat_;
  presenting_ = false;
  auto pause = frame.pauses.find(beat_);
  if (pause != frame.pauses.end()) resume_at_ = cycle + 1 + pause->second;

  // Charge padding, FCS, preamble and inter-frame gap after the last beat
  if (first + count == frame.bytes.size()) {
    size_t padding = frame.bytes.size() < 60 ? 60 - frame.bytes.size() : 0;
    credit_ -= double(padding + 4 + 8 + 12);
    idle_until_ = cycle + 1 + settings_.min_idle_cycles;
    done.push_back(std::move(frame));
    queue_.pop_front();
    beat_ = 0;
  }
}

// Recovery server model

void RecoveryServer::add_feed(unsigned feed, const FeedFormat &format,
                              const std::vector<std::vector<uint8_t>> &payloads) {
  auto &stored = store_[feed];
  stored.clear();
  for (auto &payload : payloads) {
    PayloadView view = view_payload(format, payload);
    if (!view.header_ok) continue;
    uint64_t units = format.per_packet ? 1 : view.count;
    if (units == 0) continue;
    stored.push_back({view.session & 0xFFFFFFFFull, view.sequence, units, payload});
  }
}

void RecoveryServer::queue_packet(unsigned feed, const std::vector<uint8_t> &payload, uint64_t cycle, bool error) {
  Pending pending;
  pending.due = cycle;
  pending.packet.feed = feed;
  pending.packet.payload = payload;
  pending.packet.error = error;
  pending_.push_back(std::move(pending));
}

void RecoveryServer::drive(uint64_t cycle, bool in_reset, bool &req_ready, bool &valid, uint64_t &data, uint8_t &keep,
                           bool &last, bool &user) {
  req_ready_ = uniform(random_) < settings.ready;
  req_ready = req_ready_;
  valid = false;
  data = 0;
  keep = 0;
  last = false;
  user = false;

  // Abandon a packet that reset cut after its prefix beat, as host software must
  if (in_reset && sending_ && beat_ > 0) {
    printf("  recovered packet for feed %u cut by reset after %zu beats, abandoned\n", sending_->feed, beat_);
    sending_.reset();
  }
  if (!sending_ && !in_reset && !pending_.empty() && pending_.front().due <= cycle) {
    sending_.reset(new RcvPacket(std::move(pending_.front().packet)));
    pending_.pop_front();
    beat_ = 0;
    presenting_ = false;
  }
  if (!sending_) return;
  if (!presenting_ && (in_reset || uniform(random_) >= settings.valid)) return;
  presenting_ = true;

  // Prefix beat, then the payload
  if (beat_ == 0) {
    data = sending_->feed;
    keep = 0xFF;
  } else {
    size_t first = (beat_ - 1) * 8;
    size_t count = std::min<size_t>(8, sending_->payload.size() - first);
    for (size_t i = 0; i < count; ++i) data |= uint64_t(sending_->payload[first + i]) << (8 * i);
    keep = uint8_t((1u << count) - 1);
    last = first + count == sending_->payload.size();
    user = last && sending_->error;
  }
  valid = true;
}

void RecoveryServer::observe(uint64_t cycle, bool req_valid, bool req_ready, uint64_t req_data, bool req_last,
                             bool rcv_valid, bool rcv_ready, uint64_t tod, StimulusLog &log, std::string &fault) {
  // Collect request beats
  if (req_valid && req_ready) {
    request_beats_.push_back(req_data);
    bool complete = request_beats_.size() == PFH_REQ_BEATS;
    if (req_last != complete) {
      fault = "recovery request tlast on beat " + std::to_string(request_beats_.size() - 1);
      request_beats_.clear();
    } else if (complete) {
      RecoveryRequest request;
      std::copy(request_beats_.begin(), request_beats_.end(), request.beats.begin());
      request_beats_.clear();
      request.feed = PFH_REQ_FEED(request.beats[0]);
      request.session = request.beats[1];
      request.first = request.beats[2];
      request.count = request.beats[3];
      request.cycle = cycle;
      request.epoch = unsigned(log.reset_low_cycles.size());
      log.requests.push_back(request);
      uint64_t expected_top = uint64_t(PFH_REQ_TAG) << 56 | uint64_t(request.feed) << 48;
      if (request.beats[0] != expected_top) {
        char text[96];
        snprintf(text, sizeof text, "recovery request beat 0 is 0x%016" PRIx64, request.beats[0]);
        fault = text;
      } else if (request.session >> 32) {
        fault = "recovery request session wider than 32 bits";
      } else if (request.count == 0) {
        fault = "recovery request for no units";
      }
      printf("  request feed %u session %" PRIu64 " first %" PRIu64 " count %" PRIu64 " at %" PRIu64 "\n",
             request.feed, request.session, request.first, request.count, cycle);

      // Answer from the server's own copy
      if (settings.enabled && fault.empty()) {
        if (uniform(random_) < settings.loss) {
          printf("  request answer lost\n");
        } else {
          for (auto &stored : store_[request.feed]) {
            bool overlaps = !precedes(stored.first + stored.units - 1, request.first) &&
                            precedes(stored.first, request.first + request.count);
            if (stored.session == request.session && overlaps)
              queue_packet(request.feed, stored.payload, cycle + settings.delay_cycles, false);
          }
        }
      }
    }
  }

  // Advance the recovered packet
  if (!sending_ || !presenting_ || !(rcv_valid && rcv_ready)) return;
  if (beat_ == 0) {
    sending_->prefix_cycle = cycle;
    sending_->tod = tod;
  }
  sending_->beat_cycles.push_back(cycle);
  ++beat_;
  presenting_ = false;
  if (beat_ == 1 + (sending_->payload.size() + 7) / 8) {
    log.recovered.push_back(std::move(*sending_));
    sending_.reset();
  }
}

// AXI4-Lite master model

void AxilDriver::post_write(uint32_t address, uint32_t data) {
  Op op;
  op.access.write = true;
  op.access.address = address;
  op.access.data = data;
  writes_.push_back(op);
}

void AxilDriver::post_read(uint32_t address) {
  Op op;
  op.access.address = address;
  reads_.push_back(op);
}

unsigned AxilDriver::write(uint32_t address, uint32_t data) {
  size_t before = completed.size();
  post_write(address, data);
  for (uint64_t waited = 0; !writes_.empty() || completed.size() == before; ++waited) {
    if (waited == timeout_cycles) {
      char text[80];
      snprintf(text, sizeof text, "write to 0x%05x got no response in %" PRIu64 " cycles", address, timeout_cycles);
      throw TestAbort{text};
    }
    step();
  }
  for (size_t i = completed.size(); i-- > before;)
    if (completed[i].write) return completed[i].response;
  return ~0u;
}

unsigned AxilDriver::read(uint32_t address, uint32_t &data) {
  size_t before = completed.size();
  post_read(address);
  for (uint64_t waited = 0; !reads_.empty() || completed.size() == before; ++waited) {
    if (waited == timeout_cycles) {
      char text[80];
      snprintf(text, sizeof text, "read of 0x%05x got no response in %" PRIu64 " cycles", address, timeout_cycles);
      throw TestAbort{text};
    }
    step();
  }
  for (size_t i = completed.size(); i-- > before;)
    if (!completed[i].write) {
      data = completed[i].data;
      return completed[i].response;
    }
  return ~0u;
}

void AxilDriver::abort() {
  writes_.clear();
  reads_.clear();
}

void AxilDriver::begin(Op &op, uint64_t cycle) {
  op.started = true;
  op.start = cycle;
  op.address_delay = below(random_, settings.max_address_delay);
  op.data_delay = below(random_, settings.max_data_delay);
  op.response_delay = below(random_, settings.max_response_delay);
}

void AxilDriver::drive(uint64_t cycle, bool in_reset, Pins &pins) {
  pins = Pins();
  in_reset_ = in_reset;
  if (in_reset) return;
  if (!writes_.empty()) {
    Op &op = writes_.front();
    if (!op.started) begin(op, cycle);
    pins.awaddr = op.access.address;
    pins.wdata = op.access.data;
    pins.awvalid = !op.address_done && cycle >= op.start + op.address_delay;
    pins.wvalid = !op.data_done && cycle >= op.start + op.data_delay;
    pins.bready = op.address_done && op.data_done && cycle >= std::max(op.access.address_cycle, op.access.data_cycle) +
                                                                 op.response_delay;
  }
  if (!reads_.empty()) {
    Op &op = reads_.front();
    if (!op.started) begin(op, cycle);
    pins.araddr = op.access.address;
    pins.arvalid = !op.address_done && cycle >= op.start + op.address_delay;
    pins.rready = op.address_done && cycle >= op.access.address_cycle + op.response_delay;
  }
}

void AxilDriver::observe(uint64_t cycle, bool awready, bool wready, bool bvalid, unsigned bresp, bool arready,
                         bool rvalid, unsigned rresp, uint32_t rdata, StimulusLog &log) {
  Pins pins;
  drive(cycle, in_reset_, pins);
  if (!writes_.empty()) {
    Op &op = writes_.front();
    if (pins.awvalid && awready) {
      op.address_done = true;
      op.access.address_cycle = cycle;
    }
    if (pins.wvalid && wready) {
      op.data_done = true;
      op.access.data_cycle = cycle;
    }
    if (bvalid && !op.response_valid) {
      op.response_valid = true;
      op.access.response_valid_cycle = cycle;
    }
    if (pins.bready && bvalid) {
      op.access.response = bresp;
      op.access.response_cycle = cycle;
      completed.push_back(op.access);
      log.accesses.push_back(op.access);
      writes_.pop_front();
    }
  }
  if (!reads_.empty()) {
    Op &op = reads_.front();
    if (pins.arvalid && arready) {
      op.address_done = true;
      op.access.address_cycle = cycle;
    }
    if (rvalid && !op.response_valid) {
      op.response_valid = true;
      op.access.response_valid_cycle = cycle;
    }
    if (pins.rready && rvalid) {
      op.access.response = rresp;
      op.access.data = rdata;
      op.access.response_cycle = cycle;
      completed.push_back(op.access);
      log.accesses.push_back(op.access);
      reads_.pop_front();
    }
  }
}

// Bench

Bench::Bench(const std::string &test, uint64_t seed_value, int argc, char **argv)
    : shape(compiled_build()),
      test_name(test),
      seed(seed_value),
      random(seed_value),
      server(random),
      axil(random) {
  context.reset(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->randReset(2);
  top.reset(new Vpfh_top(context.get()));
  Verilated::addExitCb(write_coverage_on_exit, this);
  for (unsigned line = 0; line < shape.lines; ++line) macs.emplace_back(new LineMac(line, random));
  axil.step = [this] { tick(); };
  const char *root = getenv("PFH_ROOT");
  source_root = root ? root : ".";
  const char *build = getenv("PFH_BUILD_DIR");
  build_dir = build ? build : "build/dv";
  printf("%s: build %s, seed %" PRIu64 "\n", test_name.c_str(), compiled_build_name(), seed);
  hold_reset(true);
}

Bench::~Bench() {
  Verilated::removeExitCb(write_coverage_on_exit, this);
  if (top) top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
}

// Keep the cover points and coverage data of a run stopped by an assertion
void Bench::save_coverage() {
  write_cover();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
}

void Bench::drive_inputs() {
  Vpfh_top &dut = *top;
  dut.clk = 0;
  dut.rst_n = !reset_low_;
  dut.ptp_tod = tod_base + cycle_;

  // Lines
  for (unsigned line = 0; line < shape.lines; ++line) {
    bool valid, last, user;
    uint64_t data;
    uint8_t keep;
    macs[line]->drive(cycle_, reset_low_, valid, data, keep, last, user);
    put_bits(dut.s_line_tdata, 64 * line, 64, data);
    put_bits(dut.s_line_tkeep, 8 * line, 8, keep);
    put_bits(dut.s_line_tlast, line, 1, last);
    put_bits(dut.s_line_tuser, line, 1, user);
    put_bits(dut.s_line_tvalid, line, 1, valid);
  }

  // Recovery server
  bool req_ready, valid, last, user;
  uint64_t data;
  uint8_t keep;
  server.drive(cycle_, reset_low_, req_ready, valid, data, keep, last, user);
  dut.m_req_tready = req_ready;
  dut.s_rcv_tdata = data;
  dut.s_rcv_tkeep = keep;
  dut.s_rcv_tlast = last;
  dut.s_rcv_tuser = user;
  dut.s_rcv_tvalid = valid;

  // Register master
  AxilDriver::Pins pins;
  axil.drive(cycle_, reset_low_, pins);
  dut.s_axil_awaddr = pins.awaddr;
  dut.s_axil_awvalid = pins.awvalid;
  dut.s_axil_wdata = pins.wdata;
  dut.s_axil_wstrb = 0xF;
  dut.s_axil_wvalid = pins.wvalid;
  dut.s_axil_bready = pins.bready;
  dut.s_axil_araddr = pins.araddr;
  dut.s_axil_arvalid = pins.arvalid;
  dut.s_axil_rready = pins.rready;

  // Record sink
  rec_ready_ = sink_ready >= 1.0 || uniform(random) < sink_ready;
  dut.m_rec_tready = rec_ready_;
  dut.eval();
}

void Bench::observe_outputs() {
  Vpfh_top &dut = *top;
  uint64_t tod = tod_base + cycle_;

  for (unsigned line = 0; line < shape.lines; ++line) {
    bool accepted = get_bits(dut.s_line_tvalid, line, 1) && get_bits(dut.s_line_tready, line, 1);
    macs[line]->observe(cycle_, accepted, tod, log.frames);
  }

  std::string fault;
  server.observe(cycle_, dut.m_req_tvalid && !reset_low_, dut.m_req_tready, dut.m_req_tdata, dut.m_req_tlast, dut.s_rcv_tvalid,
                 dut.s_rcv_tready, tod, log, fault);
  if (!fault.empty()) fail(fault);

  axil.observe(cycle_, dut.s_axil_awready, dut.s_axil_wready, dut.s_axil_bvalid, dut.s_axil_bresp,
               dut.s_axil_arready, dut.s_axil_rvalid, dut.s_axil_rresp, dut.s_axil_rdata, log);

  // Capture records and check they hold while stalled. A record valid in
  // reset is reported by the protocol check and not taken.
  if (reset_low_) {
    rec_pending_ = false;
  } else if (dut.m_rec_tvalid) {
    std::array<uint8_t, 64> bytes;
    for (unsigned i = 0; i < 64; ++i) bytes[i] = uint8_t(get_bits(dut.m_rec_tdata, 8 * i, 8));
    if (!rec_pending_) {
      rec_pending_ = true;
      rec_valid_cycle_ = cycle_;
      rec_hold_ = bytes;
    } else if (bytes != rec_hold_) {
      fail("m_rec_tdata changed while stalled, cycle " + std::to_string(cycle_));
      rec_hold_ = bytes;
    }
    if (dut.m_rec_tready) {
      Record record;
      record.bytes = bytes;
      record.valid_cycle = rec_valid_cycle_;
      record.accept_cycle = cycle_;
      record.epoch = unsigned(log.reset_low_cycles.size());
      records.push_back(record);
      rec_pending_ = false;
    }
  } else if (rec_pending_) {
    fail("m_rec_tvalid dropped before the transfer, cycle " + std::to_string(cycle_));
    rec_pending_ = false;
  }

  if (reset_low_) {
    req_pending_ = false;
  } else if (dut.m_req_tvalid) {
    if (req_pending_ && dut.m_req_tdata != req_hold_)
      fail("m_req_tdata changed while stalled, cycle " + std::to_string(cycle_));
    req_pending_ = !dut.m_req_tready;
    req_hold_ = dut.m_req_tdata;
  } else if (req_pending_) {
    fail("m_req_tvalid dropped before the transfer, cycle " + std::to_string(cycle_));
    req_pending_ = false;
  }

  check_protocol();
}

void Bench::check_protocol() {
  Vpfh_top &dut = *top;
  if (protocol_reports_ > 10) return;
  uint64_t all_lines = (1ull << shape.lines) - 1;
  if (reset_low_) {
    std::string high;
    if (get_bits(dut.s_line_tready, 0, shape.lines)) high += " s_line_tready";
    if (dut.s_rcv_tready) high += " s_rcv_tready";
    if (dut.m_rec_tvalid) high += " m_rec_tvalid";
    if (dut.m_req_tvalid) high += " m_req_tvalid";
    if (dut.s_axil_awready) high += " s_axil_awready";
    if (dut.s_axil_wready) high += " s_axil_wready";
    if (dut.s_axil_arready) high += " s_axil_arready";
    if (dut.s_axil_bvalid) high += " s_axil_bvalid";
    if (dut.s_axil_rvalid) high += " s_axil_rvalid";
    if (!high.empty()) {
      ++protocol_reports_;
      fail("high in reset, cycle " + std::to_string(cycle_) + ":" + high);
    }
    rec_pending_ = false;
    req_pending_ = false;
    return;
  }
  if (get_bits(dut.s_line_tready, 0, shape.lines) != all_lines) {
    ++protocol_reports_;
    fail("s_line_tready low outside reset, cycle " + std::to_string(cycle_));
  }
}

void Bench::tick() {
  drive_inputs();
  observe_outputs();
  top->clk = 1;
  top->eval();
  context->timeInc(1);
  ++cycle_;
  if (cycle_ >= watchdog_cycles) throw TestAbort{"watchdog: " + std::to_string(watchdog_cycles) + " cycles"};
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) {
      fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
      return false;
    }
    tick();
  }
  return true;
}

void Bench::hold_reset(bool low) {
  if (low && !reset_low_) log.reset_low_cycles.push_back(cycle_);
  if (!low && reset_low_) log.reset_high_cycles.push_back(cycle_);
  if (low) {
    axil.abort();
    rec_pending_ = false;
    req_pending_ = false;
    server.clear();
  }
  reset_low_ = low;
}

void Bench::reset(unsigned cycles) {
  hold_reset(true);
  run(cycles);
  hold_reset(false);
}

uint32_t Bench::read(uint32_t address, unsigned *response) {
  uint32_t data = 0;
  unsigned result = axil.read(address, data);
  if (response) *response = result;
  else if (result != PFH_RESP_OKAY) {
    char text[64];
    snprintf(text, sizeof text, "read of 0x%05x answered %u", address, result);
    fail(text);
  }
  return data;
}

uint64_t Bench::read64(uint32_t low_address) {
  uint64_t low = read(low_address);
  uint64_t high = read(low_address + 4);
  return high << 32 | low;
}

void Bench::fail(const std::string &message) {
  ++failures_;
  if (failures_ <= 40) printf("  FAIL: %s\n", message.c_str());
  else if (failures_ == 41) printf("  further failures are counted but not printed\n");
}

void Bench::abort_test(const std::string &message) { throw TestAbort{message}; }

void Bench::note(const std::string &message) { printf("  %s\n", message.c_str()); }

bool Bench::load_microcode(unsigned slot, const MicroProgram &program) {
  unsigned bad = 0;
  for (uint32_t p = 0; p < program.words.size(); ++p)
    for (uint32_t w = 0; w < 4; ++w) bad += write(PFH_REG_UC(slot, p, w), program.words[p][w]) != PFH_RESP_OKAY;
  for (auto &entry : program.jump_table)
    bad += write(PFH_REG_JT(slot, entry.first), PFH_JT_ENTRY(entry.second)) != PFH_RESP_OKAY;

  // Clear the entry of a type that the case sends with no program. The RAM is not reset, so
  // the entry would otherwise hold whatever the simulator put there and could start a program.
  if (case_params.count("unknown_type")) {
    uint32_t type = uint32_t(strtoul(case_params["unknown_type"].c_str(), nullptr, 0));
    if (!program.jump_table.count(type)) bad += write(PFH_REG_JT(slot, type), 0) != PFH_RESP_OKAY;
  }
  bad += write(PFH_REG_SLOT_CFG(slot), program.type_offset) != PFH_RESP_OKAY;

  // Make the loaded bank active
  uint32_t active_before = read(PFH_REG_BANK_ACTIVE);
  bad += write(PFH_REG_BANK_SWAP, 1u << slot) != PFH_RESP_OKAY;
  uint32_t active_after = read(PFH_REG_BANK_ACTIVE);
  if (((active_before ^ active_after) >> slot & 1) == 0) fail("bank swap of slot " + std::to_string(slot) + " had no effect");
  if (bad) fail(std::to_string(bad) + " microcode writes refused in slot " + std::to_string(slot));
  return bad == 0;
}

bool Bench::configure_feed(unsigned feed, const FeedFormat &format, uint32_t ctrl, uint64_t first_seq, uint32_t hold,
                           uint32_t abandon) {
  unsigned bad = 0;
  bad += write(PFH_REG_FEED_CTRL(feed), 0) != PFH_RESP_OKAY;
  bad += write(PFH_REG_HDR_SESSION(feed), format.session.reg()) != PFH_RESP_OKAY;
  bad += write(PFH_REG_HDR_SEQ(feed), format.sequence.reg()) != PFH_RESP_OKAY;
  bad += write(PFH_REG_HDR_COUNT(feed), format.count.reg()) != PFH_RESP_OKAY;
  bad += write(PFH_REG_FRAMING(feed), format.framing_reg()) != PFH_RESP_OKAY;
  bad += write(PFH_REG_MSG(feed), format.msg_reg(feed)) != PFH_RESP_OKAY;
  bad += write(PFH_REG_HOLD(feed), hold) != PFH_RESP_OKAY;
  bad += write(PFH_REG_ABANDON(feed), abandon) != PFH_RESP_OKAY;
  bad += write(PFH_REG_FIRST_SEQ_LO(feed), uint32_t(first_seq)) != PFH_RESP_OKAY;
  bad += write(PFH_REG_FIRST_SEQ_HI(feed), uint32_t(first_seq >> 32)) != PFH_RESP_OKAY;
  if (format.per_packet) ctrl |= PFH_FEED_CTRL_PER_PACKET;
  FeedSetup &setup = feeds[feed];
  setup.format = &format;
  setup.ctrl = ctrl;
  setup.first_seq = first_seq;
  if (bad) fail(std::to_string(bad) + " feed register writes refused on feed " + std::to_string(feed));
  return bad == 0;
}

// A feed may be enabled again only once FLUSHING reads 0
bool Bench::wait_flushed(unsigned feed) {
  uint64_t limit = cycle_ + 20000;
  while (read(PFH_REG_STATE(feed)) & PFH_STATE_FLUSHING) {
    if (cycle_ >= limit) {
      fail("FLUSHING of feed " + std::to_string(feed) + " did not clear within 20,000 cycles");
      return false;
    }
    run(20);
  }
  return true;
}

bool Bench::enable_feed(unsigned feed, bool enable) {
  FeedSetup &setup = feeds[feed];
  if (enable && !wait_flushed(feed)) return false;
  uint32_t value = setup.ctrl | (enable ? PFH_FEED_CTRL_ENABLE : 0);
  unsigned response = write(PFH_REG_FEED_CTRL(feed), value);
  setup.enabled = enable && response == PFH_RESP_OKAY;
  if (response != PFH_RESP_OKAY) fail("FEED_CTRL write refused on feed " + std::to_string(feed));
  return response == PFH_RESP_OKAY;
}

unsigned Bench::feed_segment(unsigned feed, unsigned epoch, uint64_t cycle) const {
  uint64_t begin = epoch == 0 ? 0 : log.reset_low_cycles.at(epoch - 1);
  uint64_t end = epoch < log.reset_low_cycles.size() ? log.reset_low_cycles[epoch] : UINT64_MAX;
  bool enabled = false, stopped = false;
  unsigned segment = 0;

  // Follow the accepted FEED_CTRL writes of the epoch in the order they took effect
  for (auto &access : log.accesses) {
    if (!access.write || access.address != PFH_REG_FEED_CTRL(feed) || access.response != PFH_RESP_OKAY) continue;
    uint64_t when = access.response_valid_cycle;
    if (when < begin || when >= end) continue;
    bool enable = access.data & PFH_FEED_CTRL_ENABLE;
    if (enable && !enabled && stopped && when <= cycle) ++segment;
    if (!enable && enabled) stopped = true;
    enabled = enable;
  }
  return segment;
}

bool Bench::program_match(const std::vector<MatchEntry> &entries) {
  unsigned bad = 0;
  for (auto &entry : entries) {
    bad += write(PFH_REG_MATCH_GROUP(entry.index), entry.group) != PFH_RESP_OKAY;
    bad += write(PFH_REG_MATCH_PORT(entry.index), entry.port) != PFH_RESP_OKAY;
    uint32_t ctrl = PFH_MATCH_CTRL_FEED(entry.feed) | (entry.side_b ? PFH_MATCH_CTRL_SIDE_B : 0) | PFH_MATCH_CTRL_VALID;
    bad += write(PFH_REG_MATCH_CTRL(entry.index), ctrl) != PFH_RESP_OKAY;
  }
  if (bad) fail(std::to_string(bad) + " match table writes refused");
  return bad == 0;
}

// Case files written by the scapy generators

bool Bench::load_case(const std::string &case_name) {
  case_dir = build_dir + "/cases/" + compiled_build_name() + "/" + case_name;
  std::string path = case_dir + "/case.txt";
  std::ifstream file(path);
  if (!file) {
    fail("cannot open " + path + " (run the case generators first)");
    return false;
  }
  case_match.clear();
  case_formats.clear();
  case_lines.clear();
  case_feeds.clear();
  case_params.clear();
  std::string text;
  int line_number = 0;
  while (std::getline(file, text)) {
    ++line_number;
    std::istringstream stream(text);
    std::string key;
    if (!(stream >> key) || key[0] == '#') continue;
    bool good = true;
    if (key == "match") {
      MatchEntry entry;
      std::string group, side;
      good = bool(stream >> entry.index >> group >> entry.port >> entry.feed >> side);
      unsigned a, b, c, d;
      good = good && sscanf(group.c_str(), "%u.%u.%u.%u", &a, &b, &c, &d) == 4;
      entry.group = a << 24 | b << 16 | c << 8 | d;
      entry.side_b = side == "B";
      case_match.push_back(entry);
    } else if (key == "feed") {
      unsigned feed;
      std::string format;
      good = bool(stream >> feed >> format) && find_format(format);
      case_formats[feed] = format;
    } else if (key == "line" || key == "copy") {
      unsigned index;
      std::string name, error;
      good = bool(stream >> index >> name);
      std::vector<PcapFrame> frames;
      if (good && !read_pcap(case_dir + "/" + name, frames, error)) {
        fail(error);
        return false;
      }
      (key == "line" ? case_lines : case_feeds)[index] = std::move(frames);
    } else if (key == "param") {
      std::string name, value;
      good = bool(stream >> name >> value);
      case_params[name] = value;
    } else {
      good = false;
    }
    if (!good) {
      fail(path + ":" + std::to_string(line_number) + ": cannot parse '" + text + "'");
      return false;
    }
  }
  size_t frame_count = 0;
  for (auto &line : case_lines) frame_count += line.second.size();
  printf("  case %s: %zu match entries, %zu lines, %zu frames\n", case_name.c_str(), case_match.size(),
         case_lines.size(), frame_count);
  return true;
}

bool Bench::standard_setup(uint32_t ctrl_extra, uint32_t hold, uint32_t abandon) {
  // Load the programs of the case's formats, one slot per feed
  bool good = true;
  for (auto &entry : case_formats) {
    const FeedFormat *format = find_format(entry.second);
    if (!programs.count(format->name)) {
      MicroProgram program;
      std::string error;
      if (!assemble_microcode(source_root + "/dv/tests/cases/" + format->microcode, program, error)) {
        fail(error);
        return false;
      }
      programs[format->name] = program;
    }
    good &= load_microcode(entry.first, programs[format->name]);
    uint64_t first_seq = case_params.count("first_seq") ? strtoull(case_params["first_seq"].c_str(), nullptr, 0) : 1;
    good &= configure_feed(entry.first, *format, ctrl_extra, first_seq, hold, abandon);
  }
  good &= program_match(case_match);
  for (auto &entry : case_formats) good &= enable_feed(entry.first, true);

  // Hand the recovery server its own copy of every feed
  for (auto &entry : case_feeds) {
    std::vector<std::vector<uint8_t>> payloads;
    for (auto &frame : entry.second) {
      ParsedFrame parsed = parse_frame(frame.bytes);
      if (parsed.udp) payloads.emplace_back(frame.bytes.begin() + parsed.payload_offset,
                                            frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    }
    server.add_feed(entry.first, *find_format(case_formats[entry.first]), payloads);
  }
  return good;
}

bool Bench::start_lines(const std::map<unsigned, MacSettings> &settings) {
  for (auto &entry : case_lines) {
    if (entry.first >= shape.lines) {
      fail("case drives line " + std::to_string(entry.first) + " beyond the build");
      return false;
    }
    MacSettings line_settings = settings.count(entry.first) ? settings.at(entry.first) : MacSettings();
    macs[entry.first]->load(entry.second, line_settings, cycle_ + 16);
  }
  return true;
}

bool Bench::idle_inputs() const {
  for (auto &mac : macs)
    if (!mac->idle()) return false;
  return server.idle() && axil.idle();
}

bool Bench::drain(uint64_t quiet_cycles, uint64_t limit) {
  uint64_t end = cycle_ + limit;
  uint64_t last_activity = cycle_;
  size_t seen = records.size();
  while (cycle_ < end) {
    tick();
    if (!idle_inputs() || records.size() != seen || top->m_rec_tvalid || top->m_req_tvalid) {
      last_activity = cycle_;
      seen = records.size();
    }
    if (cycle_ - last_activity >= quiet_cycles) return true;
  }
  fail("block did not go quiet within " + std::to_string(limit) + " cycles");
  return false;
}

// Record-level cover points of this run, printed and kept for the runner
void Bench::write_cover() {
  static const char *kind_names[] = {"message", "gap", "abandon", "session", "error"};
  std::map<std::string, uint64_t> hits;
  for (auto &record : records) {
    hits[std::string("kind_") + (record.kind() < 5 ? kind_names[record.kind()] : "invalid")] += 1;
    if (record.kind() != PFH_KIND_MESSAGE) hits["cause_" + std::to_string(record.index())] += 1;
    if (record.flags() & PFH_FLAG_RECOVERED) hits["flag_recovered"] += 1;
    if (record.flags() & PFH_FLAG_OUT_OF_ORDER) hits["flag_out_of_order"] += 1;
    if (record.flags() & PFH_FLAG_FIELD_ERROR) hits["flag_field_error"] += 1;
    if (record.flags() & PFH_FLAG_FRAME_ERROR) hits["flag_frame_error"] += 1;
  }
  hits["recovery_requests"] = log.requests.size();
  hits["recovered_packets"] = log.recovered.size();
  hits["resets_in_run"] = log.reset_low_cycles.size();
  for (auto &hit : cover_hits) hits[hit.first] += hit.second;
  std::string text;
  for (auto &hit : hits) text += " " + hit.first + "=" + std::to_string(hit.second);
  printf("  cover:%s\n", text.c_str());
  std::string folder = build_dir + "/cover";
  if (system(("mkdir -p '" + folder + "'").c_str()) != 0) return;
  FILE *file = fopen((folder + "/" + compiled_build_name() + "." + test_name + ".txt").c_str(), "w");
  if (!file) return;
  for (auto &hit : hits) fprintf(file, "%s %" PRIu64 "\n", hit.first.c_str(), hit.second);
  fclose(file);
}

int Bench::finish() {
  write_cover();
  if (failures_ > 40) printf("  %u failures in all\n", failures_);
  printf("%s %s seed %" PRIu64 ": %s (%zu records, %" PRIu64 " cycles)\n", failures_ ? "FAIL" : "PASS",
         test_name.c_str(), seed, failures_ ? "failed" : "passed", records.size(), cycle_);
  fflush(stdout);
  return failures_ ? 1 : 0;
}
