// Report fault and report gap tests

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "eld_harness.h"
#include "eld_ledger.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

const int kReportCode[kNumReportFaultKinds] = {kCodeRptClamp, kCodeRptAlloc, kCodeRptFec};

bool is_report_code(int code) {
  return code == kCodeRptCrc || code == kCodeRptClamp || code == kCodeRptAlloc ||
         code == kCodeRptFec || code == kCodeRptTrunc;
}

// Set up one port: ONUs with four allocations each, every allocation due every frame
void setup_reporting_port(Harness& h, int p, uint32_t occ_max) {
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = 4 * std::min(16, h.params.onus);
  setup.poll = 1;
  setup.occ_max = occ_max;
  setup_port(h, p, setup);
}

// Report errors of the port records as (port, ADDR, code), sorted
using ReportError = std::tuple<int, uint64_t, int>;

std::vector<ReportError> model_report_errors(const Harness& h, size_t from) {
  std::vector<ReportError> errors;
  for (size_t i = from; i < h.model.event_log.size(); ++i) {
    const ErrorEvent& event = h.model.event_log[i];
    if (event.record < 8 && is_report_code(event.code))
      errors.emplace_back(event.record, event.addr, event.code);
  }
  std::sort(errors.begin(), errors.end());
  return errors;
}

std::vector<ReportError> injected_report_errors(const Harness& h, size_t from) {
  std::vector<ReportError> errors;
  for (size_t i = from; i < h.onus.report_faults.size(); ++i) {
    const ReportFault& fault = h.onus.report_faults[i];
    errors.emplace_back(fault.port, static_cast<uint64_t>(fault.port * kAllocStride + fault.alloc),
                        kReportCode[fault.kind]);
  }
  std::sort(errors.begin(), errors.end());
  return errors;
}

std::string describe(const ReportError& error) {
  char text[80];
  std::snprintf(text, sizeof(text), "port %d allocation 0x%04llx code 0x%02x", std::get<0>(error),
                static_cast<unsigned long long>(std::get<1>(error)), std::get<2>(error));
  return text;
}

}  // namespace

