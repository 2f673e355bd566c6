// Invariant, latency and decode checks

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <set>
#include <sstream>
#include <tuple>

#include "bench.h"
#include "frame_parse.h"

extern "C" {
#include "pfh_regs.h"
}

namespace {

bool precedes(uint64_t a, uint64_t b) { return ((a - b) >> 63) & 1; }

using UnitKey = std::pair<uint64_t, unsigned>;

bool key_after(const UnitKey &a, const UnitKey &b) {
  if (a.first != b.first) return precedes(b.first, a.first);
  return a.second > b.second;
}

const MatchEntry *lookup(const std::vector<MatchEntry> &table, uint32_t group, uint16_t port) {
  const MatchEntry *best = nullptr;
  for (auto &entry : table)
    if (entry.group == group && entry.port == port && (!best || entry.index < best->index)) best = &entry;
  return best;
}

std::string ip_text(uint32_t address) {
  char text[20];
  snprintf(text, sizeof text, "%u.%u.%u.%u", address >> 24, address >> 16 & 0xFF, address >> 8 & 0xFF,
           address & 0xFF);
  return text;
}

}  // namespace

// Live units strictly increase and appear at most once
bool Bench::check_invariants() {
  unsigned before = failures_;
  for (auto &feed_entry : feeds) {
    unsigned feed = feed_entry.first;
    bool have = false;
    UnitKey last{0, 0};
    std::set<UnitKey> seen;
    unsigned reports = 0;
    unsigned epoch = 0, segment = 0;
    for (auto &record : records) {
      if (record.feed() != feed || reports > 5) continue;

      // A reset or a fresh enable starts the feed over
      unsigned record_segment = feed_segment(feed, record.epoch, record.accept_cycle);
      if (record.kind() == PFH_KIND_SESSION || record.epoch != epoch || record_segment != segment) {
        have = false;
        seen.clear();
        epoch = record.epoch;
        segment = record_segment;
        if (record.kind() == PFH_KIND_SESSION) continue;
      }

      // Units given back by an error record may be emitted again, while the
      // units a frame error record names as released stand
      if (record.kind() == PFH_KIND_ERROR) {
        uint64_t first = record.field64(PFH_REC_BODY);
        uint64_t count = record.field64(PFH_REC_BODY + 8);
        if (record.index() == PFH_CAUSE_FRAME_ERROR) first += count;  // released units stand
        else if (count == 0) continue;
        for (auto it = seen.begin(); it != seen.end();)
          it = precedes(it->first, first) ? std::next(it) : seen.erase(it);
        last = {first - 1, 0xFFFFu};
        continue;
      }
      if (record.kind() == PFH_KIND_MESSAGE) {
        UnitKey key{record.sequence(), record.index()};
        if (!seen.insert(key).second) {
          fail("feed " + std::to_string(feed) + " emitted a unit twice: " + record.describe());
          ++reports;
        }
        if (record.flags() & PFH_FLAG_OUT_OF_ORDER) continue;
        if (have && !key_after(key, last)) {
          fail("feed " + std::to_string(feed) + " live units do not increase: " + record.describe());
          ++reports;
        }
        last = key;
        have = true;
      } else if (record.kind() == PFH_KIND_GAP) {
        uint64_t first = record.field64(PFH_REC_BODY);
        uint64_t count = record.field64(PFH_REC_BODY + 8);
        if (have && !precedes(last.first, first)) {
          fail("feed " + std::to_string(feed) + " gap record does not follow its emitted units: " + record.describe());
          ++reports;
        }
        last = {first + count - 1, 0xFFFFu};
        have = true;
      }
    }
  }
  if (failures_ == before) note("invariant: live units increase, each at most once");
  return failures_ == before;
}

// Held plus free blocks equal the store, read while the feeds are quiet
bool Bench::check_store_balance() {
  uint64_t held = 0;
  for (unsigned feed = 0; feed < shape.feeds; ++feed) held += read(PFH_REG_HELD(feed)) & 0x1FFF;
  uint64_t free_blocks = read(PFH_REG_STORE_FREE) & 0x1FFF;
  printf("  invariant: held %" PRIu64 " + free %" PRIu64 " against %u blocks\n", held, free_blocks,
         shape.store_blocks());
  if (held + free_blocks != shape.store_blocks()) {
    fail("held plus free blocks do not equal the store");
    return false;
  }
  return true;
}

