// ONU population model

#include "onu_population.h"

#include <algorithm>

#include "eld_crc16.h"

namespace eld {

const char* fault_name(int kind) {
  static const char* names[kNumFaultKinds] = {
      "none", "silent", "early", "late", "truncate", "laser-on", "collision",
      "bad-crc", "uncorrectable", "corrected", "wrong-alloc", "occupancy", "report-codeword"};
  return kind >= 0 && kind < kNumFaultKinds ? names[kind] : "?";
}

const char* dual::class_label(int cls) {
  static const char* names[kClassSlots] = {"on time", "missing", "overlapping", "truncated",
                                           "early",   "late",    "rate mismatch"};
  return cls >= 0 && cls < kClassSlots ? names[cls] : "?";
}

const char* report_fault_name(int kind) {
  static const char* names[kNumReportFaultKinds] = {"occupancy above OCC_MAX", "wrong allocation",
                                                    "uncorrectable codeword"};
  return kind >= 0 && kind < kNumReportFaultKinds ? names[kind] : "?";
}

uint32_t OnuPopulation::payload_word(int port, uint32_t frame, int alloc, int index) {
  uint64_t x = (static_cast<uint64_t>(port) << 56) ^ (static_cast<uint64_t>(frame) << 32) ^
               (static_cast<uint64_t>(alloc) << 16) ^ static_cast<uint64_t>(index);
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb3fe1a85ec53ull;
  x ^= x >> 33;
  return static_cast<uint32_t>(x);
}

uint64_t OnuPopulation::payload_high(int port, uint32_t frame, int alloc, int index) {
  uint64_t low = payload_word(port, frame ^ 0x55555555u, alloc, index);
  uint64_t high = payload_word(port ^ 0x40, frame, alloc, index) & 0xFFFF;
  return (high << 32) | low;
}

bool OnuPopulation::sent_at_25g(int port, int tid) const { return sent_25g_.count({port, tid}) != 0; }

// One past the last word of a burst's air time, with the report words of the burst's rate
static int air_end(const MapFrame& map, size_t index) {
  const MapBurst& burst = map.bursts[index];
  if (burst.num_allocs == 0) return burst.delimiter_pos() + 1;
  const MapAlloc& last = map.allocs[burst.first_alloc + burst.num_allocs - 1];
  return last.start + dual::report_words(burst.rate) + last.len;
}

void merge_samples(std::vector<PhySample>& into, const std::vector<PhySample>& from) {
  if (into.size() < from.size()) into.resize(from.size());
  for (size_t q = 0; q < from.size(); ++q) {
    const PhySample& s = from[q];
    PhySample& d = into[q];
    if (s.valid || s.delim || s.burst_start || s.fec_valid) {
      d.data = s.data;
      d.data_high = s.data_high;
    }
    if (s.signal) d.rate = s.rate;
    d.valid |= s.valid;
    d.burst_start |= s.burst_start;
    d.delim |= s.delim;
    d.signal |= s.signal;
    d.fec_valid |= s.fec_valid;
    d.fec_corrected |= s.fec_corrected;
    d.fec_uncorrectable |= s.fec_uncorrectable;
  }
}

// Responses to a window that starts in this map's frame, at window positions that may run into
// the next frame
void OnuPopulation::window_responses(const MapFrame& map, const SupConfig& sup,
                                     std::vector<PhySample>& samples) {
  if (map.window_kind == 0 || map.window_continued) return;
  const int port = map.port;
  const int length = map.window_len;
  std::vector<PhySample>* next = nullptr;
  auto at = [&](int q) -> PhySample* {
    if (q < 0 || q >= 2 * kFrameWords) return nullptr;
    if (q < kFrameWords) return &samples[q];
    if (!next) {
      next = &spill[{port, map.frame + 1}];
      next->resize(kFrameWords);
    }
    return &(*next)[q - kFrameWords];
  };
  std::uniform_int_distribution<int> release_pick(0, static_cast<int>(sup.release));
  const bool window_rate = map.window_rate;

  // Preamble, delimiter and data words from window position start; a 25G response packs two
  // 32-bit data words to a line word, the first in bits 63:32. A cut response leaves out its
  // last line word.
  auto send = [&](int start, const std::vector<uint32_t>& words, bool cut, bool rate) {
    const int line_words = rate ? static_cast<int>(words.size() + 1) / 2 : static_cast<int>(words.size());
    const int sent_words = cut ? line_words - 1 : line_words;
    int xr = start + kResponsePreamble + kResponseDelimiter - 1;
    int last = xr + sent_words;
    int signal_end = last + release_pick(rng_);
    for (int q = start; q <= signal_end; ++q)
      if (PhySample* s = at(q)) {
        s->signal = true;
        s->rate = rate;
      }
    if (PhySample* s = at(start)) s->burst_start = true;
    if (PhySample* s = at(xr)) s->delim = true;
    for (int k = 0; k < sent_words; ++k)
      if (PhySample* s = at(xr + 1 + k)) {
        s->valid = true;
        if (rate) {
          s->data_high = words[2 * k];
          s->data = 2 * k + 1 < static_cast<int>(words.size()) ? words[2 * k + 1] : 0;
        } else {
          s->data = words[k];
        }
      }
    return xr;
  };

  if (map.window_kind == kWinRanging) {
    WindowFault fault;
    std::deque<WindowFault>& queued = window_faults[port];
    if (!queued.empty()) {
      fault = queued.front();
      queued.pop_front();
    }
    int target = map.window_onu % params_.onus;
    int sender = fault.answer == kAnswerOtherOnu ? fault.other_onu : target;
    const OnuState& onu = onus[port][sender];
    if (fault.answer == kAnswerMissing ||
        (fault.answer == kAnswerNormal && (!onu.answers_ranging || onu.transmit_rate() != window_rate)))
      return;
    uint32_t word0 = static_cast<uint32_t>(sender) & 0xFF;
    uint32_t word1 = ranging_crc(word0, 0);
    if (fault.answer == kAnswerBadCrc) word1 ^= 1u << (rng_() % 16);
    const bool rate = fault.answer == kAnswerOtherRate ? !window_rate : window_rate;
    WindowResponse log;
    log.port = port;
    log.frame = map.frame;
    log.kind = kWinRanging;
    log.onu = sender;
    log.answer = fault.answer;
    log.rate = rate;
    log.xr = send(static_cast<int>(onu.round_trip), {word0, word1}, fault.answer == kAnswerTruncated, rate);
    responses.push_back(log);
    return;
  }

  // Discovery: each ONU not yet ranged answers once, spaced from the others
  std::vector<std::pair<int, int>> taken;
  const int span = kResponsePreamble + kResponseDelimiter + kDiscoveryDataWords;
  const int spacing = span + static_cast<int>(sup.release) + 64;
  std::vector<size_t> order;
  for (int fixed = 1; fixed >= 0; --fixed)
    for (size_t o = 0; o < onus[port].size(); ++o)
      if (onus[port][o].discovering && onus[port][o].transmit_rate() == window_rate &&
          (onus[port][o].discovery_delay >= 0) == (fixed == 1) &&
          (onus[port][o].discovery_window == 0 || onus[port][o].discovery_window == length))
        order.push_back(o);
  for (size_t o : order) {
    const OnuState& onu = onus[port][o];
    int start = -1;
    if (onu.discovery_delay >= 0) {
      start = static_cast<int>(onu.round_trip) + onu.discovery_delay;
    } else {
      int room = std::min(length - static_cast<int>(onu.round_trip) - span, kDiscoveryDelayMax + 1);
      for (int attempt = 0; attempt < 64 && room > 0; ++attempt) {
        int candidate = static_cast<int>(onu.round_trip) + static_cast<int>(rng_() % room);
        bool clear = true;
        for (const auto& other : taken)
          if (candidate < other.second + spacing && other.first < candidate + spacing) clear = false;
        if (clear) {
          start = candidate;
          break;
        }
      }
    }
    if (start < 0) continue;
    taken.push_back({start, start + span});
    uint32_t word0 = static_cast<uint32_t>(onu.serial >> 32);
    uint32_t word1 = static_cast<uint32_t>(onu.serial);
    uint32_t word2 = discovery_crc(onu.serial, 0);
    WindowResponse log;
    log.port = port;
    log.frame = map.frame;
    log.kind = kWinDiscovery;
    log.onu = static_cast<int>(o);
    log.rate = window_rate;
    log.xr = send(start, {word0, word1, word2}, false, window_rate);
    responses.push_back(log);
  }
}

void OnuPopulation::arrivals(int port, uint32_t frame) {
  for (auto& alloc : allocs[port]) {
    if (alloc.last_arrival_frame == frame + 1) continue;
    alloc.last_arrival_frame = frame + 1;

    // Fronthaul data of this frame and of any earlier one whose map never came
    int64_t arrived = 0;
    for (auto it = alloc.fronthaul.begin(); it != alloc.fronthaul.end() && static_cast<int32_t>(it->first - frame) <= 0;) {
      alloc.queue = std::min(alloc.queue + it->second, queue_limit);
      fronthaul_words += it->second;
      arrived += it->second;
      it = alloc.fronthaul.erase(it);
    }
    if (alloc.arrivals_on && !(alloc.rate_hinted && static_cast<int32_t>(frame - alloc.rate_hinted_from) >= 0)) {
      alloc.carry += alloc.rate;
      int64_t whole = static_cast<int64_t>(alloc.carry);
      alloc.carry -= whole;
      alloc.queue = std::min(alloc.queue + whole, queue_limit);
      arrived += whole;
    }
    alloc.arrived_words += arrived;

    // Count the words offered in a frame of the offer window
    if (frame - offer_first < offer_last - offer_first) {
      alloc.least_offered = alloc.offered_frames ? std::min(alloc.least_offered, arrived) : arrived;
      alloc.offered_frames++;
    }
  }
}

std::vector<PhySample> OnuPopulation::plan_frame(const MapFrame& map, const SupConfig& sup,
                                                 int guard, int64_t map_ahead) {
  std::vector<PhySample> samples(kFrameWords);
  PhySample spill;
  auto at = [&](int q) -> PhySample& {
    if (q < 0 || q >= kFrameWords) {
      spill = PhySample();
      return spill;
    }
    return samples[q];
  };
  const int port = map.port;
  arrivals(port, map.frame);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::map<int, FaultRequest> frame_faults;
  auto found = faults.find({port, map.frame});
  if (found != faults.end()) {
    frame_faults = found->second;
    faults.erase(found);
  }
  std::vector<std::pair<int, int>> frame_runs;
  auto runs_found = corrected_runs.find({port, map.frame});
  if (runs_found != corrected_runs.end()) {
    frame_runs = runs_found->second;
    corrected_runs.erase(runs_found);
  }
  std::vector<int> frame_bad_words;
  auto bad_found = uncorrectable_words.find({port, map.frame});
  if (bad_found != uncorrectable_words.end()) {
    frame_bad_words = bad_found->second;
    uncorrectable_words.erase(bad_found);
  }

  for (size_t b = 0; b < map.bursts.size(); ++b) {
    const MapBurst& burst = map.bursts[b];
    OnuState& onu = onus[port][burst.onu];
    FaultRequest fault;
    auto fault_found = frame_faults.find(burst.onu);
    if (fault_found != frame_faults.end()) {
      fault = fault_found->second;
      frame_faults.erase(fault_found);
    }
    const int start = burst.start;
    const int x = burst.delimiter_pos();
    const int end = air_end(map, b);

    // The ONU fills each allocation's air time in the format of the rate it sends at
    const bool sent_rate = onu.transmit_rate() != fault.other_rate;
    const int sent_report_words = dual::report_words(sent_rate);
    const int map_report_words = dual::report_words(burst.rate);

    // Early and late within the window are equalization errors that drift tracking corrects;
    // beyond the window the burst is found by no delimiter, so the shift is applied once.
    int one_shot = 0;
    bool shift = fault.kind == kFaultEarly || fault.kind == kFaultLate;
    int signed_amount = fault.kind == kFaultEarly ? -fault.amount : fault.amount;
    if (shift && fault.amount > static_cast<int>(sup.margin))
      one_shot = signed_amount;
    else if (shift)
      onu.delay_error += signed_amount;
    int offset = static_cast<int>(static_cast<int64_t>(burst.eqd) - onu.eqd + onu.delay_error) +
                 one_shot;

    InjectedFault log;
    log.port = port;
    log.frame = map.frame;
    log.onu = burst.onu;
    log.delimiter = x;
    log.kind = fault.kind;
    log.other_rate = fault.other_rate;

    // An ONU sends only if the map reached it a round trip before the burst arrives
    bool map_late = false;
    if (map_ahead >= 0) {
      int64_t slack = map_ahead + start + offset - onu.round_trip;
      least_map_slack = std::min(least_map_slack, slack);
      map_late = slack < 0;
      if (map_late) bursts_map_late++;
    }

    bool silent = onu.silent || map_late || fault.kind == kFaultSilent ||
                  (fault.kind == kFaultNone && missing_rate > 0 && unit(rng_) < missing_rate);
    if (silent) {
      bursts_silenced++;
      if (fault.kind != kFaultNone || fault.other_rate) {
        log.expected_class = kMissing;
        injected.push_back(log);
      }
      continue;
    }

    // Truncation and collision points inside the data words
    int cut = -1;
    if (fault.kind == kFaultTruncate || fault.kind == kFaultCollision) {
      int span = end - (x + 1);
      cut = x + 1 + std::max(1, std::min(span - 1, fault.amount > 0 ? fault.amount : span / 2));
    }

    // Preamble, delimiter and signal
    std::uniform_int_distribution<int> release_pick(0, static_cast<int>(sup.release));
    int last_word = (cut >= 0 && fault.kind == kFaultTruncate) ? cut - 1 : end - 1;
    int signal_end = last_word + release_pick(rng_);
    for (int q = start; q <= signal_end; ++q) {
      at(q + offset).signal = true;
      at(q + offset).rate = sent_rate;
    }
    at(start + offset).burst_start = true;
    at(x + offset).delim = true;
    if (fault.kind == kFaultLaserOn) {
      int from = b == 0 ? map.window_kind ? map.window_len : 0 : air_end(map, b - 1);
      for (int q = std::max(0, from); q < start + offset; ++q) at(q).signal = true;
    }
    (sent_rate ? bursts_25g : bursts_10g)++;
    if (sent_rate != burst.rate) bursts_other_rate++;

    // Data words: report and payload per allocation
    int codeword_start = x + 1;
    int target = std::min(fault.index, burst.num_allocs - 1);
    std::vector<ReportFault> burst_reports;
    std::vector<char> crc_bad(burst.num_allocs, 0);
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& map_alloc = map.allocs[burst.first_alloc + i];
      AllocState& alloc = allocs[port][map_alloc.alloc];
      int64_t sent = std::min<int64_t>(alloc.queue, map_alloc.len);
      alloc.queue -= sent;
      uint32_t occupancy = static_cast<uint32_t>(std::min<int64_t>(alloc.queue, 0xFFFFFF));
      if (fault.kind == kFaultOccupancy && i == target) occupancy = fault.amount & 0xFFFFFF;
      uint32_t global_alloc = port * kAllocStride + map_alloc.alloc;
      bool wrong_alloc = fault.kind == kFaultWrongAlloc && i == target;
      if (wrong_alloc) global_alloc ^= fault.amount ? fault.amount & 0x1FFF : 1;

      // Keep what the report carries for the log
      ReportFault report;
      report.port = port;
      report.frame = map.frame;
      report.alloc = map_alloc.alloc;
      report.occupancy = occupancy;
      report.kind = wrong_alloc ? kReportWrongAlloc : kReportOverMax;
      burst_reports.push_back(report);
      uint32_t word0, word1;
      make_report(global_alloc, occupancy, word0, word1);
      reports_sent++;
      bool corrupt = (fault.kind == kFaultBadCrc && i == 0) ||
                     (fault.kind == kFaultNone && bad_report_rate > 0 && unit(rng_) < bad_report_rate);
      if (corrupt) {
        word1 ^= 1u << (rng_() % 16);
        reports_corrupted++;
        crc_bad[i] = 1;
      }
      // Reports: two 10G words, or one 25G word with word 0 in bits 63:32
      const int air = map_report_words + map_alloc.len;
      if (sent_rate) {
        PhySample& word = at(map_alloc.start + offset);
        word.data = word1;
        word.data_high = word0;
      } else {
        at(map_alloc.start + offset).data = word0;
        at(map_alloc.start + 1 + offset).data = word1;
        if (noise_above_10g)
          for (int k = 0; k < 2; ++k)
            at(map_alloc.start + k + offset).data_high = payload_high(port, ~map.frame, map_alloc.alloc, k);
      }

      // Payload to the end of the air time, 80-bit words at 25G
      for (int k = 0; k < air - sent_report_words; ++k) {
        PhySample& word = at(map_alloc.start + sent_report_words + k + offset);
        word.data = payload_word(port, map.frame, map_alloc.alloc, k);
        if (sent_rate || noise_above_10g) word.data_high = payload_high(port, map.frame, map_alloc.alloc, k);
      }
      const int payload_words = air - sent_report_words;
      if (payload_words > 0) beat_cost[port] += (dual::word_bytes(sent_rate) * payload_words + 31) / 32;
      if (sent_rate && payload_words > 0) sent_25g_[{port, port * kAllocStride + map_alloc.alloc}] = true;
    }
    for (int q = x + 1; q < end; ++q) at(q + offset).valid = true;

    // Codewords of 62 words, status on the first word
    int codeword_index = 0;
    int bad_codeword = fault.kind == kFaultUncorrectable ? 1 + fault.amount : -1;
    int bad_from = -1, bad_to = -1;
    for (int q = codeword_start; q < end; q += kCodewordWords, ++codeword_index) {
      PhySample& first = at(q + offset);
      first.fec_valid = true;
      if (codeword_index + 1 == bad_codeword) {
        first.fec_uncorrectable = true;
        bad_from = q;
        bad_to = std::min(q + kCodewordWords, end);
      }
      if ((fault.kind == kFaultCorrected && codeword_index == fault.amount) ||
          (corrected_rate > 0 && unit(rng_) < corrected_rate)) {
        first.fec_corrected = static_cast<uint8_t>(1 + rng_() % 15);
        codewords_corrected[port]++;
      }
    }

    // Make every data word of a run a codeword of its own with corrected symbols
    for (const auto& run : frame_runs) {
      int from = std::max(run.first, codeword_start);
      int to = std::min(run.first + run.second, end);
      for (int q = from; q < to; ++q) {
        PhySample& word = at(q + offset);
        word.fec_valid = true;
        word.fec_uncorrectable = false;
        word.fec_corrected = static_cast<uint8_t>(1 + rng_() % 15);
        codewords_corrected[port]++;
      }

      // Start a clean codeword after the run, so the last one is one word too
      if (from < to && to < end && !at(to + offset).fec_valid) {
        PhySample& next = at(to + offset);
        next.fec_valid = true;
        next.fec_uncorrectable = false;
        next.fec_corrected = 0;
      }
    }

    // Send each listed data word as an uncorrectable codeword of its own
    for (int q : frame_bad_words) {
      if (q < codeword_start || q >= end) continue;
      PhySample& word = at(q + offset);
      word.fec_valid = true;
      word.fec_uncorrectable = true;
      word.fec_corrected = 0;
      if (q + 1 < end && !at(q + 1 + offset).fec_valid) {
        PhySample& next = at(q + 1 + offset);
        next.fec_valid = true;
        next.fec_uncorrectable = false;
        next.fec_corrected = 0;
      }
    }

    // A codeword of just the two report words of one allocation, flagged uncorrectable
    if (fault.kind == kFaultReportCodeword) {
      int report_at = map.allocs[burst.first_alloc + target].start;
      PhySample& first = at(report_at + offset);
      first.fec_valid = true;
      first.fec_uncorrectable = true;
      first.fec_corrected = 0;
      bad_from = report_at;
      bad_to = report_at + sent_report_words;
      if (bad_to < end && !at(bad_to + offset).fec_valid) {
        PhySample& next = at(bad_to + offset);
        next.fec_valid = true;
        next.fec_uncorrectable = false;
        next.fec_corrected = 0;
      }
    }

    // Log the reports sent with a fault; a bad codeword hides every other fault of its reports
    if (fault.kind == kFaultNone || fault.kind == kFaultWrongAlloc || fault.kind == kFaultOccupancy ||
        fault.kind == kFaultUncorrectable || fault.kind == kFaultReportCodeword ||
        fault.kind == kFaultCorrected) {
      for (int i = 0; i < burst.num_allocs; ++i) {
        ReportFault& report = burst_reports[i];
        int report_at = map.allocs[burst.first_alloc + i].start;
        const uint32_t limit = sent_rate ? occ_max25[port] : occ_max[port];
        if (report_at < bad_to && report_at + sent_report_words - 1 >= bad_from)
          report.kind = kReportBadCodeword;
        else if (crc_bad[i] || (report.kind == kReportOverMax && report.occupancy <= limit))
          continue;
        report_faults.push_back(report);
      }
    }

    // Cut the burst short or let a second delimiter through
    if (cut >= 0) {
      if (fault.kind == kFaultTruncate) {
        for (int q = cut; q < end; ++q) {
          at(q + offset).valid = false;
          at(q + offset).fec_valid = false;
        }
      } else {
        at(cut + offset).delim = true;
        at(cut + offset).valid = false;
        at(cut + offset).fec_valid = false;
      }
    }

    if (fault.kind != kFaultNone || fault.other_rate) {
      switch (fault.kind) {
        case kFaultEarly:
          log.expected_class = fault.amount > static_cast<int>(sup.margin) ? kMissing
                               : fault.amount > static_cast<int>(sup.tolerance) ? kEarly
                                                                                : kOnTime;
          break;
        case kFaultLate:
          log.expected_class = fault.amount > static_cast<int>(sup.margin) ? kMissing
                               : fault.amount > static_cast<int>(sup.tolerance) ? kLate
                                                                                : kOnTime;
          break;
        case kFaultTruncate: log.expected_class = kTruncated; break;
        case kFaultLaserOn: log.expected_class = kOverlap; break;
        case kFaultCollision: log.expected_class = kOverlap; break;
        default: log.expected_class = kOnTime; break;
      }

      // A burst at the other rate is rate mismatch unless it overlaps or is not found
      if (sent_rate != burst.rate && log.expected_class != kMissing && log.expected_class != kOverlap)
        log.expected_class = dual::kRateMismatch;
      injected.push_back(log);
    }
  }
  window_responses(map, sup, samples);
  (void)guard;
  return samples;
}

