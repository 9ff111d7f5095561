// SLA tests on mixed populations

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"
#include "eld_sla_window.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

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
// reports, judged as SlaWindow gives. With a 25G share, that share of each port's ONUs is 25G.
static void sla_mixed(Harness& h, const char* name, double share_25g, int lead) {
  h.power_on();
  h.wait_init_done();
  std::vector<std::vector<MixedAlloc>> mix(h.params.ports);
  std::vector<PortSetup> setups;
  h.onus.bad_report_rate = 0.05;
  h.onus.missing_rate = 0.05;
  // Eight mixed-rate ports at 20% backpressure lie outside the stream rule and fill their
  // buffers, where the outcome is free, so they run with the output always ready
  if (share_25g > 0 && h.params.ports > 4) h.up_ready_probability = 1.0;
  std::vector<int> counts;
  for (int p = 0; p < h.params.ports; ++p) {
    setups.push_back(mixed_port(h, mix[p]));
    if (share_25g > 0) setups.back().onu_rates = spread_rates(setups.back().onus, share_25g);
    const PortSetup& setup = setups.back();
    setup_port(h, p, setup);
    counts.push_back(static_cast<int>(setup.allocations.size()));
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
  h.start_scheduler((1u << h.params.ports) - 1, lead);
  SlaWindow window(h, h.model.frame() + kWarmUpFrames);
  window.attach();
  h.run_until([&] { return h.model.frame() > window.last + 2; },
              (kWarmUpFrames + kSlaFrames + 8ll) * kCoreCyclesPerFrame, "64 frames");

  window.judge(name, counts);
  std::printf("RESULT %s lead %d reports_bad %llu silent_bursts %llu reports_sent %llu bursts_at_25g %llu\n", name,
              lead, static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced),
              static_cast<unsigned long long>(h.onus.reports_sent),
              static_cast<unsigned long long>(h.onus.bursts_25g));
  const SlaFigures& f = window.all;
  if (f.strict == 0 || f.excess == 0) h.fail("the population lacks allocations with or without excess offered in full");
  if (f.less == 0) h.fail("no allocation was offered less than fixed plus assured");
  if (share_25g > 0 && h.onus.bursts_25g == 0) h.fail("no 25G ONU sent a burst");
  h.finish_traffic();
}

static void test_sla_mixed(Harness& h) { sla_mixed(h, "sla_mixed", 0.0, 1); }
static void test_sla_mixed_lead0(Harness& h) { sla_mixed(h, "sla_mixed_lead0", 0.0, 0); }
static void test_sla_mixed_lead2(Harness& h) { sla_mixed(h, "sla_mixed_lead2", 0.0, 2); }
// Beyond four ports, one ONU in eight at 25G keeps the stream within the rule
static void test_sla_dual(Harness& h) { sla_mixed(h, "sla_dual", h.params.ports > 4 ? 0.125 : 0.5, 1); }

// Whole-beat fixed grants of one port at full load: fixed-only allocations in multiples of 8
// words at 10G and 16 words at 25G, at least 64 words, filling the frame after the overhead
static PortSetup stream_port(Harness& h, bool rate) {
  PortSetup setup;
  setup.onus = std::min(16, h.params.onus);
  setup.allocs = std::min(64, h.params.allocs);
  setup.allocs_per_onu = setup.allocs / setup.onus;
  setup.guard = 16;
  setup.min_grant = 64;
  setup.capacity = kFrameWords;
  setup.offset = 0;
  const int report = dual::report_words(rate);
  const int quantum = rate ? 16 : 8;
  const int budget = kFrameBudget - setup.onus * (static_cast<int>(setup.guard) + 12 + 4) - setup.allocs * report;
  setup.fixed = static_cast<uint32_t>(std::max(64, budget / setup.allocs / quantum * quantum));
  setup.assured = setup.nonassured = setup.max = 0;
  setup.weight = 0;
  setup.poll = 0;
  setup.be = false;
  setup.load = 1.2;
  setup.onu_rates.assign(setup.onus, rate ? 1 : 0);
  return setup;
}

// Beat rate of a port's grants: beats per word of air time
static double beat_rate(const PortSetup& setup, bool rate) {
  const int bytes = dual::word_bytes(rate) * static_cast<int>(setup.fixed);
  return ((bytes + 31) / 32) / double(dual::report_words(rate) + setup.fixed);
}