// Every unit below NEXT_SEQ is emitted or inside one gap record
bool Bench::check_next_seq_coverage() {
  unsigned before = failures_;
  for (auto &feed_entry : feeds) {
    unsigned feed = feed_entry.first;
    const FeedSetup &setup = feed_entry.second;
    if (!setup.enabled) continue;
    uint64_t next = read64(PFH_REG_NEXT_SEQ_LO(feed));

    // Take the records of the current session since the last reset and enable only
    std::vector<const Record *> session;
    unsigned epoch = unsigned(log.reset_low_cycles.size());
    unsigned segment = feed_segment(feed, epoch, UINT64_MAX);
    for (auto &record : records) {
      if (record.feed() != feed || record.epoch != epoch) continue;
      if (feed_segment(feed, epoch, record.accept_cycle) != segment) continue;
      if (record.kind() == PFH_KIND_SESSION) session.clear();
      else session.push_back(&record);
    }
    bool first_seen = setup.ctrl & PFH_FEED_CTRL_FIRST_SEEN;
    uint64_t start = setup.first_seq;
    if (first_seen) {
      bool found = false;
      for (auto *record : session) {
        uint64_t unit = record->kind() == PFH_KIND_MESSAGE ? record->sequence() : record->field64(PFH_REC_BODY);
        if (record->kind() <= PFH_KIND_ABANDON && (!found || precedes(unit, start))) {
          start = unit;
          found = true;
        }
      }
      if (!found) {
        note("coverage of feed " + std::to_string(feed) + " not checked: no record in the session");
        continue;
      }
    }
    uint64_t span = next - start;
    if (precedes(next, start)) {
      fail("feed " + std::to_string(feed) + " NEXT_SEQ " + std::to_string(next) + " is not a usable distance from " +
           std::to_string(start));
      continue;
    }

    // Mark where each count changes, as offsets from the session start
    struct Step {
      int emitted = 0, gaps = 0, abandons = 0, empty = 0;
    };
    std::map<uint64_t, Step> steps;
    steps[0];
    steps[span];
    auto mark = [&](uint64_t first, uint64_t count, int Step::*field) {
      if (first >= span || count == 0) return;
      uint64_t end = first + std::min(count, span - first);
      steps[first].*field += 1;
      steps[end].*field -= 1;
    };

    // Units of empty per-packet packets carry no record
    if (setup.format && setup.format->per_packet) {
      std::set<uint64_t> empty_units;
      for (auto &frame : log.frames) {
        ParsedFrame parsed = parse_frame(frame.bytes);
        if (!parsed.udp) continue;
        std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                     frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
        PayloadView view = view_payload(*setup.format, payload);
        if (view.header_ok && view.count == 0) empty_units.insert(view.sequence);
      }
      for (uint64_t unit : empty_units) mark(unit - start, 1, &Step::empty);
    }

    for (auto *record : session) {
      // An oversize, unknown-type or step-limit message leaves as an error record
      bool replaces_message = record->kind() == PFH_KIND_ERROR &&
                              (record->index() == PFH_CAUSE_OVERSIZE || record->index() == PFH_CAUSE_UNKNOWN_TYPE ||
                               record->index() == PFH_CAUSE_STEP_LIMIT);
      if (record->kind() == PFH_KIND_MESSAGE || replaces_message) {
        mark(record->sequence() - start, 1, &Step::emitted);
      } else if (record->kind() == PFH_KIND_GAP || record->kind() == PFH_KIND_ABANDON) {
        uint64_t first = record->field64(PFH_REC_BODY) - start;
        uint64_t count = record->field64(PFH_REC_BODY + 8);
        mark(first, count, record->kind() == PFH_KIND_GAP ? &Step::gaps : &Step::abandons);
      }
    }

    // Sweep the ranges between changes and report their units
    unsigned reports = 0;
    Step depth;
    for (auto it = steps.begin(); it->first < span && reports < 5; ++it) {
      depth.emitted += it->second.emitted;
      depth.gaps += it->second.gaps;
      depth.abandons += it->second.abandons;
      depth.empty += it->second.empty;
      uint64_t end = std::next(it)->first;
      if (depth.empty) continue;
      bool doubled = depth.gaps > 1 || depth.abandons > 1;
      bool missing = !depth.emitted && !depth.gaps && !depth.abandons;
      for (uint64_t i = it->first; i < end && reports < 5 && (doubled || missing); ++i, ++reports) {
        uint64_t unit = start + i;
        if (doubled)
          fail("feed " + std::to_string(feed) + " unit " + std::to_string(unit) + " lies in more than one gap record");
        else
          fail("feed " + std::to_string(feed) + " unit " + std::to_string(unit) + " below NEXT_SEQ " +
               std::to_string(next) + " was neither emitted nor declared");
      }
    }
    if (span == 0)
      printf("  invariant: feed %u has no unit below NEXT_SEQ %" PRIu64 "\n", feed, next);
    else
      printf("  invariant: feed %u units %" PRIu64 " to %" PRIu64 " below NEXT_SEQ accounted for\n", feed, start,
             next - 1);
  }
  return failures_ == before;
}

