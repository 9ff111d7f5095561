// SLA tests on mixed populations

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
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

  // Owners: one to three allocations per ONU
  assign_owners(setup, rng, h.params.onus, 0, 0);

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

namespace {

// Load of a target allocation as a multiple of fixed plus assured, and the frames of that load
// that reach an event target's queue at once when its load starts
constexpr double kTargetLoad = 5.5;
constexpr int kBacklogFrames = 10;

// Pass of the event targets' poll after the first pass: polls of intervals 2, 4 and 8 that
// start together all fall on it
constexpr uint32_t kEventPoll = 7;

// Frames between the run starts of an exact target, so that each run ends and a good report
// follows it before the next starts
constexpr uint32_t kExactSpacing = 13;

// A target allocation on an ONU of its own. An event target is offered nothing, so that only its
// polls and fixed words are granted, until its load starts with a backlog in the frame of the
// poll's burst. Its next four bursts then lose their reports as its pattern gives. A run target
// is loaded from the start and loses the reports of the frames from run_from (counted from the
// window's first pass) on, one for each letter of its pattern. An exact target is offered nothing
// until the frame of the poll's burst, and from then exactly its fixed plus assured in every
// frame, so it enters service with no backlog and keeps none. It loses the runs of its pattern
// (split at each /) in its next bursts from run_from, kExactSpacing frames apart. C is a bad CRC
// and M a missing burst.
enum LossKind { kLossEvent = 0, kLossRun, kLossExact };

struct LossTarget {
  const char* what;
  uint32_t fixed, assured, nonassured, max, weight, poll;
  bool be, rate;
  int kind;
  uint32_t run_from;
  const char* pattern;
};

const LossTarget kLossTargets[] = {
    {"assured, poll 4", 0, 95, 0, 0, 0, 4, false, false, kLossEvent, 0, "CCMM"},
    {"assured at 25G", 0, 180, 0, 0, 0, 4, false, true, kLossEvent, 0, "CCMM"},
    {"assured, poll 2", 0, 400, 0, 0, 0, 2, false, false, kLossEvent, 0, "CCMM"},
    {"assured, poll 8", 0, 160, 0, 0, 0, 8, false, false, kLossEvent, 0, "CCMM"},
    {"fixed plus assured", 60, 140, 0, 0, 0, 0, false, false, kLossEvent, 0, "CCMM"},
    {"fixed plus assured, poll 4", 200, 50, 0, 0, 0, 4, false, false, kLossEvent, 0, "CCMM"},
    {"assured with excess", 0, 300, 400, 300, 32, 4, true, false, kLossEvent, 0, "CCMM"},
    {"fixed plus assured with excess", 40, 200, 300, 0, 8, 0, false, false, kLossEvent, 0, "CCMM"},
    {"assured, run of 5", 0, 95, 0, 0, 0, 4, false, false, kLossRun, 8, "CMCMC"},
    {"assured, run of 6", 0, 95, 0, 0, 0, 4, false, false, kLossRun, 20, "MCCMMC"},
    {"assured, run of 8", 0, 95, 0, 0, 0, 4, false, false, kLossRun, 32, "CMMCCMMC"},
    {"fixed plus assured, run of 5", 50, 150, 0, 0, 0, 0, false, false, kLossRun, 12, "MCMCM"},
    {"fixed plus assured, run of 6", 50, 150, 0, 0, 0, 0, false, false, kLossRun, 24, "CCMMCM"},
    {"fixed plus assured, run of 8", 50, 150, 0, 0, 0, 0, false, false, kLossRun, 36, "MCCMCMMC"},
    {"assured with excess, run of 8", 0, 200, 300, 0, 16, 4, false, false, kLossRun, 28, "CMCMCMCM"},
    {"exact assured, poll 4", 0, 95, 0, 0, 0, 4, false, false, kLossExact, 8, "MCCM/C/CMM/MC"},
    {"exact fixed plus assured, poll 4", 100, 200, 0, 0, 0, 4, false, false, kLossExact, 9, "MC/MCCM/C/CMM"},
    {"exact assured, poll 1", 0, 160, 0, 0, 0, 1, false, false, kLossExact, 10, "CMM/MCCM/M/CM"},
    {"exact fixed plus assured", 60, 140, 0, 0, 0, 0, false, false, kLossExact, 11, "C/MC/CMM/MCCM"},
};
constexpr int kLossTargetCount = sizeof(kLossTargets) / sizeof(kLossTargets[0]);

// Runs of a target's pattern
std::vector<std::string> loss_runs(const LossTarget& t) {
  std::vector<std::string> runs(1);
  for (const char* c = t.pattern; *c; ++c)
    if (*c == '/') {
      runs.emplace_back();
    } else {
      runs.back() += *c;
    }
  return runs;
}

// Reports that a target's pattern loses, and the most in a row
int loss_count(const LossTarget& t) {
  int count = 0;
  for (const std::string& run : loss_runs(t)) count += static_cast<int>(run.size());
  return count;
}

int longest_run(const LossTarget& t) {
  size_t longest = 0;
  for (const std::string& run : loss_runs(t)) longest = std::max(longest, run.size());
  return static_cast<int>(longest);
}

uint32_t guaranteed_words(const LossTarget& t) { return t.fixed + t.assured; }

// Losses placed and the highest report age that the model's passes of the window held. An exact
// target also keeps the run that it is losing, the letters of that run placed, whether a good
// report went out since its last run, and the map frames of its first and last loss.
struct LossProgress {
  int placed = 0;
  uint32_t oldest = 0;
  int run = 0;
  int in_run = 0;
  bool good_since = true;
  uint32_t first_loss = 0;
  uint32_t last_loss = 0;
  int64_t queue_before = 0;
};

// Frames after an exact target's last loss that its last grant period starts at the earliest
constexpr uint32_t kExactSettleFrames = 16;

// One port: the targets first, then other allocations of every kind, one to three to an ONU.
// Fixed plus assured adds up to 55% of the budget after the overhead, which leaves room for the
// credit taken after lost reports, and each other allocation is offered 1.5 to 5.5 times its
// fixed plus assured.
PortSetup lost_reports_port(Harness& h) {
  std::mt19937& rng = h.rng;
  auto uniform = [&](double low, double high) { return low + (high - low) * (rng() % 1000001) / 1e6; };

  PortSetup setup;
  const int count = std::min(h.params.allocs, 64);
  setup.capacity = 20000;
  setup.guard = 16;
  setup.min_grant = 16;
  setup.offset = rng() % 4096;
  setup.allocations.resize(count);
  setup.onu_rates.assign(h.params.onus, 0);

  // Targets: event and exact targets start empty, run targets at their load
  double target_sum = 0;
  for (int t = 0; t < kLossTargetCount; ++t) {
    const LossTarget& target = kLossTargets[t];
    AllocSetup& alloc = setup.allocations[t];
    alloc.fixed = target.fixed;
    alloc.assured = target.assured;
    alloc.nonassured = target.nonassured;
    alloc.max = target.max;
    alloc.weight = target.weight;
    alloc.poll = target.poll;
    alloc.be = target.be;
    alloc.onu = t;
    alloc.rate = target.kind == kLossRun ? kTargetLoad * guaranteed_words(target) : 0.0;
    setup.onu_rates[t] = target.rate;
    target_sum += guaranteed_words(target);
  }

  // Owners of the others
  assign_owners(setup, rng, h.params.onus, kLossTargetCount, kLossTargetCount);

  // Sizes, classes and loads of the others
  draw_others(setup, rng, kLossTargetCount, target_sum, [&](int, AllocSetup& alloc) {
    alloc.rate = (alloc.fixed + alloc.assured) * uniform(1.5, kTargetLoad);
  });
  return setup;
}

}  // namespace

