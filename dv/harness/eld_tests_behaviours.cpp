// Tests for FEC-corrected codewords, a rogue laser that stays on and a held map stream

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "eld_harness.h"

#include "Veld_top.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

uint32_t all_ports(const Harness& h) { return (1u << h.params.ports) - 1; }

// Read a port record's STATUS and write it back, which clears what was read
uint64_t clear_record(Harness& h, int n) {
  uint64_t status = h.read(record_reg(n, kRregStatus), false);
  h.write(record_reg(n, kRregStatus), status);
  return status;
}

// Wait until port frame `frame` has been supervised by both the design and the model
void wait_supervised(Harness& h, uint32_t frame, int position = 4400) {
  h.run_until([&] { return static_cast<int32_t>(h.model.frame() - (frame + 1)) >= 0 && h.line_position >= position; },
              4 * kCoreCyclesPerFrame, "supervision of the frame");
}

std::string hex(uint64_t value) { return hex64(value); }

}  // namespace

// Codewords with a nonzero corrected count: record address, CE counter, its wrap and FHI
static void test_fec_corrected(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = 64;
  setup.load = 0.9;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(3);
  h.check_records();

  // Corrected codewords to plant per port and map frame, and the addresses they must give
  std::map<std::pair<int, uint32_t>, int> plant;
  std::vector<std::vector<uint64_t>> planted(kMaxPorts);
  h.before_plan = [&](int p, const MapFrame& map) {
    auto found = plant.find({p, map.frame});
    if (found == plant.end()) return;
    std::vector<size_t> order(map.bursts.size());
    for (size_t b = 0; b < order.size(); ++b) order[b] = b;
    std::shuffle(order.begin(), order.end(), h.rng);
    int wanted = found->second;
    for (size_t b : order) {
      if (wanted == 0) break;
      const MapBurst& burst = map.bursts[b];
      const int first = burst.delimiter_pos() + 1;
      const int words = map.burst_end(b) - first;
      const int codewords = (words + kCodewordWords - 1) / kCodewordWords;
      FaultRequest request;
      request.kind = kFaultCorrected;
      request.amount = static_cast<int>(h.rng() % codewords);
      h.onus.faults[{p, map.frame}][burst.onu] = request;
      const int position = first + kCodewordWords * request.amount;
      planted[p].push_back((static_cast<uint64_t>(map.frame & 0xFFFF) << 48) |
                           (static_cast<uint64_t>(position) << 32) |
                           static_cast<uint64_t>(p * kOnuStride + burst.onu));
      wanted--;
    }
    if (wanted) h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
                       " has too few bursts for the planned codewords");
    plant.erase(found);
  };

  // Plant `count` corrected codewords on every port in one frame and wait for its supervision
  auto round = [&](int count) {
    h.wait_line_position(36000);
    const uint32_t frame = h.model.frame() + 2;
    for (int p = 0; p < h.params.ports; ++p) {
      plant[{p, frame}] = count;
      planted[p].clear();
    }
    wait_supervised(h, frame);
    return frame;
  };

  // The only errors of the round must be the planted codewords
  auto model_events = [&](size_t from, int p, std::vector<uint64_t>& addresses) {
    int others = 0;
    for (size_t i = from; i < h.model.event_log.size(); ++i) {
      const ErrorEvent& event = h.model.event_log[i];
      if (event.record != p) continue;
      if (event.code == kCodeFecCorrected && event.severity == kSevCe)
        addresses.push_back(event.addr);
      else
        others++;
    }
    std::sort(addresses.begin(), addresses.end());
    return others;
  };

  // Each codeword alone: CE, FEC_CORRECTED, its address, one count
  h.note("one corrected codeword per port and frame: record and address");
  int addresses_checked = 0;
  for (int r = 0; r < 4; ++r) {
    std::vector<uint64_t> misc_before(h.params.ports);
    for (int p = 0; p < h.params.ports; ++p) misc_before[p] = h.read(record_reg(p, kRregMisc0), false);
    size_t events_from = h.model.event_log.size();
    uint32_t frame = round(1);
    for (int p = 0; p < h.params.ports; ++p) {
      std::vector<uint64_t> modelled;
      int others = model_events(events_from, p, modelled);
      std::vector<uint64_t> expected = planted[p];
      std::sort(expected.begin(), expected.end());
      if (others) h.fail("port " + std::to_string(p) + " frame " + std::to_string(frame) + ": " +
                         std::to_string(others) + " other errors in a round meant to be clean");
      if (modelled != expected)
        h.fail("port " + std::to_string(p) + " frame " + std::to_string(frame) + ": the model recorded " +
               std::to_string(modelled.size()) + " corrected codewords, " + std::to_string(expected.size()) +
               " planted" + (modelled.size() == 1 && expected.size() == 1
                                 ? ", address " + hex(modelled[0]) + " against " + hex(expected[0])
                                 : std::string()));
      uint64_t status = h.read(record_reg(p, kRregStatus), false);
      uint64_t addr = h.read(record_reg(p, kRregAddr), false);
      uint64_t misc = h.read(record_reg(p, kRregMisc0), false);
      uint64_t want_flags = kStV | kStAv | kStMv | kStCe;
      uint64_t flag_mask = want_flags | kStOf | kStUe | kStDe | kStCi;
      uint64_t counted = (bits(misc, 39, 32) - bits(misc_before[p], 39, 32)) & 0xFF;
      if ((status & flag_mask) != want_flags || bits(status, 15, 8) != kCodeFecCorrected ||
          bits(status, 7, 0) != kSerrPort)
        h.fail("port " + std::to_string(p) + " record STATUS " + hex(status) +
               " after one corrected codeword, expected V, CE, FEC_CORRECTED from a port");
      if (expected.size() == 1 && addr != expected[0])
        h.fail("port " + std::to_string(p) + " record ADDR " + hex(addr) + ", expected " + hex(expected[0]) +
               " (frame, codeword position, global ONU)");
      if (counted != 1)
        h.fail("port " + std::to_string(p) + " CE counter moved by " + std::to_string(counted) +
               " for one corrected codeword");
      addresses_checked++;
    }
    h.check_records();
    for (int p = 0; p < h.params.ports; ++p) clear_record(h, p);
  }

  // Counter wrap: 250 plus 5 reaches 255 with no overflow, one more wraps and sets OFO
  h.note("CE counter from 250 to 255, then the wrap to 0");
  for (int p = 0; p < h.params.ports; ++p) h.write(record_reg(p, kRregMisc0), 250ull << 32);
  h.read(kRegIrq);
  round(5);
  for (int p = 0; p < h.params.ports; ++p) {
    uint64_t misc = h.read(record_reg(p, kRregMisc0), false);
    if (bits(misc, 39, 32) != 255 || (misc & (1ull << 47)))
      h.fail("port " + std::to_string(p) + " MISC0 " + hex(misc) + " after 5 codewords from 250, expected 255 and no OFO");
  }
  h.check_records();
  if (h.top()->irq_fhi) h.fail("irq_fhi high with every CE counter at 255 and no overflow");
  bool fhi_before = h.top()->irq_fhi;
  uint32_t wrap_frame = round(1);
  for (int p = 0; p < h.params.ports; ++p) {
    uint64_t misc = h.read(record_reg(p, kRregMisc0), false);
    if (bits(misc, 39, 32) != 0 || !(misc & (1ull << 47)))
      h.fail("port " + std::to_string(p) + " MISC0 " + hex(misc) + " after the wrap in frame " +
             std::to_string(wrap_frame) + ", expected 0 with OFO");
  }
  h.check_records();
  h.read(kRegIrq);
  if (fhi_before || !h.top()->irq_fhi) h.fail("irq_fhi did not rise with the CE counter's wrap and CTLR.CFI set");

  // FHI follows OFO and CFI record by record
  h.note("irq_fhi against CTLR.CFI and OFO");
  const int last = h.params.ports - 1;
  for (int p = 0; p < h.params.ports; ++p) h.write(record_reg(p, kRregCtlr), 0x30D & ~(1ull << 8));
  h.run_core_cycles(10);
  h.read(kRegIrq);
  if (h.top()->irq_fhi) h.fail("irq_fhi high with OFO set and CFI clear on every record");
  h.write(record_reg(last, kRregCtlr), 0x30D);
  h.run_core_cycles(10);
  h.read(kRegIrq);
  if (!h.top()->irq_fhi) h.fail("irq_fhi low with OFO and CFI set on port " + std::to_string(last));
  h.write(record_reg(last, kRregMisc0), 0);
  h.run_core_cycles(10);
  h.read(kRegIrq);
  if (h.top()->irq_fhi) h.fail("irq_fhi high after OFO was cleared on the only record with CFI set");
  for (int p = 0; p < h.params.ports; ++p) h.write(record_reg(p, kRregCtlr), 0x30D);
  h.run_core_cycles(10);
  h.read(kRegIrq);
  if (h.params.ports > 1 && !h.top()->irq_fhi) h.fail("irq_fhi low with OFO set again under CFI");
  for (int p = 0; p < h.params.ports; ++p) h.write(record_reg(p, kRregMisc0), 0);
  h.run_core_cycles(10);
  h.read(kRegIrq);
  if (h.top()->irq_fhi) h.fail("irq_fhi high with every OFO cleared");
  h.check_records();
  for (int p = 0; p < h.params.ports; ++p) clear_record(h, p);

  // Many corrected codewords, port 0 with recording off: every one counted all the same
  h.note("corrected codewords at random, port 0 with CTLR.ED clear");
  h.write(record_reg(0, kRregCtlr), 0x30D & ~1ull);
  std::vector<uint64_t> misc_before(h.params.ports), planted_before(h.params.ports);
  for (int p = 0; p < h.params.ports; ++p) {
    misc_before[p] = h.read(record_reg(p, kRregMisc0), false);
    planted_before[p] = h.onus.codewords_corrected[p];
  }
  h.wait_line_position(36000);
  h.onus.corrected_rate = 0.3;
  h.wait_frames(3);
  h.wait_line_position(36000);
  h.onus.corrected_rate = 0.0;
  const uint32_t last_planned = h.model.frame() + 1;
  wait_supervised(h, last_planned);
  uint64_t total = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    uint64_t planted_now = h.onus.codewords_corrected[p] - planted_before[p];
    uint64_t misc = h.read(record_reg(p, kRregMisc0), false);
    uint64_t counted = (bits(misc, 39, 32) - bits(misc_before[p], 39, 32)) & 0xFF;
    bool wrapped = bits(misc_before[p], 39, 32) + planted_now > 255;
    total += planted_now;
    h.note("port " + std::to_string(p) + ": " + std::to_string(planted_now) + " corrected codewords, MISC0 " +
           hex(misc));
    if (counted != (planted_now & 0xFF))
      h.fail("port " + std::to_string(p) + " CE counter moved by " + std::to_string(counted) + " for " +
             std::to_string(planted_now) + " corrected codewords (modulo 256)");
    if (wrapped != bool(misc & (1ull << 47)))
      h.fail("port " + std::to_string(p) + " OFO " + std::to_string(bool(misc & (1ull << 47))) +
             " after the counter " + (wrapped ? "wrapped" : "did not wrap"));
  }
  uint64_t status0 = h.read(record_reg(0, kRregStatus), false);
  if (status0 & kStV) h.fail("port 0 record holds " + hex(status0) + " with CTLR.ED clear");
  h.check_records();
  h.write(record_reg(0, kRregCtlr), 0x30D);

  h.before_plan = nullptr;
  h.finish_traffic();
  std::printf("RESULT fec_corrected addresses_checked %d codewords_at_random %llu\n", addresses_checked,
              static_cast<unsigned long long>(total));
  if (total == 0) h.fail("no corrected codeword was sent at random");
}

