// Replay of the stimulus through the reference model

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <set>

#include "bench.h"
#include "frame_parse.h"

#ifndef PFH_WITHOUT_MODEL
#include "pfh_model.h"
#endif

extern "C" {
#include "pfh_regs.h"
}

#ifdef PFH_WITHOUT_MODEL

bool Bench::compare_with_model() {
  fail("the reference model was not built into this testbench, so no record was compared");
  return false;
}

bool Bench::check_microcode(const std::string &, const std::string &, double) {
  fail("the reference model was not built into this testbench, so the microcode was not run");
  return false;
}

#else

namespace {

enum class EventKind { ResetLow, ResetHigh, RecordLeft, Access, Frame, Recovered };

struct Event {
  uint64_t cycle;
  int order;  // tie break within a cycle
  EventKind kind;
  size_t index;
};

std::string hex64(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// Records and requests are compared per reset epoch and per feed segment
unsigned segment_key(unsigned epoch, unsigned segment) { return epoch << 12 | segment; }

std::string key_text(unsigned key) {
  std::string text = "after reset " + std::to_string(key >> 12);
  if (key & 0xFFF) text += ", enable " + std::to_string(key & 0xFFF);
  return text;
}

bool is_feed_ctrl(uint32_t address, unsigned feeds, unsigned &feed) {
  for (feed = 0; feed < feeds; ++feed)
    if (address == PFH_REG_FEED_CTRL(feed)) return true;
  return false;
}

}  // namespace

bool Bench::compare_with_model() {
  unsigned before = failures_;
  unpredicted_reads.clear();
  pfh::Build build;
  build.lines = shape.lines;
  build.feeds = shape.feeds;
  build.engines = shape.engines;
  build.store_blocks = shape.store_blocks();
  pfh::Model model(build);
  model.follow_record_output();

  // Tell the model which packets have records, for the frame errors it cannot place alone, and
  // which packet's record comes last before each quota gap record of its feed
  std::set<std::pair<unsigned, uint64_t>> seen_packets, seen_quota;
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> quota_after;
  std::map<unsigned, std::pair<unsigned, std::pair<unsigned, uint64_t>>> last_packet;  // by feed, with its segment
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> first_record;
  for (auto &record : records) {
    unsigned key = segment_key(record.epoch, feed_segment(record.feed(), record.epoch, record.accept_cycle));
    auto last = last_packet.find(record.feed());
    if (last != last_packet.end() && last->second.first != key) last_packet.erase(last);
    bool gap = record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON;
    if (gap && record.index() == PFH_CAUSE_QUOTA) {
      seen_quota.insert({record.feed(), record.sequence()});
      if (last_packet.count(record.feed()))
        quota_after[{record.feed(), record.sequence()}] = last_packet[record.feed()].second;
    }
    if (record.source() == PFH_SOURCE_NONE) continue;
    unsigned source = record.source() == PFH_SOURCE_RECOVERY ? pfh::kSourceRecovery : record.source();
    seen_packets.insert({source, record.time()});
    first_record.insert({{source, record.time()}, {record.feed(), uint64_t(&record - &records[0])}});
    last_packet[record.feed()] = {key, {source, record.time()}};
  }
  model.packets_seen(seen_packets, seen_quota, quota_after, first_record);

  // Tell the model which copy of each unit the block emitted, for the decision order left free
  std::vector<pfh::Model::RecordSeen> seen_records;
  for (auto &record : records) {
    if (record.source() == PFH_SOURCE_NONE) continue;
    pfh::Model::RecordSeen seen;
    seen.feed = record.feed();
    seen.source = record.source() == PFH_SOURCE_RECOVERY ? pfh::kSourceRecovery : record.source();
    seen.time = record.time();
    seen.kind = record.kind();
    seen.unit = record.sequence();
    seen.left = record.accept_cycle;
    seen_records.push_back(seen);
  }
  model.records_seen(seen_records);
  // Give the block's record order and requests, for gap records near a decision
  for (unsigned feed = 0; feed < shape.feeds; ++feed) {
    std::vector<std::pair<unsigned, pfh::Record>> order;
    for (auto &record : records)
      if (record.feed() == feed) order.push_back({record.epoch, pfh::Record::from_bytes(record.bytes.data())});
    model.records_seen(feed, order);
    std::vector<pfh::SeenRequest> sent;
    for (auto &request : log.requests)
      if (request.feed == feed) sent.push_back({request.epoch, request.first, request.count, request.cycle});
    model.requests_seen(feed, sent);
  }

  // Order every input event by the cycle the block saw it
  std::vector<Event> events;
  for (size_t i = 0; i < log.reset_low_cycles.size(); ++i)
    events.push_back({log.reset_low_cycles[i], 0, EventKind::ResetLow, i});
  for (size_t i = 0; i < log.reset_high_cycles.size(); ++i)
    events.push_back({log.reset_high_cycles[i], 1, EventKind::ResetHigh, i});
  // A FEED_CTRL write takes effect when its response is valid
  for (size_t i = 0; i < log.accesses.size(); ++i) {
    const RegisterAccess &access = log.accesses[i];
    unsigned feed = 0;
    uint64_t cycle = access.write ? std::max(access.address_cycle, access.data_cycle) : access.address_cycle;
    if (access.write && is_feed_ctrl(access.address, shape.feeds, feed)) cycle = access.response_valid_cycle;
    events.push_back({cycle, 2, EventKind::Access, i});
  }
  // Hand a frame cut by a reset over at its first beat after the reset,
  // where the block starts to parse the rest as a new frame
  for (size_t i = 0; i < log.frames.size(); ++i) {
    const std::vector<uint64_t> &beats = log.frames[i].beat_cycles;
    if (beats.empty()) continue;
    uint64_t cycle = beats[0];
    for (uint64_t reset_cycle : log.reset_low_cycles)
      if (beats.front() < reset_cycle && beats.back() >= reset_cycle)
        cycle = *std::lower_bound(beats.begin(), beats.end(), reset_cycle);
    events.push_back({cycle, 3, EventKind::Frame, i});
  }
  for (size_t i = 0; i < log.recovered.size(); ++i)
    events.push_back({log.recovered[i].prefix_cycle, 4, EventKind::Recovered, i});

  // Records leaving the block tell the model when their packets end and their banks are free
  for (size_t i = 0; i < records.size(); ++i) events.push_back({records[i].accept_cycle, 1, EventKind::RecordLeft, i});
  std::stable_sort(events.begin(), events.end(), [](const Event &a, const Event &b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.order < b.order;
  });

  // Replay, checking every register read the model can predict. Expected
  // records and requests are kept per reset epoch.
  unsigned read_reports = 0;
  unsigned settling_writes = 0;
  const unsigned final_epoch = unsigned(log.reset_low_cycles.size());
  auto line_drops = [&](unsigned feed) {
    uint64_t sum = 0;
    for (auto &entry : unplaced_drops)
      if (line_feed.count(entry.first) && line_feed.at(entry.first) == feed) sum += entry.second;
    return sum;
  };
  auto unplaced_by_address = [&](uint32_t address, unsigned k) -> uint32_t {
    for (auto &entry : unplaced_drops)
      if (address == PFH_REG_SRC_CNT_LO(entry.first, k)) return uint32_t(entry.second);
    if (k == PFH_CNT_DROPPED) return 0;
    for (unsigned feed = 0; feed < shape.feeds; ++feed)
      if (address == PFH_REG_FEED_CNT_LO(feed, k)) return uint32_t(line_drops(feed));
    return 0;
  };
  std::map<uint32_t, std::pair<uint32_t, uint32_t>> counter_reads;  // last read seen and expected
  unsigned epoch = 0;
  std::vector<unsigned> segment(shape.feeds, 0);
  std::vector<std::vector<std::pair<unsigned, pfh::Record>>> expected_records(shape.feeds);
  std::vector<std::vector<std::pair<unsigned, pfh::Request>>> expected_requests(shape.feeds);
  auto hand_over = [&](unsigned feed) {
    auto &records_now = model.records(feed);
    for (auto &record : records_now) expected_records[feed].push_back({segment_key(epoch, segment[feed]), record});
    records_now.clear();
    auto &requests_now = model.requests(feed);
    for (auto &request : requests_now)
      expected_requests[feed].push_back({segment_key(epoch, segment[feed]), request});
    requests_now.clear();
  };
  // Gap and error records that a disable discarded are not counted, so reads of the feed's
  // gaps and errors counters take them off the model's values until the next reset
  std::map<uint32_t, uint32_t> discarded;
  auto count_discarded = [&](unsigned feed) {
    unsigned key = segment_key(epoch, segment[feed]);
    size_t left = 0;
    for (auto &record : records)
      if (record.feed() == feed && segment_key(record.epoch, feed_segment(feed, record.epoch, record.accept_cycle)) == key)
        ++left;
    size_t position = 0;
    for (auto &entry : expected_records[feed]) {
      if (entry.first != key || position++ < left) continue;
      unsigned kind = entry.second.kind();
      if (kind == PFH_KIND_GAP || kind == PFH_KIND_ABANDON) ++discarded[PFH_REG_FEED_CNT_LO(feed, PFH_CNT_GAPS)];
      if (kind == PFH_KIND_ERROR) ++discarded[PFH_REG_FEED_CNT_LO(feed, PFH_CNT_ERRORS)];
    }
  };
  for (const Event &event : events) {
    if (event.cycle > 0) model.advance_to(event.cycle - 1);
    switch (event.kind) {
      case EventKind::ResetLow:
        for (unsigned feed = 0; feed < shape.feeds; ++feed) {
          hand_over(feed);
          segment[feed] = 0;
        }
        discarded.clear();
        ++epoch;
        model.reset();
        break;
      case EventKind::ResetHigh:
        break;
      case EventKind::RecordLeft: {
        const Record &record = records[event.index];
        unsigned feed = record.feed();
        if (feed < shape.feeds && record.epoch == epoch &&
            feed_segment(feed, epoch, record.accept_cycle) == segment[feed])
          model.record_left(feed);
        break;
      }
      case EventKind::Access: {
        const RegisterAccess &access = log.accesses[event.index];
        unsigned feed = 0;
        bool feed_ctrl = is_feed_ctrl(access.address, shape.feeds, feed);
        if (access.write) {
          bool was_enabled = feed_ctrl && (model.read_reg(access.address) & PFH_FEED_CTRL_ENABLE);

          // A write to a bank that is freeing, or an enable while the feed flushes, takes the
          // block's answer, as both are allowed
          if (!model.write_predictable(access.address, access.data)) {
            model.write_reg_seen(access.address, access.data, access.response);
            ++settling_writes;
          } else {
            uint32_t response = model.write_reg(access.address, access.data);
            if (response != access.response && read_reports++ < 10)
              fail("write of " + hex64(access.data) + " to " + hex64(access.address) + " at cycle " +
                   std::to_string(event.cycle) + " answered " + std::to_string(access.response) + ", model " +
                   std::to_string(response));
          }

          // Close the feed's segment at a disable, as the block keeps only a prefix of its records
          if (was_enabled && !(model.read_reg(access.address) & PFH_FEED_CTRL_ENABLE)) {
            hand_over(feed);
            count_discarded(feed);
            ++segment[feed];
          }
        } else {
          bool predictable = model.reg_predictable(access.address);
          uint32_t response = 0;
          uint32_t data = model.read_reg(access.address, &response);
          if (response == PFH_RESP_OKAY && discarded.count(access.address)) data -= discarded[access.address];

          // Old-session copies around a session end may count as either duplicates or late
          uint32_t below = 0, above = 0;
          model.read_slack(access.address, &below, &above);

          // A frame dropped for lack of FIFO room takes one packet and one duplicate or late copy
          // off its line and feed, and adds a dropped frame to its line
          if (epoch == final_epoch) {
            below += unplaced_by_address(access.address, PFH_CNT_PACKETS) +
                     unplaced_by_address(access.address, PFH_CNT_DUPLICATES) +
                     unplaced_by_address(access.address, PFH_CNT_LATE);
            above += unplaced_by_address(access.address, PFH_CNT_DROPPED);
          }
          bool inside = uint64_t(access.data) + below >= data && access.data <= uint64_t(data) + above;
          bool differs = response != access.response || (response == PFH_RESP_OKAY && !inside);
          if (predictable && differs && read_reports++ < 10)
            fail("read of " + hex64(access.address) + " at cycle " + std::to_string(event.cycle) + " gave " +
                 hex64(access.data) + " resp " + std::to_string(access.response) + ", model " + hex64(data) +
                 " resp " + std::to_string(response) +
                 (below || above ? " less " + std::to_string(below) + " to plus " + std::to_string(above) : ""));
          if (predictable && response == PFH_RESP_OKAY && access.response == PFH_RESP_OKAY)
            counter_reads[access.address] = {access.data, data};
          if (!predictable) unpredicted_reads.push_back({access.address, event.cycle});

          // The block's own STATE tells when a flush has ended
          for (unsigned f = 0; f < shape.feeds; ++f)
            if (access.address == PFH_REG_STATE(f) && access.response == PFH_RESP_OKAY &&
                !(access.data & PFH_STATE_FLUSHING) && model.flushing(f))
              model.flush_seen_done(f);
        }
        break;
      }
      case EventKind::Frame: {
        const LineFrame &frame = log.frames[event.index];
        const std::vector<uint64_t> &beats = frame.beat_cycles;
        size_t first = 0;
        for (uint64_t reset_cycle : log.reset_low_cycles)
          if (beats.front() < reset_cycle && beats.back() >= reset_cycle)
            first = size_t(std::lower_bound(beats.begin(), beats.end(), reset_cycle) - beats.begin());
        if (first == 0) {
          model.line_frame(frame.line, frame.bytes, beats, frame.frame_error, frame.tod, !frame.no_fifo_room);
          break;
        }

        // Hand over the beats after the reset, stamped with ptp_tod of the first of them
        std::vector<uint8_t> rest(frame.bytes.begin() + long(first * 8), frame.bytes.end());
        std::vector<uint64_t> rest_cycles(beats.begin() + long(first), beats.end());
        printf("  line %u frame %u cut by reset, %zu bytes from cycle %" PRIu64 " go to the model as a frame\n",
               frame.line, frame.number, rest.size(), rest_cycles.front());
        model.line_headless_frame(frame.line, rest, rest_cycles, frame.frame_error, tod_base + rest_cycles.front(),
                                  !frame.no_fifo_room);
        break;
      }
      case EventKind::Recovered: {
        const RcvPacket &packet = log.recovered[event.index];
        model.recovered_packet(packet.feed, packet.payload, packet.beat_cycles, packet.error, packet.tod);
        break;
      }
    }
  }
  model.advance_to(cycle_);
  for (unsigned feed = 0; feed < shape.feeds; ++feed) hand_over(feed);

  // A copy that moved between the two counters leaves their sum unchanged. Check
  // the sum where both last reads expected the model's final values.
  auto check_sum = [&](const std::string &name, uint32_t duplicates, uint32_t late, const pfh::Counters &final,
                       const pfh::Counters &either, uint64_t drops) {
    auto read_duplicates = counter_reads.find(duplicates), read_late = counter_reads.find(late);
    if (read_duplicates == counter_reads.end() || read_late == counter_reads.end()) return;
    if (read_duplicates->second.second != uint32_t(final[PFH_CNT_DUPLICATES]) ||
        read_late->second.second != uint32_t(final[PFH_CNT_LATE]))
      return;
    uint64_t seen = uint64_t(read_duplicates->second.first) + read_late->second.first;
    uint64_t expected = uint64_t(read_duplicates->second.second) + read_late->second.second - drops;
    if (seen != expected)
      fail(name + " counts " + std::to_string(seen) + " duplicates and late copies together, model " +
           std::to_string(expected));
    else if (either[PFH_CNT_DUPLICATES] || either[PFH_CNT_LATE])
      printf("  %s: %" PRIu64 " duplicates and %" PRIu64 " late copies, model %" PRIu64 " and %" PRIu64
             ", of which %" PRIu64 " and %" PRIu64 " fell around a session end and may count either way\n",
             name.c_str(), uint64_t(read_duplicates->second.first), uint64_t(read_late->second.first),
             uint64_t(read_duplicates->second.second), uint64_t(read_late->second.second),
             either[PFH_CNT_DUPLICATES], either[PFH_CNT_LATE]);
  };
  for (unsigned source = 0; source < pfh::kSources; ++source)
    check_sum("source " + std::to_string(source), PFH_REG_SRC_CNT_LO(source, PFH_CNT_DUPLICATES),
              PFH_REG_SRC_CNT_LO(source, PFH_CNT_LATE), model.source_counters(source), model.source_either(source),
              unplaced_drops.count(source) ? unplaced_drops.at(source) : 0);
  for (unsigned feed = 0; feed < shape.feeds; ++feed)
    check_sum("feed " + std::to_string(feed), PFH_REG_FEED_CNT_LO(feed, PFH_CNT_DUPLICATES),
              PFH_REG_FEED_CNT_LO(feed, PFH_CNT_LATE), model.feed_counters(feed), model.feed_either(feed),
              line_drops(feed));

  // Every unplaced drop takes exactly one packet off its line and feed
  auto check_packets = [&](const std::string &name, uint32_t address, uint64_t final, uint64_t drops) {
    auto read = counter_reads.find(address);
    if (!drops || read == counter_reads.end() || read->second.second != uint32_t(final)) return;
    if (uint64_t(read->second.first) + drops != final)
      fail(name + " counts " + std::to_string(read->second.first) + " packets, model " + std::to_string(final) +
           " less " + std::to_string(drops) + " frames without FIFO room");
    else
      printf("  %s: %" PRIu64 " frames without FIFO room taken off the model's packets and copies\n", name.c_str(),
             drops);
  };
  for (auto &entry : unplaced_drops)
    check_packets("line " + std::to_string(entry.first), PFH_REG_SRC_CNT_LO(entry.first, PFH_CNT_PACKETS),
                  model.source_counters(entry.first)[PFH_CNT_PACKETS], entry.second);
  for (unsigned feed = 0; feed < shape.feeds; ++feed)
    check_packets("feed " + std::to_string(feed), PFH_REG_FEED_CNT_LO(feed, PFH_CNT_PACKETS),
                  model.feed_counters(feed)[PFH_CNT_PACKETS], line_drops(feed));
  if (settling_writes)
    note(std::to_string(settling_writes) +
         " bank writes or feed enables fell while the bank was freeing or the feed flushing, taken as answered");
  unsigned warnings = 0;
  for (auto &warning : model.warnings())
    if (warnings++ < 10) note("model warning: " + warning);
  if (warnings > 10) note(std::to_string(warnings) + " model warnings in all");

  // Compare records per feed, epoch and segment, in order. Before a reset
  // or a disable the block may lose the records still in flight, so there its
  // records need only be a prefix of the model's.
  size_t compared = 0;
  model_records.clear();
  model_ran = true;
  for (unsigned feed = 0; feed < shape.feeds; ++feed) {
    for (auto &entry : expected_records[feed]) {
      Record copy;
      std::copy(entry.second.bytes.begin(), entry.second.bytes.end(), copy.bytes.begin());
      copy.epoch = entry.first >> 12;
      model_records.push_back(copy);
    }
    std::map<unsigned, std::vector<const Record *>> actual_by_key;
    std::set<unsigned> keys;
    for (auto &record : records)
      if (record.feed() == feed) {
        unsigned key = segment_key(record.epoch, feed_segment(feed, record.epoch, record.accept_cycle));
        actual_by_key[key].push_back(&record);
        keys.insert(key);
      }
    for (auto &entry : expected_records[feed]) keys.insert(entry.first);
    const unsigned final_key = segment_key(epoch, segment[feed]);
    keys.insert(final_key);
    for (unsigned key : keys) {
      std::vector<const Record *> &actual = actual_by_key[key];
      std::vector<const pfh::Record *> expected;
      for (auto &entry : expected_records[feed])
        if (entry.first == key) expected.push_back(&entry.second);
      size_t count = std::min(actual.size(), expected.size());
      size_t position = 0;
      for (; position < count; ++position) {
        pfh::Record seen = pfh::Record::from_bytes(actual[position]->bytes.data());
        std::string difference = expected[position]->diff(seen);
        if (difference.empty()) continue;
        fail("feed " + std::to_string(feed) + " record " + std::to_string(position) + " " + key_text(key) +
             " differs: " + difference);
        printf("    expected %s\n    seen     %s\n", expected[position]->str().c_str(),
               actual[position]->describe().c_str());

        // Name the frame the record came from, with the cycle its header completed at the port
        const FeedFormat *format = feeds.count(feed) ? feeds.at(feed).format : nullptr;
        for (auto &frame : log.frames) {
          if (frame.tod != actual[position]->time() || frame.beat_cycles.empty()) continue;
          ParsedFrame parsed = parse_frame(frame.bytes);
          uint64_t header_cycle = 0;
          if (format && parsed.udp && parsed.payload_length > 0) {
            size_t byte = parsed.payload_offset + std::min<size_t>(std::max<uint32_t>(format->hdr_len, 1),
                                                                   parsed.payload_length) - 1;
            if (byte / 8 < frame.beat_cycles.size()) header_cycle = frame.beat_cycles[byte / 8];
          }
          printf("    stimulus: line %u frame %u, first beat at cycle %" PRIu64 ", header at cycle %" PRIu64
                 ", %zu bytes%s\n", frame.line, frame.number, frame.beat_cycles[0], header_cycle, frame.bytes.size(),
                 frame.frame_error ? ", frame error" : "");
        }
        // Name the recovered packets of either record
        for (auto &packet : log.recovered) {
          if (packet.beat_cycles.empty()) continue;
          if (packet.tod != actual[position]->time() && packet.tod != expected[position]->time()) continue;
          printf("    stimulus: recovered packet of feed %u, prefix beat at cycle %" PRIu64 ", last beat at cycle %" PRIu64
                 ", %zu payload bytes%s\n", packet.feed, packet.prefix_cycle, packet.beat_cycles.back(),
                 packet.payload.size(), packet.error ? ", errored" : "");

          // Count earlier recovered packets whose records had not all left by its last beat, as
          // their verdicts may still fill the recovery input's queue of four
          unsigned ahead = 0;
          for (auto &earlier : log.recovered) {
            if (&earlier == &packet || earlier.beat_cycles.empty() || earlier.prefix_cycle >= packet.prefix_cycle)
              continue;
            uint64_t last_left = 0;
            for (auto &record : records)
              if (record.source() == PFH_SOURCE_RECOVERY && record.time() == earlier.tod)
                last_left = std::max(last_left, record.accept_cycle);
            ahead += last_left > packet.beat_cycles.back();
          }
          printf("    %u earlier recovered packets still had records inside the block at its last beat\n", ahead);
        }
        for (auto &frame : log.frames) {
          if (frame.tod != expected[position]->time() || frame.beat_cycles.empty()) continue;
          printf("    expected from line %u frame %u, first beat at cycle %" PRIu64 ", last beat at cycle %" PRIu64
                 "\n", frame.line, frame.number, frame.beat_cycles.front(), frame.beat_cycles.back());
        }
        if (position > 0) printf("    previous %s\n", actual[position - 1]->describe().c_str());
        break;
      }
      compared += position;
      if (position < count) continue;
      bool last = key == final_key;
      if (actual.size() > expected.size() || (last && actual.size() != expected.size())) {
        fail("feed " + std::to_string(feed) + ": block emitted " + std::to_string(actual.size()) + " records " +
             key_text(key) + ", model " + std::to_string(expected.size()));
        if (actual.size() > count) printf("    first extra %s\n", actual[count]->describe().c_str());
        else printf("    first missing %s\n", expected[count]->str().c_str());
      } else if (actual.size() != expected.size()) {
        printf("  feed %u: %zu records %s were in flight at the following reset or disable and did not leave\n",
               feed, expected.size() - actual.size(), key_text(key).c_str());
      }
    }

    // Recovery requests of the feed, per epoch and segment, in order
    std::map<unsigned, std::vector<const RecoveryRequest *>> sent_by_key;
    std::set<unsigned> request_keys = {final_key};
    for (auto &request : log.requests)
      if (request.feed == feed) {
        unsigned key = segment_key(request.epoch, feed_segment(feed, request.epoch, request.cycle));
        sent_by_key[key].push_back(&request);
        request_keys.insert(key);
      }
    for (auto &entry : expected_requests[feed]) request_keys.insert(entry.first);
    for (unsigned key : request_keys) {
      std::vector<const RecoveryRequest *> &sent = sent_by_key[key];
      std::vector<const pfh::Request *> wanted;
      for (auto &entry : expected_requests[feed])
        if (entry.first == key) wanted.push_back(&entry.second);
      size_t request_count = std::min(sent.size(), wanted.size());
      for (size_t i = 0; i < request_count; ++i) {
        pfh::Request seen = pfh::Request::from_beats(sent[i]->beats.data());
        if (seen != *wanted[i]) {
          fail("feed " + std::to_string(feed) + " request " + std::to_string(i) + " is " + seen.str() + ", model " +
               wanted[i]->str());
          break;
        }
      }
      if (sent.size() > wanted.size() || (key == final_key && sent.size() != wanted.size())) {
        fail("feed " + std::to_string(feed) + ": block sent " + std::to_string(sent.size()) + " recovery requests " +
             key_text(key) + ", model " + std::to_string(wanted.size()));
        if (sent.size() > request_count)
          printf("    first extra %s at cycle %" PRIu64 "\n",
                 pfh::Request::from_beats(sent[request_count]->beats.data()).str().c_str(), sent[request_count]->cycle);
        else
          printf("    first missing %s\n", wanted[request_count]->str().c_str());
      }
    }
  }
  printf("  model: %zu records compared in order\n", compared);
  return failures_ == before;
}

#endif

#ifndef PFH_WITHOUT_MODEL

// Runs every message of a case through the model's engine
bool Bench::check_microcode(const std::string &format_name, const std::string &case_name, double most_words) {
  unsigned before = failures_;
  const FeedFormat *format = find_format(format_name);
  MicroProgram program;
  std::string error;
  if (!format || !assemble_microcode(source_root + "/dv/tests/cases/" + format->microcode, program, error)) {
    fail(format ? error : "unknown format " + format_name);
    return false;
  }
  if (!load_case(case_name)) return false;
  pfh::Engine engine;
  for (uint32_t pc = 0; pc < program.words.size(); ++pc) {
    pfh::Microword word;
    std::copy(program.words[pc].begin(), program.words[pc].end(), word.word.begin());
    engine.write_microword(0, 0, pc, word);
  }
  for (unsigned type = 0; type < PFH_JT_ENTRIES; ++type) engine.write_jump(0, 0, type, 0);
  for (auto &entry : program.jump_table) engine.write_jump(0, 0, entry.first, PFH_JT_ENTRY(entry.second));

  // Static path length of every message type
  for (auto &entry : program.jump_table)
    printf("  %s type 0x%02x: %d microwords\n", format_name.c_str(), entry.first,
           straight_path_length(program, entry.second));

  std::map<unsigned, std::pair<uint64_t, uint64_t>> per_type;  // messages and steps
  uint64_t messages = 0, steps = 0, bytes = 0;
  unsigned reports = 0;
  for (auto &frame : case_lines.begin()->second) {
    ParsedFrame parsed = parse_frame(frame.bytes);
    if (!parsed.udp) continue;
    std::vector<uint8_t> payload(frame.bytes.begin() + parsed.payload_offset,
                                 frame.bytes.begin() + parsed.payload_offset + parsed.payload_length);
    PayloadView view = view_payload(*format, payload);
    if (!view.framing_ok) {
      fail("case " + case_name + " frame " + std::to_string(&frame - &case_lines.begin()->second[0]) +
           " does not frame");
      continue;
    }
    for (size_t i = 0; i < view.message_offset.size(); ++i) {
      std::vector<uint8_t> message(payload.begin() + view.message_offset[i],
                                   payload.begin() + view.message_offset[i] + view.message_length[i]);
      pfh::EngineResult result = engine.run(message, 0, 0, program.type_offset, PFH_STEP_LIMIT_RESET);
      if ((result.error || result.field_error) && reports++ < 5)
        fail(format_name + " message type " + hex64(result.type) +
             (result.error ? " gave an error record, cause " + std::to_string(result.cause)
                           : " set the field-error flag"));
      // Check the add order layout of bin64 field by field
      if (format_name == "bin64" && message.size() == 32 && message[2] == 0x41) {
        auto big = [&](unsigned offset, unsigned width) {
          uint64_t value = 0;
          for (unsigned k = 0; k < width; ++k) value = value << 8 | message[offset + k];
          return value;
        };
        auto body = [&](unsigned offset, unsigned width) {
          uint64_t value = 0;
          for (unsigned k = width; k-- > 0;) value = value << 8 | result.body[offset + k];
          return value;
        };
        bool good = body(0, 4) == big(4, 4) && body(4, 1) == message[3] && body(8, 8) == big(8, 8) &&
                    int64_t(body(16, 8)) == int64_t(big(16, 8)) * 10000 && body(24, 4) == big(24, 4);
        if (!good && reports++ < 5) fail("bin64 add order body does not hold the message fields");
      }
      per_type[result.type].first += 1;
      per_type[result.type].second += result.steps;
      ++messages;
      steps += result.steps;
      bytes += message.size();
    }
  }
  if (messages == 0) {
    fail("case " + case_name + " holds no message");
    return false;
  }
  double average = double(steps) / double(messages);
  printf("  %s: %" PRIu64 " messages, %.1f bytes and %.2f microwords per message on average, limit %.1f\n",
         format_name.c_str(), messages, double(bytes) / double(messages), average, most_words);
  if (average > most_words) fail(format_name + " needs more microwords per message than allowed");
  return failures_ == before;
}

#endif