// Target allocations that lose reports after their grants resume from a poll, others that lose
// runs of reports in steady service, and others offered exactly fixed plus assured that lose runs
// of one to four reports, each judged as SlaWindow gives over the 64 passes that follow the pass
// in which the event targets resume. The other allocations lose reports at random, 5% to a bad
// CRC and 5% to a missing burst. Every port holds every target, and a run holds either the event
// and run targets or the exact ones (exact): it checks, judges and prints those alone, so that
// lost_reports and lost_reports_exact at one lead run the same ports and give the same figures.
static void lost_reports(Harness& h, const char* name, int lead, bool exact) {
  h.power_on();
  h.wait_init_done();
  h.onus.bad_report_rate = 0.05;
  h.onus.missing_rate = 0.05;
  const int ports = h.params.ports;
  std::vector<int> counts(ports, kLossTargetCount);
  auto held = [&](int t) { return (kLossTargets[t].kind == kLossExact) == exact; };
  for (int p = 0; p < ports; ++p) {
    PortSetup setup = lost_reports_port(h);
    setup_port(h, p, setup);
    double guaranteed = 0, offered = 0;
    for (const AllocSetup& alloc : setup.allocations) guaranteed += alloc.fixed + alloc.assured;
    for (const AllocSetup& alloc : setup.allocations) offered += alloc.rate;
    for (const LossTarget& target : kLossTargets) {
      if (target.kind == kLossEvent) offered += kTargetLoad * guaranteed_words(target);
      if (target.kind == kLossExact) offered += guaranteed_words(target);
    }
    char text[200];
    std::snprintf(text, sizeof(text),
                  "port %d: %zu allocations on %d ONUs, %d targets, fixed plus assured %.0f words (%.1f%% of %u), "
                  "offered %.1f%%, offset %d",
                  p, setup.allocations.size(), setup.onus, kLossTargetCount, guaranteed,
                  100.0 * guaranteed / *setup.capacity, *setup.capacity, 100.0 * offered / *setup.capacity,
                  setup.offset);
    h.note(text);
    if (offered < 1.5 * *setup.capacity) h.fail("port " + std::to_string(p) + " is offered less than 150% load");
  }

  // Find the first pass, then the event targets' poll, resume and window
  h.model.grants.clear();
  h.start_scheduler((1u << ports) - 1, lead);
  h.run_until([&] { return !h.model.grants.empty(); }, 3 * kCoreCyclesPerFrame, "the first pass");
  const uint32_t start = h.model.grants.front().frame;
  const uint32_t poll = start + kEventPoll;
  const uint32_t resume = poll + 2 + lead;
  SlaWindow window(h, resume + 1);
  h.note("first pass " + std::to_string(start) + ", event targets polled at pass " + std::to_string(poll) +
         " and resumed at pass " + std::to_string(resume) + ", window from pass " + std::to_string(window.first));

  // Place the losses on the targets' bursts, and keep the random losses off their other bursts
  // with a fault of no effect (0 words early)
  std::vector<std::vector<LossProgress>> progress(ports, std::vector<LossProgress>(kLossTargetCount));
  h.before_plan = [&](int p, const MapFrame& map) {
    if (map.frame + 1 == resume)
      for (int t = 0; t < kLossTargetCount; ++t) {
        const LossTarget& target = kLossTargets[t];
        AllocState& alloc = h.onus.allocs[p][t];
        if (target.kind == kLossEvent) {
          alloc.rate = kTargetLoad * guaranteed_words(target);
          alloc.queue += static_cast<int64_t>(kBacklogFrames * alloc.rate);
        } else if (target.kind == kLossExact) {
          alloc.rate = guaranteed_words(target);
        }
      }
    for (const MapBurst& burst : map.bursts) {
      if (burst.onu >= kLossTargetCount) continue;
      const LossTarget& target = kLossTargets[burst.onu];
      LossProgress& done = progress[p][burst.onu];
      const int length = static_cast<int>(std::strlen(target.pattern));
      char loss = 0;
      if (target.kind == kLossEvent && map.frame >= resume && done.placed < length) {
        loss = target.pattern[done.placed++];
      } else if (target.kind == kLossRun &&
                 map.frame - (window.first + target.run_from) < static_cast<uint32_t>(length)) {
        loss = target.pattern[map.frame - (window.first + target.run_from)];
        done.placed++;
      } else if (target.kind == kLossExact) {
        // Start a run only after a good report has followed the last one
        const std::vector<std::string> runs = loss_runs(target);
        const uint32_t from = window.first + target.run_from + done.run * kExactSpacing;
        if (done.run < static_cast<int>(runs.size()) &&
            (done.in_run > 0 || (done.good_since && static_cast<int32_t>(map.frame - from) >= 0))) {
          const std::string& run = runs[done.run];
          if (done.placed == 0) done.first_loss = map.frame;
          done.last_loss = map.frame;
          loss = run[done.in_run++];
          done.placed++;
          if (done.in_run == static_cast<int>(run.size())) {
            done.run++;
            done.in_run = 0;
            done.good_since = false;
          }
        } else {
          done.good_since = true;
        }
      }
      FaultRequest request;
      request.kind = loss == 'C' ? kFaultBadCrc : loss == 'M' ? kFaultSilent : kFaultEarly;
      h.onus.faults[{p, map.frame}][burst.onu] = request;
    }
  };

  // Take the queues of the exact targets, and the largest queue that one leaves after a burst in
  // the window before its first loss, for the log
  QueueGrowth growth(h);
  if (exact)
    for (int p = 0; p < ports; ++p)
      for (int t = 0; t < kLossTargetCount; ++t)
        if (kLossTargets[t].kind == kLossExact) growth.watch(p, t);
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    growth.after_plan(p, map);
    if (static_cast<int32_t>(map.frame - window.first) < 0) return;
    for (const MapBurst& burst : map.bursts) {
      if (burst.onu >= kLossTargetCount || kLossTargets[burst.onu].kind != kLossExact) continue;
      LossProgress& done = progress[p][burst.onu];
      if (done.placed == 0) done.queue_before = std::max(done.queue_before, h.onus.allocs[p][burst.onu].queue);
    }
  };

  // Take the credit at the window's edges and the age of each target's newest good report
  h.on_frame_hook = [&] {
    window.after_passes();
    const uint32_t index = h.model.frame() - window.first;
    if (index >= static_cast<uint32_t>(kSlaFrames)) return;
    if (index % 16 == 0) h.note("pass " + std::to_string(index + 1) + " of the window");
    for (int p = 0; p < ports; ++p)
      for (int t = 0; t < kLossTargetCount; ++t)
        progress[p][t].oldest = std::max(progress[p][t].oldest, h.model.state[p][t].age);
  };
  // An exact run goes on until each exact target has a whole grant period from 64 frames after its
  // first loss and kExactSettleFrames after its last
  auto settled = [&](int p, int t) {
    const LossProgress& done = progress[p][t];
    return std::max(done.first_loss + kSlaFrames, done.last_loss + kExactSettleFrames);
  };
  auto ended = [&] {
    if (h.model.frame() <= window.last + 2) return false;
    for (int p = 0; exact && p < ports; ++p)
      for (int t = 0; t < kLossTargetCount; ++t) {
        if (kLossTargets[t].kind != kLossExact) continue;
        if (progress[p][t].placed < loss_count(kLossTargets[t])) return false;
        if (static_cast<int32_t>(growth.last_frame(p, t) - (settled(p, t) + 8)) < 0) return false;
      }
    return true;
  };
  h.run_until(ended, (kEventPoll + 4 + lead + kSlaFrames + (exact ? 40ll : 8ll)) * kCoreCyclesPerFrame,
              exact ? "64 frames after each exact target's first loss" : "64 frames");
  h.on_frame_hook = nullptr;
  h.before_plan = nullptr;
  h.on_map = nullptr;

  // Check that each target reached its case: an event target granted its whole credit at the
  // resume and all four losses placed, a run target at least the losses that age its report (a
  // frame has a burst to lose only while the allocation is granted), an exact target every run
  // placed inside the window, and the newest good report of each as old as its losses make it.
  // Every loss falls on a burst of a granted map frame, so each is a lost report and the age
  // reaches the most reports lost in a row.
  // An exact target has no backlog when a pass before its first loss granted its whole demand
  std::map<std::pair<int, int>, uint32_t> at_resume;
  std::map<std::pair<int, int>, int> spent;
  for (const GrantRecord& g : h.model.grants) {
    if (g.alloc >= kLossTargetCount) continue;
    if (g.frame == resume) at_resume[{g.port, g.alloc}] = g.guaranteed;
    const LossProgress& done = progress[g.port][g.alloc];
    if (kLossTargets[g.alloc].kind == kLossExact && g.frame >= window.first && done.placed > 0 &&
        g.frame <= done.first_loss && g.demand <= g.guaranteed)
      spent[{g.port, g.alloc}]++;
  }
  for (int p = 0; p < ports; ++p)
    for (int t = 0; t < kLossTargetCount; ++t) {
      if (!held(t)) continue;
      const LossTarget& target = kLossTargets[t];
      const LossProgress& done = progress[p][t];
      const std::string label = "port " + std::to_string(p) + " allocation " + std::to_string(t);
      const int length = loss_count(target);
      const uint32_t credit = target.fixed + kCreditFrames * target.assured;
      if (target.kind == kLossEvent && at_resume[{p, t}] != credit)
        h.fail(label + " was granted " + std::to_string(at_resume[{p, t}]) + " guaranteed words at pass " +
               std::to_string(resume) + ", not its credit of " + std::to_string(credit) +
               "; its grants did not resume after the poll");
      if (target.kind == kLossExact && spent[{p, t}] == 0)
        h.fail(label + " was granted less than its demand in every pass before its first loss, so it kept a "
                       "backlog");
      const uint32_t aged = h.model.port[p].age_limit + 1;
      if (done.placed < (target.kind == kLossRun ? std::min(length, static_cast<int>(aged)) : length))
        h.fail(label + " lost " + std::to_string(done.placed) + " of the " + std::to_string(length) +
               " reports of its pattern");
      const uint32_t oldest = std::min(longest_run(target), 15);
      if (done.oldest < oldest)
        h.fail(label + " held a report of age at most " + std::to_string(done.oldest) + ", not " +
               std::to_string(oldest));
    }

  // Judge the targets, then print each one's figure beside its SLA. The window counts the credit
  // that an exact target parked while it was offered nothing as owed, so an exact target is held
  // to the growth of its words waiting for a grant instead, and its window figure is printed.
  window.judge(name, counts, [&](int, int a) { return held(a); }, !exact);
  int growth_misses = 0;
  for (int p = 0; p < ports; ++p)
    for (int t = 0; t < kLossTargetCount; ++t) {
      if (!held(t)) continue;
      const LossTarget& target = kLossTargets[t];
      auto found = window.figures.find({p, t});
      char figure[16] = "n/a";
      bool miss = true;
      if (found != window.figures.end()) {
        std::snprintf(figure, sizeof(figure), "%.4f", found->second);
        miss = found->second < 0.99 || (target.weight == 0 && found->second > 1.01);
      }
      std::string judged = std::string(figure) + " (target " + (target.weight ? "0.99" : "0.99 to 1.01") + ")" +
                           (miss ? " MISS" : "");
      if (target.kind == kLossExact) {
        const LossProgress& done = progress[p][t];
        const QueueGrowthFigures g = growth.judge(p, t, done.first_loss, settled(p, t));
        char before[96];
        std::snprintf(before, sizeof(before), ", first loss in map frame %u, queue before it up to %lld",
                      done.first_loss, static_cast<long long>(done.queue_before));
        judged = "window " + std::string(figure) + " (not judged by it), " +
                 QueueGrowth::describe(g, guaranteed_words(target)) + (g.miss ? " MISS" : "") + before;
        const std::string label = "port " + std::to_string(p) + " allocation " + std::to_string(t);
        if (!g.judged) h.fail(label + " was not judged: " + g.why);
        if (g.miss) {
          if (++growth_misses == 1) growth.print_frames(p, t, g.before_from, done.last_loss + kExactSettleFrames);
          char text[160];
          std::snprintf(text, sizeof(text), "%s: its waiting words grew by %.1f, above %.1f (1%% of 64 frames of %u)",
                        label.c_str(), g.growth, g.limit, guaranteed_words(target));
          h.fail(text);
        }
      }
      std::printf("RESULT %s lead %d port %d allocation %d (%s): fixed %u assured %u weight %u poll %u %s, "
                  "%s %s, %d lost, report age up to %u: %s\n",
                  name, lead, p, t, target.what, target.fixed, target.assured, target.weight, target.poll,
                  target.rate ? "25G" : "10G",
                  target.kind == kLossEvent   ? "after the poll"
                  : target.kind == kLossExact ? "offered exactly, in steady service"
                                              : "in steady service",
                  target.pattern, progress[p][t].placed, progress[p][t].oldest, judged.c_str());
    }
  std::printf("RESULT %s lead %d reports_bad %llu silent_bursts %llu reports_sent %llu bursts_at_25g %llu\n", name,
              lead, static_cast<unsigned long long>(h.onus.reports_corrupted),
              static_cast<unsigned long long>(h.onus.bursts_silenced),
              static_cast<unsigned long long>(h.onus.reports_sent),
              static_cast<unsigned long long>(h.onus.bursts_25g));
  const SlaFigures& f = window.all;
  if (exact ? (f.strict == 0 || f.excess != 0) : (f.strict == 0 || f.excess == 0))
    h.fail(exact ? "the exact targets were not all judged without excess weight"
                 : "the targets lack allocations with or without excess weight");
  if (f.less != 0) h.fail("a target was offered less than fixed plus assured in some frame");
  if (h.onus.bursts_25g == 0) h.fail("no 25G ONU sent a burst");
  h.finish_traffic();
}

