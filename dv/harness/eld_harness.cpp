// Testbench engine: clocks, host port, streams and the PHY

#include "eld_harness.h"

#include "Veld_top.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <stdexcept>
#include <type_traits>
#include <utility>

#include "signal_access.h"

namespace eld {

// Hint port pins of the top, where the build has them
template <typename Top, typename = void>
struct HasHintPort : std::false_type {};
template <typename Top>
struct HasHintPort<Top, std::void_t<decltype(std::declval<Top&>().s_axis_hint_tvalid)>> : std::true_type {};

struct HintPins {
  bool valid = false;
  bool ready = false;
  uint64_t data = 0;
  uint16_t frame = 0;
};

template <typename Top>
static bool read_hint_pins(const Top* t, HintPins& pins) {
  if constexpr (HasHintPort<Top>::value) {
    pins.valid = t->s_axis_hint_tvalid;
    pins.ready = t->s_axis_hint_tready;
    pins.data = t->s_axis_hint_tdata;
    pins.frame = t->hint_frame;
    return true;
  } else {
    (void)t;
    (void)pins;
    return false;
  }
}

template <typename Top>
static void drive_hint_pins(Top* t, bool valid, uint64_t data) {
  if constexpr (HasHintPort<Top>::value) {
    t->s_axis_hint_tvalid = valid;
    t->s_axis_hint_tdata = data;
  } else {
    (void)t;
    (void)valid;
    (void)data;
  }
}

// Every input but the clocks
template <typename Top>
static void read_inputs(const Top* t, std::vector<uint64_t>& values) {
  values.assign({t->rst, t->line_rst, t->s_axil_awvalid, t->s_axil_awaddr, t->s_axil_awprot, t->s_axil_wvalid,
                 t->s_axil_wdata, t->s_axil_wstrb, t->s_axil_bready, t->s_axil_arvalid, t->s_axil_araddr,
                 t->s_axil_arprot, t->s_axil_rready, t->m_axis_map_tready, t->m_axis_up_tready, t->phy_rate,
                 t->phy_valid, t->phy_burst_start, t->phy_delim_found, t->phy_signal_detect, t->phy_fec_valid,
                 t->phy_fec_corrected, t->phy_fec_uncorrectable});
  constexpr std::size_t kPhyWords = std::remove_reference_t<decltype(t->phy_data)>::Words;
  for (std::size_t i = 0; i < kPhyWords; ++i) values.push_back(t->phy_data[i]);
  if constexpr (HasHintPort<Top>::value) {
    values.push_back(t->s_axis_hint_tvalid);
    values.push_back(t->s_axis_hint_tdata);
  }
}

// Half periods in units of 1/162 of a core period: 480 MHz and 311.04 MHz are 81:125
constexpr int64_t kCoreHalf = 81;
constexpr int64_t kLineHalf = 125;
constexpr int kHookPosition = 4096;

static int g_argc = 0;
static char** g_argv = nullptr;

void Harness::command_args(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
}

void Harness::write_coverage() {
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

Harness::Harness(const BuildParams& build, uint32_t seed_value, const std::string& test)
    : params(build), model(build), onus(build, seed_value * 7919u + 13u), rng(seed_value),
      test_name(test), seed(seed_value), context_(new VerilatedContext) {
  context_->debug(0);
  if (g_argv) context_->commandArgs(g_argc, g_argv);
  context_->randReset(2);
  context_->fatalOnError(false);
  trace_axi = std::getenv("ELD_TRACE_AXI") != nullptr;
  trace_frames = std::getenv("ELD_TRACE_FRAMES") != nullptr;
  if (const char* ports = std::getenv("ELD_TRACE_MAPS")) trace_map_ports = std::strtoul(ports, nullptr, 0);
  model.trace_buffer = std::getenv("ELD_TRACE_BUFFER") != nullptr;
  if (const char* skew = std::getenv("ELD_AXI_W_SKEW")) axi_w_skew_fixed_ = std::atoi(skew);
  axi_prime_writes = std::getenv("ELD_AXI_PRIME_WRITES") != nullptr;
  if (const char* delay = std::getenv("ELD_LINE_RELEASE_DELAY")) line_release_delay = std::atoll(delay);
  if (axi_prime_writes) std::printf("NOTE: every write is preceded by an unmapped write of the same data\n");
  top_.reset(new Veld_top(context_.get()));
  for (int p = 0; p < kMaxPorts; ++p) map_ready_probability[p] = 0.75;
  top_->clk = 0;
  top_->line_clk = 0;
  top_->rst = 1;
  top_->line_rst = 1;
  top_->m_axis_up_tready = 0;
  drive_hint_pins(top_.get(), false, 0);
  evaluate();
}

Harness::~Harness() { top_->final(); }

void Harness::fail(const std::string& message) {
  failures_++;
  if (failures_ <= 40)
    std::printf("ERROR [core %lld line %lld]: %s\n", static_cast<long long>(core_cycle),
                static_cast<long long>(line_cycle), message.c_str());
  if (failures_ == 40) std::printf("ERROR: further errors not printed\n");
  std::fflush(stdout);
}

void Harness::note(const std::string& message) {
  std::printf("[%s] frame %d: %s\n", test_name.c_str(), model.frame_valid() ? static_cast<int>(model.frame()) : -1,
              message.c_str());
  std::fflush(stdout);
}

bool Harness::in_safe_window() const {
  if (!line_known) return true;
  return line_position >= 900 && line_position <= 37500;
}

void Harness::step() {
  context_->time(static_cast<uint64_t>(std::min(next_core_edge_, next_line_edge_)));
  if (next_core_edge_ <= next_line_edge_) {
    clk_ = !clk_;
    next_core_edge_ += kCoreHalf;
    if (clk_) {
      core_rise();
    } else if (inputs_moved()) {
      evaluate();
    }
  } else {
    line_clk_ = !line_clk_;
    next_line_edge_ += kLineHalf;
    if (line_clk_) {
      line_rise();
    } else if (inputs_moved()) {
      evaluate();
    }
  }

  // Fail on every assertion that fired, since errors do not stop the run
  if (context_->assertOn() && (context_->gotError() || context_->errorCount() > 0)) {
    context_->gotError(false);
    context_->gotFinish(false);
    context_->errorCount(0);
    fail("a bound assertion failed, see the %Error line above");
  }
}

// Evaluate the model and keep the inputs that it has taken
void Harness::evaluate() {
  top_->eval();
  read_inputs(top_.get(), settled_inputs_);
}

bool Harness::inputs_moved() {
  read_inputs(top_.get(), input_values_);
  return input_values_ != settled_inputs_;
}

void Harness::run_core_cycles(int64_t cycles) {
  int64_t target = core_cycle + cycles;
  while (core_cycle < target) step();
}

void Harness::run_until(const std::function<bool()>& done, int64_t limit, const char* what) {
  int64_t start = core_cycle;
  while (!done()) {
    step();
    if (core_cycle - start > limit) {
      fail(std::string("timed out waiting for ") + what);
      throw std::runtime_error("watchdog");
    }
  }
}

void Harness::wait_frames(int frames) {
  int64_t target = core_cycle + static_cast<int64_t>(frames) * kCoreCyclesPerFrame;
  while (core_cycle < target) step();
}

void Harness::wait_line_position(int position) {
  run_until([&] { return line_known && line_position == position; }, 3 * kCoreCyclesPerFrame,
            "line position");
}

// Core clock edge: take handshakes seen before the edge, then drive new inputs
void Harness::core_rise() {
  Veld_top* t = top_.get();
  bool aw_hs = t->s_axil_awvalid && t->s_axil_awready;
  bool w_hs = t->s_axil_wvalid && t->s_axil_wready;
  bool b_hs = t->s_axil_bvalid && t->s_axil_bready;
  bool ar_hs = t->s_axil_arvalid && t->s_axil_arready;
  bool r_hs = t->s_axil_rvalid && t->s_axil_rready;
  uint64_t rdata = t->s_axil_rdata;
  int rresp = t->s_axil_rresp;
  int bresp = t->s_axil_bresp;

  // Map streams before the edge
  bool map_hs[kMaxPorts] = {};
  uint64_t map_data[kMaxPorts] = {};
  bool map_last[kMaxPorts] = {};
  for (int p = 0; p < params.ports; ++p) {
    bool valid = get_bits(t->m_axis_map_tvalid, p, 1);
    bool ready = get_bits(t->m_axis_map_tready, p, 1);
    uint64_t data = get_bits(t->m_axis_map_tdata, 64 * p, 64);
    bool last = get_bits(t->m_axis_map_tlast, p, 1);
    if (map_stall_[p] && core_cycle > reset_checks_from_) {
      if (!valid || data != map_stall_data_[p] || last != map_stall_last_[p])
        fail("map stream of port " + std::to_string(p) + " changed while stalled");
    }
    map_stall_[p] = valid && !ready;
    map_stall_data_[p] = data;
    map_stall_last_[p] = last;
    map_hs[p] = valid && ready;
    if (valid) map_valid_cycles++;
    map_data[p] = data;
    map_last[p] = last;
  }

  // Upstream payload before the edge
  Beat up;
  bool up_valid = t->m_axis_up_tvalid;
  bool up_hs = up_valid && t->m_axis_up_tready;
  for (int i = 0; i < 8; ++i) up.data[i] = static_cast<uint32_t>(get_bits(t->m_axis_up_tdata, 32 * i, 32));
  up.keep = t->m_axis_up_tkeep;
  up.last = t->m_axis_up_tlast;
  up.dest = t->m_axis_up_tdest;
  up.tid = t->m_axis_up_tid;
  up.user = t->m_axis_up_tuser;
  if (up_stall_ && core_cycle > reset_checks_from_) {
    bool same = up_valid && up.keep == up_stall_beat_.keep && up.last == up_stall_beat_.last &&
                up.dest == up_stall_beat_.dest && up.tid == up_stall_beat_.tid &&
                up.user == up_stall_beat_.user;
    for (int i = 0; i < 8 && same; ++i) same = up.data[i] == up_stall_beat_.data[i];
    if (!same) fail("upstream payload changed while stalled");
  }
  up_stall_ = up_valid && !t->m_axis_up_tready;
  if (up_stall_) up_stall_cycles++;
  up_stall_beat_ = up;

  hint_port(false);

  // Reset rules: nothing accepted or offered while the core is in reset
  if (core_in_reset && core_cycle >= reset_checks_from_) {
    if (t->s_axil_awready || t->s_axil_wready || t->s_axil_arready)
      fail("host port ready while core reset is asserted");
    if (t->m_axis_up_tvalid || get_bits(t->m_axis_map_tvalid, 0, params.ports))
      fail("stream valid while core reset is asserted");
  }

  t->clk = 1;
  t->eval();
  core_cycle++;
  if (watchdog_cycles > 0 && core_cycle > watchdog_cycles) {
    fail("cycle watchdog expired");
    throw std::runtime_error("watchdog");
  }

  axi_engine(aw_hs, w_hs, b_hs, ar_hs, r_hs);
  if (manual_axi) {
    if (b_hs) {
      manual_bresp = bresp;
      manual_bcycle = core_cycle;
      t->s_axil_bready = 0;
    }
    if (r_hs) {
      manual_rresp = rresp;
      manual_rdata = rdata;
      manual_rcycle = core_cycle;
      t->s_axil_rready = 0;
    }
  } else if ((b_hs || r_hs) && !axi_current_) {
    if (core_cycle > reset_checks_from_)
    fail("host port response with no request outstanding");
  } else if (b_hs || r_hs) {
    AxiOp& op = *axi_current_;
    op.completed = core_cycle;
    if (model.hint_window_open) {
      model.hint_window_open = false;
      model.hint_window_closed = core_cycle;
    }
    op.resp = op.write ? bresp : rresp;
    if (op.write) {
      invariants.host_write(op.addr, core_cycle);
      model.host_issued = op.issued;
      int expected = model.write(op.addr, op.data, op.strb, core_cycle);
      model.host_issued = -1;
      if (op.check && expected != op.resp)
        fail("write " + hex64(op.addr) + " answered " + std::to_string(op.resp) + ", expected " +
             std::to_string(expected));
    } else {
      op.result = rdata;
      model.host_issued = op.issued;
      ReadResult expected = model.read(op.addr, core_cycle);
      model.host_issued = -1;

      // tready stays low until table initialization has finished
      if ((op.addr & 0xFFFF8) == kRegStatus && op.resp == kRespOkay && !(rdata & 1) &&
          model.hint_first_ready() >= 0 && model.hint_first_ready() < op.issued)
        fail("s_axis_hint_tready was high in cycle " + std::to_string(model.hint_first_ready()) +
             ", before STATUS.INIT_DONE set");
      std::string lost = op.resp == kRespOkay ? model.check_readback(op.addr, rdata) : "";
      if (!lost.empty()) fail(lost);
      if (op.check && expected.resp != op.resp)
        fail("read " + hex64(op.addr) + " answered " + std::to_string(op.resp) + ", expected " +
             std::to_string(expected.resp));
      else if (op.check && expected.exact && op.resp == kRespOkay &&
               ((expected.data ^ rdata) & expected.mask) != 0)
        fail("read " + hex64(op.addr) + " returned " + hex64(rdata) + ", expected " +
             hex64(expected.data));
    }
    op.done = true;
    last_resp = op.resp;
    if (trace_axi)
      std::printf("AXI %s %s data %s resp %d issued %lld done %lld, frame %d line position %d\n",
                  op.write ? "write" : "read ", hex64(op.addr).c_str(), hex64(op.write ? op.data : op.result).c_str(),
                  op.resp, static_cast<long long>(op.issued), static_cast<long long>(op.completed),
                  model.frame_valid() ? static_cast<int>(model.frame()) : -1, line_position);
    axi_current_.reset();
  }

  // Drop transfers taken while the core reset is asserted. They carry traffic from before
  // the reset, which the reset discards and the model no longer expects.
  if (core_in_reset) {
    for (int p = 0; p < params.ports; ++p)
      if (map_hs[p]) {
        map_hs[p] = false;
        reset_descriptors_dropped_++;
      }
    if (up_hs) {
      up_hs = false;
      reset_beats_dropped_++;
    }
  }

  for (int p = 0; p < params.ports; ++p) {
    if (!map_hs[p]) continue;
    descriptors_seen++;
    map_partial[p].push_back(map_data[p]);
    map_partial_time[p].push_back(core_cycle);
    if (map_last[p]) {
      take_map(p, map_partial[p], map_partial_time[p]);
      map_partial[p].clear();
      map_partial_time[p].clear();
    }
  }

  if (up_hs) {
    if (up.dest >= params.ports) {
      fail("upstream beat with tdest " + std::to_string(up.dest));
    } else {
      dut_beats[up.dest].push_back({up, core_cycle});
      model.payload_taken(up.dest, line_cycle);
      if (model.trace_buffer)
        std::printf("TRACE beat port %d tid %d last %d user 0x%02x at line %lld\n", up.dest, up.tid, up.last,
                    up.user, static_cast<long long>(line_cycle));
      compare_beats(up.dest);
    }
  }

  // Interrupt watch
  bool cri = t->irq_cri;
  if (cri && !irq_cri_level) irq_cri_rise = core_cycle;
  irq_cri_level = cri;

  // New ready values
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int p = 0; p < params.ports; ++p) {
    bool ready = !map_ready_forced_low[p] && unit(rng) < map_ready_probability[p];
    set_bits(t->m_axis_map_tready, p, 1, ready);
  }
  t->m_axis_up_tready = !up_ready_forced_low && unit(rng) < up_ready_probability;
  hint_port(true);

  // Lower the clock with the new inputs. The falling edge then needs an evaluation only where
  // an input moved after this one, because nothing in the design or its checkers uses the
  // falling edge or the clock's level, and no output follows an input combinationally.
  t->clk = 0;
  evaluate();

  // PASS_CYCLES of the frame's pass, for the end of its hint reads
  if (pass_cycles_op_ && pass_cycles_op_->done) {
    if (pass_cycles_op_->resp == kRespOkay && model.frame_valid() && model.frame() == pass_cycles_frame_) {
      std::string error = model.hint_pass_cycles(pass_cycles_op_->result, pass_cycles_op_->completed);
      if (!error.empty()) fail(error);
    }
    pass_cycles_op_.reset();
  }
}

// Hint port: before the edge, check the cycle's handshake, hint_frame and decision against the
// model; after it, offer the next queued hint, holding an offered one until it is taken
void Harness::hint_port(bool after_edge) {
  Veld_top* t = top_.get();
  if (!after_edge) {
    HintPins pins;
    if (!read_hint_pins(t, pins)) return;
    bool checked = !core_in_reset || core_cycle >= reset_checks_from_;
    std::string error = model.hint_cycle(core_cycle, pins.valid, pins.ready, pins.data, pins.frame, core_in_reset);
    if (checked && !error.empty()) fail(error);
    hint_taken_ = pins.valid && pins.ready && !core_in_reset;
    if (hint_taken_ && (hint_queue_.empty() || pins.data != hint_queue_.front())) {
      fail("hint taken with data that the source did not offer");
      hint_taken_ = !hint_queue_.empty();
    }
    while (hint_log_seen_ < model.hint_log.size()) {
      if (on_hint) on_hint(model.hint_log[hint_log_seen_]);
      hint_log_seen_++;
    }
    return;
  }
  if (hint_taken_) {
    hint_queue_.pop_front();
    hint_offered_ = false;
    hint_taken_ = false;
  }
  if (!hint_offered_ && !hint_queue_.empty() && (!core_in_reset || hint_hold_through_reset)) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    hint_offered_ = hint_gap <= 0.0 || unit(rng) >= hint_gap;
  }
  drive_hint_pins(t, hint_offered_, hint_offered_ ? hint_queue_.front() : 0);
}

