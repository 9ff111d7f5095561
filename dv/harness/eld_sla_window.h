// SLA target over a window of passes
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "eld_harness.h"

namespace eld {

constexpr int kSlaFrames = 64;

// Figures of one group of allocations, judged each way
struct SlaFigures {
  // Offered at least fixed plus assured in every frame: without and with excess weight
  int strict = 0;
  int excess = 0;
  int outside = 0;
  int below_full = 0;
  double strict_low = 1e9;
  double strict_high = 0;
  double excess_worst = 1e9;
  double plain_low = 1e9;
  double plain_high = 0;
  double plain_worst = 1e9;

  // Offered less in some frame
  int less = 0;
  int below_owed = 0;
  double less_worst = 1e9;
};

// The passes of pass frames first up to last, and the arrivals of the same frames, which
// the population counts from the window's construction on
class SlaWindow {
 public:
  SlaWindow(Harness& h, uint32_t first);
  ~SlaWindow();

  // Take the credit at the window's edges; call at every frame hook, after the model's passes
  void after_passes();
  // Call after_passes from the harness's frame hook, for a test that uses the hook for nothing
  // else, until the window is destroyed
  void attach();

  // Judge every allocation of each port up to its count (where held is given, only those that it
  // holds), print the figures under the test's name, and fail the run for every miss.
  // Cooperative allocations are also printed apart.
  void judge(const std::string& name, const std::vector<int>& counts,
             const std::function<bool(int p, int a)>& held = nullptr);

  // Print an allocation's passes of the window, as the model has them
  void print_passes(int p, int a) const;

  const uint32_t first;
  const uint32_t last;
  SlaFigures all;
  SlaFigures cooperative;
  // Figure that judge held each allocation to, by port and allocation
  std::map<std::pair<int, int>, double> figures;
  uint64_t passes_below_owed = 0;
  uint64_t passes_deferred = 0;
  uint64_t passes_hinted = 0;

 private:
  void print(const std::string& name, const SlaFigures& figures) const;
  Harness& h_;
  bool attached_ = false;
  std::vector<StateEntry> credit_before_[kMaxPorts];
  std::vector<StateEntry> credit_after_[kMaxPorts];
};

}  // namespace eld