uint64_t HintSource::beat(int port, int local, uint32_t frame, uint32_t words) {
  return field(words, 0, 16) | field(frame & 0xFFFF, 16, 16) | field(static_cast<uint64_t>(port) * kAllocStride + local, 32, 13);
}

void HintSource::target_cooperative(int ports) {
  targets.clear();
  for (int p = 0; p < ports; ++p)
    for (size_t a = 0; a < onus_.allocs[p].size(); ++a)
      if (onus_.allocs[p][a].sla.coop && onus_.allocs[p][a].sla.enable) targets.push_back({p, static_cast<int>(a)});
}

// A hint that admission discards as out of range: a frame 24 or more ahead of hint_frame, or an
// allocation beyond the build where the build leaves room for one
uint64_t HintSource::stray_beat(uint32_t frame) {
  const uint32_t words = rng_() % 0x10000;
  const int choice = rng_() % 3;

  // Draw each value in a statement of its own, in the order that earlier builds drew them,
  // because the order in which function arguments are evaluated is unspecified
  if (choice == 1 && params_.ports < kMaxPorts) {
    const int local = rng_() % kAllocStride;
    return beat(params_.ports + rng_() % (kMaxPorts - params_.ports), local, frame, words);
  }
  if (choice == 2 && params_.allocs < kAllocStride) {
    const int local = params_.allocs + rng_() % (kAllocStride - params_.allocs);
    return beat(rng_() % params_.ports, local, frame, words);
  }
  const uint32_t ahead = kHintAhead + 8 + rng_() % 1000;
  const int local = rng_() % params_.allocs;
  return beat(rng_() % params_.ports, local, frame + ahead, words);
}