bool Harness::has_hint_port() const { return HasHintPort<Veld_top>::value; }

uint16_t Harness::hint_frame() const {
  HintPins pins;
  read_hint_pins(top_.get(), pins);
  return pins.frame;
}

void Harness::queue_hint(uint64_t tdata) {
  if (!has_hint_port()) {
    fail("the top has no s_axis_hint port");
    throw std::runtime_error("hint port");
  }
  hints_used_ = true;
  hint_queue_.push_back(tdata);
}

void Harness::queue_hint(int port_index, int local, uint32_t frame, uint32_t words) {
  queue_hint(field(words, 0, 16) | field(frame, 16, 16) |
             field(static_cast<uint64_t>(port_index) * kAllocStride + local, 32, 13));
}


bool Harness::hints_idle() const { return hint_queue_.empty() && !model.hint_busy(core_cycle); }

void Harness::wait_hints_idle(int64_t limit_cycles) {
  run_until([&] { return hints_idle(); }, limit_cycles, "the hint source to empty");
}

HintCounterRead Harness::check_hint_counters() {
  HintCounterRead seen;
  for (int attempt = 0; attempt < 4; ++attempt) {
    // Settle after every pass that may run and away from decisions
    run_until(
        [&] {
          return line_known && line_position >= 32000 && line_position <= 36500 && !model.pass_may_run(core_cycle) &&
                 !model.hint_busy(core_cycle);
        },
        3 * kCoreCyclesPerFrame, "a settled time for the hint counters");
    auto hints = queue_read(kRegHints, false);
    auto discards = queue_read(kRegHintDiscards, false);
    auto use = queue_read(kRegHintUse, false);
    const int64_t issued = core_cycle;
    run_until([&] { return use->done; }, kCoreCyclesPerFrame, "hint counter reads");
    if (model.hint_last_decision() >= issued - 2) continue;
    seen = {hints->result, discards->result, use->result};
    const HintCounts& c = model.hint_count;
    const uint64_t want_hints = (c.admitted & 0xFFFFFFFF) | ((c.late & 0xFFFFFFFF) << 32);
    const uint64_t want_discards = (c.range & 0xFFFFFFFF) | ((c.ignored & 0xFFFFFFFF) << 32);
    const uint64_t want_use = (c.used_last & 0xFFFFFFFF) | ((c.used_total & 0xFFFFFFFF) << 32);
    if (seen.hints != want_hints)
      fail("HINTS reads admitted " + std::to_string(bits(seen.hints, 31, 0)) + " late " +
           std::to_string(bits(seen.hints, 63, 32)) + ", model " + std::to_string(c.admitted) + " and " +
           std::to_string(c.late));
    if (seen.discards != want_discards)
      fail("HINT_DISCARDS reads out of range " + std::to_string(bits(seen.discards, 31, 0)) + " ignored " +
           std::to_string(bits(seen.discards, 63, 32)) + ", model " + std::to_string(c.range) + " and " +
           std::to_string(c.ignored));
    if (seen.use != want_use)
      fail("HINT_USE reads latest pass " + std::to_string(bits(seen.use, 31, 0)) + " total " +
           std::to_string(bits(seen.use, 63, 32)) + ", model " + std::to_string(c.used_last) + " and " +
           std::to_string(c.used_total));
    return seen;
  }
  fail("hint counters could not be read away from hint decisions");
  return seen;
}

