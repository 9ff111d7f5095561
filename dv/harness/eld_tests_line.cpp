// Line resets before a port boundary, and the scrubber under traffic

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

// Line resets in line cycles: the shortest that the specification allows, and one longer than a
// pass (52,000 core cycles)
constexpr int64_t kMinimumReset = 16;
constexpr int64_t kLongReset = 33696;

// Boundary offsets of port 0 below the drain time of a full timeline frame
const int kCutOffsets[] = {16, 64, 250, 499};

// Quiet interval that covers every reset position before the last port's boundary
constexpr int kCutQuiet = 640;

// Core cycles either side of a boundary in which a map header's arrival decides nothing
constexpr int64_t kHeaderMargin = 32;


uint32_t every_port(const Harness& h) { return (1u << h.params.ports) - 1; }

// Hold the line reset over exactly the given number of rising line clock edges
void hold_line_reset(Harness& h, int64_t line_cycles) {
  h.line_reset_assert();
  const int64_t from = h.line_cycle;
  h.run_until([&] { return h.line_cycle >= from + line_cycles; }, 2 * line_cycles + 16,
              "the end of the line reset");
  h.line_reset_release();
}

struct FrameCounts {
  int bursts = 0;
  int allocs = 0;
};

// Every ONU and allocation granted in every frame, up to the map's limits
PortSetup full_frame_setup(const Harness& h, int offset) {
  PortSetup setup;
  setup.onus = std::min(h.params.onus, kMaxBurstsFrame);
  setup.allocs = std::min(h.params.allocs, kMaxAllocsFrame);
  setup.allocs_per_onu = setup.allocs / setup.onus;
  setup.fixed = 40;
  setup.assured = 60;
  setup.nonassured = 200;
  setup.max = 400;
  setup.load = 0.5;
  setup.offset = offset;
  return setup;
}

std::string port_frame(int p, uint32_t frame) {
  return "port " + std::to_string(p) + " frame " + std::to_string(frame);
}

// Decide from the map stream whether the lane can have taken a frame's header before the frame
// began at its port. Returns 1 in time, 0 stale, -1 undecided or no map.
int header_in_time(Harness& h, int p, uint32_t frame) {
  auto header = h.map_header_time[p].find(frame);
  auto start = h.frame_start_time.find(frame);
  if (header == h.map_header_time[p].end() || start == h.frame_start_time.end()) return -1;
  int64_t boundary = h.core_time_of_line(start->second + h.offset[p]);
  if (header->second + kHeaderMargin < boundary) return 1;
  if (header->second > boundary + kHeaderMargin) return 0;
  return -1;
}

// Print the report slots and state entry of the first allocations of every port beside the model's
void trace_slots(Harness& h, const std::string& label) {
  static const bool enabled = std::getenv("ELD_TRACE_SLOTS") != nullptr;
  if (!enabled) return;
  for (int p = 0; p < h.params.ports; ++p) {
    uint64_t reports = h.read(port_block(p) + kPregReports, false);
    uint64_t rotation = h.read(port_block(p) + kPregRotation, false);
    std::printf("TRACE slots %s: frame %u word %d port %d REPORTS written %llu discarded %llu, model %llu %llu, "
                "ROTATION 0x%llx\n",
                label.c_str(), h.model.frame(), h.line_position, p, static_cast<unsigned long long>(bits(reports, 31, 0)),
                static_cast<unsigned long long>(bits(reports, 63, 32)),
                static_cast<unsigned long long>(h.model.port[p].reports_written),
                static_cast<unsigned long long>(h.model.port[p].reports_discarded),
                static_cast<unsigned long long>(rotation));
    for (int a = 0; a < 2; ++a) {
      uint32_t entry = 16 * (1024 * p + a);
      uint64_t report = h.read(0x40000 + entry, false);
      uint64_t word0 = h.read(0x60000 + entry, false);
      uint64_t word1 = h.read(0x60000 + entry + 8, false);
      const auto& slot = h.model.slots[p][a];
      const StateEntry& t = h.model.state[p][a];
      ReportSlot r0 = ReportSlot::unpack(static_cast<uint32_t>(report));
      ReportSlot r1 = ReportSlot::unpack(static_cast<uint32_t>(report >> 32));
      std::printf("TRACE slots %s: frame %u word %d port %d allocation %d\n", label.c_str(), h.model.frame(),
                  h.line_position, p, a);
      std::printf("TRACE   design slot0 v%d s%u o%u slot1 v%d s%u o%u state fc %llu ac %llu occ %llu age %llu "
                  "gsince %llu last %llu since %llu\n",
                  r0.valid, r0.stamp, r0.occupancy, r1.valid, r1.stamp, r1.occupancy,
                  static_cast<unsigned long long>(bits(word0, 17, 0)), static_cast<unsigned long long>(bits(word0, 35, 18)),
                  static_cast<unsigned long long>(bits(word0, 57, 36)), static_cast<unsigned long long>(bits(word0, 61, 58)),
                  static_cast<unsigned long long>(bits(word0, 63, 62) | (bits(word1, 19, 0) << 2)),
                  static_cast<unsigned long long>(bits(word1, 35, 20)), static_cast<unsigned long long>(bits(word1, 43, 36)));
      std::printf("TRACE   model  slot0 v%d s%u o%u slot1 v%d s%u o%u state fc %u ac %u occ %u age %u gsince %u last %u "
                  "since %u\n",
                  slot[0].valid, slot[0].stamp, slot[0].occupancy, slot[1].valid, slot[1].stamp, slot[1].occupancy, t.fc,
                  t.ac, t.occ, t.age, t.gsince, t.last, t.since);
    }
  }
}