// One 25G port beside 10G ports, every port at full load from the frame start with whole-beat
// grants and 20% random backpressure: nothing lost, and each port's beats in order, exactly as
// the model has them. The rule's target needs eight ports; the smaller sets run their own ports.
static void test_stream_25g(Harness& h) {
  h.power_on();
  h.wait_init_done();
  double offered = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    const bool rate = p == 0;
    PortSetup setup = stream_port(h, rate);
    setup_port(h, p, setup);
    offered += beat_rate(setup, rate);
    h.note("port " + std::to_string(p) + (rate ? " 25G" : " 10G") + ": " + std::to_string(setup.allocs) +
           " fixed grants of " + std::to_string(setup.fixed) + " words, " + std::to_string(beat_rate(setup, rate)) +
           " beats per word");
  }
  h.up_ready_probability = 0.8;
  h.onus.noise_above_10g = true;
  h.start_scheduler((1u << h.params.ports) - 1, 1);
  for (int f = 0; f < 6; ++f) {
    h.wait_frames(1);
    h.note("packets " + std::to_string(h.packets_compared) + ", beats " + std::to_string(h.beats_compared));
  }
  h.finish_traffic();
  uint64_t lost = 0, complete = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    lost += h.model.buffer_outcomes[p][kBufferClosed] + h.model.buffer_outcomes[p][kBufferDropped];
    complete += h.model.buffer_outcomes[p][kBufferComplete];
  }
  std::printf("RESULT stream_25g ports %d offered_beats_per_word %.4f (rule 1.20) packets %llu beats %llu "
              "complete %llu lost %llu\n",
              h.params.ports, offered, static_cast<unsigned long long>(h.packets_compared),
              static_cast<unsigned long long>(h.beats_compared), static_cast<unsigned long long>(complete),
              static_cast<unsigned long long>(lost));
  if (offered > 1.20) h.fail("the configuration is outside the stream rule");

  // Every packet complete, so the beats are the beat costs of the words the ONUs sent
  uint64_t cost = 0;
  for (int p = 0; p < h.params.ports; ++p) cost += h.onus.beat_cost[p];
  if (cost != h.beats_compared)
    h.fail(std::to_string(h.beats_compared) + " beats compared, the packets sent cost " + std::to_string(cost) +
           " beats at their rates' bytes per word");
  if (lost) h.fail(std::to_string(lost) + " allocations were closed or dropped at their buffer");
  if (h.packets_compared == 0 || h.onus.bursts_25g == 0) h.fail("no 25G payload was checked");
}

// Packets of one port as beats, split at tlast
static std::vector<std::vector<Beat>> packets_of(const std::vector<Beat>& beats) {
  std::vector<std::vector<Beat>> packets(1);
  for (const Beat& beat : beats) {
    packets.back().push_back(beat);
    if (beat.last) packets.emplace_back();
  }
  if (packets.back().empty()) packets.pop_back();
  return packets;
}

static bool same_beat(const Beat& a, const Beat& b) {
  if (a.keep != b.keep || a.last != b.last || a.tid != b.tid || a.user != b.user) return false;
  for (int i = 0; i < 8; ++i)
    if (a.data[i] != b.data[i]) return false;
  return true;
}

// Outcomes of one port's allocations, from its stream against the model's packets without a
// buffer limit
struct StreamTally {
  uint64_t complete = 0, closed = 0, dropped = 0, errors = 0;
};

// Match a port's stream in order: each allocation complete, a prefix of its beats ended by a
// closing beat (one zero word, tkeep 0xF, every tuser bit), or absent
static StreamTally match_stream(Harness& h, int p) {
  std::vector<Beat> seen_beats, want_beats;
  for (const UpBeat& beat : h.dut_beats[p]) seen_beats.push_back(beat.beat);
  for (const Beat& beat : h.model.expected_beats[p]) want_beats.push_back(beat);
  const auto seen = packets_of(seen_beats), want = packets_of(want_beats);
  StreamTally tally;
  size_t s = 0;
  for (size_t w = 0; w < want.size(); ++w) {
    const std::vector<Beat>& packet = want[w];
    if (s < seen.size() && seen[s].front().tid == packet.front().tid) {
      const std::vector<Beat>& got = seen[s];
      bool whole = got.size() == packet.size();
      for (size_t i = 0; whole && i < got.size(); ++i) whole = same_beat(got[i], packet[i]);
      const Beat& end = got.back();
      bool closing = end.last && end.keep == 0xF && end.user == 0xFF && end.data[0] == 0;
      bool prefix = got.size() >= 2 && got.size() <= packet.size() && closing;
      for (size_t i = 0; prefix && i + 1 < got.size(); ++i) {
        Beat full = packet[i];
        prefix = same_beat(got[i], full);
      }
      if (whole || prefix) {
        (whole ? tally.complete : tally.closed)++;
        s++;
        continue;
      }
    }
    tally.dropped++;
  }
  for (; s < seen.size(); ++s) {
    if (++tally.errors <= 4)
      h.fail("port " + std::to_string(p) + " packet of allocation " + std::to_string(seen[s].front().tid) + " with " +
             std::to_string(seen[s].size()) + " beats matches no allocation in order, complete or closed");
  }
  h.dut_beats[p].clear();
  h.model.expected_beats[p].clear();
  return tally;
}

