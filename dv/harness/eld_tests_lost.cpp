// Guaranteed service through lost reports

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"
#include "eld_sla_window.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

constexpr int kOtherCount = 40;
constexpr double kOfferedLoad = 1.5;

// Frames that a run may take at most, about twice what it needs
constexpr int kRunFrames = 200;

// Frames after the last loss that a target's last grant period starts at the earliest
constexpr uint32_t kSettleFrames = 16;

// A target is assured only at poll 4 without excess weight, alone on its ONU, and offered exactly
// its assured words in every frame from the burst of a poll on. From its first burst at or after
// event frames from the load's start, the reports of its next losses bursts fail their CRC. The
// window targets lose one report each in the same burst frame, and the pass that finds them lost
// also places a discovery window of 65,535 words, so that pass and the next leave no budget. A
// target without losses is a control.
struct ServiceTarget {
  const char* what;
  uint32_t assured;
  int losses;
  bool window;
  uint32_t event;
};

const ServiceTarget kRunTargets[] = {
    {"run of 5", 158, 5, false, 16},
    {"run of 8", 95, 8, false, 16},
    {"run of 5", 240, 5, false, 22},
    {"run of 8", 189, 8, false, 22},
    {"no loss", 120, 0, false, 0},
};

const ServiceTarget kWindowTargets[] = {
    {"lost under a window", 189, 1, true, 16},
    {"lost under a window", 240, 1, true, 16},
    {"window alone", 158, 0, false, 0},
    {"window alone", 95, 0, false, 0},
};

constexpr uint32_t kPoll = 4;
constexpr uint32_t kWindowLength = 65535;

// Progress of one target: the map frame of its load's start, the map frames of its lost bursts,
// and the oldest report that the model's passes held
struct ServiceProgress {
  bool loaded = false;
  uint32_t load_frame = 0;
  std::vector<uint32_t> lost;
  uint32_t oldest = 0;

  int placed() const { return static_cast<int>(lost.size()); }
  uint32_t first_loss() const { return lost.empty() ? 0 : lost.front(); }
  uint32_t last_loss() const { return lost.empty() ? 0 : lost.back(); }
};

// One port: the targets on ONUs 0 up, then 40 others of every kind on the ONUs after them, one to
// three to an ONU, with fixed plus assured adding up to 55% of the budget and offered the rest of
// 150% of the capacity
PortSetup service_port(Harness& h, const ServiceTarget* targets, int count) {
  std::mt19937& rng = h.rng;
  auto uniform = [&](double low, double high) { return low + (high - low) * (rng() % 1000001) / 1e6; };

  PortSetup setup;
  const int total = count + kOtherCount;
  setup.capacity = 20000;
  setup.guard = 16;
  setup.min_grant = 16;
  setup.offset = rng() % 4096;
  setup.allocations.resize(total);
  setup.onu_rates.assign(h.params.onus, 0);

  // Targets, offered nothing until a poll's burst
  double target_sum = 0;
  for (int t = 0; t < count; ++t) {
    AllocSetup& alloc = setup.allocations[t];
    alloc.assured = targets[t].assured;
    alloc.poll = kPoll;
    alloc.onu = t;
    target_sum += targets[t].assured;
  }
  assign_owners(setup, rng, h.params.onus, count, count);

  // Sizes and classes of the others, each with its share of the load
  std::vector<double> share(total, 0.0);
  double share_sum = 0;
  draw_others(setup, rng, count, target_sum, [&](int a, AllocSetup& alloc) {
    share[a] = (alloc.fixed + alloc.assured) * uniform(0.6, 1.4);
    share_sum += share[a];
  });

  // Loads of the others: the rest of 150% of the capacity, at least 1.2 times fixed plus assured
  const double rest = kOfferedLoad * *setup.capacity - target_sum;
  for (int a = count; a < total; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    alloc.rate = std::max(rest * share[a] / share_sum, 1.2 * (alloc.fixed + alloc.assured));
  }
  return setup;
}

}  // namespace

