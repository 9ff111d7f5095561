// SLA tests on mixed populations

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

constexpr int kSlaFrames = 64;
constexpr int kWarmUpFrames = 16;

enum SlaKind { kFixedOnly = 0, kAssuredOnly, kFixedAssured };
enum Eligibility { kNoExcess = 0, kNonAssured, kNonAssuredBestEffort, kBestEffort };

struct MixedAlloc {
  int kind = kFixedOnly;
  int eligibility = kNoExcess;
  bool limited = false;
};

// Draw one port's mixed population. Fixed plus assured adds up to most of the budget left
// after the overhead of every allocation and burst, and the offered load is 150% of the
// usable frame.
PortSetup mixed_port(Harness& h, std::vector<MixedAlloc>& mix) {
  std::mt19937& rng = h.rng;
  auto uniform = [&](double low, double high) { return low + (high - low) * (rng() % 1000001) / 1e6; };
  auto log_uniform = [&](double low, double high) { return low * std::pow(high / low, uniform(0, 1)); };

  PortSetup setup;
  const int count = std::min(h.params.allocs, 128);
  setup.guard = 16 + rng() % 9;
  setup.min_grant = 16 + rng() % 33;
  setup.capacity = 36000 + rng() % 2881;
  setup.offset = rng() % 4096;
  setup.allocations.resize(count);
  mix.assign(count, MixedAlloc());

  // Owners: one to three allocations per ONU, the last ONU taking the rest if ONUs run out
  int onu = 0, left = 1 + rng() % 3;
  for (int a = 0; a < count; ++a) {
    if (left == 0) {
      onu = std::min(onu + 1, h.params.onus - 1);
      left = 1 + rng() % 3;
    }
    setup.allocations[a].onu = onu;
    left--;
  }
  setup.onus = onu + 1;

  // Budget after the overhead, at the longest preamble and delimiter
  const int usable = std::min<int>(*setup.capacity, kFrameBudget);
  const double budget = usable - 2.0 * count - setup.onus * (setup.guard + 12.0 + 4.0);
  const double target = 0.88 * budget;

  // Guaranteed sizes: three large allocations, the rest spread between the minimum grant and
  // a few hundred words
  std::vector<double> size(count);
  std::vector<bool> large(count, false);
  large[count / 4] = large[count / 2] = large[3 * count / 4] = true;
  double large_sum = 0, small_sum = 0;
  for (int a = 0; a < count; ++a) {
    size[a] = large[a] ? uniform(2000, 5000) : log_uniform(setup.min_grant, 1200);
    (large[a] ? large_sum : small_sum) += size[a];
  }
  const double scale = (target - large_sum) / small_sum;
  for (int a = 0; a < count; ++a)
    if (!large[a]) size[a] = std::max<double>(size[a] * scale, setup.min_grant);

  // Classes: every kind with every excess eligibility
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    MixedAlloc& m = mix[a];
    m.kind = a % 3;
    m.eligibility = (a / 3) % 4;
    uint32_t words = static_cast<uint32_t>(size[a]);
    if (m.kind == kFixedOnly) {
      alloc.fixed = words;
    } else if (m.kind == kAssuredOnly) {
      alloc.assured = words;
    } else {
      alloc.fixed = static_cast<uint32_t>(words * uniform(0.2, 0.8));
      alloc.assured = words - alloc.fixed;
    }
    alloc.weight = m.eligibility == kNoExcess ? 0 : static_cast<uint32_t>(log_uniform(1, 255.99));
    alloc.nonassured = static_cast<uint32_t>(uniform(50, 3000));
    alloc.max = static_cast<uint32_t>(uniform(50, 4000));
    if (m.eligibility == kBestEffort) alloc.nonassured = 0;
    alloc.be = m.eligibility == kNonAssuredBestEffort || m.eligibility == kBestEffort ||
               (m.eligibility == kNoExcess && rng() % 2);

    // An allocation with assured words and no report polls, or it would never be heard
    alloc.poll = m.kind == kAssuredOnly ? 1 + rng() % 4 : rng() % 9;

    // A third of the smaller allocations with excess offer less than fixed plus assured
    m.limited = m.eligibility != kNoExcess && !large[a] && (a / 12) % 3 == 1;
  }

  // Offered rates: no-excess allocations at 1.5 to 2.5 times fixed plus assured, limited
  // ones below it, and the others share what is left of 150% of the usable frame
  const double offered = 1.5 * usable;
  double fixed_rates = 0, share_sum = 0;
  std::vector<double> share(count, 0.0);
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    const double guaranteed = alloc.fixed + alloc.assured;
    if (mix[a].eligibility == kNoExcess) {
      alloc.rate = guaranteed * uniform(1.5, 2.5);
    } else if (mix[a].limited) {
      alloc.rate = mix[a].kind == kFixedOnly ? alloc.fixed * uniform(0.3, 0.9)
                                             : alloc.fixed + alloc.assured * uniform(0.3, 0.8);
    } else {
      share[a] = guaranteed * uniform(0.6, 1.4);
      share_sum += share[a];
      continue;
    }
    fixed_rates += alloc.rate;
  }
  for (int a = 0; a < count; ++a)
    if (share[a] > 0) {
      AllocSetup& alloc = setup.allocations[a];
      alloc.rate = std::max((offered - fixed_rates) * share[a] / share_sum, 1.2 * (alloc.fixed + alloc.assured));
    }
  return setup;
}

}  // namespace