// Reports above OCC_MAX, with a wrong allocation field, or in an uncorrectable codeword
static void test_report_faults(Harness& h) {
  h.power_on();
  h.wait_init_done();
  const int onu_count = std::min(16, h.params.onus);
  const uint32_t all = (1u << h.params.ports) - 1;

  // Port 0 keeps the reset OCC_MAX, the others take a lower one
  for (int p = 0; p < h.params.ports; ++p)
    setup_reporting_port(h, p, p == 0 ? 0x3FFFFF : 0x10000 + h.rng() % 0x1000);
  h.drain_axi();
  h.wait_frames(1);
  h.write(kRegCommit, all);
  h.write(kRegCtrl, 1);
  h.note("scheduler started, map lead 0");
  h.wait_frames(3);
  h.check_records();

  // Rounds of one fault kind per port, rotating the kinds over the ports
  const int kinds[] = {kFaultOccupancy, kFaultWrongAlloc, kFaultUncorrectable, kFaultReportCodeword};
  const int rounds = 12;
  int design_codes[256] = {};
  for (int round = 0; round <= rounds; ++round) {
    const bool last = round == rounds;
    h.wait_line_position(36000);
    const uint32_t frame = h.model.frame() + 2;
    size_t events_from = h.model.event_log.size();
    size_t faults_from = h.onus.report_faults.size();

    // Schedule the faults of this round for one frame
    std::vector<uint64_t> reports_before(h.params.ports), misc_before(h.params.ports);
    for (int p = 0; p < h.params.ports; ++p) {
      reports_before[p] = h.read(port_block(p) + kPregReports, false);
      misc_before[p] = h.read(record_reg(p, kRregMisc0), false);
      auto& requests = h.onus.faults[{p, frame}];
      const uint32_t occ_max = h.onus.occ_max[p];
      int kind = last ? kFaultOccupancy : kinds[(round + p) % 4];
      std::vector<int> order(onu_count);
      for (int o = 0; o < onu_count; ++o) order[o] = o;
      std::shuffle(order.begin(), order.end(), h.rng);

      // Two ONUs with the fault, each on one allocation of its burst
      for (int copy = 0; copy < 2; ++copy) {
        const int variant = round / 4 + p + copy;
        FaultRequest request;
        request.kind = kind;
        request.index = h.rng() % 4;
        switch (kind) {
          case kFaultOccupancy: {
            const uint32_t choices[] = {occ_max + 1, 0xFFFFFF,
                                        occ_max + 1 + static_cast<uint32_t>(h.rng() % (0xFFFFFF - occ_max))};
            request.amount = static_cast<int>(choices[variant % 3]);
            break;
          }
          case kFaultWrongAlloc: {
            const int masks[] = {1, 0x400, 0x1000, 0x1FFF};
            request.amount = masks[variant % 4];
            break;
          }
          case kFaultUncorrectable: request.amount = variant % 2; break;
          default: break;
        }
        requests[order[copy]] = request;
        h.note("port " + std::to_string(p) + " frame " + std::to_string(frame) + ": " + fault_name(kind) +
               " on ONU " + std::to_string(order[copy]) + ", allocation " + std::to_string(request.index) +
               " of its burst, amount " + std::to_string(request.amount));
      }

      // A report of exactly OCC_MAX from a third ONU, which must not be clamped
      if (kind == kFaultOccupancy) {
        FaultRequest at_limit;
        at_limit.kind = kFaultOccupancy;
        at_limit.amount = static_cast<int>(occ_max);
        at_limit.index = h.rng() % 4;
        requests[order[2]] = at_limit;
      }
    }

    // The last round stops the scheduler after the pass that builds the faulted map
    if (last) {
      h.wait_frames(1);
      h.note("stopping after the map for frame " + std::to_string(frame));
      h.finish_traffic();
    } else {
      h.wait_frames(3);
      h.check_records();
    }

    // Every injected fault gives the model's code, and nothing else does
    std::vector<ReportError> injected = injected_report_errors(h, faults_from);
    std::vector<ReportError> modelled = model_report_errors(h, events_from);
    std::vector<ReportError> missing, extra;
    std::set_difference(injected.begin(), injected.end(), modelled.begin(), modelled.end(),
                        std::back_inserter(missing));
    std::set_difference(modelled.begin(), modelled.end(), injected.begin(), injected.end(),
                        std::back_inserter(extra));
    for (const auto& error : missing) h.fail("injected " + describe(error) + ", the model recorded no such error");
    for (const auto& error : extra) h.fail("the model recorded " + describe(error) + ", which was not injected");

    // The design's CE count, discarded reports and syndrome for each port
    for (int p = 0; p < h.params.ports; ++p) {
      int port_faults = 0, port_discarded = 0;
      std::vector<int> codes;
      for (const auto& error : injected)
        if (std::get<0>(error) == p) {
          port_faults++;
          if (std::get<2>(error) != kCodeRptClamp) port_discarded++;
          codes.push_back(std::get<2>(error));
        }
      uint64_t reports = h.read(port_block(p) + kPregReports, false);
      uint64_t misc = h.read(record_reg(p, kRregMisc0), false);
      uint64_t discarded = bits(reports, 63, 32) - bits(reports_before[p], 63, 32);
      uint64_t ces = (bits(misc, 39, 32) - bits(misc_before[p], 39, 32)) & 0xFF;
      if (ces != static_cast<uint64_t>(port_faults) || discarded != static_cast<uint64_t>(port_discarded)) {
        h.fail("port " + std::to_string(p) + ": " + std::to_string(port_faults) + " report faults injected, " +
               std::to_string(port_discarded) + " of them discarding; the design counted " +
               std::to_string(ces) + " CEs and " + std::to_string(discarded) + " discarded reports");
      }
      uint64_t status = h.read(record_reg(p, kRregStatus), false);
      int code = static_cast<int>(bits(status, 15, 8));
      if (!(status & kStV)) continue;
      if ((status & (kStUe | kStDe | kStCi)) == 0) {
        if (std::find(codes.begin(), codes.end(), code) == codes.end())
          h.fail("port " + std::to_string(p) + " record holds code " + hex64(code) +
                 ", which was not injected in this round");
        design_codes[code]++;
      }
      h.write(record_reg(p, kRregStatus), status);
    }
    if (last) break;
  }

  // Totals of each code against the population's log and the model
  std::map<int, int> injected_count, model_count;
  for (const ReportFault& fault : h.onus.report_faults) injected_count[kReportCode[fault.kind]]++;
  for (const ErrorEvent& event : h.model.event_log)
    if (event.record < 8 && is_report_code(event.code)) model_count[event.code]++;
  for (int kind = 0; kind < kNumReportFaultKinds; ++kind) {
    int code = kReportCode[kind];
    std::printf("RESULT report_faults %s code 0x%02x injected %d model %d design syndromes %d\n",
                report_fault_name(kind), code, injected_count[code], model_count[code], design_codes[code]);
    if (injected_count[code] == 0) h.fail(std::string("no report was sent with ") + report_fault_name(kind));
    if (model_count[code] != injected_count[code])
      h.fail("code " + hex64(code) + " recorded " + std::to_string(model_count[code]) + " times by the model, " +
             std::to_string(injected_count[code]) + " injected");
    if (design_codes[code] == 0) h.fail("the design's record never held code " + hex64(code));
  }
  for (const auto& entry : model_count)
    if (!injected_count.count(entry.first))
      h.fail("code " + hex64(entry.first) + " recorded " + std::to_string(entry.second) + " times, never injected");
  h.check_tables(0);
}

