// Erlian-DBA reference model: registers, tables, frames and the DBA

#include "eld_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace eld {

const char* class_name(int cls) {
  static const char* names[kClassCount] = {"on time", "missing", "overlapping", "truncated",
                                           "early",   "late",    "rate mismatch"};
  return cls >= 0 && cls < kClassCount ? names[cls] : "?";
}

int class_code(int cls) {
  static const int codes[kClassCount] = {0,          kCodeMissing, kCodeOverlap,     kCodeTruncated,
                                         kCodeEarly, kCodeLate,    kCodeRateMismatch};
  return codes[cls];
}

int class_counter_lsb(int cls) {
  static const int lsbs[kClassCount] = {-1, 0, 8, 16, 24, 32, 40};
  return cls >= 0 && cls < kClassCount ? lsbs[cls] : -1;
}

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

static int log2_of(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

// Descriptor encoding
std::vector<uint64_t> MapFrame::descriptors() const {
  std::vector<uint64_t> out;
  out.push_back((kDescHeader << 60) | field(port, 57, 3) | field(withheld, 56, 1) |
                field(lead, 54, 2) | field(frame, 0, 32));
  if (window_kind != 0 && (!withheld || window_continued))
    out.push_back((kDescWindow << 60) | field(window_kind, 58, 2) | field(window_onu, 50, 8) |
                  field(window_continued, 49, 1) | field(window_rate, 48, 1) | field(0, 32, 16) |
                  field(window_len, 0, 16));
  if (!withheld) {
    for (const auto& burst : bursts) {
      out.push_back((kDescBurst << 60) | field(burst.onu, 52, 8) | field(burst.start, 36, 16) |
                    field(burst.pre, 30, 6) | field(burst.delim, 28, 2) | field(burst.rate, 27, 1) |
                    field(burst.eqd, 0, 18));
      for (int i = 0; i < burst.num_allocs; ++i) {
        const MapAlloc& alloc = allocs[burst.first_alloc + i];
        out.push_back((kDescAlloc << 60) | field(alloc.alloc, 48, 10) | field(alloc.start, 32, 16) |
                      field(alloc.len, 0, 16));
      }
    }
  }
  out.push_back((kDescWindow << 60) | field(kWinQuiet, 58, 2) | field(quiet_start, 32, 16) |
                field(quiet_len, 0, 16));
  int alloc_count = withheld ? 0 : static_cast<int>(allocs.size());
  int burst_count = withheld ? 0 : static_cast<int>(bursts.size());
  out.push_back((kDescTrailer << 60) | field(alloc_count, 48, 10) | field(burst_count, 32, 9) |
                field(end, 0, 16));
  return out;
}

int MapFrame::burst_end(size_t index) const {
  const MapBurst& burst = bursts[index];
  const MapAlloc& last = allocs[burst.first_alloc + burst.num_allocs - 1];
  return last.start + report_words(burst.rate) + last.len;
}

bool parse_map(const std::vector<uint64_t>& descriptors, MapFrame& map, std::string& error) {
  map = MapFrame();
  if (descriptors.size() < 3) {
    error = "map shorter than header, quiet window and trailer";
    return false;
  }
  for (size_t i = 0; i < descriptors.size(); ++i) {
    uint64_t d = descriptors[i];
    uint64_t type = bits(d, 63, 60);
    if (i == 0) {
      if (type != kDescHeader) {
        error = "map does not start with a header";
        return false;
      }
      map.port = bits(d, 59, 57);
      map.withheld = bits(d, 56, 56);
      map.lead = bits(d, 55, 54);
      map.frame = bits(d, 31, 0);
    } else if (type == kDescWindow) {
      int kind = bits(d, 59, 58);
      if (kind == kWinQuiet) {
        map.quiet_start = bits(d, 47, 32);
        map.quiet_len = bits(d, 15, 0);
      } else {
        map.window_kind = kind;
        map.window_onu = bits(d, 57, 50);
        map.window_continued = bits(d, 49, 49);
        map.window_rate = bits(d, 48, 48);
        map.window_len = bits(d, 15, 0);
      }
    } else if (type == kDescBurst) {
      MapBurst burst;
      burst.onu = bits(d, 59, 52);
      burst.start = bits(d, 51, 36);
      burst.pre = bits(d, 35, 30);
      burst.delim = bits(d, 29, 28);
      burst.rate = bits(d, 27, 27);
      burst.eqd = bits(d, 17, 0);
      burst.first_alloc = static_cast<int>(map.allocs.size());
      map.bursts.push_back(burst);
    } else if (type == kDescAlloc) {
      if (map.bursts.empty()) {
        error = "allocation descriptor before any burst";
        return false;
      }
      MapAlloc alloc;
      alloc.alloc = bits(d, 57, 48);
      alloc.start = bits(d, 47, 32);
      alloc.len = bits(d, 15, 0);
      alloc.onu = map.bursts.back().onu;
      map.allocs.push_back(alloc);
      map.bursts.back().num_allocs++;
    } else if (type == kDescTrailer) {
      if (i + 1 != descriptors.size()) {
        error = "trailer before the end of the map";
        return false;
      }
      map.end = bits(d, 15, 0);
    } else {
      error = "unknown descriptor type " + hex64(d);
      return false;
    }
  }
  return true;
}

Model::Model(const BuildParams& build) : params(build) { core_reset(); }

void Model::core_reset() {
  for (int p = 0; p < kMaxPorts; ++p) {
    port[p] = PortRegs();
    for (int bank = 0; bank < 2; ++bank) sla[bank][p].assign(params.allocs, SlaEntry());
    slots[p].assign(params.allocs, {ReportSlot(), ReportSlot()});
    hints[p].assign(params.allocs, {HintSlot(), HintSlot()});
    state[p].assign(params.allocs, StateEntry());
    onu[p].assign(params.onus, OnuEntry());
    eqd_history[p].assign(params.onus, EqdHistory());
    expected_maps[p].clear();
    timeline[p].clear();
    expected_beats[p].clear();
    buffer_[p] = PayloadBuffer();
    for (auto& count : buffer_outcomes[p]) count = 0;
    rogue_streak_[p] = 0;
    map_withheld_forced[p] = false;
    unread_[p][0] = unread_[p][1] = 0;
    tick_gap_[p] = false;
    tick_stale_[p] = false;
    hint_unread_[p][0] = hint_unread_[p][1] = 0;
    tick_hint_gap_[p] = false;
    tick_window_[p] = WindowPart();
    carry_[p] = WindowPart();
    open_window_[p] = OpenWindow();
    mapped_[p] = false;
    map_choices[p].clear();
    plan_[p].reset();
    pending_rate_[p] = PendingRate();
  }
  ranging_outcomes.clear();
  discovery.clear();
  discovery_dropped = 0;
  discovery_pushed = 0;
  sup = SupConfig();
  ctrl = 0;
  quiet = 96;
  scrub = 0x01000000;
  eqd_target = 0;
  commit_pending = 0;
  passes_run = 0;
  overruns = 0;
  map_trimmed = 0;
  pass_started_ = false;
  tick_open_ = false;
  last_tick_frame = 0xFFFFFFFF;
  records.reset();
  undecided.clear();
  for (auto& reads : table_reads_) reads = 0;
  for (auto& injection : table_injection) injection = TableInjection();
  for (auto& table : stored_) table.assign(2 * kMaxPorts * kAllocStride, kStoredClean);
  onu_host_written_.assign(kMaxPorts * kOnuStride, -1);
  init_done_ = false;
  line_down_ = false;
  reset_started_.clear();
  frame_valid_ = false;
  frame_ = 0xFFFFFFFF;
  pass_pending_ = false;
  sla_staged_ = false;

  // The hint in the port is lost and H returns to 1; the tick's latency is kept
  hint_h_ = kHintResetFrame;
  hint_ticks_.clear();
  hint_pending_ = HintRecord();
  hint_behind_pass_.clear();
  hint_slot_written_.clear();
  hint_count = HintCounts();
  hint_last_decision_ = -1000;
  hint_first_ready_ = -1;
  hint_hold_until_ = -1;
  hint_frame_bad_ = false;
  hint_ready_bad_ = false;
  hint_used_pass_ = 0;
  tick_hints_ = false;
}

void Model::line_reset(int64_t now_line) {
  line_down_ = true;

  // Frames already begun are discarded by the lanes
  for (int p = 0; p < kMaxPorts; ++p) {
    if (frame_valid_) timeline[p].erase(frame_);
    rogue_streak_[p] = 0;
    OpenWindow& open = open_window_[p];
    if (open.valid && open.kind == kWinRanging && !open.decided)
      ranging_outcome(p, open, kCodeRngLost, 0, now_line);
    open = OpenWindow();
  }
}

bool Model::port_boundary(int p, uint32_t frame, int64_t now_line) {
  if (port[p].enable) return false;
  auto found = timeline[p].find(frame);
  if (found == timeline[p].end()) return false;
  const MapFrame& line = found->second;
  if (line.window_kind == kWinRanging && !line.window_continued) {
    OpenWindow lost;
    lost.kind = line.window_kind;
    lost.onu = line.window_onu % params.onus;
    lost.frame = frame;
    ranging_outcome(p, lost, kCodeRngLost, 0, now_line);
  }
  timeline[p].erase(found);
  return true;
}

bool Model::reset_started(uint32_t frame) const {
  return std::find(reset_started_.begin(), reset_started_.end(), frame) != reset_started_.end();
}

int Model::quiet_interval() const {
  int floor_value = static_cast<int>(2 * sup.effective_filter() + 2 * sup.margin);
  return std::min(std::max(static_cast<int>(quiet), floor_value), kFrameWords);
}

int Model::usable_end(int p) const {
  return std::min(static_cast<int>(port[p].effective_capacity()), kFrameWords - quiet_interval());
}

void Model::record_error(const ErrorEvent& event) {
  records.record(event);
  event_log.push_back(event);
}

void Model::payload_taken(int p, int64_t line_time) {
  buffer_[p].taken.push_back(line_time);
}

// Beats of the port taken at the output before a line time
int64_t Model::taken_before(int p, int64_t line_time) const {
  const auto& taken = buffer_[p].taken;
  return std::lower_bound(taken.begin(), taken.end(), line_time) - taken.begin();
}

// Decide whether a beat finds room: 1 written, 0 refused. The beat reaches the buffer some time
// between its completing word and that word plus the input latency, so the outcome is certain
// only when the output took no beat of the port in that span while the buffer was at its limit.
int Model::buffer_write(int p, const PacketBeat& packet_beat) {
  PayloadBuffer& b = buffer_[p];
  if (payload_unbounded) return 1;

  // Another port's beats may hold the shared output stage
  bool alone = true;
  for (int q = 0; q < params.ports; ++q)
    if (q != p && (port[q].enable || buffer_[q].written > static_cast<int64_t>(buffer_[q].taken.size())))
      alone = false;
  auto held = [&](int64_t outstanding, bool most) {
    int64_t staged = std::min<int64_t>(kOutputStageBeats, outstanding);
    return outstanding - (most && !alone ? 0 : staged);
  };
  int64_t most = held(b.written - taken_before(p, packet_beat.last_time), true);
  const int64_t latest = packet_beat.last_time + kPayloadLatencyWords + (packet_beat.second_of_word ? 1 : 0);
  int64_t least = held(b.written - taken_before(p, latest), false);
  if (most < kPayloadBufferBeats - 1) return 1;
  if (least >= kPayloadBufferBeats - 1) return 0;
  undecided.push_back("port " + std::to_string(p) + " allocation " +
                             std::to_string(packet_beat.beat.tid) +
                             ": the output took a beat of the port while the buffer was at its limit and this beat was on its way");
  return 1;
}

// Pass one allocation's beats through the port's buffer into the expected output
int Model::buffer_packet(int p, const std::vector<PacketBeat>& packet, bool& poison_sent) {
  PayloadBuffer& b = buffer_[p];
  int outcome = kBufferComplete;
  poison_sent = false;
  for (size_t i = 0; i < packet.size(); ++i) {
    const PacketBeat& item = packet[i];
    if (buffer_write(p, item)) {
      expected_beats[p].push_back(item.beat);
      b.written++;
      poison_sent = poison_sent || item.poisoned;
      continue;
    }
    if (trace_buffer)
      std::printf("TRACE buffer port %d allocation %d beat %zu refused at line %lld: %lld written, %lld taken\n", p,
                  item.beat.tid, i, static_cast<long long>(item.last_time), static_cast<long long>(b.written),
                  static_cast<long long>(taken_before(p, item.last_time)));

    // The first beat refused drops the allocation whole; a later one is replaced by a closing beat
    ErrorEvent event;
    event.record = p;
    event.severity = kSevUe;
    event.addr = static_cast<uint32_t>(item.beat.tid);
    event.time = item.last_time;
    event.unit = kUnitPayload;
    if (i == 0) {
      outcome = kBufferDropped;
      event.code = kCodeAllocDropped;
    } else {
      outcome = kBufferClosed;
      event.code = kCodeBufOverflow;
      event.covered = true;
      Beat close;
      close.tid = item.beat.tid;
      close.dest = p;
      close.keep = 0xF;
      close.last = true;
      close.user = 0xFF;
      expected_beats[p].push_back(close);
      b.written++;
    }
    record_error(event);
    break;
  }
  buffer_outcomes[p][outcome]++;
  return outcome;
}

void Model::frame_start(int64_t now_line, int64_t now_core) {
  advance_core(now_core);
  frame_ = frame_valid_ ? frame_ + 1 : 0;
  frame_valid_ = true;
  last_tick_frame = frame_;
  hint_tick(now_core);

  // Remember the frame that the line reset starts, for as long as its reports can arrive
  if (line_down_) {
    line_down_ = false;
    reset_started_.erase(std::remove_if(reset_started_.begin(), reset_started_.end(),
                                        [&](uint32_t f) { return frame_ - f > 16; }),
                         reset_started_.end());
    reset_started_.push_back(frame_);
  }

  // Count every frame start against both slot parities of every port
  for (int p = 0; p < kMaxPorts; ++p)
    for (int parity = 0; parity < 2; ++parity) unread_[p][parity] = std::min(unread_[p][parity] + 1, kUnreadLimit);

  // A tick that finds the latest pass running is an overrun. A pass ends within PASS_CYCLES, and
  // the specification gives no least duration, so a tick within that time of the previous one
  // may or may not be an overrun: the test must say which before the frame's hook.
  if (pass_started_ && now_line - tick_line_time_ < kPassWords) {
    tick_open_ = true;
    open_tick_line_ = now_line;
    hint_ticks_.back().open = true;
    return;
  }
  start_tick(now_line);
}

// An overrun tick counts and records; the running pass keeps its frame and inputs
void Model::resolve_tick(bool overrun) {
  if (!tick_open_) return;
  tick_open_ = false;
  for (HintTick& tick : hint_ticks_) tick.open = false;
  if (!overrun) {
    start_tick(open_tick_line_);
    return;
  }
  overruns++;
  ErrorEvent event;
  event.record = 0;
  event.severity = kSevUe;
  event.code = kCodePassOverrun;
  event.addr = frame_;
  event.time = open_tick_line_;
  event.unit = kUnitDba;
  record_error(event);
}

void Model::start_tick(int64_t now_line) {
  // Run a pass that ended before this tick but whose frame hook never came, as after a line
  // reset early in its frame, so that it is not replaced by the new one
  if (pass_pending_) run_passes(now_line);
  tick_line_time_ = now_line;
  pass_started_ = false;
  tick_enabled_ports_ = 0;
  for (int p = 0; p < kMaxPorts; ++p) tick_gap_[p] = tick_stale_[p] = false;

  // A remainder is carried only by the next pass, so a tick without one drops it
  if (!(dba_enable() && init_done_)) {
    for (int p = 0; p < kMaxPorts; ++p) carry_[p] = WindowPart();
    return;
  }
  pass_started_ = true;

  // Apply commits, then copy each new active bank back to its shadow
  for (int p = 0; p < params.ports; ++p) {
    if (!(commit_pending & (1u << p))) continue;
    port[p].active_bank = !port[p].active_bank;
    port[p].commit_frame = frame_;
    const int active = port[p].active_bank;
    sla[!active][p] = sla[active][p];

    // The copy engine checks every entry it copies and forces a bad one uncorrectable in the
    // shadow, recording it against the active entry that failed
    for (int a = 0; a < params.allocs; ++a) {
      uint32_t index = static_cast<uint32_t>(p * kAllocStride + a);
      uint64_t addr = index | (active ? 0x10000u : 0u);
      int level = stored_error(0, active, index);
      if (level == kStoredDouble) {
        record_client(0, kSevUe, kCodeCopyForced, addr, false, kUnitTableCopy, now_line, now_line + kPassWords);
        stored_[0][stored_key(!active, index)] = kStoredDouble;
        continue;
      }
      if (level == kStoredSingle)
        record_client(0, kSevCe, kCodeSingleBit, addr, false, kUnitTableCopy, now_line, now_line + kPassWords);
      store_entry(0, !active, index, now_line, now_line + kPassWords, "copy-back");
    }
  }
  commit_pending = 0;

  // A pass uses the hint table only when its tick advances H
  tick_hints_ = !hint_ticks_.empty() && hint_ticks_.back().frame == frame_ &&
                hint_ticks_.back().after != hint_ticks_.back().before;

  // Take the enables and window requests. A port is skipped when its map frame is not past the
  // last one mapped, and a port that carries a remainder keeps its request.
  tick_enabled_ports_ = 0;
  for (int p = 0; p < kMaxPorts; ++p) tick_gap_[p] = tick_stale_[p] = false;
  const uint32_t map_frame = frame_ + 1 + static_cast<uint32_t>(lead());
  for (int p = 0; p < params.ports; ++p) {
    tick_window_[p] = WindowPart();
    bool enabled = port[p].enable &&
                   !(mapped_[p] && static_cast<int32_t>(map_frame - last_mapped_[p]) <= 0);
    bool carrying = enabled && carry_[p].kind != 0 && carry_frame_[p] + 1 == map_frame;
    if (carrying) {
      tick_window_[p] = carry_[p];
    } else if (enabled) {
      tick_window_[p].kind = bits(port[p].window, 1, 0);
      tick_window_[p].onu = bits(port[p].window, 15, 8);
      tick_window_[p].len = bits(port[p].window, 31, 16);
      tick_window_[p].rate = bits(port[p].window, 2, 2);
      if (tick_window_[p].kind == 3 || tick_window_[p].len < kWindowMin) tick_window_[p] = WindowPart();

      // A kind of 3 is no request, so the tick takes nothing and it reads back as written
      if (bits(port[p].window, 1, 0) != 3) port[p].window &= ~3u;
    }
    carry_[p] = WindowPart();
    if (enabled) {
      // Take the count of the parity that the pass reads, then restart it
      const int parity = (frame_ - 1) & 1;
      tick_gap_[p] = unread_[p][parity] >= kUnreadLimit;
      tick_stale_[p] = tick_gap_[p] && unread_[p][parity ^ 1] >= kUnreadLimit;
      unread_[p][parity] = 0;

      // The same for the hint slots of the map frame's parity, when the pass uses them
      const int hint_parity = map_frame & 1;
      tick_hint_gap_[p] = hint_unread_[p][hint_parity] >= kUnreadLimit;
      if (tick_hints_) hint_unread_[p][hint_parity] = 0;
      tick_enabled_ports_ |= 1u << p;
      mapped_[p] = true;
      last_mapped_[p] = map_frame;
    }
  }
  tick_lead_ = lead();
  pass_pending_ = true;
  pending_frame_ = frame_;
  passes_run++;

  // The pass reads the hint slots of its map frame's parity, whether or not it visits a port
  for (HintTick& tick : hint_ticks_)
    if (tick.frame == frame_) {
      tick.pass = true;
      tick.uses_hints = tick_hints_;
      tick.parity = map_frame & 1;
      tick.visited = tick_enabled_ports_;
    }
}

void Model::advance_core(int64_t now_core) {
  for (int n = 0; n < kNumRecords; ++n) {
    Record& record = records.at(n);
    if (record.inject_at < 0 || now_core < record.inject_at) continue;
    int kind = bits(record.pfgctl, 3, 1);
    record.inject_at = -1;
    record.pfgctl &= ~1ull;
    if (n < 8) {
      static const Severity severity_of[5] = {kSevNone, kSevCe, kSevUe, kSevDe, kSevCi};
      if (kind >= 1 && kind <= 4) {
        ErrorEvent event;
        event.record = n;
        event.severity = severity_of[kind];
        event.code = kCodeInjected;
        event.source = kSerrPort;
        event.addr = 0;
        event.addr_known = true;
        event.time = now_core * 81 / 125;
        event.unit = kUnitInject;
        record_error(event);
      }
    } else if (kind == 1 || kind == 2) {
      table_injection[n - 8].kind = kind;
      table_injection[n - 8].at = now_core;
    } else if (kind == 3 || kind == 4) {
      TableInjection& injection = table_injection[n - 8];
      injection.pending = true;
      injection.stored_kind = kind;
      injection.armed_line = now_core * 81 / 125;
      injection.taken_by.clear();
    }
  }
}

// Host writes
int Model::write(uint32_t addr, uint64_t data, uint8_t strb, int64_t now_core) {
  advance_core(now_core);
  uint32_t a = addr & 0xFFFF8;

  if (a < kPortBase) {
    switch (a) {
      case kRegCtrl: ctrl = data & 7; return kRespOkay;
      case kRegSupCfg:
        sup.tolerance = bits(data, 3, 0);
        sup.margin = bits(data, 11, 4);
        sup.release = bits(data, 19, 12);
        sup.filter = bits(data, 31, 20);
        sup.rogue_count = bits(data, 33, 32);
        return kRespOkay;
      case kRegQuiet: quiet = data & 0xFFFF; return kRespOkay;
      case kRegCommit: commit_pending |= data & ((1u << params.ports) - 1); return kRespOkay;
      case kRegScrub: scrub = data & 0xFFFF0001; return kRespOkay;
      case kRegEqdTarget: eqd_target = data & 0x3FFFF; return kRespOkay;
      case kRegId: case kRegStatus: case kRegFrame: case kRegPassCycles: case kRegIrq:
      case kRegDiscoverySn: case kRegDbaStats: case kRegDiscoveryInfo: case kRegHints:
      case kRegHintDiscards: case kRegHintUse:
        return kRespOkay;
      default: return kRespDecerr;
    }
  }

  if (a < 0x800) {
    int p = (a - kPortBase) / kPortStride;
    uint32_t offset = (a - kPortBase) % kPortStride;
    if (p >= params.ports || offset > kPregOccMax25) return kRespDecerr;
    PortRegs& r = port[p];
    switch (offset) {
      case kPregCtrl: r.enable = data & 1; break;
      case kPregCapacity: r.capacity = data & 0xFFFF; break;
      case kPregBurst:
        r.guard = bits(data, 7, 0);
        r.min_grant = bits(data, 23, 8);
        r.age_limit = bits(data, 27, 24);
        break;
      case kPregOffset: r.offset = data & 0xFFF; break;
      case kPregOccMax: r.occ_max = data & 0x3FFFFF; break;
      case kPregOccMax25: r.occ_max25 = data & 0x3FFFFF; break;
      case kPregWindow: r.window = data & 0xFFFFFF07u; break;
      default: break;
    }
    return kRespOkay;
  }

  if (a >= kRecordBase && a < kRecordBase + kNumRecords * kRecordStride) {
    int n = (a - kRecordBase) / kRecordStride;
    uint32_t offset = (a - kRecordBase) % kRecordStride;
    switch (offset) {
      case kRregCtlr: records.write_ctlr(n, data); break;
      case kRregStatus: records.write_status(n, data); break;
      case kRregAddr: records.write_addr(n, data); break;
      case kRregMisc0: records.write_misc(n, 0, data); break;
      case kRregMisc1: records.write_misc(n, 1, data); break;
      case kRregPfgctl:
      {
        Record& record = records.at(n);
        record.pfgctl = data & 0xF;
        if (n >= 8) table_injection[n - 8].pending = false;
        record.inject_at = (data & 1) ? now_core + static_cast<int64_t>(record.pfgcdn) : -1;
        break;
      }
      case kRregPfgcdn:
        records.at(n).pfgcdn = data & 0xFFFFFFFFull;
        break;
      default: break;
    }
    advance_core(now_core);
    return kRespOkay;
  }
  if (a == kRegErrGsr || a == kRegErrDevId) return kRespOkay;
  if (a < kTblSlaShadow) return kRespDecerr;

  // Table windows
  bool alloc_table = (a >= kTblSlaShadow && a < kTblOnu) || (a >= kTblSlaActive && a < kTblHint) || a >= kTblStateHigh;
  if (alloc_table) {
    uint32_t base = a & 0xE0000;
    uint32_t entry = (a - base) >> 4;
    int word = (a >> 3) & 1;
    int p = entry >> 10;
    int local = entry & 1023;
    if (p >= params.ports || local >= params.allocs) return kRespDecerr;
    if (strb != 0xFF) return kRespSlverr;
    if (base != kTblSlaShadow) return kRespSlverr;
    const int shadow = !port[p].active_bank;
    std::vector<SlaEntry>& bank = sla[shadow][p];
    const int64_t now_line = now_core * 81 / 125;
    if (word == 0) {
      sla_staged_ = true;
      sla_staged_entry_ = entry;
      sla_staged_word0_ = data;
    } else if (sla_staged_ && sla_staged_entry_ == entry) {
      bank[local] = SlaEntry::unpack(sla_staged_word0_, data);
      sla_staged_ = false;
      store_entry(0, shadow, entry, now_line, now_line, "host SLA write");
    } else {
      // A word-1 write reads the entry first and is dropped on a double-bit error
      uint64_t addr_bank = entry | (shadow ? 0x10000u : 0u);
      int level = stored_error(0, shadow, entry);
      if (level == kStoredDouble) {
        record_client(0, kSevUe, kCodeRmwDropped, addr_bank, false, kUnitTableHost, now_line, now_line);
        return kRespSlverr;
      }
      if (level == kStoredSingle)
        record_client(0, kSevCe, kCodeSingleBit, addr_bank, false, kUnitTableHost, now_line, now_line);
      bank[local] = SlaEntry::unpack(bank[local].word0(), data);
      store_entry(0, shadow, entry, now_line, now_line, "host SLA word-1 write");
    }
    return kRespOkay;
  }
  if (a >= kTblHint && a < kTblHint + 16 * kMaxPorts * kAllocStride) {
    uint32_t entry = (a - kTblHint) >> 4;
    if (static_cast<int>(entry >> 10) >= params.ports || static_cast<int>(entry & 1023) >= params.allocs)
      return kRespDecerr;
    return kRespSlverr;
  }
  if (a >= kTblOnu && a < kTblOnu + 8 * 2048) {
    uint32_t entry = (a - kTblOnu) >> 3;
    int p = entry >> 8;
    int local = entry & 255;
    if (p >= params.ports || local >= params.onus) return kRespDecerr;
    if (strb != 0xFF) return kRespSlverr;

    // A port's pass reads its ONU entries at times of its own between the port's boundary and the
    // end of PASS_CYCLES, so a host write in that span to an entry that an allocation names may or
    // may not reach the pass
    int64_t since_tick = now_core * 81 / 125 - tick_line_time_;
    bool referenced = false;
    for (const SlaEntry& s : sla[port[p].active_bank][p])
      if (static_cast<int>(s.onu % params.onus) == local) referenced = true;
    const OnuEntry written = OnuEntry::unpack(data & 0x0FFFFFFF);
    if (referenced && pass_started_ && (tick_enabled_ports_ & (1u << p)) && since_tick >= port[p].offset &&
        since_tick < kPassWords + kTickSlackWords) {
      const std::string where = "host write to port " + std::to_string(p) + " ONU entry " + std::to_string(local) +
                                " " + std::to_string(since_tick) + " words after tick " + std::to_string(frame_);
      const bool rate_only = ((written.pack() ^ onu[p][local].pack()) & ~(1u << 27)) == 0;

      // A change of the rate alone leaves a map for each split of the ONU's runs, taken before
      // the pass or applied to the pass already laid out
      if (!rate_only) {
        undecided.push_back(where + ", while that pass may still read it");
      } else if (pass_pending_) {
        if (pending_rate_[p].valid)
          undecided.push_back(where + ", the second rate change of the span");
        pending_rate_[p] = PendingRate{true, local, onu[p][local].rate, written.rate, where};
      } else {
        rate_choices(p, local, onu[p][local].rate, written.rate, where);
      }
    }
    onu[p][local] = written;
    eqd_history[p][local].base = onu[p][local].eqd;
    eqd_history[p][local].corrections.clear();
    onu_host_written_[entry] = now_core * 81 / 125;
    store_entry(3, 0, entry, now_core * 81 / 125, now_core * 81 / 125, "host ONU write");
    return kRespOkay;
  }
  return kRespDecerr;
}

// Flag a port record that holds EV_LOST where no loss is allowed. The model keeps every error, so
// a lost one is a failure of its own rather than a syndrome that matches nothing.
std::string Model::check_readback(uint32_t addr, uint64_t data) {
  uint32_t a = addr & 0xFFFF8;

  // LOST_EVENTS never falls, except by its wrap, and its upper half reads as zero
  if (a >= kPortBase && a < 0x800 && (a - kPortBase) % kPortStride == kPregLostEvents) {
    int p = (a - kPortBase) / kPortStride;
    if (p >= params.ports) return "";
    PortRegs& r = port[p];
    uint32_t count = static_cast<uint32_t>(data);
    std::string error;
    if (data >> 32)
      error = "port " + std::to_string(p) + " LOST_EVENTS " + hex64(data) + " has bits 63:32 set";
    else if (r.lost_seen && static_cast<int32_t>(count - r.lost_last_read) < 0)
      error = "port " + std::to_string(p) + " LOST_EVENTS fell from " + std::to_string(r.lost_last_read) +
              " to " + std::to_string(count);
    r.lost_seen = true;
    r.lost_last_read = count;
    return error;
  }

  if (a < kRecordBase || a >= kRecordBase + kNumRecords * kRecordStride) return "";
  int n = (a - kRecordBase) / kRecordStride;
  if ((a - kRecordBase) % kRecordStride != kRregStatus || !records.view(n).is_port) return "";
  if (!(data & kStV) || bits(data, 15, 8) != static_cast<uint64_t>(kCodeEvLost)) return "";
  if (n < kMaxPorts && port[n].loss_possible) return "";
  return "record " + std::to_string(n) + " holds EV_LOST (STATUS " + hex64(data) +
         "): an error was lost to a full event queue, which no test should cause";
}

void Model::allow_event_loss(int p) {
  port[p].loss_possible = true;
}

// Take the count of the latest read as final: from now on the register must hold it
std::string Model::settle_event_loss(int p) {
  PortRegs& r = port[p];
  r.loss_possible = false;
  if (!r.lost_seen) return "port " + std::to_string(p) + " LOST_EVENTS settled without a read";
  r.lost_events = r.lost_last_read;
  return "";
}

std::string Model::check_loss_balance(int p, int64_t from_line, int64_t to_line, uint64_t ce_delta,
                                      uint64_t lost_delta, uint64_t* expected_out) const {
  uint64_t lane_ces = 0, other_ces = 0, other = 0;
  for (const ErrorEvent& event : event_log) {
    if (event.record != p || event.time <= from_line || event.time > to_line) continue;
    // Payload errors lost are counted apart, and none of them is a CE
    if (event.severity != kSevCe && event.unit == kUnitPayload)
      continue;
    if (event.severity != kSevCe)
      other++;
    else if (event.unit == kUnitLane)
      lane_ces++;
    else
      other_ces++;
  }
  if (expected_out) *expected_out = lane_ces;
  std::string where = "port " + std::to_string(p) + " line " + std::to_string(from_line) + " to " +
                      std::to_string(to_line) + ": ";
  if (other) return where + std::to_string(other) + " errors other than CEs expected, so the balance is open";
  if (lane_ces + other_ces > 255) return where + "256 or more CEs expected, beyond the CE counter";
  if (lost_delta > lane_ces)
    return where + "LOST_EVENTS rose by " + std::to_string(lost_delta) + " with only " +
           std::to_string(lane_ces) + " lane errors expected";
  uint64_t recorded = lane_ces + other_ces - lost_delta;
  if ((ce_delta & 0xFF) != recorded)
    return where + "CE counter rose by " + std::to_string(ce_delta & 0xFF) + " and LOST_EVENTS by " +
           std::to_string(lost_delta) + ", expected " + std::to_string(lane_ces) + " lane CEs and " +
           std::to_string(other_ces) + " other CEs, each recorded or lost once";
  return "";
}

std::string Model::check_payload_balance(int p, int64_t from_line, int64_t to_line, uint64_t payload_lost_delta,
                                         uint64_t* expected_out) const {
  uint64_t payload = 0;
  for (const ErrorEvent& event : event_log)
    if (event.record == p && event.unit == kUnitPayload && event.time > from_line && event.time <= to_line) payload++;
  if (expected_out) *expected_out = payload;
  if (payload_lost_delta != 0)
    return "port " + std::to_string(p) + " line " + std::to_string(from_line) + " to " + std::to_string(to_line) +
           ": bits 63:32 of LOST_EVENTS rose by " + std::to_string(payload_lost_delta) + " over " +
           std::to_string(payload) + " payload errors, where the payload path loses none";
  return "";
}

ReadResult Model::read(uint32_t addr, int64_t now_core) {
  advance_core(now_core);
  ReadResult result;
  uint32_t a = addr & 0xFFFF8;

  if (a < kPortBase) {
    switch (a) {
      case kRegId:
        result.data = (0x454C4442ull << 32) | field(kIdVersion, 24, 8) | field(params.ports, 20, 4) |
                      field(log2_of(params.onus), 16, 4) | field(log2_of(params.allocs), 12, 4);
        break;
      case kRegCtrl: result.data = ctrl; break;
      case kRegStatus: result.exact = false; break;
      case kRegFrame: result.data = last_tick_frame; break;
      case kRegPassCycles: result.exact = false; break;
      case kRegSupCfg: result.data = sup.reg(); break;
      case kRegQuiet: result.data = quiet; break;
      case kRegCommit: result.data = commit_pending; break;
      case kRegScrub: result.data = scrub; break;
      case kRegIrq:
        result.data = field(records.irq_fhi(), 0, 1) | field(records.irq_eri(), 1, 1) |
                      field(records.irq_cri(), 2, 1);
        break;
      case kRegDiscoverySn:
        if (!discovery.empty()) result.data = discovery.front().serial;
        break;
      case kRegDbaStats:
        result.data = (passes_run & 0xFFFFFFFF) | field(overruns, 32, 16) | field(discovery_dropped, 48, 16);
        result.exact = false;
        break;
      case kRegDiscoveryInfo:
        if (!discovery.empty()) {
          result.data = discovery.front().info();
          discovery.pop_front();
        }
        break;
      case kRegEqdTarget: result.data = eqd_target; break;

      // Decision counts show 2 cycles after the decision, and pass counts at the pass's reads
      // and end, so a read is exact only away from both
      case kRegHints:
        result.data = (hint_count.admitted & 0xFFFFFFFF) | (hint_count.late << 32);
        result.exact = hint_last_decision_ < (host_issued >= 0 ? host_issued : now_core - 16) - 2;
        break;
      case kRegHintDiscards:
        result.data = (hint_count.range & 0xFFFFFFFF) | (hint_count.ignored << 32);
        result.exact = hint_last_decision_ < (host_issued >= 0 ? host_issued : now_core - 16) - 2 &&
                       !pass_may_run(now_core);
        break;
      case kRegHintUse:
        result.data = (hint_count.used_last & 0xFFFFFFFF) | (hint_count.used_total << 32);
        result.exact = !pass_may_run(now_core);
        break;
      default: result.resp = kRespDecerr; break;
    }
    return result;
  }

  if (a < 0x800) {
    int p = (a - kPortBase) / kPortStride;
    uint32_t offset = (a - kPortBase) % kPortStride;
    if (p >= params.ports || offset > kPregOccMax25) {
      result.resp = kRespDecerr;
      return result;
    }
    const PortRegs& r = port[p];
    switch (offset) {
      case kPregCtrl: result.data = r.enable; break;
      case kPregCapacity: result.data = r.capacity; break;
      case kPregBurst: result.data = r.burst_reg(); break;
      case kPregOffset: result.data = r.offset; break;
      case kPregOccMax: result.data = r.occ_max; break;
      case kPregOccMax25: result.data = r.occ_max25; break;
      case kPregWindow: result.data = r.window; break;
      case kPregCommitStatus:
        result.data = r.commit_frame | field((commit_pending >> p) & 1, 32, 1) |
                      field(r.active_bank, 33, 1);
        break;
      case kPregRotation: result.data = r.rotation; break;
      case kPregBurstCount: result.data = r.burst_count & 0xFFFFFFFF; break;
      case kPregReports:
        result.data = (r.reports_written & 0xFFFFFFFF) | (r.reports_discarded << 32);
        break;
      case kPregDrift: result.data = r.drift_written & 0xFFFFFFFF; result.exact = false; break;
      case kPregMaps: result.data = (r.maps_sent & 0xFFFFFFFF) | (r.maps_withheld << 32); break;
      case kPregPayload: result.exact = false; break;
      case kPregRanging:
        result.data = (r.ranged & 0xFFFFFFFF) | (r.ranging_failed << 32);
        break;
      case kPregLostEvents:
        result.data = r.lost_events;
        result.exact = !r.loss_possible;
        break;
      default: break;
    }
    return result;
  }

  if (a >= kRecordBase && a < kRecordBase + kNumRecords * kRecordStride) {
    int n = (a - kRecordBase) / kRecordStride;
    uint32_t offset = (a - kRecordBase) % kRecordStride;
    const Record& record = records.view(n);
    switch (offset) {
      case kRregFr: result.data = record.fr(); break;
      case kRregCtlr: result.data = record.ctlr; break;
      case kRregStatus: result.data = record.status; result.exact = false; break;
      case kRregAddr: result.data = record.addr; result.exact = false; break;
      case kRregMisc0: result.data = record.misc0; break;
      case kRregMisc1: result.data = record.misc1; break;
      case kRregPfgctl:
        result.data = record.pfgctl;
        if (n >= 8 && table_injection[n - 8].pending) result.data |= 1ull << 4;
        result.mask = ~(1ull << 4);
        result.exact = record.inject_at < 0;
        break;
      case kRregPfgcdn: result.data = record.pfgcdn; result.exact = record.inject_at < 0; break;
    }
    return result;
  }
  if (a == kRegErrGsr) {
    for (int n = 0; n < kNumRecords; ++n)
      if (records.view(n).status & kStV) result.data |= 1ull << n;
    return result;
  }
  if (a == kRegErrDevId) {
    result.data = kNumRecords;
    return result;
  }
  if (a < kTblSlaShadow) {
    result.resp = kRespDecerr;
    return result;
  }

  bool alloc_table = (a >= kTblSlaShadow && a < kTblOnu) || (a >= kTblSlaActive && a < kTblHint) || a >= kTblStateHigh;
  if (alloc_table) {
    uint32_t base = a & 0xE0000;
    uint32_t entry = (a - base) >> 4;
    int word = (a >> 3) & 1;
    int p = entry >> 10;
    int local = entry & 1023;
    if (p >= params.ports || local >= params.allocs) {
      result.resp = kRespDecerr;
      return result;
    }
    // A read checks the entry: a single-bit error is corrected with a CE, a double-bit error
    // answers SLVERR with zero data
    int table = 2, bank_or_slot = 0;
    uint64_t record_addr = entry;
    if (base == kTblSlaShadow || base == kTblSlaActive) {
      bool bank = base == kTblSlaActive ? port[p].active_bank : !port[p].active_bank;
      const SlaEntry& entry_value = sla[bank][p][local];
      result.data = word ? entry_value.word1() : entry_value.word0();
      table = 0;
      bank_or_slot = bank;
      record_addr |= bank ? 0x10000u : 0u;
    } else if (base == kTblReport) {
      result.data = slots[p][local][word].pack();
      table = 1;
      bank_or_slot = word;
    } else {
      // The second state window holds the entry's bits above 127
      result.data = state[p][local].word(word + (base == kTblStateHigh ? 2 : 0));
    }
    const int64_t now_line = now_core * 81 / 125;
    int level = stored_error(table, bank_or_slot, entry);
    if (level == kStoredSingle)
      record_client(table, kSevCe, kCodeSingleBit, record_addr, false, kUnitTableHost, now_line, now_line);
    if (level == kStoredDouble) {
      record_client(table, kSevUe, kCodeHostRead, record_addr, true, kUnitTableHost, now_line, now_line);
      result.resp = kRespSlverr;
      result.data = 0;
    }
    return result;
  }
  if (a >= kTblHint && a < kTblHint + 16 * kMaxPorts * kAllocStride) {
    const uint32_t entry = (a - kTblHint) >> 4;
    const int word = (a >> 3) & 1;
    const int p = entry >> 10;
    const int local = entry & 1023;
    if (p >= params.ports || local >= params.allocs) {
      result.resp = kRespDecerr;
      return result;
    }
    result.data = hints[p][local][word].pack();
    result.exact = hint_read_exact(p, word, entry, now_core);
    const int64_t now_line = now_core * 81 / 125;
    const uint64_t record_addr = entry | (static_cast<uint32_t>(word) << 16);
    const int level = stored_error(kTableHint, word, entry);
    if (level != kStoredClean && !result.exact)
      undecided.push_back("host read of hint slot " + hex64(record_addr) +
                          " with a stored error, while an admitted hint or a pass's clear may meet it");
    if (level == kStoredSingle)
      record_client(kTableHint, kSevCe, kCodeSingleBit, record_addr, false, kUnitTableHost, now_line, now_line);
    if (level == kStoredDouble) {
      record_client(kTableHint, kSevUe, kCodeHostRead, record_addr, true, kUnitTableHost, now_line, now_line);
      result.resp = kRespSlverr;
      result.data = 0;
    }
    return result;
  }
  if (a >= kTblOnu && a < kTblOnu + 8 * 2048) {
    uint32_t entry = (a - kTblOnu) >> 3;
    int p = entry >> 8;
    int local = entry & 255;
    if (p >= params.ports || local >= params.onus) {
      result.resp = kRespDecerr;
      return result;
    }
    result.data = onu[p][local].pack();
    result.exact = false;
    const int64_t now_line = now_core * 81 / 125;
    int level = stored_error(3, 0, entry);
    if (level == kStoredSingle)
      record_client(3, kSevCe, kCodeSingleBit, entry, false, kUnitTableHost, now_line, now_line);
    if (level == kStoredDouble) {
      record_client(3, kSevUe, kCodeHostRead, entry, true, kUnitTableHost, now_line, now_line);
      result.resp = kRespSlverr;
      result.data = 0;
      result.exact = true;
    }
    return result;
  }
  result.resp = kRespDecerr;
  return result;
}

// Table reads by pass 1, with an armed injection flipping the first one
bool Model::injected_read(int table, ReadCheck& check) {
  table_reads_[table]++;
  TableInjection& injection = table_injection[table];
  if (injection.kind == 0) return false;
  check = injection.kind == 1 ? kReadCorrected : kReadUncorrectable;
  injection.kind = 0;
  return true;
}

void Model::record_table(int table, ReadCheck check, uint64_t index, int64_t time) {
  if (check == kReadGood) return;
  ErrorEvent event;
  event.record = kRecSla + table;
  event.severity = check == kReadCorrected ? kSevCe : kSevUe;
  event.code = check == kReadCorrected ? kCodeSingleBit : kCodeDoubleBit;
  event.source = kSerrSla + table;
  event.addr = index;
  event.time = time;
  event.time_late = time + kPassWords;
  event.unit = kUnitTable;
  event.order = table_reads_[table];
  record_error(event);
}

// A write stored into an entry leaves it clean, or takes a waiting injection aimed at it
void Model::store_entry(int table, int bank, uint32_t index, int64_t early, int64_t late, const char* writer) {
  TableInjection& injection = table_injection[table];
  uint8_t level = kStoredClean;
  if (injection.pending) {
    uint64_t target = records.view(kRecSla + table).misc1;
    const bool slot_table = table == 0 || table == 1 || table == kTableHint;
    bool matches = bits(target, 15, 0) == index && (!slot_table || static_cast<int>(bits(target, 16, 16)) == bank);
    if (matches) {
      if (early > injection.armed_line + kInjectFreeWords) {
        level = injection.stored_kind == 3 ? kStoredSingle : kStoredDouble;
        injection.pending = false;
        injection.taken_by = writer;
        stored_writes_taken++;

        // The hint table holds its writes for a few cycles after the write that takes it
        if (table == kTableHint) hint_hold_until_ = late * 125 / 81 + 8;
      } else if (late >= injection.armed_line) {
        undecided.push_back(std::string(writer) + " to table " + std::to_string(table) + " entry " +
                            hex64(index) + " came as its stored-error injection armed, so it may or may not take it");
      }
    }
  }
  stored_[table][stored_key(bank, index)] = level;
}

void Model::record_client(int table, Severity severity, int code, uint64_t addr, bool covered, int unit,
                          int64_t early, int64_t late) {
  ErrorEvent event;
  event.record = kRecSla + table;
  event.severity = severity;
  event.code = code;
  event.source = kSerrSla + table;
  event.addr = addr;
  event.covered = covered;
  event.time = early;
  event.time_late = late;
  event.unit = unit;
  record_error(event);
}

void Model::scrub_walks(int walks, int64_t from_line, int64_t to_line) {
  for (int table = 0; table < kNumTables; ++table)
    for (int bank = 0; bank < (table < 2 || table == kTableHint ? 2 : 1); ++bank)
      for (int p = 0; p < params.ports; ++p) {
        int entries = table == 3 ? params.onus : params.allocs;
        for (int local = 0; local < entries; ++local) {
          uint32_t index = static_cast<uint32_t>(p * (table == 3 ? kOnuStride : kAllocStride) + local);
          int level = stored_error(table, bank, index);
          if (level == kStoredClean) continue;
          uint64_t addr = index | ((table == 0 || table == kTableHint) && bank ? 0x10000u : 0u);
          if (level == kStoredSingle) {
            record_client(table, kSevCe, kCodeSingleBit, addr, false, kUnitTableScrub, from_line, to_line);
            store_entry(table, bank, index, from_line, to_line, "scrubber write-back");
            continue;
          }
          for (int walk = 0; walk < walks; ++walk)
            record_client(table, kSevUe, kCodeDoubleBit, addr, false, kUnitTableScrub, from_line, to_line);
        }
      }
}

uint32_t Model::eqd_now(int p, int onu_local) const {
  const EqdHistory& history = eqd_history[p][onu_local];
  return history.corrections.empty() ? history.base : history.corrections.back().second;
}

// A drift update is a read-modify-write, dropped on a double-bit error. A host write well after
// the sample has replaced it.
void Model::apply_drift(int p, int onu_local, uint32_t frame, uint32_t value, int64_t time) {
  uint32_t index = static_cast<uint32_t>(p * kOnuStride + onu_local);
  if (onu_host_written_[index] > time + kDriftWriteWords) return;
  int level = stored_error(3, 0, index);
  if (level == kStoredDouble) {
    record_client(3, kSevUe, kCodeRmwDropped, index, false, kUnitTableRmw, time, time + kDriftWriteWords);
    return;
  }
  if (level == kStoredSingle)
    record_client(3, kSevCe, kCodeSingleBit, index, false, kUnitTableRmw, time, time + kDriftWriteWords);
  store_entry(3, 0, index, time, time + kDriftWriteWords, "drift update");
  eqd_history[p][onu_local].corrections.push_back({frame, value});
  onu[p][onu_local].eqd = value;
}

void Model::run_passes(int64_t now_line) {
  if (tick_open_) {
    undecided.push_back("tick " + std::to_string(frame_) + " came while pass " + std::to_string(pending_frame_) +
                        " may still run, and the test did not say whether it was an overrun");
    resolve_tick(false);
  }
  if (!pass_pending_) return;
  pass_pending_ = false;
  bool first_read_done = false;
  hint_used_pass_ = 0;
  for (int p = 0; p < params.ports; ++p) {
    if (!(tick_enabled_ports_ & (1u << p))) continue;
    pass_port(p, pending_frame_, tick_window_[p], map_withheld_forced[p], first_read_done);
  }
  hint_count.used_last = hint_used_pass_;
  hint_count.used_total += hint_used_pass_;

  // Hints of the pass's parity admitted after its tick reach the table once it has ended
  std::vector<HintWrite> behind;
  behind.swap(hint_behind_pass_);
  for (const HintWrite& write : behind) hint_apply(write);
  (void)now_line;
}

struct PassItem {
  int alloc = 0;
  int run = -1;
  bool active = false;
  bool suppressed = false;
  SlaEntry s;
  StateEntry t;
  bool state_bad = false;
  bool slot_bad = false;
  bool hinted = false;
  uint32_t hint_words = 0;
  int64_t occ = 0, gsince = 0, hsince = 0, age = 0, demand = 0, excess_demand = 0, fc = 0, ac = 0, want = 0;
  bool fresh = false;
  bool owed = false;
  bool lost = false;
  bool carried = false;
  int64_t floor = 0;
  int64_t pg = 0, na_dem = 0, be_dem = 0, xg = 0;
  bool is_short = false;
  int short_reason = kNotShort;
  int64_t overhead = 0;
  bool refused = false;
};

struct PassRun {
  int first_item = 0;
  int onu = 0;
  OnuEntry entry;
  bool bad = false;
  bool open = false;
  bool paid = false;
};

// What a port's pass read and how it granted, kept through the pass span so that the maps of a
// rate change in mid-pass can be laid out from the same reads
struct PassPlan {
  uint32_t frame = 0;
  int64_t time = 0;
  int64_t budget = 0;
  int64_t min_grant = 0;
  int64_t guard = 0;
  int usable = 0;
  bool withheld = false;
  bool rate_changed = false;
  MapFrame header;
  std::vector<PassItem> items;
  std::vector<PassRun> runs;
  std::vector<PassItem> granted;
};

// Grant the items that pass 1 read: guaranteed grants, then excess grants
static void grant_items(const PassPlan& plan, std::vector<PassItem>& items, std::vector<PassRun>& runs) {
  const int64_t min_grant = plan.min_grant;
  const int64_t guard = plan.guard;

  // Pass 1: guaranteed grants
  int64_t remaining = plan.budget;
  int allocs_placed = 0;
  int bursts_placed = 0;
  for (auto& item : items) {
    if (!item.active || item.want == 0) continue;
    PassRun& run = runs[item.run];
    int64_t overhead = guard + run.entry.pre + run.entry.delim_words();
    const int64_t k = report_words(run.entry.rate);
    int64_t extra = k + (run.open ? 0 : overhead);
    int64_t g = 0;
    int reason = kNotShort;
    if (allocs_placed == kMaxAllocsFrame)
      reason = kShortAllocLimit;
    else if (!run.open && bursts_placed == kMaxBurstsFrame)
      reason = kShortBurstLimit;
    else if (item.want + extra <= remaining)
      g = item.want;
    else if (remaining >= extra + min_grant) {
      g = remaining - extra;
      reason = kShortCut;
    } else {
      reason = kShortDeferred;
    }
    item.short_reason = reason;
    item.overhead = overhead;
    if (g > 0) {
      remaining -= g + extra;
      allocs_placed++;
      if (!run.open) bursts_placed++;
      run.open = true;
    }
    item.pg = g;
    item.is_short = g < item.want;
  }

  // Excess demands
  int64_t weight_na = 0, weight_be = 0, demand_na = 0, demand_be = 0;
  for (auto& item : items) {
    if (!item.active || item.is_short) continue;
    int64_t rem = sat0(item.excess_demand - item.pg);
    item.na_dem = item.s.weight > 0 ? std::min<int64_t>(rem, item.s.nonassured) : 0;
    item.be_dem = (item.s.weight > 0 && item.s.be)
                      ? std::min<int64_t>(sat0(rem - item.na_dem), item.s.max)
                      : 0;
    if (item.na_dem > 0) {
      weight_na += item.s.weight;
      demand_na += item.na_dem;
    }
    if (item.be_dem > 0) {
      weight_be += item.s.weight;
      demand_be += item.be_dem;
    }
  }

  // Shares
  int64_t excess = remaining;
  bool na_all = false, be_all = false;
  int64_t share_na = 0, share_be = 0, excess_be = excess;
  if (weight_na == 0) {
    excess_be = excess;
  } else if (demand_na <= excess) {
    na_all = true;
    excess_be = excess - demand_na;
  } else {
    share_na = excess / weight_na;
    excess_be = 0;
  }
  if (weight_be != 0) {
    if (demand_be <= excess_be)
      be_all = true;
    else
      share_be = excess_be / weight_be;
  }

  // Pass 2: excess grants
  for (auto& item : items) {
    if (!item.active || item.is_short) continue;
    PassRun& run = runs[item.run];
    int64_t weight = item.s.weight;
    int64_t xna = na_all ? item.na_dem : std::min(item.na_dem, weight * share_na);
    int64_t xbe = be_all ? item.be_dem : std::min(item.be_dem, weight * share_be);
    int64_t x = xna + xbe;
    if (x <= 0) continue;
    bool is_new = item.pg == 0;
    bool held = run.open || run.paid;
    int64_t overhead = guard + run.entry.pre + run.entry.delim_words();
    const int64_t k = report_words(run.entry.rate);
    int64_t extra = is_new ? k + (held ? 0 : overhead) : 0;
    int64_t least = is_new ? min_grant : 1;
    if (is_new) x = std::max(x, min_grant);
    int64_t xg = 0;
    if (is_new && (allocs_placed == kMaxAllocsFrame || (!held && bursts_placed == kMaxBurstsFrame)))
      xg = 0;
    else if (x + extra <= remaining)
      xg = x;
    else if (remaining >= extra + least)
      xg = remaining - extra;
    if (xg > 0) {
      remaining -= xg + extra;
      if (is_new) allocs_placed++;
      if (extra > k) {
        bursts_placed++;
        run.paid = true;
      }
    }
    item.xg = xg;
    item.refused = xg < x;
  }

  // Withheld maps grant nothing
  if (plan.withheld)
    for (auto& item : items) {
      item.pg = 0;
      item.xg = 0;
      item.refused = false;
    }
}

// Lay out the granted items in rotation order after the header's window. Returns the allocations
// that had to be trimmed or dropped, which the accounting rules out.
static std::vector<int> layout_items(const PassPlan& plan, const std::vector<PassItem>& items,
                                     const std::vector<PassRun>& runs, MapFrame& map) {
  std::vector<int> trimmed;
  const int64_t guard = plan.guard;
  const int usable = plan.usable;
  int cursor = map.window_part();
  int previous = -1;
  bool previous_rate = false;
  if (!plan.withheld) {
    for (auto& item : items) {
      int64_t total = item.pg + item.xg;
      if (!item.active || total == 0) continue;
      const PassRun& run = runs[item.run];
      const bool rate = run.entry.rate;
      const int k = report_words(rate);
      const bool opens = previous != run.onu || previous_rate != rate || map.bursts.empty();

      // Trim a grant that would end after U, drop one past the allocation or burst limit
      const int overhead = opens ? static_cast<int>(guard) + run.entry.pre + run.entry.delim_words() : 0;
      const int room = usable - (cursor + overhead + k);
      bool past_limit = map.allocs.size() == kMaxAllocsFrame || (opens && map.bursts.size() == kMaxBurstsFrame);
      if (past_limit || room < total) {
        trimmed.push_back(item.alloc);
        if (past_limit || room < kMinGrantFloor) continue;
        total = room;
      }

      if (opens) {
        cursor += static_cast<int>(guard);
        MapBurst burst;
        burst.onu = run.onu;
        burst.start = cursor;
        burst.pre = run.entry.pre;
        burst.delim = run.entry.delim;
        burst.rate = rate;
        burst.eqd = run.entry.eqd;
        burst.first_alloc = static_cast<int>(map.allocs.size());
        map.bursts.push_back(burst);
        cursor += run.entry.pre + run.entry.delim_words();
        previous = run.onu;
        previous_rate = rate;
      }
      MapAlloc alloc;
      alloc.alloc = item.alloc;
      alloc.onu = run.onu;
      alloc.start = cursor;
      alloc.len = static_cast<int>(total);
      alloc.guaranteed = static_cast<uint32_t>(std::min(item.pg, total));
      map.allocs.push_back(alloc);
      map.bursts.back().num_allocs++;
      cursor += k + static_cast<int>(total);
    }
  }
  map.end = cursor;
  return trimmed;
}

void Model::pass_port(int p, uint32_t frame, const WindowPart& request, bool withheld, bool&) {
  const PortRegs& r = port[p];
  const int count = params.allocs;
  const int64_t min_grant = r.effective_min_grant();
  const int64_t guard = r.guard;
  const int quiet_len = quiet_interval();
  const int usable = usable_end(p);
  // A withheld map grants nothing beside its window, and has no remainder after it
  WindowPart placed = request;
  MapFrame map;
  map.window_kind = placed.kind;
  map.window_onu = placed.onu;
  map.window_len = placed.len;
  map.window_continued = placed.continued;
  map.window_rate = placed.rate;
  const int window = map.window_part();
  const int64_t budget = sat0(static_cast<int64_t>(usable) - window);
  const int parity = (frame - 1) & 1;
  const uint32_t stamp_prev = (frame - 1) & 0xFF;
  const int64_t time = tick_line_time_;
  const int rotation = r.rotation % count;
  const bool bank = r.active_bank;
  const bool gap = tick_gap_[p];
  const bool stale = tick_stale_[p];
  const uint32_t map_frame = frame + 1 + static_cast<uint32_t>(tick_lead_);
  const int hint_parity = map_frame & 1;
  const bool hint_gap = tick_hint_gap_[p];
  const bool uses_hints = tick_hints_;

  std::vector<PassItem> items(count);
  std::vector<PassRun> runs;
  int previous_onu = -1;

  // Pass 1 reads
  for (int i = 0; i < count; ++i) {
    PassItem& item = items[i];
    int a = (rotation + i) % count;
    item.alloc = a;
    uint64_t index = static_cast<uint64_t>(p) * kAllocStride + a;

    // Stored errors, then an injected flip, which the tests never put on a bad entry
    ReadCheck sla_check = check_of(stored_error(0, bank, index));
    ReadCheck slot_check = check_of(stored_error(1, parity, index));
    ReadCheck state_check = check_of(stored_error(2, 0, index));
    ReadCheck hint_check = uses_hints ? check_of(stored_error(kTableHint, hint_parity, index)) : kReadGood;
    ReadCheck stored_checks[kNumTables] = {sla_check, slot_check, state_check, kReadGood, hint_check};
    if (injected_read(0, sla_check) && stored_checks[0] != kReadGood) undecided.push_back("injected flip on a bad SLA entry");
    if (injected_read(1, slot_check) && stored_checks[1] != kReadGood) undecided.push_back("injected flip on a bad report slot");
    if (injected_read(2, state_check) && stored_checks[2] != kReadGood) undecided.push_back("injected flip on a bad state entry");
    if (uses_hints && injected_read(kTableHint, hint_check) && stored_checks[kTableHint] != kReadGood)
      undecided.push_back("injected flip on a bad hint slot");
    record_table(0, sla_check, index | (bank ? 0x10000u : 0u), time);
    record_table(1, slot_check, index, time);
    record_table(2, state_check, index, time);
    record_table(kTableHint, hint_check, index | (static_cast<uint64_t>(hint_parity) << 16), time);

    item.s = sla[bank][p][a];
    item.t = state[p][a];
    item.state_bad = state_check == kReadUncorrectable;
    item.slot_bad = slot_check == kReadUncorrectable;
    ReportSlot slot = slots[p][a][parity];

    if (sla_check == kReadUncorrectable) {
      previous_onu = -1;
      item.run = -1;
    } else {
      int onu_local = item.s.onu % params.onus;
      if (onu_local != previous_onu) {
        PassRun run;
        run.first_item = i;
        run.onu = onu_local;
        auto given = run_entry_read[p].find(a);
        run.entry = given != run_entry_read[p].end() ? given->second : onu[p][onu_local];
        run.entry.eqd = eqd_now(p, onu_local);
        uint32_t onu_index = static_cast<uint32_t>(p * kOnuStride + onu_local);
        ReadCheck onu_check = check_of(stored_error(3, 0, onu_index));
        if (injected_read(3, onu_check) && stored_error(3, 0, onu_index) != kStoredClean)
          undecided.push_back("injected flip on a bad ONU entry");
        record_table(3, onu_check, static_cast<uint64_t>(p) * kOnuStride + onu_local, time);
        run.bad = onu_check == kReadUncorrectable;
        runs.push_back(run);
        previous_onu = onu_local;
      }
      item.run = static_cast<int>(runs.size()) - 1;
    }

    bool suppressed = sla_check == kReadUncorrectable || slot_check == kReadUncorrectable ||
                      state_check == kReadUncorrectable || hint_check == kReadUncorrectable ||
                      (item.run >= 0 && runs[item.run].bad);
    item.suppressed = suppressed;
    item.active = !suppressed && item.s.enable && runs[item.run].entry.active;
    if (hint_check == kReadUncorrectable) hint_count.suppressed++;

    // A hinted slot is used by an active cooperative allocation and ignored by any other
    const HintSlot& hint = hints[p][a][hint_parity];
    const bool hinted = uses_hints && hint.valid && hint.stamp == (map_frame & 0xFF) && !hint_gap;
    if (hinted && !suppressed) {
      if (item.active && item.s.coop)
        hint_used_pass_++;
      else
        hint_count.ignored++;
    }

    // Check whether the burst of map frame F - 1 owed a report: record entry LEAD + 2 - d, or gr3.
    // The 65,535 marks of an uncorrectable entry count as no grant.
    const StateEntry& t = item.t;
    const uint32_t distance = (map_frame - t.stamp) & 0xFF;
    const int64_t owed_entry = static_cast<int64_t>(tick_lead_) + 2 - static_cast<int64_t>(distance);
    if (!stale && distance >= 1 && owed_entry >= 0)
      item.owed = owed_entry < kRecordFrames ? record_held(t.g[owed_entry]) : t.gr3;
    if (!item.active) continue;

    const SlaEntry& s = item.s;
    const bool owed = item.owed;
    bool fresh = slot.valid && slot.stamp == stamp_prev && !gap;
    if (s.coop && hinted) {
      item.hinted = true;
      item.hint_words = hint.words;
    }
    const int64_t hw = item.hint_words;

    // Grants and hinted words of the recorded map frames from F to M - 1, and whether one of them
    // held a grant whose report is still to come
    int64_t record_g = 0, record_h = 0;
    bool flight = false;
    for (int i = 0; i < kRecordFrames; ++i)
      if (!stale && distance >= 1 && distance + i <= static_cast<uint32_t>(tick_lead_) + 1) {
        record_g += t.g[i];
        record_h += t.h[i];
        flight = flight || record_held(t.g[i]);
      }

    const bool lost = owed && !fresh;
    item.fresh = fresh;
    item.lost = lost;

    item.occ = fresh ? slot.occupancy : t.occ;
    item.gsince = fresh ? record_g : t.gsince;
    item.hsince = fresh ? record_h : t.hsince;
    item.age = fresh ? 0 : lost ? std::min<int64_t>(t.age + 1, 15) : t.age;
    // Take the hinted words alone once a sum has saturated, and for the excess once the report
    // is aged as well
    const bool aged = item.age > r.age_limit;
    const bool known = item.gsince < kGsinceMax && item.hsince < kGsinceMax;
    const int64_t estimate = sat0(item.occ + item.hsince + hw - item.gsince);
    item.demand = known ? std::min<int64_t>(std::max(hw, estimate), kGsinceMax) : hw;
    item.excess_demand = (aged || !known) ? hw : item.demand;
    item.fc = std::min<int64_t>(static_cast<int64_t>(t.fc) + s.fixed, kCreditFrames * s.fixed);
    item.ac = std::min<int64_t>(static_cast<int64_t>(t.ac) + s.assured, kCreditFrames * s.assured);
    bool due = s.poll != 0 && static_cast<int64_t>(t.since) + 1 >= s.poll;
    // Grant at least the assured words of the frames since the last grant, this one included,
    // from a lost report to the next fresh one: when the report is lost, and when no grant is in
    // flight whose report could still come
    int64_t need = sat0(item.demand - item.fc);
    const bool lost_grant = !fresh && item.age > 0 && (owed || !flight);
    item.carried = lost_grant && !lost;
    if (lost_grant) {
      item.floor = s.assured * std::min<int64_t>(static_cast<int64_t>(t.since) + 1, kCreditFrames);
      need = std::max(need, item.floor);
    }
    int64_t want = item.fc + std::min<int64_t>(item.ac, need);
    item.want = want > 0 ? std::max(want, min_grant) : (due ? min_grant : 0);
  }

  // Grants from the reads, kept for a rate change later in the span
  PassPlan plan;
  plan.frame = frame;
  plan.time = time;
  plan.budget = budget;
  plan.min_grant = min_grant;
  plan.guard = guard;
  plan.usable = usable;
  plan.withheld = withheld;
  plan.items = items;
  plan.runs = runs;
  grant_items(plan, items, runs);

  // State and report slot updates. The pass empties every slot that it reads.
  for (auto& item : items) {
    int a = item.alloc;
    const uint32_t index = static_cast<uint32_t>(p * kAllocStride + a);
    slots[p][a][parity] = ReportSlot();
    store_entry(1, parity, index, time, time + kPassWords, "pass slot clear");
    if (uses_hints) {
      hints[p][a][hint_parity] = HintSlot();
      store_entry(kTableHint, hint_parity, index, time, time + kPassWords, "pass hint clear");
    }
    store_entry(2, 0, index, time, time + kPassWords, "pass state write");
    StateEntry& t = state[p][a];
    // Write a bad entry as zero, its record as unknown grants of the three map frames, so the
    // next fresh reports grant late rather than twice
    if (item.state_bad) {
      t = StateEntry();
      t.stamp = map_frame & 0xFF;
      for (int i = 0; i < kRecordFrames; ++i) t.g[i] = kRecordUnknown;
      continue;
    }

    // Move the record on to the map frame, with no grant and no hinted words unless active
    const int64_t total = item.active ? item.pg + item.xg : 0;
    const uint32_t hinted_words = item.active ? item.hint_words : 0;
    const StateEntry& read = item.t;
    const uint32_t distance = (map_frame - read.stamp) & 0xFF;
    StateEntry moved = read;
    for (int j = 1; j < kRecordFrames; ++j) {
      const bool move = !stale && distance >= 1 && static_cast<uint32_t>(j) >= distance;
      moved.g[j] = move ? read.g[j - distance] : 0;
      moved.h[j] = move ? read.h[j - distance] : 0;
    }
    moved.gr3 = !stale && distance >= 1 && distance <= 3 && record_held(read.g[3 - distance]);
    moved.g[0] = static_cast<uint32_t>(total);
    moved.h[0] = hinted_words;
    moved.stamp = map_frame & 0xFF;
    t = moved;

    // Count the owed report of a suppressed allocation as lost, as it takes no report
    if (item.suppressed && item.owed) t.age = std::min<uint32_t>(t.age + 1, 15);
    if (!item.active) continue;

    int64_t used_fixed = std::min(item.fc, item.pg);
    int64_t used_assured = std::min(item.ac, item.pg - used_fixed);
    uint32_t since_before = t.since;
    t.fc = static_cast<uint32_t>(item.fc - used_fixed);
    t.ac = static_cast<uint32_t>(item.ac - used_assured);
    t.occ = static_cast<uint32_t>(item.occ);
    t.age = static_cast<uint32_t>(item.age);
    t.gsince = static_cast<uint32_t>(std::min<int64_t>(item.gsince + total, kGsinceMax));
    t.hsince = static_cast<uint32_t>(std::min<int64_t>(item.hsince + hinted_words, kGsinceMax));
    t.since = total > 0 ? 0 : std::min<uint32_t>(since_before + 1, 255);
    grants.push_back({frame, p, a, static_cast<uint32_t>(item.pg), static_cast<uint32_t>(total),
                      item.short_reason, static_cast<uint32_t>(item.overhead),
                      static_cast<uint32_t>(std::min<int64_t>(item.demand, UINT32_MAX))});
    grants.back().hinted = item.hinted;
    grants.back().hint_words = item.hint_words;
    grants.back().excess_demand = static_cast<uint32_t>(std::min<int64_t>(item.excess_demand, UINT32_MAX));
    grants.back().fresh = item.fresh;
    grants.back().lost = item.lost;
    grants.back().floor = static_cast<uint32_t>(item.floor);
    grants.back().carried = item.carried;
  }

  // Rotation
  int new_first = -1;
  for (auto& item : items)
    if (item.active && item.is_short) {
      new_first = runs[item.run].first_item;
      break;
    }
  if (new_first < 0)
    for (auto& item : items)
      if (item.active && item.refused) {
        new_first = runs[item.run].first_item;
        break;
      }
  if (new_first >= 0) port[p].rotation = (rotation + new_first) % count;

  // Map layout
  map.port = p;
  map.frame = frame + 1 + tick_lead_;
  map.lead = tick_lead_;
  map.withheld = withheld;
  map.quiet_start = kFrameWords - quiet_len;
  map.quiet_len = quiet_len;
  plan.header = map;
  for (int trimmed : layout_items(plan, items, runs, map)) {
    map_trimmed++;
    ErrorEvent event;
    event.record = p;
    event.severity = kSevUe;
    event.code = kCodeMapTrimmed;
    event.addr = static_cast<uint32_t>(p * kAllocStride + trimmed);
    event.time = time;
    event.time_late = time + kPassWords;
    event.unit = kUnitMap;
    record_error(event);
  }

  // A window longer than the frame hands its remainder to the next pass
  if (placed.kind != 0 && !placed.continued && placed.len > kFrameWords && !withheld) {
    carry_[p] = placed;
    carry_[p].len = placed.len - kFrameWords;
    carry_[p].continued = true;
    carry_frame_[p] = map.frame;
  }

  if (withheld) {
    port[p].maps_withheld++;
    ErrorEvent event;
    event.record = p;
    event.severity = kSevUe;
    event.code = kCodeMapWithheld;
    event.addr = map.frame;
    event.time = time;
    event.time_late = time + kPassWords;
    event.unit = kUnitMap;
    record_error(event);
  } else {
    port[p].maps_sent++;
    expected_maps[p][map.frame] = map;
  }
  timeline[p][map.frame] = map;
  run_entry_read[p].clear();

  // Keep the reads for a rate change within the span, and take one that came before the pass
  plan.granted = std::move(items);
  plan_[p] = std::make_shared<PassPlan>(std::move(plan));
  for (auto it = map_choices[p].begin(); it != map_choices[p].end();)
    it = static_cast<int32_t>(map.frame - it->first) > 16 ? map_choices[p].erase(it) : std::next(it);
  if (pending_rate_[p].valid) {
    const PendingRate change = pending_rate_[p];
    pending_rate_[p] = PendingRate();
    rate_choices(p, change.onu, change.old_rate, change.new_rate, change.where);
  }
}

// Lay out the port's map once for every split of the ONU's runs between a rate read before a
// host write and one read after it: runs before the split read the old rate. The grants must
// not depend on the split, because the model cannot tell which one the design saw.
void Model::rate_choices(int p, int onu_local, bool old_rate, bool new_rate, const std::string& where) {
  if (!plan_[p] || plan_[p]->frame != pending_frame_) {
    undecided.push_back(where + ", while that pass may still read it");
    return;
  }
  PassPlan& plan = *plan_[p];
  if (plan.withheld) return;
  if (plan.rate_changed) {
    undecided.push_back(where + ", the second rate change of the span");
    return;
  }
  plan.rate_changed = true;

  // Find the ONU's runs in rotation order
  std::vector<size_t> own;
  for (size_t r = 0; r < plan.runs.size(); ++r)
    if (plan.runs[r].onu == onu_local) own.push_back(r);

  // Grant and lay out each split
  std::vector<MapFrame> choices;
  for (size_t split = 0; split <= own.size(); ++split) {
    std::vector<PassRun> runs = plan.runs;
    for (size_t j = 0; j < own.size(); ++j) runs[own[j]].entry.rate = j < split ? old_rate : new_rate;
    std::vector<PassItem> items = plan.items;
    grant_items(plan, items, runs);
    for (size_t i = 0; i < items.size(); ++i) {
      const PassItem& seen = items[i];
      const PassItem& first = plan.granted[i];
      if (seen.pg != first.pg || seen.xg != first.xg || seen.is_short != first.is_short ||
          seen.refused != first.refused || seen.short_reason != first.short_reason) {
        undecided.push_back(where + ": the grant of allocation " + std::to_string(seen.alloc) +
                            " depends on which of the ONU's runs read the new rate");
        return;
      }
    }
    MapFrame map = plan.header;
    if (!layout_items(plan, items, runs, map).empty()) {
      undecided.push_back(where + ": a split of the ONU's runs lays out past the budget");
      return;
    }
    choices.push_back(map);
  }
  map_choices[p][plan.header.frame] = choices;
}

// Whether a received map equals an expected one, equalization delays aside
static bool same_map(const std::vector<uint64_t>& seen, const std::vector<uint64_t>& want) {
  if (seen.size() != want.size()) return false;
  for (size_t i = 0; i < seen.size(); ++i) {
    uint64_t mask = bits(want[i], 63, 60) == kDescBurst ? ~0x3FFFFull : ~0ull;
    if ((seen[i] & mask) != (want[i] & mask)) return false;
  }
  return true;
}

// Compare a received map, accepting either delay a drift correction allows
std::string Model::check_map(int p, uint32_t map_frame, const std::vector<uint64_t>& seen) {
  auto found = expected_maps[p].find(map_frame);
  if (found == expected_maps[p].end()) return "map for frame " + std::to_string(map_frame) +
                                               " was not expected";
  MapFrame expected = found->second;
  expected_maps[p].erase(found);
  std::ostringstream out;

  // Take the split of a mid-pass rate change that the map shows as the frame's timeline
  auto choices = map_choices[p].find(map_frame);
  if (choices != map_choices[p].end()) {
    bool matched = false;
    for (const MapFrame& choice : choices->second) {
      if (!same_map(seen, choice.descriptors())) continue;
      expected = choice;
      auto line = timeline[p].find(map_frame);
      if (line != timeline[p].end()) line->second = choice;
      matched = true;
      break;
    }
    if (!matched)
      out << "port " << p << " frame " << map_frame << ": the map matches none of the " << choices->second.size()
          << " splits that the rate change in mid-pass allows; ";
    map_choices[p].erase(choices);
  }
  std::vector<uint64_t> want = expected.descriptors();
  if (seen.size() != want.size())
    out << "port " << p << " frame " << map_frame << ": " << seen.size()
        << " descriptors, expected " << want.size() << "; ";

  uint32_t pass_frame = map_frame - 1 - expected.lead;
  size_t burst_index = 0;
  auto line_found = timeline[p].find(map_frame);
  MapFrame empty;
  MapFrame& line = line_found == timeline[p].end() ? empty : line_found->second;
  for (size_t i = 0; i < std::min(seen.size(), want.size()); ++i) {
    uint64_t mask = ~0ull;
    bool is_burst = bits(want[i], 63, 60) == kDescBurst;
    if (is_burst) mask = ~0x3FFFFull;
    if ((seen[i] & mask) != (want[i] & mask)) {
      out << "port " << p << " frame " << map_frame << " descriptor " << i << ": seen "
          << hex64(seen[i]) << " expected " << hex64(want[i]) << "; ";
      if (out.str().size() > 2000) break;
      continue;
    }
    if (!is_burst) continue;

    // Corrections measured before the pass frame must show, those of the pass frame may
    int onu_local = bits(want[i], 59, 52);
    const EqdHistory& history = eqd_history[p][onu_local];
    uint32_t required = history.base;
    std::vector<uint32_t> allowed;
    for (const auto& correction : history.corrections) {
      if (correction.first + 1 <= pass_frame) required = correction.second;
      else if (correction.first == pass_frame) allowed.push_back(correction.second);
    }
    allowed.push_back(required);
    uint32_t seen_eqd = bits(seen[i], 17, 0);
    bool found = std::find(allowed.begin(), allowed.end(), seen_eqd) != allowed.end();
    if (!found) {
      out << "port " << p << " frame " << map_frame << " burst of ONU " << onu_local
          << ": equalization delay " << seen_eqd << ", allowed";
      for (uint32_t value : allowed) out << " " << value;
      out << "; ";
    }
    if (burst_index < line.bursts.size()) line.bursts[burst_index].eqd = seen_eqd;
    burst_index++;
  }
  return out.str();
}

}  // namespace eld
