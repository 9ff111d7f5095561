// ONU population model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "eld_model.h"

namespace eld {

// Fault kinds the population can inject into a burst
enum FaultKind {
  kFaultNone = 0,
  kFaultSilent,
  kFaultEarly,
  kFaultLate,
  kFaultTruncate,
  kFaultLaserOn,
  kFaultCollision,
  kFaultBadCrc,
  kFaultUncorrectable,
  kFaultCorrected,
  kFaultWrongAlloc,
  kFaultOccupancy,
  kFaultReportCodeword,
  kNumFaultKinds
};
const char* fault_name(int kind);

// Burst profile terms of the harness, kept in a namespace of their own beside the model's
namespace dual {

// Rate mismatch class and the class slots of MISC1
constexpr int kRateMismatch = 6;
constexpr int kClassSlots = 7;
const char* class_label(int cls);

// Report words of an allocation and payload bytes of a word, by rate (0 10G, 1 25G)
inline int report_words(bool rate) { return rate ? 1 : 2; }
inline int word_bytes(bool rate) { return rate ? 10 : 4; }

// Error code of the rate mismatch class
constexpr int kCodeRateMismatch = 0x15;

// Port register of the 25G occupancy limit, and the WINDOW register's rate bit
constexpr uint32_t kPregOccMax25 = 0x78;
constexpr uint32_t kWindowRate = 1u << 2;

}  // namespace dual

struct InjectedFault {
  int port = 0;
  uint32_t frame = 0;
  int onu = 0;
  int delimiter = 0;
  int kind = kFaultNone;
  bool other_rate = false;
  int expected_class = kOnTime;
};

// An ONU's profile rate is the one in its ONU entry, and it transmits at its own rate, which
// differs from the profile only for a mismatched ONU
struct OnuState {
  int pre = 8;
  int delim = 1;
  bool active = true;
  bool rate = false;
  bool mismatched = false;
  uint32_t eqd = 1000;
  int64_t round_trip = 0;
  int64_t delay_error = 0;
  bool silent = false;

  // Window responses: discovery while not yet ranged, ranging when a window names the ONU.
  // A discovery delay below 0 is drawn at random within the window, and a nonzero discovery
  // window limits the answers to discovery windows of that length.
  uint64_t serial = 0;
  bool discovering = false;
  bool answers_ranging = false;
  int discovery_delay = -1;
  int discovery_window = 0;

  bool transmit_rate() const { return rate != mismatched; }
};

// How a ranging window is answered: by its ONU, by nobody, by another ONU, with a bad CRC,
// or cut short after the first data word; or at the other rate than the window's, whose CRC the
// lane takes as bad
enum WindowAnswer {
  kAnswerNormal = 0,
  kAnswerMissing,
  kAnswerOtherOnu,
  kAnswerBadCrc,
  kAnswerTruncated,
  kAnswerOtherRate
};

struct WindowFault {
  int answer = kAnswerNormal;
  int other_onu = 0;
};

// A response sent to a window, as the population sent it
struct WindowResponse {
  int port = 0;
  uint32_t frame = 0;
  int kind = 0;
  int onu = 0;
  int answer = kAnswerNormal;
  int xr = 0;
  bool rate = false;
};

// Combine samples of two plans of one frame
void merge_samples(std::vector<PhySample>& into, const std::vector<PhySample>& from);

struct AllocState {
  int onu = 0;
  SlaEntry sla;
  double rate = 0.0;
  double carry = 0.0;
  int64_t queue = 0;
  uint32_t last_arrival_frame = 0;
  bool arrivals_on = true;
  // Set once a hint source gives the arrivals at the allocation's rate, from a map frame on
  bool rate_hinted = false;
  uint32_t rate_hinted_from = 0;
  // Fronthaul words that reach the queue before the ONU transmits in a map frame, by that frame
  std::map<uint32_t, int64_t> fronthaul;
  // Fewest words that arrived in one frame of the offer window, and the frames counted
  int64_t least_offered = 0;
  int offered_frames = 0;
  // Words that arrived in the queue since the population began
  int64_t arrived_words = 0;
};

// Pending burst fault, consumed by the next burst of that ONU in the given frame. Report
// faults hit the allocation numbered index within the burst, or its last one. A corrected
// codeword fault hits the codeword numbered amount within the burst. With other_rate the burst
// goes out at the other rate than the ONU's own, beside any other kind.
struct FaultRequest {
  int kind = kFaultNone;
  int amount = 0;
  int index = 0;
  bool other_rate = false;
};

// Report sent with a fault: occupancy above the port's OCC_MAX, a wrong allocation field, or
// a word in an uncorrectable codeword
enum ReportFaultKind { kReportOverMax = 0, kReportWrongAlloc, kReportBadCodeword, kNumReportFaultKinds };
const char* report_fault_name(int kind);

struct ReportFault {
  int port = 0;
  uint32_t frame = 0;
  int alloc = 0;
  int kind = kReportOverMax;
  uint32_t occupancy = 0;
};

class OnuPopulation {
 public:
  OnuPopulation(const BuildParams& params, uint32_t seed) : params_(params), rng_(seed) {
    onus.resize(kMaxPorts);
    allocs.resize(kMaxPorts);
  }