// A laser that stays on across several frames, at rogue_count 1 and 2, then stops
static void test_rogue_stays_on(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 32;
  setup.allocs = 64;
  setup.load = 1.5;
  setup.nonassured = 2000;
  setup.max = 4000;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(3);
  h.check_records();
  clear_record(h, 0);

  const int laser_from = 20000;
  const int frames_on = 4;
  int declarations_seen = 0;
  for (int count = 1; count <= 2; ++count) {
    uint64_t cfg = h.model.sup.reg();
    cfg = (cfg & ~(3ull << 32)) | (static_cast<uint64_t>(count) << 32);
    h.write(kRegSupCfg, cfg);

    // Switch the laser on in the middle of frame g0 and leave it on
    h.wait_line_position(laser_from);
    const uint32_t g0 = h.model.frame();
    h.rogue_intervals[0].push_back({h.line_cycle + 1, 1ll << 62});
    h.note("rogue count " + std::to_string(count) + ": laser on from word " + std::to_string(laser_from) +
           " of frame " + std::to_string(g0));

    for (int k = 0; k < frames_on; ++k) {
      const uint32_t frame = g0 + k;
      wait_supervised(h, frame, 5000);

      // The frame is marked, and declared from the count-th marked frame on
      const bool declare = k + 1 >= count;
      std::vector<uint64_t> modelled;
      for (const ErrorEvent& event : h.model.event_log)
        if (event.record == 0 && event.code == kCodeRogue && (event.addr >> 48) == (frame & 0xFFFF))
          modelled.push_back(event.addr);
      if (modelled.size() != (declare ? 1u : 0u))
        h.fail("frame " + std::to_string(frame) + ": the model declared " + std::to_string(modelled.size()) +
               " rogues, expected " + std::to_string(declare ? 1 : 0));
      uint64_t status = h.read(record_reg(0, kRregStatus), false);
      uint64_t addr = h.read(record_reg(0, kRregAddr), false);
      bool cri = h.top()->irq_cri;
      if (declare) {
        declarations_seen++;
        if (!(status & kStV) || !(status & kStCi) || bits(status, 15, 8) != kCodeRogue || bits(status, 7, 0) != kSerrPort)
          h.fail("frame " + std::to_string(frame) + ": record STATUS " + hex(status) + ", expected a ROGUE CI");
        if (!modelled.empty() && addr != modelled[0])
          h.fail("frame " + std::to_string(frame) + ": record ADDR " + hex(addr) + ", model " + hex(modelled[0]));
        if ((addr >> 48) != (frame & 0xFFFF) || bits(addr, 31, 0) != 0)
          h.fail("frame " + std::to_string(frame) + ": ROGUE ADDR " + hex(addr) + " does not name the frame");
        if (k == 0 && static_cast<int>(bits(addr, 47, 32)) <= laser_from)
          h.fail("frame " + std::to_string(frame) + ": marked at word " + std::to_string(bits(addr, 47, 32)) +
                 ", before the laser came on");
        if (!cri) h.fail("frame " + std::to_string(frame) + ": irq_cri low with a ROGUE in the record");
      } else {
        if (status & kStCi) h.fail("frame " + std::to_string(frame) + ": CI " + hex(status) + " on the first marked frame at count 2");
        if (cri) h.fail("frame " + std::to_string(frame) + ": irq_cri high before the second marked frame");
      }
      h.note("frame " + std::to_string(frame) + (declare ? ": declared at word " + std::to_string(bits(addr, 47, 32)) : ": marked, not declared") +
             ", STATUS " + hex(status));

      // Clear while the laser stays on; the last declaration is kept for the stop below
      if (k == frames_on - 1) break;
      h.write(record_reg(0, kRregStatus), status);
      h.run_core_cycles(10);
      uint64_t after = h.read(record_reg(0, kRregStatus), false);
      if (after & kStCi) h.fail("frame " + std::to_string(frame) + ": CI " + hex(after) + " left after the write-back clear");
      if (h.top()->irq_cri) h.fail("frame " + std::to_string(frame) + ": irq_cri high after the write-back clear");
    }

    // The laser stops: no more declarations, and irq_cri follows the record
    h.wait_line_position(laser_from);
    const uint32_t stop = h.model.frame();
    h.rogue_intervals[0].back().second = h.line_cycle + 1;
    h.note("laser off at word " + std::to_string(laser_from) + " of frame " + std::to_string(stop));
    wait_supervised(h, stop + 1, 5000);
    uint64_t status = h.read(record_reg(0, kRregStatus), false);
    if (!(status & kStCi) || !h.top()->irq_cri)
      h.fail("the last declaration did not stay in the record after the laser stopped: " + hex(status));
    for (const ErrorEvent& event : h.model.event_log)
      if (event.record == 0 && event.code == kCodeRogue &&
          static_cast<int32_t>(static_cast<uint16_t>(event.addr >> 48) - static_cast<uint16_t>(stop & 0xFFFF)) >= 0)
        h.fail("the model declared a rogue in frame " + std::to_string(event.addr >> 48) + " after the laser stopped");
    h.write(record_reg(0, kRregStatus), status);
    h.run_core_cycles(10);
    if (h.top()->irq_cri) h.fail("irq_cri high after clearing the record with the laser off");
    h.wait_frames(2);
    status = h.read(record_reg(0, kRregStatus), false);
    if ((status & kStCi) || h.top()->irq_cri)
      h.fail("a rogue was declared after the laser stopped: " + hex(status));
    h.check_records();
    clear_record(h, 0);
    h.rogue_intervals[0].clear();
  }
  std::printf("RESULT rogue_stays_on declarations_checked %d\n", declarations_seen);
  h.finish_traffic();
}

