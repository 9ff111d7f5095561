// Port setup for top-level tests
#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <optional>
#include <vector>

#include "eld_harness.h"

namespace eld {

// Register and table addresses
inline uint32_t port_block(int p) { return kPortBase + kPortStride * p; }
inline uint32_t record_reg(int n, uint32_t offset) { return kRecordBase + kRecordStride * n + offset; }
inline uint32_t sla_addr(int p, int a) { return kTblSlaShadow + 16 * (kAllocStride * p + a); }
inline uint32_t onu_addr(int p, int o) { return kTblOnu + 8 * (kOnuStride * p + o); }

// Word n of a DBA state entry: words 0 and 1 hold bits 127:0 in the first window, words 2 and 3
// bits 218:128 in the second
constexpr uint32_t kTblStateUpper = 0xE0000;
inline uint32_t state_addr(int p, int a, int n) {
  return (n < 2 ? kTblState : kTblStateUpper) + 16 * (kAllocStride * p + a) + 8 * (n & 1);
}

// One allocation given whole: its SLA class, offered rate and owner
struct AllocSetup {
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t nonassured = 0;
  uint32_t max = 0;
  uint32_t weight = 0;
  uint32_t poll = 0;
  bool be = false;
  bool enable = true;
  bool coop = false;
  double rate = 0.0;
  int onu = -1;
};

// One port's ONUs, allocations and registers. Without an allocation list, every
// allocation takes the shared class below, a weight drawn from 1 to weight, and an
// equal share of the offered load.
struct PortSetup {
  int onus = 16;
  int allocs = 64;
  int allocs_per_onu = 0;
  uint32_t fixed = 40;
  uint32_t assured = 60;
  uint32_t nonassured = 200;
  uint32_t max = 400;
  uint32_t weight = 4;
  uint32_t poll = 4;
  bool be = true;
  double load = 0.6;
  bool rate_spread = false;
  // With the shared class, allocation a is cooperative when a % coop_every is 0 (0 for none)
  int coop_every = 0;
  std::vector<AllocSetup> allocations;

  int offset = 0;
  uint32_t guard = 16;
  uint32_t min_grant = 16;
  std::optional<uint32_t> capacity;
  std::optional<uint32_t> occ_max;
  std::optional<uint32_t> occ_max25;

  // Profile rate of each ONU (1 for 25G), 10G for ONUs past the list's end
  std::vector<char> onu_rates;
};

// Queue the writes that configure and enable port p, without committing
void setup_port(Harness& h, int p, const PortSetup& setup);

// Give the allocations from first on to owners one to three at a time, starting at ONU onu, the
// last ONU taking the rest if ONUs run out, and count the ONUs used
void assign_owners(PortSetup& setup, std::mt19937& rng, int onus, int first, int onu);

// Size the allocations from first on to what the targets' target_sum words leave of 55% of the
// budget, give each a fixed, assured or mixed class by its index with drawn excess fields and
// poll interval, and hand each to finish for its load
void draw_others(PortSetup& setup, std::mt19937& rng, int first, double target_sum,
                 const std::function<void(int, AllocSetup&)>& finish);

// Rates for count ONUs: every one at 25G from the given share, spread evenly
std::vector<char> spread_rates(int count, double share_25g);

// Queue a port's 25G occupancy limit and keep it for the report log
void queue_occ_max25(Harness& h, int p, uint32_t value);

// WINDOW register value of a request
inline uint32_t window_request(int kind, int onu, int length, bool rate) {
  return static_cast<uint32_t>(kind) | (rate ? dual::kWindowRate : 0) | (static_cast<uint32_t>(onu & 0xFF) << 8) |
         (static_cast<uint32_t>(length) << 16);
}

// Queue both words of an allocation's shadow SLA entry from the population's copy
void queue_sla(Harness& h, int p, int a);

// tdata of one hint
inline uint64_t hint_beat(int p, int local, uint32_t frame, uint32_t words) {
  return field(words, 0, 16) | field(frame, 16, 16) | field(static_cast<uint64_t>(p) * kAllocStride + local, 32, 13);
}

// Queue a host write of an ONU's profile rate over the model's view of its entry
void queue_onu_rate(Harness& h, int p, int o, bool rate);

// Wait for the next tick that advances hint_frame, and return the new value
uint16_t wait_hint_tick(Harness& h);

// The admitted and late hints of a stream, from an entry of the model's hint log on, with the
// decision cycles of the last admitted and the first late one (-1 for none)
struct HintStreamEdge {
  int admitted = 0, late = 0;
  int64_t last_admitted = -1, first_late = -1;
};
HintStreamEdge hint_stream_edge(const Harness& h, size_t from);

// Payload words left per frame after the quiet window
constexpr int kFrameBudget = kFrameWords - 96;

}  // namespace eld