void Harness::check_hint_table(int samples) {
  int total = params.ports * params.allocs;
  std::vector<int> entries;
  if (samples <= 0 || samples >= total) {
    for (int e = 0; e < total; ++e) entries.push_back(e);
  } else {
    for (int i = 0; i < samples; ++i) entries.push_back(rng() % total);
  }
  for (int e : entries) {
    uint32_t index = (e / params.allocs) * kAllocStride + e % params.allocs;
    queue_read(kTblHint + 16 * index);
    queue_read(kTblHint + 16 * index + 8);
  }
  drain_axi();
  note("compared " + std::to_string(entries.size()) + " hint table entries");
}

void Harness::axi_engine(bool aw_hs, bool w_hs, bool, bool ar_hs, bool) {
  Veld_top* t = top_.get();
  if (aw_hs) {
    aw_pending_ = false;
    t->s_axil_awvalid = 0;
  }
  if (w_hs) {
    w_pending_ = false;
    t->s_axil_wvalid = 0;
  }
  if (ar_hs) {
    ar_pending_ = false;
    t->s_axil_arvalid = 0;
  }

  // Address and data of a write may lead each other by a few cycles
  if (axi_current_ && axi_current_->write) {
    if (aw_delay_ > 0 && --aw_delay_ == 0) t->s_axil_awvalid = 1;
    if (w_delay_ > 0 && --w_delay_ == 0) t->s_axil_wvalid = 1;
  }

  if (manual_axi || axi_current_ || axi_queue_.empty() || core_in_reset) return;
  const auto& front = axi_queue_.front();
  if (!front->any_time && axi_safe_window && !in_safe_window()) return;
  axi_current_ = front;
  axi_queue_.pop_front();
  AxiOp& op = *axi_current_;
  op.issued = core_cycle;
  if ((op.addr & 0xFFFF8) >= kTblHint && (op.addr & 0xFFFF8) < kTblHint + 16 * kMaxPorts * kAllocStride)
    model.hint_window_open = true;
  if (op.write) {
    int skew = axi_w_skew_fixed_ >= -2 ? axi_w_skew_fixed_ : static_cast<int>(rng() % 5) - 2;
    aw_delay_ = skew < 0 ? -skew : 0;
    w_delay_ = skew > 0 ? skew : 0;
    t->s_axil_awvalid = aw_delay_ == 0;
    t->s_axil_awaddr = op.addr;
    t->s_axil_awprot = 0;
    t->s_axil_wvalid = w_delay_ == 0;
    t->s_axil_wdata = op.data;
    t->s_axil_wstrb = op.strb;
    t->s_axil_bready = 1;
    aw_pending_ = w_pending_ = true;
  } else {
    t->s_axil_arvalid = 1;
    t->s_axil_araddr = op.addr;
    t->s_axil_arprot = 0;
    t->s_axil_rready = 1;
    ar_pending_ = true;
  }
}

