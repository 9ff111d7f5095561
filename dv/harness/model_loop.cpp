// Closed loop of the model and the ONU population, without RTL

#include <cstdio>
#include <random>

#include "eld_model.h"
#include "onu_population.h"

using namespace eld;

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
  std::printf("%s\n", failures ? "LOOP FAILED" : "LOOP PASSED");
  if (failures == 0) std::printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
