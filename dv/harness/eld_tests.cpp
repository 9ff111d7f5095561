// Top-level tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <stdexcept>
#include <string>

#include "eld_crc16.h"
#include "eld_harness.h"
#include "eld_setup.h"
#include "eld_sla_window.h"

namespace eld {

// Configurations of this file spread the rates and write CAPACITY
static PortSetup spread_setup() {
  PortSetup setup;
  setup.rate_spread = true;
  setup.capacity = kFrameWords;
  return setup;
}

static void bring_up(Harness& h) {
  h.power_on();
  h.wait_init_done();
}

static void check_static_registers(Harness& h) {
  h.read(kRegId);
  h.read(kRegCtrl);
  h.read(kRegSupCfg);
  h.read(kRegQuiet);
  h.read(kRegScrub);
  h.read(kRegErrDevId);
  for (int n = 0; n < kNumRecords; ++n) {
    h.read(kRecordBase + kRecordStride * n + kRregFr);
    h.read(kRecordBase + kRecordStride * n + kRregCtlr);
  }
  for (int p = 0; p < h.params.ports; ++p) {
    h.read(port_block(p) + kPregCapacity);
    h.read(port_block(p) + kPregBurst);
    h.read(port_block(p) + kPregOccMax);
  }
}

static int ports_mask(const Harness& h) { return (1 << h.params.ports) - 1; }

// One port end to end
static void test_one_port(Harness& h) {
  bring_up(h);
  check_static_registers(h);
  PortSetup setup = spread_setup();
  setup.onus = 16;
  setup.allocs = 64;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  for (int f = 0; f < 8; ++f) {
    h.wait_frames(1);
    h.note("maps compared " + std::to_string(h.maps_compared) + ", packets " +
           std::to_string(h.packets_compared));
  }
  h.finish_traffic();
  h.check_tables(h.params.allocs <= 256 ? 0 : 256);
  if (h.maps_compared < 6 || h.packets_compared == 0) h.fail("too little traffic was checked");
}

// Every port at line rate with backpressure on the payload stream
static void test_all_ports(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = 64;
  setup.allocs = 256;
  setup.load = 1.5;
  setup.fixed = 20;
  setup.assured = 30;
  setup.nonassured = 400;
  setup.max = 2000;
  h.up_ready_probability = 0.8;
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = h.rng() % 4096;
    setup_port(h, p, setup);
  }
  h.start_scheduler(ports_mask(h), 1);
  for (int f = 0; f < 6; ++f) {
    h.wait_frames(1);
    h.note("maps compared " + std::to_string(h.maps_compared) + ", packets " +
           std::to_string(h.packets_compared) + ", beats " + std::to_string(h.beats_compared));
  }
  h.finish_traffic();
  h.check_tables(512);
  if (h.packets_compared == 0) h.fail("no payload was checked");
}

