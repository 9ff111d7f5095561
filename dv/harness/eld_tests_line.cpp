// Line resets before a port boundary, and the scrubber under traffic

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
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

// Boundary offsets of the walk rounds: the next boundary at the release, a word after it and
// 16 words after it
const int kWalkOffsets[] = {0, 1, 16};

// Payload words kept between the cut and the cut allocation's report words or next allocation
constexpr int kWalkMargin = 8;

// Line words before a line reset whose samples may be emptied with the input FIFOs
constexpr int kFallWords = 4;

// Frames that a walk cut waits for one that holds the whole burst
constexpr int kWalkTries = 8;

// Line position in the quiet end of a frame, after every report of it has been taken
constexpr int kWalkReadPosition = 38400;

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
  bool stale = false;
  bool late = false;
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
                  "gsince %llu g0 %llu since %llu\n",
                  r0.valid, r0.stamp, r0.occupancy, r1.valid, r1.stamp, r1.occupancy,
                  static_cast<unsigned long long>(bits(word0, 17, 0)), static_cast<unsigned long long>(bits(word0, 35, 18)),
                  static_cast<unsigned long long>(bits(word0, 57, 36)), static_cast<unsigned long long>(bits(word0, 61, 58)),
                  static_cast<unsigned long long>(bits(word0, 63, 62) | (bits(word1, 19, 0) << 2)),
                  static_cast<unsigned long long>(bits(word1, 35, 20)), static_cast<unsigned long long>(bits(word1, 43, 36)));
      std::printf("TRACE   model  slot0 v%d s%u o%u slot1 v%d s%u o%u state fc %u ac %u occ %u age %u gsince %u g0 %u "
                  "since %u\n",
                  slot[0].valid, slot[0].stamp, slot[0].occupancy, slot[1].valid, slot[1].stamp, slot[1].occupancy, t.fc,
                  t.ac, t.occ, t.age, t.gsince, t.g[0], t.since);
    }
  }
}