std::shared_ptr<AxiOp> Harness::queue_write(uint32_t addr, uint64_t data, uint8_t strb,
                                            bool check) {
  // Known-issue workaround: a write to an unmapped address first carries the same data
  if (axi_prime_writes) {
    auto prime = std::make_shared<AxiOp>();
    prime->write = true;
    prime->addr = 0x088;
    prime->data = data;
    prime->strb = strb;
    axi_queue_.push_back(prime);
  }
  auto op = std::make_shared<AxiOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  op->check = check;
  axi_queue_.push_back(op);
  return op;
}

// Unchecked read ahead of everything queued, at any line position
std::shared_ptr<AxiOp> Harness::queue_read_first(uint32_t addr) {
  auto op = std::make_shared<AxiOp>();
  op->addr = addr;
  op->check = false;
  op->any_time = true;
  axi_queue_.push_front(op);
  return op;
}

std::shared_ptr<AxiOp> Harness::queue_read(uint32_t addr, bool check) {
  auto op = std::make_shared<AxiOp>();
  op->addr = addr;
  op->check = check;
  axi_queue_.push_back(op);
  return op;
}

void Harness::write(uint32_t addr, uint64_t data, uint8_t strb, bool check) {
  auto op = queue_write(addr, data, strb, check);
  run_until([&] { return op->done; }, 4 * kCoreCyclesPerFrame, "register write");
}

