// Report fault tests

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "eld_harness.h"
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

void register_report_tests(std::map<std::string, TestFunction>& tests) {
  tests["report_faults"] = test_report_faults;
}

}  // namespace eld
