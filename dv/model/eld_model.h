// Erlian-DBA transaction-level reference model
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "eld_model_defs.h"
#include "eld_records.h"
#include "eld_tables.h"

namespace eld {

// One PHY sample of one port
struct PhySample {
  uint32_t data = 0;       // bits 31:0 of the line word
  uint64_t data_high = 0;  // bits 79:32, carried by a 25G word only
  bool rate = false;       // phy_rate: 0 10G, 1 25G
  bool valid = false;
  bool burst_start = false;
  bool delim = false;
  bool signal = false;
  bool fec_valid = false;
  uint8_t fec_corrected = 0;
  bool fec_uncorrectable = false;
};

struct MapBurst {
  int onu = 0;
  int start = 0;
  int pre = 0;
  int delim = 0;
  bool rate = false;  // 0 10G, 1 25G
  uint32_t eqd = 0;
  int first_alloc = 0;
  int num_allocs = 0;
  std::vector<uint32_t> eqd_allowed;

  int delimiter_pos() const { return start + pre + delim; }
};

struct MapAlloc {
  int alloc = 0;
  int onu = 0;
  int start = 0;
  int len = 0;
  uint32_t guaranteed = 0;
};

struct MapFrame {
  int port = 0;
  uint32_t frame = 0;
  int lead = 0;
  bool withheld = false;
  int window_kind = 0;
  int window_onu = 0;
  int window_len = 0;
  bool window_continued = false;
  bool window_rate = false;
  int quiet_start = 0;
  int quiet_len = 0;
  int end = 0;
  std::vector<MapBurst> bursts;
  std::vector<MapAlloc> allocs;

  std::vector<uint64_t> descriptors() const;
  int burst_end(size_t burst) const;

  // Words of the frame that the window covers: all of a remainder, the frame's share of a window
  int window_part() const {
    if (window_kind == 0) return 0;
    return window_continued ? window_len : std::min(window_len, kFrameWords);
  }
};

// Parsed form of a map received from the design
bool parse_map(const std::vector<uint64_t>& descriptors, MapFrame& map, std::string& error);

struct Beat {
  uint32_t data[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t keep = 0;
  bool last = false;
  int tid = 0;
  int dest = 0;
  uint8_t user = 0;
};

// Packet of the allocation whose payload a line reset cut, when the words that the reset may
// empty from the input FIFOs decide nothing but how many of its words are forwarded
struct CutPacket {
  int port = 0;
  uint32_t frame = 0;
  int tid = 0;
  int least = 0;
  int words = 0;
};

// Outcome of one allocation at its port's payload buffer
enum BufferOutcome { kBufferComplete = 0, kBufferClosed, kBufferDropped };

// Per-burst outcome of supervision, for tests
struct BurstOutcome {
  uint32_t frame = 0;
  int port = 0;
  int onu = 0;
  int delimiter = 0;
  int cls = kOnTime;
  int offset = 0;
  bool rate = false;  // received rate, phy_rate at the delimiter
};

struct PortRegs {
  bool enable = false;
  uint32_t capacity = 38880;
  uint32_t guard = 16;
  uint32_t min_grant = 16;
  uint32_t age_limit = 4;
  uint32_t offset = 0;
  uint32_t occ_max = 0x3FFFFF;
  uint32_t occ_max25 = 0x3FFFFF;
  uint32_t window = 0;
  uint32_t commit_frame = 0;
  bool active_bank = false;
  uint32_t rotation = 0;
  uint64_t burst_count = 0;
  uint64_t reports_written = 0;
  uint64_t reports_discarded = 0;
  uint64_t drift_written = 0;
  uint64_t maps_sent = 0;
  uint64_t maps_withheld = 0;
  uint64_t packets_sent = 0;
  uint64_t packets_closed = 0;
  // Not a register: payload words whose bytes fall in two beats, for the cover points
  uint64_t words_across_beats = 0;
  uint64_t ranged = 0;
  uint64_t ranging_failed = 0;

  // LOST_EVENTS: exact while no loss is possible, otherwise only monotonic until settled
  bool loss_possible = false;
  uint32_t lost_events = 0;
  bool lost_seen = false;
  uint32_t lost_last_read = 0;