// Targets offered exactly their assured words in steady service beside others that take the rest
// of 150% of the capacity and lose 2.5% of their reports to a bad CRC and 2.5% of their bursts.
// Each target is judged on the growth of its words waiting for a grant, from before its losses to
// a grant period that starts at least 64 frames after its first loss, as QueueGrowth gives.
static void lost_service(Harness& h, const char* name, int lead, const ServiceTarget* targets, int count) {
  h.power_on();
  h.wait_init_done();
  h.onus.bad_report_rate = 0.025;
  h.onus.missing_rate = 0.025;
  const int ports = h.params.ports;
  for (int p = 0; p < ports; ++p) {
    PortSetup setup = service_port(h, targets, count);
    setup_port(h, p, setup);
    double guaranteed = 0, offered = 0;
    for (const AllocSetup& alloc : setup.allocations) {
      guaranteed += alloc.fixed + alloc.assured;
      offered += alloc.rate;
    }
    for (int t = 0; t < count; ++t) offered += targets[t].assured;
    char text[200];
    std::snprintf(text, sizeof(text),
                  "port %d: %zu allocations on %d ONUs, %d targets, fixed plus assured %.0f words (%.1f%% of %u), "
                  "offered %.1f%%, offset %d",
                  p, setup.allocations.size(), setup.onus, count, guaranteed, 100.0 * guaranteed / *setup.capacity,
                  *setup.capacity, 100.0 * offered / *setup.capacity, setup.offset);
    h.note(text);
    if (offered + 1 < kOfferedLoad * *setup.capacity)
      h.fail("port " + std::to_string(p) + " is offered less than 150% load");
  }

  h.model.grants.clear();
  h.start_scheduler((1u << ports) - 1, lead);
  h.run_until([&] { return !h.model.grants.empty(); }, 3 * kCoreCyclesPerFrame, "the first pass");
  const uint32_t start = h.model.grants.front().frame;
  const uint32_t load_from = start + 5 + lead;
  h.note("first pass " + std::to_string(start) + ", target loads from the first poll burst at or after map frame " +
         std::to_string(load_from));

  QueueGrowth growth(h);
  for (int p = 0; p < ports; ++p)
    for (int t = 0; t < count; ++t) growth.watch(p, t);
  std::vector<std::vector<ServiceProgress>> progress(ports, std::vector<ServiceProgress>(count));

  // Map frames of each port's window, by the map frame of the lost burst that placed it
  std::vector<std::vector<uint32_t>> windows(ports);
  bool has_window = false;
  for (int t = 0; t < count; ++t) has_window |= targets[t].window;
  std::vector<std::map<uint32_t, std::string>> window_seen(ports);

  // Start the loads at a poll's burst, place the losses, and keep the random losses off the
  // targets' other bursts with a fault of no effect (0 words early)
  h.before_plan = [&](int p, const MapFrame& map) {
    // Lose the reports of every window target together, in the first map from their event on
    // that holds a burst of each, so that one window covers them all
    bool together = has_window && windows[p].empty();
    for (int t = 0; t < count && together; ++t) {
      if (!targets[t].window) continue;
      bool present = false;
      for (const MapBurst& burst : map.bursts) present |= burst.onu == t;
      const ServiceProgress& done = progress[p][t];
      together = present && done.loaded && static_cast<int32_t>(map.frame - (done.load_frame + targets[t].event)) >= 0;
    }

    for (const MapBurst& burst : map.bursts) {
      if (burst.onu >= count) continue;
      const ServiceTarget& target = targets[burst.onu];
      ServiceProgress& done = progress[p][burst.onu];
      FaultRequest request;
      request.kind = kFaultEarly;
      const bool due = done.placed() > 0 || static_cast<int32_t>(map.frame - (done.load_frame + target.event)) >= 0;
      if (!done.loaded && static_cast<int32_t>(map.frame - load_from) >= 0) {
        done.loaded = true;
        done.load_frame = map.frame;
        h.onus.allocs[p][burst.onu].rate = target.assured;
      } else if (done.loaded && done.placed() < target.losses && (target.window ? together : due)) {
        done.lost.push_back(map.frame);
        request.kind = kFaultBadCrc;
      }
      h.onus.faults[{p, map.frame}][burst.onu] = request;
    }
    if (together) windows[p].push_back(map.frame);
  };

  // Take the queues, request each window while pass X runs for a loss in map frame X, so that pass
  // X + 1 takes it, and keep what the maps of the window and its remainder carried
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    growth.after_plan(p, map);
    for (uint32_t lost : windows[p]) {
      if (map.frame == lost + 1 + lead) {
        h.note("port " + std::to_string(p) + ": discovery window of " + std::to_string(kWindowLength) +
               " words requested for the pass that reads the report of map frame " + std::to_string(lost));
        h.queue_write(port_block(p) + kPregWindow, window_request(kWinDiscovery, 0, kWindowLength, false));
      }
      if (map.frame == lost + 2 + lead || map.frame == lost + 3 + lead) {
        char text[96];
        std::snprintf(text, sizeof(text), "kind %d length %d%s", map.window_kind, map.window_len,
                      map.window_continued ? " continued" : "");
        window_seen[p][map.frame] = text;
      }
    }
  };

  // Take the oldest report of each target
  h.on_frame_hook = [&] {
    for (int p = 0; p < ports; ++p)
      for (int t = 0; t < count; ++t)
        progress[p][t].oldest = std::max(progress[p][t].oldest, h.model.state[p][t].age);
  };

  // Run until each target has a whole grant period from 64 frames after the port's first loss and
  // kSettleFrames after its own last loss
  auto event_of = [&](int p) {
    uint32_t first = 0;
    bool any = false;
    for (int t = 0; t < count; ++t)
      if (targets[t].losses && progress[p][t].placed()) {
        first = any ? std::min(first, progress[p][t].first_loss()) : progress[p][t].first_loss();
        any = true;
      }
    return first;
  };
  auto settled_of = [&](int p, int t) {
    const ServiceProgress& done = progress[p][t];
    if (!targets[t].losses) return event_of(p) + kSlaFrames;
    return std::max(done.first_loss() + kSlaFrames, done.last_loss() + kSettleFrames);
  };
  auto done = [&] {
    for (int p = 0; p < ports; ++p)
      for (int t = 0; t < count; ++t) {
        if (progress[p][t].placed() < targets[t].losses || event_of(p) == 0) return false;
        if (static_cast<int32_t>(growth.last_frame(p, t) - (settled_of(p, t) + 2 * kPoll)) < 0) return false;
      }
    return true;
  };
  h.run_until(done, (kRunFrames + lead) * static_cast<int64_t>(kCoreCyclesPerFrame),
              "every target's last grant period");
  h.before_plan = nullptr;
  h.on_map = nullptr;
  h.on_frame_hook = nullptr;

  // Check that each target reached its case: every loss placed and found lost by the pass that
  // read it, its newest good report as old as its run, and the window placed by the pass that
  // found the loss, which granted nothing
  std::map<std::pair<int, uint32_t>, const GrantRecord*> passes;
  for (const GrantRecord& g : h.model.grants)
    if (g.alloc < count) passes[{g.port * count + g.alloc, g.frame}] = &g;
  for (int p = 0; p < ports; ++p)
    for (int t = 0; t < count; ++t) {
      const ServiceTarget& target = targets[t];
      const ServiceProgress& done_t = progress[p][t];
      const std::string label = "port " + std::to_string(p) + " allocation " + std::to_string(t);
      if (!done_t.loaded) h.fail(label + " never had a poll's burst to start its load");
      if (done_t.placed() != target.losses)
        h.fail(label + " lost " + std::to_string(done_t.placed()) + " of its " + std::to_string(target.losses) +
               " reports");
      if (done_t.oldest < static_cast<uint32_t>(std::min(target.losses, 15)))
        h.fail(label + " held a report of age at most " + std::to_string(done_t.oldest) + ", not " +
               std::to_string(target.losses));
      for (uint32_t lost : done_t.lost) {
        auto found = passes.find({p * count + t, lost + 1});
        if (found == passes.end() || !found->second->lost)
          h.fail(label + ": pass " + std::to_string(lost + 1) + " did not find the report of map frame " +
                 std::to_string(lost) + " lost");
        else if (target.window && found->second->total != 0)
          h.fail(label + ": pass " + std::to_string(lost + 1) + " granted " + std::to_string(found->second->total) +
                 " words under the window");
      }
      if (!target.window || done_t.lost.empty()) continue;
      const uint32_t own = done_t.first_loss() + 2 + lead;
      const std::string want_own = "kind " + std::to_string(kWinDiscovery) + " length " + std::to_string(kWindowLength);
      const std::string want_rest = "kind " + std::to_string(kWinDiscovery) + " length " +
                                    std::to_string(kWindowLength - kFrameWords) + " continued";
      if (window_seen[p][own] != want_own || window_seen[p][own + 1] != want_rest)
        h.fail(label + ": map frames " + std::to_string(own) + " and " + std::to_string(own + 1) + " carried " +
               window_seen[p][own] + " and " + window_seen[p][own + 1] + ", not " + want_own + " and " + want_rest);
    }

  // Judge each target and print its figures
  int misses = 0;
  for (int p = 0; p < ports; ++p)
    for (int t = 0; t < count; ++t) {
      const ServiceTarget& target = targets[t];
      const ServiceProgress& done_t = progress[p][t];
      const uint32_t event = target.losses ? done_t.first_loss() : event_of(p);
      const QueueGrowthFigures f = growth.judge(p, t, event, settled_of(p, t));
      std::printf("RESULT %s lead %d port %d allocation %d (%s): assured %u poll %u, load from map frame %u, "
                  "%d lost from map frame %u, report age up to %u: %s%s\n",
                  name, lead, p, t, target.what, target.assured, kPoll, done_t.load_frame, done_t.placed(), event,
                  done_t.oldest,
                  QueueGrowth::describe(f, target.assured).c_str(), f.miss ? " MISS" : "");
      const std::string label = "port " + std::to_string(p) + " allocation " + std::to_string(t);
      if (!f.judged) h.fail(label + " was not judged: " + f.why);
      if (f.miss) {
        if (++misses == 1) growth.print_frames(p, t, f.before_from, event + 3 * kSettleFrames);
        char text[160];
        std::snprintf(text, sizeof(text), "%s: its waiting words grew by %.1f, above %.1f (1%% of 64 frames of %u)",
                      label.c_str(), f.growth, f.limit, target.assured);
        h.fail(text);
      }
    }
  std::printf("RESULT %s lead %d targets %d above_limit %d reports_bad %llu silent_bursts %llu reports_sent %llu\n",
              name, lead, ports * count, misses, static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced),
              static_cast<unsigned long long>(h.onus.reports_sent));
  h.finish_traffic();
}