std::vector<uint64_t> HintSource::frame_beats(uint32_t frame) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<uint64_t> beats;
  late += late_beats_.size();
  beats.swap(late_beats_);
  std::vector<PlannedHint>& hints = planned[frame];
  for (const auto& target : targets) {
    const int p = target.first, a = target.second;
    AllocState& alloc = onus_.allocs[p][a];
    auto draw = [&] {
      if (volume) return volume(p, a, frame);
      return static_cast<uint32_t>(rng_() % (alloc.sla.fixed + alloc.sla.assured + 1));
    };
    // Take over the target's arrivals at its own rate, so that the hint names every word that
    // reaches the queue after the burst of the frame before
    if (!alloc.rate_hinted) {
      alloc.rate_hinted = true;
      alloc.rate_hinted_from = frame;
    }
    alloc.carry += alloc.rate;
    const int64_t own = static_cast<int64_t>(alloc.carry);
    alloc.carry -= own;
    auto arriving = [&](uint32_t drawn) { return std::min<uint32_t>(drawn + static_cast<uint32_t>(own), 0xFFFF); };
    PlannedHint hint;
    hint.port = p;
    hint.local = a;
    hint.frame = frame;
    hint.words = arriving(draw());
    const double pick = unit(rng_);
    hint.fate = pick < mix.late ? kFateLate : pick < mix.late + mix.missing ? kFateMissing : kFateOnTime;
    if (hint.fate == kFateLate) {
      late_beats_.push_back(beat(p, a, frame, hint.words));
    } else if (hint.fate == kFateMissing) {
      missing++;
    } else {
      beats.push_back(beat(p, a, frame, hint.words));
      on_time++;

      // A second hint for the same frame replaces the first, so the data follows the second
      if (unit(rng_) < mix.duplicate) {
        hint.words = arriving(draw());
        hint.duplicated = true;
        beats.push_back(beat(p, a, frame, hint.words));
        duplicates++;
      }
    }
    alloc.fronthaul[frame] += feed_queues ? hint.words : own;
    words_drawn += hint.words;
    hints.push_back(hint);
  }
  const size_t real = beats.size();
  for (size_t i = 0; i < real; ++i)
    if (unit(rng_) < mix.stray) {
      beats.push_back(stray_beat(frame));
      strays++;
    }
  beats_sent += beats.size();
  return beats;
}

}  // namespace eld