// ONUs of both rates on every port at line rate, with backpressure on the payload stream. Half
// the ONUs of a port are 25G up to four ports and one in eight at eight ports, which keeps the
// ports' beats together near the drain of the stream at full load.
static void test_dual_rate(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = std::min(64, h.params.onus);
  setup.allocs = std::min(256, h.params.allocs);
  setup.load = 1.5;
  setup.fixed = 20;
  setup.assured = 30;
  setup.nonassured = 400;
  setup.max = 2000;
  setup.onu_rates = spread_rates(setup.onus, h.params.ports > 4 ? 0.125 : 0.5);
  h.up_ready_probability = 0.8;
  h.onus.noise_above_10g = true;
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = h.rng() % 4096;
    setup_port(h, p, setup);
  }
  h.start_scheduler(ports_mask(h), 1);
  for (int f = 0; f < 6; ++f) {
    h.wait_frames(1);
    h.note("maps compared " + std::to_string(h.maps_compared) + ", packets " +
           std::to_string(h.packets_compared) + ", beats " + std::to_string(h.beats_compared) +
           ", bursts at 25G " + std::to_string(h.onus.bursts_25g));
  }
  h.finish_traffic();
  h.check_tables(512);

  // Count the reports written and packets sent, both rates must have carried traffic
  uint64_t reports = 0, closed = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    reports += h.model.port[p].reports_written;
    closed += h.model.port[p].packets_closed;
  }
  std::printf("RESULT dual_rate bursts_at_10g %llu at_25g %llu reports_written %llu packets %llu closed %llu beats %llu\n",
              static_cast<unsigned long long>(h.onus.bursts_10g),
              static_cast<unsigned long long>(h.onus.bursts_25g), static_cast<unsigned long long>(reports),
              static_cast<unsigned long long>(h.packets_compared), static_cast<unsigned long long>(closed),
              static_cast<unsigned long long>(h.beats_compared));
  if (h.packets_compared == 0 || reports == 0) h.fail("no payload or report was checked");

  // With every packet complete, the beats are the beat costs of the words the ONUs sent
  uint64_t cost = 0, lost = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    cost += h.onus.beat_cost[p];
    lost += h.model.buffer_outcomes[p][kBufferClosed] + h.model.buffer_outcomes[p][kBufferDropped];
  }
  if (closed == 0 && lost == 0 && cost != h.beats_compared)
    h.fail(std::to_string(h.beats_compared) + " beats compared, the packets sent cost " + std::to_string(cost) +
           " beats at their rates' bytes per word");
  if (h.onus.bursts_25g == 0 || h.onus.bursts_10g == 0)
    h.fail("the ports did not carry bursts of both rates");
}

// Report-to-grant latency, worst on the last port
static void test_latency(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = 16;
  setup.allocs = 32;
  setup.load = 0.3;
  setup.offset = 0;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  int port = h.params.ports - 1;
  int alloc = 0;

  // The probe allocation polls every frame with an empty queue
  AllocState& probe_alloc = h.onus.allocs[port][alloc];
  probe_alloc.sla.fixed = 0;
  probe_alloc.sla.assured = 4000;
  probe_alloc.sla.poll = 1;
  probe_alloc.sla.weight = 0;
  probe_alloc.rate = 0;
  probe_alloc.queue = 0;
  h.queue_write(sla_addr(port, alloc), probe_alloc.sla.word0());
  h.queue_write(sla_addr(port, alloc) + 8, probe_alloc.sla.word1());
  h.start_scheduler(ports_mask(h), 0);
  h.wait_frames(4);

  double worst = 0.0;
  int samples = 0;
  uint32_t fill_frame = 0;
  bool armed = false;
  LatencyProbe current;
  h.before_plan = [&](int p, const MapFrame& map) {
    if (p != port || !armed || map.frame != fill_frame) return;
    h.onus.allocs[port][alloc].queue = 3000;
    for (const auto& a : map.allocs)
      if (a.alloc == alloc) {
        current.report_frame = map.frame;
        current.alloc = a.start;
      }
  };
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>& times) {
    if (p != port || current.report_core_time < 0 || current.seen_core_time >= 0) return;
    if (map.frame <= current.report_frame) return;
    size_t index = 1;
    for (const auto& burst : map.bursts) {
      index++;
      for (int i = 0; i < burst.num_allocs; ++i, ++index) {
        const MapAlloc& a = map.allocs[burst.first_alloc + i];
        if (a.alloc == alloc && a.len > 16) current.seen_core_time = times[index];
      }
    }
  };
  for (int round = 0; round < 4; ++round) {
    current = LatencyProbe();
    current.report_core_time = -1;
    fill_frame = h.model.frame() + 2;
    armed = true;
    h.run_until([&] { return h.model.frame() > fill_frame; }, 4 * kCoreCyclesPerFrame, "fill frame");
    armed = false;
    if (h.frame_start_time.count(current.report_frame)) {
      int64_t line = h.frame_start_time[current.report_frame] + h.offset[port] + current.alloc + 1;
      current.report_core_time = h.core_time_of_line(line);
    }
    h.run_until([&] { return current.seen_core_time >= 0; }, 4 * kCoreCyclesPerFrame,
                "a map reflecting the report");
    double frames = double(current.seen_core_time - current.report_core_time) / kCoreCyclesPerFrame;
    h.note("report at word " + std::to_string(current.alloc + 1) + " of frame " +
           std::to_string(current.report_frame) + " reflected after " + std::to_string(frames) +
           " frames");
    worst = std::max(worst, frames);
    samples++;

    // Drain the queue again before the next round
    h.onus.allocs[port][alloc].queue = 0;
    h.wait_frames(4);
  }
  h.before_plan = nullptr;
  h.on_map = nullptr;
  std::printf("RESULT latency_frames %.3f (target 2)\n", worst);
  if (worst > 2.0) h.fail("report-to-grant latency " + std::to_string(worst) + " frames exceeds 2");
  h.finish_traffic();
}