// Reports just above, at and just below each rate's occupancy limit from ONUs of both rates on
// one port: a report is clamped by the limit of its received rate only, so a 10G report above
// OCC_MAX25 passes and a 25G one below OCC_MAX is clamped
static void test_occ_limits(Harness& h) {
  h.power_on();
  h.wait_init_done();
  const int onu_count = std::min(16, h.params.onus);
  const uint32_t limit10 = 0x20000 + h.rng() % 0x1000;
  const uint32_t limit25 = 0xC000 + h.rng() % 0x1000;
  PortSetup setup;
  setup.onus = onu_count;
  setup.allocs = 4 * onu_count;
  setup.poll = 1;
  setup.occ_max = limit10;
  setup.occ_max25 = limit25;
  setup.onu_rates = spread_rates(onu_count, 0.5);
  setup_port(h, 0, setup);
  h.read(port_block(0) + dual::kPregOccMax25);
  h.start_scheduler(1, 0);
  h.wait_frames(3);
  h.check_records();
  h.note("OCC_MAX " + std::to_string(limit10) + ", OCC_MAX25 " + std::to_string(limit25));

  // Occupancies per rate, each on an ONU of its own in every round
  const uint32_t amounts[2][4] = {{limit10 + 1, limit10, limit10 - 1, limit25 + 1},
                                  {limit25 + 1, limit25, limit25 - 1, limit10 - 1}};
  std::vector<int> by_rate[2];
  for (int o = 0; o < onu_count; ++o) by_rate[h.onus.onus[0][o].rate ? 1 : 0].push_back(o);
  if (by_rate[0].size() < 4 || by_rate[1].size() < 4) throw std::runtime_error("too few ONUs of each rate");
  const int rounds = 4;
  int clamps = 0, design_clamps = 0;
  for (int round = 0; round < rounds; ++round) {
    h.wait_line_position(36000);
    const uint32_t frame = h.model.frame() + 2;
    size_t events_from = h.model.event_log.size();
    size_t faults_from = h.onus.report_faults.size();
    uint64_t misc_before = h.read(record_reg(0, kRregMisc0), false);
    auto& requests = h.onus.faults[{0, frame}];
    std::vector<int> targets;
    for (int rate = 0; rate < 2; ++rate) {
      std::vector<int> order = by_rate[rate];
      std::shuffle(order.begin(), order.end(), h.rng);
      for (int i = 0; i < 4; ++i) {
        FaultRequest request;
        request.kind = kFaultOccupancy;
        request.index = (round + i) % 4;
        request.amount = static_cast<int>(amounts[rate][(round + i) % 4]);
        requests[order[i]] = request;
        targets.push_back(order[i] * 4 + request.index);
        h.note(std::string(rate ? "25G" : "10G") + " ONU " + std::to_string(order[i]) + " reports " +
               std::to_string(request.amount) + " on allocation " + std::to_string(order[i] * 4 + request.index) +
               " in frame " + std::to_string(frame));
      }
    }
    h.wait_frames(3);

    // The clamps that the population expects are the model's, and the design counts as many
    std::vector<ReportError> injected = injected_report_errors(h, faults_from);
    std::vector<ReportError> modelled = model_report_errors(h, events_from);
    if (injected != modelled)
      h.fail("round " + std::to_string(round) + ": " + std::to_string(injected.size()) + " clamps intended, the model made " +
             std::to_string(modelled.size()));
    for (const auto& error : modelled)
      if (std::get<2>(error) != kCodeRptClamp) h.fail("the model recorded " + describe(error));
    uint64_t misc = h.read(record_reg(0, kRregMisc0), false);
    uint64_t ces = (bits(misc, 39, 32) - bits(misc_before, 39, 32)) & 0xFF;
    clamps += static_cast<int>(injected.size());
    design_clamps += static_cast<int>(ces);
    if (ces != injected.size())
      h.fail("round " + std::to_string(round) + ": " + std::to_string(injected.size()) + " clamps expected, the design counted " +
             std::to_string(ces) + " CEs");

    // The state entries of the targets hold the clamped occupancies once the pass that took
    // the reports has ended, read against the model. The report slots themselves are emptied
    // by that pass before the model has seen the frame, so they are not read here.
    h.wait_line_position(36000);
    for (int a : targets) h.queue_read(kTblState + 16 * a);
    h.drain_axi();
    h.check_records();
    uint64_t status = h.read(record_reg(0, kRregStatus), false);
    if (status & kStV) h.write(record_reg(0, kRregStatus), status);
  }
  std::printf("RESULT occ_limits OCC_MAX %u OCC_MAX25 %u reports_at_limits %d clamps_expected %d design_ces %d\n",
              limit10, limit25, rounds * 8, clamps, design_clamps);
  if (clamps != rounds * 3) h.fail("the population intended " + std::to_string(clamps) + " clamps, not " +
                                   std::to_string(rounds * 3));
  h.finish_traffic();
  h.check_tables(0);
}

