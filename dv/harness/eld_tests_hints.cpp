// Tests of cooperative scheduling from fronthaul hints

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

static uint32_t every_port(const Harness& h) { return (1u << h.params.ports) - 1; }

static void bring_up(Harness& h) {
  h.power_on();
  h.wait_init_done();
}

// Ports of one class with every coop_every-th allocation cooperative, reports at half load
static PortSetup hint_ports(const Harness& h, int allocs, int coop_every) {
  PortSetup setup;
  setup.capacity = kFrameWords;
  setup.onus = std::min(16, h.params.onus);
  setup.allocs = std::min(allocs, h.params.allocs);
  setup.fixed = 0;
  setup.assured = 600;
  setup.nonassured = 100;
  setup.max = 200;
  setup.weight = 4;
  setup.poll = 4;
  setup.load = 0.5;
  setup.coop_every = coop_every;
  return setup;
}

static void wait_line(Harness& h, int position) {
  h.run_until([&] { return h.line_known && h.line_position == position; }, 2 * kCoreCyclesPerFrame,
              "a line position");
}

// Hints counted by outcome over the model's log from a given entry on
struct HintTally {
  uint64_t admitted = 0, late = 0, range = 0, waited = 0;
  void add(const std::vector<HintRecord>& log, size_t from) {
    for (size_t i = from; i < log.size(); ++i) {
      const HintRecord& r = log[i];
      admitted += r.outcome == kHintAdmitted;
      late += r.outcome == kHintLate;
      range += r.outcome == kHintRange;
      waited += r.waited > 0;
    }
  }
  std::string text() const {
    return std::to_string(admitted) + " admitted, " + std::to_string(late) + " late, " + std::to_string(range) +
           " out of range, " + std::to_string(waited) + " waited";
  }
};

// A frame's hints in non-decreasing frame order: some late and some out of range first, then
// hints for H and H + 1 to cooperative and plain allocations with repeats, then one for H + 2,
// which waits for the next tick and its pass
static void queue_frame_hints(Harness& h, int allocs, uint16_t frame, int count) {
  std::uniform_int_distribution<int> port_of(0, h.params.ports - 1), local_of(0, allocs - 1), words_of(0, 900);
  // Draw each value in a statement of its own, in the order that earlier builds drew them,
  // because the order in which function arguments are evaluated is unspecified
  auto pick = [&](uint32_t target, uint32_t words) {
    const int local = local_of(h.rng);
    h.queue_hint(port_of(h.rng), local, target, words);
  };
  pick(frame - 1, words_of(h.rng));
  if (h.rng() % 2) pick(frame - 3, words_of(h.rng));
  pick(frame + 16, words_of(h.rng));
  if (h.params.ports < kMaxPorts) h.queue_hint(h.params.ports, 0, frame, 100);
  if (h.params.allocs < kAllocStride) h.queue_hint(0, h.params.allocs, frame, 100);
  std::vector<std::pair<int, int>> used;
  for (int i = 0; i < count; ++i) {
    const uint32_t target = frame + (i < count * 2 / 3 ? 0 : 1);
    int p = port_of(h.rng), a = local_of(h.rng);
    if (!used.empty() && h.rng() % 8 == 0) std::tie(p, a) = used[h.rng() % used.size()];
    used.push_back({p, a});
    h.queue_hint(p, a, target, words_of(h.rng));
  }
  pick(frame + 2, words_of(h.rng));
}

