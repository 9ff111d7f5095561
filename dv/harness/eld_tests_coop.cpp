// Cooperative scheduling under load, hint table errors and resets

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"
#include "eld_sla_window.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

constexpr int kLead = 1;
constexpr uint64_t kPending = 1ull << 4;

uint32_t every_port(const Harness& h) { return (1u << h.params.ports) - 1; }

void bring_up(Harness& h) {
  h.power_on();
  h.wait_init_done();
}

void wait_line(Harness& h, int position) {
  h.run_until([&] { return h.line_known && h.line_position == position; }, 3 * kCoreCyclesPerFrame,
              "a line position");
}

// Wait for a line position of a given frame
void wait_at(Harness& h, uint32_t frame, int position) {
  h.run_until([&] { return h.line_known && h.model.frame() == frame && h.line_position == position; },
              4 * kCoreCyclesPerFrame, "a line position of a frame");
}

double uniform(std::mt19937& rng, double low, double high) { return low + (high - low) * (rng() % 1000001) / 1e6; }
double log_uniform(std::mt19937& rng, double low, double high) { return low * std::pow(high / low, uniform(rng, 0, 1)); }

// The hint source on the harness's hint port. At every frame hook, once hint_frame shows a new
// frame, it queues the source's beats for that frame. It keeps the last words admitted for each
// allocation and map frame, and the grants of the targets in the received maps.
struct CoopDriver {
  Harness& h;
  HintSource source;
  bool sending = true;
  bool started = false;
  uint32_t last_frame = 0;
  std::set<uint32_t> watched;
  std::map<std::pair<uint32_t, uint32_t>, uint32_t> admitted;
  std::map<std::pair<uint32_t, uint32_t>, int> granted;
  uint64_t outcomes[4] = {};
  // Called at every frame hook after the model's passes
  std::function<void()> after_passes;

  CoopDriver(Harness& harness, uint32_t seed) : h(harness), source(harness.onus, harness.params, seed) {}

  uint32_t full_frame(uint16_t frame) const {
    const uint32_t now = h.model.frame();
    return now + static_cast<int16_t>(frame - static_cast<uint16_t>(now));
  }

  void attach() {
    watched.clear();
    for (const auto& target : source.targets) watched.insert(target.first * kAllocStride + target.second);
    h.on_frame_hook = [this] {
      if (after_passes) after_passes();
      send();
    };
    h.on_hint = [this](const HintRecord& r) {
      outcomes[r.outcome]++;
      if (r.outcome == kHintAdmitted) admitted[{r.alloc(), full_frame(r.frame())}] = r.words();
    };
    h.on_map = [this](int p, const MapFrame& map, const std::vector<int64_t>&) {
      for (const MapAlloc& a : map.allocs) {
        const uint32_t index = p * kAllocStride + a.alloc;
        if (watched.count(index)) granted[{index, map.frame}] = a.len;
      }
    };
  }

  void detach() {
    h.on_frame_hook = nullptr;
    h.on_hint = nullptr;
    h.on_map = nullptr;
  }

  void send() {
    if (!sending || !h.model.frame_valid()) return;
    const uint32_t frame = full_frame(h.model.hint_frame());
    if (started && static_cast<int32_t>(frame - last_frame) <= 0) return;
    started = true;
    last_frame = frame;
    for (uint64_t beat : source.frame_beats(frame)) h.queue_hint(beat);
  }

  std::string tally() const {
    return std::to_string(outcomes[kHintAdmitted]) + " admitted, " + std::to_string(outcomes[kHintLate]) + " late, " +
           std::to_string(outcomes[kHintRange]) + " out of range";
  }
};

// Grant records of the model by port, allocation and pass frame
std::map<std::tuple<int, int, uint32_t>, const GrantRecord*> grants_by_pass(const Harness& h) {
  std::map<std::tuple<int, int, uint32_t>, const GrantRecord*> found;
  for (const GrantRecord& g : h.model.grants) found[{g.port, g.alloc, g.frame}] = &g;
  return found;
}

