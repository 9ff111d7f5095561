// Testbench around the Verilated top
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "eld_invariants.h"
#include "eld_model.h"
#include "onu_population.h"

// Declared here and included only where its ports are used, so that a file that does not use
// them compiles alike for every parameter set and the compiler cache serves them all
class Veld_top;
class VerilatedContext;

namespace eld {

struct AxiOp {
  bool write = false;
  uint32_t addr = 0;
  uint64_t data = 0;
  uint8_t strb = 0xFF;
  bool check = true;
  bool any_time = false;
  bool done = false;
  uint64_t result = 0;
  int resp = 0;
  int64_t issued = 0;
  int64_t completed = 0;
};

struct UpBeat {
  Beat beat;
  int64_t time = 0;
};

// Hint counters as read over the host port
struct HintCounterRead {
  uint64_t hints = 0;
  uint64_t discards = 0;
  uint64_t use = 0;
};

// Latency probe: a report whose effect is awaited in a map
struct LatencyProbe {
  int port = 0;
  int alloc = 0;
  uint32_t report_frame = 0;
  int64_t report_core_time = -1;
  int64_t seen_core_time = -1;
  uint32_t threshold = 0;
};

class Harness {
 public:
  Harness(const BuildParams& params, uint32_t seed, const std::string& test);

  // Simulator options from the command line (+verilator+...), taken before construction
  static void command_args(int argc, char** argv);
  // Write line and branch coverage where the build measures it
  void write_coverage();
  ~Harness();

  // Simulation control
  void step();
  void run_core_cycles(int64_t cycles);
  void run_until(const std::function<bool()>& done, int64_t limit, const char* what);
  void wait_frames(int frames);
  void wait_line_position(int position);

  // Host port
  std::shared_ptr<AxiOp> queue_write(uint32_t addr, uint64_t data, uint8_t strb = 0xFF,
                                     bool check = true);
  std::shared_ptr<AxiOp> queue_read(uint32_t addr, bool check = true);
  std::shared_ptr<AxiOp> queue_read_first(uint32_t addr);
  void write(uint32_t addr, uint64_t data, uint8_t strb = 0xFF, bool check = true);
  uint64_t read(uint32_t addr, bool check = true);
  int last_resp = 0;
  void drain_axi();
  void start_scheduler(uint32_t port_mask, int lead);

  // Resets and bring-up
  void power_on();
  void core_reset_assert();
  void core_reset_release();
  void core_reset_pulse(int64_t cycles);
  void line_reset_assert();
  void line_reset_release();
  void line_reset_pulse(int64_t cycles);
  Veld_top* top() { return top_.get(); }
  void wait_init_done();

  // Checks
  void fail(const std::string& message);
  void note(const std::string& message);
  bool failed() const { return failures_ > 0; }
  int failure_count() const { return failures_; }
  void check_records();
  void check_counters();
  void check_tables(int samples);
  void check_payload_drained();
  void finish_traffic();

  // Hint source on s_axis_hint: queued hints are offered in order, each held until taken
  void queue_hint(uint64_t tdata);
  void queue_hint(int port, int local, uint32_t frame, uint32_t words);
  size_t hints_queued() const { return hint_queue_.size(); }
  bool hints_idle() const;
  void wait_hints_idle(int64_t limit_cycles);
  uint16_t hint_frame() const;
  bool has_hint_port() const;
  // Hint counters read at a settled time and compared with the model
  HintCounterRead check_hint_counters();
  // Hint window entries of random allocations (every one for 0), compared where the model is exact
  void check_hint_table(int samples);
  // Chance that tvalid stays low in a cycle with a hint queued
  double hint_gap = 0.0;
  // Keep the queue and tvalid through a core reset instead of emptying the source
  bool hint_hold_through_reset = false;
  // Read PASS_CYCLES in every frame once hints were sent, so the model knows when each pass's
  // reads of its hint parity end
  bool hint_pass_reads = true;
  std::function<void(const HintRecord&)> on_hint;

  // Configuration state shared with tests
  BuildParams params;
  Model model;
  OnuPopulation onus;
  std::mt19937 rng;
  std::string test_name;
  uint32_t seed;

  // Stream controls
  double map_ready_probability[kMaxPorts];
  bool map_ready_forced_low[kMaxPorts] = {};
  double up_ready_probability = 0.8;
  bool up_ready_forced_low = false;
  bool axi_safe_window = true;

