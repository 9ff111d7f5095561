// Closed loop of the model and the ONU population, without RTL

#include <cstdio>
#include <deque>
#include <map>
#include <random>

#include "eld_model.h"
#include "onu_population.h"

using namespace eld;

// Discovery and ranging windows of 65,535 words in a closed loop: ONUs from 0 to 20 km found and
// ranged, and the failed outcomes of a ranging window
static int window_loop() {
  BuildParams params{1, 32, 64};
  Model model(params);
  OnuPopulation onus(params, 9);
  std::mt19937 rng(9);
  model.set_init_done(true);
  int failures = 0;
  const uint32_t target = 62208 + kFrameWords;
  const int64_t trips[4] = {0, 15552, 38880, 62208};
  onus.onus[0].assign(params.onus, OnuState());
  onus.allocs[0].assign(params.allocs, AllocState());
  for (int o = 0; o < 8; ++o) {
    OnuState& onu = onus.onus[0][o];
    onu.pre = 4 + rng() % 9;
    onu.delim = rng() % 4;
    onu.round_trip = o < 4 ? rng() % 20000 : trips[o - 4];
    onu.eqd = target - static_cast<uint32_t>(onu.round_trip);
    onu.active = o < 4;
    onu.discovering = o >= 4;
    onu.answers_ranging = o >= 4;
    // Draw the high word first, in a statement of its own
    onu.serial = static_cast<uint64_t>(rng()) << 32;
    onu.serial |= rng();
    OnuEntry entry;
    entry.pre = onu.pre;
    entry.delim = onu.delim;
    entry.eqd = o < 4 ? onu.eqd : 0;
    entry.active = onu.active;
    model.write(kTblOnu + 8 * o, entry.pack(), 0xFF, 0);
  }
  for (int a = 0; a < 16; ++a) {
    AllocState& alloc = onus.allocs[0][a];
    alloc.onu = a / 2;
    alloc.sla.fixed = 50;
    alloc.sla.assured = 100;
    alloc.sla.weight = 1;
    alloc.sla.nonassured = 300;
    alloc.sla.onu = alloc.onu;
    alloc.sla.poll = 2;
    alloc.sla.enable = true;
    alloc.rate = 0.5 * 38784 / 16;
    model.write(kTblSlaShadow + 16 * a, alloc.sla.word0(), 0xFF, 0);
    model.write(kTblSlaShadow + 16 * a + 8, alloc.sla.word1(), 0xFF, 0);
  }
  model.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  model.write(kRegCommit, 1, 0xFF, 0);
  model.write(kRegCtrl, 1, 0xFF, 0);
  model.write(kRegEqdTarget, target, 0xFF, 0);

  // Requests written before the tick of their frame; those during a remainder stay pending
  std::map<uint32_t, uint32_t> requests;
  requests[1] = kWinDiscovery | (65535u << 16);
  const int answers[4] = {kAnswerMissing, kAnswerOtherOnu, kAnswerBadCrc, kAnswerTruncated};
  for (int i = 0; i < 4; ++i) {
    requests[4 + 2 * i] = kWinRanging | (6u << 8) | (65535u << 16);
    WindowFault fault;
    fault.answer = answers[i];
    fault.other_onu = 7;
    onus.window_faults[0].push_back(fault);
  }
  std::deque<uint32_t> queued;
  for (int i = 0; i < 4; ++i) queued.push_back(kWinRanging | ((4u + i) << 8) | (65535u << 16));

  std::map<std::pair<int, uint32_t>, std::vector<PhySample>> plans;
  size_t outcomes_seen = 0;
  for (uint32_t f = 0; f < 26; ++f) {
    if (requests.count(f)) model.write(kPortBase + kPregWindow, requests[f], 0xFF, 0);
    bool idle = (model.read(kPortBase + kPregWindow, 0).data & 3) == 0;
    if (f >= 12 && idle && !queued.empty()) {
      model.write(kPortBase + kPregWindow, queued.front(), 0xFF, 0);
      queued.pop_front();
    }
    if (f == 22)
      for (int o = 4; o < 8; ++o) {
        OnuEntry entry = model.onu[0][o];
        entry.active = true;
        onus.onus[0][o].active = true;
        model.write(kTblOnu + 8 * o, entry.pack(), 0xFF, 0);
      }
    model.frame_start(f * 38880, f * 60000);
    if (f >= 1) {
      static const std::vector<PhySample> kEmpty;
      auto found = plans.find({0, f - 1});
      model.supervise(0, f - 1, found == plans.end() ? kEmpty : found->second, (f - 1) * 38880);
    }
    model.run_passes(f * 38880);
    if (f == 1 && (model.read(kPortBase + kPregWindow, 0).data & 3) != 0) {
      std::printf("window loop: discovery request not taken\n");
      failures++;
    }
    auto map = model.timeline[0].find(f + 1);
    if (map == model.timeline[0].end()) continue;
    std::vector<PhySample> planned = onus.plan_frame(map->second, model.sup, 16);
    auto& plan = plans[{0, f + 1}];
    if (plan.empty())
      plan = planned;
    else
      merge_samples(plan, planned);
    for (auto& spilled : onus.spill) merge_samples(plans[spilled.first], spilled.second);
    onus.spill.clear();
    model.expected_maps[0].clear();
    model.expected_beats[0].clear();
    for (; outcomes_seen < model.ranging_outcomes.size(); ++outcomes_seen) {
      const RangingOutcome& o = model.ranging_outcomes[outcomes_seen];
      std::printf("window loop: frame %u ranging ONU %d code 0x%02x Xr %d delay %u\n", o.frame, o.onu, o.code,
                  o.xr, o.eqd);
    }
  }

  // Every new ONU discovered once with the Xr it was sent at
  int discovered = 0;
  while (true) {
    uint64_t serial = model.read(kRegDiscoverySn, 0).data;
    ReadResult info = model.read(kRegDiscoveryInfo, 0);
    if (!(info.data >> 63)) break;
    bool matched = false;
    for (const WindowResponse& r : onus.responses)
      if (r.kind == kWinDiscovery && onus.onus[0][r.onu].serial == serial &&
          static_cast<int>(bits(info.data, 47, 32)) == r.xr && bits(info.data, 31, 0) == r.frame)
        matched = true;
    if (!matched) {
      std::printf("window loop: discovery entry %s %s matches no response\n", hex64(serial).c_str(),
                  hex64(info.data).c_str());
      failures++;
    }
    discovered++;
  }
  std::printf("window loop: %d ONUs discovered\n", discovered);
  if (discovered != 4) failures++;

  // Outcomes: four failures in order, then the four ONUs ranged to their fibre delays
  const int codes[4] = {kCodeRngNone, kCodeRngOnu, kCodeRngCrc, kCodeRngCrc};
  if (model.ranging_outcomes.size() != 8) {
    std::printf("window loop: %zu ranging outcomes, expected 8\n", model.ranging_outcomes.size());
    failures++;
  } else {
    for (int i = 0; i < 4; ++i)
      if (model.ranging_outcomes[i].code != codes[i]) failures++;
    for (int o = 4; o < 8; ++o)
      if (model.ranging_outcomes[o].code != 0 || model.onu[0][o].eqd != onus.onus[0][o].eqd) {
        std::printf("window loop: ONU %d ranged to %u, fibre gives %u\n", o, model.onu[0][o].eqd,
                    onus.onus[0][o].eqd);
        failures++;
      }
  }
  int not_on_time = 0, new_on_time = 0;
  for (const auto& o : model.outcomes) {
    if (o.cls != kOnTime)
      std::printf("window loop: frame %u ONU %d at %d classed %s\n", o.frame, o.onu, o.delimiter,
                  class_name(o.cls));
    if (o.cls != kOnTime) not_on_time++;
    else if (o.onu >= 4) new_on_time++;
  }
  std::printf("window loop: %d bursts not on time, %d bursts of ranged ONUs on time\n", not_on_time, new_on_time);
  if (not_on_time || new_on_time == 0) failures++;
  if (model.records.view(0).misc0 >> 32 != 4) {
    std::printf("window loop: %llu CEs in the port record, expected 4\n",
                static_cast<unsigned long long>(model.records.view(0).misc0 >> 32));
    failures++;
  }
  return failures;
}

