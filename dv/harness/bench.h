// Top-level testbench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "formats.h"
#include "pcap.h"
#include "ucode.h"

class Vpfh_top;
class VerilatedContext;

// Thrown to end a test that cannot go on, such as a hung handshake
struct TestAbort {
  std::string reason;
};

struct BuildShape {
  unsigned lines, feeds, engines, store_kib, store_banks;
  uint32_t store_blocks() const { return store_kib * 1024 / 64; }
};

// Shape of the model compiled into this binary
BuildShape compiled_build();
const char *compiled_build_name();

struct Record {
  std::array<uint8_t, 64> bytes{};
  uint64_t valid_cycle = 0;
  uint64_t accept_cycle = 0;
  unsigned epoch = 0;  // resets before the record

  unsigned kind() const { return bytes[0]; }
  unsigned flags() const { return bytes[1]; }
  unsigned feed() const { return bytes[2] & 0xF; }
  unsigned source() const { return bytes[2] >> 4; }
  unsigned slot() const { return bytes[3] & 0x7; }
  unsigned type() const { return bytes[4]; }
  unsigned action() const { return bytes[5]; }
  unsigned index() const { return bytes[6] | bytes[7] << 8; }
  uint64_t field64(unsigned offset) const;
  uint64_t sequence() const { return field64(8); }
  uint64_t time() const { return field64(16); }
  std::string describe() const;
};

// One frame as a MAC presents it, with what happened to it
struct LineFrame {
  unsigned line = 0;
  unsigned number = 0;  // position in the line's pcap
  std::vector<uint8_t> bytes;
  uint64_t earliest_cycle = 0;
  bool frame_error = false;
  bool lost = false;
  bool no_fifo_room = false;  // dropped at the filter, as the line's counter showed
  std::vector<uint64_t> beat_cycles;  // acceptance cycle of every beat
  uint64_t tod = 0;                   // ptp_tod at the first beat
  std::map<size_t, uint64_t> pauses;  // idle cycles before a beat, by beat index
};

struct RcvPacket {
  unsigned feed = 0;
  std::vector<uint8_t> payload;
  bool error = false;
  uint64_t prefix_cycle = 0;
  std::vector<uint64_t> beat_cycles;  // prefix beat first
  uint64_t tod = 0;
};

struct RegisterAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  unsigned response = 0;
  uint64_t address_cycle = 0;
  uint64_t data_cycle = 0;
  uint64_t response_cycle = 0;
  uint64_t response_valid_cycle = 0;  // first cycle bvalid or rvalid was high
};

struct RecoveryRequest {
  unsigned feed = 0;
  uint64_t session = 0;
  uint64_t first = 0;
  uint64_t count = 0;
  uint64_t cycle = 0;
  unsigned epoch = 0;
  std::array<uint64_t, 4> beats{};
};

// Everything driven into the block, in cycle order, for the model and for
// failure context
struct StimulusLog {
  std::vector<uint64_t> reset_low_cycles;   // first cycle of each reset
  std::vector<uint64_t> reset_high_cycles;  // first cycle after each reset
  std::vector<RegisterAccess> accesses;
  std::vector<LineFrame> frames;
  std::vector<RcvPacket> recovered;
  std::vector<RecoveryRequest> requests;
};

struct MacSettings {
  double gbps = 25.0;
  uint64_t skew_cycles = 0;
  double loss = 0.0;
  double frame_error = 0.0;
  std::set<unsigned> lose;        // pcap frame numbers to drop
  std::set<unsigned> error;       // pcap frame numbers sent with tuser
  uint64_t min_idle_cycles = 0;   // extra idle cycles after every frame
};

class LineMac {
 public:
  LineMac(unsigned line, std::mt19937_64 &random);
  // Queue frames [first, end) of a pcap, keeping their pcap numbers
  void load(const std::vector<PcapFrame> &frames, const MacSettings &settings, uint64_t start_cycle,
            unsigned first = 0, unsigned end = ~0u);
  void append(const std::vector<uint8_t> &bytes, uint64_t earliest_cycle, bool error,
              const std::map<size_t, uint64_t> &pauses = {});
  bool idle() const { return queue_.empty(); }
  bool between_frames() const { return beat_ == 0 && !presenting_; }
  void abort();
  uint64_t overrun_cycles = 0;  // cycles a presented beat was not taken

  // Start no new frame before cycle; a frame under way goes on
  void pause_until(uint64_t cycle) { paused_until_ = cycle; }