namespace {

// Map lead of the gap rounds, at which the frames after the first pass of a gap have no maps
constexpr int kGapLead = 2;

// Line word of a frame at which a host write reaches the next tick, well after every boundary
constexpr int kGapWritePosition = 20000;

// Line word by which every pass of the frame has ended, and the host master still runs
constexpr int kGapStatePosition = 33000;

// Line cycles of the shortest line reset
constexpr int64_t kGapReset = 16;

// Allocations of a port whose state entries are read after each pass
int gap_allocs(const Harness& h) { return std::min(32, h.params.allocs); }

std::string gap_case_name(bool by_port) { return by_port ? "port CTRL.enable" : "CTRL.DBA_ENABLE"; }

// Read a register at once, whatever the line position
uint64_t read_now(Harness& h, uint32_t addr) {
  auto op = h.queue_read_first(addr);
  h.run_until([&] { return op->done; }, 1000, "a register read");
  return op->result;
}

// One frame of a few dozen words: a line reset of the shortest length ends the running frame,
// and the next frame start begins a new one. The next reset waits until FRAME shows the tick,
// because a frame start still on its way may or may not be seen. A tick within PASS_CYCLES of
// the previous pass's may find it running, and DBA_STATS says whether it did.
void short_frame(Harness& h) {
  const uint32_t before = h.model.frame();
  h.line_reset_assert();
  const int64_t from = h.line_cycle;
  h.run_until([&] { return h.line_cycle >= from + kGapReset; }, 4 * kGapReset + 16, "the end of the line reset");
  h.line_reset_release();
  h.run_until([&] { return h.line_known && h.model.frame() == before + 1; }, 4000,
              "the frame start after the line reset");
  for (int polls = 0; static_cast<uint32_t>(read_now(h, kRegFrame)) != before + 1; ++polls)
    if (polls > 20) {
      h.fail("FRAME does not show tick " + std::to_string(before + 1) + " after a line reset");
      throw std::runtime_error("gap");
    }
  if (h.model.tick_open()) {
    h.run_core_cycles(200);
    const uint64_t overruns = bits(read_now(h, kRegDbaStats), 47, 32);
    h.model.resolve_tick(overruns != (h.model.overruns & 0xFFFF));
  }
}

// Compare the state entries of the allocations in use with the model, after the frame's passes
void compare_state(Harness& h) {
  h.wait_line_position(kGapStatePosition);
  for (int p = 0; p < h.params.ports; ++p)
    for (int a = 0; a < gap_allocs(h); ++a) {
      h.queue_read(kTblState + 16 * (kAllocStride * p + a));
      h.queue_read(kTblState + 16 * (kAllocStride * p + a) + 8);
      h.queue_read(kTblStateHigh + 16 * (kAllocStride * p + a));
      h.queue_read(kTblStateHigh + 16 * (kAllocStride * p + a) + 8);
    }
  h.drain_axi();
}

struct GapTotals {
  int rounds = 0;
  int short_frames = 0;
  int gap_passes = 0;
  int refused = 0;
  int overruns = 0;
  // Tick of the latest round's first frame without a pass
  uint32_t stop = 0;
};

// One gap: passes stop at tick T with the reports of the frames before it left in the slots,
// frames without passes follow until tick T + ticks takes the enable again, and the passes after
// it are compared with the model for frames_after frames. Returns the stale reports that a pass
// with the gap set refused to take as fresh or to keep.
int gap_round(Harness& h, bool by_port, uint32_t ticks, GapTotals& totals, uint32_t frames_after = 3) {
  const int lead = h.model.lead();
  h.wait_line_position(kGapWritePosition);
  const uint32_t stop = h.model.frame() + 1;
  totals.stop = stop;
  // Count the allocations whose report the last pass took as fresh. An age of 0 does not show it,
  // because a pass that owes no report keeps the age.
  const uint32_t last = stop - 1;
  int fresh = 0, passed = 0;
  for (auto g = h.model.grants.rbegin(); g != h.model.grants.rend() && g->frame == last; ++g)
    if (g->alloc < gap_allocs(h)) {
      passed++;
      fresh += g->fresh;
    }
  if (passed == 0) h.fail("no allocation was active in pass " + std::to_string(last) + " before the gap");
  const uint64_t overruns_before = h.model.overruns;
  if (by_port)
    for (int p = 0; p < h.params.ports; ++p) h.write(port_block(p) + kPregCtrl, 0);
  else
    h.write(kRegCtrl, static_cast<uint64_t>(lead) << 1);

  // Let the frames already mapped play out and their reports reach the slots
  h.run_until([&] { return h.model.frame() == stop + lead + 1 && h.line_position > 4200; },
              static_cast<int64_t>(lead + 3) * kCoreCyclesPerFrame, "the hook after the last mapped frame");
  int planted = 0;
  for (int p = 0; p < h.params.ports; ++p)
    for (int a = 0; a < gap_allocs(h); ++a)
      for (int parity = 0; parity < 2; ++parity) planted += h.model.slots[p][a][parity].valid;

  // Short frames up to the one before the enabling tick, which runs whole
  const uint32_t restart = stop + ticks;
  while (h.model.frame() + 1 != restart) {
    short_frame(h);
    totals.short_frames++;
  }
  h.wait_line_position(kGapWritePosition);
  if (by_port)
    for (int p = 0; p < h.params.ports; ++p) h.write(port_block(p) + kPregCtrl, 1);
  else
    h.write(kRegCtrl, 1 | (static_cast<uint64_t>(lead) << 1));

  // Before each pass after the gap, count the reports that the stamp alone would take as fresh or
  // keep in a pass with the gap set
  int refused = 0, gap_passes = 0;
  h.before_passes = [&] {
    const uint32_t f = h.model.frame();
    for (int p = 0; p < h.params.ports; ++p) {
      if (!h.model.pass_gap(p)) continue;
      gap_passes++;
      const int parity = (f - 1) & 1;
      int stale = 0;
      for (int a = 0; a < gap_allocs(h); ++a) {
        const ReportSlot& slot = h.model.slots[p][a][parity];
        stale += slot.valid && (slot.stamp == ((f - 1) & 0xFF) || slot.stamp == ((f + 1) & 0xFF));
      }
      refused += stale;
      h.note("pass " + std::to_string(f) + " of port " + std::to_string(p) + ": slot parity " + std::to_string(parity) +
             " unread for 254 frames, " + std::to_string(stale) + " stale reports with a matching stamp");
    }
  };

  // Passes restart through the one that the stamp alone would fool last, three frames on, or as
  // many as the caller asks
  for (uint32_t f = restart; f <= restart + frames_after; ++f) {
    h.run_until([&] { return h.model.frame() == f; }, 2 * kCoreCyclesPerFrame, "the next frame");
    compare_state(h);
  }
  h.before_passes = nullptr;
  h.check_records();

  const uint64_t overruns = h.model.overruns - overruns_before;
  h.note(gap_case_name(by_port) + " cleared for " + std::to_string(ticks) + " ticks from tick " + std::to_string(stop) +
         ": " + std::to_string(fresh) + " allocations fresh before it, " + std::to_string(planted) +
         " reports in the slots, " + std::to_string(gap_passes) +
         " passes with the gap set, " + std::to_string(refused) + " stale reports refused, " +
         std::to_string(overruns) + " overruns");
  if (gap_passes == 0) h.fail("no pass after " + std::to_string(ticks) + " ticks without one had the gap set");
  totals.rounds++;
  totals.gap_passes += gap_passes;
  totals.refused += refused;
  totals.overruns += static_cast<int>(overruns);
  return refused;
}

}  // namespace

