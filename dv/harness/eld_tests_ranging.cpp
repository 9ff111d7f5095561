// Discovery and ranging through the windows

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

// Round trip in words of a fibre length, 62,208 words at 20 km
int64_t round_trip_of(double km) { return static_cast<int64_t>(km / 20.0 * 62208.0 + 0.5); }

// Equalized delay one frame beyond the round trip of 20 km
constexpr uint32_t kEqdTarget = 62208 + kFrameWords;

// ONUs of a port under test: regular ones in traffic, then the new ones that the windows find
struct PortPlan {
  std::vector<int> fresh;
  std::vector<int> ranged;
  int early_end = -1;
  int late_end = -1;
  int cut_short = -1;
};

// Set up one port; ONUs from regular on are new, out of the ONU table's service. With 25G
// windows the regular ONUs are of both rates and the new ones 25G.
void setup_ranging_port(Harness& h, int p, int onu_count, int regular, int offset, bool rate) {
  PortSetup setup;
  setup.onus = onu_count;
  setup.allocs = std::min(2 * onu_count, h.params.allocs);
  setup.poll = 2;
  setup.load = 0.5;
  setup.offset = offset;
  // Beyond four ports, one regular ONU in eight at 25G keeps the stream within the rule
  if (rate) setup.onu_rates = spread_rates(regular, h.params.ports > 4 ? 0.125 : 0.5);
  setup_port(h, p, setup);
  for (int o = regular; o < onu_count; ++o) {
    OnuState& onu = h.onus.onus[p][o];
    onu.active = false;
    onu.rate = rate;
    OnuEntry entry;
    entry.pre = onu.pre;
    entry.delim = onu.delim;
    entry.rate = rate;
    h.queue_write(onu_addr(p, o), entry.pack());
  }
}

// Run until the model has supervised the frames of every window requested so far
void wait_supervised(Harness& h, uint32_t frame) {
  h.run_until(
      [&] {
        return h.model.frame_valid() && static_cast<int32_t>(h.model.frame() - frame) >= 0 &&
               h.line_known && h.line_position > 4200;
      },
      12ll * kCoreCyclesPerFrame, "window supervision");
}

// Request a window on each listed port and wait until the ticks have taken every request
void request_windows(Harness& h, const std::vector<int>& ports, const std::vector<uint32_t>& values) {
  for (size_t i = 0; i < ports.size(); ++i) h.queue_write(port_block(ports[i]) + kPregWindow, values[i]);
  h.drain_axi();
  for (int frame = 0; frame < 4; ++frame) {
    bool pending = false;
    for (int p : ports) pending |= (h.read(port_block(p) + kPregWindow) & 3) != 0;
    if (!pending) return;
    h.wait_frames(1);
  }
  h.fail("a window request was not taken within 4 frames");
}

// Read the discovery FIFO until it is empty. The order of entries from different ports is free,
// so the reads are compared as a set with the responses sent, and per port in order. Once the
// last entry is popped, both registers are read again against the model's empty FIFO.
std::vector<DiscoveryEntry> drain_discovery(Harness& h) {
  std::vector<DiscoveryEntry> found;
  for (int reads = 0; reads <= kDiscoveryDepth; ++reads) {
    uint64_t serial = h.read(kRegDiscoverySn, false);
    uint64_t info = h.read(kRegDiscoveryInfo, false);
    if (!bits(info, 63, 63)) {
      h.note("discovery FIFO empty after " + std::to_string(found.size()) + " entries");
      h.read(kRegDiscoverySn);
      h.read(kRegDiscoveryInfo);
      return found;
    }
    DiscoveryEntry entry;
    entry.serial = serial;
    entry.port = static_cast<int>(bits(info, 50, 48));
    entry.xr = static_cast<int>(bits(info, 47, 32));
    entry.frame = static_cast<uint32_t>(bits(info, 31, 0));
    found.push_back(entry);
  }
  h.fail("the discovery FIFO held more than 16 entries");
  return found;
}

