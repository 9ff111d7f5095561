// Stored table errors under traffic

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

constexpr int kTableSla = 0;
constexpr int kTableReport = 1;
constexpr int kTableState = 2;
constexpr int kTableOnu = 3;
constexpr uint64_t kPending = 1ull << 4;

// Cancelled write-back trials: at least this many scrubber reads between the two writes, within
// at most this many trials
constexpr uint64_t kCancelHitsWanted = 4;
constexpr int kCancelTrialsMax = 4000;
constexpr int kCancelTrialsPerCheck = 50;

// A line position after every pass read, and the least end of the burst whose drift update must
// follow the host accesses made there
constexpr int kAfterPass = 31400;
constexpr int kLastBurstEnd = 33000;

// Last line position of a scrubber span, early enough that the checks after it end inside the
// host port's safe window and before the tick
constexpr int kScrubEnd = 35000;

// Ranging of an ONU without allocations: round trip, window length, equalized delays and a
// delay that the host writes
constexpr int kRangingRoundTrip = 100;
constexpr int kRangingWindow = 200;
constexpr uint32_t kEqdTargetFirst = 5000;
constexpr uint32_t kEqdTargetSecond = 6000;
constexpr uint32_t kHostDelay = 1234;

// Frames in which an allocation was granted, from the checked maps
struct Grants {
  std::map<std::pair<int, int>, std::vector<uint32_t>> frames;
  void attach(Harness& h) {
    h.on_map = [this](int p, const MapFrame& map, const std::vector<int64_t>&) {
      for (const auto& a : map.allocs) frames[{p, a.alloc}].push_back(map.frame);
    };
  }
  int count_between(int p, int a, uint32_t from, uint32_t to) const {
    auto found = frames.find({p, a});
    if (found == frames.end()) return 0;
    int count = 0;
    for (uint32_t f : found->second)
      if (f >= from && f <= to) count++;
    return count;
  }
};

uint32_t sla_entry_addr(int p, int a, bool active) {
  return (active ? kTblSlaActive : kTblSlaShadow) + 16 * (kAllocStride * p + a);
}

// Check PENDING of a table record against the model and against what the step expects
void check_pending(Harness& h, int table, bool expected, const std::string& step) {
  uint64_t value = h.read(record_reg(kRecSla + table, kRregPfgctl));
  bool pending = value & kPending;
  bool modelled = h.model.table_injection[table].pending;
  if (pending != modelled || pending != expected)
    h.fail(step + ": PFGCTL " + hex64(value) + " has PENDING " + std::to_string(pending) + ", model " +
           std::to_string(modelled) + ", expected " + std::to_string(expected));
}

// Aim a stored-error injection at one entry and fire it at once
void arm_stored(Harness& h, int table, int kind, uint32_t index, int bank, const std::string& what) {
  h.note("arming a stored " + std::string(kind == 3 ? "single" : "double") + "-bit error for " + what);
  h.write(record_reg(kRecSla + table, kRregMisc1), index | (static_cast<uint64_t>(bank) << 16));
  h.write(record_reg(kRecSla + table, kRregPfgcdn), 0);
  h.write(record_reg(kRecSla + table, kRregPfgctl), 1 | (kind << 1));
  check_pending(h, table, true, what + " armed");
}

// Write back what each table record holds, and zero its CE counter
void clear_table_records(Harness& h) {
  for (int n = kRecSla; n <= kRecOnu; ++n) {
    uint64_t status = h.read(record_reg(n, kRregStatus), false);
    if (status) h.write(record_reg(n, kRregStatus), status);
    h.write(record_reg(n, kRregMisc0), 0);
  }
}

// Read a table word that must answer SLVERR with zero data
void read_bad(Harness& h, uint32_t addr, const std::string& what) {
  uint64_t data = h.read(addr);
  if (h.last_resp != kRespSlverr || data != 0)
    h.fail(what + ": read " + hex64(addr) + " answered " + std::to_string(h.last_resp) + " with " + hex64(data) +
           ", expected SLVERR and zero data");
}

// Words 0 to 3 of a state entry, through both windows
void read_state(Harness& h, int p, int a) {
  for (int n = 0; n < 4; ++n) h.read(state_addr(p, a, n));
}

// Status of one record, compared with the flags a step expects besides the model comparison
void expect_flags(Harness& h, int n, uint64_t flags, int code, const std::string& step) {
  const uint64_t mask = kStAv | kStV | kStUe | kStOf | kStMv | kStCeMask | kStDe | kStCi;
  uint64_t status = h.read(record_reg(n, kRregStatus), false);
  h.note(step + ": record " + std::to_string(n) + " STATUS " + hex64(status));
  if ((status & mask) != flags || (code >= 0 && static_cast<int>(bits(status, 15, 8)) != code))
    h.fail(step + ": record " + std::to_string(n) + " STATUS " + hex64(status) + ", expected flags " + hex64(flags) +
           (code >= 0 ? " and code " + std::to_string(code) : std::string()));
}

void write_sla_entry(Harness& h, int p, int a) {
  const SlaEntry& s = h.onus.allocs[p][a].sla;
  h.write(sla_addr(p, a), s.word0());
  h.write(sla_addr(p, a) + 8, s.word1());
}