// Check the frames after a line reset that ended frame cut: the first frame judged at every
// port, then every later one through the records
void check_after_reset(Harness& h, std::map<std::pair<int, uint32_t>, FrameCounts>& counts, uint32_t cut,
                       uint64_t overruns_before, size_t outcomes_from, int& overruns,
                       const std::function<void()>& at_first_frame_end = nullptr) {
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
  if (at_first_frame_end) {
    h.run_until([&] { return h.model.frame() != cut + 1 || h.line_position >= kWalkReadPosition; },
                2 * kCoreCyclesPerFrame, "the end of the first frame after the line reset");
    if (h.model.frame() != cut + 1) h.fail("the first frame after the line reset ended before its counters were read");
    at_first_frame_end();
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
      counts[{p, cut + 1}].stale = true;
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

  // The next tick may find the pass running, whose maps then leave after the next frame's hook,
  // so the maps are compared as they come until the checks after the reset end
  h.late_maps_allowed = every_port(h);
  hold_line_reset(h, reset_lines);
  cuts++;
  check_after_reset(h, counts, cut, overruns_before, outcomes_from, overruns);
}

// Allocations of the walk's burst: every allocation of the set, up to the map's limit
int walk_allocs(const Harness& h) { return std::min(h.params.allocs, kMaxAllocsFrame); }

// One ONU holding every allocation, each granted its fixed and assured words every frame, with the
// same framing on every port so that one reset cuts the same allocation at each. Above 256
// allocations the grants are smaller, because assured credit that builds up after a cut would
// otherwise push allocations out of the frame.
PortSetup walk_setup(const Harness& h, int offset) {
  PortSetup setup;
  setup.onus = 1;
  setup.offset = offset;
  const bool large = walk_allocs(h) > 256;
  for (int a = 0; a < walk_allocs(h); ++a) {
    AllocSetup alloc;
    alloc.fixed = large ? 32 : 40;
    alloc.assured = large ? 16 : 24;
    alloc.nonassured = 0;
    alloc.max = 64;
    alloc.weight = 0;
    alloc.poll = 4;
    alloc.be = false;
    alloc.rate = 80.0;
    alloc.onu = 0;
    setup.allocations.push_back(alloc);
  }
  return setup;
}

// Packet of an allocation whose payload ended after count words, as the specification closes it
std::vector<Beat> closed_packet(const std::vector<uint32_t>& words, int count, int tid, int port) {
  std::vector<Beat> packet;
  if (count == 0) return packet;
  Beat beat;
  int lane = 0;
  for (int k = 0; k < count; ++k) {
    beat.data[lane++] = words[k];
    if (lane == 8) {
      beat.keep = 0xFFFFFFFFu;
      beat.tid = tid;
      beat.dest = port;
      packet.push_back(beat);
      beat = Beat();
      lane = 0;
    }
  }
  if (lane == 0) {
    beat.data[0] = 0;
    lane = 1;
  }
  beat.keep = (1u << (4 * lane)) - 1;
  beat.user = 0xFF;
  beat.last = true;
  beat.tid = tid;
  beat.dest = port;
  packet.push_back(beat);
  return packet;
}

bool same_beat(const Beat& a, const Beat& b) {
  if (a.keep != b.keep || a.last != b.last || a.tid != b.tid || a.user != b.user) return false;
  for (int i = 0; i < __builtin_popcount(a.keep) / 4; ++i)
    if (a.data[i] != b.data[i]) return false;
  return true;
}

// Words of an allocation's payload whose closed packet is the given one, or -1
int packet_words(const std::vector<Beat>& packet, const std::vector<uint32_t>& words, int tid, int port) {
  for (int count = static_cast<int>(words.size()); count > 0; --count) {
    std::vector<Beat> expected = closed_packet(words, count, tid, port);
    if (expected.size() != packet.size()) continue;
    bool equal = true;
    for (size_t i = 0; i < packet.size() && equal; ++i) equal = same_beat(packet[i], expected[i]);
    if (equal) return count;
  }
  return -1;
}

// The cut allocation of one port: its payload as sent and the words received before the line fell
struct CutAllocation {
  int tid = 0;
  int received = 0;
  std::vector<uint32_t> words;
  size_t beats_from = 0;
};

// Take the design's packet of the cut allocation. The samples of the last line words before the
// fall may be emptied with the input FIFOs, so the design's packet must be the model's cut short
// by at most those words, as the model's cut packet gives, and the model then expects that packet.
int settle_cut_packet(Harness& h, int p, uint32_t frame, const CutAllocation& cut) {
  auto& seen = h.dut_beats[p];
  auto closing = [&]() -> size_t {
    for (size_t i = cut.beats_from; i < seen.size(); ++i)
      if (seen[i].beat.tid == cut.tid && seen[i].beat.last) return i + 1;
    return 0;
  };
  h.run_until([&] { return closing() != 0; }, 8000, "the cut allocation's last beat");
  const size_t end = closing();
  std::vector<Beat> design;
  for (size_t i = cut.beats_from; i < end; ++i)
    if (seen[i].beat.tid == cut.tid) design.push_back(seen[i].beat);

  auto& want = h.model.expected_beats[p];
  size_t model_end = want.size(), model_begin = model_end;
  while (model_begin > 0 && want[model_begin - 1].tid == cut.tid) model_begin--;
  std::vector<Beat> model(want.begin() + model_begin, want.begin() + model_end);

  const int design_words = packet_words(design, cut.words, cut.tid, p);
  const int model_words = packet_words(model, cut.words, cut.tid, p);
  const std::string which = "port " + std::to_string(p) + " cut allocation " + std::to_string(cut.tid);
  auto& listed = h.model.cut_packets;
  auto entry = std::find_if(listed.begin(), listed.end(), [&](const CutPacket& packet) {
    return packet.port == p && packet.frame == frame && packet.tid == cut.tid;
  });
  if (entry == listed.end()) {
    h.fail(which + ": the model lists no cut packet for it");
    return 0;
  }
  const CutPacket bounds = *entry;
  listed.erase(entry);
  if (bounds.words != cut.received || bounds.words - bounds.least != kFallWords) {
    h.fail(which + ": the model's cut packet holds " + std::to_string(bounds.least) + " to " +
           std::to_string(bounds.words) + " words, not up to the " + std::to_string(cut.received) +
           " sent before the line fell less the last " + std::to_string(kFallWords));
    return 0;
  }
  if (model_words != cut.received) {
    h.fail(which + ": the model's packet holds " + std::to_string(model_words) + " words, not the " +
           std::to_string(cut.received) + " sent before the line fell");
    return 0;
  }
  if (design_words < 0) {
    h.fail(which + ": the design's packet of " + std::to_string(design.size()) +
           " beats is not the payload closed early");
    return 0;
  }
  const int lost = model_words - design_words;
  if (design_words < bounds.least || design_words > bounds.words) {
    h.fail(which + ": the design forwarded " + std::to_string(design_words) + " words where " +
           std::to_string(model_words) + " came before the line fell, of which the last " +
           std::to_string(bounds.words - bounds.least) + " may be lost");
    return 0;
  }
  if (lost > 0) {
    std::vector<Beat> expected = closed_packet(cut.words, design_words, cut.tid, p);
    want.erase(want.begin() + model_begin, want.begin() + model_end);
    want.insert(want.begin() + model_begin, expected.begin(), expected.end());
  }
  h.note(which + ": " + std::to_string(design_words) + " of " + std::to_string(model_words) +
         " payload words received before the line fell were forwarded");
  return lost;
}

struct WalkTotals {
  int cuts = 0;
  int overruns = 0;
  int lost_words = 0;
  int reports = 0;
};

// Read a register of every port ahead of any other host access
std::vector<uint64_t> read_every_port(Harness& h, uint32_t offset) {
  std::vector<uint64_t> values(h.params.ports);
  for (int p = 0; p < h.params.ports; ++p) {
    auto op = h.queue_read_first(port_block(p) + offset);
    h.run_until([&] { return op->done; }, 1000, "a port register read");
    values[p] = op->result;
  }
  return values;
}

// One line reset of the minimum length that cuts the long burst's walk inside the payload of
// allocation index, then the frames after it
void walk_cut(Harness& h, std::map<std::pair<int, uint32_t>, FrameCounts>& counts,
              std::map<std::pair<int, uint32_t>, MapFrame>& maps, int index, WalkTotals& totals) {
  // Read the counters in the quiet end of the frame before the cut one. Credit built up while
  // reports were missing can defer allocations for a few frames, so the cut waits for a frame
  // that holds the whole burst on every port.
  int max_offset = 0;
  for (int p = 0; p < h.params.ports; ++p) max_offset = std::max(max_offset, h.offset[p]);
  uint32_t cut = 0;
  uint64_t overruns_before = 0;
  std::vector<uint64_t> reports_before, payload_before;
  for (int tries = 0;; ++tries) {
    h.wait_line_position(kWalkReadPosition);
    cut = h.model.frame() + 1;
    auto stats_op = h.queue_read_first(kRegDbaStats);
    h.run_until([&] { return stats_op->done; }, 1000, "a DBA_STATS read");
    overruns_before = bits(stats_op->result, 47, 32);
    reports_before = read_every_port(h, kPregReports);
    payload_before = read_every_port(h, kPregPayload);
    h.wait_line_position(max_offset + 1);
    if (h.model.frame() != cut) h.fail("the frame to cut did not follow the counter reads");
    bool whole = true;
    for (int p = 0; p < h.params.ports; ++p) {
      auto map = maps.find({p, cut});
      whole = whole && map != maps.end() && map->second.bursts.size() == 1 &&
              map->second.bursts[0].num_allocs == walk_allocs(h);
    }
    if (whole || tries == kWalkTries) break;
    h.note("frame " + std::to_string(cut) + " does not hold the whole burst on every port; the cut waits a frame");
  }

  // Find the cut allocation's payload on every port
  int64_t low = 0, high = kFrameWords;
  std::vector<CutAllocation> cut_allocs(h.params.ports);
  std::vector<int> payload_start(h.params.ports);
  for (int p = 0; p < h.params.ports; ++p) {
    auto map = maps.find({p, cut});
    auto plan = h.plans.find({p, cut});
    if (map == maps.end() || plan == h.plans.end() || map->second.bursts.size() != 1 ||
        map->second.bursts[0].num_allocs != walk_allocs(h)) {
      std::string seen = map == maps.end() ? "no map"
                                           : std::to_string(map->second.bursts.size()) + " bursts and " +
                                                 std::to_string(map->second.allocs.size()) + " allocations";
      if (plan == h.plans.end()) seen += ", no plan for the ONUs";
      h.fail(port_frame(p, cut) + " is not one burst of " + std::to_string(walk_allocs(h)) + " allocations (" +
             seen + " at word " + std::to_string(h.line_position) + "); the test did not reach its case");
      throw std::runtime_error("walk");
    }
    const MapBurst& burst = map->second.bursts[0];
    const int x = burst.delimiter_pos();
    int d = 0;
    bool found = false;
    for (int q = std::max(0, x - 32); q <= x + 32 && !found; ++q)
      if (plan->second[q].delim) {
        d = q - x;
        found = true;
      }
    if (!found) {
      h.fail(port_frame(p, cut) + ": the ONU sends no delimiter; the test did not reach its case");
      throw std::runtime_error("walk");
    }
    const MapAlloc& alloc = map->second.allocs[burst.first_alloc + index];
    payload_start[p] = alloc.start + 2 + d;
    low = std::max<int64_t>(low, h.offset[p] + payload_start[p]);
    high = std::min<int64_t>(high, h.offset[p] + payload_start[p] + alloc.len);
    cut_allocs[p].tid = p * kAllocStride + alloc.alloc;
    for (int k = 0; k < alloc.len; ++k) cut_allocs[p].words.push_back(plan->second[payload_start[p] + k].data);
  }
  const int position = static_cast<int>((low + high) / 2);
  const int margin = static_cast<int>(std::min(position - low, high - position));
  if (margin < kWalkMargin || position <= h.line_position) {
    h.fail("the cut allocation's payload leaves a margin of " + std::to_string(margin) +
           " words on some port; the test did not reach its case");
    throw std::runtime_error("walk");
  }
  for (int p = 0; p < h.params.ports; ++p) cut_allocs[p].received = position - h.offset[p] - payload_start[p];

  // Hold the payload comparison until the cut packets are settled, and find each cut packet
  // after the beats already taken, which hold the allocation's packet of the frame before
  h.relaxed_payload = true;
  for (int p = 0; p < h.params.ports; ++p) cut_allocs[p].beats_from = h.dut_beats[p].size();

  // Cut the walk
  h.wait_line_position(position);
  h.note("line reset of " + std::to_string(kMinimumReset) + " line cycles at word " + std::to_string(position) +
         " of frame " + std::to_string(cut) + ", inside allocation " + std::to_string(index) + " of " +
         std::to_string(walk_allocs(h)) + " of the burst (payload word " + std::to_string(cut_allocs[0].received) +
         " of " + std::to_string(cut_allocs[0].words.size()) + " on port 0), margin " + std::to_string(margin) +
         " words");
  const size_t outcomes_from = h.model.outcomes.size();

  // The next tick may find the pass running, whose maps then leave after the next frame's hook,
  // so the maps are compared as they come until the checks after the reset end
  h.late_maps_allowed = every_port(h);

  // A cut packet is closed when its lane closes the cut burst, so the burst's class is counted
  // before the next frame's first reads, which follow at once. The model lists each cut packet,
  // whose length the last words before the reset decide, for the test to settle.
  h.model.settle_cut_packets = true;
  hold_line_reset(h, kMinimumReset);
  h.model.settle_cut_packets = false;
  totals.cuts++;
  for (int p = 0; p < h.params.ports; ++p) totals.lost_words += settle_cut_packet(h, p, cut, cut_allocs[p]);
  if (!h.model.cut_packets.empty()) h.fail("the model lists a cut packet of no port's cut allocation");
  h.model.cut_packets.clear();
  h.relaxed_payload = false;

  // Only the allocations before the cut report. The first frame after it is the one that the
  // reset starts, so ingest discards its reports, every one of them unless the frame was stale.
  // Every payload of both is forwarded, the cut one closed early.
  std::vector<uint64_t> reports_after, payload_after;
  auto first_frame_end = [&] {
    reports_after = read_every_port(h, kPregReports);
    payload_after = read_every_port(h, kPregPayload);
  };
  check_after_reset(h, counts, cut, overruns_before, outcomes_from, totals.overruns, first_frame_end);
  for (int p = 0; p < static_cast<int>(reports_after.size()); ++p) {
    const FrameCounts& next = counts[{p, cut + 1}];
    const int next_allocs = next.stale || next.late ? 0 : next.allocs;
    const uint64_t written = bits(reports_after[p] - reports_before[p], 31, 0);
    const uint64_t discarded = bits(reports_after[p], 63, 32) - bits(reports_before[p], 63, 32);
    const uint64_t sent = bits(payload_after[p] - payload_before[p], 31, 0);
    const uint64_t closed = bits(payload_after[p], 63, 32) - bits(payload_before[p], 63, 32);
    const uint64_t want_written = index + 1;
    const uint64_t want_discarded = next_allocs;
    const uint64_t want_sent = index + next_allocs;
    h.note(port_frame(p, cut) + " and the next: REPORTS written " + std::to_string(written) + " discarded " +
           std::to_string(discarded) + ", PAYLOAD sent " + std::to_string(sent) + " closed " + std::to_string(closed) +
           "; expected " + std::to_string(want_written) + ", " + std::to_string(want_discarded) + ", " +
           std::to_string(want_sent) + " and 1");
    totals.reports += static_cast<int>(written);
    if (written != want_written || discarded != want_discarded)
      h.fail(port_frame(p, cut) + ", walk cut at allocation " + std::to_string(index) + ": REPORTS rose by " +
             std::to_string(written) + " written and " + std::to_string(discarded) +
             " discarded over it and the next frame, where " + std::to_string(index + 1) +
             " allocations reported before the line fell and the next frame, which the reset starts, holds " +
             std::to_string(next_allocs) + " reports to discard" +
             (next.late ? " (its map came late and reached no ONU)" : ""));
    if (sent != want_sent || closed != 1)
      h.fail(port_frame(p, cut) + ", walk cut at allocation " + std::to_string(index) + ": PAYLOAD rose by " +
             std::to_string(sent) + " sent and " + std::to_string(closed) + " closed, where " +
             std::to_string(want_sent) + " and 1 were due");
  }
  if (reports_after.empty()) h.fail("the counters of the first frame after the line reset were not read");

  // Forget maps that no check reads any more
  for (auto it = maps.begin(); it != maps.end();)
    it = it->first.second + 2 < cut ? maps.erase(it) : std::next(it);
}

void line_reset_walk_round(Harness& h, int lead, WalkTotals& totals) {
  h.power_on();
  h.wait_init_done();
  std::map<std::pair<int, uint32_t>, FrameCounts> counts;
  std::map<std::pair<int, uint32_t>, MapFrame> maps;
  auto keep = [&](int p, const MapFrame& map) {
    counts[{p, map.frame}] = {static_cast<int>(map.bursts.size()), static_cast<int>(map.allocs.size())};
    maps[{p, map.frame}] = map;
  };
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) { keep(p, map); };

  // A map completed after its frame began reaches no ONU, so its burst sends nothing. Only at lead
  // 0, where the pass that the reset found running builds the next frame's map, may one come late.
  h.on_late_map = [&](int p, const MapFrame& map) {
    keep(p, map);
    counts[{p, map.frame}].late = true;
    if (h.model.lead() > 0) h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
                                   " completed after its frame began");
  };

  // Give ONU 0 of every port the same framing, so that the ports' maps agree
  std::string offsets;
  for (int p = 0; p < h.params.ports; ++p) {
    const int offset = kWalkOffsets[(lead + p) % 3];
    setup_port(h, p, walk_setup(h, offset));
    OnuState& onu = h.onus.onus[p][0];
    onu.pre = 8;
    onu.delim = 1;
    OnuEntry entry;
    entry.eqd = onu.eqd;
    entry.pre = onu.pre;
    entry.delim = onu.delim;
    entry.active = true;
    h.queue_write(onu_addr(p, 0), entry.pack());
    h.map_ready_probability[p] = lead == 0 ? 1.0 : 0.75;
    offsets += (p ? ", " : "") + std::to_string(offset);
  }
  // End every burst early enough for the counters to be read in the quiet end of the frame, when
  // early frames grant the credit that built up before the first reports
  h.queue_write(kRegQuiet, kCutQuiet);
  h.start_scheduler(every_port(h), lead);
  h.note("map lead " + std::to_string(lead) + ", port offsets " + offsets + ", one burst of " +
         std::to_string(walk_allocs(h)) + " allocations a port");
  h.wait_frames(lead + 4);

  const int failures_before = h.failure_count();
  try {
    for (int index : {0, 2, walk_allocs(h) - 4}) walk_cut(h, counts, maps, index, totals);
    h.finish_traffic();
  } catch (const std::exception& error) {
    h.note(std::string("round stopped: ") + error.what());
  }
  h.relaxed_payload = false;
  h.on_map = nullptr;
  h.on_late_map = nullptr;
  h.late_maps_allowed = 0;
  const int failures = h.failure_count() - failures_before;
  h.note("map lead " + std::to_string(lead) + ": " + (failures ? std::to_string(failures) + " errors" : "passed"));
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
    h.on_late_map = [&](int p, const MapFrame& map) {
      count(p, map);
      if (lead > 0)
        h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
               " completed after its frame began");
    };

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

// A line reset of the minimum length that cuts the walk of a burst of every allocation at its
// first, third and a late allocation, with the next boundary at the release, a word after it and
// 16 words after it, at every map lead
static void test_line_reset_walk(Harness& h) {
  WalkTotals totals;
  std::vector<int> leads = {0, 1, 2};
  if (const char* only = std::getenv("ELD_WALK_LEAD")) {
    leads.assign(1, std::atoi(only));
    h.note("NOTE: only the round at map lead " + std::to_string(leads[0]));
  }
  for (int lead : leads) line_reset_walk_round(h, lead, totals);
  std::printf("RESULT line_reset_walk allocations %d cuts %d overruns %d words lost %d reports %d beats %llu packets %llu\n",
              walk_allocs(h), totals.cuts, totals.overruns, totals.lost_words, totals.reports,
              static_cast<unsigned long long>(h.beats_compared), static_cast<unsigned long long>(h.packets_compared));
}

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
  tests["line_reset_walk"] = test_line_reset_walk;
  tests["scrub_traffic"] = test_scrub_traffic;
}

}  // namespace eld
