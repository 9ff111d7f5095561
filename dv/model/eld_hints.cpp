// Erlian-DBA reference model: hint port, hint_frame and hint table

#include <algorithm>
#include <cstdio>

#include "eld_model.h"

namespace eld {

// The core tick follows the line's frame start within the tick's slack, in core cycles
constexpr int64_t kHintTickCycles = kTickSlackWords * 125 / 81 + 2;
// A full write queue explains a wait of this many cycles in a row at most
constexpr int64_t kHintQueueWaits = 32;
constexpr int64_t kPassCycles = 48000;
// PASS_CYCLES and the end of the pass's reads are taken as this many cycles apart at most
constexpr int64_t kHintPassTolerance = 4;

const char* hint_outcome_name(int outcome) {
  static const char* names[] = {"waiting", "admitted", "late", "out of range"};
  return outcome >= 0 && outcome <= kHintRange ? names[outcome] : "?";
}

static std::string hint_text(const HintRecord& hint) {
  char text[160];
  std::snprintf(text, sizeof(text), "hint taken in cycle %lld for frame %u, allocation 0x%x, %u words",
                static_cast<long long>(hint.taken), hint.frame(), hint.alloc(), hint.words());
  return text;
}

// Cycles in which the design's tick of a model tick may lie
static void tick_span(const HintTick& tick, int64_t latency_low, int64_t latency_high, int64_t& low,
                      int64_t& high) {
  if (tick.cycle >= 0) {
    low = high = tick.cycle;
  } else if (latency_low >= 0) {
    low = tick.line_core + latency_low - 1;
    high = tick.line_core + latency_high + 1;
  } else {
    low = tick.line_core;
    high = tick.line_core + kHintTickCycles;
  }
}

// H at a tick: F + 2 + LEAD when that is after H, else H unchanged
void Model::hint_tick(int64_t now_core) {
  HintTick tick;
  tick.frame = frame_;
  tick.line_core = now_core;
  tick.before = hint_h_;
  const uint16_t next = static_cast<uint16_t>(frame_ + 2 + static_cast<uint32_t>(lead()));
  const uint16_t ahead = static_cast<uint16_t>(next - hint_h_);
  if (ahead >= 1 && ahead <= 32767) hint_h_ = next;
  tick.after = hint_h_;
  tick.optional = hint_tick_optional;
  hint_tick_optional = false;
  hint_ticks_.push_back(tick);
  while (hint_ticks_.size() > 4) hint_ticks_.pop_front();

  // Count the frame start against both hint parities of every port
  for (int p = 0; p < kMaxPorts; ++p)
    for (int parity = 0; parity < 2; ++parity)
      hint_unread_[p][parity] = std::min(hint_unread_[p][parity] + 1, kUnreadLimit);
}

int Model::hint_rule(uint64_t tdata, uint16_t frame_seen, bool parity_busy) const {
  const uint16_t frame = static_cast<uint16_t>(bits(tdata, 31, 16));
  const uint32_t alloc = static_cast<uint32_t>(bits(tdata, 44, 32));
  const int p = static_cast<int>(alloc >> 10);
  const int local = static_cast<int>(alloc & 1023);
  const uint16_t d = static_cast<uint16_t>(frame - frame_seen);
  if (d >= 32768) return kHintLate;
  if (d >= kHintAhead || p >= params.ports || local >= params.allocs) return kHintRange;
  if (d >= 2 || parity_busy) return kHintWaiting;
  return kHintAdmitted;
}

// Whether a pass reads the slots of a parity in a cycle: busy from the cycle after its tick until
// it ends, which PASS_CYCLES gives once read. The tick whose pass leaves it open is returned.
HintTick* Model::parity_tick(int64_t cycle, int parity, ParityState& state) {
  state = kParityFree;
  HintTick* open = nullptr;
  for (HintTick& tick : hint_ticks_) {
    if (tick.open) {
      state = kParityUnknown;
      open = &tick;
      continue;
    }
    // A pass that uses hints advances H, so it has not begun while hint_frame shows the old value
    if (!tick.uses_hints || tick.parity != parity || tick.cycle < 0) continue;
    int64_t low, high;
    tick_span(tick, hint_latency_low_, hint_latency_high_, low, high);
    if (cycle <= low) continue;
    if (tick.pass_cycles >= 0) {
      if (cycle < low + tick.pass_cycles - kHintPassTolerance) {
        state = kParityBusy;
        return &tick;
      }
      if (cycle <= high + tick.pass_cycles + kHintPassTolerance) {
        state = kParityUnknown;
        open = &tick;
      }
      continue;
    }
    if (tick.cycle >= 0 && cycle == tick.cycle + 1) {
      state = kParityBusy;
      return &tick;
    }
    if (cycle <= high + kPassCycles + kHintPassTolerance) {
      state = kParityUnknown;
      open = &tick;
    }
  }
  return open;
}

// The write queue fills only behind a host access to the hint window, a scrubber read or the
// take of a stored injection
bool Model::hint_hold_possible(int64_t cycle) const {
  return table_injection[kTableHint].pending || cycle <= hint_hold_until_ || (scrub & 1) || hint_window_open ||
         (hint_window_closed >= 0 && cycle <= hint_window_closed + 16);
}

std::string Model::hint_cycle(int64_t cycle, bool valid, bool ready, uint64_t data, uint16_t frame_out,
                              bool in_reset) {
  std::string error;
  if (in_reset) {
    if (valid && ready) error += "a hint was taken while the core is in reset; ";
    else if (ready) error += "s_axis_hint_tready is high while the core is in reset; ";
    return error;
  }
  if (ready && hint_first_ready_ < 0) hint_first_ready_ = cycle;
  if (records.view(kRecHint).inject_at >= 0) advance_core(cycle);

  // hint_frame changes once per tick, in the cycle after it, from the old H to the new one
  bool frame_ok = frame_out == hint_h_;
  if (!hint_ticks_.empty()) {
    HintTick& tick = hint_ticks_.back();
    if (tick.cycle < 0 && tick.after != tick.before && cycle - tick.line_core <= kHintTickCycles) {
      if (frame_out == tick.after) {
        tick.cycle = cycle - 1;
        const int64_t latency = tick.cycle - tick.line_core;
        hint_latency_low_ = hint_latency_low_ < 0 ? latency : std::min(hint_latency_low_, latency);
        hint_latency_high_ = std::max(hint_latency_high_, latency);
      }
      frame_ok = frame_out == tick.after || frame_out == tick.before;
    } else if (tick.cycle < 0 && tick.optional && frame_out == tick.before) {
      // The core missed this frame start, so H keeps its value
      hint_h_ = tick.before;
      tick.after = tick.before;
      frame_ok = true;
    }
  }
  if (!frame_ok && !hint_frame_bad_)
    error += "hint_frame shows " + std::to_string(frame_out) + " in cycle " + std::to_string(cycle) +
             ", expected " + std::to_string(hint_h_) + "; ";
  hint_frame_bad_ = !frame_ok;

  // Decide the hint in the port against this cycle's hint_frame
  if (hint_pending_.taken >= 0) {
    HintRecord& hint = hint_pending_;
    const int parity = hint.frame() & 1;
    ParityState state;
    HintTick* tick = parity_tick(cycle, parity, state);
    const int if_free = hint_rule(hint.tdata, frame_out, false);
    const int if_busy = hint_rule(hint.tdata, frame_out, true);
    const bool hold = hint_hold_possible(cycle);
    const bool may_leave = if_free != kHintWaiting && (state != kParityBusy || if_busy != kHintWaiting);
    const bool may_wait = if_free == kHintWaiting || (state != kParityFree && if_busy == kHintWaiting) || hold;
    const bool pass_open = state == kParityUnknown && tick && if_free == kHintAdmitted && if_busy == kHintWaiting;
    if (ready) {
      if (!may_leave)
        error += hint_text(hint) + " left in cycle " + std::to_string(cycle) + " with hint_frame " +
                 std::to_string(frame_out) + ", where it must wait; ";
      if (pass_open) tick->first_admit = tick->first_admit < 0 ? cycle : std::min(tick->first_admit, cycle);
      hint.frame_seen = frame_out;
      hint_decide(hint, cycle, if_free == kHintWaiting ? kHintAdmitted : if_free);
    } else {
      if (!may_wait && !hint.flagged) {
        error += hint_text(hint) + " waits in cycle " + std::to_string(cycle) + " with hint_frame " +
                 std::to_string(frame_out) + ", where it is " + hint_outcome_name(if_free) + "; ";
        hint.flagged = true;
      }
      if (pass_open && !hold) tick->last_wait = std::max(tick->last_wait, cycle);
      hint.waited++;
      const bool by_rule = if_free == kHintWaiting || (state != kParityFree && if_busy == kHintWaiting);
      hint.waited_by_rule = hint.waited_by_rule || by_rule;
      hint.queue_waits = by_rule ? 0 : hint.queue_waits + 1;
      if (hint.queue_waits > kHintQueueWaits && !hint.flagged) {
        error += hint_text(hint) + " waits " + std::to_string(hint.queue_waits) + " cycles in a row up to cycle " +
                 std::to_string(cycle) + " where only a full write queue lets it wait; ";
        hint.flagged = true;
      }
    }
  } else if (!ready && init_done_) {
    if (!hint_ready_bad_)
      error += "s_axis_hint_tready is low in cycle " + std::to_string(cycle) + " with no hint waiting; ";
    hint_ready_bad_ = true;
  } else {
    hint_ready_bad_ = false;
  }

  if (valid && ready) {
    hint_pending_ = HintRecord();
    hint_pending_.tdata = data;
    hint_pending_.taken = cycle;
  }
  return error;
}

void Model::hint_decide(HintRecord& hint, int64_t cycle, int outcome) {
  hint.decided = cycle;
  hint.outcome = outcome;
  hint_last_decision_ = cycle;
  if (hint.waited > 0) hint_count.waited++;
  switch (outcome) {
    case kHintAdmitted: hint_count.admitted++; break;
    case kHintLate:
      hint_count.late++;
      if (hint.waited_by_rule) hint_count.passed_by_lead++;
      break;
    default: hint_count.range++; break;
  }
  if (outcome == kHintAdmitted) {
    HintWrite write;
    write.port = static_cast<int>(hint.alloc() >> 10);
    write.local = static_cast<int>(hint.alloc() & 1023);
    write.parity = hint.frame() & 1;
    write.slot.valid = true;
    write.slot.stamp = hint.frame() & 0xFF;
    write.slot.words = hint.words();
    write.line_time = cycle * 81 / 125;
    hint_write(write, cycle);
  }
  hint_log.push_back(hint);
  hint_pending_ = HintRecord();
}

// The tick whose pass the model has yet to run
const HintTick* Model::pending_tick() const {
  if (!pass_pending_) return nullptr;
  for (const HintTick& tick : hint_ticks_)
    if (tick.frame == pending_frame_ && tick.pass) return &tick;
  return nullptr;
}

// An admitted hint of the parity that the model's pending pass reads on its port goes behind
// that pass when it was decided after the pass's tick, so the pass neither takes nor empties it
void Model::hint_write(const HintWrite& write, int64_t cycle) {
  const uint32_t index = static_cast<uint32_t>(write.port * kAllocStride + write.local);
  hint_slot_written_[index | (write.parity << 16)] = cycle;
  const HintTick* tick = pending_tick();
  const bool behind = tick && tick->uses_hints && tick->parity == write.parity && ((tick->visited >> write.port) & 1) &&
                      tick->cycle >= 0 && cycle > tick->cycle;
  if (behind)
    hint_behind_pass_.push_back(write);
  else
    hint_apply(write);
}

void Model::hint_apply(const HintWrite& write) {
  HintSlot& slot = hints[write.port][write.local][write.parity];
  if (slot.valid) hint_count.replaced++;
  slot = write.slot;
  const uint32_t index = static_cast<uint32_t>(write.port * kAllocStride + write.local);
  store_entry(kTableHint, write.parity, index, write.line_time, write.line_time, "hint write");
}

// PASS_CYCLES of the latest pass gives the end of its reads: a hint of its parity admitted before
// that end, or one still waiting for the pass after it, breaks the admission rule
std::string Model::hint_pass_cycles(uint64_t value, int64_t now_core) {
  const int64_t cycles = static_cast<int64_t>(bits(value, 31, 0));
  for (auto it = hint_ticks_.rbegin(); it != hint_ticks_.rend(); ++it) {
    HintTick& tick = *it;
    if (!tick.pass) continue;
    int64_t low, high;
    tick_span(tick, hint_latency_low_, hint_latency_high_, low, high);
    if (!tick.uses_hints || tick.open || tick.pass_cycles >= 0 || now_core < high + kPassCycles) return "";
    tick.pass_cycles = cycles;
    std::string error;
    if (tick.first_admit >= 0 && tick.first_admit < low + cycles - kHintPassTolerance)
      error += "a hint of parity " + std::to_string(tick.parity) + " was admitted in cycle " +
               std::to_string(tick.first_admit) + ", while pass " + std::to_string(tick.frame) +
               " read that parity until cycle " + std::to_string(low + cycles) + " (PASS_CYCLES " +
               std::to_string(cycles) + "); ";
    if (tick.last_wait >= 0 && tick.last_wait > high + cycles + kHintPassTolerance)
      error += "a hint of parity " + std::to_string(tick.parity) + " still waited in cycle " +
               std::to_string(tick.last_wait) + ", after pass " + std::to_string(tick.frame) +
               " ended in cycle " + std::to_string(high + cycles) + " (PASS_CYCLES " + std::to_string(cycles) +
               "); ";
    return error;
  }
  return "";
}

// Whether a pass may still read or empty hint slots, or has yet to run in the model
bool Model::pass_may_run(int64_t now_core) const {
  if (pass_pending_ || tick_open_) return true;
  for (const HintTick& tick : hint_ticks_) {
    if (!tick.pass) continue;
    int64_t low, high;
    tick_span(tick, hint_latency_low_, hint_latency_high_, low, high);
    int64_t end = high + (tick.pass_cycles >= 0 ? tick.pass_cycles : kPassCycles) + kHintPassTolerance;
    if (now_core >= low && now_core <= end) return true;
  }
  return false;
}

// A host read of a hint slot is exact unless an admitted hint or a pass's clear may meet it
bool Model::hint_read_exact(int p, int parity, uint32_t index, int64_t now_core) const {
  const int64_t issued = host_issued >= 0 ? host_issued : now_core - 16;
  auto written = hint_slot_written_.find(index | (parity << 16));
  if (written != hint_slot_written_.end() && written->second >= issued - 2) return false;
  for (const HintWrite& write : hint_behind_pass_)
    if (write.port == p && write.local == static_cast<int>(index & 1023) && write.parity == parity) return false;
  for (const HintTick& tick : hint_ticks_) {
    if (!tick.uses_hints || tick.parity != parity || !((tick.visited >> p) & 1)) continue;
    if (pass_pending_ && tick.frame == pending_frame_) return false;
    int64_t low, high;
    tick_span(tick, hint_latency_low_, hint_latency_high_, low, high);
    int64_t end = high + (tick.pass_cycles >= 0 ? tick.pass_cycles : kPassCycles) + kHintPassTolerance;
    if (now_core >= low && now_core <= end) return false;
  }
  return true;
}

}  // namespace eld