// Hints of every kind at map leads 0, 1 and 2: maps, payload, records and counters exact
static void test_coop_hints(Harness& h) {
  bring_up(h);
  const int allocs = std::min(64, h.params.allocs);
  PortSetup setup = hint_ports(h, allocs, 2);
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = h.rng() % 4096;
    setup_port(h, p, setup);
  }
  h.hint_gap = 0.3;
  h.start_scheduler(every_port(h), 0);
  h.onus.bad_report_rate = 0.05;
  const int frames_per_lead = h.params.ports < kMaxPorts ? 5 : 3;
  const int per_frame = std::min(48, allocs * h.params.ports / 2);
  HintCounterRead last;
  for (int lead = 0; lead <= 2; ++lead) {
    if (lead > 0) {
      wait_line(h, 20000);
      h.write(kRegCtrl, 1 | (lead << 1));
    }
    size_t from = h.model.hint_log.size();
    for (int f = 0; f < frames_per_lead; ++f) {
      uint16_t frame = wait_hint_tick(h);
      wait_line(h, 1000);
      queue_frame_hints(h, allocs, frame, per_frame);
    }
    wait_hint_tick(h);
    HintTally tally;
    tally.add(h.model.hint_log, from);
    last = h.check_hint_counters();
    h.note("lead " + std::to_string(lead) + ": " + tally.text() + ", HINT_USE total " +
           std::to_string(bits(last.use, 63, 32)) + ", maps compared " + std::to_string(h.maps_compared));
    if (tally.admitted == 0 || tally.late == 0 || tally.range == 0)
      h.fail("lead " + std::to_string(lead) + ": not every outcome was reached: " + tally.text());
  }
  h.wait_hints_idle(4 * kCoreCyclesPerFrame);
  h.finish_traffic();
  h.check_tables(h.params.allocs <= 256 ? 0 : 512);
  last = h.check_hint_counters();
  const HintCounts& c = h.model.hint_count;
  std::printf("RESULT coop_hints admitted %llu late %llu out_of_range %llu used %llu ignored %llu replaced %llu "
              "waited %llu maps %llu\n",
              static_cast<unsigned long long>(c.admitted), static_cast<unsigned long long>(c.late),
              static_cast<unsigned long long>(c.range), static_cast<unsigned long long>(c.used_total),
              static_cast<unsigned long long>(c.ignored), static_cast<unsigned long long>(c.replaced),
              static_cast<unsigned long long>(c.waited), static_cast<unsigned long long>(h.maps_compared));
  if (c.used_total == 0 || c.ignored == 0 || c.waited == 0)
    h.fail("hints were never used, ignored or made to wait");
  if (h.maps_compared < 10) h.fail("too few maps were compared");
}

// Back-to-back hints around ticks that advance hint_frame: the hint decided in the last cycle
// before the change reaches the pass of that tick, the one decided in the first cycle after it is
// late, at ticks of both parities and at each lead
static void test_hint_boundary(Harness& h) {
  bring_up(h);
  const int allocs = std::min(64, h.params.allocs);
  PortSetup setup = hint_ports(h, allocs, 1);
  setup.load = 0.2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(every_port(h), 0);

  // Learn where the tick falls against the line's frame start
  wait_hint_tick(h);
  int64_t latency = 0;
  for (int i = 0; i < 2; ++i) {
    wait_line(h, kFrameWords - 1);
    h.run_until([&] { return h.line_position == 0; }, kCoreCyclesPerFrame, "the frame start");
    const int64_t line_start = h.core_cycle;
    wait_hint_tick(h);
    latency = std::max(latency, h.core_cycle - line_start);
  }
  h.note("hint_frame changes " + std::to_string(latency) + " core cycles after the line's frame start");

  const int hints = std::min(allocs * h.params.ports, 96);
  int boundaries = 0;
  std::set<int> parities;
  for (int lead = 0; lead <= 2; ++lead) {
    if (lead > 0) {
      wait_line(h, 20000);
      h.write(kRegCtrl, 1 | (lead << 1));
      wait_hint_tick(h);
      wait_hint_tick(h);
    }
    for (int round = 0; round < 2; ++round) {
      // Start the stream so that the tick falls in its middle
      const uint16_t frame = h.hint_frame();
      const int lead_cycles = hints / 2 - static_cast<int>(latency);
      wait_line(h, kFrameWords - 1 - std::max(1, lead_cycles * 81 / 125));
      h.hint_gap = 0.0;
      const size_t from = h.model.hint_log.size();
      std::vector<std::pair<int, int>> targets;
      for (int i = 0; i < hints; ++i) {
        const int p = i % h.params.ports, a = (i / h.params.ports + 7 * round) % allocs;
        targets.push_back({p, a});
        h.queue_hint(p, a, frame, 100 + 7 * i);
      }
      const uint16_t after = wait_hint_tick(h);
      const int64_t change = h.core_cycle - 1;
      h.wait_hints_idle(kCoreCyclesPerFrame);

      // Find the last admitted and the first late hint of the stream
      const HintStreamEdge edge = hint_stream_edge(h, from);
      const int64_t last_admitted = edge.last_admitted, first_late = edge.first_late;
      const int admitted = edge.admitted, late = edge.late;
      h.note("lead " + std::to_string(lead) + " frame " + std::to_string(frame) + " (parity " +
             std::to_string(frame & 1) + "): " + std::to_string(admitted) + " admitted up to cycle " +
             std::to_string(last_admitted) + ", " + std::to_string(late) + " late from cycle " +
             std::to_string(first_late) + ", hint_frame " + std::to_string(after) + " from cycle " +
             std::to_string(change + 1));
      if (admitted == 0 || late == 0 || last_admitted + 1 != first_late || first_late != change + 1) {
        h.fail("the stream did not meet the tick with one hint in the last cycle before and one in the first "
               "cycle after the change of hint_frame");
        continue;
      }
      boundaries++;
      parities.insert(frame & 1);

      // The pass of that tick takes the last admitted hint, and no pass takes a late one
      wait_line(h, 36000);
      for (size_t i = from; i < h.model.hint_log.size(); ++i) {
        const HintRecord& r = h.model.hint_log[i];
        if (r.decided != last_admitted && r.decided != first_late) continue;
        const int p = r.alloc() >> 10, a = r.alloc() & 1023;
        bool taken = false;
        for (const GrantRecord& g : h.model.grants)
          if (g.port == p && g.alloc == a && g.frame + 1 + lead == frame && g.hinted && g.hint_words == r.words())
            taken = true;
        if (taken != (r.outcome == kHintAdmitted))
          h.fail("hint decided in cycle " + std::to_string(r.decided) + " is " + hint_outcome_name(r.outcome) +
                 (taken ? " but was taken by the pass" : " but the pass did not take it"));
      }
    }
  }
  std::printf("RESULT hint_boundary boundaries %d parities %zu latency_cycles %lld\n", boundaries, parities.size(),
              static_cast<long long>(latency));
  if (parities.size() < 2) h.fail("the boundary was not met at ticks of both parities");
  h.check_hint_counters();
  h.finish_traffic();
}