static void test_lost_reports(Harness& h) { lost_reports(h, "lost_reports", 0, false); }
static void test_lost_reports_lead1(Harness& h) { lost_reports(h, "lost_reports_lead1", 1, false); }
static void test_lost_reports_lead2(Harness& h) { lost_reports(h, "lost_reports_lead2", 2, false); }
static void test_lost_reports_exact(Harness& h) { lost_reports(h, "lost_reports_exact", 0, true); }
static void test_lost_reports_exact_lead1(Harness& h) { lost_reports(h, "lost_reports_exact_lead1", 1, true); }
static void test_lost_reports_exact_lead2(Harness& h) { lost_reports(h, "lost_reports_exact_lead2", 2, true); }

void register_sla_tests(std::map<std::string, TestFunction>& tests) {
  tests["sla_mixed"] = test_sla_mixed;
  tests["sla_mixed_lead0"] = test_sla_mixed_lead0;
  tests["sla_mixed_lead2"] = test_sla_mixed_lead2;
  tests["sla_dual"] = test_sla_dual;
  tests["lost_reports"] = test_lost_reports;
  tests["lost_reports_lead1"] = test_lost_reports_lead1;
  tests["lost_reports_lead2"] = test_lost_reports_lead2;
  tests["lost_reports_exact"] = test_lost_reports_exact;
  tests["lost_reports_exact_lead1"] = test_lost_reports_exact_lead1;
  tests["lost_reports_exact_lead2"] = test_lost_reports_exact_lead2;
  tests["stream_25g"] = test_stream_25g;
  tests["stream_two_25g"] = test_stream_two_25g;
}

}  // namespace eld