// A port on which pass 1 defers nothing: the worst credit of every allocation (fixed plus four
// times assured, or the minimum grant) adds up to 80% of the budget after the report words of
// every allocation and the overhead of every burst. One allocation in eight is cooperative, with
// four times the guaranteed words of the others on average and no data but its fronthaul. The
// others take best-effort excess, which brings the offered load to 150% of the usable frame.
PortSetup frame_port(Harness& h) {
  std::mt19937& rng = h.rng;
  PortSetup setup;
  const int count = std::min(h.params.allocs, 256);
  setup.onus = std::min(h.params.onus, count / 2);
  setup.guard = 16 + rng() % 9;
  setup.min_grant = 16 + rng() % 17;
  setup.offset = rng() % 4096;
  setup.allocations.resize(count);
  const double overhead = 2.0 * count + setup.onus * (setup.guard + 12.0 + 4.0);
  const double room = 0.8 * (kFrameBudget - overhead);

  // Sizes, scaled until the worst credit fills the room
  std::vector<double> size(count);
  for (int a = 0; a < count; ++a) size[a] = a % 8 == 0 ? uniform(rng, 2.0, 6.0) : uniform(rng, 0.5, 1.5);
  auto worst = [&](double scale) {
    double sum = 0;
    for (int a = 0; a < count; ++a) {
      const double g = size[a] * scale, fixed = a % 8 == 0 ? 0.2 * g : 0.5 * g;
      sum += std::max<double>(fixed + 4 * (g - fixed), setup.min_grant);
    }
    return sum;
  };
  double scale = 1.0;
  for (int step = 0; step < 20; ++step) scale *= room / worst(scale);

  double fronthaul = 0;
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    alloc.onu = static_cast<int>(static_cast<int64_t>(a) * setup.onus / count);
    const uint32_t g = static_cast<uint32_t>(std::max<double>(size[a] * scale, setup.min_grant));
    if (a % 8 == 0) {
      // Cooperative: assured only or mostly assured, some with excess weight
      alloc.coop = true;
      alloc.fixed = (a / 8) % 2 ? 0 : g / 5;
      alloc.assured = g - alloc.fixed;
      alloc.weight = (a / 8) % 3 ? 1 + rng() % 255 : 0;
      alloc.be = alloc.weight && rng() % 2;
      alloc.nonassured = static_cast<uint32_t>(uniform(rng, 0, 2.0 * g));
      alloc.max = static_cast<uint32_t>(uniform(rng, 0, 4.0 * g));
      alloc.poll = 0;
      alloc.rate = 0;
      fronthaul += g / 2.0;
    } else {
      alloc.fixed = g / 2;
      alloc.assured = g - alloc.fixed;
      alloc.weight = a % 7 == 3 ? 0 : 1 + rng() % 255;
      alloc.be = alloc.weight != 0;
      alloc.nonassured = static_cast<uint32_t>(uniform(rng, 0, 200));
      alloc.max = static_cast<uint32_t>(uniform(rng, 200, 4000));
      alloc.poll = rng() % 9;
    }
  }

  // Offered: allocations without excess at 1.5 to 2.5 times fixed plus assured, the others share
  // what is left of 150% with the cooperative allocations' fronthaul
  double taken = fronthaul, share_sum = 0;
  std::vector<double> share(count, 0.0);
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    if (alloc.coop) continue;
    if (alloc.weight == 0) {
      alloc.rate = (alloc.fixed + alloc.assured) * uniform(rng, 1.5, 2.5);
      taken += alloc.rate;
    } else {
      share[a] = uniform(rng, 0.5, 1.5);
      share_sum += share[a];
    }
  }
  for (int a = 0; a < count; ++a)
    if (share[a] > 0) {
      AllocSetup& alloc = setup.allocations[a];
      alloc.rate = std::max((1.5 * kFrameBudget - taken) * share[a] / share_sum, 1.2 * (alloc.fixed + alloc.assured));
    }
  return setup;
}

enum SlaKind { kFixedOnly = 0, kAssuredOnly, kFixedAssured };
enum Eligibility { kNoExcess = 0, kNonAssured, kNonAssuredBestEffort, kBestEffort };

// Every allocation of the port loaded, in the classes of sla_mixed: fixed plus assured adds up to
// 70% of the budget after the report words of 512 allocations and the overhead of every burst,
// three large allocations and the rest from the minimum grant up. Every allocation is offered at
// least its fixed plus assured, so that beyond 512 allocations pass 1 defers in every frame. One
// in eight is cooperative, hinted with its fixed plus assured in every frame, which is all the
// data it has.
PortSetup loaded_port(Harness& h, std::vector<int>& eligibility) {
  std::mt19937& rng = h.rng;
  PortSetup setup;
  const int count = h.params.allocs;
  setup.onus = std::min(h.params.onus, count);
  setup.guard = 16 + rng() % 9;
  setup.min_grant = count > 512 ? 16 : 16 + rng() % 17;
  setup.capacity = 36000 + rng() % 2881;
  setup.offset = rng() % 4096;
  setup.allocations.resize(count);
  eligibility.assign(count, kNoExcess);
  const int usable = std::min<int>(*setup.capacity, kFrameBudget);
  const int slots = std::min(count, kMaxAllocsFrame);
  const double budget = usable - 2.0 * slots - std::min(setup.onus, kMaxBurstsFrame) * (setup.guard + 16.0);
  const double target = 0.7 * budget;

  std::vector<double> size(count);
  std::vector<bool> large(count, false);
  large[count / 4 + 1] = large[count / 2 + 1] = large[3 * count / 4 + 1] = true;
  double large_sum = 0, small_sum = 0;
  for (int a = 0; a < count; ++a) {
    size[a] = large[a] ? uniform(rng, 400, 800) : log_uniform(rng, setup.min_grant, 200);
    (large[a] ? large_sum : small_sum) += size[a];
  }
  const double scale = (target - large_sum) / small_sum;
  for (int a = 0; a < count; ++a)
    if (!large[a]) size[a] = std::max<double>(size[a] * scale, setup.min_grant);

  double taken = 0, share_sum = 0;
  std::vector<double> share(count, 0.0);
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    alloc.onu = static_cast<int>(static_cast<int64_t>(a) * setup.onus / count);
    const int kind = a % 3;
    eligibility[a] = (a / 3) % 4;
    const uint32_t words = static_cast<uint32_t>(size[a]);
    if (kind == kFixedOnly) {
      alloc.fixed = words;
    } else if (kind == kAssuredOnly) {
      alloc.assured = words;
    } else {
      alloc.fixed = static_cast<uint32_t>(words * uniform(rng, 0.2, 0.8));
      alloc.assured = words - alloc.fixed;
    }
    alloc.weight = eligibility[a] == kNoExcess ? 0 : static_cast<uint32_t>(log_uniform(rng, 1, 255.99));
    alloc.nonassured = eligibility[a] == kBestEffort ? 0 : static_cast<uint32_t>(uniform(rng, 50, 3000));
    alloc.max = static_cast<uint32_t>(uniform(rng, 50, 4000));
    alloc.be = eligibility[a] == kNonAssuredBestEffort || eligibility[a] == kBestEffort ||
               (eligibility[a] == kNoExcess && rng() % 2);
    alloc.poll = kind == kAssuredOnly ? 1 + rng() % 4 : rng() % 9;
    alloc.coop = a % 8 == 0;
    const double guaranteed = alloc.fixed + alloc.assured;
    if (alloc.coop) {
      alloc.rate = 0;
      taken += guaranteed;
    } else if (eligibility[a] == kNoExcess) {
      alloc.rate = guaranteed * uniform(rng, 1.5, 2.5);
      taken += alloc.rate;
    } else {
      share[a] = guaranteed * uniform(rng, 0.6, 1.4);
      share_sum += share[a];
    }
  }
  for (int a = 0; a < count; ++a)
    if (share[a] > 0) {
      AllocSetup& alloc = setup.allocations[a];
      alloc.rate = std::max((1.5 * usable - taken) * share[a] / share_sum, 1.2 * (alloc.fixed + alloc.assured));
    }
  return setup;
}