// Check the frames after a line reset that ended frame cut: the first frame judged at every
// port, then every later one through the records
void check_after_reset(Harness& h, std::map<std::pair<int, uint32_t>, FrameCounts>& counts, uint32_t cut,
                       uint64_t overruns_before, size_t outcomes_from, int& overruns) {
  h.run_until([&] { return h.line_known && h.model.frame_valid() && h.model.frame() == cut + 1; }, 4000,
              "the frame start after the line reset");

  // Read each port's judged bursts before the first frame's and at its next boundary
  std::vector<std::shared_ptr<AxiOp>> count_from(h.params.ports), count_to(h.params.ports);
  std::vector<std::shared_ptr<AxiOp>> classes_from(h.params.ports), classes_to(h.params.ports);
  for (int p = 0; p < h.params.ports; ++p) {
    classes_from[p] = h.queue_read_first(record_reg(p, kRregMisc1));
    count_from[p] = h.queue_read_first(port_block(p) + kPregBurstCount);
  }

  // The tick after a short reset may find the pass running; the design says which
  if (h.model.tick_open()) {
    h.run_core_cycles(200);
    uint64_t overruns_after = bits(h.read(kRegDbaStats, false), 47, 32);
    bool overrun = overruns_after > overruns_before;
    h.model.resolve_tick(overrun);
    overruns += overrun;
    h.note(std::string("the tick after the line reset ") + (overrun ? "was" : "was not") + " an overrun");
  }

  if (std::getenv("ELD_TRACE_SLOTS")) {
    for (int position : {1000, 3000, 12000, 36000}) {
      h.run_until([&] { return h.model.frame() != cut + 1 || h.line_position >= position; }, 2 * kCoreCyclesPerFrame,
                  "a slot trace point");
      if (h.model.frame() == cut + 1) trace_slots(h, "in the frame after the cut");
    }
  }
  for (int p = 0; p < h.params.ports; ++p) {
    h.run_until([&] { return h.model.frame() == cut + 2 && h.line_position > h.offset[p]; }, 2 * kCoreCyclesPerFrame,
                "the boundary after the first frame");
    classes_to[p] = h.queue_read_first(record_reg(p, kRregMisc1));
    count_to[p] = h.queue_read_first(port_block(p) + kPregBurstCount);
  }

  // At lead 0 the first frame's map is built after the reset: a header that came after the
  // frame began at the port makes that frame stale, and the lane discards it unchecked. A
  // header too close to the boundary to tell is decided by the bursts that the port judged, as
  // DBA_STATS decides an overrun.
  h.run_until([&] { return h.model.frame() == cut + 2 && h.line_position >= 4000; }, 2 * kCoreCyclesPerFrame,
              "the frame after the line reset");
  trace_slots(h, "two frames after the cut");
  for (int p = 0; p < h.params.ports; ++p) {
    const int mapped = counts[{p, cut + 1}].bursts;
    const int on_time = static_cast<int>(bits(count_to[p]->result - count_from[p]->result, 31, 0));
    int judged = on_time;
    bool saturated = false;
    for (int lsb = 0; lsb < 40; lsb += 8) {
      int before = static_cast<int>(bits(classes_from[p]->result, lsb + 7, lsb));
      int after = static_cast<int>(bits(classes_to[p]->result, lsb + 7, lsb));
      saturated = saturated || after == 255;
      judged += after - before;
    }
    int in_time = header_in_time(h, p, cut + 1);
    std::string ahead;
    auto header = h.map_header_time[p].find(cut + 1);
    auto start = h.frame_start_time.find(cut + 1);
    if (header != h.map_header_time[p].end() && start != h.frame_start_time.end())
      ahead = ", map header " +
              std::to_string(h.core_time_of_line(start->second + h.offset[p]) - header->second) +
              " core cycles before the boundary";
    h.note(port_frame(p, cut + 1) + ": " + std::to_string(judged) + " bursts judged by BURST_COUNT and MISC1 (" +
           std::to_string(on_time) + " on time) of " + std::to_string(mapped) + " mapped" + ahead);
    if (in_time < 0 && h.model.timeline[p].count(cut + 1)) {
      if (!saturated && (judged == 0 || judged == mapped)) {
        in_time = judged == mapped;
        h.note(port_frame(p, cut + 1) + ": map header within " + std::to_string(kHeaderMargin) +
               " cycles of the boundary, taken as " + (in_time ? "in time" : "stale") + " from BURST_COUNT");
      } else {
        h.model.undecided.push_back(port_frame(p, cut + 1) + ": map header within " + std::to_string(kHeaderMargin) +
                                    " cycles of the boundary, or no map");
      }
    }
    if (in_time == 0) {
      h.note(port_frame(p, cut + 1) + ": map header after the boundary, frame stale");
      h.model.timeline[p].erase(cut + 1);
      h.invariants.frame_unchecked(p, cut + 1);
    } else if (!saturated && judged != mapped) {
      h.fail(port_frame(p, cut + 1) + ", the first after the line reset: the port judged " + std::to_string(judged) +
             " of its " + std::to_string(mapped) + " bursts");
    }
  }
  h.wait_frames(1);
  trace_slots(h, "three frames after the cut");
  h.late_maps_allowed = 0;
  h.wait_frames(h.model.lead() + 2);

  // Every burst of the frames after the release judged, and the design agrees
  h.check_records();
  for (int p = 0; p < h.params.ports; ++p) {
    for (uint32_t f = cut + 1; f <= cut + 3; ++f) {
      int judged = 0, not_on_time = 0;
      for (size_t i = outcomes_from; i < h.model.outcomes.size(); ++i) {
        const BurstOutcome& outcome = h.model.outcomes[i];
        if (outcome.port != p || outcome.frame != f) continue;
        judged++;
        not_on_time += outcome.cls != kOnTime;
      }
      const FrameCounts& mapped = counts[{p, f}];
      h.note(port_frame(p, f) + ": " + std::to_string(mapped.bursts) + " bursts mapped, " + std::to_string(judged) +
             " judged by the model, " + std::to_string(not_on_time) + " not on time");
    }
    uint64_t status = h.read(record_reg(p, kRregStatus), false);
    h.write(record_reg(p, kRregStatus), status);
    h.write(record_reg(p, kRregMisc1), 0);
  }
  h.note(std::to_string(h.beats_compared) + " payload beats compared so far");
}

