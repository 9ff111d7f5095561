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
  // holds), print the figures under the test's name, and fail the run for every miss unless the
  // window is not binding, when misses are only printed. Cooperative allocations are also printed
  // apart.
  void judge(const std::string& name, const std::vector<int>& counts,
             const std::function<bool(int p, int a)>& held = nullptr, bool binding = true);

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

// Words of an allocation waiting for a grant after its burst in one map frame, the ONU's queue,
// the words that arrived and were served up to then, and the words that the map granted
struct QueueSample {
  int64_t waiting = 0;
  int64_t queue = 0;
  int64_t arrived = 0;
  int64_t served = 0;
  int granted = 0;
};

// Growth of an allocation's queue from one period of its grants to another: the queue after each
// burst is averaged over the map frames from a grant up to the next grant
struct QueueGrowthFigures {
  bool judged = false;
  std::string why;
  uint32_t before_from = 0, before_to = 0;
  uint32_t after_from = 0, after_to = 0;
  double before = 0, after = 0, growth = 0, limit = 0;
  int64_t offered = 0, served = 0;
  bool miss = false;
};

// The guaranteed words of an allocation over a run, judged on what it was offered and served. The
// words waiting for a grant may grow from before an event to the end of the run by at most 1% of
// 64 frames of fixed plus assured. A grant serves the waiting words that it covers, also when
// the ONU leaves it unused (a missing burst), because the allocation received the bandwidth, so
// the waiting words are the ONU's queue until a burst goes missing. Credit that the allocation
// could not use while no words waited is owed nothing under this judgement.
class QueueGrowth {
 public:
  explicit QueueGrowth(Harness& h) : h_(h) {}

  void watch(int p, int a);
  // Take the watched queues of a port once a map is planned; call from the harness's on_map
  void after_plan(int p, const MapFrame& map);
  // Last map frame taken for an allocation, or 0 before any
  uint32_t last_frame(int p, int a) const;
  // Judge an allocation from the last whole grant period that ends by map frame event to the last
  // whole grant period of the run, which must start at or after map frame settled
  QueueGrowthFigures judge(int p, int a, uint32_t event, uint32_t settled) const;
  // Describe the figures for a RESULT line
  static std::string describe(const QueueGrowthFigures& f, uint32_t guaranteed);
  // Print an allocation's grants, waiting words and queue over map frames from to to
  void print_frames(int p, int a, uint32_t from, uint32_t to) const;

 private:
  Harness& h_;
  std::map<std::pair<int, int>, std::map<uint32_t, QueueSample>> samples_;
  std::map<std::pair<int, int>, QueueSample> latest_;
};

}  // namespace eld