// Print a port's population
void describe_port(Harness& h, int p, const PortSetup& setup) {
  double guaranteed = 0, offered = 0, worst = 0;
  int coop = 0;
  for (const AllocSetup& alloc : setup.allocations) {
    guaranteed += alloc.fixed + alloc.assured;
    offered += alloc.coop ? alloc.fixed + alloc.assured : alloc.rate;
    worst += std::max<double>(alloc.fixed + 4.0 * alloc.assured, setup.min_grant);
    coop += alloc.coop;
  }
  const int usable = std::min<int>(setup.capacity ? *setup.capacity : kFrameWords, kFrameBudget);
  char text[260];
  std::snprintf(text, sizeof(text),
                "port %d: %zu allocations (%d cooperative) on %d ONUs, fixed plus assured %.0f words, worst credit "
                "%.0f, offered up to %.1f%% of %d, guard %u, minimum grant %u, offset %d",
                p, setup.allocations.size(), coop, setup.onus, guaranteed, worst, 100.0 * offered / usable, usable,
                setup.guard, setup.min_grant, setup.offset);
  h.note(text);
}

}  // namespace

// H3: with pass 1 deferring nothing, every hinted word within the allocation's fixed plus
// assured credit is granted in the map of the hinted frame, with 10% of reports and 10% of
// hints lost. The hinted words arrive just before their frame, after the ONU's report of the
// frame before, so without the hint the assured part would wait for a report.
static void test_sla_coop_frame(Harness& h) {
  bring_up(h);
  h.onus.bad_report_rate = 0.05;
  h.onus.missing_rate = 0.05;
  std::vector<PortSetup> setups;
  for (int p = 0; p < h.params.ports; ++p) {
    setups.push_back(frame_port(h));
    setup_port(h, p, setups.back());
    describe_port(h, p, setups.back());
  }
  CoopDriver driver(h, h.seed * 31 + 7);
  driver.source.target_cooperative(h.params.ports);
  driver.source.mix.late = 0.05;
  driver.source.mix.missing = 0.05;
  driver.source.mix.duplicate = 0.02;
  driver.source.mix.stray = 0.01;
  driver.attach();
  h.hint_gap = 0.1;
  h.model.grants.clear();
  h.start_scheduler(every_port(h), kLead);
  const int frames = h.params.ports < kMaxPorts ? 20 : kSlaFrames;
  const uint32_t first = h.model.frame() + 12;
  const uint32_t last = first + frames;
  while (h.model.frame() <= last + 1) {
    h.wait_frames(std::min<int>(8, last + 2 - h.model.frame()));
    h.note("hints " + driver.tally() + ", maps compared " + std::to_string(h.maps_compared));
  }
  driver.sending = false;
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.wait_frames(kLead + 2);

  // Pass 1 deferred nothing in the passes of the window
  uint64_t short_passes = 0;
  for (const GrantRecord& g : h.model.grants)
    if (g.frame >= first && g.frame < last && g.short_reason != kNotShort) short_passes++;

  // Every admitted hint for a map frame of the window reached its pass, and its words within
  // fixed plus assured are in the map of that frame, in the design's map and in Pg of the model
  const auto by_pass = grants_by_pass(h);
  uint64_t hints = 0, not_taken = 0, hinted_words = 0, granted_words = 0, above_fixed = 0, short_hints = 0;
  int least_margin = 1 << 30;
  for (const auto& entry : driver.admitted) {
    const uint32_t index = entry.first.first, frame = entry.first.second, words = entry.second;
    if (frame < first + 1 + kLead || frame >= last + 1 + kLead) continue;
    const int p = index / kAllocStride, a = index % kAllocStride;
    const SlaEntry& s = h.onus.allocs[p][a].sla;
    hints++;
    auto pass = by_pass.find({p, a, frame - 1 - kLead});
    if (pass == by_pass.end() || !pass->second->hinted || pass->second->hint_words != words) {
      if (++not_taken <= 8)
        h.fail("the hint of " + std::to_string(words) + " words admitted for port " + std::to_string(p) +
               " allocation " + std::to_string(a) + " frame " + std::to_string(frame) + " was not taken by its pass");
      continue;
    }
    const uint32_t within = std::min(words, s.fixed + s.assured);
    auto seen = driver.granted.find({index, frame});
    const uint32_t len = seen == driver.granted.end() ? 0 : static_cast<uint32_t>(seen->second);
    hinted_words += within;
    granted_words += std::min(len, within);
    if (words > s.fixed) above_fixed += words - s.fixed;
    least_margin = std::min(least_margin, static_cast<int>(pass->second->guaranteed) - static_cast<int>(within));
    if (len < within || pass->second->guaranteed < within) {
      if (++short_hints <= 8)
        h.fail("port " + std::to_string(p) + " allocation " + std::to_string(a) + " hinted " + std::to_string(words) +
               " words for frame " + std::to_string(frame) + ", granted " + std::to_string(len) + " in that map (Pg " +
               std::to_string(pass->second->guaranteed) + ")");
    }
  }

  // The source's hints met the outcomes it meant them for
  const HintSource& source = driver.source;
  const uint64_t meant_admitted = source.on_time + source.duplicates;
  if (driver.outcomes[kHintAdmitted] != meant_admitted || driver.outcomes[kHintLate] != source.late ||
      driver.outcomes[kHintRange] != source.strays)
    h.fail("hint outcomes " + driver.tally() + ", the source meant " + std::to_string(meant_admitted) + " admitted, " +
           std::to_string(source.late) + " late and " + std::to_string(source.strays) + " out of range");

  const double share = hinted_words ? double(granted_words) / hinted_words : 0.0;
  std::printf("RESULT sla_coop_frame hinted_words_in_own_frame %.5f words %llu of %llu hints %llu "
              "words_above_fixed %llu least_pg_margin %d (target 1.0)\n",
              share, static_cast<unsigned long long>(granted_words), static_cast<unsigned long long>(hinted_words),
              static_cast<unsigned long long>(hints), static_cast<unsigned long long>(above_fixed), least_margin);
  std::printf("RESULT sla_coop_frame short_passes %llu hints_sent %llu late %llu missing %llu duplicates %llu "
              "strays %llu reports_bad %llu silent_bursts %llu fronthaul_words %llu\n",
              static_cast<unsigned long long>(short_passes), static_cast<unsigned long long>(source.beats_sent),
              static_cast<unsigned long long>(source.late), static_cast<unsigned long long>(source.missing),
              static_cast<unsigned long long>(source.duplicates), static_cast<unsigned long long>(source.strays),
              static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced),
              static_cast<unsigned long long>(h.onus.fronthaul_words));
  if (short_passes) h.fail("pass 1 left " + std::to_string(short_passes) + " allocations short, so the configuration defers");
  if (hints == 0 || hinted_words == 0) h.fail("no hint reached a pass of the window");
  if (source.late == 0 || source.missing == 0) h.fail("the source lost no hint");
  h.check_hint_counters();
  driver.detach();
  h.finish_traffic();
  h.check_hint_table(h.params.allocs <= 64 ? 0 : 256);
}