  uint32_t burst_reg() const { return guard | (min_grant << 8) | (age_limit << 24); }
  uint32_t effective_min_grant() const { return min_grant < 16 ? 16 : min_grant; }
  uint32_t effective_capacity() const { return capacity > 38880 ? 38880 : capacity; }
  // Occupancy limit of a report received at the given rate
  uint32_t occ_limit(bool rate) const { return rate ? occ_max25 : occ_max; }
};

struct SupConfig {
  uint32_t tolerance = 2;
  uint32_t margin = 8;
  uint32_t release = 4;
  uint32_t filter = 32;
  uint32_t rogue_count = 2;

  uint64_t reg() const {
    return tolerance | (margin << 4) | (release << 12) | (uint64_t(filter) << 20) |
           (uint64_t(rogue_count) << 32);
  }
  int count_needed() const { return rogue_count == 1 ? 1 : 2; }
  // One window response lasts up to 21 words plus release, and the filter never counts less
  uint32_t effective_filter() const { return std::max<uint32_t>(filter, release + kResponseWords); }
};

// Table fault armed by a table record's injection: a read flip (kinds 1 and 2) for the next
// pass-1 read, or a stored error (kinds 3 and 4) waiting for the target entry's next write
struct TableInjection {
  int kind = 0;
  int64_t at = -1;
  bool pending = false;
  int stored_kind = 0;
  int64_t armed_line = 0;
  std::string taken_by;
};

// Stored error of a table entry
enum StoredError { kStoredClean = 0, kStoredSingle = 1, kStoredDouble = 2 };

// Drift correction history of one ONU
struct EqdHistory {
  uint32_t base = 0;
  std::vector<std::pair<uint32_t, uint32_t>> corrections;
};

// Why pass 1 granted an allocation less than it wanted
enum ShortReason { kNotShort = 0, kShortCut, kShortDeferred, kShortAllocLimit, kShortBurstLimit };

// Guaranteed and total grant of one allocation in one pass and the demand behind them, for SLA
// measurement
struct GrantRecord {
  uint32_t frame = 0;
  int port = 0;
  int alloc = 0;
  uint32_t guaranteed = 0;
  uint32_t total = 0;
  int short_reason = kNotShort;
  uint32_t overhead = 0;
  uint32_t demand = 0;
  // A hinted slot that the pass took for the demand, and its words
  bool hinted = false;
  uint32_t hint_words = 0;
  // Demand that the excess shares, the hinted words alone once the report is aged
  uint32_t excess_demand = 0;
  // The pass took the report of frame F - 1 as fresh
  bool fresh = false;
  // The burst of map frame F - 1 owed a report that the pass did not find fresh
  bool lost = false;
  // Least need of the lost-report grant, or 0 where that rule did not apply
  uint32_t floor = 0;
  // The lost-report grant was taken up with no report lost: age above 0, none owed, and no grant
  // in map frames F to M - 1
  bool carried = false;
};

// Outcome of a hint at its decision
enum HintOutcome { kHintWaiting = 0, kHintAdmitted, kHintLate, kHintRange };
const char* hint_outcome_name(int outcome);

// One hint taken on s_axis_hint, from its handshake to its decision
struct HintRecord {
  uint64_t tdata = 0;
  int64_t taken = -1;
  int64_t decided = -1;
  uint16_t frame_seen = 0;
  int outcome = kHintWaiting;
  int64_t waited = 0;
  // Whether it waited where the rule let it wait, cycles in a row that only a full write queue
  // explains, and whether a breach was reported
  bool waited_by_rule = false;
  int64_t queue_waits = 0;
  bool flagged = false;

