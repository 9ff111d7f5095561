// Invariant checks on every top-level run

#include "eld_invariants.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "eld_harness.h"

namespace eld {

namespace {

// Counters are read this many words after the last burst's latest class decision, and no
// later than this many words before the port boundary
constexpr int kClassLatencyWords = 40;
constexpr int kReadLead = 24;

// Core cycles per line word, as a ratio
constexpr int64_t kCorePerLine = 125;
constexpr int64_t kLinePerCore = 81;

constexpr int kClassLsb[dual::kClassSlots] = {-1, 0, 8, 16, 24, 32, 40};

// A window request shorter than one response places no window
constexpr int kMinWindow = 21;

bool is_class_code(int code) {
  return (code >= kCodeMissing && code <= kCodeLate) || code == dual::kCodeRateMismatch;
}

}  // namespace

void Invariants::fail(const std::string& kind, int port, uint32_t frame, const std::string& message) {
  h_.fail("INVARIANT " + kind + ": port " + std::to_string(port) + " frame " + std::to_string(frame) +
          ": " + message);
}

// Take the registers of a tick before the model clears the window request
void Invariants::tick() {
  const Model& m = h_.model;
  TickRegisters t;
  t.frame = m.frame_valid() ? m.frame() + 1 : 0;
  t.lead = m.lead();
  t.quiet_interval = m.quiet_interval();
  for (int p = 0; p < h_.params.ports; ++p) {
    t.enable[p] = m.port[p].enable;
    t.usable_end[p] = m.usable_end(p);
    t.guard[p] = m.port[p].guard;
    t.min_grant[p] = m.port[p].effective_min_grant();
    t.window[p] = m.port[p].window;
  }
  ticks_[t.frame] = t;
  for (auto it = ticks_.begin(); it != ticks_.end();)
    it = static_cast<int32_t>(t.frame - it->first) > 16 ? ticks_.erase(it) : std::next(it);
}

// Queue the counter reads of every port that reaches its read point
void Invariants::line_word() {
  Harness& h = h_;
  if (!h.line_known || h.core_in_reset || h.line_in_reset || h.manual_axi || !h.model.frame_valid())
    return;
  for (int p = 0; p < h.params.ports; ++p) {
    if ((h.ports_unchecked >> p) & 1) continue;
    int position = h.line_position - h.offset[p];
    int64_t frame = h.model.frame();
    if (position < 0) {
      position += kFrameWords;
      frame -= 1;
    }
    if (frame < 0 || reads_[p].count(static_cast<uint32_t>(frame))) continue;

    // Read as soon as the frame's last burst is classified, at the latest in the quiet window
    int read_at = kFrameWords - kReadLead;
    auto last = map_last_end_[p].find(static_cast<uint32_t>(frame));
    if (last != map_last_end_[p].end())
      read_at = std::min(read_at, last->second + static_cast<int>(h.model.sup.margin + h.model.sup.release) +
                                      kClassLatencyWords);
    if (position < read_at) continue;
    CounterRead read;
    read.frame = static_cast<uint32_t>(frame);
    read.line_time = h.line_cycle;
    read.core_time = h.core_cycle;
    read.epoch = epoch_;
    read.position = position;
    uint32_t record = kRecordBase + kRecordStride * p;
    read.bursts = h.queue_read_first(kPortBase + kPortStride * p + kPregBurstCount);
    read.misc1 = h.queue_read_first(record + kRregMisc1);
    read.misc0 = h.queue_read_first(record + kRregMisc0);
    if (h.model.port[p].loss_possible)
      read.lost = h.queue_read_first(kPortBase + kPortStride * p + kPregLostEvents);
    reads_[p][read.frame] = read;
  }
}

void Invariants::host_write(uint32_t addr, int64_t core_time) {
  uint32_t a = addr & 0xFFFF8;
  if (a < kRecordBase || a >= kRecordBase + 8 * kRecordStride) return;
  int n = (a - kRecordBase) / kRecordStride;
  uint32_t offset = (a - kRecordBase) % kRecordStride;
  if (offset == kRregMisc0) misc_writes_[n][0].push_back(core_time);
  if (offset == kRregMisc1) misc_writes_[n][1].push_back(core_time);
}

void Invariants::map_received(int p, const MapFrame& map, const std::vector<uint64_t>& descriptors) {
  // Find the tick whose pass built this map
  const TickRegisters* tick = nullptr;
  uint32_t pass_frame = 0;
  for (int lead = 0; lead <= 2 && !tick; ++lead) {
    auto found = ticks_.find(map.frame - 1 - lead);
    if (found != ticks_.end() && found->second.lead == lead) {
      tick = &found->second;
      pass_frame = found->first;
    }
  }
  maps_checked_++;
  if (!tick) {
    layout_failures_++;
    fail("layout", p, map.frame, "no tick seen whose pass builds this map");
    return;
  }
  check_layout(p, map, descriptors, *tick);
  map_bursts_[p][map.frame] = static_cast<int>(map.bursts.size());
  if (!map.bursts.empty()) {
    map_first_delimiter_[p][map.frame] = map.bursts.front().delimiter_pos();
    const MapBurst& last_burst = map.bursts.back();
    const MapAlloc& last_alloc = map.allocs[last_burst.first_alloc + last_burst.num_allocs - 1];
    map_last_end_[p][map.frame] = last_alloc.start + dual::report_words(last_burst.rate) + last_alloc.len;
  }
  pending_maps_.push_back({p, pass_frame, map});
}

// Frame layout, map limits and window placement from the registers of the tick
void Invariants::check_layout(int p, const MapFrame& map, const std::vector<uint64_t>& descriptors,
                              const TickRegisters& tick) {
  std::ostringstream out;
  const int usable = static_cast<int>(tick.usable_end[p]);
  const int guard = static_cast<int>(tick.guard[p]);
  const int min_grant = static_cast<int>(tick.min_grant[p]);
  const int quiet = tick.quiet_interval;

  // Window part in this frame: a remainder of the previous frame's window, or a new request
  int window_kind = 0, window_length = 0, window_part = 0;
  bool continued = false;
  auto previous = window_length_[p].find(map.frame - 1);
  int request_kind = bits(tick.window[p], 1, 0);
  if (previous != window_length_[p].end() && previous->second > kFrameWords) {
    continued = true;
    window_length = previous->second - kFrameWords;
    window_part = std::min(window_length, kFrameWords);
  } else if (request_kind == kWinDiscovery || request_kind == kWinRanging) {
    window_kind = request_kind;
    window_length = bits(tick.window[p], 31, 16);
    if (window_length < kMinWindow) window_length = 0;
    window_part = std::min(window_length, kFrameWords);
  }
  if (!continued && window_length > 0) window_length_[p][map.frame] = window_length;

  // Window and quiet descriptors
  int windows_seen = 0, quiet_seen = 0;
  for (uint64_t d : descriptors) {
    if (bits(d, 63, 60) != kDescWindow) continue;
    int kind = bits(d, 59, 58);
    int start = bits(d, 47, 32), length = bits(d, 15, 0);
    if (kind == kWinQuiet) {
      quiet_seen++;
      if (start != kFrameWords - quiet || length != quiet)
        out << "quiet window at " << start << " length " << length << ", expected at "
            << kFrameWords - quiet << " length " << quiet << "; ";
      continue;
    }
    windows_seen++;
    bool flag = bits(d, 49, 49);
    if (start != 0 || length != window_length || flag != continued ||
        (!continued && kind != window_kind))
      out << "window kind " << kind << " start " << start << " length " << length
          << (flag ? " continued" : "") << ", expected kind " << window_kind << " length "
          << window_length << (continued ? " continued" : "") << "; ";
  }
  if (quiet_seen != 1) out << quiet_seen << " quiet windows; ";
  if (windows_seen != (window_length > 0 ? 1 : 0))
    out << windows_seen << " ranging or discovery windows, expected " << (window_length > 0 ? 1 : 0)
        << "; ";

  // Limits
  if (map.allocs.size() > static_cast<size_t>(kMaxAllocsFrame))
    out << map.allocs.size() << " allocations above " << kMaxAllocsFrame << "; ";
  if (map.bursts.size() > static_cast<size_t>(kMaxBurstsFrame))
    out << map.bursts.size() << " bursts above " << kMaxBurstsFrame << "; ";
  size_t trailer_allocs = bits(descriptors.back(), 57, 48), trailer_bursts = bits(descriptors.back(), 40, 32);
  if (trailer_allocs != map.allocs.size() || trailer_bursts != map.bursts.size())
    out << "trailer counts " << trailer_allocs << " allocations and " << trailer_bursts
        << " bursts, descriptors " << map.allocs.size() << " and " << map.bursts.size() << "; ";

  // Bursts in order, each behind its guard, allocations back to back
  int cursor = window_part;
  for (size_t b = 0; b < map.bursts.size(); ++b) {
    const MapBurst& burst = map.bursts[b];
    if (burst.onu >= h_.params.onus) out << "burst " << b << " ONU " << burst.onu << " out of range; ";
    if (burst.num_allocs == 0) {
      out << "burst " << b << " holds no allocation; ";
      continue;
    }
    if (burst.start < cursor + guard)
      out << "burst " << b << " starts at " << burst.start << ", before " << cursor << " plus guard "
          << guard << "; ";
    int next = burst.start + burst.pre + burst.delim + 1;
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& alloc = map.allocs[burst.first_alloc + i];
      if (alloc.start != next)
        out << "allocation " << alloc.alloc << " starts at " << alloc.start << ", expected " << next
            << "; ";
      if (alloc.len < min_grant)
        out << "allocation " << alloc.alloc << " granted " << alloc.len << ", below the minimum "
            << min_grant << "; ";
      if (alloc.alloc >= h_.params.allocs) out << "allocation " << alloc.alloc << " out of range; ";
      next = alloc.start + dual::report_words(burst.rate) + alloc.len;
    }
    cursor = next;
  }
  if (!map.bursts.empty() && cursor > usable)
    out << "grants end at " << cursor << ", beyond the usable end " << usable << "; ";
  int end = map.bursts.empty() ? window_part : cursor;
  if (map.end != end) out << "end cursor " << map.end << ", expected " << end << "; ";