// H2: 150% offered load with every allocation of every port loaded and one in eight cooperative
// and hinted with its fixed plus assured in every frame. Beyond 512 allocations a port defers in
// every pass, and a deferred hinted allocation must catch up from its credit and reports. Every
// allocation is offered at least its fixed plus assured, so SlaWindow judges each on every word
// it was granted, with the credit it carried across the window's edges.
static void test_sla_coop(Harness& h) {
  bring_up(h);
  std::vector<std::vector<int>> eligibility(h.params.ports);
  std::vector<PortSetup> setups;
  std::vector<int> counts;
  for (int p = 0; p < h.params.ports; ++p) {
    setups.push_back(loaded_port(h, eligibility[p]));
    setup_port(h, p, setups.back());
    describe_port(h, p, setups.back());
    counts.push_back(static_cast<int>(setups.back().allocations.size()));
  }
  CoopDriver driver(h, h.seed * 31 + 11);
  driver.source.target_cooperative(h.params.ports);
  driver.source.volume = [&h](int p, int a, uint32_t) {
    const SlaEntry& s = h.onus.allocs[p][a].sla;
    return s.fixed + s.assured;
  };
  driver.attach();
  h.model.grants.clear();
  h.start_scheduler(every_port(h), kLead);
  SlaWindow window(h, h.model.frame() + 24);
  driver.after_passes = [&window] { window.after_passes(); };
  while (h.model.frame() <= window.last + 1) {
    h.wait_frames(std::min<int>(8, window.last + 2 - h.model.frame()));
    h.note("hints " + driver.tally() + ", maps compared " + std::to_string(h.maps_compared));
  }

  window.judge("sla_coop", counts);
  std::printf("RESULT sla_coop hints %s\n", driver.tally().c_str());
  const SlaFigures& f = window.all;
  const SlaFigures& coop = window.cooperative;
  if (f.strict == 0 || f.excess == 0 || coop.strict + coop.excess == 0)
    h.fail("the population lacks allocations with or without excess, or cooperative ones");
  if (f.less) h.fail(std::to_string(f.less) + " allocations were offered less than fixed plus assured");
  if (h.params.allocs > kMaxAllocsFrame && window.passes_deferred == 0) h.fail("pass 1 deferred nothing");
  if (window.passes_hinted == 0) h.fail("no pass took a hint");
  driver.after_passes = nullptr;
  driver.sending = false;
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.check_hint_counters();
  driver.detach();
  h.finish_traffic();
}