  uint32_t words() const { return static_cast<uint32_t>(bits(tdata, 15, 0)); }
  uint16_t frame() const { return static_cast<uint16_t>(bits(tdata, 31, 16)); }
  uint32_t alloc() const { return static_cast<uint32_t>(bits(tdata, 44, 32)); }
};

// Hint counters: the register fields (wrapping at 32 bits when read) and the cover counts
struct HintCounts {
  uint64_t admitted = 0;
  uint64_t late = 0;
  uint64_t range = 0;
  uint64_t ignored = 0;
  uint64_t used_last = 0;
  uint64_t used_total = 0;
  uint64_t waited = 0;
  uint64_t replaced = 0;
  uint64_t suppressed = 0;
  uint64_t passed_by_lead = 0;
};

// A core tick as the hint port sees it: the value of H before and after it, and the pass it
// starts. The design's tick cycle is known when H changes, and estimated otherwise.
struct HintTick {
  uint32_t frame = 0;
  int64_t line_core = 0;
  int64_t cycle = -1;
  uint16_t before = 0;
  uint16_t after = 0;
  bool open = false;
  bool pass = false;
  // The pass uses the hint table only when its tick advances H
  bool uses_hints = false;
  int parity = 0;
  uint32_t visited = 0;
  int64_t pass_cycles = -1;
  bool optional = false;
  // Decisions taken while the parity's pass may or may not have ended, checked once
  // PASS_CYCLES gives its end
  int64_t first_admit = -1;
  int64_t last_wait = -1;
};

// An admitted hint written behind the model's pass of its parity
struct HintWrite {
  int port = 0;
  int local = 0;
  int parity = 0;
  HintSlot slot;
  int64_t line_time = 0;
};

struct ReadResult {
  uint64_t data = 0;
  int resp = kRespOkay;
  bool exact = true;
  uint64_t mask = ~0ull;
};

// Window request or remainder that a pass lays out
struct WindowPart {
  int kind = 0;
  int onu = 0;
  int len = 0;
  bool continued = false;
  bool rate = false;
};

// Discovery FIFO entry
struct DiscoveryEntry {
  uint64_t serial = 0;
  int port = 0;
  int xr = 0;
  uint32_t frame = 0;

  uint64_t info() const {
    return (1ull << 63) | field(port, 48, 3) | field(xr, 32, 16) | field(frame, 0, 32);
  }
};

// Outcome of one ranging window, for tests
struct RangingOutcome {
  int port = 0;
  uint32_t frame = 0;
  int onu = 0;
  int code = 0;
  int xr = 0;
  uint32_t eqd = 0;
};

// A window whose own frame was supervised, with the state its responses left
struct OpenWindow {
  bool valid = false;
  int kind = 0;
  int onu = 0;
  int len = 0;
  bool rate = false;
  uint32_t frame = 0;
  int64_t boundary = 0;
  std::vector<PhySample> samples;
  int scanned = 0;
  bool decided = false;
};

struct PassPlan;

class Model {
 public:
  explicit Model(const BuildParams& params);

  // Resets and frame timing
  void core_reset();
  void line_reset(int64_t now_line);
  void frame_start(int64_t now_line, int64_t now_core);
  void set_init_done(bool done) { init_done_ = done; }
  uint32_t frame() const { return frame_; }
  bool frame_valid() const { return frame_valid_; }

  // Whether a line reset started the frame, whose good reports ingest then discards
  bool reset_started(uint32_t frame) const;

  // Frame starts since the tick of the port's last pass that read each slot parity
  uint32_t unread_frames(int p, int parity) const { return unread_[p][parity]; }
  // Whether the port's pass of the latest tick found its parity unread for too long
  bool pass_gap(int p) const { return tick_gap_[p]; }
  bool pass_stale(int p) const { return tick_stale_[p]; }

  // Host port
  int write(uint32_t addr, uint64_t data, uint8_t strb, int64_t now_core);
  ReadResult read(uint32_t addr, int64_t now_core);
  std::string check_readback(uint32_t addr, uint64_t data);

  // Lane errors lost to a full queue. A test allows losses on a port while its stimulus can
  // overflow the lane's queue, and settles the count at a later read once it cannot.
  void allow_event_loss(int port_index);
  std::string settle_event_loss(int port_index);
  // Balance of one quiet interval of a port: every lane error that the model logged in
  // (from_line, to_line] is recorded as a CE or counted lost, when all of them are CEs and fewer
  // than 256
  std::string check_loss_balance(int port_index, int64_t from_line, int64_t to_line, uint64_t ce_delta,
                                 uint64_t lost_delta, uint64_t* expected = nullptr) const;
  // Balance of the payload path over (from_line, to_line]: the payload path loses none of
  // the payload errors that the model logged there, so the upper half of LOST_EVENTS stays 0
  std::string check_payload_balance(int port_index, int64_t from_line, int64_t to_line, uint64_t payload_lost_delta,
                                    uint64_t* expected = nullptr) const;
  void advance_core(int64_t now_core);