uint64_t Harness::read(uint32_t addr, bool check) {
  auto op = queue_read(addr, check);
  run_until([&] { return op->done; }, 4 * kCoreCyclesPerFrame, "register read");
  return op->result;
}

// Commit every configured port and start the scheduler
void Harness::start_scheduler(uint32_t port_mask, int lead) {
  drain_axi();
  wait_frames(1);
  write(kRegCommit, port_mask);
  write(kRegCtrl, 1 | (lead << 1));
  note("scheduler started, map lead " + std::to_string(lead));
}

void Harness::drain_axi() {
  run_until([&] { return axi_queue_.empty() && !axi_current_; },
            static_cast<int64_t>(axi_queue_.size()) * 200 + 4 * kCoreCyclesPerFrame, "host queue");
}

// Line clock edge: follow the frame timer and drive the PHY
void Harness::line_rise() {
  Veld_top* t = top_.get();
  t->line_clk = 1;
  t->eval();
  line_cycle++;

  if (line_in_reset) {
    line_known = false;
    if (t->frame_start && line_cycle > 2) fail("frame_start during line reset");
  } else if (t->frame_start) {
    if (line_known && line_position != kFrameWords - 1)
      fail("frame_start after " + std::to_string(line_position + 1) + " words");
    line_known = true;
    line_position = 0;
    if (!core_in_reset) {
      invariants.tick();
      model.hint_tick_optional = core_release_cycle_ >= 0 && core_cycle - core_release_cycle_ < 64 + 110;
      model.frame_start(line_cycle, core_cycle);
      frame_start_time[model.frame()] = line_cycle;
    }
  } else if (line_known) {
    line_position++;
    if (line_position >= kFrameWords) {
      fail("no frame_start after a whole frame");
      line_position = 0;
    }
  }

  // A port disabled at its boundary has the frame discarded unchecked
  if (line_known && !core_in_reset && model.frame_valid())
    for (int p = 0; p < params.ports; ++p)
      if (line_position == offset[p] && model.port_boundary(p, model.frame(), line_cycle))
        invariants.frame_unchecked(p, model.frame());

  if (line_known && line_position == kHookPosition && !core_in_reset && model.frame_valid())
    frame_hook();
  if (line_known && line_position == 32000 && !core_in_reset && model.frame_valid() && hints_used_ &&
      hint_pass_reads && !pass_cycles_op_) {
    pass_cycles_op_ = queue_read(kRegPassCycles, false);
    pass_cycles_frame_ = model.frame();
  }
  invariants.line_word();
  drive_phy();

  // Lower the clock with the new inputs, as at the core edge
  t->line_clk = 0;
  evaluate();
}

void Harness::drive_phy() {
  Veld_top* t = top_.get();
  for (int p = 0; p < params.ports; ++p) {
    PhySample sample;
    int64_t frame = -1;
    int position = 0;
    if (line_known && model.frame_valid() && drive_enabled) {
      if (line_position >= offset[p]) {
        frame = model.frame();
        position = line_position - offset[p];
      } else {
        frame = static_cast<int64_t>(model.frame()) - 1;
        position = line_position + kFrameWords - offset[p];
      }
      if (frame >= 0) {
        auto found = plans.find({p, static_cast<uint32_t>(frame)});
        if (found != plans.end()) sample = found->second[position];
      }
    }
    for (const auto& interval : rogue_intervals[p])
      if (line_cycle >= interval.first && line_cycle < interval.second) sample.signal = true;

    set_bits(t->phy_data, 80 * p, 32, sample.data);
    set_bits(t->phy_data, 80 * p + 32, 48, sample.data_high);
    set_bits(t->phy_rate, p, 1, sample.rate);
    set_bits(t->phy_valid, p, 1, sample.valid);
    set_bits(t->phy_burst_start, p, 1, sample.burst_start);
    set_bits(t->phy_delim_found, p, 1, sample.delim);
    set_bits(t->phy_signal_detect, p, 1, sample.signal);
    set_bits(t->phy_fec_valid, p, 1, sample.fec_valid);
    set_bits(t->phy_fec_corrected, 4 * p, 4, sample.fec_corrected);
    set_bits(t->phy_fec_uncorrectable, p, 1, sample.fec_uncorrectable);

    if (frame >= 0 && !line_in_reset) {
      auto& buffer = recorded[{p, static_cast<uint32_t>(frame)}];
      if (buffer.empty()) buffer.resize(kFrameWords);
      buffer[position] = sample;
      if (position == kFrameWords - 1) plans.erase({p, static_cast<uint32_t>(frame)});
    }
  }
}