// Guaranteed bandwidth of a mixed population over 64 frames at 150% load with bad and missing
// reports. Each pass owes an allocation its fixed words plus its demand beyond them, up to the
// assured words, because assured words are granted up to demand. An allocation offered at least
// fixed plus assured is therefore owed fixed plus assured in every pass. One that offers less is
// owed what it asked for, from the demand that the pass computed.
static void test_sla_mixed(Harness& h) {
  h.power_on();
  h.wait_init_done();
  std::vector<std::vector<MixedAlloc>> mix(h.params.ports);
  std::vector<PortSetup> setups;
  h.onus.bad_report_rate = 0.05;
  h.onus.missing_rate = 0.05;
  for (int p = 0; p < h.params.ports; ++p) {
    setups.push_back(mixed_port(h, mix[p]));
    const PortSetup& setup = setups.back();
    setup_port(h, p, setup);
    double guaranteed = 0, offered = 0, largest = 0, least = 1e9;
    for (const AllocSetup& alloc : setup.allocations) {
      guaranteed += alloc.fixed + alloc.assured;
      offered += alloc.rate;
      largest = std::max<double>(largest, alloc.fixed + alloc.assured);
      least = std::min<double>(least, alloc.fixed + alloc.assured);
    }
    const int usable = std::min<int>(*setup.capacity, kFrameBudget);
    char text[240];
    std::snprintf(text, sizeof(text),
                  "port %d: %zu allocations on %d ONUs, fixed plus assured %.0f words (%.1f%% of %d), "
                  "%.0f to %.0f each, offered %.1f%%, guard %u, minimum grant %u, offset %d",
                  p, setup.allocations.size(), setup.onus, guaranteed, 100.0 * guaranteed / usable, usable,
                  least, largest, 100.0 * offered / usable, setup.guard, setup.min_grant, setup.offset);
    h.note(text);
  }
  h.model.grants.clear();
  h.start_scheduler((1u << h.params.ports) - 1, 1);
  const uint32_t first = h.model.frame() + kWarmUpFrames;
  const uint32_t last = first + kSlaFrames;
  h.run_until([&] { return h.model.frame() > last + 2; }, (kWarmUpFrames + kSlaFrames + 8ll) * kCoreCyclesPerFrame,
              "64 frames");

  // Sum each allocation's grants and what its passes owed, over the passes of the window
  struct Sum {
    int passes = 0;
    uint64_t guaranteed = 0, total = 0, owed = 0;
  };
  std::map<std::pair<int, int>, Sum> sums;
  uint64_t short_passes = 0;
  for (const GrantRecord& g : h.model.grants) {
    if (g.frame < first || g.frame >= last) continue;
    const SlaEntry& s = h.onus.allocs[g.port][g.alloc].sla;
    Sum& sum = sums[{g.port, g.alloc}];
    uint64_t owed = s.fixed + std::min<uint64_t>(s.assured, g.demand > s.fixed ? g.demand - s.fixed : 0);
    sum.passes++;
    sum.guaranteed += g.guaranteed;
    sum.total += g.total;
    sum.owed += owed;
    if (g.guaranteed < owed) short_passes++;
  }

  // No excess: total within 1% of fixed plus assured either way. Excess: guaranteed at least 99% owed.
  double low = 1e9, high = 0, worst = 1e9;
  int strict = 0, eligible = 0, limited = 0, outside = 0, below = 0;
  for (int p = 0; p < h.params.ports; ++p)
    for (size_t a = 0; a < setups[p].allocations.size(); ++a) {
      const SlaEntry& s = h.onus.allocs[p][a].sla;
      const Sum& sum = sums[{p, static_cast<int>(a)}];
      std::string name = "port " + std::to_string(p) + " allocation " + std::to_string(a);
      if (sum.passes != kSlaFrames) {
        h.fail(name + " was in " + std::to_string(sum.passes) + " passes of the window, not 64");
        continue;
      }
      const double full = double(kSlaFrames) * (s.fixed + s.assured);
      if (s.weight == 0) {
        strict++;
        if (sum.total != sum.guaranteed) h.fail(name + " has no weight and was granted excess");
        double ratio = sum.total / full;
        low = std::min(low, ratio);
        high = std::max(high, ratio);
        if (ratio < 0.99 || ratio > 1.01) {
          outside++;
          char text[160];
          std::snprintf(text, sizeof(text), "%s without excess: %llu words granted, fixed plus assured %.0f (%.4f)",
                        name.c_str(), static_cast<unsigned long long>(sum.total), full, ratio);
          h.fail(text);
        }
      } else {
        eligible++;
        if (sum.owed < full) limited++;
        double ratio = sum.owed ? double(sum.guaranteed) / sum.owed : 1.0;
        worst = std::min(worst, ratio);
        if (ratio < 0.99) {
          below++;
          char text[160];
          std::snprintf(text, sizeof(text), "%s: %llu guaranteed words, %llu owed (%.4f)", name.c_str(),
                        static_cast<unsigned long long>(sum.guaranteed),
                        static_cast<unsigned long long>(sum.owed), ratio);
          h.fail(text);
        }
      }
    }
  std::printf("RESULT sla_mixed no_excess total_over_fixed_plus_assured worst_low %.4f worst_high %.4f "
              "allocations %d outside_1pct %d (target 0.99 to 1.01)\n",
              low, high, strict, outside);
  std::printf("RESULT sla_mixed excess guaranteed_over_owed worst %.4f allocations %d demand_limited %d "
              "below_99pct %d (target 0.99)\n",
              worst, eligible, limited, below);
  std::printf("RESULT sla_mixed passes_granting_less_than_owed %llu reports_bad %llu silent_bursts %llu "
              "reports_sent %llu\n",
              static_cast<unsigned long long>(short_passes),
              static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced),
              static_cast<unsigned long long>(h.onus.reports_sent));
  if (strict == 0 || eligible == 0) h.fail("the population lacks allocations with or without excess");
  if (limited == 0) h.fail("no allocation was owed less than fixed plus assured");
  h.finish_traffic();
}

void register_sla_tests(std::map<std::string, TestFunction>& tests) { tests["sla_mixed"] = test_sla_mixed; }

}  // namespace eld