// Match-table results against tshark's decode of the same pcaps
bool Bench::check_match_with_tshark() {
  unsigned before = failures_;
  if (system("command -v tshark > /dev/null 2>&1") != 0) {
    fail("tshark is not installed, so the match check cannot run");
    return false;
  }

  // Expected feed of every pcap frame, from tshark's decode
  auto decode = [&](const std::string &file, size_t frames, std::map<unsigned, int> &feed_of) {
    std::ostringstream command;
    command << "tshark -n -r '" << case_dir << "/" << file
            << "' -T fields -e frame.number -e ip.dst -e udp.dstport -E separator=, -E occurrence=f 2>/dev/null";
    FILE *pipe = popen(command.str().c_str(), "r");
    if (!pipe) {
      fail("cannot run tshark");
      return false;
    }
    char buffer[256];
    unsigned decoded = 0;
    while (fgets(buffer, sizeof buffer, pipe)) {
      unsigned number = 0, a, b, c, d, port = 0;
      char destination[64] = "";
      int fields = sscanf(buffer, "%u,%63[^,],%u", &number, destination, &port);
      if (fields < 1 || number == 0) {
        fail("cannot parse tshark line '" + std::string(buffer) + "'");
        continue;
      }
      ++decoded;
      int feed = -1;
      if (fields == 3 && sscanf(destination, "%u.%u.%u.%u", &a, &b, &c, &d) == 4) {
        const MatchEntry *entry = lookup(case_match, a << 24 | b << 16 | c << 8 | d, uint16_t(port));
        if (entry) feed = int(entry->feed);
      }
      feed_of[number - 1] = feed;
    }
    int status = pclose(pipe);
    if (status != 0) fail("tshark exited with status " + std::to_string(status) + " on " + file);
    if (decoded != frames)
      fail("tshark decoded " + std::to_string(decoded) + " frames of " + file + ", the pcap holds " +
           std::to_string(frames));
    return true;
  };
  std::map<unsigned, std::map<unsigned, int>> line_decode, copy_decode;
  for (auto &line_entry : case_lines)
    if (!decode("line" + std::to_string(line_entry.first) + ".pcap", line_entry.second.size(),
                line_decode[line_entry.first]))
      return false;
  for (auto &feed_entry : case_feeds)
    if (!decode("feed" + std::to_string(feed_entry.first) + ".pcap", feed_entry.second.size(),
                copy_decode[feed_entry.first]))
      return false;

  // A frame the test appended to a line is looked up by its bytes among the pcap frames
  auto decoded_feed = [&](const LineFrame &frame, int &feed) {
    auto line = case_lines.find(frame.line);
    if (line != case_lines.end() && frame.number < line->second.size()) {
      auto found = line_decode[frame.line].find(frame.number);
      if (found == line_decode[frame.line].end()) return false;
      feed = found->second;
      return true;
    }
    for (auto &pcap : {std::make_pair(&case_lines, &line_decode), std::make_pair(&case_feeds, &copy_decode)})
      for (auto &entry : *pcap.first)
        for (unsigned n = 0; n < entry.second.size(); ++n)
          if (entry.second[n].bytes == frame.bytes && (*pcap.second)[entry.first].count(n)) {
            feed = (*pcap.second)[entry.first][n];
            return true;
          }
    return false;
  };

  // The testbench's own parse must agree with tshark before the block is judged
  std::map<std::tuple<unsigned, unsigned, uint64_t, unsigned>, bool> expected;  // (feed, line, unit, index)
  unsigned matched = 0;
  for (auto &frame : log.frames) {
    ParsedFrame parsed = parse_frame(frame.bytes);
    const MatchEntry *entry = parsed.udp ? lookup(case_match, parsed.destination, parsed.port) : nullptr;
    int own = entry && parsed.checksum_ok ? int(entry->feed) : -1;
    int decoded = -1;
    if (!decoded_feed(frame, decoded)) continue;
    if (parsed.checksum_ok && decoded != (entry ? int(entry->feed) : -1)) {
      fail("line " + std::to_string(frame.line) + " frame " + std::to_string(frame.number) + " to " +
           ip_text(parsed.destination) + ":" + std::to_string(parsed.port) + " decodes differently in tshark");
      continue;
    }
    if (own < 0 || !feeds.count(unsigned(own)) || !feeds[unsigned(own)].format) continue;
    ++matched;
    std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                 frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    const FeedFormat &format = *feeds[unsigned(own)].format;
    PayloadView view = view_payload(format, payload);
    if (!view.header_ok) continue;
    uint64_t mask = format.sequence.wide ? ~0ull : 0xFFFFFFFFull;
    for (unsigned i = 0; i < view.message_offset.size(); ++i) {
      uint64_t unit = format.per_packet ? view.sequence : view.sequence + i;
      expected[{unsigned(own), frame.line, unit & mask, i}] = true;
    }
  }

  // Every line-sourced message record, of the block and of the model, must
  // come from a frame that tshark maps to its feed
  if (!model_ran) fail("the model has not run, so its matches cannot be checked against tshark");
  auto judge = [&](const std::vector<Record> &list, const char *who) {
    unsigned checked = 0, reports = 0;
    for (auto &record : list) {
      if (record.kind() != PFH_KIND_MESSAGE || record.source() >= shape.lines) continue;
      auto setup = feeds.find(record.feed());
      if (setup == feeds.end() || !setup->second.format) {
        if (reports++ < 5) fail(std::string(who) + " record of a feed the case does not use: " + record.describe());
        continue;
      }
      uint64_t mask = setup->second.format->sequence.wide ? ~0ull : 0xFFFFFFFFull;
      ++checked;
      if (!expected.count({record.feed(), record.source(), record.sequence() & mask, record.index()}) &&
          reports++ < 5)
        fail(std::string(who) + " record matches no frame that tshark maps to its feed and line: " +
             record.describe());
    }
    return checked;
  };
  unsigned block_checked = judge(records, "block");
  unsigned model_checked = judge(model_records, "model");
  printf("  tshark: %u matching frames, %u block and %u model message records agree with the decode\n", matched,
         block_checked, model_checked);
  return failures_ == before;
}