// Passes stopped for 253 to 256 ticks, by the port enables and by DBA_ENABLE, with reports of
// the frames before the gap left in both slot parities. A stamp of 8 bits repeats after 256
// frames, so the passes after the gap must take none of them as fresh. The ticks without a pass
// are made short by line resets of the shortest length.
static void test_report_gap(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = std::min(8, h.params.onus);
  setup.allocs = gap_allocs(h);
  setup.poll = 1;
  setup.load = 0.4;
  for (int p = 0; p < h.params.ports; ++p) {
    // Boundaries well after the tick, so that the lane and the pass take the same enable
    setup.offset = 200 + 16 * p;
    setup_port(h, p, setup);
  }
  h.start_scheduler((1u << h.params.ports) - 1, kGapLead);
  h.wait_frames(kGapLead + 4);
  h.check_records();

  GapTotals totals;
  for (bool by_port : {true, false}) {
    int refused = 0;
    for (uint32_t ticks : {253u, 254u, 255u, 256u}) refused += gap_round(h, by_port, ticks, totals);
    if (refused == 0)
      h.fail("no stale report met a pass after a gap by " + gap_case_name(by_port) + "; the test did not reach its case");
  }
  h.finish_traffic();
  h.check_tables(0);
  std::printf("RESULT report_gap rounds %d short frames %d gap passes %d stale reports refused %d overruns %d maps %llu "
              "packets %llu\n",
              totals.rounds, totals.short_frames, totals.gap_passes, totals.refused, totals.overruns,
              static_cast<unsigned long long>(h.maps_compared), static_cast<unsigned long long>(h.packets_compared));
}