int shadow_bank(Harness& h, int p) { return !h.model.port[p].active_bank; }

int64_t line_now(Harness& h) { return h.core_cycle * 81 / 125; }

// Scrubber on for a number of frames, then off, with the model told of the walks. Two frames
// hold at least two walks of every table at both sets.
void scrub_for(Harness& h, int frames, int walks) {
  int64_t from = line_now(h);
  h.write(kRegScrub, 1 | (5u << 16));
  h.wait_frames(frames);
  h.write(kRegScrub, 5u << 16);
  h.run_core_cycles(16);
  h.model.scrub_walks(walks, from, line_now(h));
}

uint32_t report_slot_addr(int p, int a, int slot) { return kTblReport + 16 * (kAllocStride * p + a) + 8 * slot; }

// Words 0 and 1 of a state entry are in the first window, words 2 and 3 in the second
uint32_t state_word_addr(int p, int a, int word) {
  return (word < 2 ? kTblState : kTblStateHigh) + 16 * (kAllocStride * p + a) + 8 * (word % 2);
}

// Run to a line position of a given frame
void wait_at(Harness& h, uint32_t frame, int position) {
  h.run_until(
      [&] {
        return h.model.frame_valid() && h.model.frame() == frame && h.line_known && h.line_position == position;
      },
      3ll * kCoreCyclesPerFrame, "a line position of a later frame");
}

// Scrubber on at interval 5 until scrub_off, which tells the model of the walks in between
int64_t scrub_on(Harness& h) {
  h.write(kRegScrub, 1 | (5u << 16));
  return line_now(h);
}

void scrub_off(Harness& h, int64_t from, int walks) {
  h.write(kRegScrub, 5u << 16);
  h.run_core_cycles(16);
  h.model.scrub_walks(walks, from, line_now(h));
}

// Map frames in which an allocation must have no grant, with a granted map on either side
struct Suppression {
  int alloc = 0;
  uint32_t first = 0;
  uint32_t last = 0;
  std::string what;
};

// Request a ranging window for an ONU of port 0 and wait for its outcome, which must be ranged,
// then for a line position past the passes
RangingOutcome range_onu(Harness& h, int onu, const std::string& what) {
  const size_t before = h.model.ranging_outcomes.size();
  const uint64_t ranged_before = h.model.port[0].ranged;
  h.note("ranging window for ONU " + std::to_string(onu) + ", " + what);
  h.write(port_block(0) + kPregWindow, window_request(kWinRanging, onu, kRangingWindow, false));
  h.run_until([&] { return h.model.ranging_outcomes.size() > before; }, 6ll * kCoreCyclesPerFrame,
              "a ranging outcome");
  h.wait_line_position(kAfterPass);
  RangingOutcome outcome = h.model.ranging_outcomes.back();
  if (outcome.code != 0 || outcome.onu != onu || outcome.port != 0)
    h.fail(what + ": the model's ranging outcome is " + hex64(outcome.code) + " for port " +
           std::to_string(outcome.port) + " ONU " + std::to_string(outcome.onu) + ", expected ranged");
  uint64_t ranging = h.read(port_block(0) + kPregRanging);
  if (bits(ranging, 31, 0) != ranged_before + 1)
    h.fail(what + ": RANGING " + hex64(ranging) + " after " + std::to_string(ranged_before) +
           " windows ranged, expected one more");
  return outcome;
}

// Read an ONU entry that must answer OKAY with the model's value
void read_onu_entry(Harness& h, int onu, const std::string& what) {
  uint64_t value = h.read(onu_addr(0, onu));
  if (h.last_resp != kRespOkay || value != h.model.onu[0][onu].pack())
    h.fail(what + ": ONU entry " + std::to_string(onu) + " reads " + hex64(value) + " (resp " +
           std::to_string(h.last_resp) + "), model " + hex64(h.model.onu[0][onu].pack()));
}

}  // namespace