// Map lead raised and lowered with hints waiting and admitted: a waiting hint passed by a raised
// lead is late, hints admitted for frames that no pass builds are emptied by the next pass of
// their parity, and the passes of a lowered lead leave the hint table alone. At each lowering the
// last port, disabled two frames before, is enabled again at the tick, so the pass visits it, and
// a back-to-back stream of hints for H and H + 1 runs across that tick.
static void test_hint_lead_change(Harness& h) {
  bring_up(h);
  const int allocs = std::min(32, h.params.allocs);
  PortSetup setup = hint_ports(h, allocs, 1);
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = 200 + 300 * p;
    setup_port(h, p, setup);
  }
  h.hint_gap = 0.2;
  h.start_scheduler(every_port(h), 0);
  const int leads[] = {0, 2, 0, 1, 2, 1, 0, 2};
  const int last_port = h.params.ports - 1;
  std::uniform_int_distribution<int> port_of(0, h.params.ports - 1), local_of(0, allocs - 1), words_of(16, 600);
  int previous = 0, sweeps = 0;
  uint64_t sweep_waits = 0;
  for (size_t step = 0; step < sizeof(leads) / sizeof(leads[0]); ++step) {
    const int lead = leads[step];
    const bool lowered = lead < previous;
    if (step > 0) {
      wait_line(h, 20000);
      if (lowered) h.write(port_block(last_port) + kPregCtrl, 1);
      h.write(kRegCtrl, 1 | (lead << 1));
      if (lowered) {
        // Sweep hints for H and H + 1 across the tick of the lowered lead
        const uint16_t frame = h.hint_frame();
        wait_line(h, kFrameWords - 20);
        if (!h.hints_idle()) h.fail("hints still wait in the port ahead of the sweep");
        h.hint_gap = 0.0;
        const size_t from = h.model.hint_log.size();
        for (int i = 0; i < 96; ++i) {
          const int p = i % h.params.ports, round = i / h.params.ports;
          h.queue_hint(p, (round / 2) % allocs, frame + (round & 1), 300 + i);
        }
        h.wait_hints_idle(kCoreCyclesPerFrame);
        h.hint_gap = 0.2;
        for (size_t i = from; i < h.model.hint_log.size(); ++i) sweep_waits += h.model.hint_log[i].waited;
        sweeps++;
        h.note("lead " + std::to_string(previous) + " lowered to " + std::to_string(lead) + " with port " +
               std::to_string(last_port) + " enabled again at the tick: hint_frame " + std::to_string(h.hint_frame()) +
               " held, 96 hints swept across the tick");
      }
    }
    // Ahead of a lowered lead only the first frame sends hints that wait for ticks, so that the
    // port is empty for the sweep
    const bool lowers_next = step + 1 < sizeof(leads) / sizeof(leads[0]) && leads[step + 1] < lead;
    const uint64_t late_before = h.model.hint_count.passed_by_lead;
    for (int f = 0; f < 3; ++f) {
      wait_line(h, 1500);
      const uint16_t frame = h.hint_frame();
      for (int d = 0; d <= (lowers_next && f > 0 ? 1 : 3); ++d)
        for (int i = 0; i < 3; ++i) {
          // Draw in a fixed order, as in queue_frame_hints
          const uint32_t words = words_of(h.rng);
          const int local = local_of(h.rng);
          h.queue_hint(port_of(h.rng), local, frame + d, words);
        }
      wait_line(h, 20000);
      // Take the last port out ahead of a lowered lead
      if (f == 0 && lowers_next) h.write(port_block(last_port) + kPregCtrl, 0);
      wait_line(h, 33000);
      h.check_hint_table(h.params.allocs <= 64 ? 0 : 64);
    }
    h.note("lead " + std::to_string(lead) + ": hint_frame " + std::to_string(h.hint_frame()) + ", " +
           std::to_string(h.model.hint_count.passed_by_lead - late_before) + " waiting hints passed by the lead, " +
           std::to_string(h.model.hint_count.admitted) + " admitted so far");
    previous = lead;
  }
  h.wait_hints_idle(6 * kCoreCyclesPerFrame);
  h.check_hint_counters();
  h.finish_traffic();
  h.check_hint_table(h.params.allocs <= 64 ? 0 : 256);
  const HintCounts& c = h.model.hint_count;
  std::printf("RESULT hint_lead_change admitted %llu late %llu passed_by_lead %llu waited %llu used %llu sweeps %d "
              "sweep_waits %llu\n",
              static_cast<unsigned long long>(c.admitted), static_cast<unsigned long long>(c.late),
              static_cast<unsigned long long>(c.passed_by_lead), static_cast<unsigned long long>(c.waited),
              static_cast<unsigned long long>(c.used_total), sweeps, static_cast<unsigned long long>(sweep_waits));
  if (c.passed_by_lead == 0) h.fail("no waiting hint was passed by a raised lead");
  if (c.used_total == 0) h.fail("no hint was used");
  if (sweep_waits != 0) h.fail("hints swept across the tick of a lowered lead waited");
}