  if (!out.str().empty()) {
    layout_failures_++;
    fail("layout", p, map.frame, out.str());
  }
}

// Guaranteed grants stay whole and excess uses only capacity that no short allocation could use
void Invariants::check_guaranteed(const PendingMap& pending) {
  const int p = pending.port;
  const MapFrame& map = pending.map;
  auto tick_found = ticks_.find(pending.pass_frame);
  if (tick_found == ticks_.end()) return;
  const TickRegisters& tick = tick_found->second;
  const int64_t min_grant = tick.min_grant[p];
  const int64_t guard = tick.guard[p];

  std::map<int, GrantRecord> model;
  auto found = grants_.find({p, pending.pass_frame});
  if (found != grants_.end())
    for (const auto& g : found->second) model[g.alloc] = g;
  auto guaranteed_of = [&](int alloc) -> int64_t {
    auto it = model.find(alloc);
    return it == model.end() ? 0 : it->second.guaranteed;
  };

  std::ostringstream out;
  std::map<int, int64_t> granted;
  for (const auto& alloc : map.allocs) granted[alloc.alloc] += alloc.len;

  // Capacity spent on excess: words above Pg, new allocations and bursts opened by excess alone
  int64_t excess = 0;
  for (const auto& burst : map.bursts)
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& alloc = map.allocs[burst.first_alloc + i];
      int64_t pg = guaranteed_of(alloc.alloc);
      excess += std::max<int64_t>(0, alloc.len - pg);
      if (pg == 0) excess += dual::report_words(burst.rate);
    }
  int excess_only_bursts = 0, excess_only_allocs = 0;
  for (const auto& burst : map.bursts) {
    bool any_guaranteed = false;
    for (int i = 0; i < burst.num_allocs; ++i) {
      bool has = guaranteed_of(map.allocs[burst.first_alloc + i].alloc) > 0;
      any_guaranteed = any_guaranteed || has;
      if (!has) excess_only_allocs++;
    }
    if (!any_guaranteed) {
      excess_only_bursts++;
      excess += guard + burst.pre + burst.delim + 1;
    }
  }

  bool cut = false, deferred = false, alloc_limit = false, burst_limit = false;
  int64_t deferred_bound = INT64_MAX;
  for (const auto& entry : model) {
    const GrantRecord& g = entry.second;
    int64_t seen = granted.count(g.alloc) ? granted[g.alloc] : 0;
    if (seen < g.guaranteed)
      out << "allocation " << g.alloc << " granted " << seen << ", below its guaranteed " << g.guaranteed
          << "; ";
    if (g.short_reason != kNotShort && seen > g.guaranteed)
      out << "short allocation " << g.alloc << " granted " << seen << " above its guaranteed "
          << g.guaranteed << "; ";
    if (g.short_reason == kShortCut) cut = true;
    if (g.short_reason == kShortAllocLimit) alloc_limit = true;
    if (g.short_reason == kShortBurstLimit) burst_limit = true;
    if (g.short_reason == kShortDeferred) {
      deferred = true;
      deferred_bound = std::min<int64_t>(deferred_bound, 2 + g.overhead + min_grant);
    }
  }
  if (cut && excess > 0)
    out << "an allocation was cut for capacity, yet " << excess << " words went to excess; ";
  if (deferred && excess >= deferred_bound)
    out << "an allocation was deferred for capacity, yet " << excess
        << " words went to excess, enough for its minimum grant (" << deferred_bound << "); ";
  if (alloc_limit && excess_only_allocs > 0)
    out << "the allocation limit deferred an allocation, yet excess added " << excess_only_allocs
        << " allocations; ";
  if (burst_limit && excess_only_bursts > 0)
    out << "the burst limit deferred an allocation, yet excess opened " << excess_only_bursts
        << " bursts; ";

  guaranteed_maps_++;
  if (cut || deferred || alloc_limit || burst_limit) short_maps_++;
  if (!out.str().empty()) {
    guaranteed_failures_++;
    fail("guaranteed", p, map.frame, out.str());
  }
}

