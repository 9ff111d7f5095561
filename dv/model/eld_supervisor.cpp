// Reference model: burst supervision, report ingest and payload

#include <algorithm>
#include <cstdio>

#include "eld_crc16.h"
#include "eld_model.h"

namespace eld {

namespace {

const PhySample kIdle;

// Order of lane errors decided at one position
constexpr int kRankRogue = 0;
constexpr int kRankMissing = 1;
constexpr int kRankClass = 2;
constexpr int kRankFec = 4;

const PhySample& sample_at(const std::vector<PhySample>& samples, int position) {
  if (position < 0 || position >= static_cast<int>(samples.size())) return kIdle;
  return samples[position];
}

// Line words of a window response: 25G packs two data words to one
int response_line_words(int kind, bool rate) {
  const int words = kind == kWinDiscovery ? kDiscoveryDataWords : kRangingDataWords;
  return rate ? (words + 1) / 2 : words;
}

// Byte j of a line word, bits [8j+7:8j]
uint8_t word_byte(const PhySample& s, int j) {
  return static_cast<uint8_t>(j < 4 ? s.data >> (8 * j) : s.data_high >> (8 * (j - 4)));
}

}  // namespace

// Sample at a window position, which runs from the own frame into the next
static const PhySample& window_sample(const OpenWindow& window, const std::vector<PhySample>* next,
                                      int position) {
  if (position < kFrameWords) return sample_at(window.samples, position);
  if (!next) return kIdle;
  return sample_at(*next, position - kFrameWords);
}

void Model::ranging_outcome(int p, OpenWindow& window, int code, int xr, int64_t time) {
  window.decided = true;
  RangingOutcome outcome;
  outcome.port = p;
  outcome.frame = window.frame;
  outcome.onu = window.onu;
  outcome.code = code;
  outcome.xr = xr;
  if (code == 0) {
    int64_t rtd = sat0(static_cast<int64_t>(xr) - (kResponsePreamble + kResponseDelimiter - 1));
    uint32_t value = static_cast<uint32_t>(sat0(static_cast<int64_t>(eqd_target) - rtd)) & kEqdMax;
    uint32_t frame_of_end = window.frame + static_cast<uint32_t>(xr / kFrameWords);
    apply_drift(p, window.onu, frame_of_end, value, time);
    port[p].ranged++;
    outcome.eqd = value;
  } else {
    ErrorEvent event;
    event.record = p;
    event.severity = kSevCe;
    event.code = code;
    event.source = kSerrPort;
    event.addr = (static_cast<uint64_t>(window.frame & 0xFFFF) << 48) |
                 (static_cast<uint64_t>(xr & 0xFFFF) << 32) |
                 static_cast<uint64_t>(p * kOnuStride + window.onu);
    event.time = time;
    record_error(event);
    port[p].ranging_failed++;
  }
  ranging_outcomes.push_back(outcome);
}

// One response whose delimiter lies at window position xr
void Model::take_response(int p, OpenWindow& window, int xr, const std::vector<PhySample>* next) {
  const int line_words = response_line_words(window.kind, window.rate);
  uint32_t data[kDiscoveryDataWords + 1] = {0, 0, 0, 0};
  bool complete = true;
  int received = 0;
  for (int k = 0; k < line_words; ++k) {
    int position = xr + 1 + k;
    const PhySample& s = window_sample(window, next, position);
    bool checked = position < window.len && (next || position < kFrameWords);
    if (!checked || !s.valid || s.delim) {
      complete = false;
      break;
    }
    if (window.rate) {
      data[2 * k] = static_cast<uint32_t>(s.data_high);
      data[2 * k + 1] = s.data;
    } else {
      data[k] = s.data;
    }
    received++;
  }
  int64_t time = window.boundary + xr + received;

  // Take a response at the other rate than the window's as one with a bad CRC
  const bool rate_good = window_sample(window, next, xr).rate == window.rate;

  if (window.kind == kWinDiscovery) {
    if (!complete || !rate_good) return;
    uint64_t serial = (static_cast<uint64_t>(data[0]) << 32) | data[1];
    if (discovery_crc(serial, data[2] >> 16) != (data[2] & 0xFFFF)) return;
    if (static_cast<int>(discovery.size()) >= kDiscoveryDepth) {
      discovery_dropped++;
      return;
    }
    DiscoveryEntry entry;
    entry.serial = serial;
    entry.port = p;
    entry.xr = xr;
    entry.frame = window.frame;
    discovery.push_back(entry);
    discovery_pushed++;
    return;
  }

  // Ranging: the first response decides the outcome
  if (window.decided) return;
  bool crc_good = complete && rate_good && ranging_crc(data[0], data[1] >> 16) == (data[1] & 0xFFFF);
  if (!crc_good)
    ranging_outcome(p, window, kCodeRngCrc, xr, time);
  else if (static_cast<int>(bits(data[0], 7, 0)) % params.onus != window.onu)
    ranging_outcome(p, window, kCodeRngOnu, xr, time);
  else
    ranging_outcome(p, window, 0, xr, time);
}

// Responses whose delimiters lie before window position upto and whose data words are known
void Model::scan_window(int p, OpenWindow& window, const std::vector<PhySample>* next, int upto) {
  for (int xr = window.scanned; xr < upto; ++xr)
    if (window_sample(window, next, xr).delim) take_response(p, window, xr, next);
  window.scanned = std::max(window.scanned, upto);
}

// End a window: responses up to the end of its last checked part, then the outcome of a ranging
// window that none decided. Without next, the own frame was the last part checked.
void Model::close_window(int p, OpenWindow& window, const std::vector<PhySample>* next, int64_t time) {
  if (next || window.len <= kFrameWords) {
    scan_window(p, window, next, window.len);
    if (window.kind == kWinRanging && !window.decided)
      ranging_outcome(p, window, kCodeRngNone, 0, window.boundary + window.len);
  } else {
    scan_window(p, window, nullptr, kFrameWords);
    if (window.kind == kWinRanging && !window.decided) ranging_outcome(p, window, kCodeRngLost, 0, time);
  }
  window = OpenWindow();
}

// Whether the last words before a line reset at cut decide nothing of burst b but the length of
// the packet of the allocation whose payload they lie in, and that packet if so. The burst must
// be open at the cut with its delimiter found before those words, which must hold only payload
// words of one allocation with at least one of its words before them, and no delimiter or
// codeword mark.
bool Model::lost_words_cut_packet(int p, uint32_t frame, const MapFrame& line, size_t b, int offset, bool found_delim,
                                  bool received_rate, const std::vector<PhySample>& samples, int cut,
                                  CutPacket& packet) const {
  const MapBurst& burst = line.bursts[b];
  const int k = report_words(burst.rate);
  const int k_received = report_words(received_rate);
  const int lost_from = cut - kLineResetLostWords;
  const int x = burst.delimiter_pos();
  const int end = line.burst_end(b);
  if (!found_delim || x + offset >= lost_from || end - 1 + offset < cut) return false;
  for (int q = lost_from; q < cut; ++q) {
    const PhySample& s = sample_at(samples, q);
    if (!s.valid || s.delim || s.fec_valid) return false;
  }
  for (int i = 0; i < burst.num_allocs; ++i) {
    const MapAlloc& alloc = line.allocs[burst.first_alloc + i];
    const int from = alloc.start + k_received + offset;
    const int to = alloc.start + k + alloc.len + offset;
    if (alloc.start + offset >= cut || to <= lost_from) continue;
    if (alloc.start + k_received - 1 + offset >= lost_from || from >= lost_from || to <= cut) return false;
    packet.port = p;
    packet.frame = frame;
    packet.tid = p * kAllocStride + alloc.alloc;
    packet.least = lost_from - from;
    packet.words = cut - from;
    return true;
  }
  return false;
}

void Model::supervise(int p, uint32_t frame, const std::vector<PhySample>& received,
                      int64_t boundary_time, int cut) {
  auto found = timeline[p].find(frame);

  // Drop the words from the cut on
  std::vector<PhySample> trimmed;
  const bool was_cut = cut < kFrameWords;
  if (was_cut) trimmed.assign(received.begin(), received.begin() + std::min<size_t>(received.size(), std::max(cut, 0)));
  const std::vector<PhySample>& samples = was_cut ? trimmed : received;

  // Words that the reset may have emptied from the input FIFOs decide nothing the model can predict
  const int lost_from = was_cut ? cut - kLineResetLostWords : kFrameWords;
  auto in_lost_words = [&](int from, int to) { return was_cut && from < cut && to >= lost_from; };
  auto lost_words_undecided = [&](const std::string& what) {
    undecided.push_back("port " + std::to_string(p) + " frame " + std::to_string(frame) + ": " + what +
                        " lies in the last " + std::to_string(kLineResetLostWords) +
                        " words before the line reset at position " + std::to_string(cut));
  };

  // Finish a window begun in the previous frame with its remainder, or lose the remainder
  OpenWindow& open = open_window_[p];
  if (open.valid) {
    bool remainder = found != timeline[p].end() && found->second.window_kind == open.kind &&
                     found->second.window_continued && open.frame + 1 == frame;
    if (line_reset_supervision) {
      if (open.kind == kWinRanging && !open.decided) ranging_outcome(p, open, kCodeRngLost, 0, boundary_time);
      open = OpenWindow();
    } else {
      close_window(p, open, remainder ? &samples : nullptr, boundary_time);
    }
  }

  if (found == timeline[p].end()) {
    rogue_streak_[p] = 0;
    return;
  }
  MapFrame line = found->second;
  timeline[p].erase(found);

  // Responses in a window that starts in this frame; those that need the next frame wait for it.
  // A ranging window is lost when its map was withheld or its frame discarded.
  if (line.window_kind != 0 && !line.window_continued && (line.withheld || line_reset_supervision)) {
    if (line.window_kind == kWinRanging) {
      OpenWindow lost;
      lost.kind = line.window_kind;
      lost.onu = line.window_onu % params.onus;
      lost.frame = frame;
      ranging_outcome(p, lost, kCodeRngLost, 0, boundary_time);
    }
  } else if (line.window_kind != 0 && !line.window_continued) {
    OpenWindow window;
    window.valid = true;
    window.kind = line.window_kind;
    window.onu = line.window_onu % params.onus;
    window.len = line.window_len;
    window.rate = line.window_rate;
    window.frame = frame;
    window.boundary = boundary_time;
    window.samples = samples;
    window.samples.resize(kFrameWords);
    int words = response_line_words(window.kind, window.rate);
    if (window.len <= kFrameWords) {
      close_window(p, window, nullptr, boundary_time + window.len);
    } else {
      scan_window(p, window, nullptr, kFrameWords - words);
      open = window;
    }
  }

  const int tolerance = sup.tolerance;
  const int release = sup.release;
  const int filter = static_cast<int>(sup.effective_filter());
  const int window = line.window_part();
  PortRegs& r = port[p];

  // Margin of each burst, clamped to the guard the map left before it and to its preamble
  std::vector<int> margins(line.bursts.size());
  for (size_t b = 0; b < line.bursts.size(); ++b) {
    int before = b ? line.burst_end(b - 1) : window;
    int gap = line.bursts[b].start - before;
    int m = std::min(static_cast<int>(sup.margin), std::max(gap - release - 1, 0));
    margins[b] = std::min(m, line.bursts[b].pre + release + 18);
  }

  // Monitored positions for rogue detection
  std::vector<char> monitored(kFrameWords, 1);
  for (int q = 0; q < std::min(window, kFrameWords); ++q) monitored[q] = 0;
  for (size_t b = 0; b < line.bursts.size(); ++b) {
    int from = std::max(0, line.bursts[b].start - margins[b]);
    int to = std::min(kFrameWords - 1, line.burst_end(b) + margins[b] + release - 1);
    for (int q = from; q <= to; ++q) monitored[q] = 0;
  }
  for (int q = line.quiet_start; q < std::min(kFrameWords, line.quiet_start + line.quiet_len); ++q)
    monitored[q] = 1;

  int previous_end = -1;
  for (size_t b = 0; b < line.bursts.size(); ++b) {
    const MapBurst& burst = line.bursts[b];
    const int x = burst.delimiter_pos();
    const int end = line.burst_end(b);
    const int onu_global = p * kOnuStride + burst.onu;
    const int margin = margins[b];
    BurstOutcome outcome;
    outcome.frame = frame;
    outcome.port = p;
    outcome.onu = burst.onu;
    outcome.delimiter = x;

    ErrorEvent class_event;
    class_event.record = p;
    class_event.severity = kSevCe;
    class_event.source = kSerrPort;
    class_event.addr = (static_cast<uint64_t>(frame & 0xFFFF) << 48) |
                       (static_cast<uint64_t>(x) << 32) | static_cast<uint64_t>(onu_global);

    // Delimiter search
    int offset = 0;
    bool found_delim = false;
    for (int q = x - margin; q <= x + margin; ++q)
      if (sample_at(samples, q).delim) {
        offset = q - x;
        found_delim = true;
        break;
      }

    // Take the received rate at the delimiter, which sets the report words of every air time
    const bool received_rate = found_delim ? sample_at(samples, x + offset).rate : burst.rate;
    const int k = report_words(burst.rate);
    const int k_received = report_words(received_rate);
    const int bytes_per_word = word_bytes(received_rate);

    // Discard a burst whose search had not ended when the line went down
    const int span_to = found_delim ? end - 1 + offset + release : x + margin;
    if (in_lost_words(x - margin, span_to)) {
      CutPacket packet;
      if (settle_cut_packets &&
          lost_words_cut_packet(p, frame, line, b, offset, found_delim, received_rate, samples, cut, packet))
        cut_packets.push_back(packet);
      else
        lost_words_undecided("the burst with its delimiter at position " + std::to_string(x));
    }
    if (!found_delim && x + margin >= cut) break;
    if (!found_delim) {
      outcome.cls = kMissing;
      outcomes.push_back(outcome);
      class_event.code = kCodeMissing;
      class_event.burst_class = kMissing;
      class_event.time = boundary_time + x + margin;
      class_event.order = kRankMissing;
      record_error(class_event);
      previous_end = end;
      continue;
    }
    outcome.offset = offset;
    outcome.rate = received_rate;

    // Overlap: no signal gap before the delimiter, or a second delimiter
    int gap_from = b == 0 ? window : previous_end + release;
    bool gap_seen = false;
    for (int q = gap_from; q <= x + offset; ++q)
      if (!sample_at(samples, q).signal) {
        gap_seen = true;
        break;
      }
    bool overlap = !gap_seen;
    for (int q = x + offset + 1; q <= end + offset - 1; ++q)
      if (sample_at(samples, q).delim) {
        overlap = true;
        break;
      }

    // Truncation
    bool truncated = false;
    for (int q = x + 1 + offset; q <= end - 1 + offset; ++q)
      if (!sample_at(samples, q).valid) {
        truncated = true;
        break;
      }

    // Parsing
    int parse_end = end;
    for (int position = x + 1; position < end; ++position) {
      const PhySample& s = sample_at(samples, position + offset);
      if (s.delim || !s.valid) {
        parse_end = position;
        break;
      }
    }

    // Codewords and poison over the parsed words
    std::vector<char> poison(end - x, 0);
    bool codeword_bad = false;
    for (int position = x + 1; position < parse_end; ++position) {
      const PhySample& s = sample_at(samples, position + offset);
      if (s.fec_valid || position == x + 1) {
        codeword_bad = s.fec_valid && s.fec_uncorrectable;
        if (s.fec_valid && s.fec_corrected != 0) {
          ErrorEvent event;
          event.record = p;
          event.severity = kSevCe;
          event.code = kCodeFecCorrected;
          event.addr = (static_cast<uint64_t>(frame & 0xFFFF) << 48) |
                       (static_cast<uint64_t>(position) << 32) | static_cast<uint64_t>(onu_global);
          event.time = boundary_time + position + offset;
          event.order = kRankFec;
          record_error(event);
        }
      }
      poison[position - x] = codeword_bad;
    }

    int cls = kOnTime;
    if (overlap)
      cls = kOverlap;
    else if (received_rate != burst.rate)
      cls = kRateMismatch;
    else if (truncated)
      cls = kTruncated;
    else if (offset < -tolerance)
      cls = kEarly;
    else if (offset > tolerance)
      cls = kLate;
    outcome.cls = cls;
    outcomes.push_back(outcome);

    // Allocations: report then payload. An allocation of a cut burst whose first report word
    // did not come before the line went down is drained without a report.
    const bool burst_cut = end - 1 + offset >= cut;
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& alloc = line.allocs[burst.first_alloc + i];
      const int a_start = alloc.start;
      if (a_start + offset >= cut) break;
      const uint32_t global_alloc = p * kAllocStride + alloc.alloc;
      ErrorEvent report_event;
      report_event.record = p;
      report_event.severity = kSevCe;
      report_event.addr = global_alloc;
      report_event.unit = kUnitIngest;
      report_event.order = burst.first_alloc + i;
      const int report_last = a_start + k_received - 1;
      report_event.time = boundary_time + std::min(report_last, parse_end) + offset;

      // Take a 25G report word as the two 10G words in its bits 63:32 and 31:0
      const PhySample& report_first = sample_at(samples, a_start + offset);
      uint32_t word0 = received_rate ? static_cast<uint32_t>(report_first.data_high) : report_first.data;
      uint32_t word1 = received_rate ? report_first.data : sample_at(samples, a_start + 1 + offset).data;
      int code = 0;
      bool report_poisoned = false;
      if (report_last < parse_end)
        for (int position = a_start; position <= report_last; ++position)
          report_poisoned = report_poisoned || poison[position - x];
      if (report_last >= parse_end)
        code = kCodeRptTrunc;
      else if (report_poisoned)
        code = kCodeRptFec;
      else if (report_crc(word0, word1 >> 16) != (word1 & 0xFFFF))
        code = kCodeRptCrc;
      else if (bits(word0, 28, 16) != global_alloc)
        code = kCodeRptAlloc;
      if (code != 0) {
        report_event.code = code;
        record_error(report_event);
        r.reports_discarded++;
      } else if (reset_started(frame)) {
        r.reports_discarded++;
      } else {
        uint32_t occupancy = (bits(word0, 15, 0) << 8) | bits(word1, 31, 24);
        const uint32_t limit = r.occ_limit(received_rate);
        if (occupancy > limit) {
          occupancy = limit;
          report_event.code = kCodeRptClamp;
          record_error(report_event);
        }
        ReportSlot slot;
        slot.occupancy = occupancy;
        slot.stamp = frame & 0xFF;
        slot.valid = true;
        slots[p][alloc.alloc][frame & 1] = slot;
        store_entry(1, frame & 1, global_alloc, report_event.time, report_event.time + kOrderFreeWords, "report write");
        r.reports_written++;
      }

      // Count the payload words from after the received report words to the end of the air time
      const int first = a_start + k_received;
      const int expected_words = static_cast<int>(sat0(static_cast<int64_t>(alloc.len) + k - k_received));
      int received = 0;
      while (received < expected_words && first + received < parse_end) received++;
      if (received == 0) continue;
      bool complete = received == expected_words;

      // Pack the words' bytes into beats in arrival order
      std::vector<PacketBeat> packet;
      PacketBeat item;
      int filled = 0;
      for (int w = 0; w < received; ++w) {
        int position = first + w;
        int64_t time = boundary_time + position + offset;
        const PhySample& s = sample_at(samples, position + offset);
        const bool poisoned = poison[position - x];
        const bool closes = complete && w == received - 1;
        bool completed_one = false;
        if (filled + bytes_per_word > kBeatBytes) r.words_across_beats++;
        for (int j = 0; j < bytes_per_word; ++j) {
          if (filled == 0) item.first_time = time;
          item.beat.data[filled / 4] |= static_cast<uint32_t>(word_byte(s, j)) << (8 * (filled % 4));
          if (poisoned) {
            item.beat.user |= 1 << (filled / 4);
            item.poisoned = true;
          }
          filled++;
          if (filled == kBeatBytes) {
            item.last_time = time;
            item.beat.keep = 0xFFFFFFFFu;
            item.beat.last = closes && j == bytes_per_word - 1;
            item.second_of_word = completed_one;
            packet.push_back(item);
            item = PacketBeat();
            filled = 0;
            completed_one = true;
          }
        }
        if (closes && filled > 0) {
          item.last_time = time;
          item.beat.keep = (1u << filled) - 1;
          item.beat.last = true;
          item.second_of_word = completed_one;
          packet.push_back(item);
          item = PacketBeat();
          filled = 0;
        }
      }

      // Close an early end with the bytes since the last beat, or four zero bytes
      if (!complete) {
        int64_t end_time = boundary_time + first + received + offset;
        if (filled == 0) {
          item.first_time = end_time;
          filled = 4;
        }
        item.last_time = end_time;
        item.beat.keep = (1u << filled) - 1;
        item.beat.user = 0xFF;
        item.beat.last = true;
        packet.push_back(item);
      }
      for (auto& entry : packet) {
        entry.beat.tid = global_alloc;
        entry.beat.dest = p;
      }

      // The packer records POISONED ahead of the buffer, so a closed or dropped allocation records it too
      bool any_poison = false;
      for (int w = 0; w < received; ++w) any_poison = any_poison || poison[first + w - x];
      bool poison_sent = false;
      int outcome = buffer_packet(p, packet, poison_sent);
      if (complete && outcome == kBufferComplete)
        r.packets_sent++;
      else
        r.packets_closed++;
      if (any_poison) {
        poisoned_allocs++;
        if (!poison_sent) poisoned_unsent++;
        ErrorEvent event;
        event.record = p;
        event.severity = kSevDe;
        event.code = kCodePoisoned;
        event.addr = global_alloc;
        event.time = boundary_time + first + received + offset;
        event.unit = kUnitPayload;
        record_error(event);
      }
    }

    // Class record and drift sample; a cut burst closes at the cut
    if (cls != kOnTime) {
      class_event.code = class_code(cls);
      class_event.burst_class = cls;
      class_event.time = boundary_time + (burst_cut ? cut : end - 1 + offset);
      class_event.order = kRankClass;
      record_error(class_event);
    } else {
      r.burst_count++;
    }
    if (cls == kOnTime || cls == kEarly || cls == kLate || cls == kRateMismatch) {
      int64_t value = sat0(static_cast<int64_t>(burst.eqd) - offset);
      if (value > kEqdMax) value = kEqdMax;
      apply_drift(p, burst.onu, frame, static_cast<uint32_t>(value), boundary_time + end - 1 + offset);
      r.drift_written++;
    }
    previous_end = end;
  }