// One line reset at a position before every port's boundary, then the frames after it
void cut_frame(Harness& h, std::map<std::pair<int, uint32_t>, FrameCounts>& counts, int position,
               int64_t reset_lines, int& cuts, int& overruns) {
  h.wait_line_position(30000);
  uint64_t overruns_before = bits(h.read(kRegDbaStats, false), 47, 32);

  // Poll FRAME from the frame start until the core shows the tick. A frame start still on its
  // way to the core when the input FIFOs are emptied may or may not be seen, and the
  // specification leaves that open, so the reset waits for the tick.
  h.wait_line_position(0);
  const uint32_t cut = h.model.frame();
  int polls = 0;
  while (true) {
    auto op = h.queue_read_first(kRegFrame);
    h.run_until([&] { return op->done; }, 1000, "a FRAME read");
    polls++;
    if (static_cast<uint32_t>(op->result) == cut) break;
  }
  int tick_seen = h.line_position;
  if (h.line_position < position) h.wait_line_position(position);
  for (int p = 0; p < h.params.ports; ++p)
    if (h.line_position >= h.offset[p])
      h.fail("port " + std::to_string(p) + "'s boundary at word " + std::to_string(h.offset[p]) +
             " came before FRAME showed the tick at word " + std::to_string(tick_seen) +
             "; the test did not reach its case");

  // Check that the frame whose boundary the reset takes is full on every port
  for (int p = 0; p < h.params.ports; ++p) {
    FrameCounts full;
    full.bursts = std::min(h.params.onus, kMaxBurstsFrame);
    full.allocs = std::min(h.params.allocs, kMaxAllocsFrame);
    const FrameCounts& seen = counts[{p, cut}];
    if (seen.bursts != full.bursts || seen.allocs != full.allocs)
      h.fail(port_frame(p, cut) + " mapped " + std::to_string(seen.bursts) + " bursts and " +
             std::to_string(seen.allocs) + " allocations, not the full " + std::to_string(full.bursts) +
             " and " + std::to_string(full.allocs) + "; the test did not reach its case");
  }
  h.note("FRAME showed tick " + std::to_string(cut) + " at word " + std::to_string(tick_seen) + " after " +
         std::to_string(polls) + " reads; line reset of " + std::to_string(reset_lines) + " line cycles at word " +
         std::to_string(h.line_position) + ", before port 0's boundary at word " + std::to_string(h.offset[0]));
  size_t outcomes_from = h.model.outcomes.size();
  if (h.model.lead() == 0) h.late_maps_allowed = every_port(h);
  hold_line_reset(h, reset_lines);
  cuts++;
  check_after_reset(h, counts, cut, overruns_before, outcomes_from, overruns);
}