// The reads must be answered before the first burst of the next frame can be classified
bool Invariants::read_in_time(int p, const CounterRead& read) const {
  int64_t deadline = INT64_MAX;
  auto next = map_first_delimiter_[p].find(read.frame + 1);
  if (next != map_first_delimiter_[p].end()) {
    int64_t words = kFrameWords - read.position + next->second - static_cast<int64_t>(h_.model.sup.margin);
    deadline = read.core_time + words * kCorePerLine / kLinePerCore - 4;
  }
  for (const auto& op : {read.misc0, read.misc1, read.bursts})
    if (!op || !op->done || op->completed > deadline) return false;
  return true;
}

// Per port frame: bursts of the checked map = on-time count + class counts, and class CEs
void Invariants::evaluate_counters(int p, bool final_pass) {
  auto& reads = reads_[p];
  const Model& m = h_.model;
  while (reads.size() >= 2) {
    auto first = reads.begin();
    auto second = std::next(first);
    const CounterRead& start = first->second;
    const CounterRead& end = second->second;
    const uint32_t frame = end.frame;
    bool done = true;
    for (const auto& op : {start.misc0, start.misc1, start.bursts, end.misc0, end.misc1, end.bursts})
      done = done && op && op->done;
    if (!done && !final_pass) break;
    if (!m.frame_valid() || static_cast<int32_t>(m.frame() - (frame + 1)) < 0) break;
    bool have_map = map_bursts_[p].count(frame) > 0;
    if (!have_map && ((h_.late_maps_allowed >> p) & 1) && !final_pass) break;

    // A port that the test leaves unchecked is skipped here as in the record checks
    if ((h_.ports_unchecked >> p) & 1) {
      reads.erase(first);
      continue;
    }

    auto tick = ticks_.find(frame);
    bool enabled = tick != ticks_.end() && tick->second.enable[p];
    int expected = enabled && have_map ? map_bursts_[p][frame] : 0;
    bool decided = false;
    std::ostringstream out;

    // A port disabled at this tick with its boundary within the tick's slack may be found enabled
    // at the boundary, and its lane then checks the frame of the map already sent
    auto previous = ticks_.find(frame - 1);
    if (!enabled && have_map && previous != ticks_.end() && previous->second.enable[p] &&
        h_.offset[p] < kTickSlackWords) {
      frames_undecided_++;
      if (map_bursts_[p][frame] > 0) undecided_with_bursts_++;
      reads.erase(first);
      continue;
    }

    if (done && start.frame + 1 == frame && start.epoch == end.epoch && tick != ticks_.end() &&
        read_in_time(p, start) && read_in_time(p, end)) {
      uint64_t misc0_start = start.misc0->result, misc0_end = end.misc0->result;
      uint64_t misc1_start = start.misc1->result, misc1_end = end.misc1->result;
      uint32_t on_time = static_cast<uint32_t>(end.bursts->result - start.bursts->result);

      // Host writes between the two reads leave that register's delta unknown
      auto written = [&](int which, const std::shared_ptr<AxiOp>& from, const std::shared_ptr<AxiOp>& to) {
        for (int64_t t : misc_writes_[p][which])
          if (t > from->completed && t < to->completed) return true;
        return false;
      };
      bool misc0_written = written(0, start.misc0, end.misc0);
      bool misc1_written = written(1, start.misc1, end.misc1);

      // CEs other than burst classes that the model logged between the two reads
      int64_t other = 0;
      for (const auto& event : other_ces_[p])
        if (event.time > start.line_time && event.time <= end.line_time) other++;
      int ce_delta = static_cast<int>((bits(misc0_end, 39, 32) - bits(misc0_start, 39, 32)) & 0xFF);

      // Lane errors lost to a full queue, where the test allows losses: every one a CE, either a
      // class that neither class nor CE counter saw or another CE that the CE counter missed
      int64_t lost = 0;
      bool lossy = start.lost || end.lost;
      if (lossy) {
        if (!start.lost || !end.lost || !start.lost->done || !end.lost->done) {
          frames_undecided_++;
          if (expected > 0) undecided_with_bursts_++;
          reads.erase(first);
          continue;
        }
        lost = static_cast<uint32_t>(end.lost->result - start.lost->result);
        if (lost > 0) frames_with_losses_++;
      }

      bool saturated = false;
      int classes = 0;
      std::ostringstream counts;
      for (int c = 1; c < dual::kClassSlots; ++c) {
        int before = bits(misc1_start, kClassLsb[c] + 7, kClassLsb[c]);
        int after = bits(misc1_end, kClassLsb[c] + 7, kClassLsb[c]);
        if (before == 255 || after == 255) saturated = true;
        if (!misc1_written && after < before)
          out << dual::class_label(c) << " counter fell from " << before << " to " << after << "; ";
        classes += after - before;
        counts << " " << dual::class_label(c) << " " << after - before;
      }

      if (!misc1_written && !saturated) {
        decided = true;
        frames_by_class_counters_++;
        int64_t unseen = static_cast<int64_t>(expected) - on_time - classes;
        if (unseen != 0 && !(lossy && unseen > 0 && unseen <= lost))
          out << expected << " bursts expected, BURST_COUNT rose by " << on_time
              << " and the class counters by" << counts.str()
              << (lossy ? ", LOST_EVENTS by " + std::to_string(lost) : std::string()) << "; ";
        if (!misc0_written && ((ce_delta + lost - other - classes - (lossy ? unseen : 0)) & 0xFF) != 0)
          out << "CE counter rose by " << ce_delta << ", expected " << classes << " class CEs and "
              << other << " other CEs" << (lossy ? " less " + std::to_string(lost - unseen) + " lost" : std::string())
              << "; ";
      } else if (!misc0_written) {
        decided = true;
        frames_by_ce_counter_++;
        int class_ces = static_cast<int>((ce_delta - other) & 0xFF);
        int64_t missing = static_cast<int64_t>(expected) - on_time;
        bool agrees = missing == class_ces || (missing == 256 && class_ces == 0);
        if (lossy) agrees = missing >= 0 && ((missing - class_ces - lost) & 0xFF) == 0;
        if (!agrees)
          out << expected << " bursts expected, BURST_COUNT rose by " << on_time
              << " and the CE counter by " << ce_delta << " with " << other << " other CEs; ";
      }
    }

    if (decided) {
      if (expected > 0) frames_with_bursts_++;
      bursts_accounted_ += expected;
      if (!out.str().empty()) {
        class_failures_++;
        fail("classes", p, frame, out.str());
      }
    } else {
      frames_undecided_++;
      if (expected > 0) undecided_with_bursts_++;
    }
    reads.erase(first);
  }
}