  // Supervision of one finished port frame, then the passes of the current frame. A line reset
  // that ends the frame at position cut leaves the words from cut on unreceived: a burst open
  // there is closed as truncated and the bursts after it are discarded.
  void supervise(int port, uint32_t frame, const std::vector<PhySample>& samples,
                 int64_t boundary_time, int cut = kFrameWords);
  // A port's boundary of a frame. The lane checks the frame only when the port is enabled there;
  // returns whether it discarded a frame of the timeline unchecked.
  bool port_boundary(int port, uint32_t frame, int64_t now_line);
  void run_passes(int64_t now_line);

  // Hint port, observed before every core clock edge (cycle is the cycle that the edge ends).
  // Returns the breaches of the stream and admission rules seen in that cycle.
  std::string hint_cycle(int64_t cycle, bool valid, bool ready, uint64_t data, uint16_t frame_out, bool in_reset);
  // PASS_CYCLES read after the latest pass ended, which fixes the end of its parity's reads
  std::string hint_pass_cycles(uint64_t value, int64_t now_core);
  uint16_t hint_frame() const { return hint_h_; }
  // First cycle with s_axis_hint_tready high since the core reset, -1 for none
  int64_t hint_first_ready() const { return hint_first_ready_; }
  // Whether a hint is in the port or a decision came within the last cycles
  bool hint_busy(int64_t now_core) const { return hint_pending_.taken >= 0 || now_core - hint_last_decision_ < 16; }
  int64_t hint_last_decision() const { return hint_last_decision_; }
  // Admission rule of the specification: the outcome of a hint against hint_frame, with the
  // parity of its frame busy (a pass reads it), free, or either
  enum ParityState { kParityFree = 0, kParityBusy, kParityUnknown };
  int hint_rule(uint64_t tdata, uint16_t frame_seen, bool parity_busy) const;
  std::vector<HintRecord> hint_log;
  HintCounts hint_count;
  std::vector<std::array<HintSlot, 2>> hints[kMaxPorts];
  // Core cycle at which the harness issued the host access being answered
  int64_t host_issued = -1;
  // Whether a pass may still read or empty hint slots, or has yet to run in the model
  bool pass_may_run(int64_t now_core) const;
  // Set before a frame start that the core may miss, so soon after a core reset that it may
  // leave hint_frame unchanged
  bool hint_tick_optional = false;
  // Host access to the hint window in flight, and the cycle in which the latest one ended. Such
  // an access, the scrubber and the take of a stored injection may fill the hint write queue.
  bool hint_window_open = false;
  int64_t hint_window_closed = -1;

  // Whether a tick that came within PASS_CYCLES of the previous one was an overrun
  void resolve_tick(bool overrun);
  bool tick_open() const { return tick_open_; }
  bool pass_pending() const { return pass_pending_; }

  // Expected maps, keyed by map frame, per port
  std::map<uint32_t, MapFrame> expected_maps[kMaxPorts];
  bool map_withheld_forced[kMaxPorts] = {};

  // Compare a received map with the expected one, adopting its delays when allowed
  std::string check_map(int port, uint32_t map_frame, const std::vector<uint64_t>& seen);

  // Timelines for supervision, keyed by frame
  std::map<uint32_t, MapFrame> timeline[kMaxPorts];
  // Maps that a host write of an ONU's rate alone allows while the pass may still read the
  // entry, one for each split of the ONU's runs, keyed by map frame. The received map picks one
  // of them as the frame's timeline.
  std::map<uint32_t, std::vector<MapFrame>> map_choices[kMaxPorts];

  // Outputs
  std::deque<Beat> expected_beats[kMaxPorts];
  std::vector<BurstOutcome> outcomes;
  std::vector<GrantRecord> grants;
  RecordSet records;
  std::vector<ErrorEvent> event_log;
  std::vector<int64_t> rogue_declared_at;
  std::vector<RangingOutcome> ranging_outcomes;
  std::deque<DiscoveryEntry> discovery;
  uint64_t discovery_dropped = 0;
  uint64_t discovery_pushed = 0;