void line_reset_rounds(Harness& h, int lead) {
  int cuts = 0, overruns = 0;
  std::vector<int> offsets(std::begin(kCutOffsets), std::end(kCutOffsets));
  if (const char* only = std::getenv("ELD_LINE_OFFSET")) {
    offsets.assign(1, std::atoi(only));
    h.note("NOTE: only the round at boundary offset " + std::to_string(offsets[0]));
  }
  for (int offset : offsets) {
    h.power_on();
    h.wait_init_done();
    std::map<std::pair<int, uint32_t>, FrameCounts> counts;
    auto count = [&](int p, const MapFrame& map) {
      counts[{p, map.frame}] = {static_cast<int>(map.bursts.size()), static_cast<int>(map.allocs.size())};
    };
    h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) { count(p, map); };
    h.on_late_map = count;

    // Port 0 at the round's offset, later ports a few words after it
    for (int p = 0; p < h.params.ports; ++p) {
      setup_port(h, p, full_frame_setup(h, offset + 7 * p));
      h.map_ready_probability[p] = lead == 0 ? 1.0 : 0.75;
    }
    // Place every reset in the cut frame's quiet window. The input FIFOs are emptied at the
    // reset, so the last words of a burst that the reset cuts may or may not reach the core.
    h.queue_write(kRegQuiet, kCutQuiet);
    h.start_scheduler(every_port(h), lead);
    h.note("boundary offset " + std::to_string(offset) + ", map lead " + std::to_string(lead));
    h.wait_frames(lead + 3);

    // Go on to the next offset after a failure, since each round starts from power-on
    const int failures_before = h.failure_count();
    try {
      cut_frame(h, counts, offset - 1, kMinimumReset, cuts, overruns);
      cut_frame(h, counts, offset / 2, kLongReset, cuts, overruns);
      cut_frame(h, counts, 0, kMinimumReset, cuts, overruns);
      h.finish_traffic();
    } catch (const std::exception& error) {
      h.note(std::string("round stopped: ") + error.what());
    }
    h.on_map = nullptr;
    h.on_late_map = nullptr;
    h.late_maps_allowed = 0;
    const int failures = h.failure_count() - failures_before;
    h.note("boundary offset " + std::to_string(offset) + ": " + (failures ? std::to_string(failures) + " errors" : "passed"));
  }
  std::printf("RESULT line_reset lead %d cuts %d overruns %d beats %llu packets %llu\n", lead, cuts, overruns,
              static_cast<unsigned long long>(h.beats_compared), static_cast<unsigned long long>(h.packets_compared));
}

}  // namespace