// Every path that meets a stored error: host reads and word-1 writes, the scrubber's correction,
// its UE and its cancelled write-back, the DBA's suppression, drift updates and the copy-back
static void test_table_stored(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.poll = 2;
  // Fixed grants alone, so that every map is the same and the last burst ends past the passes
  setup.fixed = 1050;
  setup.assured = 0;
  setup.nonassured = 0;
  setup.max = 0;
  setup.weight = 0;
  setup.be = false;
  setup.load = 0.9;
  // Boundaries past the tick's slack, because a lane may take the previous tick's enable at a
  // boundary within it, and port 0 is left out of one tick below
  setup.offset = 256;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  Grants grants;
  grants.attach(h);
  h.start_scheduler((1u << h.params.ports) - 1, 0);
  h.wait_frames(3);
  h.check_records();

  // Host reads and the scrubber on a stored single-bit error in the SLA shadow bank, which the
  // DBA never reads
  {
    const int a = 5;
    const uint32_t index = a;
    const int bank = shadow_bank(h, 0);
    const std::string what = "SLA shadow entry " + std::to_string(a);
    h.write(kRegScrub, 5u << 16);
    arm_stored(h, kTableSla, 3, index, bank, what);
    write_sla_entry(h, 0, a);
    check_pending(h, kTableSla, false, what + " written");
    h.read(sla_entry_addr(0, a, false));
    h.read(sla_entry_addr(0, a, false) + 8);
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStOf | kStMv | kStCe, kCodeSingleBit, "two host reads of " + what);
    clear_table_records(h);

    h.note("scrubber on for two frames over " + what);
    scrub_for(h, 2, 1);
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "scrubber correction of " + what);
    h.read(sla_entry_addr(0, a, false));
    h.read(sla_entry_addr(0, a, false) + 8);
    h.check_records();
    clear_table_records(h);

    // A word-1 write on a single-bit error corrects word 0 and writes fresh check bits
    const int b = 6;
    arm_stored(h, kTableSla, 3, b, bank, "SLA shadow entry " + std::to_string(b));
    write_sla_entry(h, 0, b);
    h.write(sla_addr(0, b) + 8, h.onus.allocs[0][b].sla.word1());
    h.read(sla_entry_addr(0, b, false));
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "word-1 write of a single-bit entry");
    clear_table_records(h);
  }

  // Scrubber write-backs against host writes to an ONU entry that no allocation names. A
  // scrubber read between the two writes finds the single-bit error; its write-back must then
  // never replace the second write.
  {
    const int u = h.params.onus - 1;
    const uint32_t index = u;
    h.note("scrubber on at interval 5 while ONU entry " + std::to_string(u) + " is written twice after each injection");
    h.write(record_reg(kRecOnu, kRregMisc1), index);
    h.write(record_reg(kRecOnu, kRregPfgcdn), 0);
    const int64_t from = line_now(h);
    h.write(kRegScrub, 1 | (5u << 16));
    int trials = 0, stale = 0;
    uint64_t hits = 0;
    while (trials < kCancelTrialsMax && hits < kCancelHitsWanted) {
      for (int k = 0; k < kCancelTrialsPerCheck; ++k, ++trials) {
        OnuEntry first, second;
        first.eqd = static_cast<uint32_t>(2 * trials) & kEqdMax;
        first.pre = 8;
        second = first;
        second.eqd = (first.eqd + 0x101) & kEqdMax;
        h.write(record_reg(kRecOnu, kRregPfgctl), 1 | (3 << 1));
        check_pending(h, kTableOnu, true, "ONU trial " + std::to_string(trials) + " armed");
        h.queue_write(onu_addr(0, u), first.pack());
        h.queue_write(onu_addr(0, u), second.pack());
        auto read = h.queue_read(onu_addr(0, u), false);
        h.drain_axi();
        if (read->resp != kRespOkay || static_cast<uint32_t>(read->result) != second.pack()) {
          stale++;
          h.fail("ONU trial " + std::to_string(trials) + ": entry reads " + hex64(read->result) + " (resp " +
                 std::to_string(read->resp) + ") after writes of " + hex64(first.pack()) + " then " +
                 hex64(second.pack()));
        }
      }
      hits = bits(h.read(record_reg(kRecOnu, kRregMisc0), false), 39, 32);
    }
    h.write(kRegScrub, 5u << 16);
    h.run_core_cycles(16);

    // Only scrubber CEs on this entry, as many as the counter shows
    uint64_t status = h.read(record_reg(kRecOnu, kRregStatus), false);
    uint64_t addr = h.read(record_reg(kRecOnu, kRregAddr), false);
    const uint64_t mask = kStAv | kStV | kStUe | kStOf | kStMv | kStCeMask | kStDe | kStCi;
    uint64_t want = hits == 0 ? 0 : (kStAv | kStV | kStMv | kStCe | (hits > 1 ? kStOf : 0));
    if ((status & mask) != want || (hits && (bits(status, 15, 8) != kCodeSingleBit || addr != index)))
      h.fail("ONU record STATUS " + hex64(status) + " ADDR " + hex64(addr) + " after " + std::to_string(hits) +
             " scrubber CEs, expected SINGLE_BIT at " + hex64(index));
    if (hits == 0)
      h.fail("no scrubber read fell between the two writes in " + std::to_string(trials) +
             " trials, so no write-back met a newer write");
    std::printf("RESULT table_stored cancel_trials %d scrubber_reads_between %llu stale_reads %d line %lld to %lld\n",
                trials, static_cast<unsigned long long>(hits), stale, static_cast<long long>(from),
                static_cast<long long>(line_now(h)));
    clear_table_records(h);
    h.check_records();
  }

  // A stored double-bit error in an ONU entry that carries traffic: host reads answer SLVERR, the
  // drift updates of bursts already mapped are dropped, the DBA suppresses every allocation of the
  // ONU, and the scrubber reports it and leaves it. The ONU is one whose bursts in this frame and
  // the next end late, so that its drift updates come after the pass has read the entry and after
  // the records are read.
  int k = -1;
  {
    h.wait_line_position(kAfterPass);
    const uint32_t frame = h.model.frame();
    auto late_end = [&](uint32_t f, int onu) {
      auto map = h.model.timeline[0].find(f);
      if (map == h.model.timeline[0].end()) return -1;
      for (size_t b = 0; b < map->second.bursts.size(); ++b)
        if (map->second.bursts[b].onu == onu) return map->second.burst_end(b);
      return -1;
    };
    for (int onu = 0; onu < setup.onus && k < 0; ++onu)
      if (late_end(frame, onu) >= kLastBurstEnd && late_end(frame + 1, onu) >= kLastBurstEnd) k = onu;
    if (k < 0) {
      h.fail("no ONU has its bursts of frames " + std::to_string(frame) + " and " + std::to_string(frame + 1) +
             " end after " + std::to_string(kLastBurstEnd) + ", so the drift updates cannot be told from the passes");
      k = 0;
    }
    const uint32_t index = k;
    const std::string what = "ONU entry " + std::to_string(k);
    const uint32_t stored_frame = h.model.frame();
    arm_stored(h, kTableOnu, 4, index, 0, what);
    h.write(onu_addr(0, k), h.model.onu[0][k].pack());
    check_pending(h, kTableOnu, false, what + " written");
    read_bad(h, onu_addr(0, k), "host read of " + what);
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStUe | kStMv, kCodeHostRead, "host read of " + what);
    clear_table_records(h);

    // The drift update of the burst of this frame and of the next, which the map built before the
    // error grants, are dropped, each ahead of the next pass's read
    for (int frame = 0; frame < 2; ++frame) {
      h.wait_frames(1);
      h.check_records();
      expect_flags(h, kRecOnu, kStAv | kStV | kStUe | kStMv | kStOf, kCodeRmwDropped,
                   "drift update and pass read of " + what);
      clear_table_records(h);
    }

    h.note("scrubber on for two frames over " + what);
    scrub_for(h, 2, 2);
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStUe | kStMv | kStOf, kCodeDoubleBit, "scrubber over " + what);
    clear_table_records(h);
    read_bad(h, onu_addr(0, k), "host read of " + what + " after the scrubber");
    h.check_records();
    clear_table_records(h);

    // Rewrite the entry outside the pass, and the ONU is granted again
    h.wait_line_position(32000);
    const uint32_t fixed_frame = h.model.frame();
    h.write(onu_addr(0, k), h.model.onu[0][k].pack());
    h.read(onu_addr(0, k));
    h.wait_frames(3);
    h.check_records();
    clear_table_records(h);

    int before = 0, during = 0, after = 0, owned = 0;
    for (int a = 0; a < setup.allocs; ++a) {
      if (h.onus.allocs[0][a].sla.onu % h.params.onus != static_cast<uint32_t>(k)) continue;
      owned++;
      before += grants.count_between(0, a, 0, stored_frame + 1);
      during += grants.count_between(0, a, stored_frame + 2, fixed_frame + 1);
      after += grants.count_between(0, a, fixed_frame + 2, fixed_frame + 3);
    }
    if (owned == 0 || before == 0 || during != 0 || after == 0)
      h.fail(what + ": " + std::to_string(owned) + " allocations granted " + std::to_string(before) +
             " times before the error, " + std::to_string(during) + " while it was stored and " +
             std::to_string(after) + " after the rewrite");
    std::printf("RESULT table_stored onu %d allocations %d grants_before %d during %d after %d\n", k, owned, before,
                during, after);
  }

  // A stored double-bit error in the SLA shadow: host read and word-1 write refused, then two
  // commits, whose copy-backs force the pattern into the other bank, and the allocation is
  // suppressed until the host rewrites the entry. The first commit's tick leaves the port out.
  {
    int a = 0;
    for (a = 0; a < setup.allocs; ++a)
      if (h.onus.allocs[0][a].sla.onu % h.params.onus != static_cast<uint32_t>(k) && h.onus.allocs[0][a].sla.enable)
        break;
    const uint32_t index = a;
    const std::string what = "SLA entry " + std::to_string(a);
    h.wait_line_position(32000);
    arm_stored(h, kTableSla, 4, index, shadow_bank(h, 0), what + " in the shadow bank");
    write_sla_entry(h, 0, a);
    check_pending(h, kTableSla, false, what + " written");
    read_bad(h, sla_entry_addr(0, a, false), "host read of shadow " + what);
    h.write(sla_addr(0, a) + 8, h.onus.allocs[0][a].sla.word1());
    if (h.last_resp != kRespSlverr) h.fail("word-1 write of a double-bit " + what + " answered " + std::to_string(h.last_resp));
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStUe | kStMv | kStOf, kCodeHostRead, "host access to shadow " + what);
    clear_table_records(h);

    // First commit, at a tick that leaves the port out so that no pass reads the entry: the bad
    // entry goes active and the copy-back's COPY_FORCED is the only error
    h.write(port_block(0) + kPregCtrl, 0);
    h.write(kRegCommit, 1);
    const uint32_t first_commit = h.model.frame() + 1;
    h.wait_frames(1);
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStUe | kStMv, kCodeCopyForced, "copy-back of " + what);
    clear_table_records(h);

    // The port back at the next tick, whose pass suppresses the allocation
    h.write(port_block(0) + kPregCtrl, 1);
    h.wait_frames(1);
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStUe | kStMv, kCodeDoubleBit, "pass read of active " + what);
    clear_table_records(h);
    read_bad(h, sla_entry_addr(0, a, true), "host read of active " + what);
    read_bad(h, sla_entry_addr(0, a, false), "host read of the forced shadow " + what);
    clear_table_records(h);

    // Second commit: the forced pattern goes active
    h.write(kRegCommit, 1);
    h.wait_frames(1);
    h.wait_line_position(32000);
    h.check_records();
    expect_flags(h, kRecSla, kStAv | kStV | kStUe | kStMv | kStOf, -1, "second commit over " + what);
    clear_table_records(h);
    read_bad(h, sla_entry_addr(0, a, true), "host read of active " + what + " after the second commit");
    clear_table_records(h);

    // Rewrite and commit: granted again
    write_sla_entry(h, 0, a);
    h.read(sla_entry_addr(0, a, false));
    h.write(kRegCommit, 1);
    const uint32_t fixed_commit = h.model.frame() + 1;
    h.wait_frames(3);
    h.read(sla_entry_addr(0, a, true));
    h.read(sla_entry_addr(0, a, false));
    h.check_records();
    clear_table_records(h);
    int before = grants.count_between(0, a, 0, first_commit);
    int during = grants.count_between(0, a, first_commit + 1, fixed_commit);
    int after = grants.count_between(0, a, fixed_commit + 1, fixed_commit + 2);
    if (before == 0 || during != 0 || after == 0)
      h.fail(what + ": granted " + std::to_string(before) + " times before the first commit, " +
             std::to_string(during) + " while active and bad, " + std::to_string(after) + " after the rewrite");
    std::printf("RESULT table_stored sla %d grants_before %d during %d after %d\n", a, before, during, after);
  }

  h.on_map = nullptr;
  h.finish_traffic();
  h.check_tables(0);
  h.check_records();
  std::printf("RESULT table_stored stored_writes %llu maps %llu packets %llu\n",
              static_cast<unsigned long long>(h.model.stored_writes_taken),
              static_cast<unsigned long long>(h.maps_compared), static_cast<unsigned long long>(h.packets_compared));
}