  // Drive and observe one cycle
  void drive(uint64_t cycle, bool in_reset, bool &valid, uint64_t &data, uint8_t &keep, bool &last, bool &user);
  void observe(uint64_t cycle, bool accepted, uint64_t tod, std::vector<LineFrame> &done);

 private:
  unsigned line_;
  std::mt19937_64 &random_;
  MacSettings settings_;
  double credit_ = 8.0;
  std::deque<LineFrame> queue_;
  size_t beat_ = 0;
  bool presenting_ = false;
  uint64_t idle_until_ = 0;
  uint64_t paused_until_ = 0;
  uint64_t resume_at_ = 0;
  unsigned appended_ = 0;
};

struct ServerSettings {
  uint64_t delay_cycles = 2000;
  double loss = 0.0;
  double ready = 1.0;      // chance of m_req_tready in a cycle
  double valid = 1.0;      // chance of presenting a ready s_rcv beat
  bool enabled = true;
};

class RecoveryServer {
 public:
  explicit RecoveryServer(std::mt19937_64 &random) : random_(random) {}
  void add_feed(unsigned feed, const FeedFormat &format, const std::vector<std::vector<uint8_t>> &payloads);
  void clear() { pending_.clear(); sending_.reset(); request_beats_.clear(); }
  void queue_packet(unsigned feed, const std::vector<uint8_t> &payload, uint64_t cycle, bool error);
  bool idle() const { return pending_.empty() && !sending_; }
  bool mid_packet() const { return sending_ && beat_ > 0; }
  size_t request_beats() const { return request_beats_.size(); }
  ServerSettings settings;

  void drive(uint64_t cycle, bool in_reset, bool &req_ready, bool &valid, uint64_t &data, uint8_t &keep,
             bool &last, bool &user);
  void observe(uint64_t cycle, bool req_valid, bool req_ready, uint64_t req_data, bool req_last,
               bool rcv_valid, bool rcv_ready, uint64_t tod, StimulusLog &log, std::string &fault);

 private:
  struct Stored {
    uint64_t session, first, units;
    std::vector<uint8_t> payload;
  };
  struct Pending {
    uint64_t due;
    RcvPacket packet;
  };
  std::mt19937_64 &random_;
  std::map<unsigned, std::vector<Stored>> store_;
  std::deque<Pending> pending_;
  std::unique_ptr<RcvPacket> sending_;
  size_t beat_ = 0;
  bool presenting_ = false;
  bool req_ready_ = true;
  std::vector<uint64_t> request_beats_;
};

struct AxilSettings {
  unsigned max_address_delay = 3;
  unsigned max_data_delay = 3;
  unsigned max_response_delay = 2;
};

class AxilDriver {
 public:
  explicit AxilDriver(std::mt19937_64 &random) : random_(random) {}
  AxilSettings settings;
  unsigned write(uint32_t address, uint32_t data);   // blocking, returns response
  unsigned read(uint32_t address, uint32_t &data);   // blocking
  void post_write(uint32_t address, uint32_t data);  // queued, runs with the clock
  void post_read(uint32_t address);
  bool idle() const { return writes_.empty() && reads_.empty(); }
  bool write_address_taken() const { return !writes_.empty() && writes_.front().address_done; }
  void abort();
  std::vector<RegisterAccess> completed;

  struct Pins {
    uint32_t awaddr = 0, wdata = 0, araddr = 0;
    bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
  };
  void drive(uint64_t cycle, bool in_reset, Pins &pins);
  void observe(uint64_t cycle, bool awready, bool wready, bool bvalid, unsigned bresp, bool arready,
               bool rvalid, unsigned rresp, uint32_t rdata, StimulusLog &log);
  std::function<void()> step;  // advances the bench one cycle
  uint64_t timeout_cycles = 20000;

 private:
  struct Op {
    RegisterAccess access;
    uint64_t start = 0;
    unsigned address_delay = 0, data_delay = 0, response_delay = 0;
    bool started = false, address_done = false, data_done = false;
    uint64_t response_seen = 0;
    bool response_pending = false;
    bool response_valid = false;
  };
  void begin(Op &op, uint64_t cycle);
  bool in_reset_ = false;
  std::mt19937_64 &random_;
  std::deque<Op> writes_, reads_;
};

struct LatencySample {
  unsigned feed;
  uint64_t sequence;
  unsigned index;
  uint64_t cycles;
};