// Two 25G ports loaded at the frame start beside 10G ports, beyond the stream rule: buffers
// overflow with a UE, every allocation is delivered complete, closed with poison or dropped
// whole, in order. At eight ports the stream is ready 80% of cycles; the smaller sets lower it
// so that their ports offer more than it drains, as the eight do.
static void test_stream_two_25g(Harness& h) {
  h.power_on();
  h.wait_init_done();
  const int ports = h.params.ports;
  double offered = 0;
  std::vector<bool> rates(ports);
  for (int p = 0; p < ports; ++p) {
    rates[p] = p < 2;
    PortSetup setup = stream_port(h, rates[p]);
    if (rates[p]) {
      setup.min_grant = 16;
      setup.fixed = 400;
    }
    setup_port(h, p, setup);
    offered += beat_rate(setup, rates[p]) * std::min(1.0, double(setup.allocs) * (setup.fixed + 2) / kFrameBudget);
  }
  h.up_ready_probability = ports >= 8 ? 0.8 : ports >= 4 ? 0.45 : 0.15;
  if (const char* env = std::getenv("ELD_STREAM_READY")) h.up_ready_probability = std::atof(env);
  const double drain = h.up_ready_probability * kCoreCyclesPerFrame / kFrameWords;
  h.model.payload_unbounded = true;
  h.relaxed_payload = true;
  h.start_scheduler((1u << ports) - 1, 1);
  for (int f = 0; f < 5; ++f) {
    h.wait_frames(1);
    h.note("beats taken at port 0: " + std::to_string(h.dut_beats[0].size()));
  }

  // Stop, let the stream drain, then match each port's stream
  h.note("stopping the scheduler and draining");
  h.write(kRegCtrl, h.model.ctrl & ~1ull);
  h.wait_frames(h.model.lead() + 3);
  h.up_ready_probability = 1.0;
  h.run_core_cycles(4000);
  StreamTally total;
  std::vector<StreamTally> tallies;
  for (int p = 0; p < ports; ++p) {
    StreamTally tally = match_stream(h, p);
    tallies.push_back(tally);
    total.complete += tally.complete;
    total.closed += tally.closed;
    total.dropped += tally.dropped;
    total.errors += tally.errors;
    h.note("port " + std::to_string(p) + (rates[p] ? " 25G" : " 10G") + ": complete " +
           std::to_string(tally.complete) + ", closed " + std::to_string(tally.closed) + ", dropped " +
           std::to_string(tally.dropped));
    if (!h.model.expected_maps[p].empty() || !h.received_maps[p].empty())
      h.fail("port " + std::to_string(p) + " has maps left unmatched");
  }

  // Records: a UE of the buffer where allocations were lost, the model's record elsewhere
  for (int n = 0; n < kNumRecords; ++n) {
    if (n >= ports && n < 8) continue;
    RecordReadback seen;
    seen.status = h.read(record_reg(n, kRregStatus), false);
    seen.addr = h.read(record_reg(n, kRregAddr), false);
    seen.misc0 = h.read(record_reg(n, kRregMisc0), false);
    seen.misc1 = h.read(record_reg(n, kRregMisc1), false);
    if (n < ports && tallies[n].closed + tallies[n].dropped > 0) {
      uint64_t code = bits(seen.status, 15, 8);
      if (!(seen.status & kStV) || !(seen.status & kStUe) ||
          (code != static_cast<uint64_t>(kCodeBufOverflow) && code != static_cast<uint64_t>(kCodeAllocDropped)))
        h.fail("port " + std::to_string(n) + " lost allocations and its record holds STATUS " + hex64(seen.status) +
               ", expected a UE of the payload buffer");
      continue;
    }
    std::string error = h.model.records.compare(n, seen);
    if (!error.empty()) h.fail("record " + std::to_string(n) + ": " + error);
  }

  // Counters: the model's bursts and reports, and the stream's packets
  for (int p = 0; p < ports; ++p) {
    h.read(port_block(p) + kPregBurstCount);
    h.read(port_block(p) + kPregReports);
    h.read(port_block(p) + kPregMaps);
    uint64_t payload = h.read(port_block(p) + kPregPayload, false);
    const StreamTally& tally = tallies[p];
    if (bits(payload, 31, 0) != tally.complete || bits(payload, 63, 32) != tally.closed + tally.dropped)
      h.fail("port " + std::to_string(p) + " PAYLOAD " + hex64(payload) + ", the stream held " +
             std::to_string(tally.complete) + " complete and " + std::to_string(tally.closed + tally.dropped) +
             " closed or dropped packets");
  }
  std::printf("RESULT stream_two_25g ports %d offered_beats_per_word %.3f drained %.3f complete %llu closed %llu "
              "dropped %llu out_of_order %llu\n",
              ports, offered, drain, static_cast<unsigned long long>(total.complete),
              static_cast<unsigned long long>(total.closed), static_cast<unsigned long long>(total.dropped),
              static_cast<unsigned long long>(total.errors));
  if (total.closed + total.dropped == 0) h.fail("no buffer overflowed; the test did not reach its case");
  if (total.complete == 0) h.fail("no allocation was delivered complete");
}

void register_sla_tests(std::map<std::string, TestFunction>& tests) {
  tests["sla_mixed"] = test_sla_mixed;
  tests["sla_mixed_lead0"] = test_sla_mixed_lead0;
  tests["sla_mixed_lead2"] = test_sla_mixed_lead2;
  tests["sla_dual"] = test_sla_dual;
  tests["stream_25g"] = test_stream_25g;
  tests["stream_two_25g"] = test_stream_two_25g;
}

}  // namespace eld