// Read a register at once, whatever the line position
static uint64_t read_at_once(Harness& h, uint32_t addr) {
  auto op = h.queue_read_first(addr);
  h.run_until([&] { return op->done; }, 1000, "a register read");
  return op->result;
}

// A frame of a few dozen words: a line reset of the shortest length ends the running frame and
// the next frame start begins a new one, once FRAME shows the tick
static void short_frame(Harness& h) {
  const uint32_t before = h.model.frame();
  h.line_reset_assert();
  const int64_t from = h.line_cycle;
  h.run_until([&] { return h.line_cycle >= from + 16; }, 100, "the end of the line reset");
  h.line_reset_release();
  h.run_until([&] { return h.line_known && h.model.frame() == before + 1; }, 4000, "the frame start after the line reset");
  for (int polls = 0; static_cast<uint32_t>(read_at_once(h, kRegFrame)) != before + 1; ++polls)
    if (polls > 20) {
      h.fail("FRAME does not show tick " + std::to_string(before + 1) + " after a line reset");
      throw std::runtime_error("short frame");
    }
  if (h.model.tick_open()) {
    h.run_core_cycles(200);
    const uint64_t overruns = bits(read_at_once(h, kRegDbaStats), 47, 32);
    h.model.resolve_tick(overruns != (h.model.overruns & 0xFFFF));
  }
}