  // Build the samples that the ONUs send for one received map. map_ahead is the number of
  // line words from the map leaving to its frame's port boundary, negative when not known.
  std::vector<PhySample> plan_frame(const MapFrame& map, const SupConfig& sup, int guard,
                                    int64_t map_ahead = -1);

  // Payload word of an allocation, unique per position, and bits 79:32 of a 25G one
  static uint32_t payload_word(int port, uint32_t frame, int alloc, int index);
  static uint64_t payload_high(int port, uint32_t frame, int alloc, int index);

  // Whether an allocation's payload went out at 25G in any burst so far
  bool sent_at_25g(int port, int tid) const;

  std::vector<std::vector<OnuState>> onus;
  std::vector<std::vector<AllocState>> allocs;
  std::map<std::pair<int, uint32_t>, std::map<int, FaultRequest>> faults;

  // Runs of timeline positions, as first position and words, whose data words are sent as
  // one-word codewords with corrected symbols, per port and frame
  std::map<std::pair<int, uint32_t>, std::vector<std::pair<int, int>>> corrected_runs;
  // Timeline positions of data words sent as one-word codewords flagged uncorrectable, per port
  // and frame
  std::map<std::pair<int, uint32_t>, std::vector<int>> uncorrectable_words;
  std::vector<InjectedFault> injected;
  std::vector<ReportFault> report_faults;

  // Answers to a port's next ranging windows in order (then normal ones), responses sent, and
  // the samples of responses that run past their frame, keyed by port and the next frame
  std::map<int, std::deque<WindowFault>> window_faults;
  std::vector<WindowResponse> responses;
  std::map<std::pair<int, uint32_t>, std::vector<PhySample>> spill;

  // OCC_MAX of each port as the test wrote it, for the report log
  uint32_t occ_max[kMaxPorts] = {0x3FFFFF, 0x3FFFFF, 0x3FFFFF, 0x3FFFFF,
                                 0x3FFFFF, 0x3FFFFF, 0x3FFFFF, 0x3FFFFF};
  uint32_t occ_max25[kMaxPorts] = {0x3FFFFF, 0x3FFFFF, 0x3FFFFF, 0x3FFFFF,
                                   0x3FFFFF, 0x3FFFFF, 0x3FFFFF, 0x3FFFFF};
  // Random bits 79:32 on the data words of 10G bursts, which the block ignores
  bool noise_above_10g = false;
  double bad_report_rate = 0.0;
  double missing_rate = 0.0;
  double corrected_rate = 0.0;
  int64_t queue_limit = 1 << 22;
  // Frames from offer_first up to offer_last whose arrivals every allocation counts
  uint32_t offer_first = 0;
  uint32_t offer_last = 0;
  std::mt19937& rng() { return rng_; }