namespace {

// Cooperative allocations of the record gap test: one kind whose assured credit always covers
// its queue, and one whose credit binds, so that words stay queued across the gap
constexpr uint32_t kWideAssured = 800;
constexpr uint32_t kWideWords = 400;
constexpr uint32_t kNarrowAssured = 160;
constexpr uint32_t kNarrowWords = 80;
constexpr uint32_t kNarrowBeforeGap = 600;

bool wide_kind(int a) { return a % 4 == 1; }

// Hints for every cooperative allocation of every port, one per map frame that a pass builds. The
// words reach the ONU's queue after its burst of the frame before, so the design knows every word
// queued from the hints and reports alone.
struct GapHints {
  Harness& h;
  uint32_t last_sent = 0;
  bool started = false;
  // Map frames hinted: up to last_before, and from first_after on
  uint32_t last_before = 0xFFFFFFFF;
  uint32_t first_after = 0;

  explicit GapHints(Harness& harness) : h(harness) {}

  void send() {
    const uint32_t now = h.model.frame();
    const uint32_t frame = now + static_cast<int16_t>(h.hint_frame() - static_cast<uint16_t>(now));
    if (started && static_cast<int32_t>(frame - last_sent) <= 0) return;
    started = true;
    last_sent = frame;
    const bool before = static_cast<int32_t>(frame - last_before) <= 0;
    if (!before && static_cast<int32_t>(frame - first_after) < 0) return;
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 1; a < gap_allocs(h); a += 2) {
        uint32_t words = h.rng() % ((wide_kind(a) ? kWideWords : kNarrowWords) + 1);
        if (!wide_kind(a) && before && static_cast<int32_t>(last_before - frame) < 3) words = kNarrowBeforeGap;
        h.queue_hint(p, a, frame, words);
        h.onus.allocs[p][a].fronthaul[frame] += words;
      }
  }
};

}  // namespace