void Harness::take_map(int p, const std::vector<uint64_t>& descriptors,
                       const std::vector<int64_t>& times) {
  MapFrame map;
  std::string error;
  if (!parse_map(descriptors, map, error)) {
    fail("port " + std::to_string(p) + " map: " + error);
    return;
  }
  if (map.port != p) fail("map on stream " + std::to_string(p) + " says port " + std::to_string(map.port));
  invariants.map_received(p, map, descriptors);
  received_maps[p][map.frame] = descriptors;
  map_done_time[p][map.frame] = core_cycle;
  map_header_time[p][map.frame] = times.empty() ? core_cycle : times.front();

  // The map must be complete before its frame begins at the port
  if (line_known && model.frame_valid()) {
    int64_t current = line_position >= offset[p] ? model.frame() : static_cast<int64_t>(model.frame()) - 1;
    if (static_cast<int64_t>(map.frame) <= current) {
      if ((late_maps_allowed >> p) & 1) {
        if (on_late_map) on_late_map(p, map);
        return;
      }
      fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
           " completed after its frame began");
      return;
    }
  }
  if (before_plan) before_plan(p, map);

  // Line words from now to the port boundary of the map's frame, for the fibre delay
  int64_t map_ahead = -1;
  if (line_known && model.frame_valid() && frame_start_time.count(model.frame()))
    map_ahead = frame_start_time[model.frame()] + offset[p] - line_cycle +
                static_cast<int64_t>(static_cast<int32_t>(map.frame - model.frame())) * kFrameWords;
  // Window responses may run into the next frame, whose plan may not exist yet
  std::vector<PhySample> planned = onus.plan_frame(map, model.sup, model.port[p].guard, map_ahead);
  auto& plan = plans[{p, map.frame}];
  if (plan.empty())
    plan = std::move(planned);
  else
    merge_samples(plan, planned);
  for (auto& spilled : onus.spill) {
    auto& next = plans[spilled.first];
    if (next.empty())
      next = std::move(spilled.second);
    else
      merge_samples(next, spilled.second);
  }
  onus.spill.clear();
  if (on_map) on_map(p, map, times);
}

// Print a received map beside the model's, one descriptor a line
static void dump_map(int p, uint32_t frame, const std::vector<uint64_t>& seen, const std::vector<uint64_t>& want,
                     int64_t done_core) {
  std::printf("TRACE map port %d frame %u, last descriptor taken at core %lld: %zu seen, %zu expected\n", p, frame,
              static_cast<long long>(done_core), seen.size(), want.size());
  for (size_t i = 0; i < std::max(seen.size(), want.size()); ++i) {
    std::string left = i < seen.size() ? hex64(seen[i]) : std::string("-");
    std::string right = i < want.size() ? hex64(want[i]) : std::string("-");
    std::printf("TRACE   %3zu seen %-18s expected %-18s%s\n", i, left.c_str(), right.c_str(),
                left == right ? "" : "  differs");
  }
}

void Harness::frame_hook() {
  uint32_t g = model.frame();
  if (g >= 1) {
    for (int p = 0; p < params.ports; ++p) {
      auto key = std::make_pair(p, g - 1);
      auto found = recorded.find(key);
      static const std::vector<PhySample> kEmpty;
      int64_t boundary = frame_start_time.count(g - 1) ? frame_start_time[g - 1] + offset[p] : 0;
      model.supervise(p, g - 1, found == recorded.end() ? kEmpty : found->second, boundary);
      if (found != recorded.end()) recorded.erase(found);
    }
  }
  for (const auto& undecided : model.undecided) fail("outcome cannot be predicted: " + undecided);
  if (model.map_trimmed)
    fail("the model's DBA produced " + std::to_string(model.map_trimmed) +
         " grants that the map builder must trim, which the DBA's accounting rules out");
  model.undecided.clear();
  if (before_passes) before_passes();
  model.run_passes(line_cycle);

  uint32_t limit = g + model.lead();
  for (int p = 0; p < params.ports; ++p) {
    auto& maps = received_maps[p];
    for (auto it = maps.begin(); it != maps.end();) {
      if (static_cast<int32_t>(it->first - limit) > 0 && !((late_maps_allowed >> p) & 1)) {
        ++it;
        continue;
      }
      if ((trace_map_ports >> p) & 1) {
        auto expected = model.expected_maps[p].find(it->first);
        dump_map(p, it->first, it->second,
                 expected == model.expected_maps[p].end() ? std::vector<uint64_t>() : expected->second.descriptors(),
                 map_done_time[p].count(it->first) ? map_done_time[p][it->first] : -1);
      }
      std::string error = model.check_map(p, it->first, it->second);
      if (!error.empty()) fail(error);
      maps_compared++;
      it = maps.erase(it);
    }
    for (auto it = model.expected_maps[p].begin(); it != model.expected_maps[p].end();) {
      if (static_cast<int32_t>(it->first - limit) <= 0 && !((late_maps_allowed >> p) & 1)) {
        fail("port " + std::to_string(p) + " map for frame " + std::to_string(it->first) +
             " was expected and not received");
        it = model.expected_maps[p].erase(it);
      } else {
        ++it;
      }
    }
    compare_beats(p);
  }
  for (auto it = frame_start_time.begin(); it != frame_start_time.end();)
    it = (it->first + 8 < g) ? frame_start_time.erase(it) : std::next(it);
  if (trace_frames)
    std::printf("TRACE frame %u: map valid cycles %llu, descriptors %llu, payload beats %llu\n", g,
                static_cast<unsigned long long>(map_valid_cycles),
                static_cast<unsigned long long>(descriptors_seen),
                static_cast<unsigned long long>(beats_compared));
  invariants.frame_hook();
  if (on_frame_hook) on_frame_hook();
}

