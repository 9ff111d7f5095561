// Tests for errors lost to a full event queue

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "eld_harness.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

// Corrected one-word codewords per storm port and frame, below the CE counter's wrap
constexpr int kStormWords = 240;

// Storm frames, each followed by a clean frame in which the record is read
constexpr int kStormFrames = 6;

// Registers of one port read at a quiet point
struct PortSample {
  int64_t line_time = 0;
  uint64_t status = 0;
  uint64_t addr = 0;
  uint64_t misc0 = 0;
  uint64_t misc1 = 0;
  uint64_t lost = 0;
};

PortSample sample_port(Harness& h, int p) {
  PortSample s;
  s.line_time = h.line_cycle;
  s.lost = h.read(port_block(p) + kPregLostEvents);
  s.status = h.read(record_reg(p, kRregStatus), false);
  s.addr = h.read(record_reg(p, kRregAddr), false);
  s.misc0 = h.read(record_reg(p, kRregMisc0), false);
  s.misc1 = h.read(record_reg(p, kRregMisc1), false);
  return s;
}

// Wait until port frame `frame` has been supervised by both the design and the model
void wait_supervised(Harness& h, uint32_t frame, int position = 4400) {
  h.run_until([&] { return static_cast<int32_t>(h.model.frame() - (frame + 1)) >= 0 && h.line_position >= position; },
              4 * kCoreCyclesPerFrame, "supervision of the frame");
}

}  // namespace

