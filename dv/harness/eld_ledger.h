// Grants as the ONUs fill them
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "eld_harness.h"

namespace eld {

// Each grant of a watched allocation, taken from the design's map as the population plans its
// burst: the queue that the ONU holds at its burst, the payload words that it sends as data, and
// whether it leaves the burst silent. The allocations must have no arrivals but their fronthaul,
// so that the queue at the burst is known before the population plans it.
class GrantLedger {
 public:
  struct Account {
    uint64_t granted = 0;
    uint64_t data = 0;
    uint64_t silent = 0;
    int grants = 0;
    int polls = 0;
    int over = 0;
    std::string first_over;
  };

  // One grant: the allocation, its map frame, length, queue at the burst and words sent as data
  struct Grant {
    int port = 0;
    int alloc = 0;
    uint32_t frame = 0;
    int len = 0;
    int64_t queue = 0;
    int64_t sent = 0;
    bool silent = false;
  };

  explicit GrantLedger(Harness& harness) : h_(harness) {}

  void watch(int p, int a) { accounts[{p, a}]; }
  bool watched(int p, int a) const { return accounts.count({p, a}) != 0; }

  // Take the queues before the population plans a received map
  void before_plan(int p, const MapFrame& map) {
    queues_.clear();
    silent_.clear();
    auto faults = h_.onus.faults.find({p, map.frame});
    for (const MapAlloc& entry : map.allocs) {
      if (!watched(p, entry.alloc)) continue;
      const AllocState& alloc = h_.onus.allocs[p][entry.alloc];
      if (alloc.rate != 0.0) h_.fail("watched allocation " + std::to_string(entry.alloc) + " has arrivals of its own");
      int64_t queue = alloc.queue;
      for (const auto& arrival : alloc.fronthaul)
        if (static_cast<int32_t>(arrival.first - map.frame) <= 0) queue += arrival.second;
      queues_[entry.alloc] = queue;
      bool silent = h_.onus.onus[p][entry.onu].silent;
      if (faults != h_.onus.faults.end()) {
        auto request = faults->second.find(entry.onu);
        silent |= request != faults->second.end() && request->second.kind == kFaultSilent;
      }
      silent_[entry.alloc] = silent;
    }
  }

  // Count the grants of the map once the population has planned it
  void after_plan(int p, const MapFrame& map) {
    const int min_grant = static_cast<int>(h_.model.port[p].effective_min_grant());
    for (const MapAlloc& entry : map.allocs) {
      auto queue = queues_.find(entry.alloc);
      if (queue == queues_.end()) continue;
      Grant grant;
      grant.port = p;
      grant.alloc = entry.alloc;
      grant.frame = map.frame;
      grant.len = entry.len;
      grant.queue = queue->second;
      grant.sent = queue->second - h_.onus.allocs[p][entry.alloc].queue;
      grant.silent = silent_[entry.alloc];
      Account& account = accounts[{p, entry.alloc}];
      account.grants++;
      account.granted += grant.len;
      if (grant.silent) {
        account.silent += grant.len;
        if (grant.sent != 0) h_.fail("a silent burst sent data");
      } else {
        account.data += grant.sent;
        if (grant.sent < grant.len) {
          // Idle words are allowed only in a poll: the minimum grant with nothing queued
          if (grant.sent == 0 && grant.len == min_grant) {
            account.polls++;
          } else {
            account.over++;
            if (account.first_over.empty())
              account.first_over = "map frame " + std::to_string(map.frame) + " granted " + std::to_string(grant.len) +
                                   " words with " + std::to_string(grant.queue) + " queued";
          }
        }
      }
      if (on_grant) on_grant(grant);
    }
  }

  // Route the harness's map hooks through the ledger
  void attach() {
    h_.before_plan = [this](int p, const MapFrame& map) {
      if (before) before(p, map);
      before_plan(p, map);
    };
    h_.on_map = [this](int p, const MapFrame& map, const std::vector<int64_t>&) { after_plan(p, map); };
  }

  void detach() {
    h_.before_plan = nullptr;
    h_.on_map = nullptr;
  }

  std::map<std::pair<int, int>, Account> accounts;
  std::function<void(const Grant&)> on_grant;
  // Called before the ledger takes the queues, so that a test can still add fronthaul
  std::function<void(int p, const MapFrame& map)> before;

 private:
  Harness& h_;
  std::map<int, int64_t> queues_;
  std::map<int, bool> silent_;
};

}  // namespace eld