// Passes stopped for 256, 257 and 258 ticks at map lead 2, so that the stamp of the state entry's
// record has wrapped to 1, 2 and 3 frames before the first pass after the gap. Half of the
// allocations are cooperative and hinted in every map frame that a pass builds with its hints, so
// their records hold grants and hinted words when the passes stop, and the hints of the last three
// maps before the gap leave words queued across it for half of them. The passes after the gap must use no
// stale record: besides the maps and the state entries of both windows against the model, every
// grant of a cooperative allocation must equal its queue at the burst (the minimum grant for an
// empty queue), where its credit covers the queue, and otherwise lie between its assured words
// and its queue.
static void test_report_gap_record(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = std::min(8, h.params.onus);
  setup.allocs_per_onu = std::max(1, gap_allocs(h) / setup.onus);
  setup.allocations.resize(gap_allocs(h));
  for (int a = 0; a < gap_allocs(h); ++a) {
    AllocSetup& alloc = setup.allocations[a];
    alloc.poll = 1;
    if (a % 2 == 0) {
      alloc.fixed = 40;
      alloc.assured = 60;
      alloc.nonassured = 200;
      alloc.max = 400;
      alloc.weight = 1 + a % 4;
      alloc.be = true;
      alloc.rate = 0.4 * kFrameBudget / gap_allocs(h);
    } else {
      alloc.assured = wide_kind(a) ? kWideAssured : kNarrowAssured;
      alloc.coop = true;
    }
  }
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = 200 + 16 * p;
    setup_port(h, p, setup);
  }

  // Every grant of a cooperative allocation against its queue
  GrantLedger ledger(h);
  for (int p = 0; p < h.params.ports; ++p)
    for (int a = 1; a < gap_allocs(h); a += 2) ledger.watch(p, a);
  uint32_t checked_from = 0, first_fresh = 0;
  int grants = 0, bad = 0, queued_after = 0, fresh_queued = 0;
  ledger.on_grant = [&](const GrantLedger::Grant& g) {
    const int min_grant = static_cast<int>(h.model.port[g.port].effective_min_grant());
    const int64_t assured = wide_kind(g.alloc) ? kWideAssured : kNarrowAssured;
    const int64_t most = std::max<int64_t>(min_grant, g.queue);
    const int64_t least = std::max<int64_t>(min_grant, std::min(g.queue, assured));
    grants++;
    if (checked_from && static_cast<int32_t>(g.frame - checked_from) >= 0 && g.queue > 0) queued_after++;
    if (first_fresh && g.frame == first_fresh && g.queue > 0) fresh_queued++;
    if (g.len <= most && g.len >= least) return;
    if (++bad <= 16)
      h.fail("port " + std::to_string(g.port) + " allocation " + std::to_string(g.alloc) + " map frame " +
             std::to_string(g.frame) + ": granted " + std::to_string(g.len) + " words with " +
             std::to_string(g.queue) + " queued, allowed " + std::to_string(least) + " to " + std::to_string(most));
  };
  ledger.attach();
  h.start_scheduler((1u << h.params.ports) - 1, kGapLead);

  // Hint from the first frame that hint_frame shows at the running lead
  h.wait_frames(1);
  GapHints hints(h);
  h.on_frame_hook = [&] { hints.send(); };
  h.wait_frames(kGapLead + 4);
  h.check_records();

  // Plan each gap four ticks ahead, before the hints of the last three maps built before it go
  // out, so that those hints are the larger ones and no hint goes out for a map frame that no pass
  // builds
  GapTotals totals;
  const std::pair<bool, uint32_t> rounds[] = {{true, 256u}, {false, 257u}, {true, 258u}};
  const uint32_t frames_after = 2 * kGapLead + 4;
  for (const auto& round : rounds) {
    h.run_until([&] { return h.line_known && h.line_position == 1000; }, 2 * kCoreCyclesPerFrame, "a frame start");
    const uint32_t stop = h.model.frame() + 4;
    const uint32_t restart = stop + round.second;
    hints.last_before = stop + kGapLead;
    // The first two passes after the gap find their hint slots unread for 254 frames and use no
    // hint (hgap), so hints resume with the map of the third
    hints.first_after = restart + 3 + kGapLead;
    checked_from = hints.first_after;
    first_fresh = restart + 3 + 2 * kGapLead;
    const int queued_before = queued_after, fresh_before = fresh_queued;
    h.run_until([&] { return h.line_known && h.model.frame() + 1 == stop && h.line_position == 1000; },
                5 * kCoreCyclesPerFrame, "the frame before the gap");
    gap_round(h, round.first, round.second, totals, frames_after);
    if (totals.stop != stop) h.fail("the gap started at tick " + std::to_string(totals.stop) + ", not " + std::to_string(stop));
    h.note("after the gap of " + std::to_string(round.second) + " ticks: " + std::to_string(queued_after - queued_before) +
           " grants of cooperative allocations with words queued, " + std::to_string(fresh_queued - fresh_before) +
           " of them in map frame " + std::to_string(first_fresh) + ", the first built from a fresh report");
    if (fresh_queued == fresh_before)
      h.fail("no cooperative allocation had words queued at the first map built from a fresh report after the gap");
    hints.last_before = 0xFFFFFFFF;
  }
  h.on_frame_hook = nullptr;
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.check_hint_counters();
  h.finish_traffic();
  ledger.detach();
  h.check_tables(0);
  std::printf("RESULT report_gap_record rounds %d short frames %d gap passes %d stale reports refused %d overruns %d "
              "cooperative grants %d checked, %d after the gaps with words queued, %d outside their queue and credit, "
              "maps %llu\n",
              totals.rounds, totals.short_frames, totals.gap_passes, totals.refused, totals.overruns, grants,
              queued_after, bad, static_cast<unsigned long long>(h.maps_compared));
}

void register_report_tests(std::map<std::string, TestFunction>& tests) {
  tests["occ_limits"] = test_occ_limits;
  tests["report_faults"] = test_report_faults;
  tests["report_gap"] = test_report_gap;
  tests["report_gap_record"] = test_report_gap_record;
}

}  // namespace eld