// One-word codewords with corrected symbols at line rate: every lane CE recorded or lost once,
// EV_LOST exactly when LOST_EVENTS rises, maps and payload model-exact throughout
static void test_event_storm(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = std::min(64, h.params.allocs);
  setup.load = 0.9;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  const uint32_t all = (1u << h.params.ports) - 1;
  const uint32_t storm = h.params.ports > 1 ? all >> 1 : all;
  h.start_scheduler(all, 0);
  h.wait_frames(3);

  // Decode, read-only and zero while no storm is possible
  h.note("LOST_EVENTS before any storm: zero and read-only, with OCC_MAX25 above it at 0x78");
  for (int p = 0; p < h.params.ports; ++p) {
    h.read(port_block(p) + kPregLostEvents);
    h.write(port_block(p) + kPregLostEvents, ~0ull);
    h.read(port_block(p) + kPregLostEvents);
    h.read(port_block(p) + 0x78);
  }
  h.check_records();
  for (int p = 0; p < h.params.ports; ++p) {
    uint64_t status = h.read(record_reg(p, kRregStatus), false);
    h.write(record_reg(p, kRregStatus), status);
  }

  // Plant one run per storm port and storm frame in its longest burst, at a random place or,
  // in every other storm frame, up to the burst's end, where its class and drift sample fall
  std::map<uint32_t, bool> storm_frames;
  uint64_t runs_short = 0;
  h.before_plan = [&](int p, const MapFrame& map) {
    if (!((storm >> p) & 1) || !storm_frames.count(map.frame) || map.bursts.empty()) return;
    size_t longest = 0;
    for (size_t b = 1; b < map.bursts.size(); ++b)
      if (map.burst_end(b) - map.bursts[b].delimiter_pos() >
          map.burst_end(longest) - map.bursts[longest].delimiter_pos())
        longest = b;
    const int first = map.bursts[longest].delimiter_pos() + 1;
    const int words = map.burst_end(longest) - first;
    if (words < kStormWords) runs_short++;
    const int run = std::min(words, kStormWords);
    const bool at_end = storm_frames[map.frame];
    const int from = at_end ? first + words - run : first + static_cast<int>(h.rng() % (words - run + 1));
    h.onus.corrected_runs[{p, map.frame}].push_back({from, run});
  };

  // Storm frames alternate with clean ones, in which the storm frame's errors are read
  for (int p = 0; p < h.params.ports; ++p)
    if ((storm >> p) & 1) h.model.allow_event_loss(p);
  h.wait_line_position(36000);
  const uint32_t first_storm = h.model.frame() + 2;
  for (int k = 0; k < kStormFrames; ++k) storm_frames[first_storm + 2 * k] = k % 2 == 1;
  h.note("storms of " + std::to_string(kStormWords) + " corrected one-word codewords in frames " +
         std::to_string(first_storm) + " to " + std::to_string(first_storm + 2 * (kStormFrames - 1)) +
         " on port mask " + hex64(storm));

  std::vector<PortSample> base(h.params.ports);
  for (int p = 0; p < h.params.ports; ++p) base[p] = sample_port(h, p);

  uint64_t expected_total = 0, lost_total = 0, lossy_intervals = 0, intervals = 0;
  const uint64_t flag_mask = kStAv | kStV | kStUe | kStOf | kStMv | kStCeMask | kStDe | kStCi;
  for (int k = 0; k < kStormFrames; ++k) {
    const uint32_t frame = first_storm + 2 * k;
    wait_supervised(h, frame);
    for (int p = 0; p < h.params.ports; ++p) {
      const std::string where = "port " + std::to_string(p) + " frame " + std::to_string(frame) + ": ";
      PortSample now = sample_port(h, p);
      const uint64_t lost = static_cast<uint32_t>(now.lost - base[p].lost);
      const uint64_t ce_delta = (bits(now.misc0, 39, 32) - bits(base[p].misc0, 39, 32)) & 0xFF;
      uint64_t expected = 0;
      std::string error = h.model.check_loss_balance(p, base[p].line_time, now.line_time, ce_delta, lost, &expected);
      if (!error.empty()) h.fail(error);
      const bool stormed = (storm >> p) & 1;
      if (stormed && expected < static_cast<uint64_t>(kStormWords) / 2)
        h.fail(where + "the model expected only " + std::to_string(expected) + " lane errors from the storm");
      if (!stormed && lost) h.fail(where + "LOST_EVENTS rose by " + std::to_string(lost) + " on a port without a storm");
      intervals++;
      expected_total += expected;
      lost_total += lost;

      // EV_LOST exactly when the count rose, as the only UE; otherwise the record as modelled
      const bool ev_lost = (now.status & kStV) && (now.status & kStUe) && bits(now.status, 15, 8) == kCodeEvLost;
      if (lost > 0) {
        lossy_intervals++;
        const uint64_t want = kStAv | kStV | kStUe | kStOf | kStMv | kStCe;
        if (!ev_lost || (now.status & flag_mask) != want || bits(now.status, 7, 0) != kSerrPort || now.addr != 0 ||
            bits(now.status, 21, 20) != 0)
          h.fail(where + "LOST_EVENTS rose by " + std::to_string(lost) + " and the record holds STATUS " +
                 hex64(now.status) + " ADDR " + hex64(now.addr) +
                 ", expected EV_LOST from a port with ADDR 0, CE, OF and UET 0");
      } else {
        if (ev_lost || (now.status & kStUe))
          h.fail(where + "the record holds STATUS " + hex64(now.status) + " with LOST_EVENTS unchanged");
        RecordReadback seen{now.status, now.addr, now.misc0, now.misc1};
        std::string record = h.model.records.compare(p, seen);
        if (!record.empty()) h.fail(where + "record " + record + " (model " + h.model.records.describe(p) + ")");
      }
      if (bits(now.misc1, 39, 0) != bits(base[p].misc1, 39, 0))
        h.fail(where + "class counters moved from " + hex64(base[p].misc1) + " to " + hex64(now.misc1) +
               " with every burst on time");
      h.note(where + std::to_string(expected) + " lane errors expected, CE counter up " + std::to_string(ce_delta) +
             ", LOST_EVENTS up " + std::to_string(lost) + ", STATUS " + hex64(now.status));

      // Clear the record and the CE counter, which the model counts without the losses
      h.write(record_reg(p, kRregStatus), now.status);
      h.write(record_reg(p, kRregMisc0), 0);
      base[p] = sample_port(h, p);
      if (base[p].status & kStV) h.fail(where + "record not cleared by writing back " + hex64(now.status));
    }
  }

  // No loss once the storms have passed: the count holds from here to the end
  h.before_plan = nullptr;
  h.wait_frames(2);
  for (int p = 0; p < h.params.ports; ++p) {
    h.read(port_block(p) + kPregLostEvents);
    if ((storm >> p) & 1) {
      std::string error = h.model.settle_event_loss(p);
      if (!error.empty()) h.fail(error);
    }
  }
  h.check_records();
  h.wait_frames(2);
  h.finish_traffic();
  std::printf("RESULT event_storm intervals %llu lane_errors_expected %llu lost %llu intervals_with_loss %llu "
              "runs_shorter_than_%d %llu\n",
              static_cast<unsigned long long>(intervals), static_cast<unsigned long long>(expected_total),
              static_cast<unsigned long long>(lost_total), static_cast<unsigned long long>(lossy_intervals),
              kStormWords, static_cast<unsigned long long>(runs_short));
}