namespace {

// Write back what the hint record holds and zero its CE counter
void clear_hint_record(Harness& h) {
  const uint64_t status = h.read(record_reg(kRecHint, kRregStatus), false);
  if (status) h.write(record_reg(kRecHint, kRregStatus), status);
  h.write(record_reg(kRecHint, kRregMisc0), 0);
}

// The hint record's STATUS and ADDR against what a step expects, besides the model comparison
void expect_hint_record(Harness& h, uint64_t flags, int code, uint64_t addr, const std::string& step) {
  const uint64_t mask = kStAv | kStV | kStUe | kStOf | kStMv | kStCeMask | kStDe | kStCi;
  const uint64_t status = h.read(record_reg(kRecHint, kRregStatus), false);
  const uint64_t seen = h.read(record_reg(kRecHint, kRregAddr), false);
  h.note(step + ": hint record STATUS " + hex64(status) + " ADDR " + hex64(seen));
  if ((status & mask) != flags || (flags && (static_cast<int>(bits(status, 15, 8)) != code ||
                                             bits(status, 7, 0) != static_cast<uint64_t>(kSerrHint) || seen != addr)))
    h.fail(step + ": hint record STATUS " + hex64(status) + " ADDR " + hex64(seen) + ", expected flags " +
           hex64(flags) + " code " + std::to_string(code) + " ADDR " + hex64(addr));
}

bool hint_pending(Harness& h) { return h.read(record_reg(kRecHint, kRregPfgctl), false) & kPending; }

// Arm a stored error on one hint slot, fired at once, with no write of that slot near the zero
void arm_hint_stored(Harness& h, int kind, uint32_t index, int slot) {
  h.write(record_reg(kRecHint, kRregMisc1), index | (static_cast<uint64_t>(slot) << 16));
  h.write(record_reg(kRecHint, kRregPfgcdn), 20);
  h.write(record_reg(kRecHint, kRregPfgctl), 1 | (kind << 1));
  h.run_core_cycles(40);
  if (!hint_pending(h)) h.fail("PENDING not set after the countdown of a stored injection");
}

// The length granted to a watched allocation in the design's map of a frame, 0 for none
int granted_in(const CoopDriver& driver, int p, int a, uint32_t frame) {
  auto found = driver.granted.find({static_cast<uint32_t>(p * kAllocStride + a), frame});
  return found == driver.granted.end() ? 0 : found->second;
}

// Scrubber on at interval 5 until a line position of a frame, then off, with the model told of
// the walks
void scrub_until(Harness& h, uint32_t frame, int position, int walks) {
  const int64_t from = h.core_cycle * 81 / 125;
  h.write(kRegScrub, 1 | (5u << 16));
  wait_at(h, frame, position);
  h.write(kRegScrub, 5u << 16);
  h.run_core_cycles(16);
  h.model.scrub_walks(walks, from, h.core_cycle * 81 / 125);
}

}  // namespace