// Core reset alone and line reset alone in mid-traffic
static void test_resets(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = 16;
  setup.allocs = 64;
  setup.load = 0.8;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(ports_mask(h), 0);
  h.wait_frames(3);

  // Line reset in the quiet window, host reads during and right after it
  h.wait_line_position(38880 - 60);
  h.line_reset_assert();
  h.run_core_cycles(40);
  uint64_t status = h.read(kRegStatus, false);
  if (status & 2) h.fail("STATUS.LINE_UP still set during line reset");
  h.read(kRegId);
  h.line_reset_release();
  auto op = h.queue_read(kRegId);
  op->any_time = true;
  h.run_until([&] { return op->done; }, 1000, "read after line reset");
  h.note("read in the first cycle after line reset answered after " +
         std::to_string(op->completed - op->issued) + " cycles");
  h.wait_frames(4);
  status = h.read(kRegStatus, false);
  if (!(status & 2)) h.fail("STATUS.LINE_UP not set after line reset");

  // Core reset alone: the line keeps running
  h.wait_line_position(20000);
  h.core_reset_assert();
  h.run_core_cycles(40);
  auto first = h.queue_read(kRegId);
  first->any_time = true;
  h.core_reset_release();
  int64_t released = h.core_cycle;
  h.run_until([&] { return first->done; }, 1000, "read after core reset");
  int64_t accepted = first->completed - released;
  h.note("read presented at core reset release answered after " + std::to_string(accepted) +
         " cycles");
  if (accepted < 3 || accepted > 12)
    h.fail("read presented at core reset release answered after " + std::to_string(accepted) +
           " cycles, expected from the first cycle after the two-cycle synchronizer");
  h.read(kRegCtrl);
  h.read(kRegFrame);
  h.read(kTblOnu + 8);
  h.read(kTblState + 16);
  h.wait_init_done();
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(ports_mask(h), 0);
  h.wait_frames(4);
  h.finish_traffic();

  // Both resets, the line released right behind the core: the first frame start is frame 0
  h.note("power cycle with the line released 8 cycles after the core");
  int64_t delay = h.line_release_delay;
  h.line_release_delay = 8;
  h.power_on();
  h.line_release_delay = delay;
  h.run_until([&] { return h.model.frame_valid(); }, 2 * kCoreCyclesPerFrame, "first frame start");
  h.wait_line_position(2000);

  // A frame start within 64 core cycles of the core reset's end may be missed, so the
  // frame number reads 0 (seen) or all ones (missed); nothing else is allowed
  uint64_t frame = h.read(kRegFrame, false);
  if (frame != 0 && frame != 0xFFFFFFFFull)
    h.fail("FRAME reads " + std::to_string(frame) + " after the first frame start");
  h.note(std::string("first frame start after the power cycle ") + (frame == 0 ? "seen" : "missed"));
}