// Frames without passes up to the tick that builds a given map frame at lead 0: the frames
// already mapped play out, the rest are short, and the scheduler runs again from that tick
static int frames_without_passes(Harness& h, uint32_t restart_map_frame) {
  wait_line(h, 20000);
  const uint32_t stop = h.model.frame() + 1;
  h.write(kRegCtrl, 0);
  h.run_until([&] { return h.model.frame() == stop + 1 && h.line_position > 4200; }, 3 * kCoreCyclesPerFrame,
              "the hook after the last mapped frame");
  int count = 0;
  while (h.model.frame() + 2 < restart_map_frame) {
    short_frame(h);
    count++;
  }
  wait_line(h, 20000);
  h.write(kRegCtrl, 1);
  return count;
}

// One hint, then 300 frames without hints for that allocation: the pass that builds the frame
// with the same stamp 256 frames later grants nothing from it, although passes of the slot's
// parity ran shortly before, so the hint gap count is low. Frames without passes are made short
// by line resets. A double-bit error stored in a hint slot then records one UE and suppresses its
// allocation, and the slot is good at the next pass of its parity.
static void test_hint_stale(Harness& h) {
  bring_up(h);
  PortSetup setup = hint_ports(h, 4, 1);
  setup.onus = 2;
  setup.load = 0.0;
  setup.poll = 0;
  setup.offset = 200;
  setup_port(h, 0, setup);
  h.onus.allocs[0][0].sla.assured = 2000;
  queue_sla(h, 0, 0);
  h.onus.allocs[0][3].sla.fixed = 40;
  queue_sla(h, 0, 3);
  h.start_scheduler(1, 0);
  std::map<uint32_t, int> grant;
  std::set<uint32_t> mapped;
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    if (p != 0) return;
    mapped.insert(map.frame);
    for (const MapAlloc& a : map.allocs)
      if (a.alloc == 0) grant[map.frame] = a.len;
  };

  // The hint for allocation 0 in frame H, at lead 0
  const uint16_t frame = wait_hint_tick(h);
  wait_line(h, 1000);
  const uint32_t map_frame = h.model.frame() + 2;
  if (static_cast<uint16_t>(map_frame) != frame) h.fail("hint_frame is not F + 2 at lead 0");
  h.queue_hint(0, 0, frame, 1234);
  h.wait_hints_idle(kCoreCyclesPerFrame);
  h.note("hint of 1234 words for frame " + std::to_string(map_frame) + " (stamp " + std::to_string(map_frame & 0xFF) +
         "), then 300 frames without hints for it");
  h.run_until([&] { return h.model.frame() == map_frame + 1; }, 4 * kCoreCyclesPerFrame, "the hinted frame");

  // No passes up to frame H + 250, then passes of both parities through H + 260
  int short_frames = frames_without_passes(h, map_frame + 250);
  h.note(std::to_string(short_frames) + " short frames without passes, passes again from map frame " +
         std::to_string(map_frame + 250));
  h.run_until([&] { return h.model.frame() == map_frame + 258; }, 12 * kCoreCyclesPerFrame, "map frame H + 256");
  short_frames += frames_without_passes(h, map_frame + 300);
  h.run_until([&] { return h.model.frame() == map_frame + 300; }, 6 * kCoreCyclesPerFrame, "frame H + 300");
  std::printf("RESULT hint_stale grant_at_hint %d grant_256_later %d mapped_256_later %d short_frames %d\n",
              grant.count(map_frame) ? grant[map_frame] : 0, grant.count(map_frame + 256) ? grant[map_frame + 256] : 0,
              static_cast<int>(mapped.count(map_frame + 256)), short_frames);
  if (!grant.count(map_frame) || grant[map_frame] != 1234) h.fail("the hint was not granted in its own frame");
  if (!mapped.count(map_frame + 256)) h.fail("no map was received for frame H + 256");
  if (grant.count(map_frame + 256)) h.fail("the stale hint was granted 256 frames later");
  if (h.model.hint_count.used_total != 1) h.fail("the model used the hint more than once");

  // A double-bit error in allocation 3's slot of the next map frame's parity, taken by the write
  // of its hint
  wait_line(h, 33000);
  const uint32_t next = h.model.frame() + 2;
  const int parity = next & 1;
  const size_t errors_before = h.model.event_log.size();
  h.write(record_reg(kRecHint, kRregMisc1), 3 | (static_cast<uint64_t>(parity) << 16));
  h.write(record_reg(kRecHint, kRregPfgcdn), 100);
  h.write(record_reg(kRecHint, kRregPfgctl), 1 | (4 << 1));
  h.run_core_cycles(400);
  if (!(h.read(record_reg(kRecHint, kRregPfgctl), false) & 0x10)) h.fail("PENDING not set on the hint record");
  h.queue_hint(0, 3, next & 0xFFFF, 500);
  h.wait_hints_idle(kCoreCyclesPerFrame);
  if (h.read(record_reg(kRecHint, kRregPfgctl), false) & 0x10) h.fail("the hint write did not take the injection");
  h.note("double-bit error stored with the hint of allocation 3 for frame " + std::to_string(next) + ", slot parity " +
         std::to_string(parity));
  std::map<uint32_t, int> plain_grant;
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    if (p != 0) return;
    plain_grant[map.frame] = 0;
    for (const MapAlloc& a : map.allocs)
      if (a.alloc == 3) plain_grant[map.frame] = a.len;
  };
  h.wait_frames(4);
  h.check_records();
  int ue = 0;
  for (size_t i = errors_before; i < h.model.event_log.size(); ++i) {
    const ErrorEvent& e = h.model.event_log[i];
    if (e.record == kRecHint) ue += e.severity == kSevUe;
  }
  const uint64_t status = h.read(record_reg(kRecHint, kRregStatus), false);
  const uint64_t addr = h.read(record_reg(kRecHint, kRregAddr), false);
  std::printf("RESULT hint_stale record_status 0x%llx addr 0x%llx grant_in_frame %d grant_two_later %d\n",
              static_cast<unsigned long long>(status), static_cast<unsigned long long>(addr),
              plain_grant.count(next) ? plain_grant[next] : -1, plain_grant.count(next + 2) ? plain_grant[next + 2] : -1);
  if (ue != 1) h.fail("the model expects " + std::to_string(ue) + " UEs from the bad slot, the test one");
  if (!(status & kStUe) || (status & kStOf) || bits(status, 15, 8) != kCodeDoubleBit || bits(status, 7, 0) != kSerrHint)
    h.fail("the hint record does not hold one DOUBLE_BIT UE of the hint table");
  if (addr != (3 | (static_cast<uint64_t>(parity) << 16))) h.fail("the UE's ADDR is not the slot's index and parity");
  if (!plain_grant.count(next) || plain_grant[next] != 0) h.fail("allocation 3 was not suppressed in its frame");
  if (!plain_grant.count(next + 2) || plain_grant[next + 2] != 40)
    h.fail("allocation 3 was not granted at the next pass of the slot's parity");
  h.on_map = nullptr;
  h.write(record_reg(kRecHint, kRregStatus), status);
  h.finish_traffic();
}