  // Set while the frame in progress is supervised at a line reset: the lane takes no window
  // response from a frame that has begun
  bool line_reset_supervision = false;

  // State visible for checks
  BuildParams params;
  PortRegs port[kMaxPorts];
  SupConfig sup;
  uint64_t ctrl = 0;
  uint32_t quiet = 96;
  uint32_t scrub = 0x01000000;
  uint32_t eqd_target = 0;
  uint32_t commit_pending = 0;
  uint64_t passes_run = 0;
  uint64_t overruns = 0;
  uint64_t map_trimmed = 0;

  // Outcomes that the stimulus left open, which a test must avoid
  std::vector<std::string> undecided;
  // Set by a test that takes the design's packet of a cut allocation itself: a burst that the
  // last words before a line reset decide only that packet's length for then lists the packet
  // in cut_packets instead of leaving the burst undecided
  bool settle_cut_packets = false;
  std::vector<CutPacket> cut_packets;
  uint32_t last_tick_frame = 0xFFFFFFFF;

  std::vector<SlaEntry> sla[2][kMaxPorts];
  std::vector<std::array<ReportSlot, 2>> slots[kMaxPorts];
  std::vector<StateEntry> state[kMaxPorts];
  std::vector<OnuEntry> onu[kMaxPorts];
  // ONU entry that the port's next pass reads for the run starting at a given allocation, as a
  // host write between the reads of two runs would leave it; the pass keeps the equalization
  // delay of the table and clears the list
  std::map<int, OnuEntry> run_entry_read[kMaxPorts];
  std::vector<EqdHistory> eqd_history[kMaxPorts];
  TableInjection table_injection[kNumTables];

  // Stored errors, by table, bank or slot and global index
  int stored_error(int table, int bank, uint32_t index) const { return stored_[table][stored_key(bank, index)]; }
  // The scrubber's walks between two line times: a single-bit error corrected and written back
  // with a CE, a double-bit error recorded as a UE once for each walk
  void scrub_walks(int walks, int64_t from_line, int64_t to_line);
  uint64_t stored_writes_taken = 0;

  int quiet_interval() const;
  int usable_end(int p) const;
  int lead() const { return bits(ctrl, 2, 1) == 3 ? 2 : static_cast<int>(bits(ctrl, 2, 1)); }
  bool dba_enable() const { return ctrl & 1; }

  // Record an error and log it
  void record_error(const ErrorEvent& event);

  // Payload buffer: a beat of the port taken at the output, at a line cycle
  void payload_taken(int port, int64_t line_time);
  bool payload_unbounded = false;
  bool trace_buffer = false;
  uint64_t buffer_outcomes[kMaxPorts][3] = {};
  // Allocations with a poisoned payload word, and those of them whose poisoned words all stayed out of the output
  uint64_t poisoned_allocs = 0;
  uint64_t poisoned_unsent = 0;

 private:
  void pass_port(int p, uint32_t frame, const WindowPart& window, bool withheld,
                 bool& first_read_done);
  // Rate change in mid-pass, kept until the pass reads its entries
  struct PendingRate {
    bool valid = false;
    int onu = 0;
    bool old_rate = false;
    bool new_rate = false;
    std::string where;
  };
  void rate_choices(int p, int onu_local, bool old_rate, bool new_rate, const std::string& where);
  std::shared_ptr<PassPlan> plan_[kMaxPorts];
  PendingRate pending_rate_[kMaxPorts];

  void scan_window(int p, OpenWindow& window, const std::vector<PhySample>* next, int upto);
  bool lost_words_cut_packet(int p, uint32_t frame, const MapFrame& line, size_t b, int offset, bool found_delim,
                             bool received_rate, const std::vector<PhySample>& samples, int cut,
                             CutPacket& packet) const;
  void take_response(int p, OpenWindow& window, int xr, const std::vector<PhySample>* next);
  void ranging_outcome(int p, OpenWindow& window, int code, int xr, int64_t time);
  void close_window(int p, OpenWindow& window, const std::vector<PhySample>* next, int64_t time);
  bool injected_read(int table, ReadCheck& check);
  void record_table(int table, ReadCheck check, uint64_t index, int64_t time);
  void apply_drift(int p, int onu_local, uint32_t frame, uint32_t value, int64_t time);