// Guaranteed bandwidth over 64 frames at 150% load with bad and missing reports
static void test_sla_64(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = h.params.onus;
  setup.allocs = h.params.allocs;
  setup.load = 1.5;
  int slots_per_frame = std::min(h.params.allocs, 512);
  double serve_ratio = double(slots_per_frame) / h.params.allocs;
  int bursts = std::min(slots_per_frame, h.params.onus);
  double overhead = 2.0 * slots_per_frame + bursts * 40.0;
  double per_alloc = (38880 - 96 - overhead) * 0.7 * serve_ratio / slots_per_frame;
  setup.fixed = static_cast<uint32_t>(per_alloc * 0.4);
  setup.assured = static_cast<uint32_t>(per_alloc * 0.6);
  setup.nonassured = 200;
  setup.max = 400;
  setup.poll = 2;
  h.onus.bad_report_rate = 0.05;
  h.onus.missing_rate = 0.05;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.model.grants.clear();
  h.start_scheduler(ports_mask(h), 1);
  SlaWindow window(h, h.model.frame() + 8);
  window.attach();
  h.run_until([&] { return h.model.frame() > window.last + 2; }, 80ll * kCoreCyclesPerFrame, "64 frames");

  // Every allocation is offered more than fixed plus assured and has excess weight
  window.judge("sla_64", std::vector<int>(h.params.ports, std::min(setup.allocs, h.params.allocs)));
  std::printf("RESULT sla_64 reports_bad %llu silent %llu\n", static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced));
  if (window.all.excess == 0 || window.all.strict + window.all.less)
    h.fail("the configuration is not every allocation offered in full with excess weight");
  h.finish_traffic();
}

// One kind of injected burst fault, at the ONU's own rate or at the other one
struct FaultMix {
  int kind;
  bool other_rate;
};

// Settings of a fault campaign: the kinds swept in turn, the share of 25G ONUs on every port
// and the frames at the smaller sets
struct CampaignSetup {
  std::string name = "faults";
  std::vector<FaultMix> kinds;
  double share_25g = 0.0;
  int frame_limit = 40;
};