static void test_line_reset_short(Harness& h) { line_reset_rounds(h, 2); }

static void test_line_reset_short_lead0(Harness& h) { line_reset_rounds(h, 0); }

// Read sampled entries of both SLA banks against the model. Only host writes and commits
// change them, so they can be compared while traffic runs.
static void compare_sla_banks(Harness& h, int samples) {
  for (int i = 0; i < samples; ++i) {
    int p = h.rng() % h.params.ports, a = h.rng() % h.params.allocs;
    uint32_t index = p * kAllocStride + a;
    for (uint32_t base : {kTblSlaShadow, kTblSlaActive}) {
      h.queue_read(base + 16 * index);
      h.queue_read(base + 16 * index + 8);
    }
  }
  h.drain_axi();
  h.note("compared " + std::to_string(samples) + " entries of both SLA banks");
}

// Scrubber at its shortest interval under traffic, SLA commits, host reads and table fault
// injection. Injection flips bits only in a pass-1 read, so the scrubber meets no stored error
// and must leave records, tables, maps and payload as the model gives them.
static void test_scrub_traffic(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = std::min(h.params.onus, 64);
  setup.allocs = h.params.allocs;
  setup.load = 0.9;
  setup.poll = 2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);

  // Enable the scrubber with an interval below the limit, then at the limit
  h.write(kRegScrub, 1);
  h.read(kRegScrub);
  h.start_scheduler(every_port(h), 1);
  h.wait_frames(3);
  h.write(kRegScrub, 1 | (5u << 16));
  h.read(kRegScrub);
  h.note("scrubber enabled at an interval of 5 cycles");

  // Inject into each table while the scrubber walks it
  for (int table = 0; table < 4; ++table)
    for (int kind = 1; kind <= 2; ++kind) {
      h.wait_line_position(36000);
      h.note("injecting kind " + std::to_string(kind) + " into table record " + std::to_string(8 + table));
      h.write(record_reg(8 + table, kRregPfgcdn), 40 + h.rng() % 200);
      h.write(record_reg(8 + table, kRregPfgctl), 1 | (kind << 1));
      h.wait_frames(2);
      h.check_records();
    }

  // Change and commit SLA entries while the scrubber reads both banks
  for (int round = 0; round < 2; ++round) {
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = round; a < h.params.allocs; a += 5) {
        SlaEntry& s = h.onus.allocs[p][a].sla;
        s.fixed = h.rng() % 80;
        s.assured = h.rng() % 160;
        s.enable = h.rng() % 6 != 0;
        h.queue_write(sla_addr(p, a), s.word0());
        h.queue_write(sla_addr(p, a) + 8, s.word1());
      }
    h.drain_axi();
    h.write(kRegCommit, every_port(h));
    h.wait_frames(2);
    compare_sla_banks(h, 128);
  }
  h.wait_frames(2);
  h.check_records();
  h.read(kRegScrub);
  h.finish_traffic();
  h.check_tables(0);
  std::printf("RESULT scrub_traffic maps %llu packets %llu beats %llu\n",
              static_cast<unsigned long long>(h.maps_compared), static_cast<unsigned long long>(h.packets_compared),
              static_cast<unsigned long long>(h.beats_compared));
}

void register_line_tests(std::map<std::string, TestFunction>& tests) {
  tests["line_reset_short"] = test_line_reset_short;
  tests["line_reset_short_lead0"] = test_line_reset_short_lead0;
  tests["scrub_traffic"] = test_scrub_traffic;
}

}  // namespace eld