// H4 and K5: errors in the hint table. A double-bit flip on a pass read suppresses the allocation
// for that pass and records a UE with the slot's index and parity; a single-bit flip records a CE.
// Stored single- and double-bit errors, taken by a hint write and by a pass's clear, found by a
// host read of the hint window, by the scrubber and by the pass. Every step is checked against
// the model's records, maps and tables.
static void test_hint_errors(Harness& h) {
  bring_up(h);
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.fixed = 20;
  setup.assured = 400;
  setup.poll = 2;
  setup.load = 0.5;
  setup.coop_every = 1;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  // Allocations 1 and 2 of port 0 take hints by hand only
  CoopDriver driver(h, h.seed * 31 + 13);
  driver.source.target_cooperative(h.params.ports);
  driver.source.targets.erase(std::remove_if(driver.source.targets.begin(), driver.source.targets.end(),
                                             [](const std::pair<int, int>& t) { return t.first == 0 && (t.second == 1 || t.second == 2); }),
                              driver.source.targets.end());
  driver.attach();
  driver.watched.insert(1);
  driver.watched.insert(2);
  h.start_scheduler(every_port(h), kLead);
  h.wait_frames(3);
  h.check_records();

  // Read flips: double-bit, then single-bit, each at the first slot that the next pass reads
  for (int kind = 2; kind >= 1; --kind) {
    wait_line(h, 36000);
    const int a = h.model.port[0].rotation;
    const uint32_t pass_frame = h.model.frame() + 1;
    const uint32_t map_frame = pass_frame + 1 + kLead;
    const uint64_t addr = a | (static_cast<uint64_t>(map_frame & 1) << 16);
    h.note(std::string("injecting a ") + (kind == 2 ? "double" : "single") + "-bit flip into the hint read of pass " +
           std::to_string(pass_frame) + ", expected at port 0 allocation " + std::to_string(a));
    h.write(record_reg(kRecHint, kRregPfgcdn), 50);
    h.write(record_reg(kRecHint, kRregPfgctl), 1 | (kind << 1));
    wait_at(h, pass_frame + 1, 20000);
    h.check_records();
    expect_hint_record(h, kStAv | kStV | kStMv | (kind == 2 ? kStUe : kStCe), kind == 2 ? kCodeDoubleBit : kCodeSingleBit,
                       addr, kind == 2 ? "double-bit flip on a pass read" : "single-bit flip on a pass read");
    const int len = granted_in(driver, 0, a, map_frame);
    const int next = granted_in(driver, 0, a, map_frame + 1);
    h.note("allocation " + std::to_string(a) + " granted " + std::to_string(len) + " words in frame " +
           std::to_string(map_frame) + " and " + std::to_string(next) + " in the next");
    if (kind == 2 && len != 0) h.fail("the allocation with an uncorrectable hint read was granted");
    if (kind == 1 && len == 0) h.fail("the allocation with a corrected hint read was not granted");
    if (next == 0) h.fail("the allocation was not granted in the frame after the flip");
    clear_hint_record(h);
  }

  // Stored errors taken by a hint write: a host read of the slot, then the pass that reads it
  for (int kind = 3; kind <= 4; ++kind) {
    const bool single = kind == 3;
    const int a = single ? 1 : 2;
    wait_line(h, 20000);
    const uint32_t frame = h.model.frame() + 2 + kLead;
    const int slot = frame & 1;
    const uint64_t addr = a | (static_cast<uint64_t>(slot) << 16);
    const std::string what = std::string(single ? "single" : "double") + "-bit error in the slot of allocation " +
                             std::to_string(a) + " for frame " + std::to_string(frame);
    h.note("arming a stored " + what + ", taken by the hint write");
    arm_hint_stored(h, kind, a, slot);
    const uint32_t pass_frame = h.model.frame() + 1;
    h.queue_hint(0, a, frame, 300 + a);
    h.wait_hints_idle(kCoreCyclesPerFrame);
    h.run_core_cycles(16);
    if (hint_pending(h)) h.fail("the hint write did not take the " + what);
    const uint64_t word = h.read(kTblHint + 16 * a + 8 * slot, false);
    HintSlot written;
    written.valid = true;
    written.stamp = frame & 0xFF;
    written.words = 300 + a;
    if (single && (h.last_resp != kRespOkay || word != written.pack()))
      h.fail("host read of the " + what + " answered " + std::to_string(h.last_resp) + " with " + hex64(word));
    if (!single && (h.last_resp != kRespSlverr || word != 0))
      h.fail("host read of the " + what + " answered " + std::to_string(h.last_resp) + " with " + hex64(word) +
             ", expected SLVERR and zero data");
    h.check_records();
    expect_hint_record(h, kStAv | kStV | kStMv | (single ? kStCe : kStUe), single ? kCodeSingleBit : kCodeHostRead, addr,
                       "host read of the " + what);
    clear_hint_record(h);

    // The pass that builds the frame reads the slot, and its clear writes it good
    wait_at(h, pass_frame, 20000);
    h.check_records();
    expect_hint_record(h, kStAv | kStV | kStMv | (single ? kStCe : kStUe), single ? kCodeSingleBit : kCodeDoubleBit,
                       addr, "pass read of the " + what);
    const int len = granted_in(driver, 0, a, frame);
    h.note("allocation " + std::to_string(a) + " granted " + std::to_string(len) + " words in frame " + std::to_string(frame));
    if (single && len < 300 + a) h.fail("the corrected hint was not granted in its frame");
    if (!single && len != 0) h.fail("the allocation with a double-bit hint slot was granted in its frame");
    h.read(kTblHint + 16 * a + 8 * slot);
    h.check_records();
    clear_hint_record(h);
  }

  // Stored errors taken by a pass's clear of an empty slot: the scrubber finds them before the
  // next pass of that parity, which then reads a double-bit one as a UE and suppresses
  for (int kind = 3; kind <= 4; ++kind) {
    const bool single = kind == 3;
    const int a = 1;
    wait_line(h, 20000);
    const uint32_t frame = h.model.frame() + 2 + kLead;
    const int slot = frame & 1;
    const uint64_t addr = a | (static_cast<uint64_t>(slot) << 16);
    const std::string what = std::string(single ? "single" : "double") + "-bit error in the empty slot of allocation " +
                             std::to_string(a) + " of parity " + std::to_string(slot);
    const uint32_t pass_frame = h.model.frame() + 1;
    h.note("arming a stored " + what + ", taken by the clear of pass " + std::to_string(pass_frame));
    arm_hint_stored(h, kind, a, slot);
    wait_at(h, pass_frame, 20000);
    if (hint_pending(h)) h.fail("the pass's clear did not take the " + what);
    h.check_records();
    expect_hint_record(h, 0, 0, 0, "clear that took the " + what);
    scrub_until(h, pass_frame + 1, 36000, 2);
    h.check_records();
    expect_hint_record(h, kStAv | kStV | kStMv | (single ? kStCe : kStUe | kStOf), single ? kCodeSingleBit : kCodeDoubleBit,
                       addr, "scrubber over the " + what);
    clear_hint_record(h);
    wait_at(h, pass_frame + 2, 20000);
    h.check_records();
    if (single)
      expect_hint_record(h, 0, 0, 0, "next pass of parity " + std::to_string(slot) + " after the correction");
    else
      expect_hint_record(h, kStAv | kStV | kStMv | kStUe, kCodeDoubleBit, addr,
                         "next pass of parity " + std::to_string(slot) + " over the " + what);
    const int len = granted_in(driver, 0, a, frame + 2);
    h.note("allocation " + std::to_string(a) + " granted " + std::to_string(len) + " words in frame " +
           std::to_string(frame + 2));
    if (!single && len != 0) h.fail("the allocation with a double-bit hint slot was granted");
    if (single && len == 0) h.fail("the allocation was not granted after the scrubber's correction");
    h.read(kTblHint + 16 * a + 8 * slot);
    h.check_records();
    clear_hint_record(h);
  }

  driver.sending = false;
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.check_hint_counters();
  const HintCounts& c = h.model.hint_count;
  std::printf("RESULT hint_errors hints %s used %llu suppressed %llu stored_writes %llu maps %llu\n",
              driver.tally().c_str(), static_cast<unsigned long long>(c.used_total),
              static_cast<unsigned long long>(c.suppressed), static_cast<unsigned long long>(h.model.stored_writes_taken),
              static_cast<unsigned long long>(h.maps_compared));
  if (c.suppressed < 2) h.fail("fewer than two allocations were suppressed by a bad hint slot");
  driver.detach();
  h.finish_traffic();
  h.check_hint_table(0);
}

namespace {

// Light traffic that ends early in the frame, so that a line reset late in it cuts no burst
PortSetup reset_port(const Harness& h) {
  PortSetup setup;
  setup.onus = std::min(8, h.params.onus);
  setup.allocs = std::min(32, h.params.allocs);
  setup.fixed = 40;
  setup.assured = 300;
  setup.nonassured = 100;
  setup.max = 100;
  setup.poll = 2;
  setup.load = 0.3;
  setup.coop_every = 2;
  setup.capacity = 20000;
  return setup;
}

// Hinted passes of allocations of the model from a pass frame on
uint64_t hinted_since(const Harness& h, uint32_t from) {
  uint64_t count = 0;
  for (const GrantRecord& g : h.model.grants) count += g.frame >= from && g.hinted;
  return count;
}

}  // namespace