// Burst fault campaign with per-frame class counts
static void fault_campaign(Harness& h, const CampaignSetup& campaign) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = std::min(64, h.params.onus);
  setup.allocs = std::min(128, h.params.allocs);
  setup.load = 0.7;
  setup.offset = 0;
  setup.onu_rates = spread_rates(setup.onus, campaign.share_25g);
  // Eight mixed-rate ports at 20% backpressure lie outside the stream rule and fill their
  // buffers, where the outcome is free, so they run with the output always ready
  if (campaign.share_25g > 0 && h.params.ports > 4) h.up_ready_probability = 1.0;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(ports_mask(h), 0);
  h.wait_frames(3);

  // Enough faults at the largest set to resolve 99.9%, and a shorter sweep of every kind below it
  const int per_frame = 3;
  const int frame_limit = h.params.ports < 8 ? campaign.frame_limit : 120;
  int frames = std::min(frame_limit, (1100 + h.params.ports * per_frame - 1) / (h.params.ports * per_frame));
  if (const char* env = std::getenv("ELD_FAULT_FRAMES")) frames = std::atoi(env);
  const std::vector<FaultMix>& kinds = campaign.kinds;
  const int kind_count = static_cast<int>(kinds.size());
  int sweep = 0;
  std::map<std::pair<int, int>, int> last_used;
  uint64_t total = 0, correct = 0, model_agrees = 0;
  size_t outcome_cursor = 0;
  int mismatched_frames = 0;

  // Faults are requested for bursts of the map about to be planned
  h.before_plan = [&](int p, const MapFrame& map) {
    std::vector<size_t> eligible;
    for (size_t b = 0; b < map.bursts.size(); ++b) {
      int x = map.bursts[b].delimiter_pos();
      if (x < 8000 || x > 33000) continue;
      // Skip bursts next to an ONU that may still be off its delay from an earlier fault
      bool recent = false;
      for (int n = -1; n <= 1; ++n) {
        int index = static_cast<int>(b) + n;
        if (index < 0 || index >= static_cast<int>(map.bursts.size())) continue;
        auto key = std::make_pair(p, map.bursts[index].onu);
        recent = recent || (last_used.count(key) && last_used[key] + 6 > static_cast<int>(map.frame));
      }
      if (recent) continue;
      eligible.push_back(b);
    }
    std::shuffle(eligible.begin(), eligible.end(), h.rng);
    std::vector<size_t> chosen;
    for (size_t b : eligible) {
      bool far = true;
      for (size_t c : chosen) far = far && (b > c + 2 || c > b + 2);
      if (far) chosen.push_back(b);
      if (static_cast<int>(chosen.size()) == per_frame) break;
    }
    for (size_t b : chosen) {
      FaultRequest request;
      request.kind = kinds[sweep % kind_count].kind;
      request.other_rate = kinds[sweep % kind_count].other_rate;
      int step = (sweep / kind_count) % (h.model.sup.margin + 2);
      request.amount = request.kind == kFaultEarly || request.kind == kFaultLate ? 1 + step : 0;
      if (request.kind == kFaultEarly || request.kind == kFaultLate) {
        if (request.amount <= static_cast<int>(h.model.sup.tolerance)) request.amount += 3;
      }
      sweep++;
      h.onus.faults[{p, map.frame}][map.bursts[b].onu] = request;
      last_used[{p, map.bursts[b].onu}] = map.frame;
    }
  };

  // At each frame hook, read and clear the class counters of the previous frame
  uint32_t end_frame = h.model.frame() + frames;
  size_t injected_cursor = 0;
  h.on_frame_hook = [&] {};
  while (h.model.frame() < end_frame) {
    uint32_t g = h.model.frame();
    h.run_until([&] { return h.model.frame() > g && h.line_position >= 4200; },
                2 * kCoreCyclesPerFrame, "next frame");
    uint32_t checked = h.model.frame() - 1;
    for (int p = 0; p < h.params.ports; ++p) {
      uint64_t misc1 = h.read(kRecordBase + kRecordStride * p + kRregMisc1, false);
      h.write(kRecordBase + kRecordStride * p + kRregMisc1, 0);
      int seen[dual::kClassSlots] = {}, expected[dual::kClassSlots] = {}, injected[dual::kClassSlots] = {},
          injected_model[dual::kClassSlots] = {};
      static const int lsb_of_class[dual::kClassSlots] = {-1, 0, 8, 16, 24, 32, 40};
      for (int c = 1; c < dual::kClassSlots; ++c) seen[c] = bits(misc1, lsb_of_class[c] + 7, lsb_of_class[c]);
      std::set<int> injected_onus;
      for (size_t i = injected_cursor; i < h.onus.injected.size(); ++i) {
        const InjectedFault& f = h.onus.injected[i];
        if (f.port != p || f.frame != checked) continue;
        injected[f.expected_class]++;
        injected_onus.insert(f.onu);
      }
      for (size_t i = outcome_cursor; i < h.model.outcomes.size(); ++i) {
        const BurstOutcome& o = h.model.outcomes[i];
        if (o.port != p || o.frame != checked || o.cls < 0 || o.cls >= dual::kClassSlots) continue;
        expected[o.cls]++;
        if (injected_onus.count(o.onu)) injected_model[o.cls]++;
      }
      bool same = true;
      for (int c = 1; c < dual::kClassSlots; ++c) same = same && seen[c] == expected[c];
      if (!same) {
        mismatched_frames++;
        std::string text = "port " + std::to_string(p) + " frame " + std::to_string(checked) + " classes seen/expected:";
        for (int c = 1; c < dual::kClassSlots; ++c)
          text += std::string(" ") + dual::class_label(c) + " " + std::to_string(seen[c]) + "/" +
                  std::to_string(expected[c]);
        h.fail(text);
      }
      for (int c = 1; c < dual::kClassSlots; ++c)
        if (injected_model[c] < injected[c]) {
          std::string text = "port " + std::to_string(p) + " frame " + std::to_string(checked) +
                             ": model differs from the intent of faults:";
          for (size_t i = injected_cursor; i < h.onus.injected.size(); ++i) {
            const InjectedFault& f = h.onus.injected[i];
            if (f.port == p && f.frame == checked)
              text += std::string(" ") + fault_name(f.kind) + (f.other_rate ? " at the other rate" : "") +
                      " onu " + std::to_string(f.onu) + " x " + std::to_string(f.delimiter) + " intent " +
                      dual::class_label(f.expected_class);
          }
          for (size_t i = outcome_cursor; i < h.model.outcomes.size(); ++i) {
            const BurstOutcome& o = h.model.outcomes[i];
            if (o.port == p && o.frame == checked && injected_onus.count(o.onu))
              text += std::string("; model onu ") + std::to_string(o.onu) + " " + dual::class_label(o.cls) +
                      " offset " + std::to_string(o.offset);
          }
          h.note(text);
          break;
        }
      for (int c = 1; c < dual::kClassSlots; ++c) {
        int followups = expected[c] - injected_model[c];
        total += injected[c];
        correct += std::min(injected[c], std::max(0, seen[c] - followups));
        model_agrees += std::min(injected[c], injected_model[c]);
      }
    }
    for (size_t i = injected_cursor; i < h.onus.injected.size(); ++i)
      if (h.onus.injected[i].frame <= checked) injected_cursor = i + 1;
    outcome_cursor = h.model.outcomes.size();
  }
  h.before_plan = nullptr;
  h.on_frame_hook = nullptr;
  double fraction = total ? double(correct) / total : 0.0;
  std::printf("RESULT %s injected %llu classified_correctly %llu fraction %.5f model_agrees %llu (target 0.999)\n",
              campaign.name.c_str(), static_cast<unsigned long long>(total), static_cast<unsigned long long>(correct),
              fraction, static_cast<unsigned long long>(model_agrees));
  if (total == 0) h.fail("no faults were injected");

  // Count the faults at the other rate by the ONU's own rate
  uint64_t other_rate[2] = {}, other_rate_right[2] = {};
  for (const InjectedFault& f : h.onus.injected)
    if (f.other_rate) {
      bool own = h.onus.onus[f.port][f.onu].rate;
      other_rate[own]++;
      if (f.expected_class == dual::kRateMismatch) other_rate_right[own]++;
    }
  if (campaign.share_25g > 0) {
    std::printf("RESULT %s other_rate_bursts 10g_onus %llu 25g_onus %llu intended_rate_mismatch %llu and %llu\n",
                campaign.name.c_str(), static_cast<unsigned long long>(other_rate[0]),
                static_cast<unsigned long long>(other_rate[1]), static_cast<unsigned long long>(other_rate_right[0]),
                static_cast<unsigned long long>(other_rate_right[1]));
    bool listed = false;
    for (const FaultMix& mix : kinds) listed = listed || mix.other_rate;
    if (listed && (other_rate_right[0] == 0 || other_rate_right[1] == 0))
      h.fail("rate mismatches were not injected both ways");
  }
  if (fraction < 0.999) h.fail("classification fraction below 99.9%");
  if (model_agrees != total) h.fail("the model disagrees with the intent of some injected faults");
  h.finish_traffic();
}