// Latency from the beat holding a message's last byte to its record
std::vector<LatencySample> Bench::message_latency() {
  std::map<std::tuple<unsigned, unsigned, uint64_t, unsigned>, uint64_t> last_byte;
  for (auto &frame : log.frames) {
    if (frame.frame_error) continue;
    ParsedFrame parsed = parse_frame(frame.bytes);
    const MatchEntry *entry = parsed.udp ? lookup(case_match, parsed.destination, parsed.port) : nullptr;
    if (!entry || !feeds.count(entry->feed) || !feeds[entry->feed].format) continue;
    const FeedFormat &format = *feeds[entry->feed].format;
    std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                 frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    PayloadView view = view_payload(format, payload);
    uint64_t mask = format.sequence.wide ? ~0ull : 0xFFFFFFFFull;
    for (unsigned i = 0; i < view.message_offset.size(); ++i) {
      uint64_t unit = format.per_packet ? view.sequence : view.sequence + i;
      size_t byte = parsed.payload_offset + view.message_offset[i] + view.message_length[i] - 1;
      if (byte / 8 < frame.beat_cycles.size())
        last_byte[{entry->feed, frame.line, unit & mask, i}] = frame.beat_cycles[byte / 8];
    }
  }
  std::vector<LatencySample> samples;
  for (auto &record : records) {
    if (record.kind() != PFH_KIND_MESSAGE || record.source() >= shape.lines) continue;
    const FeedFormat *format = feeds.count(record.feed()) ? feeds[record.feed()].format : nullptr;
    if (!format) continue;
    uint64_t mask = format->sequence.wide ? ~0ull : 0xFFFFFFFFull;
    auto found = last_byte.find({record.feed(), record.source(), record.sequence() & mask, record.index()});
    if (found == last_byte.end()) {
      fail("no stimulus message for " + record.describe());
      continue;
    }
    samples.push_back({record.feed(), record.sequence(), record.index(), record.valid_cycle - found->second});
  }
  return samples;
}