void Invariants::frame_hook() {
  Model& m = h_.model;

  // Index the model's grants by port and pass
  if (m.grants.size() < grant_cursor_) grant_cursor_ = 0;
  for (; grant_cursor_ < m.grants.size(); ++grant_cursor_) {
    const GrantRecord& g = m.grants[grant_cursor_];
    grants_[{g.port, g.frame}].push_back(g);
  }

  // Keep the model's port CEs other than burst classes
  if (m.event_log.size() < event_cursor_) event_cursor_ = 0;
  for (; event_cursor_ < m.event_log.size(); ++event_cursor_) {
    const ErrorEvent& event = m.event_log[event_cursor_];
    if (event.record < kMaxPorts && event.severity == kSevCe && !is_class_code(event.code))
      other_ces_[event.record].push_back(event);
  }

  // Maps whose pass the model has run
  uint32_t g = m.frame();
  for (auto it = pending_maps_.begin(); it != pending_maps_.end();) {
    if (static_cast<int32_t>(it->pass_frame - g) > 0) {
      ++it;
      continue;
    }
    check_guaranteed(*it);
    it = pending_maps_.erase(it);
  }

  for (int p = 0; p < h_.params.ports; ++p) evaluate_counters(p, false);

  // Forget what no pending check can need
  for (auto it = grants_.begin(); it != grants_.end();)
    it = static_cast<int32_t>(g - it->first.second) > 8 ? grants_.erase(it) : std::next(it);
  for (int p = 0; p < kMaxPorts; ++p) {
    for (auto* table : {&map_bursts_[p], &window_length_[p], &map_first_delimiter_[p], &map_last_end_[p]})
      for (auto it = table->begin(); it != table->end();)
        it = static_cast<int32_t>(g - it->first) > 16 ? table->erase(it) : std::next(it);
    int64_t oldest = reads_[p].empty() ? h_.line_cycle : reads_[p].begin()->second.line_time;
    while (!other_ces_[p].empty() && other_ces_[p].front().time <= oldest) other_ces_[p].pop_front();
    int64_t oldest_core = reads_[p].empty() ? h_.core_cycle : reads_[p].begin()->second.core_time;
    for (auto& writes : misc_writes_[p])
      writes.erase(std::remove_if(writes.begin(), writes.end(), [&](int64_t t) { return t < oldest_core; }),
                   writes.end());
  }
}