static void test_faults(Harness& h) {
  CampaignSetup campaign;
  campaign.kinds = {{kFaultSilent, false},   {kFaultEarly, false},   {kFaultLate, false},
                    {kFaultTruncate, false}, {kFaultLaserOn, false}, {kFaultCollision, false}};
  fault_campaign(h, campaign);
}

// Share of 25G ONUs on ports that all pack their grants from the frame start. Beyond four
// ports half of them at 25G would offer more beats than the stream drains at 20% backpressure
// (outside the configuration rule), so the eight-port set takes one in eight, as dual_rate does.
static double dual_share(const Harness& h) { return h.params.ports > 4 ? 0.125 : 0.5; }

// The campaign on ports with ONUs of both rates, rate mismatches both ways among the faults and
// overlapping bursts at the other rate
static void test_faults_dual(Harness& h) {
  CampaignSetup campaign;
  campaign.name = "faults_dual";
  campaign.share_25g = dual_share(h);
  campaign.frame_limit = 20;
  campaign.kinds = {{kFaultSilent, false},   {kFaultEarly, false},    {kFaultLate, false},
                    {kFaultTruncate, false}, {kFaultLaserOn, false},  {kFaultCollision, false},
                    {kFaultNone, true},      {kFaultCollision, true}, {kFaultLaserOn, true}};
  fault_campaign(h, campaign);
}