// K6 and K7, and the hint rules of the other resets and modes, against the model: a core reset in
// mid-stream, a line reset in a hinted frame, an SLA commit that sets and clears coop under
// traffic, a port disabled and the scheduler stopped with hints in the table, and overrun ticks
// from line resets with a hint waiting
static void test_hint_resets(Harness& h) {
  bring_up(h);
  PortSetup setup = reset_port(h);
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  CoopDriver driver(h, h.seed * 31 + 17);
  driver.source.target_cooperative(h.params.ports);
  driver.source.mix.duplicate = 0.05;
  driver.attach();
  h.hint_gap = 0.2;
  h.start_scheduler(every_port(h), kLead);
  h.wait_frames(3);
  h.note("hints " + driver.tally());

  // Line reset in a hinted frame: 16 line cycles after the frame's bursts, once FRAME shows its
  // tick. The frame that the reset starts uses the hints as written and discards its reports.
  {
    wait_line(h, 36000);
    const uint32_t cut = h.model.frame();
    if (h.read(kRegFrame, false) != cut) h.fail("FRAME does not show the tick of the frame to cut");
    wait_at(h, cut, 36500);
    uint64_t discarded_before = 0;
    for (int p = 0; p < h.params.ports; ++p) discarded_before += h.model.port[p].reports_discarded;
    h.line_reset_pulse(26);
    const uint32_t started = cut + 1;
    wait_at(h, started + 2, 20000);
    uint64_t discarded = 0;
    for (int p = 0; p < h.params.ports; ++p) discarded += h.model.port[p].reports_discarded;
    uint64_t hinted = 0;
    for (const GrantRecord& g : h.model.grants) hinted += g.frame == started && g.hinted;
    h.note("line reset ended frame " + std::to_string(cut) + ": pass " + std::to_string(started) + " took " +
           std::to_string(hinted) + " hints, " + std::to_string(discarded - discarded_before) + " reports discarded");
    if (hinted == 0) h.fail("the pass of the frame that the line reset started took no hint");
    if (discarded == discarded_before) h.fail("no report of the frame that the line reset started was discarded");
    h.check_records();
    h.check_hint_counters();
  }

  // SLA commit that sets coop on every other allocation and clears it on the cooperative ones,
  // with the source hinting all of them
  {
    driver.source.targets.clear();
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 0; a < setup.allocs; ++a) driver.source.targets.push_back({p, a});
    driver.attach();
    h.wait_frames(2);
    wait_line(h, 20000);
    const uint64_t ignored_before = h.model.hint_count.ignored;
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 0; a < setup.allocs; ++a) {
        SlaEntry& s = h.onus.allocs[p][a].sla;
        s.coop = !s.coop;
        queue_sla(h, p, a);
      }
    h.drain_axi();
    const uint32_t commit_pass = h.model.frame() + 1;
    h.write(kRegCommit, every_port(h));
    wait_at(h, commit_pass + 3, 20000);
    uint64_t now_coop = 0;
    for (const GrantRecord& g : h.model.grants) now_coop += g.frame >= commit_pass && g.hinted && g.alloc % 2;
    h.note("commit at pass " + std::to_string(commit_pass) + " swapped coop: " + std::to_string(now_coop) +
           " hinted passes of the newly cooperative allocations, hints ignored " +
           std::to_string(h.model.hint_count.ignored - ignored_before));
    if (now_coop == 0) h.fail("no allocation made cooperative by the commit took a hint");
    if (h.model.hint_count.ignored == ignored_before) h.fail("no hint was ignored");
    h.check_hint_counters();
    h.check_records();
  }

  // A port disabled with hints in its slots, then the scheduler stopped, each for three frames
  {
    const int victim = h.params.ports > 1 ? 1 : 0;
    wait_line(h, 20000);
    h.ports_unchecked = 1u << victim;
    h.write(port_block(victim) + kPregCtrl, 0);
    const uint32_t off = h.model.frame() + 1;
    wait_at(h, off + 2, 33000);
    h.check_hint_table(0);
    h.note("port " + std::to_string(victim) + " disabled with its hints kept, " + driver.tally());
    wait_line(h, 20000);
    h.write(port_block(victim) + kPregCtrl, 1);
    h.wait_frames(3);

    wait_line(h, 20000);
    const uint32_t stopped = h.model.frame() + 1;
    h.write(kRegCtrl, kLead << 1);
    wait_at(h, stopped + 2, 33000);
    h.check_hint_table(0);
    h.note("scheduler stopped from tick " + std::to_string(stopped) + " with hints sent, hint_frame " +
           std::to_string(h.hint_frame()));
    wait_line(h, 20000);
    const uint32_t restart = h.model.frame() + 1;
    h.write(kRegCtrl, 1 | (kLead << 1));
    wait_at(h, restart + 2, 20000);
    if (hinted_since(h, restart) == 0) h.fail("no pass took a hint after the scheduler restarted");
    h.check_hint_counters();
    h.check_records();
  }

  // Core reset in mid-stream: the source keeps offering through the reset, and the harness fails
  // any handshake while it is asserted and any tready before initialization has finished. The
  // held hints are for a frame far past hint_frame after the reset.
  {
    wait_line(h, 20000);
    const uint16_t frame = h.hint_frame();
    if (static_cast<uint16_t>(frame - kHintResetFrame) < kHintAhead) h.fail("the test reached the core reset too early");
    driver.sending = false;
    h.hint_gap = 0.0;
    h.hint_hold_through_reset = true;
    const size_t before = h.model.hint_log.size();
    for (int i = 0; i < 400; ++i) h.queue_hint(i % h.params.ports, (2 * i / h.params.ports) % setup.allocs, frame, 100 + i);
    h.run_until([&] { return h.model.hint_log.size() >= before + 100; }, kCoreCyclesPerFrame, "hints taken");
    h.core_reset_assert();
    const size_t held = h.hints_queued();
    h.run_core_cycles(40);

    // Reads presented at the release: the hint counters at once, a hint slot once
    // initialization has ended
    auto counters = h.queue_read(kRegHints);
    counters->any_time = true;
    auto slot = h.queue_read(kTblHint + 8);
    slot->any_time = true;
    h.core_reset_release();
    const int64_t released = h.core_cycle;
    h.run_until([&] { return slot->done; }, 4 * kCoreCyclesPerFrame, "reads presented at the core reset's release");
    h.note("reads presented at the release answered after " + std::to_string(counters->completed - released) +
           " cycles (HINTS) and " + std::to_string(slot->completed - released) + " cycles (hint slot)");
    h.wait_init_done();
    const int64_t init_seen = h.core_cycle;
    h.read(kRegHintUse);
    h.read(kRegHintDiscards);
    h.wait_hints_idle(kCoreCyclesPerFrame);
    h.hint_hold_through_reset = false;
    const HintCounts& c = h.model.hint_count;
    h.note(std::to_string(held) + " hints held through the core reset, tready first high " +
           std::to_string(h.model.hint_first_ready() - released) + " cycles after the release and INIT_DONE read " +
           std::to_string(init_seen - released) + " cycles after it: " + std::to_string(c.admitted) + " admitted, " +
           std::to_string(c.late) + " late, " + std::to_string(c.range) + " out of range");
    if (c.admitted + c.late + c.range != held)
      h.fail(std::to_string(held) + " hints held through the reset, " + std::to_string(c.admitted + c.late + c.range) +
             " decided after it");
    if (c.range != held) h.fail("the held hints were not all out of range against hint_frame after the reset");
    h.check_hint_counters();
    h.check_hint_table(h.params.allocs <= 64 ? 0 : 128);
  }

  // Overrun ticks with a hint waiting: port 0 alone with every allocation and its boundary at
  // 3,000 words, and line resets just before it. A hint for H + 1 waits for the running pass. After one
  // overrun tick it still waits for that pass; after two, hint_frame has passed it and it is late.
  int overruns = 0, lates = 0, doubles = 0;
  {
    PortSetup full = reset_port(h);
    full.allocs = h.params.allocs;
    full.onus = h.params.onus;
    full.offset = 3000;
    full.capacity.reset();
    full.load = 0.5;
    setup_port(h, 0, full);
    driver.source.target_cooperative(1);
    driver.attach();
    driver.started = false;
    driver.sending = true;
    h.hint_gap = 0.2;
    h.start_scheduler(1, kLead);
    h.wait_frames(3);
    for (int round = 0; round < 2; ++round) {
      const int resets = round + 1;
      driver.sending = false;
      h.wait_hints_idle(kCoreCyclesPerFrame);
      wait_line(h, 2900);
      const uint16_t frame = h.hint_frame();
      const size_t from = h.model.hint_log.size();
      h.queue_hint(0, 2, frame + 1, 777);
      h.run_core_cycles(20);
      int seen = 0;
      for (int r = 0; r < resets; ++r) {
        const uint64_t before = h.model.overruns;
        h.note("line reset " + std::to_string(r + 1) + " of " + std::to_string(resets) + " with a hint for frame " +
               std::to_string(static_cast<uint16_t>(frame + 1)) + " waiting");
        h.line_reset_pulse(26);
        h.run_until([&] { return h.model.tick_open(); }, 4000, "the tick after the line reset");
        h.run_core_cycles(20);
        auto stats = h.queue_read_first(kRegDbaStats);
        h.run_until([&] { return stats->done; }, 2000, "DBA_STATS");
        const bool overrun = bits(stats->result, 47, 32) != (before & 0xFFFF);
        h.model.resolve_tick(overrun);
        overruns += overrun;
        seen += overrun;
        h.note(std::string("the tick after the reset ") + (overrun ? "was" : "was not") + " an overrun");
      }
      h.wait_hints_idle(2 * kCoreCyclesPerFrame);
      const HintRecord* hint = nullptr;
      for (size_t i = from; i < h.model.hint_log.size(); ++i)
        if (h.model.hint_log[i].words() == 777) hint = &h.model.hint_log[i];
      if (!hint) {
        h.fail("the waiting hint was never decided");
        continue;
      }
      h.note("the hint waited " + std::to_string(hint->waited) + " cycles and was " + hint_outcome_name(hint->outcome) +
             " against hint_frame " + std::to_string(hint->frame_seen));
      if (hint->waited == 0) h.fail("the hint for H + 1 did not wait for the running pass");
      if (resets == 1 && hint->outcome != kHintAdmitted) h.fail("the hint was not admitted after one reset");
      if (seen == 2) {
        doubles++;
        if (hint->outcome != kHintLate) h.fail("two overrun ticks passed the waiting hint, and it was not late");
      }
      lates += hint->outcome == kHintLate;
      driver.sending = true;
      h.wait_frames(3);
      h.check_records();
      const uint64_t status = h.read(record_reg(0, kRregStatus), false);
      if (status) h.write(record_reg(0, kRregStatus), status);
    }
  }
  std::printf("RESULT hint_resets overrun_ticks %d rounds_with_two %d late_after_overruns %d hints_admitted %llu late "
              "%llu range %llu used %llu ignored %llu maps %llu\n",
              overruns, doubles, lates, static_cast<unsigned long long>(h.model.hint_count.admitted),
              static_cast<unsigned long long>(h.model.hint_count.late), static_cast<unsigned long long>(h.model.hint_count.range),
              static_cast<unsigned long long>(h.model.hint_count.used_total),
              static_cast<unsigned long long>(h.model.hint_count.ignored), static_cast<unsigned long long>(h.maps_compared));
  if (overruns == 0) h.fail("no tick found the pass running; the overrun case was not reached");
  driver.sending = false;
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.check_hint_counters();
  driver.detach();
  h.finish_traffic();
}

void register_coop_tests(std::map<std::string, TestFunction>& tests) {
  tests["sla_coop_frame"] = test_sla_coop_frame;
  tests["sla_coop"] = test_sla_coop;
  tests["hint_errors"] = test_hint_errors;
  tests["hint_resets"] = test_hint_resets;
}

}  // namespace eld