// Stored errors in the report and state tables from each writer to each reader, and ranging
// writes that meet a stored error in the ONU table
static void test_table_stored_dba(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.poll = 2;
  // Fixed grants alone, so that no allocation is short and a ranging window leaves every grant
  setup.fixed = 1050;
  setup.assured = 0;
  setup.nonassured = 0;
  setup.max = 0;
  setup.weight = 0;
  setup.be = false;
  setup.load = 0.9;
  // Boundaries past the tick's slack, because port 0 is left out of two ticks below
  setup.offset = 256;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);

  // An ONU of port 0 without allocations and out of service, which answers ranging windows
  const int ranged = setup.onus;
  {
    OnuState& onu = h.onus.onus[0][ranged];
    onu.active = false;
    onu.round_trip = kRangingRoundTrip;
    onu.answers_ranging = true;
    OnuEntry entry;
    entry.pre = onu.pre;
    entry.delim = onu.delim;
    h.queue_write(onu_addr(0, ranged), entry.pack());
  }
  h.queue_write(kRegEqdTarget, kEqdTargetFirst);
  Grants grants;
  grants.attach(h);
  h.start_scheduler((1u << h.params.ports) - 1, 0);
  h.wait_frames(3);
  h.check_records();

  // Allocations of port 0: three granted in every frame, and one that is never enabled, so that
  // only the passes write its report slots
  const int suppressed_alloc = 3;
  const int corrected_alloc = 12;
  const int state_alloc = 9;
  const int unused_alloc = setup.allocs + 8;
  std::vector<Suppression> suppressions;
  int cases = 0;

  // Kind 4 taken by ingest's write of a report: the pass that reads the slot records DOUBLE_BIT
  // and suppresses the allocation, then empties the slot
  {
    h.wait_line_position(kAfterPass);
    const uint32_t f = h.model.frame();
    const int a = suppressed_alloc;
    const int slot = (f + 1) & 1;
    const std::string what = "report slot " + std::to_string(slot) + " of allocation " + std::to_string(a);
    arm_stored(h, kTableReport, 4, a, slot, what + " before its report of frame " + std::to_string(f + 1));
    wait_at(h, f + 1, 1000);
    check_pending(h, kTableReport, true, what + " before its report");
    wait_at(h, f + 2, kAfterPass);
    check_pending(h, kTableReport, false, what + " after its report");
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStUe | kStMv, kCodeDoubleBit, "pass read of " + what);
    clear_table_records(h);
    h.read(report_slot_addr(0, a, slot));
    h.check_records();
    suppressions.push_back({a, f + 3, f + 3, what});
    cases++;
  }

  // Kind 3 taken by ingest's write of a report: the pass records SINGLE_BIT and takes the
  // corrected occupancy into the state entry
  {
    const uint32_t f = h.model.frame();
    const int a = corrected_alloc;
    const int slot = (f + 1) & 1;
    const std::string what = "report slot " + std::to_string(slot) + " of allocation " + std::to_string(a);
    arm_stored(h, kTableReport, 3, a, slot, what + " before its report of frame " + std::to_string(f + 1));

    // Keep the slot and the gap that pass f + 2 reads, which make the report fresh or not
    bool seen = false, gap = false;
    ReportSlot slot_read;
    h.before_passes = [&] {
      if (h.model.frame() != f + 2) return;
      seen = true;
      slot_read = h.model.slots[0][a][slot];
      gap = h.model.pass_gap(0);
    };
    wait_at(h, f + 2, kAfterPass);
    h.before_passes = nullptr;
    check_pending(h, kTableReport, false, what + " after its report");
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "pass read of " + what);
    clear_table_records(h);

    // Check that the report was fresh and that the state entry took its occupancy. An age of 0
    // alone does not show it, because a pass that owes no report keeps the age.
    const StateEntry& t = h.model.state[0][a];
    if (!seen)
      h.fail(what + ": no pass of frame " + std::to_string(f + 2) + " read the slot");
    else if (!slot_read.valid || slot_read.stamp != ((f + 1) & 0xFF) || gap)
      h.fail(what + ": pass " + std::to_string(f + 2) + " found no fresh report of frame " + std::to_string(f + 1) +
             " (valid " + std::to_string(slot_read.valid) + ", stamp " + std::to_string(slot_read.stamp) + ", gap " +
             std::to_string(gap) + "), so the state entry cannot show the corrected occupancy");
    else if (t.age != 0 || t.occ != slot_read.occupancy)
      h.fail(what + ": the model's pass did not take the fresh report (age " + std::to_string(t.age) + ", occupancy " +
             std::to_string(t.occ) + " against " + std::to_string(slot_read.occupancy) + " reported)");
    h.note("state entry of allocation " + std::to_string(a) + " read with occupancy " + std::to_string(t.occ) +
           " as reported");
    read_state(h, 0, a);
    h.read(report_slot_addr(0, a, slot));
    h.check_records();
    expect_flags(h, kRecReport, 0, -1, "reads after the pass emptied " + what);
    cases++;
  }

  // Kind 4 taken by a pass's clear of an unused allocation's slot: host reads answer SLVERR,
  // the scrubber records DOUBLE_BIT and leaves it, and the pass that reads it two frames later
  // records DOUBLE_BIT and empties it
  {
    const uint32_t f = h.model.frame();
    const int a = unused_alloc;
    const int slot = f & 1;
    const std::string what = "report slot " + std::to_string(slot) + " of unused allocation " + std::to_string(a);
    arm_stored(h, kTableReport, 4, a, slot, what + " before pass " + std::to_string(f + 1) + " empties it");
    wait_at(h, f + 1, kAfterPass);
    check_pending(h, kTableReport, false, what + " after pass " + std::to_string(f + 1));
    read_bad(h, report_slot_addr(0, a, slot), "host read of " + what);
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStUe | kStMv, kCodeHostRead, "host read of " + what);
    clear_table_records(h);

    h.note("scrubber on until frame " + std::to_string(f + 2) + " over " + what);
    const int64_t from = scrub_on(h);
    wait_at(h, f + 2, kScrubEnd);
    scrub_off(h, from, 2);
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStUe | kStMv | kStOf, kCodeDoubleBit, "scrubber over " + what);
    clear_table_records(h);
    read_bad(h, report_slot_addr(0, a, slot), "host read of " + what + " after the scrubber");
    h.check_records();
    clear_table_records(h);

    wait_at(h, f + 3, kAfterPass);
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStUe | kStMv, kCodeDoubleBit, "pass read of " + what);
    clear_table_records(h);
    h.read(report_slot_addr(0, a, slot));
    h.check_records();
    expect_flags(h, kRecReport, 0, -1, "host read of " + what + " after the pass emptied it");
    cases++;
  }

  // Kind 3 taken by a pass's clear: a host read returns the written zero with a CE, the
  // scrubber corrects it once, and later reads are clean
  {
    const uint32_t f = h.model.frame();
    const int a = unused_alloc;
    const int slot = f & 1;
    const std::string what = "report slot " + std::to_string(slot) + " of unused allocation " + std::to_string(a);
    arm_stored(h, kTableReport, 3, a, slot, what + " before pass " + std::to_string(f + 1) + " empties it");
    wait_at(h, f + 1, kAfterPass);
    check_pending(h, kTableReport, false, what + " after pass " + std::to_string(f + 1));
    h.read(report_slot_addr(0, a, slot));
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "host read of " + what);
    clear_table_records(h);

    h.note("scrubber on until frame " + std::to_string(f + 2) + " over " + what);
    const int64_t from = scrub_on(h);
    wait_at(h, f + 2, kScrubEnd);
    scrub_off(h, from, 2);
    h.check_records();
    expect_flags(h, kRecReport, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "scrubber correction of " + what);
    clear_table_records(h);
    h.read(report_slot_addr(0, a, slot));
    h.check_records();
    expect_flags(h, kRecReport, 0, -1, "host read of " + what + " after the scrubber");

    wait_at(h, f + 3, kAfterPass);
    h.check_records();
    expect_flags(h, kRecReport, 0, -1, "pass read of " + what + " after the scrubber");
    cases++;
  }

  // Kind 4 taken by a pass's state write-back: host reads of all four words answer SLVERR, the
  // scrubber records DOUBLE_BIT while port 0 is left out of one tick, and the next pass records
  // DOUBLE_BIT, suppresses the allocation and writes the entry as zero
  {
    const uint32_t f = h.model.frame();
    const int a = state_alloc;
    const std::string what = "state entry of allocation " + std::to_string(a);
    arm_stored(h, kTableState, 4, a, 0, what + " before pass " + std::to_string(f + 1) + " writes it");
    wait_at(h, f + 1, kAfterPass);
    check_pending(h, kTableState, false, what + " after pass " + std::to_string(f + 1));
    for (int word = 0; word < 4; ++word)
      read_bad(h, state_word_addr(0, a, word), "host read of word " + std::to_string(word) + " of " + what);
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStUe | kStMv | kStOf, kCodeHostRead, "host reads of " + what);
    clear_table_records(h);

    h.note("port 0 left out of tick " + std::to_string(f + 2) + " while the scrubber walks over " + what);
    h.write(port_block(0) + kPregCtrl, 0);
    const int64_t from = scrub_on(h);
    wait_at(h, f + 2, kAfterPass);
    h.write(port_block(0) + kPregCtrl, 1);
    wait_at(h, f + 2, kScrubEnd);
    scrub_off(h, from, 2);
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStUe | kStMv | kStOf, kCodeDoubleBit, "scrubber over " + what);
    clear_table_records(h);
    read_bad(h, state_word_addr(0, a, 0), "host read of word 0 of " + what + " after the scrubber");
    read_bad(h, state_addr(0, a, 2), "host read of word 2 of " + what + " after the scrubber");
    h.check_records();
    clear_table_records(h);

    wait_at(h, f + 3, kAfterPass);
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStUe | kStMv, kCodeDoubleBit, "pass read of " + what);
    clear_table_records(h);
    // Zero but for the stamp of the pass's map frame and unknown grants in the record
    StateEntry written;
    written.stamp = (f + 3 + 1 + h.model.lead()) & 0xFF;
    for (int i = 0; i < kRecordFrames; ++i) written.g[i] = kRecordUnknown;
    if (!(h.model.state[0][a] == written)) h.fail(what + ": the model's pass did not write it as zero with unknown grants");
    for (int word = 0; word < 4; ++word) h.read(state_word_addr(0, a, word));
    h.check_records();
    expect_flags(h, kRecState, 0, -1, "host reads of " + what + " after the pass wrote it");
    suppressions.push_back({a, f + 3, f + 4, what});
    cases++;
  }

  // Kind 3 taken by a pass's state write-back: host reads through both windows return the
  // corrected entry, and the next pass records SINGLE_BIT and grants from the corrected credit,
  // which the map shows
  {
    const uint32_t f = h.model.frame();
    const int a = state_alloc;
    const std::string what = "state entry of allocation " + std::to_string(a);
    arm_stored(h, kTableState, 3, a, 0, what + " before pass " + std::to_string(f + 1) + " writes it");
    wait_at(h, f + 1, kAfterPass);
    check_pending(h, kTableState, false, what + " after pass " + std::to_string(f + 1));
    h.note(what + " holds fixed credit " + std::to_string(h.model.state[0][a].fc) + " as written");
    h.read(state_word_addr(0, a, 0));
    h.read(state_addr(0, a, 2));
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStMv | kStCe | kStOf, kCodeSingleBit, "host reads of " + what);
    clear_table_records(h);

    wait_at(h, f + 2, kAfterPass);
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "pass read of " + what);
    clear_table_records(h);
    read_state(h, 0, a);
    h.check_records();
    expect_flags(h, kRecState, 0, -1, "host reads of " + what + " after the pass wrote it");
    cases++;
  }

  // Kind 3 taken by a pass's state write-back, corrected by the scrubber while port 0 is left out
  // of one tick: one CE, and clean reads after it
  {
    const uint32_t f = h.model.frame();
    const int a = state_alloc;
    const std::string what = "state entry of allocation " + std::to_string(a);
    arm_stored(h, kTableState, 3, a, 0, what + " before pass " + std::to_string(f + 1) + " writes it");
    wait_at(h, f + 1, kAfterPass);
    check_pending(h, kTableState, false, what + " after pass " + std::to_string(f + 1));

    h.note("port 0 left out of tick " + std::to_string(f + 2) + " while the scrubber walks over " + what);
    h.write(port_block(0) + kPregCtrl, 0);
    const int64_t from = scrub_on(h);
    wait_at(h, f + 2, kAfterPass);
    h.write(port_block(0) + kPregCtrl, 1);
    wait_at(h, f + 2, kScrubEnd);
    scrub_off(h, from, 2);
    h.check_records();
    expect_flags(h, kRecState, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "scrubber correction of " + what);
    clear_table_records(h);
    read_state(h, 0, a);
    h.check_records();
    expect_flags(h, kRecState, 0, -1, "host reads of " + what + " after the scrubber");

    wait_at(h, f + 3, kAfterPass);
    h.check_records();
    expect_flags(h, kRecState, 0, -1, "pass read of " + what + " after the scrubber");
    cases++;
  }

  // Ranging writes to the ONU entry of an ONU without allocations, which no drift update
  // touches. Kind 3 taken by the ranging write's write-back: a host read records SINGLE_BIT and
  // returns the ranged delay.
  const std::string ranged_what = "ONU entry " + std::to_string(ranged);
  {
    arm_stored(h, kTableOnu, 3, ranged, 0, ranged_what + " before a ranging window");
    RangingOutcome outcome = range_onu(h, ranged, "its write-back to take a single-bit error");
    check_pending(h, kTableOnu, false, ranged_what + " after its ranging write");
    if (h.model.onu[0][ranged].eqd != outcome.eqd)
      h.fail(ranged_what + ": the model holds delay " + std::to_string(h.model.onu[0][ranged].eqd) +
             " after ranging to " + std::to_string(outcome.eqd));
    read_onu_entry(h, ranged, "host read after the ranging write");
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "host read of " + ranged_what);
    clear_table_records(h);
    cases++;
  }

  // A second ranging write reads the single-bit entry: SINGLE_BIT, and the new delay is written
  // with fresh check bits
  {
    h.write(kRegEqdTarget, kEqdTargetSecond);
    RangingOutcome outcome = range_onu(h, ranged, "its read-modify-write to meet a single-bit error");
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStMv | kStCe, kCodeSingleBit, "ranging write over " + ranged_what);
    clear_table_records(h);
    if (h.model.onu[0][ranged].eqd != outcome.eqd || outcome.eqd != kEqdTargetSecond - kRangingRoundTrip)
      h.fail(ranged_what + ": the model holds delay " + std::to_string(h.model.onu[0][ranged].eqd) +
             " after ranging to " + std::to_string(outcome.eqd) + ", the round trip gives " +
             std::to_string(kEqdTargetSecond - kRangingRoundTrip));
    read_onu_entry(h, ranged, "host read after the second ranging write");
    h.check_records();
    expect_flags(h, kRecOnu, 0, -1, "host read of " + ranged_what + " after the second ranging write");
  }

  // Kind 4 taken by a host write: the ranging write is dropped with RMW_DROPPED, the window
  // still counts as ranged, and the entry stays bad until the host writes it again
  {
    arm_stored(h, kTableOnu, 4, ranged, 0, ranged_what + " before a host write");
    OnuEntry written = h.model.onu[0][ranged];
    written.eqd = kHostDelay;
    h.write(onu_addr(0, ranged), written.pack());
    check_pending(h, kTableOnu, false, ranged_what + " after the host write");
    read_bad(h, onu_addr(0, ranged), "host read of " + ranged_what);
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStUe | kStMv, kCodeHostRead, "host read of " + ranged_what);
    clear_table_records(h);

    range_onu(h, ranged, "its read-modify-write to meet a double-bit error");
    h.check_records();
    expect_flags(h, kRecOnu, kStAv | kStV | kStUe | kStMv, kCodeRmwDropped, "ranging write over " + ranged_what);
    clear_table_records(h);
    read_bad(h, onu_addr(0, ranged), "host read of " + ranged_what + " after the dropped ranging write");
    h.check_records();
    clear_table_records(h);

    h.write(onu_addr(0, ranged), written.pack());
    read_onu_entry(h, ranged, "host read after the host rewrote the entry");
    h.check_records();
    expect_flags(h, kRecOnu, 0, -1, "host read of " + ranged_what + " after the rewrite");
    cases++;
  }

  h.finish_traffic();
  h.check_tables(0);
  h.check_records();
  h.on_map = nullptr;

  // Each suppressed allocation has no grant in its maps, and a grant in the maps on either side
  for (const Suppression& s : suppressions) {
    int before = grants.count_between(0, s.alloc, s.first - 1, s.first - 1);
    int during = grants.count_between(0, s.alloc, s.first, s.last);
    int after = grants.count_between(0, s.alloc, s.last + 1, s.last + 1);
    std::printf("RESULT table_stored_dba allocation %d maps %u to %u: grants before %d during %d after %d\n", s.alloc,
                s.first, s.last, before, during, after);
    if (before != 1 || during != 0 || after != 1)
      h.fail(s.what + ": allocation " + std::to_string(s.alloc) + " granted " + std::to_string(before) +
             " times in map " + std::to_string(s.first - 1) + ", " + std::to_string(during) + " times in maps " +
             std::to_string(s.first) + " to " + std::to_string(s.last) + " and " + std::to_string(after) +
             " times in map " + std::to_string(s.last + 1) + ", expected 1, 0 and 1");
  }
  if (h.model.stored_writes_taken != static_cast<uint64_t>(cases))
    h.fail(std::to_string(h.model.stored_writes_taken) + " writes took a stored-error injection in the model, " +
           std::to_string(cases) + " cases expected one each");
  std::printf("RESULT table_stored_dba cases %d stored_writes %llu maps %llu packets %llu\n", cases,
              static_cast<unsigned long long>(h.model.stored_writes_taken),
              static_cast<unsigned long long>(h.maps_compared), static_cast<unsigned long long>(h.packets_compared));
}

void register_stored_tests(std::map<std::string, TestFunction>& tests) {
  tests["table_stored"] = test_table_stored;
  tests["table_stored_dba"] = test_table_stored_dba;
}

}  // namespace eld