  // Statistics
  uint64_t reports_sent = 0;
  uint64_t reports_corrupted = 0;
  uint64_t bursts_silenced = 0;
  uint64_t bursts_map_late = 0;
  uint64_t codewords_corrected[kMaxPorts] = {};
  // Beats that each port's packets cost at the bytes of their received rate, all complete
  uint64_t beat_cost[kMaxPorts] = {};
  uint64_t bursts_10g = 0;
  uint64_t bursts_25g = 0;
  uint64_t bursts_other_rate = 0;
  int64_t least_map_slack = INT64_MAX;
  uint64_t fronthaul_words = 0;

 private:
  void arrivals(int port, uint32_t frame);
  void window_responses(const MapFrame& map, const SupConfig& sup, std::vector<PhySample>& samples);
  BuildParams params_;
  std::mt19937 rng_;
  std::map<std::pair<int, int>, bool> sent_25g_;
};

// How a hint source errs: the share of hints sent only after the tick that closed their frame
// (late) or never sent (missing), of hints sent a second time with new words (duplicate), and
// of extra hints outside the admission range (stray)
struct HintMix {
  double late = 0.0;
  double missing = 0.0;
  double duplicate = 0.0;
  double stray = 0.0;
};

enum HintFate { kFateOnTime = 0, kFateLate, kFateMissing };

// One hint as the source meant it, with the words of its last beat
struct PlannedHint {
  int port = 0;
  int local = 0;
  uint32_t frame = 0;
  uint32_t words = 0;
  int fate = kFateOnTime;
  bool duplicated = false;
};

// Hint source of the cooperative allocations. A hint names the words that arrive in the target's
// queue for a map frame, after the ONU's burst in the frame before. For each map frame the source
// draws the fronthaul words of every target, adds the target's arrivals at its own rate, which it
// takes over from the population, puts them in the ONU's queue ahead of that frame, and gives the
// hint beats to send once hint_frame shows the frame.
class HintSource {
 public:
  HintSource(OnuPopulation& onus, const BuildParams& params, uint32_t seed) : onus_(onus), params_(params), rng_(seed) {}

  // Hint beat: words [15:0], frame [31:16], global allocation [44:32]
  static uint64_t beat(int port, int local, uint32_t frame, uint32_t words);

  // Take as targets every allocation of the enabled ports whose SLA entry is cooperative
  void target_cooperative(int ports);

  // Beats to send now that hint_frame shows frame: the late hints of earlier frames first, then
  // this frame's hints with each duplicate behind its first beat, and the strays last
  std::vector<uint64_t> frame_beats(uint32_t frame);

  std::vector<std::pair<int, int>> targets;
  HintMix mix;
  // Fronthaul words of a target for a frame, drawn from 0 to fixed plus assured unless set
  std::function<uint32_t(int port, int local, uint32_t frame)> volume;
  // Whether the hinted words reach the ONU's queue; without it only the arrivals at the target's
  // own rate do
  bool feed_queues = true;

  // Hints by map frame, as planned
  std::map<uint32_t, std::vector<PlannedHint>> planned;
  // Beats returned so far, by kind; a late hint counts once it is returned
  uint64_t beats_sent = 0;
  uint64_t on_time = 0;
  uint64_t late = 0;
  uint64_t missing = 0;
  uint64_t duplicates = 0;
  uint64_t strays = 0;
  uint64_t words_drawn = 0;

 private:
  uint64_t stray_beat(uint32_t frame);
  OnuPopulation& onus_;
  BuildParams params_;
  std::mt19937 rng_;
  std::vector<uint64_t> late_beats_;
};

}  // namespace eld