// Hints for every allocation of the build for one frame, back to back once their parity is free,
// with the scrubber at its reset interval: all admitted within the specified cycles
static void test_hint_rate(Harness& h) {
  bring_up(h);
  PortSetup setup = hint_ports(h, h.params.allocs, 1);
  setup.onus = h.params.onus;
  setup.assured = 8;
  setup.nonassured = 50;
  setup.max = 100;
  setup.load = 1.2;
  setup.poll = 2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.write(kRegScrub, 0x01000001);
  h.start_scheduler(every_port(h), 1);
  const int total = h.params.ports * h.params.allocs;
  const int64_t bound = total + 64;
  int64_t worst = 0;
  for (int round = 0; round < 2; ++round) {
    const uint16_t frame = wait_hint_tick(h);
    const int64_t start = h.core_cycle;
    const size_t from = h.model.hint_log.size();
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 0; a < h.params.allocs; ++a) h.queue_hint(p, a, frame, 16 + (a * 7 + p) % 40);
    h.wait_hints_idle(2 * bound + 1000);
    int admitted = 0;
    int64_t last = start, first_taken = -1;
    for (size_t i = from; i < h.model.hint_log.size(); ++i) {
      const HintRecord& r = h.model.hint_log[i];
      admitted += r.outcome == kHintAdmitted;
      last = std::max(last, r.decided);
      if (first_taken < 0) first_taken = r.taken;
    }
    const int64_t cycles = last - first_taken;
    worst = std::max(worst, cycles);
    h.note("round " + std::to_string(round) + ": " + std::to_string(admitted) + " of " + std::to_string(total) +
           " hints for frame " + std::to_string(frame) + " admitted within " + std::to_string(cycles) +
           " cycles of the first handshake, which came " + std::to_string(first_taken - start) +
           " cycles after hint_frame advanced");
    if (admitted != total) h.fail("not every hint was admitted");

    // The pass of the next tick builds the frame and uses every hint
    wait_hint_tick(h);
    HintCounterRead read = h.check_hint_counters();
    if (bits(read.use, 31, 0) != static_cast<uint64_t>(total))
      h.fail("HINT_USE shows " + std::to_string(bits(read.use, 31, 0)) + " hints used by the pass, sent " +
             std::to_string(total));
  }
  std::printf("RESULT hint_rate hints %d worst_cycles %lld (specified %lld, target 10000)\n", total,
              static_cast<long long>(worst), static_cast<long long>(bound));
  if (worst > bound) h.fail("hints admitted in " + std::to_string(worst) + " cycles, above the specified bound");
  if (worst > 10000) h.fail("hints admitted in " + std::to_string(worst) + " cycles, above the 10,000-cycle target");
  h.finish_traffic();
}

