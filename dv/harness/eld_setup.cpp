// Port setup for top-level tests

#include "eld_setup.h"

#include <algorithm>
#include <cmath>

namespace eld {

void setup_port(Harness& h, int p, const PortSetup& setup) {
  const int onu_count = std::min(setup.onus, h.params.onus);
  const bool listed = !setup.allocations.empty();
  const int alloc_count =
      std::min(listed ? static_cast<int>(setup.allocations.size()) : setup.allocs, h.params.allocs);
  h.onus.onus[p].assign(h.params.onus, OnuState());
  h.onus.allocs[p].assign(h.params.allocs, AllocState());

  // ONUs with random framing and delay
  for (int o = 0; o < onu_count; ++o) {
    OnuState& onu = h.onus.onus[p][o];
    onu.pre = 4 + h.rng() % 9;
    onu.delim = h.rng() % 4;
    onu.eqd = 200 + h.rng() % 20000;
    onu.active = true;
    onu.rate = o < static_cast<int>(setup.onu_rates.size()) && setup.onu_rates[o];
    OnuEntry entry;
    entry.eqd = onu.eqd;
    entry.pre = onu.pre;
    entry.delim = onu.delim;
    entry.active = true;
    entry.rate = onu.rate;
    h.queue_write(onu_addr(p, o), entry.pack());
  }

  // Allocations in ONU order
  for (int a = 0; a < alloc_count; ++a) {
    AllocState& alloc = h.onus.allocs[p][a];
    int onu = setup.allocs_per_onu ? std::min(onu_count - 1, a / setup.allocs_per_onu)
                                   : static_cast<int>(static_cast<int64_t>(a) * onu_count / alloc_count);
    SlaEntry& s = alloc.sla;
    if (listed) {
      const AllocSetup& given = setup.allocations[a];
      if (given.onu >= 0) onu = given.onu;
      s.fixed = given.fixed;
      s.assured = given.assured;
      s.nonassured = given.nonassured;
      s.max = given.max;
      s.weight = given.weight;
      s.poll = given.poll;
      s.be = given.be;
      s.enable = given.enable;
      s.coop = given.coop;
      alloc.rate = given.rate;
    } else {
      s.fixed = setup.fixed;
      s.assured = setup.assured;
      s.nonassured = setup.nonassured;
      s.max = setup.max;
      s.weight = setup.weight ? 1 + h.rng() % setup.weight : 0;
      s.poll = setup.poll;
      s.be = setup.be;
      s.enable = true;
      s.coop = setup.coop_every > 0 && a % setup.coop_every == 0;
      alloc.rate = setup.load * kFrameBudget / alloc_count;
      if (setup.rate_spread) alloc.rate *= 0.5 + (h.rng() % 1000) / 1000.0;
    }
    alloc.onu = onu;
    s.onu = onu;
    alloc.queue = static_cast<int64_t>(alloc.rate);
    h.queue_write(sla_addr(p, a), s.word0());
    h.queue_write(sla_addr(p, a) + 8, s.word1());
  }

  // Port registers, enable last
  if (setup.capacity) h.queue_write(port_block(p) + kPregCapacity, *setup.capacity);
  h.queue_write(port_block(p) + kPregBurst, setup.guard | (setup.min_grant << 8) | (4u << 24));
  h.queue_write(port_block(p) + kPregOffset, setup.offset);
  if (setup.occ_max) {
    h.queue_write(port_block(p) + kPregOccMax, *setup.occ_max);
    h.onus.occ_max[p] = *setup.occ_max;
  }
  if (setup.occ_max25) queue_occ_max25(h, p, *setup.occ_max25);
  h.queue_write(port_block(p) + kPregCtrl, 1);
  h.offset[p] = setup.offset;
}

void assign_owners(PortSetup& setup, std::mt19937& rng, int onus, int first, int onu) {
  int left = 1 + rng() % 3;
  for (int a = first; a < static_cast<int>(setup.allocations.size()); ++a) {
    if (left == 0) {
      onu = std::min(onu + 1, onus - 1);
      left = 1 + rng() % 3;
    }
    setup.allocations[a].onu = onu;
    left--;
  }
  setup.onus = onu + 1;
}

void draw_others(PortSetup& setup, std::mt19937& rng, int first, double target_sum,
                 const std::function<void(int, AllocSetup&)>& finish) {
  auto uniform = [&](double low, double high) { return low + (high - low) * (rng() % 1000001) / 1e6; };
  auto log_uniform = [&](double low, double high) { return low * std::pow(high / low, uniform(0, 1)); };
  const int count = static_cast<int>(setup.allocations.size());

  // Sizes, scaled to what the targets leave of 55% of the budget
  const double budget = *setup.capacity - 2.0 * count - setup.onus * (setup.guard + 12.0 + 4.0);
  std::vector<double> size(count, 0.0);
  double other_sum = 0;
  for (int a = first; a < count; ++a) {
    size[a] = log_uniform(setup.min_grant, 400);
    other_sum += size[a];
  }
  const double scale = other_sum > 0 ? std::max(0.55 * budget - target_sum, 0.0) / other_sum : 0.0;

  // Classes: fixed only, assured only, then both
  for (int a = first; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    const uint32_t words = static_cast<uint32_t>(std::max<double>(size[a] * scale, setup.min_grant));
    const int kind = a % 3;
    if (kind == 0) {
      alloc.fixed = words;
    } else if (kind == 1) {
      alloc.assured = words;
    } else {
      alloc.fixed = static_cast<uint32_t>(words * uniform(0.2, 0.8));
      alloc.assured = words - alloc.fixed;
    }
    alloc.weight = (a / 3) % 2 ? static_cast<uint32_t>(log_uniform(1, 255.99)) : 0;
    alloc.nonassured = static_cast<uint32_t>(uniform(50, 1500));
    alloc.max = static_cast<uint32_t>(uniform(50, 2000));
    alloc.be = rng() % 2;
    alloc.poll = kind == 1 ? 1 + rng() % 4 : rng() % 9;
    finish(a, alloc);
  }
}

std::vector<char> spread_rates(int count, double share_25g) {
  std::vector<char> rates(count, 0);
  double carry = 0.0;
  for (int o = 0; o < count; ++o) {
    carry += share_25g;
    if (carry >= 0.5) {
      rates[o] = 1;
      carry -= 1.0;
    }
  }
  return rates;
}

void queue_occ_max25(Harness& h, int p, uint32_t value) {
  h.queue_write(port_block(p) + dual::kPregOccMax25, value);
  h.onus.occ_max25[p] = value & 0x3FFFFF;
}

void queue_sla(Harness& h, int p, int a) {
  const SlaEntry& s = h.onus.allocs[p][a].sla;
  h.queue_write(sla_addr(p, a), s.word0());
  h.queue_write(sla_addr(p, a) + 8, s.word1());
}

void queue_onu_rate(Harness& h, int p, int o, bool rate) {
  OnuEntry entry = h.model.onu[p][o];
  entry.rate = rate;
  h.queue_write(onu_addr(p, o), entry.pack());
}

uint16_t wait_hint_tick(Harness& h) {
  const uint16_t before = h.hint_frame();
  h.run_until([&] { return h.hint_frame() != before; }, 2 * kCoreCyclesPerFrame, "hint_frame to advance");
  return h.hint_frame();
}

HintStreamEdge hint_stream_edge(const Harness& h, size_t from) {
  HintStreamEdge edge;
  for (size_t i = from; i < h.model.hint_log.size(); ++i) {
    const HintRecord& r = h.model.hint_log[i];
    if (r.outcome == kHintAdmitted) {
      edge.admitted++;
      edge.last_admitted = std::max(edge.last_admitted, r.decided);
    } else if (r.outcome == kHintLate) {
      edge.late++;
      edge.first_late = edge.first_late < 0 ? r.decided : std::min(edge.first_late, r.decided);
    }
  }
  return edge;
}

}  // namespace eld