// Port 0's map stream held off at a map lead: late maps while the FIFO has room, withheld maps
// when it lacks room for 772 descriptors. The farthest ONU is at 20 km, or at the round trip
// that the lead covers when that is shorter.
static void map_lead_held(Harness& h, int lead) {
  h.power_on();
  h.wait_init_done();
  const int64_t reach = static_cast<int64_t>((125 * lead + 67) * 31104ll / 100);
  const int64_t far_round_trip = std::min<int64_t>(62208, reach);
  const uint32_t eqd_target = static_cast<uint32_t>(far_round_trip) + kFrameWords;
  h.note("map lead " + std::to_string(lead) + ", ONUs at round trips up to " + std::to_string(far_round_trip) +
         " words");
  h.write(kRegEqdTarget, eqd_target);

  // Every port's ONUs from 0 to 20 km of fibre, each equalized to the target
  PortSetup setup;
  setup.onus = std::min(32, h.params.onus);
  setup.allocs = std::min(128, h.params.allocs);
  setup.load = 0.9;
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = p == 0 ? 0 : p == h.params.ports - 1 ? 4095 : static_cast<int>(h.rng() % 4096);
    setup_port(h, p, setup);
    for (int o = 0; o < setup.onus; ++o) {
      OnuState& onu = h.onus.onus[p][o];
      onu.round_trip = far_round_trip * o / (setup.onus - 1);
      onu.eqd = eqd_target - static_cast<uint32_t>(onu.round_trip);
      OnuEntry entry;
      entry.eqd = onu.eqd;
      entry.pre = onu.pre;
      entry.delim = onu.delim;
      entry.active = true;
      h.queue_write(kTblOnu + 8 * (kOnuStride * p + o), entry.pack());
    }
  }
  for (int p = 0; p < h.params.ports; ++p) h.map_ready_probability[p] = 1.0;
  h.up_ready_probability = 0.8;

  // Hold-off intervals of port 0's stream, in core cycles
  std::vector<std::pair<int64_t, int64_t>> holds;
  auto held_between = [&](int64_t from, int64_t to) {
    for (const auto& hold : holds)
      if (hold.first < to && hold.second > from) return true;
    return false;
  };

  // A map whose stream was free leaves in its pass frame and meets the lead; a held one is late
  uint64_t maps_in_time = 0, maps_delayed = 0, maps_after_start = 0;
  int64_t least_ahead = INT64_MAX, least_delayed = INT64_MAX;
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    if (map.lead != lead) h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) + " has lead " + std::to_string(map.lead));
    const uint32_t pass_frame = map.frame - 1 - lead;
    auto tick = h.frame_start_time.find(pass_frame);
    bool in_pass_frame = tick != h.frame_start_time.end() && h.line_cycle < tick->second + kFrameWords;
    int64_t tick_core = tick != h.frame_start_time.end() ? h.core_time_of_line(tick->second) : 0;
    int64_t boundary = h.frame_start_time.at(h.model.frame()) + h.offset[p] +
                       static_cast<int64_t>(static_cast<int32_t>(map.frame - h.model.frame())) * kFrameWords;
    int64_t ahead = boundary + (map.bursts.empty() ? 0 : map.bursts.front().start) - h.line_cycle;
    bool held = p == 0 && held_between(tick_core, h.core_cycle);
    if (!held && !in_pass_frame)
      h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
             " left after its pass frame with its stream free");
    if (!held) {
      maps_in_time++;
      if (!map.bursts.empty()) least_ahead = std::min(least_ahead, ahead);
      if (!map.bursts.empty() && ahead < reach)
        h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) + " left in its pass frame " +
               std::to_string(ahead) + " words ahead of its first burst, less than " + std::to_string(reach));
    } else {
      maps_delayed++;
      least_delayed = std::min(least_delayed, ahead);
    }
  };
  h.on_late_map = [&](int p, const MapFrame& map) {
    maps_after_start++;
    if (p != 0) h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) + " completed after its frame began");
  };

  // Withhold the next map in the model when port 0's FIFO lacks room for the worst map
  h.before_passes = [&] {
    size_t outstanding = 0;
    for (const auto& entry : h.model.expected_maps[0])
      if (!h.received_maps[0].count(entry.first)) outstanding += entry.second.descriptors().size();
    h.model.map_withheld_forced[0] =
        h.map_ready_forced_low[0] && kMapFifoDepth - static_cast<int>(outstanding) < kMapWorstEntries;
    if (h.model.map_withheld_forced[0])
      h.note("model withholds port 0's next map, " + std::to_string(outstanding) + " descriptors queued");
  };

  h.drain_axi();
  h.wait_frames(1);
  h.write(kRegCommit, all_ports(h));
  h.write(kRegCtrl, 1 | (lead << 1));
  h.note("scheduler started with map lead " + std::to_string(lead));
  h.wait_frames(4);

  // Hold port 0's map stream from word 30000 for the given frames, then release it there
  auto hold = [&](int frames) {
    h.wait_line_position(30000);
    h.note("holding port 0's map stream for " + std::to_string(frames) + " frames");
    h.map_ready_forced_low[0] = true;
    h.late_maps_allowed = 1;
    int64_t start = h.core_cycle;
    h.wait_frames(frames);
    h.wait_line_position(30000);
    h.map_ready_forced_low[0] = false;
    holds.push_back({start, h.core_cycle});
    h.note("released port 0's map stream");
  };

  size_t outcomes_from = h.model.outcomes.size();
  uint64_t map_late_before = h.onus.bursts_map_late;
  hold(1);
  h.wait_frames(4);
  uint64_t withheld_short = bits(h.read(port_block(0) + kPregMaps, false), 63, 32);
  uint64_t delayed_short = maps_delayed + maps_after_start;
  h.note("short hold: " + std::to_string(delayed_short) + " maps left late, " + std::to_string(withheld_short) +
         " withheld, " + std::to_string(h.onus.bursts_map_late - map_late_before) + " bursts not sent for a late map");
  if (delayed_short == 0) h.fail("the short hold delayed no map");

  hold(4);
  h.wait_frames(4);
  h.late_maps_allowed = 0;
  uint64_t withheld = bits(h.read(port_block(0) + kPregMaps, false), 63, 32);
  h.note("long hold: " + std::to_string(withheld - withheld_short) + " maps withheld, " +
         std::to_string(maps_after_start) + " maps completed after their frame began");
  if (withheld == withheld_short) h.fail("the long hold withheld no map");

  // After the release every burst is on time again
  size_t settled_from = h.model.outcomes.size();
  h.wait_frames(4);
  int not_on_time = 0;
  for (size_t i = settled_from; i < h.model.outcomes.size(); ++i)
    if (h.model.outcomes[i].cls != kOnTime) not_on_time++;
  if (not_on_time) h.fail(std::to_string(not_on_time) + " bursts not on time after the stream was released");
  int missing_port0 = 0, missing_other = 0;
  for (size_t i = outcomes_from; i < settled_from; ++i) {
    const BurstOutcome& o = h.model.outcomes[i];
    if (o.cls == kOnTime) continue;
    if (o.port == 0) missing_port0++;
    else missing_other++;
  }
  if (missing_other) h.fail(std::to_string(missing_other) + " bursts of other ports not on time during the hold");
  h.on_map = nullptr;
  h.on_late_map = nullptr;
  h.before_passes = nullptr;
  h.model.map_withheld_forced[0] = false;
  h.finish_traffic();
  std::printf("RESULT %s lead %d maps_in_time %llu least_ahead %lld (spec %lld) maps_delayed %llu least_delayed %lld "
              "maps_after_frame_start %llu withheld %llu port0_bursts_not_on_time %d bursts_not_sent %llu\n",
              h.test_name.c_str(), lead, static_cast<unsigned long long>(maps_in_time), static_cast<long long>(least_ahead),
              static_cast<long long>(reach), static_cast<unsigned long long>(maps_delayed),
              static_cast<long long>(least_delayed == INT64_MAX ? -1 : least_delayed),
              static_cast<unsigned long long>(maps_after_start), static_cast<unsigned long long>(withheld),
              missing_port0, static_cast<unsigned long long>(h.onus.bursts_map_late - map_late_before));
}

static void test_map_lead_held(Harness& h) { map_lead_held(h, 2); }
static void test_map_lead_held_lead0(Harness& h) { map_lead_held(h, 0); }
static void test_map_lead_held_lead1(Harness& h) { map_lead_held(h, 1); }

void register_behaviour_tests(std::map<std::string, TestFunction>& tests) {
  tests["fec_corrected"] = test_fec_corrected;
  tests["rogue_stays_on"] = test_rogue_stays_on;
  tests["map_lead_held"] = test_map_lead_held;
  tests["map_lead_held_lead0"] = test_map_lead_held_lead0;
  tests["map_lead_held_lead1"] = test_map_lead_held_lead1;
}

}  // namespace eld