  // Rogue detection over the monitored positions
  // A quiet window that a window runs through marks the frame only at its last position
  const bool quiet_held = window > line.quiet_start;
  int run_length = 0;
  int marked_at = -1;
  for (int q = std::max(0, lost_from); q < std::min(cut, kFrameWords); ++q)
    if (monitored[q] && sample_at(samples, q).signal) {
      lost_words_undecided("a monitored position with signal");
      break;
    }
  for (int q = 0; q < kFrameWords; ++q) {
    if (monitored[q] && sample_at(samples, q).signal) {
      run_length++;
      bool in_quiet = q >= line.quiet_start && q < line.quiet_start + line.quiet_len;
      bool may_mark = !quiet_held || !in_quiet || q == std::min(kFrameWords, line.quiet_start + line.quiet_len) - 1;
      if (run_length > filter && marked_at < 0 && may_mark) marked_at = q;
    } else {
      run_length = 0;
    }
  }
  if (marked_at < 0) {
    rogue_streak_[p] = 0;
    return;
  }
  rogue_streak_[p]++;
  if (rogue_streak_[p] >= sup.count_needed()) {
    ErrorEvent event;
    event.record = p;
    event.severity = kSevCi;
    event.code = kCodeRogue;
    event.addr = (static_cast<uint64_t>(frame & 0xFFFF) << 48) |
                 (static_cast<uint64_t>(marked_at) << 32);
    event.time = boundary_time + marked_at;
    event.order = kRankRogue;
    record_error(event);
    rogue_declared_at.push_back(boundary_time + marked_at);
  }
}

}  // namespace eld
