// Harness entry point: eld_harness +test=NAME +seed=N

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <stdexcept>
#include <string>

#include "eld_harness.h"

#include "Veld_top.h"

#ifndef ELD_NUM_PORTS
#define ELD_NUM_PORTS 8
#endif
#ifndef ELD_ONUS_PER_PORT
#define ELD_ONUS_PER_PORT 256
#endif
#ifndef ELD_ALLOCS_PER_PORT
#define ELD_ALLOCS_PER_PORT 1024
#endif

namespace eld {
using TestFunction = void (*)(Harness&);
std::map<std::string, TestFunction> all_tests();
void register_report_tests(std::map<std::string, TestFunction>& tests);
void register_ranging_tests(std::map<std::string, TestFunction>& tests);
void register_drift_tests(std::map<std::string, TestFunction>& tests);
void register_sla_tests(std::map<std::string, TestFunction>& tests);
void register_behaviour_tests(std::map<std::string, TestFunction>& tests);
void register_event_tests(std::map<std::string, TestFunction>& tests);
void register_line_tests(std::map<std::string, TestFunction>& tests);
void register_stored_tests(std::map<std::string, TestFunction>& tests);
void register_hint_tests(std::map<std::string, TestFunction>& tests);
void register_coop_tests(std::map<std::string, TestFunction>& tests);
void register_grant_tests(std::map<std::string, TestFunction>& tests);
void register_lost_tests(std::map<std::string, TestFunction>& tests);
}  // namespace eld

int main(int argc, char** argv) {
  std::string test = "one_port";
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    else if (arg.rfind("+seed=", 0) == 0) seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    else if (arg.rfind("+", 0) != 0 && i == 1) test = arg;
    else if (arg.rfind("+", 0) != 0 && i == 2) seed = std::strtoul(arg.c_str(), nullptr, 0);
  }
  auto tests = eld::all_tests();
  eld::register_report_tests(tests);
  eld::register_ranging_tests(tests);
  eld::register_drift_tests(tests);
  eld::register_sla_tests(tests);
  eld::register_behaviour_tests(tests);
  eld::register_event_tests(tests);
  eld::register_line_tests(tests);
  eld::register_stored_tests(tests);
  eld::register_hint_tests(tests);
  eld::register_coop_tests(tests);
  eld::register_grant_tests(tests);
  eld::register_lost_tests(tests);
  if (test == "list") {
    for (const auto& entry : tests) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("ERROR: unknown test %s\n", test.c_str());
    return 2;
  }

  eld::BuildParams params;
  params.ports = ELD_NUM_PORTS;
  params.onus = ELD_ONUS_PER_PORT;
  params.allocs = ELD_ALLOCS_PER_PORT;
  std::printf("[%s] seed %u, %d ports, %d ONUs and %d allocations per port\n", test.c_str(),
              seed, params.ports, params.onus, params.allocs);

  eld::Harness::command_args(argc, argv);
  eld::Harness harness(params, seed, test);
  harness.watchdog_cycles = 400ll * eld::kCoreCyclesPerFrame;
  if (const char* env = std::getenv("ELD_WATCHDOG_FRAMES"))
    harness.watchdog_cycles = std::atoll(env) * eld::kCoreCyclesPerFrame;
  try {
    found->second(harness);
  } catch (const std::exception& error) {
    harness.fail(std::string("test stopped: ") + error.what());
  }
  harness.invariants.finish();
  std::printf("[%s] %llu core cycles, %llu maps, %llu packets, %llu beats compared\n",
              test.c_str(), static_cast<unsigned long long>(harness.core_cycle),
              static_cast<unsigned long long>(harness.maps_compared),
              static_cast<unsigned long long>(harness.packets_compared),
              static_cast<unsigned long long>(harness.beats_compared));
  // Cover points seen by the model in this run
  std::map<std::string, uint64_t> cover;
  for (const auto& outcome : harness.model.outcomes) {
    cover[std::string("class ") + eld::class_name(outcome.cls)]++;
    if (outcome.cls != eld::kMissing) cover[outcome.rate ? "bursts at 25G" : "bursts at 10G"]++;
  }
  for (const auto& event : harness.model.event_log) {
    static const char* severity[] = {"-", "CE", "DE", "UE", "CI"};
    char key[48];
    if (event.record >= 8)
      std::snprintf(key, sizeof(key), "record %s code 0x%02x table %d", severity[event.severity],
                    event.code, event.record);
    else
      std::snprintf(key, sizeof(key), "record %s code 0x%02x", severity[event.severity], event.code);
    cover[key]++;
  }
  const eld::HintCounts& hints = harness.model.hint_count;
  cover["hints admitted"] = hints.admitted;
  cover["hints late"] = hints.late;
  cover["hints out of range"] = hints.range;
  cover["hints waited"] = hints.waited;
  cover["hints replaced"] = hints.replaced;
  cover["hints ignored"] = hints.ignored;
  cover["hints suppressed"] = hints.suppressed;
  cover["hints passed by a raised lead"] = hints.passed_by_lead;
  for (int p = 0; p < params.ports; ++p) {
    cover["packets closed"] += harness.model.port[p].packets_closed;
    cover["maps withheld"] += harness.model.port[p].maps_withheld;
    cover["reports written"] += harness.model.port[p].reports_written;
    cover["25G words across beats"] += harness.model.port[p].words_across_beats;
  }
  for (const auto& entry : cover)
    std::printf("COVER %s: %llu\n", entry.first.c_str(), static_cast<unsigned long long>(entry.second));

  harness.write_coverage();
  if (harness.failed()) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