// Bursts at the other rate both ways: on time, early, late, truncated and overlapping
static void test_rate_mismatch(Harness& h) {
  CampaignSetup campaign;
  campaign.name = "rate_mismatch";
  campaign.share_25g = dual_share(h);
  campaign.frame_limit = 18;
  campaign.kinds = {{kFaultNone, true},     {kFaultEarly, true},     {kFaultLate, true},
                    {kFaultTruncate, true}, {kFaultCollision, true}, {kFaultLaserOn, true}};
  h.onus.noise_above_10g = true;
  fault_campaign(h, campaign);
  std::printf("RESULT rate_mismatch bursts_at_25g %llu bursts_at_other_rate %llu packets %llu beats %llu\n",
              static_cast<unsigned long long>(h.onus.bursts_25g),
              static_cast<unsigned long long>(h.onus.bursts_other_rate),
              static_cast<unsigned long long>(h.packets_compared), static_cast<unsigned long long>(h.beats_compared));
  if (h.onus.bursts_other_rate == 0 || h.packets_compared == 0) h.fail("no burst at the other rate was checked");
}

// Stuck laser at swept points of the frame under full load
static void test_rogue(Harness& h) {
  bring_up(h);
  PortSetup setup = spread_setup();
  setup.onus = std::min(32, h.params.onus);
  setup.allocs = std::min(64, h.params.allocs);
  setup.load = 1.5;
  setup.nonassured = 2000;
  setup.max = 4000;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(2);
  const int points[] = {100, 12000, 25000, 38880 - 200, 38880 - 20};
  double worst = 0;
  for (int count = 1; count <= 2; ++count) {
    uint64_t cfg = h.model.sup.reg();
    cfg = (cfg & ~(3ull << 32)) | (static_cast<uint64_t>(count) << 32);
    h.write(kRegSupCfg, cfg);
    for (int point : points) {
      h.wait_line_position(point);
      int64_t start = h.line_cycle + 1;
      h.rogue_intervals[0].push_back({start, 1ll << 62});
      h.irq_cri_rise = -1;
      int64_t start_core = h.core_time_of_line(start);
      h.run_until([&] { return h.irq_cri_rise >= 0; }, 3 * kCoreCyclesPerFrame, "CRI");
      double frames = double(h.irq_cri_rise - start_core) / kCoreCyclesPerFrame;
      worst = std::max(worst, frames);
      h.note("rogue count " + std::to_string(count) + " from word " + std::to_string(point) +
             ": CRI after " + std::to_string(frames) + " frames");
      if (frames > 2.0) h.fail("CRI later than 2 frames");
      h.rogue_intervals[0].back().second = h.line_cycle + 1;
      h.wait_frames(3);
      h.check_records();
      uint64_t status = h.read(kRecordBase + kRregStatus, false);
      h.write(kRecordBase + kRregStatus, status);
      h.rogue_intervals[0].clear();
    }
  }
  std::printf("RESULT rogue worst_frames %.3f (target 2)\n", worst);
  h.finish_traffic();
}

using TestFunction = void (*)(Harness&);
extern void register_extra_tests(std::map<std::string, TestFunction>& tests);

std::map<std::string, TestFunction> all_tests() {
  std::map<std::string, TestFunction> tests = {
      {"one_port", test_one_port},       {"all_ports", test_all_ports},
      {"latency", test_latency},
      {"resets", test_resets},           {"sla_64", test_sla_64},
      {"faults", test_faults},           {"rogue", test_rogue},
      {"faults_dual", test_faults_dual}, {"rate_mismatch", test_rate_mismatch},
      {"dual_rate", test_dual_rate},
  };
  register_extra_tests(tests);
  return tests;
}

}  // namespace eld