void Invariants::core_reset() {
  epoch_++;
  ticks_.clear();
  pending_maps_.clear();
  grants_.clear();
  grant_cursor_ = h_.model.grants.size();
  event_cursor_ = h_.model.event_log.size();
  for (int p = 0; p < kMaxPorts; ++p) {
    window_length_[p].clear();
    map_bursts_[p].clear();
    map_first_delimiter_[p].clear();
    map_last_end_[p].clear();
    other_ces_[p].clear();
    reads_[p].clear();
    misc_writes_[p][0].clear();
    misc_writes_[p][1].clear();
  }
}

void Invariants::line_reset() { epoch_++; }

void Invariants::finish() {
  if (h_.model.frame_valid())
    for (int p = 0; p < h_.params.ports; ++p) evaluate_counters(p, true);
  std::printf("INVARIANT layout: %llu maps checked, %llu failed\n",
              static_cast<unsigned long long>(maps_checked_), static_cast<unsigned long long>(layout_failures_));
  std::printf("INVARIANT classes: %llu port frames decided (%llu by the class counters, %llu by the CE "
              "counter), %llu with bursts, %llu bursts accounted, %llu undecided (%llu with bursts), %llu failed\n",
              static_cast<unsigned long long>(frames_by_class_counters_ + frames_by_ce_counter_),
              static_cast<unsigned long long>(frames_by_class_counters_),
              static_cast<unsigned long long>(frames_by_ce_counter_),
              static_cast<unsigned long long>(frames_with_bursts_),
              static_cast<unsigned long long>(bursts_accounted_),
              static_cast<unsigned long long>(frames_undecided_),
              static_cast<unsigned long long>(undecided_with_bursts_),
              static_cast<unsigned long long>(class_failures_));
  if (frames_with_losses_)
    std::printf("INVARIANT classes: %llu port frames lost lane errors to a full queue\n",
                static_cast<unsigned long long>(frames_with_losses_));
  std::printf("INVARIANT guaranteed: %llu maps checked, %llu with a short allocation, %llu failed\n",
              static_cast<unsigned long long>(guaranteed_maps_), static_cast<unsigned long long>(short_maps_),
              static_cast<unsigned long long>(guaranteed_failures_));
  if (undecided_with_bursts_ > 0 && frames_with_bursts_ == 0)
    h_.fail("INVARIANT classes: no port frame with bursts could be decided");
}

}  // namespace eld