void Harness::compare_beats(int p) {
  if (relaxed_payload || ((ports_unchecked >> p) & 1)) return;
  auto& seen = dut_beats[p];
  auto& want = model.expected_beats[p];
  while (!seen.empty() && !want.empty()) {
    const Beat& s = seen.front().beat;
    const Beat& w = want.front();
    std::ostringstream out;

    // Check the form of tkeep: whole words for a 10G packet, an even byte count for a 25G one
    uint32_t keep_ok = s.keep;
    bool wide = onus.sent_at_25g(p, s.tid);
    int keep_bytes = __builtin_popcount(keep_ok);
    bool keep_form = keep_ok != 0 && ((keep_ok & (keep_ok + 1)) == 0) && keep_bytes % (wide ? 2 : 4) == 0;
    if (!keep_form) out << "tkeep " << hex64(s.keep) << (wide ? " is not contiguous even bytes; " : " is not whole words; ");
    if (s.tid != w.tid) out << "tid " << s.tid << " expected " << w.tid << "; ";
    if (s.last != w.last) out << "tlast " << s.last << " expected " << w.last << "; ";
    if (s.keep != w.keep) out << "tkeep " << hex64(s.keep) << " expected " << hex64(w.keep) << "; ";

    // Compare the kept bytes, lane by lane; tuser covers every lane that holds a byte
    int bytes = __builtin_popcount(w.keep);
    int lanes = (bytes + 3) / 4;
    uint8_t lane_mask = static_cast<uint8_t>((1u << lanes) - 1);
    bool closing = w.last && w.user == 0xFF;
    uint8_t user_mask = closing ? 0xFF : lane_mask;
    if ((s.user & user_mask) != (w.user & user_mask))
      out << "tuser " << hex64(s.user) << " expected " << hex64(w.user) << "; ";
    for (int i = 0; i < lanes; ++i) {
      int lane_bytes = std::min(4, bytes - 4 * i);
      uint32_t byte_mask = lane_bytes >= 4 ? ~0u : (1u << (8 * lane_bytes)) - 1;
      if ((s.data[i] ^ w.data[i]) & byte_mask) {
        out << "word " << i << " " << hex64(s.data[i]) << " expected " << hex64(w.data[i]) << "; ";
        break;
      }
    }
    if (!out.str().empty())
      fail("port " + std::to_string(p) + " payload beat " + std::to_string(beats_compared) + ": " +
           out.str());
    beats_compared++;
    if (w.last) packets_compared++;
    seen.pop_front();
    want.pop_front();
  }
}

void Harness::power_on() {
  note("power on: both resets asserted");
  core_reset_assert();
  line_reset_assert();
  reset_checks_from_ = core_cycle + 4;

  // Hold assertions off until the reset has reached every flop from the random start state
  context_->assertOn(false);
  run_core_cycles(16);
  context_->assertOn(true);
  context_->gotError(false);
  context_->gotFinish(false);
  context_->errorCount(0);
  top_->rst = 0;
  core_in_reset = false;
  core_release_cycle_ = core_cycle;

  // Drop whatever the unreset start-up state put on the streams
  for (int p = 0; p < kMaxPorts; ++p) {
    map_partial[p].clear();
    map_partial_time[p].clear();
    dut_beats[p].clear();
  }
  descriptors_seen = 0;
  map_valid_cycles = 0;
  run_core_cycles(line_release_delay);
  top_->line_rst = 0;
  line_in_reset = false;
  run_core_cycles(8);
}

void Harness::core_reset_pulse(int64_t cycles) {
  core_reset_assert();
  run_core_cycles(cycles);
  core_reset_release();
}

void Harness::core_reset_release() {
  top_->rst = 0;
  core_in_reset = false;
  core_release_cycle_ = core_cycle;
  axi_engine(false, false, false, false, false);
  evaluate();
  note("core reset released");
  if (reset_beats_dropped_ || reset_descriptors_dropped_)
    note("dropped " + std::to_string(reset_beats_dropped_) + " payload beats and " +
         std::to_string(reset_descriptors_dropped_) + " map descriptors taken during the reset");
}

void Harness::core_reset_assert() {
  note("core reset asserted");
  top_->rst = 1;
  reset_checks_from_ = core_cycle + 1;
  core_in_reset = true;
  reset_beats_dropped_ = 0;
  reset_descriptors_dropped_ = 0;
  axi_queue_.clear();
  axi_current_.reset();
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_arvalid = 0;
  aw_pending_ = w_pending_ = ar_pending_ = false;
  pass_cycles_op_.reset();
  model.hint_window_open = false;
  if (!hint_hold_through_reset) {
    hint_queue_.clear();
    hint_offered_ = false;
    drive_hint_pins(top_.get(), false, 0);
  }
  hint_taken_ = false;
  model.core_reset();
  invariants.core_reset();
  plans.clear();
  recorded.clear();
  for (int p = 0; p < kMaxPorts; ++p) {
    received_maps[p].clear();
    map_header_time[p].clear();
    map_partial[p].clear();
    map_partial_time[p].clear();
    dut_beats[p].clear();
    map_stall_[p] = false;
  }
  up_stall_ = false;
}

void Harness::line_reset_pulse(int64_t cycles) {
  line_reset_assert();
  run_core_cycles(cycles);
  line_reset_release();
}

void Harness::line_reset_release() {
  top_->line_rst = 0;
  line_in_reset = false;
  note("line reset released");
}

void Harness::line_reset_assert() {
  note("line reset asserted");
  top_->line_rst = 1;
  line_in_reset = true;

  // Bursts that ended before the reset are checked, including those of the previous frame when
  // its hook has not run; the frame in progress is dropped after them, and a frame that has not
  // begun at its port never begins
  if (model.frame_valid()) {
    uint32_t g = model.frame();
    bool hooked = line_position >= kHookPosition;
    model.line_reset_supervision = true;
    for (int p = 0; p < params.ports; ++p) {
      static const std::vector<PhySample> kEmpty;
      for (uint32_t f = hooked || g == 0 ? g : g - 1; f <= g; ++f) {
        auto found = recorded.find({p, f});
        int64_t boundary = frame_start_time.count(f) ? frame_start_time[f] + offset[p] : 0;

        // Cut the port's frame in progress at the word driven but not yet sampled
        int cut = kFrameWords;
        if (f == g && line_position >= offset[p]) cut = line_position - offset[p];
        if (f + 1 == g && line_position < offset[p]) cut = line_position + kFrameWords - offset[p];
        if (f < g || line_position >= offset[p])
          model.supervise(p, f, found == recorded.end() ? kEmpty : found->second, boundary, cut);
        else
          model.timeline[p].erase(f);
        if (found != recorded.end()) recorded.erase(found);
      }
      plans.erase({p, g});
    }
    model.line_reset_supervision = false;
  }
  model.line_reset(line_cycle);
  invariants.line_reset();
}