  // Line side state
  bool line_known = false;
  int line_position = 0;
  int64_t line_cycle = 0;
  int64_t core_cycle = 0;
  std::map<uint32_t, int64_t> frame_start_time;
  int offset[kMaxPorts] = {};
  std::map<std::pair<int, uint32_t>, std::vector<PhySample>> plans;
  std::map<std::pair<int, uint32_t>, std::vector<PhySample>> recorded;
  std::vector<std::pair<int64_t, int64_t>> rogue_intervals[kMaxPorts];
  bool drive_enabled = true;
  bool core_in_reset = false;
  bool line_in_reset = false;

  // Map and payload observation
  std::map<uint32_t, std::vector<uint64_t>> received_maps[kMaxPorts];
  std::map<uint32_t, int64_t> map_done_time[kMaxPorts];
  std::map<uint32_t, int64_t> map_header_time[kMaxPorts];
  std::vector<uint64_t> map_partial[kMaxPorts];
  std::vector<int64_t> map_partial_time[kMaxPorts];
  std::deque<UpBeat> dut_beats[kMaxPorts];
  uint64_t beats_compared = 0;
  uint64_t packets_compared = 0;
  uint64_t maps_compared = 0;
  uint64_t descriptors_seen = 0;
  std::vector<LatencyProbe> probes;
  std::function<void(int port, const MapFrame& map, const std::vector<int64_t>& times)> on_map;
  std::function<void(int port, const MapFrame& map)> before_plan;
  std::function<void(int port, const MapFrame& map)> on_late_map;
  int64_t core_time_of_line(int64_t line) const { return (250 * line - 51) / 162; }
  std::function<void()> on_frame_hook;
  std::function<void()> before_passes;
  uint32_t late_maps_allowed = 0;
  int64_t irq_cri_rise = -1;
  bool irq_cri_level = false;

  int64_t watchdog_cycles = 0;
  bool trace_axi = false;
  bool axi_prime_writes = false;
  int64_t line_release_delay = 2000;
  bool trace_frames = false;
  uint32_t trace_map_ports = 0;
  uint64_t map_valid_cycles = 0;
  uint64_t up_stall_cycles = 0;

  // Free-running host port for tests that drive it by hand
  bool manual_axi = false;
  int manual_bresp = -1;
  int manual_rresp = -1;
  uint64_t manual_rdata = 0;
  int64_t manual_bcycle = -1;
  int64_t manual_rcycle = -1;

  Invariants invariants{*this};

  // Payload checked per allocation outcome instead of beat by beat
  bool relaxed_payload = false;
  uint32_t ports_unchecked = 0;

 private:
  void core_rise();
  void line_rise();
  void axi_engine(bool aw_hs, bool w_hs, bool b_hs, bool ar_hs, bool r_hs);
  void frame_hook();
  void compare_beats(int port);
  void take_map(int port, const std::vector<uint64_t>& descriptors, const std::vector<int64_t>& times);
  void drive_phy();
  bool in_safe_window() const;
  void hint_port(bool after_edge);
  void evaluate();
  bool inputs_moved();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Veld_top> top_;
  int64_t next_core_edge_ = 0;
  int64_t next_line_edge_ = 37;
  bool clk_ = false;
  bool line_clk_ = false;
  std::vector<uint64_t> settled_inputs_;
  std::vector<uint64_t> input_values_;
  std::deque<std::shared_ptr<AxiOp>> axi_queue_;
  std::shared_ptr<AxiOp> axi_current_;
  bool aw_pending_ = false;
  bool w_pending_ = false;
  bool ar_pending_ = false;
  int failures_ = 0;
  int64_t reset_checks_from_ = 0;
  int reset_beats_dropped_ = 0;
  int reset_descriptors_dropped_ = 0;
  int aw_delay_ = 0;
  int w_delay_ = 0;
  int axi_w_skew_fixed_ = -100;
  bool up_stall_ = false;
  Beat up_stall_beat_;
  bool map_stall_[kMaxPorts] = {};
  uint64_t map_stall_data_[kMaxPorts] = {};
  bool map_stall_last_[kMaxPorts] = {};
  std::deque<uint64_t> hint_queue_;
  bool hint_offered_ = false;
  bool hint_taken_ = false;
  bool hints_used_ = false;
  size_t hint_log_seen_ = 0;
  int64_t core_release_cycle_ = -1;
  std::shared_ptr<AxiOp> pass_cycles_op_;
  uint32_t pass_cycles_frame_ = 0;
};

}  // namespace eld