  // Stored errors and the writes that store into an entry
  static int stored_key(int bank, uint32_t index) { return bank * kMaxPorts * kAllocStride + static_cast<int>(index); }
  void store_entry(int table, int bank, uint32_t index, int64_t early, int64_t late, const char* writer);
  void record_client(int table, Severity severity, int code, uint64_t addr, bool covered, int unit, int64_t early,
                     int64_t late);
  static ReadCheck check_of(int level) {
    return level == kStoredSingle ? kReadCorrected : level == kStoredDouble ? kReadUncorrectable : kReadGood;
  }
  std::vector<uint8_t> stored_[kNumTables];
  std::vector<int64_t> onu_host_written_;
  uint32_t eqd_now(int p, int onu_local) const;

  // Beats of one port written to and taken from its payload buffer
  struct PayloadBuffer {
    int64_t written = 0;
    std::vector<int64_t> taken;
  };
  struct PacketBeat {
    Beat beat;
    int64_t first_time = 0;
    int64_t last_time = 0;
    bool poisoned = false;
    // The second beat that one 25G word completes reaches the buffer a core cycle after the first
    bool second_of_word = false;
  };
  int64_t taken_before(int p, int64_t line_time) const;
  int buffer_write(int p, const PacketBeat& beat);
  int buffer_packet(int p, const std::vector<PacketBeat>& packet, bool& poison_sent);
  PayloadBuffer buffer_[kMaxPorts];
  int64_t table_reads_[kNumTables] = {};

  // Hint port and table
  void hint_tick(int64_t now_core);
  void hint_decide(HintRecord& hint, int64_t cycle, int outcome);
  void hint_write(const HintWrite& write, int64_t cycle);
  void hint_apply(const HintWrite& write);
  bool hint_hold_possible(int64_t cycle) const;
  bool hint_read_exact(int p, int parity, uint32_t index, int64_t now_core) const;
  uint16_t hint_h_ = kHintResetFrame;
  std::deque<HintTick> hint_ticks_;
  HintRecord hint_pending_;
  std::vector<HintWrite> hint_behind_pass_;
  int64_t hint_last_decision_ = -1000;
  int64_t hint_latency_low_ = -1;
  int64_t hint_latency_high_ = -1;
  int64_t hint_first_ready_ = -1;
  int64_t hint_hold_until_ = -1;
  bool hint_frame_bad_ = false;
  bool hint_ready_bad_ = false;
  const HintTick* pending_tick() const;
  HintTick* parity_tick(int64_t cycle, int parity, ParityState& state);
  std::map<uint32_t, int64_t> hint_slot_written_;
  uint32_t hint_unread_[kMaxPorts][2] = {};
  bool tick_hint_gap_[kMaxPorts] = {};
  bool tick_hints_ = false;
  uint64_t hint_used_pass_ = 0;

  bool init_done_ = false;
  bool line_down_ = false;
  std::vector<uint32_t> reset_started_;
  uint32_t unread_[kMaxPorts][2] = {};
  bool tick_gap_[kMaxPorts] = {};
  bool tick_stale_[kMaxPorts] = {};
  bool frame_valid_ = false;
  uint32_t frame_ = 0xFFFFFFFF;
  int64_t tick_line_time_ = 0;
  bool pass_pending_ = false;
  bool pass_started_ = false;
  bool tick_open_ = false;
  int64_t open_tick_line_ = 0;
  void start_tick(int64_t now_line);
  uint32_t pending_frame_ = 0;
  uint32_t tick_enabled_ports_ = 0;
  WindowPart tick_window_[kMaxPorts];
  WindowPart carry_[kMaxPorts];
  uint32_t carry_frame_[kMaxPorts] = {};
  OpenWindow open_window_[kMaxPorts];
  bool mapped_[kMaxPorts] = {};
  uint32_t last_mapped_[kMaxPorts] = {};
  int tick_lead_ = 0;
  int rogue_streak_[kMaxPorts] = {};
  uint32_t rogue_last_frame_[kMaxPorts] = {};
  bool sla_staged_ = false;
  uint32_t sla_staged_entry_ = 0;
  uint64_t sla_staged_word0_ = 0;
};

}  // namespace eld