// Check the discovery entries against the responses the population sent to windows from frame on
void check_discovery(Harness& h, const std::vector<DiscoveryEntry>& found, uint32_t from_frame,
                     const std::set<std::pair<int, int>>& ignored) {
  std::map<std::pair<int, uint64_t>, WindowResponse> sent;
  for (const WindowResponse& response : h.onus.responses)
    if (response.kind == kWinDiscovery && static_cast<int32_t>(response.frame - from_frame) >= 0 &&
        !ignored.count({response.port, response.onu}))
      sent[{response.port, h.onus.onus[response.port][response.onu].serial}] = response;
  for (const DiscoveryEntry& entry : found) {
    auto match = sent.find({entry.port, entry.serial});
    if (match == sent.end()) {
      h.fail("discovery entry with serial number " + hex64(entry.serial) + " on port " +
             std::to_string(entry.port) + " matches no complete response");
      continue;
    }
    const WindowResponse& response = match->second;
    h.note("port " + std::to_string(entry.port) + " discovered ONU " + std::to_string(response.onu) +
           " (serial number " + hex64(entry.serial) + ") at Xr " + std::to_string(entry.xr) +
           " of the window of frame " + std::to_string(entry.frame));
    if (entry.xr != response.xr || entry.frame != response.frame)
      h.fail("discovery entry of ONU " + std::to_string(response.onu) + " gives Xr " + std::to_string(entry.xr) +
             " and frame " + std::to_string(entry.frame) + ", the response was sent at Xr " +
             std::to_string(response.xr) + " in the window of frame " + std::to_string(response.frame));
    sent.erase(match);
  }
  for (const auto& left : sent)
    h.fail("port " + std::to_string(left.second.port) + " ONU " + std::to_string(left.second.onu) +
           " answered discovery at Xr " + std::to_string(left.second.xr) + " and was not found");

  // Check that each port's entries come in the order of their responses
  std::map<int, std::pair<uint32_t, int>> last;
  for (const DiscoveryEntry& entry : found) {
    auto previous = last.find(entry.port);
    if (previous != last.end() &&
        (static_cast<int32_t>(entry.frame - previous->second.first) < 0 ||
         (entry.frame == previous->second.first && entry.xr < previous->second.second)))
      h.fail("discovery entries of port " + std::to_string(entry.port) + " out of response order");
    last[entry.port] = {entry.frame, entry.xr};
  }
}

// Read a port record's syndrome, compare it with the latest ranging outcome, and clear it
void check_failed_window(Harness& h, int p, int code) {
  const RangingOutcome* outcome = nullptr;
  for (const RangingOutcome& o : h.model.ranging_outcomes)
    if (o.port == p) outcome = &o;
  if (!outcome || outcome->code != code) {
    h.fail("port " + std::to_string(p) + ": the model's latest ranging outcome is " +
           (outcome ? hex64(outcome->code) + " for ONU " + std::to_string(outcome->onu) + " in frame " +
                          std::to_string(outcome->frame)
                    : std::string("none")) +
           ", expected " + hex64(code));
    return;
  }
  uint64_t expected_addr = (static_cast<uint64_t>(outcome->frame & 0xFFFF) << 48) |
                           (static_cast<uint64_t>(outcome->xr) << 32) |
                           static_cast<uint64_t>(p * kOnuStride + outcome->onu);
  uint64_t status = h.read(record_reg(p, kRregStatus), false);
  uint64_t addr = h.read(record_reg(p, kRregAddr), false);
  h.note("port " + std::to_string(p) + " record STATUS " + hex64(status) + " ADDR " + hex64(addr) +
         ", model code " + hex64(code) + " ADDR " + hex64(expected_addr));
  if (!(status & kStV) || bits(status, 15, 8) != static_cast<uint64_t>(code) || addr != expected_addr)
    h.fail("port " + std::to_string(p) + " record holds STATUS " + hex64(status) + " ADDR " + hex64(addr) +
           ", expected code " + hex64(code) + " ADDR " + hex64(expected_addr));
  h.read(port_block(p) + kPregRanging);
  h.write(record_reg(p, kRregStatus), status);
  h.read(record_reg(p, kRregStatus));
}