// Per-feed stimulus knowledge used by the checkers
struct FeedSetup {
  bool enabled = false;
  const FeedFormat *format = nullptr;
  uint32_t ctrl = 0;
  uint64_t first_seq = 0;
  std::vector<unsigned> lines;
};

struct MatchEntry {
  unsigned index;
  uint32_t group;
  uint16_t port;
  unsigned feed;
  bool side_b;
};

class Bench {
 public:
  Bench(const std::string &test, uint64_t seed, int argc, char **argv);
  ~Bench();

  // Clock and reset
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  void reset(unsigned cycles = 8);
  void hold_reset(bool low);
  uint64_t cycle() const { return cycle_; }
  bool in_reset() const { return reset_low_; }

  // Configuration through AXI4-Lite
  unsigned write(uint32_t address, uint32_t data) { return axil.write(address, data); }
  uint32_t read(uint32_t address, unsigned *response = nullptr);
  uint64_t read64(uint32_t low_address);
  bool load_microcode(unsigned slot, const MicroProgram &program);
  bool configure_feed(unsigned feed, const FeedFormat &format, uint32_t ctrl, uint64_t first_seq,
                      uint32_t hold, uint32_t abandon);
  bool enable_feed(unsigned feed, bool enable);
  bool wait_flushed(unsigned feed);
  bool program_match(const std::vector<MatchEntry> &entries);

  // Stimulus files
  bool load_case(const std::string &case_name);
  std::string case_dir;
  std::vector<MatchEntry> case_match;
  std::map<unsigned, std::string> case_formats;  // feed to format name
  std::map<unsigned, std::vector<PcapFrame>> case_lines;
  std::map<unsigned, std::vector<PcapFrame>> case_feeds;  // recovery copies
  std::map<std::string, std::string> case_params;
  bool start_lines(const std::map<unsigned, MacSettings> &settings);
  bool standard_setup(uint32_t ctrl_extra = 0, uint32_t hold = 4250, uint32_t abandon = 42500);

  // Quiet and drain
  bool idle_inputs() const;
  bool drain(uint64_t quiet_cycles, uint64_t limit);

  // Checks
  void fail(const std::string &message);
  [[noreturn]] void abort_test(const std::string &message);
  void note(const std::string &message);
  bool check_invariants();
  bool check_store_balance();
  bool check_next_seq_coverage();

  // Enables of a feed that follow a disable within one reset epoch start a
  // new segment of the feed's records, numbered from 0 in every epoch
  unsigned feed_segment(unsigned feed, unsigned epoch, uint64_t cycle) const;
  bool check_match_with_tshark();
  bool compare_with_model();
  bool check_microcode(const std::string &format_name, const std::string &case_name, double most_words);
  std::vector<LatencySample> message_latency();
  bool ok() const { return failures_ == 0; }
  unsigned failures() const { return failures_; }
  int finish();
  void write_cover();
  void save_coverage();
  std::map<std::string, uint64_t> cover_hits;  // a test's own cover points

  BuildShape shape;
  std::string test_name;
  uint64_t seed;
  std::mt19937_64 random;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpfh_top> top;
  std::vector<std::unique_ptr<LineMac>> macs;
  RecoveryServer server;
  AxilDriver axil;
  double sink_ready = 1.0;
  StimulusLog log;
  std::vector<Record> records;
  std::vector<Record> model_records;
  bool model_ran = false;
  // Register reads that the model could not predict, by address and cycle
  std::vector<std::pair<uint32_t, uint64_t>> unpredicted_reads;
  // Frames a line dropped for lack of FIFO room after the last reset, known
  // only as a count, and the feed of each line
  std::map<unsigned, uint64_t> unplaced_drops;
  std::map<unsigned, unsigned> line_feed;
  std::map<unsigned, FeedSetup> feeds;
  std::map<std::string, MicroProgram> programs;
  uint64_t watchdog_cycles = 3000000;
  uint64_t tod_base = 0x0001000000000000ull;
  std::string source_root;
  std::string build_dir;

 private:
  void drive_inputs();
  void observe_outputs();
  void check_protocol();

  uint64_t cycle_ = 0;
  bool reset_low_ = false;
  bool rec_pending_ = false;
  uint64_t rec_valid_cycle_ = 0;
  std::array<uint8_t, 64> rec_hold_{};
  bool req_pending_ = false;
  uint64_t req_hold_ = 0;
  bool rec_ready_ = true;
  unsigned failures_ = 0;
  unsigned protocol_reports_ = 0;
};