constexpr int kRunCount = sizeof(kRunTargets) / sizeof(kRunTargets[0]);
constexpr int kWindowCount = sizeof(kWindowTargets) / sizeof(kWindowTargets[0]);

static void test_lost_runs(Harness& h) { lost_service(h, "lost_runs", 0, kRunTargets, kRunCount); }
static void test_lost_runs_lead1(Harness& h) { lost_service(h, "lost_runs_lead1", 1, kRunTargets, kRunCount); }
static void test_lost_runs_lead2(Harness& h) { lost_service(h, "lost_runs_lead2", 2, kRunTargets, kRunCount); }
static void test_lost_window(Harness& h) { lost_service(h, "lost_window", 0, kWindowTargets, kWindowCount); }
static void test_lost_window_lead1(Harness& h) {
  lost_service(h, "lost_window_lead1", 1, kWindowTargets, kWindowCount);
}
static void test_lost_window_lead2(Harness& h) {
  lost_service(h, "lost_window_lead2", 2, kWindowTargets, kWindowCount);
}

void register_lost_tests(std::map<std::string, TestFunction>& tests) {
  tests["lost_runs"] = test_lost_runs;
  tests["lost_runs_lead1"] = test_lost_runs_lead1;
  tests["lost_runs_lead2"] = test_lost_runs_lead2;
  tests["lost_window"] = test_lost_window;
  tests["lost_window_lead1"] = test_lost_window_lead1;
  tests["lost_window_lead2"] = test_lost_window_lead2;
}

}  // namespace eld
