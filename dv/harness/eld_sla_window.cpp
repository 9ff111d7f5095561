// SLA target over a window of passes

#include "eld_sla_window.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

namespace eld {

namespace {

constexpr int kFailuresShown = 12;

// Format a worst figure, n/a for a group without allocations
std::string figure(int count, double value) {
  if (count == 0) return "n/a";
  char text[32];
  std::snprintf(text, sizeof(text), "%.4f", value);
  return text;
}

}  // namespace

SlaWindow::SlaWindow(Harness& h, uint32_t first_pass) : first(first_pass), last(first_pass + kSlaFrames), h_(h) {
  h.onus.offer_first = first;
  h.onus.offer_last = last;
  for (auto& port : h.onus.allocs)
    for (AllocState& alloc : port) {
      alloc.least_offered = 0;
      alloc.offered_frames = 0;
    }
}

SlaWindow::~SlaWindow() {
  h_.onus.offer_first = 0;
  h_.onus.offer_last = 0;
  if (attached_) h_.on_frame_hook = nullptr;
}

void SlaWindow::attach() {
  h_.on_frame_hook = [this] { after_passes(); };
  attached_ = true;
}

void SlaWindow::after_passes() {
  for (int p = 0; p < h_.params.ports; ++p) {
    if (h_.model.frame() + 1 == first) credit_before_[p] = h_.model.state[p];
    if (h_.model.frame() + 1 == last) credit_after_[p] = h_.model.state[p];
  }
}

void SlaWindow::print_passes(int p, int a) const {
  const SlaEntry& s = h_.onus.allocs[p][a].sla;
  std::printf("port %d allocation %d: fixed %u assured %u weight %u poll %u coop %d\n", p, a, s.fixed, s.assured,
              s.weight, s.poll, s.coop);
  for (const GrantRecord& g : h_.model.grants)
    if (g.port == p && g.alloc == a && g.frame + 1 >= first && g.frame <= last)
      std::printf("  pass %u: demand %u, hint %u%s, guaranteed %u, total %u%s\n", g.frame, g.demand, g.hint_words,
                  g.hinted ? "" : " (none)", g.guaranteed, g.total, g.short_reason != kNotShort ? ", short" : "");
}

void SlaWindow::judge(const std::string& name, const std::vector<int>& counts,
                      const std::function<bool(int p, int a)>& held, bool binding) {
  auto miss = [&](const std::string& text) {
    if (binding)
      h_.fail(text);
    else
      h_.note("outside the SLA window's target, not judged by it: " + text);
  };

  // Sum each allocation's grants and what its passes owed, over the passes of the window
  struct Sum {
    int passes = 0;
    uint64_t guaranteed = 0, total = 0, owed = 0;
  };
  std::map<std::pair<int, int>, Sum> sums;
  for (const GrantRecord& g : h_.model.grants) {
    if (g.frame < first || g.frame >= last) continue;
    const SlaEntry& s = h_.onus.allocs[g.port][g.alloc].sla;
    Sum& sum = sums[{g.port, g.alloc}];
    const uint64_t owed = s.fixed + std::min<uint64_t>(s.assured, g.demand > s.fixed ? g.demand - s.fixed : 0);
    sum.passes++;
    sum.guaranteed += g.guaranteed;
    sum.total += g.total;
    sum.owed += owed;
    passes_below_owed += g.guaranteed < owed;
    passes_deferred += g.short_reason != kNotShort;
    passes_hinted += g.hinted;
  }

  for (int p = 0; p < h_.params.ports; ++p)
    if (credit_before_[p].size() < static_cast<size_t>(counts[p]) ||
        credit_after_[p].size() < static_cast<size_t>(counts[p])) {
      h_.fail("the credit of port " + std::to_string(p) + " at the window's edges was not taken");
      return;
    }

  int shown_outside = 0, shown_below_full = 0, shown_below_owed = 0;
  for (int p = 0; p < h_.params.ports; ++p)
    for (int a = 0; a < counts[p]; ++a) {
      if (held && !held(p, a)) continue;
      const AllocState& alloc = h_.onus.allocs[p][a];
      const SlaEntry& s = alloc.sla;
      const Sum& sum = sums[{p, a}];
      const std::string label = "port " + std::to_string(p) + (s.coop ? " cooperative" : "") + " allocation " +
                                std::to_string(a);
      if (sum.passes != kSlaFrames) {
        h_.fail(label + " was in " + std::to_string(sum.passes) + " passes of the window, not 64");
        continue;
      }
      if (alloc.offered_frames != kSlaFrames) {
        h_.fail(label + " had its arrivals counted in " + std::to_string(alloc.offered_frames) +
                " frames of the window, not 64");
        continue;
      }
      if (s.weight == 0 && sum.total != sum.guaranteed) h_.fail(label + " has no weight and was granted excess");
      std::vector<SlaFigures*> groups = {&all};
      if (s.coop) groups.push_back(&cooperative);
      char text[240];

      // Judge an allocation offered less by its guaranteed words against what each pass's demand owed
      const uint32_t guaranteed = s.fixed + s.assured;
      if (alloc.least_offered < guaranteed) {
        const double ratio = sum.owed ? double(sum.guaranteed) / sum.owed : 1.0;
        figures[{p, a}] = ratio;
        for (SlaFigures* group : groups) {
          group->less++;
          group->less_worst = std::min(group->less_worst, ratio);
          group->below_owed += ratio < 0.99;
        }
        if (ratio < 0.99) {
          std::snprintf(text, sizeof(text), "%s, offered %lld words in its leanest frame: %llu guaranteed words, "
                        "%llu owed (%.4f)", label.c_str(), static_cast<long long>(alloc.least_offered),
                        static_cast<unsigned long long>(sum.guaranteed), static_cast<unsigned long long>(sum.owed),
                        ratio);
          if (++shown_below_owed <= kFailuresShown) miss(text);
          if (shown_below_owed == 1) print_passes(p, a);
        }
        continue;
      }

      // Judge an allocation offered in full by every word granted, with the credit carried out of
      // the window less that carried into it, against 64 frames of fixed plus assured
      const StateEntry& before = credit_before_[p][a];
      const StateEntry& after = credit_after_[p][a];
      const double carried = double(after.fc) + after.ac - before.fc - before.ac;
      const double full = double(kSlaFrames) * guaranteed;
      const double ratio = full > 0 ? (sum.total + carried) / full : 1.0;
      const double plain = full > 0 ? sum.total / full : 1.0;
      figures[{p, a}] = ratio;
      if (s.weight == 0) {
        for (SlaFigures* group : groups) {
          group->strict++;
          group->strict_low = std::min(group->strict_low, ratio);
          group->strict_high = std::max(group->strict_high, ratio);
          group->plain_low = std::min(group->plain_low, plain);
          group->plain_high = std::max(group->plain_high, plain);
          group->outside += ratio < 0.99 || ratio > 1.01;
        }
        if (ratio < 0.99 || ratio > 1.01) {
          std::snprintf(text, sizeof(text),
                        "%s without excess: %llu words granted, %.0f credit carried, fixed plus assured %.0f (%.4f)",
                        label.c_str(), static_cast<unsigned long long>(sum.total), carried, full, ratio);
          if (++shown_outside <= kFailuresShown) miss(text);
          if (shown_outside == 1) print_passes(p, a);
        }
      } else {
        for (SlaFigures* group : groups) {
          group->excess++;
          group->excess_worst = std::min(group->excess_worst, ratio);
          group->plain_worst = std::min(group->plain_worst, plain);
          group->below_full += ratio < 0.99;
        }
        if (ratio < 0.99) {
          std::snprintf(text, sizeof(text),
                        "%s: %llu words granted (%llu guaranteed), %.0f credit carried, fixed plus assured %.0f (%.4f)",
                        label.c_str(), static_cast<unsigned long long>(sum.total),
                        static_cast<unsigned long long>(sum.guaranteed), carried, full, ratio);
          if (++shown_below_full <= kFailuresShown) miss(text);
          if (shown_below_full == 1) print_passes(p, a);
        }
      }
    }

  print(name, all);
  if (cooperative.strict + cooperative.excess + cooperative.less) print(name + " cooperative", cooperative);
  std::printf("RESULT %s passes_granting_less_than_owed %llu deferred %llu hinted %llu\n", name.c_str(),
              static_cast<unsigned long long>(passes_below_owed), static_cast<unsigned long long>(passes_deferred),
              static_cast<unsigned long long>(passes_hinted));
}

void SlaWindow::print(const std::string& name, const SlaFigures& f) const {
  std::printf("RESULT %s offered_full no_excess total_with_credit_over_fixed_plus_assured worst_low %s "
              "worst_high %s allocations %d outside_1pct %d (target 0.99 to 1.01); without credit %s to %s\n",
              name.c_str(), figure(f.strict, f.strict_low).c_str(), figure(f.strict, f.strict_high).c_str(), f.strict,
              f.outside, figure(f.strict, f.plain_low).c_str(), figure(f.strict, f.plain_high).c_str());
  std::printf("RESULT %s offered_full excess total_with_credit_over_fixed_plus_assured worst %s allocations %d "
              "below_99pct %d (target 0.99); without credit %s\n",
              name.c_str(), figure(f.excess, f.excess_worst).c_str(), f.excess, f.below_full,
              figure(f.excess, f.plain_worst).c_str());
  std::printf("RESULT %s offered_less guaranteed_over_owed worst %s allocations %d below_99pct %d (target 0.99)\n",
              name.c_str(), figure(f.less, f.less_worst).c_str(), f.less, f.below_owed);
}

void QueueGrowth::watch(int p, int a) { samples_[{p, a}]; }

void QueueGrowth::after_plan(int p, const MapFrame& map) {
  for (auto& entry : samples_) {
    if (entry.first.first != p) continue;
    const int a = entry.first.second;
    const AllocState& alloc = h_.onus.allocs[p][a];
    QueueSample sample;
    sample.queue = alloc.queue;
    sample.arrived = alloc.arrived_words;
    for (const MapAlloc& granted : map.allocs)
      if (granted.alloc == a) sample.granted += granted.len;

    // Start from the ONU's queue, then add the arrivals and take the words that each grant covers
    auto last = latest_.find(entry.first);
    if (last == latest_.end()) {
      sample.waiting = sample.queue;
    } else {
      const int64_t waiting = last->second.waiting + sample.arrived - last->second.arrived;
      const int64_t served = std::min<int64_t>(waiting, sample.granted);
      sample.waiting = waiting - served;
      sample.served = last->second.served + served;
    }
    latest_[entry.first] = sample;
    entry.second[map.frame] = sample;
  }
}

uint32_t QueueGrowth::last_frame(int p, int a) const {
  auto found = samples_.find({p, a});
  if (found == samples_.end() || found->second.empty()) return 0;
  return found->second.rbegin()->first;
}

QueueGrowthFigures QueueGrowth::judge(int p, int a, uint32_t event, uint32_t settled) const {
  QueueGrowthFigures f;
  auto found = samples_.find({p, a});
  if (found == samples_.end()) {
    f.why = "its queue was not watched";
    return f;
  }
  const std::map<uint32_t, QueueSample>& samples = found->second;
  std::vector<uint32_t> grants;
  for (const auto& entry : samples)
    if (entry.second.granted > 0) grants.push_back(entry.first);

  // Find the last whole period before the event and the last one of the run
  int before = -1;
  for (size_t i = 0; i + 1 < grants.size(); ++i)
    if (grants[i + 1] <= event) before = static_cast<int>(i);
  if (before < 0) {
    f.why = "no whole grant period ends by map frame " + std::to_string(event);
    return f;
  }
  if (grants.size() < 2 || grants[grants.size() - 2] < settled) {
    f.why = "no whole grant period starts at or after map frame " + std::to_string(settled);
    return f;
  }
  f.before_from = grants[before];
  f.before_to = grants[before + 1];
  f.after_from = grants[grants.size() - 2];
  f.after_to = grants.back();

  // Average the waiting words after each burst over each period
  auto average = [&](uint32_t from, uint32_t to, double& value) {
    double sum = 0;
    for (uint32_t m = from; m < to; ++m) {
      auto sample = samples.find(m);
      if (sample == samples.end()) return false;
      sum += static_cast<double>(sample->second.waiting);
    }
    value = sum / (to - from);
    return true;
  };
  if (!average(f.before_from, f.before_to, f.before) || !average(f.after_from, f.after_to, f.after)) {
    f.why = "a map frame of a grant period has no queue sample";
    return f;
  }
  const QueueSample& first = samples.at(f.before_from);
  const QueueSample& last = samples.at(f.after_to - 1);
  f.offered = last.arrived - first.arrived;
  f.served = last.served - first.served;

  const SlaEntry& s = h_.onus.allocs[p][a].sla;
  f.growth = f.after - f.before;
  f.limit = 0.01 * kSlaFrames * (s.fixed + s.assured);
  f.miss = f.growth > f.limit;
  f.judged = true;
  return f;
}

std::string QueueGrowth::describe(const QueueGrowthFigures& f, uint32_t guaranteed) {
  if (!f.judged) return "not judged, " + f.why;
  char text[320];
  std::snprintf(text, sizeof(text),
                "waiting %.1f over map frames %u to %u, %.1f over %u to %u, growth %.1f words (%.2f frames of %u, "
                "limit %.1f), offered %lld served %lld from %u to %u",
                f.before, f.before_from, f.before_to - 1, f.after, f.after_from, f.after_to - 1, f.growth,
                guaranteed ? f.growth / guaranteed : 0.0, guaranteed, f.limit, static_cast<long long>(f.offered),
                static_cast<long long>(f.served), f.before_from, f.after_to - 1);
  return text;
}

void QueueGrowth::print_frames(int p, int a, uint32_t from, uint32_t to) const {
  auto found = samples_.find({p, a});
  if (found == samples_.end()) return;
  std::printf("port %d allocation %d by map frame:\n", p, a);
  for (const auto& entry : found->second)
    if (entry.first >= from && entry.first <= to)
      std::printf("  map frame %u: granted %d, waiting %lld and queued %lld after the burst\n", entry.first,
                  entry.second.granted, static_cast<long long>(entry.second.waiting),
                  static_cast<long long>(entry.second.queue));
}

}  // namespace eld