int main(int argc, char** argv) {
  BuildParams params{2, 32, 64};
  Model model(params);
  model.payload_unbounded = true;
  OnuPopulation onus(params, 3);
  std::mt19937 rng(3);
  model.set_init_done(true);
  int failures = 0;
  double bad = argc > 1 ? std::atof(argv[1]) : 0.0;
  onus.bad_report_rate = bad;

  // Configure both ports
  for (int p = 0; p < params.ports; ++p) {
    onus.onus[p].assign(params.onus, OnuState());
    onus.allocs[p].assign(params.allocs, AllocState());
    for (int o = 0; o < params.onus; ++o) {
      OnuEntry entry;
      entry.pre = 4 + rng() % 9;
      entry.delim = rng() % 4;
      entry.eqd = 100 + rng() % 1000;
      entry.active = true;
      onus.onus[p][o].pre = entry.pre;
      onus.onus[p][o].delim = entry.delim;
      onus.onus[p][o].eqd = entry.eqd;
      model.write(kTblOnu + 8 * (256 * p + o), entry.pack(), 0xFF, 0);
    }
    for (int a = 0; a < params.allocs; ++a) {
      AllocState& alloc = onus.allocs[p][a];
      alloc.onu = a / 2;
      alloc.sla.fixed = 50;
      alloc.sla.assured = 100;
      alloc.sla.nonassured = 300;
      alloc.sla.max = 600;
      alloc.sla.weight = 1 + rng() % 4;
      alloc.sla.onu = alloc.onu;
      alloc.sla.poll = 2;
      alloc.sla.be = true;
      alloc.sla.enable = true;
      alloc.rate = 1.5 * 38784 / params.allocs;
      uint32_t addr = kTblSlaShadow + 16 * (1024 * p + a);
      model.write(addr, alloc.sla.word0(), 0xFF, 0);
      model.write(addr + 8, alloc.sla.word1(), 0xFF, 0);
    }
    model.write(kPortBase + kPortStride * p + kPregCtrl, 1, 0xFF, 0);
  }
  model.write(kRegCommit, 3, 0xFF, 0);
  model.write(kRegCtrl, 1, 0xFF, 0);

  // Frame loop: passes, maps planned by the ONUs, then supervision
  std::map<std::pair<int, uint32_t>, std::vector<PhySample>> plans;
  uint64_t beats = 0;
  for (uint32_t f = 0; f < 12; ++f) {
    model.frame_start(f * 38880, f * 60000);
    if (f >= 1)
      for (int p = 0; p < params.ports; ++p) {
        auto found = plans.find({p, f - 1});
        static const std::vector<PhySample> kEmpty;
        model.supervise(p, f - 1, found == plans.end() ? kEmpty : found->second, (f - 1) * 38880);
      }
    model.run_passes(f * 38880);
    for (int p = 0; p < params.ports; ++p) {
      auto found = model.expected_maps[p].find(f + 1);
      if (found == model.expected_maps[p].end()) continue;
      std::string error = model.check_map(p, f + 1, found->second.descriptors());
      if (!error.empty()) {
        std::printf("map check: %s\n", error.c_str());
        failures++;
      }
      plans[{p, f + 1}] = onus.plan_frame(model.timeline[p][f + 1], model.sup, 16);
      beats += model.expected_beats[p].size();
      model.expected_beats[p].clear();
      std::printf("frame %u port %d: %zu allocations, %zu bursts, end %d\n", f + 1, p,
                  model.timeline[p][f + 1].allocs.size(), model.timeline[p][f + 1].bursts.size(),
                  model.timeline[p][f + 1].end);
    }
  }
  int not_on_time = 0;
  for (const auto& o : model.outcomes)
    if (o.cls != kOnTime) not_on_time++;
  std::printf("outcomes %zu, not on time %d, beats %llu, reports written %llu discarded %llu\n",
              model.outcomes.size(), not_on_time, static_cast<unsigned long long>(beats),
              static_cast<unsigned long long>(model.port[0].reports_written),
              static_cast<unsigned long long>(model.port[0].reports_discarded));
  if (not_on_time) failures++;
  if (model.map_trimmed) failures++;
  if (bad == 0 && model.port[0].reports_discarded) failures++;
  failures += window_loop();
  std::printf("%s\n", failures ? "LOOP FAILED" : "LOOP PASSED");
  if (failures == 0) std::printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