// Discovery, ranging and failed ranging windows with lead 2, then bursts of the new ONUs, with
// windows and new ONUs of one rate
void ranging_windows(Harness& h, bool rate) {
  h.power_on();
  h.wait_init_done();
  // Eight mixed-rate ports at 20% backpressure lie outside the stream rule and fill their
  // buffers, where the outcome is free, so they run with the output always ready
  if (rate && h.params.ports > 4) h.up_ready_probability = 1.0;
  h.write(kRegEqdTarget, kEqdTarget);

  // Ports under test: port 0 and the last port, whose boundary is 4,095 words late
  std::vector<int> ports{0};
  if (h.params.ports > 1) ports.push_back(h.params.ports - 1);
  const int regular = 8;
  const double fibre_km[4] = {0.0, 5.0, 12.5, 20.0};
  const int onu_count = std::min(regular + 8, h.params.onus);
  std::map<int, PortPlan> plans;
  for (int p = 0; p < h.params.ports; ++p) {
    bool tested = std::find(ports.begin(), ports.end(), p) != ports.end();
    int offset = p == 0 ? 0 : p == h.params.ports - 1 ? 4095 : static_cast<int>(h.rng() % 4096);
    setup_ranging_port(h, p, tested ? onu_count : regular, regular, offset, rate);
    if (!tested) continue;
    PortPlan& plan = plans[p];
    for (int i = 0; i < 4; ++i) {
      int o = regular + i;
      OnuState& onu = h.onus.onus[p][o];
      onu.round_trip = round_trip_of(fibre_km[i]);
      onu.eqd = kEqdTarget - static_cast<uint32_t>(onu.round_trip);
      // Draw the high word first, in a statement of its own
      onu.serial = static_cast<uint64_t>(h.rng()) << 32;
      onu.serial |= h.rng();
      onu.discovering = true;
      onu.answers_ranging = true;
      plan.fresh.push_back(o);
    }
    plan.early_end = regular + 4;
    plan.late_end = regular + 5;
    plan.cut_short = regular + 6;
    for (int o : {plan.early_end, plan.late_end, plan.cut_short}) {
      h.onus.onus[p][o].serial = static_cast<uint64_t>(h.rng()) << 32;
      h.onus.onus[p][o].serial |= h.rng();
      h.onus.onus[p][o].round_trip = 0;
    }
  }
  for (int p = 0; p < h.params.ports; ++p) h.map_ready_probability[p] = 1.0;
  h.start_scheduler((1u << h.params.ports) - 1, 2);
  h.wait_frames(3);

  // Discovery: the four new ONUs and two more near its ends answer a window of 65,535 words, and
  // a response just past the reach of a window of 60,000 words, requested behind it, is cut off.
  // The shorter window runs at 10G only, which keeps the 25G run short.
  const int full = kWindowMax;
  const int shorter = 60000;
  for (int p : ports) {
    PortPlan& plan = plans[p];
    for (int o : plan.fresh) h.onus.onus[p][o].discovery_window = full;
    OnuState& early = h.onus.onus[p][plan.early_end];
    OnuState& late = h.onus.onus[p][plan.late_end];
    OnuState& cut = h.onus.onus[p][plan.cut_short];
    early.discovery_delay = 0;
    late.discovery_delay = cut.discovery_delay = kDiscoveryDelayMax;
    late.round_trip = full - kResponseWords - kDiscoveryDelayMax;
    cut.round_trip = shorter - kResponseWords + 1 - kDiscoveryDelayMax;
    early.discovery_window = late.discovery_window = full;
    cut.discovery_window = shorter;
    early.discovering = late.discovering = cut.discovering = true;
  }
  h.wait_line_position(2000);
  uint32_t first_window = h.model.frame() + 1 + 1 + 2;
  h.note("discovery windows of " + std::to_string(full) + " and " + std::to_string(shorter) +
         " words on every tested port");
  request_windows(h, ports, std::vector<uint32_t>(ports.size(), window_request(kWinDiscovery, 0, full, rate)));
  if (!rate) request_windows(h, ports, std::vector<uint32_t>(ports.size(), window_request(kWinDiscovery, 0, shorter, rate)));
  wait_supervised(h, h.model.frame() + 3 + static_cast<uint32_t>(h.model.lead()));
  std::set<std::pair<int, int>> ignored;
  for (int p : ports) ignored.insert({p, plans[p].cut_short});
  std::vector<DiscoveryEntry> found = drain_discovery(h);
  check_discovery(h, found, first_window, ignored);
  if (found.size() != 6 * ports.size())
    h.fail(std::to_string(found.size()) + " discovery entries, expected " + std::to_string(6 * ports.size()));
  for (int p : ports)
    for (auto& onu : h.onus.onus[p]) onu.discovering = false;
  uint64_t stats = h.read(kRegDbaStats, false);
  if (bits(stats, 63, 48) != h.model.discovery_dropped)
    h.fail("DBA_STATS counts " + std::to_string(bits(stats, 63, 48)) + " dropped discovery responses, model " +
           std::to_string(h.model.discovery_dropped));

  // Failed ranging of the 12.5 km ONU, each request written while the window before it runs: no
  // answer, another ONU's answer, a bad CRC, a response cut short, and a remainder that no pass
  // maps because DBA_ENABLE is clear at that tick
  struct Failure {
    int answer;
    int code;
    const char* what;
  };
  std::vector<Failure> failures = {{kAnswerMissing, kCodeRngNone, "no answer"},
                                   {kAnswerOtherOnu, kCodeRngOnu, "the 20 km ONU answering"},
                                   {kAnswerBadCrc, kCodeRngCrc, "a bad CRC"},
                                   {kAnswerTruncated, kCodeRngCrc, "the answer cut short by a data word"},
                                   {kAnswerNormal, kCodeRngLost, "a remainder that is never mapped"}};
  // At 25G the rule that differs: an answer at the other rate, whose CRC is taken as bad
  if (rate) failures = {{kAnswerOtherRate, kCodeRngCrc, "an answer at 10G"}};
  const int failure_count = static_cast<int>(failures.size());
  std::vector<uint32_t> values;
  for (int p : ports) {
    for (const Failure& failure : failures) {
      WindowFault fault;
      fault.answer = failure.answer;
      fault.other_onu = plans[p].fresh[3];
      h.onus.window_faults[p].push_back(fault);
    }
    values.push_back(window_request(kWinRanging, plans[p].fresh[2], full, rate));
  }
  auto outcomes_of = [&](int p) {
    size_t count = 0;
    for (const RangingOutcome& o : h.model.ranging_outcomes) count += o.port == p;
    return count;
  };
  std::map<int, size_t> decided;
  for (int p : ports) decided[p] = outcomes_of(p);
  request_windows(h, ports, values);
  for (int k = 0; k < failure_count; ++k) {
    h.note(std::string("ranging window with ") + failures[k].what);
    if (k + 1 < failure_count) request_windows(h, ports, values);
    if (k + 1 < failure_count && failures[k + 1].code == kCodeRngLost) {
      h.write(kRegCtrl, 2u << 1);
      h.wait_frames(1);
      h.write(kRegCtrl, 1 | (2u << 1));
    }
    h.run_until(
        [&] {
          for (int p : ports)
            if (outcomes_of(p) <= decided[p]) return false;
          return true;
        },
        10ll * kCoreCyclesPerFrame, "a ranging outcome");
    for (int p : ports) {
      decided[p]++;
      check_failed_window(h, p, failures[k].code);
    }
  }
  for (int p : ports) {
    uint64_t entry = h.read(onu_addr(p, plans[p].fresh[2]), false);
    if (entry != h.model.onu[p][plans[p].fresh[2]].pack())
      h.fail("port " + std::to_string(p) + " ONU entry " + hex64(entry) + " after the failed windows, model " +
             hex64(h.model.onu[p][plans[p].fresh[2]].pack()));
    if (!h.onus.window_faults[p].empty())
      h.fail("port " + std::to_string(p) + ": " + std::to_string(h.onus.window_faults[p].size()) +
             " ranging windows of the failure sequence were never sent");
  }

  // Range the four ONUs, each request written while the previous window still runs
  for (int i = 0; i < 4; ++i) {
    values.clear();
    for (int p : ports)
      values.push_back(window_request(kWinRanging, plans[p].fresh[i], full, rate));
    h.note("ranging window for the ONU at " + std::to_string(fibre_km[i]) + " km, round trip " +
           std::to_string(round_trip_of(fibre_km[i])) + " words");
    request_windows(h, ports, values);
  }
  wait_supervised(h, h.model.frame() + 3 + static_cast<uint32_t>(h.model.lead()));
  for (int p : ports) {
    h.read(port_block(p) + kPregRanging);
    for (int i = 0; i < 4; ++i) {
      int o = plans[p].fresh[i];
      uint64_t entry = h.read(onu_addr(p, o), false);
      uint32_t truth = kEqdTarget - static_cast<uint32_t>(h.onus.onus[p][o].round_trip);
      uint32_t model_eqd = h.model.onu[p][o].eqd;
      h.note("port " + std::to_string(p) + " ONU " + std::to_string(o) + " equalization delay " +
             std::to_string(bits(entry, 17, 0)) + ", model " + std::to_string(model_eqd) + ", fibre " +
             std::to_string(truth));
      if (entry != h.model.onu[p][o].pack())
        h.fail("port " + std::to_string(p) + " ONU " + std::to_string(o) + " entry " + hex64(entry) +
               ", model " + hex64(h.model.onu[p][o].pack()));
      if (model_eqd != truth)
        h.fail("model ranged ONU " + std::to_string(o) + " to " + std::to_string(model_eqd) +
               ", its fibre gives " + std::to_string(truth));
      plans[p].ranged.push_back(o);
    }
  }

  // Activate the ranged ONUs with the delay the ranging unit wrote, then check their bursts. The
  // writes wait for the end of PASS_CYCLES, because a pass reads a port's ONU entries at times
  // that the specification leaves free, so a write while it runs may or may not reach its map.
  h.wait_line_position(static_cast<int>(kPassWords + kTickSlackWords) + 500);
  for (int p : ports)
    for (int o : plans[p].ranged) {
      OnuEntry entry = h.model.onu[p][o];
      entry.active = true;
      h.onus.onus[p][o].active = true;
      h.queue_write(onu_addr(p, o), entry.pack());
    }
  h.drain_axi();
  size_t first_outcome = h.model.outcomes.size();
  h.wait_frames(6);
  std::map<std::pair<int, int>, int> on_time;
  int other = 0;
  for (size_t i = first_outcome; i < h.model.outcomes.size(); ++i) {
    const BurstOutcome& o = h.model.outcomes[i];
    if (!plans.count(o.port) || o.onu < regular || o.onu >= regular + 4) continue;
    if (o.cls == kOnTime) {
      on_time[{o.port, o.onu}]++;
    } else if (++other <= 8) {
      h.fail("port " + std::to_string(o.port) + " frame " + std::to_string(o.frame) + " ranged ONU " +
             std::to_string(o.onu) + " burst classed " + class_name(o.cls));
    }
  }
  for (int p : ports)
    for (int o : plans[p].ranged) {
      h.note("port " + std::to_string(p) + " ranged ONU " + std::to_string(o) + ": " +
             std::to_string(on_time[{p, o}]) + " bursts on time");
      if (on_time[{p, o}] == 0) h.fail("port " + std::to_string(p) + " ranged ONU " + std::to_string(o) +
                                       " sent no burst on time");
    }

  // Totals
  for (int p : ports) {
    int ranged = 0, failed = 0;
    for (const RangingOutcome& o : h.model.ranging_outcomes)
      if (o.port == p) (o.code == 0 ? ranged : failed)++;
    std::printf("RESULT %s port %d: %d windows ranged, %d failed, %zu window responses sent\n",
                rate ? "ranging_25g" : "ranging", p, ranged, failed, h.onus.responses.size());
  }
  h.finish_traffic();
}

void test_ranging(Harness& h) { ranging_windows(h, false); }
void test_ranging_25g(Harness& h) { ranging_windows(h, true); }

}  // namespace

void register_ranging_tests(std::map<std::string, TestFunction>& tests) {
  tests["ranging"] = test_ranging;
  tests["ranging_25g"] = test_ranging_25g;
}

}  // namespace eld