void Harness::wait_init_done() {
  int polls = 0;
  while (!(read(kRegStatus, false) & 1)) {
    run_core_cycles(500);
    if (++polls > 400) {
      fail("STATUS.INIT_DONE never set");
      throw std::runtime_error("init");
    }
  }
  model.set_init_done(true);
  note("table initialization done");
}

void Harness::check_payload_drained() {
  run_until(
      [&] {
        for (int p = 0; p < params.ports; ++p)
          if (!((ports_unchecked >> p) & 1) &&
              (!model.expected_beats[p].empty() || !dut_beats[p].empty()))
            return false;
        return true;
      },
      2 * kCoreCyclesPerFrame, "payload drain");
  for (int p = 0; p < params.ports; ++p) compare_beats(p);
}

void Harness::check_records() {
  for (int n = 0; n < kNumRecords; ++n) {
    if (n < 8 && (ports_unchecked & (1u << n))) continue;
    uint32_t base = kRecordBase + kRecordStride * n;
    RecordReadback seen;
    seen.status = read(base + kRregStatus, false);
    seen.addr = read(base + kRregAddr, false);
    seen.misc0 = read(base + kRregMisc0, false);
    seen.misc1 = read(base + kRregMisc1, false);
    std::string error = model.records.compare(n, seen);
    if (!error.empty())
      fail("record " + std::to_string(n) + ": " + error + " (model " + model.records.describe(n) + ")");
  }
  uint64_t irq = read(kRegIrq);
  bool fhi = top_->irq_fhi, eri = top_->irq_eri, cri = top_->irq_cri;
  if (static_cast<uint64_t>(fhi | (eri << 1) | (cri << 2)) != irq)
    fail("IRQ register " + hex64(irq) + " differs from the interrupt outputs");
  read(kRegErrGsr);
}

void Harness::check_counters() {
  for (int p = 0; p < params.ports; ++p) {
    if (ports_unchecked & (1u << p)) continue;
    uint32_t base = kPortBase + kPortStride * p;
    read(base + kPregBurstCount);
    read(base + kPregReports);
    read(base + kPregMaps);
    read(base + kPregRotation);
    read(base + kPregLostEvents);
    uint64_t drift = read(base + kPregDrift, false);
    uint64_t written = bits(drift, 31, 0), upper = bits(drift, 63, 32);
    if (written != model.port[p].drift_written || upper != 0)
      fail("port " + std::to_string(p) + " DRIFT reads " + hex64(drift) + ", model samples " +
           std::to_string(model.port[p].drift_written));
    uint64_t payload = read(base + kPregPayload, false);
    uint64_t sent = bits(payload, 31, 0), closed = bits(payload, 63, 32);
    uint64_t model_sent = model.port[p].packets_sent, model_closed = model.port[p].packets_closed;
    if (closed != model_closed || sent != model_sent)
      fail("port " + std::to_string(p) + " PAYLOAD sent " + std::to_string(sent) + " closed " +
           std::to_string(closed) + ", model " + std::to_string(model_sent) + " and " +
           std::to_string(model_closed));
  }
  read(kRegHints);
  read(kRegHintDiscards);
  read(kRegHintUse);
  uint64_t stats = read(kRegDbaStats, false);
  if (bits(stats, 47, 32) != (model.overruns & 0xFFFF))
    fail("DBA_STATS reports " + std::to_string(bits(stats, 47, 32)) + " overruns, model " +
         std::to_string(model.overruns));
  if (!ports_unchecked && bits(stats, 31, 0) != (model.passes_run & 0xFFFFFFFF))
    fail("DBA_STATS passes " + std::to_string(bits(stats, 31, 0)) + ", model " +
         std::to_string(model.passes_run));
  read(kRegFrame);
}

void Harness::check_tables(int samples) {
  int total = params.ports * params.allocs;
  std::vector<int> entries;
  if (samples <= 0 || samples >= total) {
    for (int e = 0; e < total; ++e) entries.push_back(e);
  } else {
    for (int i = 0; i < samples; ++i) entries.push_back(rng() % total);
  }
  for (int e : entries) {
    int p = e / params.allocs, local = e % params.allocs;
    uint32_t index = p * kAllocStride + local;
    queue_read(kTblState + 16 * index);
    queue_read(kTblState + 16 * index + 8);
    queue_read(kTblStateHigh + 16 * index);
    queue_read(kTblStateHigh + 16 * index + 8);
    queue_read(kTblReport + 16 * index);
    queue_read(kTblReport + 16 * index + 8);
    queue_read(kTblSlaActive + 16 * index);
    queue_read(kTblSlaActive + 16 * index + 8);
    queue_read(kTblHint + 16 * index);
    queue_read(kTblHint + 16 * index + 8);
  }
  drain_axi();
  note("compared " + std::to_string(entries.size()) + " state, report, SLA and hint entries");
}

// Stop the scheduler, let every map in flight play out, then check the totals
void Harness::finish_traffic() {
  note("stopping the scheduler and draining");
  write(kRegCtrl, model.ctrl & ~1ull);
  wait_frames(model.lead() + 3);
  if (!relaxed_payload) check_payload_drained();
  for (int p = 0; p < params.ports; ++p)
    if (!(ports_unchecked & (1u << p)) && (!model.expected_maps[p].empty() || !received_maps[p].empty()))
      fail("port " + std::to_string(p) + " has maps left unmatched");
  check_records();
  check_counters();
}

}  // namespace eld