// Payload errors as fast as the stream can bring them: every allocation of a port holds a poisoned
// word, the output is held so that the buffer fills and later allocations are dropped, and a run
// of corrected codewords loads the lane beside them. Both halves of LOST_EVENTS are balanced
// against the model after each storm, and the record is the model's while nothing is lost.
static void test_payload_storm(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = std::min(h.params.allocs, 128);
  setup.allocs_per_onu = 8;
  setup.fixed = 24;
  setup.assured = 0;
  setup.nonassured = 0;
  setup.max = 0;
  setup.weight = 0;
  setup.poll = 0;
  setup.be = false;
  setup.load = 0.1;
  // One receiving port, because which port's beats the shared output stage holds is free
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(3);
  h.check_records();
  h.model.allow_event_loss(0);

  // Poison the last payload word of every allocation and storm the first burst
  uint32_t storm_frame = 0;
  uint64_t poisoned_words = 0;
  h.before_plan = [&](int p, const MapFrame& map) {
    if (p != 0 || map.frame != storm_frame) return;
    std::vector<int> words;
    for (const auto& alloc : map.allocs)
      if (alloc.len > 0) words.push_back(alloc.start + 2 + alloc.len - 1);
    poisoned_words += words.size();
    h.onus.uncorrectable_words[{p, map.frame}] = words;
    if (!map.bursts.empty()) {
      const int first = map.bursts[0].delimiter_pos() + 1;
      h.onus.corrected_runs[{p, map.frame}].push_back({first, std::min(map.burst_end(0) - first, kStormWords)});
    }
  };

  PortSample base = sample_port(h, 0);
  uint64_t payload_total = 0, lane_total = 0, lost_lane = 0, lost_payload = 0;
  for (int k = 0; k < 3; ++k) {
    h.wait_line_position(36000);
    storm_frame = h.model.frame() + 2;
    h.wait_frames(1);
    h.wait_line_position(36000);
    h.up_ready_forced_low = true;
    h.wait_line_position(20000);
    h.up_ready_forced_low = false;
    wait_supervised(h, storm_frame);

    const std::string where = "storm frame " + std::to_string(storm_frame) + ": ";
    PortSample now = sample_port(h, 0);
    const uint64_t lane_lost = static_cast<uint32_t>(now.lost - base.lost);
    const uint64_t payload_lost = static_cast<uint32_t>((now.lost >> 32) - (base.lost >> 32));
    const uint64_t ce_delta = (bits(now.misc0, 39, 32) - bits(base.misc0, 39, 32)) & 0xFF;
    uint64_t lane_expected = 0, payload_expected = 0;
    std::string error = h.model.check_loss_balance(0, base.line_time, now.line_time, ce_delta, lane_lost, &lane_expected);
    if (!error.empty()) h.fail(where + error);
    error = h.model.check_payload_balance(0, base.line_time, now.line_time, payload_lost, &payload_expected);
    if (!error.empty()) h.fail(where + error);
    if (payload_expected < static_cast<uint64_t>(setup.allocs))
      h.fail(where + "the model expected only " + std::to_string(payload_expected) + " payload errors");
    payload_total += payload_expected;
    lane_total += lane_expected;
    lost_lane += lane_lost;
    lost_payload += payload_lost;

    // Exact while nothing was lost; otherwise a UE held, the first modelled one or EV_LOST
    if (lane_lost == 0 && payload_lost == 0) {
      RecordReadback seen{now.status, now.addr, now.misc0, now.misc1};
      std::string record = h.model.records.compare(0, seen);
      if (!record.empty()) h.fail(where + "record " + record + " (model " + h.model.records.describe(0) + ")");
    } else if (!(now.status & kStV) || !(now.status & kStUe) || bits(now.status, 21, 20) != 0) {
      h.fail(where + "errors were lost and the record holds STATUS " + hex64(now.status) +
             ", expected a UE with UET 0");
    }
    h.note(where + std::to_string(payload_expected) + " payload and " + std::to_string(lane_expected) +
           " lane errors expected, LOST_EVENTS " + hex64(now.lost) + ", STATUS " + hex64(now.status));

    // Clear the record and the CE counter for the next storm
    h.write(record_reg(0, kRregStatus), now.status);
    h.write(record_reg(0, kRregMisc0), 0);
    base = sample_port(h, 0);
  }
  h.before_plan = nullptr;
  h.wait_frames(2);
  h.read(port_block(0) + kPregLostEvents);
  std::string error = h.model.settle_event_loss(0);
  if (!error.empty()) h.fail(error);
  std::printf("RESULT payload_storm poisoned_words %llu payload_errors_expected %llu lane_errors_expected %llu "
              "lost_payload %llu lost_lane %llu dropped %llu closed %llu\n",
              static_cast<unsigned long long>(poisoned_words), static_cast<unsigned long long>(payload_total),
              static_cast<unsigned long long>(lane_total), static_cast<unsigned long long>(lost_payload),
              static_cast<unsigned long long>(lost_lane),
              static_cast<unsigned long long>(h.model.buffer_outcomes[0][kBufferDropped]),
              static_cast<unsigned long long>(h.model.buffer_outcomes[0][kBufferClosed]));
  if (!h.model.buffer_outcomes[0][kBufferDropped]) h.fail("no allocation was dropped; the test did not fill the buffer");
  h.finish_traffic();
}

void register_event_tests(std::map<std::string, TestFunction>& tests) {
  tests["event_storm"] = test_event_storm;
  tests["payload_storm"] = test_payload_storm;
}

}  // namespace eld