// Full-size pass time with every allocation of every port enabled and hinted in every frame
static void test_pass_cycles(Harness& h) {
  bring_up(h);
  PortSetup setup;
  setup.rate_spread = true;
  setup.capacity = kFrameWords;
  setup.onus = h.params.onus;
  setup.allocs = h.params.allocs;
  setup.load = 1.2;
  setup.fixed = 4;
  setup.assured = 8;
  setup.nonassured = 100;
  setup.max = 200;
  setup.poll = 2;
  setup.coop_every = 1;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(every_port(h), 1);
  for (int f = 0; f < 4; ++f) {
    const uint16_t frame = wait_hint_tick(h);
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 0; a < h.params.allocs; ++a) h.queue_hint(p, a, frame, 20 + (a + f) % 50);
    h.note("hints for all " + std::to_string(h.params.ports * h.params.allocs) + " allocations for frame " +
           std::to_string(frame));
  }
  wait_hint_tick(h);
  wait_line(h, 33000);
  uint64_t cycles = h.read(kRegPassCycles, false);
  uint32_t latest = bits(cycles, 31, 0), largest = bits(cycles, 63, 32);
  HintCounterRead read = h.check_hint_counters();
  std::printf("RESULT pass_cycles latest %u largest %u hints_used_latest %llu (target 48000, %d ports x %d allocations)\n",
              latest, largest, static_cast<unsigned long long>(bits(read.use, 31, 0)), h.params.ports, h.params.allocs);
  if (latest == 0 || largest == 0) h.fail("PASS_CYCLES reads zero after passes ran");
  if (largest > 48000) h.fail("PASS_CYCLES " + std::to_string(largest) + " exceeds 48000");
  if (bits(read.use, 31, 0) != static_cast<uint64_t>(h.params.ports * h.params.allocs))
    h.fail("the latest pass did not use a hint for every allocation");
  h.finish_traffic();
}

void register_hint_tests(std::map<std::string, TestFunction>& tests) {
  tests["coop_hints"] = test_coop_hints;
  tests["hint_boundary"] = test_hint_boundary;
  tests["hint_lead_change"] = test_hint_lead_change;
  tests["hint_stale"] = test_hint_stale;
  tests["hint_rate"] = test_hint_rate;
  tests["pass_cycles"] = test_pass_cycles;
}

}  // namespace eld
