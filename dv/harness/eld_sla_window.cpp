// SLA target over a window of passes

#include "eld_sla_window.h"

#include <algorithm>
#include <cstdio>
#include <map>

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
                      const std::function<bool(int p, int a)>& held) {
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
          if (++shown_below_owed <= kFailuresShown) h_.fail(text);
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
          if (++shown_outside <= kFailuresShown) h_.fail(text);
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
          if (++shown_below_full <= kFailuresShown) h_.fail(text);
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

}  // namespace eld
