// Unit tests of the reference model

#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "eld_crc16.h"
#include "eld_model.h"

using namespace eld;

static int failures = 0;
static int checks = 0;

#define EXPECT_EQ(seen, expected, what)                                                       \
  do {                                                                                        \
    checks++;                                                                                 \
    unsigned long long s_ = static_cast<unsigned long long>(seen);                            \
    unsigned long long e_ = static_cast<unsigned long long>(expected);                        \
    if (s_ != e_) {                                                                           \
      failures++;                                                                             \
      std::printf("FAIL %s: seen 0x%llx expected 0x%llx\n", what, s_, e_);                    \
    }                                                                                         \
  } while (0)

// CRC against the published check value and a second implementation
static void test_crc() {
  std::printf("crc: check value and cross-check\n");
  const char* text = "123456789";
  EXPECT_EQ(crc16_bytes(reinterpret_cast<const uint8_t*>(text), 9), 0x29B1, "CRC of 123456789");
  EXPECT_EQ(crc16_bits(0, 0), 0xFFFF, "CRC of nothing");
  EXPECT_EQ(crc16_bits(1, 1), 0xFFFE, "CRC of a single 1 bit");
  EXPECT_EQ(crc16_bits(0, 1), 0xEFDF, "CRC of a single 0 bit");
  std::mt19937_64 rng(5);
  for (int i = 0; i < 20000; ++i) {
    uint64_t value = rng() & 0xFFFFFFFFFFFFull;
    uint8_t bytes[6];
    for (int b = 0; b < 6; ++b) bytes[b] = static_cast<uint8_t>(value >> (40 - 8 * b));
    if (crc16_bits(value, 48) != crc16_bytes(bytes, 6)) {
      failures++;
      std::printf("FAIL CRC forms differ for 0x%llx\n", static_cast<unsigned long long>(value));
      break;
    }
  }
  checks++;
  uint32_t w0, w1;
  make_report(0x1ABC, 0x123456, w0, w1);
  EXPECT_EQ(w0, 0x1ABC1234u, "report word 0");
  EXPECT_EQ(w1 >> 16, 0x5600u, "report word 1 upper half");
  uint8_t covered[6] = {0x1A, 0xBC, 0x12, 0x34, 0x56, 0x00};
  EXPECT_EQ(w1 & 0xFFFF, crc16_bytes(covered, 6), "report CRC");
}

static void write_sla(Model& m, int p, int a, const SlaEntry& s) {
  uint32_t addr = kTblSlaShadow + 16 * (1024 * p + a);
  m.write(addr, s.word0(), 0xFF, 0);
  m.write(addr + 8, s.word1(), 0xFF, 0);
}

static void write_onu(Model& m, int p, int o, int pre, int delim, uint32_t eqd) {
  OnuEntry e;
  e.pre = pre;
  e.delim = delim;
  e.eqd = eqd;
  e.active = true;
  m.write(kTblOnu + 8 * (256 * p + o), e.pack(), 0xFF, 0);
}

// Hand-worked DBA cases on one port of 64 allocations
static void test_dba_plain() {
  std::printf("dba: guaranteed grants, excess share and layout\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu(m, 0, 0, 8, 1, 100);
  write_onu(m, 0, 1, 4, 0, 200);
  SlaEntry a0;
  a0.fixed = 100;
  a0.onu = 0;
  a0.enable = true;
  SlaEntry a1;
  a1.assured = 200;
  a1.onu = 0;
  a1.enable = true;
  SlaEntry a2;
  a2.nonassured = 500;
  a2.weight = 1;
  a2.onu = 1;
  a2.enable = true;
  write_sla(m, 0, 0, a0);
  write_sla(m, 0, 1, a1);
  write_sla(m, 0, 2, a2);
  m.write(kPortBase + kPregCapacity, 1000, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);

  // Frame 0 has no reports: only the fixed grant of allocation 0
  m.frame_start(0, 0);
  m.run_passes(0);
  const MapFrame& map1 = m.timeline[0][1];
  EXPECT_EQ(map1.allocs.size(), 1, "frame 1 allocations");
  EXPECT_EQ(map1.bursts[0].start, 16, "frame 1 burst start");
  EXPECT_EQ(map1.allocs[0].start, 26, "frame 1 allocation start");
  EXPECT_EQ(map1.allocs[0].len, 100, "frame 1 allocation length");
  EXPECT_EQ(map1.end, 128, "frame 1 end cursor");
  EXPECT_EQ(m.state[0][1].ac, 200, "allocation 1 assured credit");
  EXPECT_EQ(m.state[0][1].since, 1, "allocation 1 passes since grant");
  EXPECT_EQ(m.state[0][0].gsince, 100, "allocation 0 granted since report");

  // Reports of frame 0 stamped 0 feed pass 1
  m.slots[0][1][0] = ReportSlot{300, 0, true};
  m.slots[0][2][0] = ReportSlot{1000, 0, true};
  m.frame_start(1, 1);
  m.run_passes(1);
  const MapFrame& map2 = m.timeline[0][2];
  EXPECT_EQ(map2.allocs.size(), 3, "frame 2 allocations");
  EXPECT_EQ(map2.allocs[0].len, 100, "frame 2 allocation 0");
  EXPECT_EQ(map2.allocs[1].start, 128, "frame 2 allocation 1 start");
  EXPECT_EQ(map2.allocs[1].len, 300, "frame 2 allocation 1");
  EXPECT_EQ(map2.bursts.size(), 2, "frame 2 bursts");
  EXPECT_EQ(map2.bursts[1].start, 446, "frame 2 second burst");
  EXPECT_EQ(map2.allocs[2].start, 451, "frame 2 allocation 2 start");
  EXPECT_EQ(map2.allocs[2].len, 500, "frame 2 allocation 2 excess");
  EXPECT_EQ(map2.end, 953, "frame 2 end cursor");
  EXPECT_EQ(m.state[0][1].ac, 100, "allocation 1 assured credit left");
  EXPECT_EQ(m.state[0][1].gsince, 300, "allocation 1 granted since report");
  EXPECT_EQ(m.slots[0][1][0].valid, 0, "consumed slot emptied");

  std::vector<uint64_t> d = map2.descriptors();
  EXPECT_EQ(d.size(), 8, "frame 2 descriptor count");
  EXPECT_EQ(d[0], (1ull << 60) | (0ull << 54) | 2, "header");
  EXPECT_EQ(d[1], (3ull << 60) | (16ull << 36) | (8ull << 30) | (1ull << 28) | 100, "burst");
  EXPECT_EQ(d[2], (4ull << 60) | (0ull << 48) | (26ull << 32) | 100, "allocation");
  EXPECT_EQ(d[6], (2ull << 60) | (38784ull << 32) | 96, "quiet window");
  EXPECT_EQ(d[7], (0xFull << 60) | (3ull << 48) | (2ull << 32) | 953, "trailer");
}

// Partial grants, deferral and rotation
static void test_dba_rotation() {
  std::printf("dba: partial grants and rotation\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu(m, 0, 0, 8, 1, 0);
  write_onu(m, 0, 1, 4, 0, 0);
  SlaEntry a0;
  a0.fixed = 100;
  a0.onu = 0;
  a0.enable = true;
  SlaEntry a1;
  a1.fixed = 80;
  a1.onu = 1;
  a1.enable = true;
  write_sla(m, 0, 0, a0);
  write_sla(m, 0, 1, a1);
  m.write(kPortBase + kPregCapacity, 200, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);

  m.frame_start(0, 0);
  m.run_passes(0);
  const MapFrame& map1 = m.timeline[0][1];
  EXPECT_EQ(map1.allocs.size(), 2, "frame 1 allocations");
  EXPECT_EQ(map1.allocs[1].len, 49, "partial grant");
  EXPECT_EQ(map1.allocs[1].start, 149, "partial grant start");
  EXPECT_EQ(map1.end, 200, "frame 1 fills capacity");
  EXPECT_EQ(m.state[0][1].fc, 31, "deferred fixed credit");
  EXPECT_EQ(m.port[0].rotation, 1, "rotation to the short run");

  m.frame_start(1, 1);
  m.run_passes(1);
  const MapFrame& map2 = m.timeline[0][2];
  EXPECT_EQ(map2.allocs.size(), 2, "frame 2 allocations");
  EXPECT_EQ(map2.allocs[0].alloc, 1, "frame 2 starts at allocation 1");
  EXPECT_EQ(map2.allocs[0].len, 111, "credit carried");
  EXPECT_EQ(map2.allocs[1].alloc, 0, "allocation 0 after the wrap");
  EXPECT_EQ(map2.allocs[1].start, 160, "allocation 0 start");
  EXPECT_EQ(map2.allocs[1].len, 38, "allocation 0 partial");
  EXPECT_EQ(m.port[0].rotation, 2, "rotation to the start of the wrapped run");
}

// Record rules: W1C ignore, overflow, CE counter
static void test_records() {
  std::printf("records: recording, replacement, clearing, counter\n");
  Record r;
  r.reset(true);
  ErrorEvent ce;
  ce.severity = kSevCe;
  ce.code = kCodeRptCrc;
  ce.addr = 5;
  r.record(ce);
  uint64_t seen = r.status;
  EXPECT_EQ(seen, kStV | kStAv | kStMv | kStCe | (1ull << 20) | (0x02 << 8) | 1, "first CE, UET 0b01 without a UE");
  ErrorEvent ue;
  ue.severity = kSevUe;
  ue.code = kCodeBufOverflow;
  ue.covered = true;
  ue.addr = 9;
  r.record(ue);
  EXPECT_EQ(r.status & kStOf, kStOf, "overflow set");
  EXPECT_EQ(bits(r.status, 15, 8), 0x30, "UE replaces the syndrome");
  EXPECT_EQ(r.addr, 9, "UE address");
  EXPECT_EQ(bits(r.status, 21, 20), 1, "UET kept by a covered UE");
  ErrorEvent dropped = ue;
  dropped.code = kCodeAllocDropped;
  dropped.covered = false;
  r.record(dropped);
  EXPECT_EQ(bits(r.status, 21, 20), 0, "UET cleared by an uncovered UE");
  EXPECT_EQ(bits(r.status, 15, 8), 0x30, "first UE held");
  r.write_status(seen);
  EXPECT_EQ(r.status & kStV, kStV, "stale write-back ignored");

  // Order of recording: lane errors by position, a report error against them, units apart
  Syndrome lane{kSevCe, kCodeLate, kSerrPort, 0, true, 1000, 1000, kUnitLane, 2, 0};
  Syndrome report{kSevCe, kCodeRptCrc, kSerrPort, 0, true, 1010, 1010, kUnitIngest, 0, 1};
  EXPECT_EQ(recorded_before(lane, report), 1, "lane error before a later handover");
  report.time = 990;
  EXPECT_EQ(recorded_before(report, lane) || recorded_before(lane, report), 0, "free within 16 words");
  report.time = 980;
  EXPECT_EQ(recorded_before(report, lane), 1, "report 20 words ahead comes first");
  Syndrome table_a{kSevUe, kCodeDoubleBit, kSerrSla, 0, true, 0, 0, kUnitTable, 10, 0};
  Syndrome table_b = table_a;
  table_b.order = 14;
  EXPECT_EQ(recorded_before(table_a, table_b), 0, "table reads 4 apart are free");
  table_b.order = 15;
  EXPECT_EQ(recorded_before(table_a, table_b), 1, "table reads 5 apart are ordered");
  r.write_status(r.status);
  EXPECT_EQ(r.status, 0, "write-back of the current value clears");
  for (int i = 0; i < 255; ++i) r.record(ce);
  EXPECT_EQ(bits(r.misc0, 39, 32), 0, "CE counter wrapped");
  EXPECT_EQ(bits(r.misc0, 47, 47), 1, "OFO set");
  r.ctlr = 0;
  r.record(ce);
  EXPECT_EQ(bits(r.misc0, 39, 32), 1, "CE counted with ED clear");
}

// Supervision of one hand-built frame
static void test_supervisor() {
  std::printf("supervisor: classes, ingest and payload\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  MapFrame map;
  map.port = 0;
  map.frame = 7;
  map.quiet_start = 38784;
  map.quiet_len = 96;
  for (int b = 0; b < 3; ++b) {
    MapBurst burst;
    burst.onu = b;
    burst.start = 16 + b * 100;
    burst.pre = 4;
    burst.delim = 1;
    burst.first_alloc = b;
    burst.num_allocs = 1;
    map.bursts.push_back(burst);
    MapAlloc alloc;
    alloc.alloc = b;
    alloc.onu = b;
    alloc.start = burst.start + 6;
    alloc.len = 20;
    map.allocs.push_back(alloc);
  }
  m.timeline[0][7] = map;
  std::vector<PhySample> s(kFrameWords);
  int shifts[3] = {0, -4, 0};
  for (int b = 0; b < 3; ++b) {
    int d = shifts[b];
    int x = map.bursts[b].delimiter_pos();
    int end = map.burst_end(b);
    for (int q = map.bursts[b].start; q < end + 2; ++q) s[q + d].signal = true;
    s[x + d].delim = true;
    uint32_t w0, w1;
    make_report(b, 1000 + b, w0, w1);
    if (b == 2) w1 ^= 1;
    for (int q = x + 1; q < end; ++q) {
      s[q + d].valid = true;
      s[q + d].data = q;
    }
    s[map.allocs[b].start + d].data = w0;
    s[map.allocs[b].start + 1 + d].data = w1;
    s[x + 1 + d].fec_valid = true;
  }
  m.supervise(0, 7, s, 0);
  EXPECT_EQ(m.outcomes.size(), 3, "three outcomes");
  EXPECT_EQ(m.outcomes[0].cls, kOnTime, "burst 0 on time");
  EXPECT_EQ(m.outcomes[1].cls, kEarly, "burst 1 early");
  EXPECT_EQ(m.outcomes[1].offset, -4, "burst 1 offset");
  EXPECT_EQ(m.slots[0][0][1].valid, 1, "report 0 written to parity 1");
  EXPECT_EQ(m.slots[0][0][1].occupancy, 1000, "report 0 occupancy");
  EXPECT_EQ(m.slots[0][0][1].stamp, 7, "report 0 stamp");
  EXPECT_EQ(m.slots[0][2][1].valid, 0, "bad CRC discarded");
  EXPECT_EQ(m.port[0].reports_discarded, 1, "one report discarded");
  EXPECT_EQ(m.expected_beats[0].size(), 9, "three beats per packet");
  EXPECT_EQ(m.expected_beats[0][2].keep, 0xFFFF, "last beat of four words");
  EXPECT_EQ(m.expected_beats[0][2].last, 1, "tlast on the third beat");
  EXPECT_EQ(bits(m.records.view(0).misc1, 31, 24), 1, "early counted");
  EXPECT_EQ(m.eqd_history[0][1].corrections.size(), 1, "drift sample for the early burst");
}

// One burst of ONU 0 holding the given allocations, each with its report and 20 payload words
static MapFrame report_frame(uint32_t frame, const std::vector<int>& allocs, int start) {
  MapFrame map;
  map.port = 0;
  map.frame = frame;
  map.quiet_start = 38784;
  map.quiet_len = 96;
  MapBurst burst;
  burst.onu = 0;
  burst.start = start;
  burst.pre = 4;
  burst.delim = 1;
  burst.first_alloc = 0;
  burst.num_allocs = static_cast<int>(allocs.size());
  map.bursts.push_back(burst);
  int cursor = burst.delimiter_pos() + 1;
  for (int a : allocs) {
    MapAlloc alloc;
    alloc.alloc = a;
    alloc.onu = 0;
    alloc.start = cursor;
    alloc.len = 20;
    map.allocs.push_back(alloc);
    cursor += 22;
  }
  map.end = cursor;
  return map;
}

// Samples of every burst of a map, shifted by offset, with a good report per allocation
static std::vector<PhySample> burst_samples(const MapFrame& map, int offset, uint32_t occupancy) {
  std::vector<PhySample> s(kFrameWords);
  for (size_t b = 0; b < map.bursts.size(); ++b) {
    const MapBurst& burst = map.bursts[b];
    int x = burst.delimiter_pos();
    int end = map.burst_end(b);
    for (int q = burst.start; q < end + 2; ++q) s[q + offset].signal = true;
    s[x + offset].delim = true;
    for (int q = x + 1; q < end; ++q) {
      s[q + offset].valid = true;
      s[q + offset].data = q;
    }
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& alloc = map.allocs[burst.first_alloc + i];
      uint32_t w0, w1;
      make_report(alloc.alloc, occupancy + alloc.alloc, w0, w1);
      s[alloc.start + offset].data = w0;
      s[alloc.start + 1 + offset].data = w1;
    }
  }
  return s;
}

static int count_code(const Model& m, int code) {
  int n = 0;
  for (const ErrorEvent& event : m.event_log) n += event.code == code;
  return n;
}

// Pass F empties every slot of parity (F - 1) mod 2 that it reads, whatever it holds. A report
// of frame F + 1 can reach those slots only through a reset-started frame, whose reports ingest
// discards, so here one is written ahead of the pass in the first model and after it in the second.
static void test_slot_clear() {
  std::printf("report slots: pass F empties every slot it reads\n");
  BuildParams params{1, 32, 64};
  const uint32_t frame = 5;
  const int parity = (frame - 1) & 1;
  Model models[2] = {Model(params), Model(params)};
  for (Model& m : models) {
    m.set_init_done(true);
    write_onu(m, 0, 0, 8, 1, 100);
    for (int a = 0; a < 6; ++a) {
      SlaEntry s;
      s.fixed = 20;
      s.assured = 400;
      s.onu = 0;
      s.enable = true;
      write_sla(m, 0, a, s);
    }
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    m.write(kRegCommit, 1, 0xFF, 0);
    m.write(kRegCtrl, 1 | (1u << 1), 0xFF, 0);
    for (uint32_t f = 0; f < frame; ++f) {
      m.frame_start(f * kFrameWords, f * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
    }

    // Reports of frame F - 1 and older, and a stale slot that only shares the parity
    m.slots[0][0][parity] = ReportSlot{300, frame - 1, true};
    m.slots[0][1][parity] = ReportSlot{310, frame - 3, true};
    m.slots[0][4][parity] = ReportSlot{320, frame + 1, false};
    m.slots[0][5][parity] = ReportSlot{330, frame + 3, true};
  }

  // Frame F + 1's reports of allocations 2 and 3, ahead of pass F in the first model only
  MapFrame next = report_frame(frame + 1, {2, 3}, 40);
  std::vector<PhySample> samples = burst_samples(next, 0, 700);
  models[0].timeline[0][frame + 1] = next;
  models[0].supervise(0, frame + 1, samples, (frame + 1) * kFrameWords);
  EXPECT_EQ(models[0].slots[0][2][parity].stamp, frame + 1, "frame F + 1 report written before the pass");
  for (Model& m : models) {
    m.frame_start(frame * kFrameWords, frame * kCoreCyclesPerFrame);
    m.run_passes(frame * kFrameWords);
  }
  models[1].timeline[0][frame + 1] = next;
  models[1].supervise(0, frame + 1, samples, (frame + 1) * kFrameWords);

  for (int order = 0; order < 2; ++order) {
    const Model& m = models[order];
    const std::string when = order == 0 ? " (written before the clear)" : " (written after the clear)";
    EXPECT_EQ(m.state[0][0].occ, 300, ("frame F - 1 report read by pass F" + when).c_str());
    EXPECT_EQ(m.slots[0][0][parity].valid, 0, ("frame F - 1 report emptied" + when).c_str());
    EXPECT_EQ(m.slots[0][1][parity].valid, 0, ("frame F - 3 report emptied" + when).c_str());
    EXPECT_EQ(m.slots[0][4][parity].pack(), 0, ("invalid slot stamped F + 1 emptied" + when).c_str());
    EXPECT_EQ(m.slots[0][5][parity].valid, 0, ("frame F + 3 stamp emptied" + when).c_str());
    for (int a = 2; a < 4; ++a)
      EXPECT_EQ(m.slots[0][a][parity].valid, order, ("frame F + 1 report emptied only by a pass after it" + when).c_str());
  }

  // Pass F + 2 takes a frame F + 1 report as fresh only where it came after pass F
  for (Model& m : models)
    for (uint32_t f = frame + 1; f <= frame + 2; ++f) {
      m.frame_start(f * kFrameWords, f * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
    }
  for (int order = 0; order < 2; ++order)
    for (int a = 2; a < 4; ++a) {
      EXPECT_EQ(models[order].state[0][a].age == 0, order == 1, "frame F + 1 report fresh in pass F + 2");
      EXPECT_EQ(models[order].slots[0][a][parity].valid, 0, "slot emptied by pass F + 2");
    }
}

// An injected read error on a slot is recorded, and the pass empties the slot either way
static void test_slot_clear_injected() {
  std::printf("report slots: an injected read error on a slot that the pass empties\n");
  BuildParams params{1, 32, 64};
  const uint32_t frame = 3;
  const int parity = (frame - 1) & 1;
  for (int kind = 1; kind <= 2; ++kind) {
    Model m(params);
    m.set_init_done(true);
    write_onu(m, 0, 0, 8, 1, 100);
    SlaEntry s;
    s.fixed = 20;
    s.onu = 0;
    s.enable = true;
    for (int a = 0; a < 2; ++a) write_sla(m, 0, a, s);
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    m.write(kRegCommit, 1, 0xFF, 0);
    m.write(kRegCtrl, 1 | (1u << 1), 0xFF, 0);
    for (uint32_t f = 0; f < frame; ++f) {
      m.frame_start(f * kFrameWords, f * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
    }
    m.slots[0][0][parity] = ReportSlot{500, frame + 1, true};
    m.slots[0][1][parity] = ReportSlot{510, frame + 1, true};
    m.table_injection[1].kind = kind;
    m.table_injection[1].at = 0;
    m.frame_start(frame * kFrameWords, frame * kCoreCyclesPerFrame);
    m.run_passes(frame * kFrameWords);
    const std::string what = kind == 1 ? "corrected read" : "uncorrectable read";
    EXPECT_EQ(count_code(m, kind == 1 ? kCodeSingleBit : kCodeDoubleBit), 1, (what + " recorded").c_str());
    EXPECT_EQ(m.slots[0][0][parity].valid, 0, (what + ": slot emptied").c_str());
    EXPECT_EQ(m.slots[0][1][parity].valid, 0, (what + ": next slot emptied").c_str());
  }
}

// A port disabled for a run of ticks, with a report in each parity stamped for the first pass
// after it, and a report of frame F + 1 beside it. The pass after the run finds its parity unread
// when the last pass that read that parity lies 254 or more frames back.
static void test_slot_gap() {
  std::printf("report slots: no report is fresh after 254 frames without a pass of its parity\n");
  BuildParams params{1, 32, 64};
  const uint32_t last_pass = 9;
  for (uint32_t skipped = 249; skipped <= 258; ++skipped) {
    Model m(params);
    m.set_init_done(true);
    write_onu(m, 0, 0, 8, 1, 100);
    SlaEntry s;
    s.fixed = 20;
    s.assured = 400;
    s.onu = 0;
    s.enable = true;
    for (int a = 0; a < 4; ++a) write_sla(m, 0, a, s);
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    m.write(kRegCommit, 1, 0xFF, 0);
    m.write(kRegCtrl, 1, 0xFF, 0);

    // Passes 0 to 9, then ticks without a pass for the port
    std::vector<uint32_t> passes;
    const uint32_t first = last_pass + 1 + skipped;
    for (uint32_t f = 0; f < first; ++f) {
      if (f == last_pass + 1) m.write(kPortBase + kPregCtrl, 0, 0xFF, 0);
      m.frame_start(f * kFrameWords, f * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
      if (f <= last_pass) passes.push_back(f);
    }
    EXPECT_EQ(m.unread_frames(0, 0), std::min<uint32_t>(first - 1 - last_pass + (last_pass & 1 ? 0 : 1), 254),
              "unread count of parity 0");
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);

    // Reports for passes first and first + 1, and one of frame first + 1 that pass first empties
    m.slots[0][0][(first - 1) & 1] = ReportSlot{3000, (first - 1) & 0xFF, true};
    m.slots[0][1][first & 1] = ReportSlot{3100, first & 0xFF, true};
    m.slots[0][2][(first - 1) & 1] = ReportSlot{3200, (first + 1) & 0xFF, true};

    // The same rule in frame numbers: the last pass that read the parity lies 254 frames back
    auto gap = [&](uint32_t f) {
      for (auto it = passes.rbegin(); it != passes.rend(); ++it)
        if ((*it & 1) == (f & 1)) return f - *it >= 254;
      return f >= 253;
    };
    const std::string what = std::to_string(skipped) + " ticks without a pass: ";
    m.frame_start(first * kFrameWords, first * kCoreCyclesPerFrame);
    m.run_passes(first * kFrameWords);
    EXPECT_EQ(m.pass_gap(0), gap(first), (what + "gap of the first pass").c_str());
    EXPECT_EQ(m.state[0][0].age == 0, !gap(first), (what + "report of frame F - 1 fresh in the first pass").c_str());
    EXPECT_EQ(m.slots[0][0][(first - 1) & 1].valid, 0, (what + "that report emptied").c_str());
    EXPECT_EQ(m.slots[0][2][(first - 1) & 1].valid, 0, (what + "frame F + 1 report emptied").c_str());
    passes.push_back(first);
    m.frame_start((first + 1) * kFrameWords, (first + 1) * kCoreCyclesPerFrame);
    m.run_passes((first + 1) * kFrameWords);
    EXPECT_EQ(m.pass_gap(0), gap(first + 1), (what + "gap of the second pass").c_str());
    EXPECT_EQ(m.state[0][1].age == 0, !gap(first + 1), (what + "report of frame F - 1 fresh in the second pass").c_str());
    EXPECT_EQ(m.state[0][1].occ, gap(first + 1) ? 0 : 3100, (what + "occupancy of the second pass").c_str());
    EXPECT_EQ(m.slots[0][1][first & 1].valid, 0, (what + "that report emptied").c_str());
    EXPECT_EQ(m.unread_frames(0, 0) + m.unread_frames(0, 1), 1, (what + "counts restarted by the passes").c_str());
  }
}

// Ingest discards the good reports of the frame that a line reset starts, and checks the bad ones
static void test_reset_started_reports() {
  std::printf("line reset: the frame that a reset starts writes no report\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.port[0].occ_max = 902;
  for (uint32_t f = 0; f < 4; ++f) m.frame_start(f * kFrameWords, f * kCoreCyclesPerFrame);
  m.line_reset(4 * kFrameWords - 100);
  m.line_reset(4 * kFrameWords - 50);
  m.frame_start(4 * kFrameWords, 4 * kCoreCyclesPerFrame);
  m.frame_start(5 * kFrameWords, 5 * kCoreCyclesPerFrame);
  EXPECT_EQ(m.reset_started(3), 0, "the frame that the reset ends");
  EXPECT_EQ(m.reset_started(4), 1, "the frame that two resets start");
  EXPECT_EQ(m.reset_started(5), 0, "the frame after it");
  for (uint32_t frame : {4u, 5u}) {
    MapFrame map = report_frame(frame, {0, 1, 2, 3}, 16);
    std::vector<PhySample> samples = burst_samples(map, 0, 900);
    samples[map.allocs[1].start + 1].data ^= 1;
    m.timeline[0][frame] = map;
    const uint64_t written = m.port[0].reports_written, discarded = m.port[0].reports_discarded;
    const int crc = count_code(m, kCodeRptCrc), clamp = count_code(m, kCodeRptClamp);
    m.supervise(0, frame, samples, frame * kFrameWords);
    const bool started = frame == 4;
    const std::string what = started ? "frame started by the reset: " : "next frame: ";
    EXPECT_EQ(m.port[0].reports_written - written, started ? 0 : 3, (what + "reports written").c_str());
    EXPECT_EQ(m.port[0].reports_discarded - discarded, started ? 4 : 1, (what + "reports discarded").c_str());
    EXPECT_EQ(count_code(m, kCodeRptCrc) - crc, 1, (what + "bad CRC recorded").c_str());
    EXPECT_EQ(count_code(m, kCodeRptClamp) - clamp, started ? 0 : 1, (what + "clamp of occupancy 903").c_str());
    EXPECT_EQ(m.slots[0][0][frame & 1].valid, !started, (what + "slot written").c_str());
  }
}

// A line reset that cuts a burst: reports only for the allocations whose first report word came
// before the cut, nothing for the bursts after it. The same words lost with the line up give
// every allocation its report and judge the later burst.
static void test_line_reset_cut() {
  std::printf("line reset: a cut burst reports only the allocations begun before the cut\n");
  BuildParams params{1, 32, 64};
  MapFrame map = report_frame(9, {0}, 16);
  MapFrame cut_burst = report_frame(9, {1, 2, 3, 4}, 200);
  MapFrame later = report_frame(9, {5}, 600);
  for (const MapFrame* part : {&cut_burst, &later}) {
    MapBurst burst = part->bursts[0];
    burst.onu = static_cast<int>(map.bursts.size());
    burst.first_alloc = static_cast<int>(map.allocs.size());
    map.bursts.push_back(burst);
    for (MapAlloc alloc : part->allocs) {
      alloc.onu = burst.onu;
      map.allocs.push_back(alloc);
    }
  }
  const int offset = -2;
  std::vector<PhySample> samples = burst_samples(map, offset, 900);
  const int second = map.allocs[2].start + offset;

  struct Case {
    const char* name;
    int lost_from;
    int cut;
    bool truncated;
    int written, discarded, truncated_reports, outcomes, missing;
    bool undecided;
  };
  const int third = map.allocs[3].start + offset;
  const Case cases[] = {
      {"cut between the report words of the second allocation", kFrameWords, second + 1, true, 2, 1, 1, 2, 0, true},
      {"cut at the first report word of the second allocation", kFrameWords, second, true, 2, 0, 0, 2, 0, true},
      {"cut in the delimiter search of the later burst", kFrameWords, map.bursts[2].delimiter_pos() + offset, false, 5,
       0, 0, 2, 0, true},
      {"cut in the gap before the later burst", kFrameWords, map.burst_end(1) + 50, false, 5, 0, 0, 2, 0, false},
      {"same words lost with the line up", second + 1, kFrameWords, true, 3, 3, 3, 3, 0, false},
      {"burst ended with the line up, then cut in its walk", second, third + 1, true, 2, 2, 2, 2, 0, true},
  };
  for (const Case& c : cases) {
    Model m(params);
    m.timeline[0][9] = map;
    std::vector<PhySample> seen = samples;
    for (int q = c.lost_from; q < map.burst_end(1) + offset; ++q) seen[q].valid = false;
    m.line_reset_supervision = c.cut < kFrameWords;
    m.supervise(0, 9, seen, 0, c.cut);
    m.line_reset_supervision = false;
    std::string name = c.name;
    EXPECT_EQ(m.port[0].reports_written, c.written, (name + ": reports written").c_str());
    EXPECT_EQ(m.port[0].reports_discarded, c.discarded, (name + ": reports discarded").c_str());
    EXPECT_EQ(count_code(m, kCodeRptTrunc), c.truncated_reports, (name + ": RPT_TRUNC").c_str());
    EXPECT_EQ(m.outcomes.size(), c.outcomes, (name + ": bursts judged").c_str());
    EXPECT_EQ(count_code(m, kCodeMissing), c.missing, (name + ": MISSING").c_str());
    EXPECT_EQ(!m.undecided.empty(), c.undecided, (name + ": undecided for the words the reset may empty").c_str());
    if (m.outcomes.size() >= 2)
      EXPECT_EQ(m.outcomes[1].cls, c.truncated ? kTruncated : kOnTime, (name + ": class of the second burst").c_str());
    EXPECT_EQ(m.slots[0][1][1].valid, 1, (name + ": report before the cut written").c_str());
    for (int a = 2; a < 5; ++a)
      EXPECT_EQ(m.slots[0][a][1].valid, !c.truncated, (name + ": report of the second burst's later allocations").c_str());
    EXPECT_EQ(m.slots[0][5][1].valid, c.outcomes == 3, (name + ": later burst's report").c_str());
  }
}

// A line reset inside an allocation's payload: with the test settling cut packets, the model
// lists the packet with the words that the reset may empty, and leaves every other case undecided
static void test_cut_packet() {
  std::printf("line reset: a cut inside a payload lists the cut packet\n");
  BuildParams params{1, 32, 64};
  MapFrame map = report_frame(9, {1, 2, 3, 4}, 200);
  std::vector<PhySample> samples = burst_samples(map, 0, 900);
  const int payload = map.allocs[1].start + 2;
  struct Case {
    const char* name;
    bool settle;
    int cut;
    bool listed;
  };
  const Case cases[] = {
      {"ten words into the payload", true, payload + 10, true},
      {"ten words into the payload, not settled by the test", false, payload + 10, false},
      {"at the second report word", true, map.allocs[1].start + 3, false},
      {"three words into the payload", true, payload + 3, false},
      {"past the payload's last word", true, payload + 21, false},
  };
  for (const Case& c : cases) {
    Model m(params);
    m.timeline[0][9] = map;
    m.settle_cut_packets = c.settle;
    m.line_reset_supervision = true;
    m.supervise(0, 9, samples, 0, c.cut);
    m.line_reset_supervision = false;
    const std::string name = c.name;
    EXPECT_EQ(m.cut_packets.size(), c.listed ? 1 : 0, (name + ": cut packets listed").c_str());
    EXPECT_EQ(m.undecided.empty(), c.listed, (name + ": undecided").c_str());
    if (!c.listed || m.cut_packets.empty()) continue;
    const CutPacket& packet = m.cut_packets[0];
    EXPECT_EQ(packet.tid, 2, (name + ": cut allocation").c_str());
    EXPECT_EQ(packet.least, 6, (name + ": words before those the reset may empty").c_str());
    EXPECT_EQ(packet.words, 10, (name + ": words before the reset").c_str());
    EXPECT_EQ(m.port[0].reports_written, 2, (name + ": reports before the cut").c_str());
  }
}

// Place a window response with its delimiter at window position xr, over two frames
static void put_response(std::vector<PhySample>& own, std::vector<PhySample>& next, int xr,
                         const std::vector<uint32_t>& words) {
  auto at = [&](int q) -> PhySample& { return q < kFrameWords ? own[q] : next[q - kFrameWords]; };
  for (int q = xr - 17; q <= xr + static_cast<int>(words.size()) + 2; ++q) at(q).signal = true;
  at(xr - 17).burst_start = true;
  at(xr).delim = true;
  for (size_t k = 0; k < words.size(); ++k) {
    at(xr + 1 + static_cast<int>(k)).valid = true;
    at(xr + 1 + static_cast<int>(k)).data = words[k];
  }
}

static std::vector<uint32_t> discovery_words(uint64_t serial) {
  return {static_cast<uint32_t>(serial >> 32), static_cast<uint32_t>(serial), discovery_crc(serial, 0)};
}

static std::vector<uint32_t> ranging_words(int onu) {
  return {static_cast<uint32_t>(onu), ranging_crc(static_cast<uint32_t>(onu), 0)};
}

// Windows longer than a frame, their responses and the ranging outcomes
static void test_windows() {
  std::printf("windows: remainder layout, pending request, discovery and ranging outcomes\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu(m, 0, 0, 8, 1, 100);
  write_onu(m, 0, 3, 8, 1, 555);
  SlaEntry a0;
  a0.fixed = 100;
  a0.onu = 0;
  a0.enable = true;
  write_sla(m, 0, 0, a0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.write(kRegEqdTarget, 100000, 0xFF, 0);

  // Frame 1: a discovery window of 50,000 words leaves no budget
  m.write(kPortBase + kPregWindow, 1 | (50000u << 16), 0xFF, 0);
  m.frame_start(0, 0);
  m.run_passes(0);
  MapFrame own = m.expected_maps[0].at(1);
  EXPECT_EQ(own.window_len, 50000, "own window length");
  EXPECT_EQ(own.window_continued, 0, "own window not continued");
  EXPECT_EQ(own.allocs.size(), 0, "no grant beside a whole-frame window");
  EXPECT_EQ(own.end, kFrameWords, "end cursor at the frame end");
  std::vector<uint64_t> words = own.descriptors();
  EXPECT_EQ(words[1], (2ull << 60) | (1ull << 58) | 50000, "own window descriptor");

  // Frame 2: the remainder, with the new ranging request left pending
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (300u << 16), 0xFF, 0);
  m.frame_start(1, 60000);
  m.run_passes(1);
  MapFrame rest = m.expected_maps[0].at(2);
  words = rest.descriptors();
  EXPECT_EQ(words[1], (2ull << 60) | (1ull << 58) | (1ull << 49) | (50000 - kFrameWords),
            "remainder descriptor");
  EXPECT_EQ(rest.bursts.size(), 1, "one burst after the remainder");
  EXPECT_EQ(rest.bursts[0].start, 50000 - kFrameWords + 16, "burst after the remainder and guard");
  EXPECT_EQ(bits(m.read(kPortBase + kPregWindow, 0).data, 1, 0), 2, "request pending during the remainder");

  // Discovery responses: inside the frame, across the boundary, and past the window end
  std::vector<PhySample> f1(kFrameWords), f2(kFrameWords);
  put_response(f1, f2, 100, discovery_words(0x1122334455667788ull));
  put_response(f1, f2, 38878, discovery_words(0xA5A5A5A5DEADBEEFull));
  put_response(f1, f2, 49998, discovery_words(0x0102030405060708ull));
  std::vector<uint32_t> bad = discovery_words(0x99);
  bad[2] ^= 4;
  put_response(f1, f2, 20000, bad);
  m.supervise(0, 1, f1, 0);
  EXPECT_EQ(m.discovery.size(), 1, "one response taken from the own frame");
  m.supervise(0, 2, f2, kFrameWords);
  EXPECT_EQ(m.discovery.size(), 2, "straddling response taken with the remainder");
  EXPECT_EQ(m.read(kRegDiscoverySn, 0).data, 0x1122334455667788ull, "head serial number");
  EXPECT_EQ(m.read(kRegDiscoveryInfo, 0).data, (1ull << 63) | (100ull << 32) | 1, "head entry");
  EXPECT_EQ(m.read(kRegDiscoverySn, 0).data, 0xA5A5A5A5DEADBEEFull, "second serial number");
  EXPECT_EQ(m.read(kRegDiscoveryInfo, 0).data, (1ull << 63) | (38878ull << 32) | 1, "second entry");
  EXPECT_EQ(m.read(kRegDiscoverySn, 0).data, 0, "serial number of the empty FIFO");
  EXPECT_EQ(m.read(kRegDiscoveryInfo, 0).data, 0, "empty FIFO");

  // Frame 3: the ranging window, answered with a bad CRC first
  m.frame_start(2, 120000);
  m.run_passes(2);
  EXPECT_EQ(m.expected_maps[0].at(3).window_kind, kWinRanging, "ranging window taken after the remainder");
  std::vector<PhySample> f3(kFrameWords), f4(kFrameWords);
  std::vector<uint32_t> ranging = ranging_words(3);
  ranging[1] ^= 1;
  put_response(f3, f4, 150, ranging);
  put_response(f3, f4, 250, ranging_words(3));
  m.records.write_status(0, m.records.view(0).status);
  m.supervise(0, 3, f3, 2 * kFrameWords);
  EXPECT_EQ(m.port[0].ranging_failed, 1, "bad CRC fails the window");
  EXPECT_EQ(m.onu[0][3].eqd, 555, "delay left unchanged");
  EXPECT_EQ(m.records.view(0).addr, (3ull << 48) | (150ull << 32) | 3, "RNG_CRC address");
  EXPECT_EQ(bits(m.records.view(0).status, 15, 8), kCodeRngCrc, "RNG_CRC code");

  // Frame 4: ranged across the boundary of a long window
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (65535u << 16), 0xFF, 0);
  m.frame_start(3, 180000);
  m.run_passes(3);
  m.frame_start(4, 240000);
  m.run_passes(4);
  std::vector<PhySample> f5(kFrameWords), f6(kFrameWords);
  put_response(f4, f5, 40017, ranging_words(3));
  m.supervise(0, 4, f4, 3 * kFrameWords);
  EXPECT_EQ(m.port[0].ranged, 0, "outcome waits for the remainder");
  m.supervise(0, 5, f5, 4 * kFrameWords);
  EXPECT_EQ(m.port[0].ranged, 1, "ranged across the boundary");
  EXPECT_EQ(m.onu[0][3].eqd, 100000 - 40000, "delay from the round trip");
  EXPECT_EQ(m.read(kPortBase + kPregRanging, 0).data, 1 | (1ull << 32), "RANGING counts");

  // Frame 6: no answer, and another ONU's answer in frame 7
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (1000u << 16), 0xFF, 0);
  m.frame_start(5, 300000);
  m.run_passes(5);
  m.records.write_status(0, m.records.view(0).status);
  std::vector<PhySample> empty(kFrameWords);
  m.supervise(0, 6, empty, 5 * kFrameWords);
  EXPECT_EQ(bits(m.records.view(0).status, 15, 8), kCodeRngNone, "RNG_NONE code");
  EXPECT_EQ(m.records.view(0).addr, (6ull << 48) | 3, "RNG_NONE address");
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (1000u << 16), 0xFF, 0);
  m.frame_start(6, 360000);
  m.run_passes(6);
  m.records.write_status(0, m.records.view(0).status);
  std::vector<PhySample> f7(kFrameWords);
  put_response(f7, f7, 600, ranging_words(4));
  m.supervise(0, 7, f7, 6 * kFrameWords);
  EXPECT_EQ(bits(m.records.view(0).status, 15, 8), kCodeRngOnu, "RNG_ONU code");
  EXPECT_EQ(m.records.view(0).addr, (7ull << 48) | (600ull << 32) | 3, "RNG_ONU address");
  EXPECT_EQ(m.port[0].ranging_failed, 3, "three failed windows");

  // Frame 8: a long window whose remainder no pass maps, answered across the boundary
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (60000u << 16), 0xFF, 0);
  m.frame_start(7, 420000);
  m.run_passes(7);
  m.write(kRegCtrl, 0, 0xFF, 0);
  m.frame_start(8, 480000);
  m.run_passes(8);
  EXPECT_EQ(m.expected_maps[0].count(9), 0, "no map without DBA_ENABLE");
  m.records.write_status(0, m.records.view(0).status);
  std::vector<PhySample> f8(kFrameWords), f9(kFrameWords);
  put_response(f8, f9, 38879, ranging_words(3));
  m.supervise(0, 8, f8, 7 * kFrameWords);
  m.supervise(0, 9, f9, 8 * kFrameWords);
  EXPECT_EQ(bits(m.records.view(0).status, 15, 8), kCodeRngCrc, "response cut by the own frame's end");
  EXPECT_EQ(m.records.view(0).addr, (8ull << 48) | (38879ull << 32) | 3, "RNG_CRC address at the end");
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.write(kPortBase + kPregWindow, 2 | (3u << 8) | (60000u << 16), 0xFF, 0);
  m.frame_start(9, 540000);
  m.run_passes(9);
  m.write(kRegCtrl, 0, 0xFF, 0);
  m.frame_start(10, 600000);
  m.records.write_status(0, m.records.view(0).status);
  std::vector<PhySample> f10(kFrameWords), f11(kFrameWords);
  put_response(f10, f11, 45000, ranging_words(3));
  m.supervise(0, 10, f10, 9 * kFrameWords);
  m.supervise(0, 11, f11, 10 * kFrameWords);
  EXPECT_EQ(bits(m.records.view(0).status, 15, 8), kCodeRngLost, "remainder lost");
  EXPECT_EQ(m.records.view(0).addr, (10ull << 48) | 3, "RNG_LOST address");
  EXPECT_EQ(m.port[0].ranging_failed, 5, "five failed windows");

  // A request shorter than a response places no window
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.write(kPortBase + kPregWindow, 1 | (20u << 16), 0xFF, 0);
  m.frame_start(11, 660000);
  m.run_passes(11);
  EXPECT_EQ(m.expected_maps[0].at(12).window_kind, 0, "no window below 21 words");
  EXPECT_EQ(m.read(kPortBase + kPregWindow, 0).data & 3, 0, "short request taken");
}

// Rogue marking where a window runs through the quiet window
static void test_window_rogue() {
  std::printf("windows: rogue marking in a quiet window that a window runs through\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.sup.rogue_count = 1;
  m.sup.filter = 10;
  EXPECT_EQ(m.sup.effective_filter(), 4 + 21, "effective filter of a short filter");
  EXPECT_EQ(m.quiet_interval(), 96, "quiet interval from QUIET");
  MapFrame map;
  map.port = 0;
  map.quiet_start = kFrameWords - 96;
  map.quiet_len = 96;
  map.window_kind = kWinDiscovery;
  map.window_len = 60000;
  for (uint32_t frame = 3; frame <= 4; ++frame) {
    map.frame = frame;
    m.timeline[0][frame] = map;
  }

  // A run of 60 words ending 10 words before the frame end marks nothing
  std::vector<PhySample> s(kFrameWords);
  for (int q = kFrameWords - 70; q < kFrameWords - 10; ++q) s[q].signal = true;
  m.supervise(0, 3, s, 0);
  EXPECT_EQ(m.records.view(0).status & kStCi, 0, "run inside the quiet window not marked");

  // A laser on through the frame end marks it at the quiet window's last position
  for (int q = kFrameWords - 70; q < kFrameWords; ++q) s[q].signal = true;
  m.supervise(0, 4, s, kFrameWords);
  EXPECT_EQ(m.records.view(0).status & kStCi, kStCi, "run to the frame end marked");
  EXPECT_EQ(m.records.view(0).addr, (4ull << 48) | (static_cast<uint64_t>(kFrameWords - 1) << 32),
            "marked at the last position");
}

// A port record holding EV_LOST fails the readback check, other codes and records do not
static void test_lost_event() {
  std::printf("records: EV_LOST in a port record\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  const uint64_t flags = kStV | kStUe | kStMv;
  const uint32_t port_status = kRecordBase + kRregStatus;
  const uint32_t table_status = kRecordBase + 8 * kRecordStride + kRregStatus;
  EXPECT_EQ(m.check_readback(port_status, flags | (kCodeEvLost << 8)).empty(), false, "EV_LOST in port record 0");
  EXPECT_EQ(m.check_readback(port_status, flags | (kCodeRngLost << 8)).empty(), true, "RNG_LOST in port record 0");
  EXPECT_EQ(m.check_readback(port_status, kCodeEvLost << 8).empty(), true, "EV_LOST code without V");
  EXPECT_EQ(m.check_readback(table_status, flags | (kCodeEvLost << 8)).empty(), true, "code 0x37 in a table record");
  EXPECT_EQ(m.check_readback(kRecordBase + kRregAddr, flags | (kCodeEvLost << 8)).empty(), true, "ADDR register");
}

// LOST_EVENTS: decode, exact zero, monotonic while losses are allowed, settled, and the balance
static void test_lost_events_register() {
  std::printf("registers: LOST_EVENTS\n");
  BuildParams params{2, 32, 64};
  Model m(params);
  const uint32_t lost0 = kPortBase + kPregLostEvents;
  const uint32_t lost1 = kPortBase + kPortStride + kPregLostEvents;
  const uint32_t port_status = kRecordBase + kRregStatus;
  const uint64_t ev_lost = kStV | kStUe | kStMv | (kCodeEvLost << 8);
  ReadResult r = m.read(lost0, 0);
  EXPECT_EQ(r.resp, kRespOkay, "LOST_EVENTS decodes");
  EXPECT_EQ(r.exact && r.data == 0, true, "LOST_EVENTS exactly 0 at reset");
  r = m.read(kPortBase + kPregOccMax25, 0);
  EXPECT_EQ(r.resp, kRespOkay, "OCC_MAX25 decodes at port offset 0x78");
  EXPECT_EQ(r.data, 0x3FFFFF, "OCC_MAX25 reset value");
  EXPECT_EQ(m.read(kPortBase + 2 * kPortStride + kPregLostEvents, 0).resp, kRespDecerr, "port 2 absent");
  EXPECT_EQ(m.write(lost0, ~0ull, 0xFF, 0), kRespOkay, "LOST_EVENTS write answers OKAY");
  EXPECT_EQ(m.write(kPortBase + kPregOccMax25, ~0ull, 0xFF, 0), kRespOkay, "write to OCC_MAX25");
  EXPECT_EQ(m.read(kPortBase + kPregOccMax25, 0).data, 0x3FFFFF, "OCC_MAX25 holds bits 21:0");
  EXPECT_EQ(m.read(kPortBase + 0x80 * 2 + kPregOccMax25, 0).resp, kRespDecerr, "OCC_MAX25 of port 2 absent");
  EXPECT_EQ(m.read(lost0, 0).data, 0, "LOST_EVENTS write ignored");
  EXPECT_EQ(m.check_readback(lost0, 1ull << 32).empty(), false, "LOST_EVENTS bits 63:32 set");

  // Allowed losses: any value that does not fall, EV_LOST in the record passes
  m.allow_event_loss(0);
  EXPECT_EQ(m.read(lost0, 0).exact, false, "LOST_EVENTS open while losses are allowed");
  EXPECT_EQ(m.read(lost1, 0).exact, true, "other port stays exact");
  EXPECT_EQ(m.check_readback(lost0, 5).empty(), true, "rise to 5");
  EXPECT_EQ(m.check_readback(lost0, 5).empty(), true, "stay at 5");
  EXPECT_EQ(m.check_readback(lost0, 4).empty(), false, "fall to 4");
  EXPECT_EQ(m.check_readback(lost0, 0xFFFFFFF0u).empty(), false, "fall by wrapping backwards");
  m.check_readback(lost0, 0xFFFFFFFEu);
  EXPECT_EQ(m.check_readback(lost0, 3).empty(), true, "wrap through zero");
  EXPECT_EQ(m.check_readback(port_status, ev_lost).empty(), true, "EV_LOST while losses are allowed");
  EXPECT_EQ(m.settle_event_loss(0).empty(), true, "settled after a read");
  r = m.read(lost0, 0);
  EXPECT_EQ(r.exact && r.data == 3, true, "settled count exact");
  EXPECT_EQ(m.check_readback(port_status, ev_lost).empty(), false, "EV_LOST after settling");
  EXPECT_EQ(m.settle_event_loss(1).empty(), false, "settle without a read");

  // Balance over an interval: lane CEs recorded or lost, each once
  Model b(params);
  for (int i = 0; i < 10; ++i) {
    ErrorEvent event;
    event.record = 0;
    event.code = kCodeFecCorrected;
    event.time = 100 + i;
    b.record_error(event);
  }
  uint64_t expected = 0;
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 10, 0, &expected).empty(), true, "all recorded");
  EXPECT_EQ(expected, 10, "lane CEs counted");
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 7, 3, nullptr).empty(), true, "three lost");
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 7, 2, nullptr).empty(), false, "one vanished");
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 8, 3, nullptr).empty(), false, "one counted twice");
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 0, 11, nullptr).empty(), false, "more lost than sent");
  EXPECT_EQ(b.check_loss_balance(0, 104, 200, 5, 0, nullptr).empty(), true, "interval start excluded");
  ErrorEvent rogue;
  rogue.record = 0;
  rogue.severity = kSevCi;
  rogue.code = kCodeRogue;
  rogue.time = 150;
  b.record_error(rogue);
  EXPECT_EQ(b.check_loss_balance(0, 99, 200, 10, 0, nullptr).empty(), false, "CI leaves the balance open");
}

// Stored errors: a host write takes an armed kind 3 or 4, host reads and word-1 writes meet them,
// a commit's copy-back forces a bad entry and a rewrite clears it
static void test_stored_errors() {
  std::printf("stored errors: host reads, word-1 writes, copy-back and rewrite\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  const uint32_t pfgctl = kRecordBase + kRecordStride * kRecSla + kRregPfgctl;
  const uint32_t misc1 = kRecordBase + kRecordStride * kRecSla + kRregMisc1;
  const uint32_t shadow = kTblSlaShadow + 16 * 3;
  SlaEntry s;
  s.fixed = 20;
  s.enable = true;
  auto write_entry = [&](int64_t time) {
    m.write(shadow, s.word0(), 0xFF, time);
    m.write(shadow + 8, s.word1(), 0xFF, time);
  };

  // Kind 3: the write takes it, reads correct it with a CE each
  m.write(misc1, 3 | (1ull << 16), 0xFF, 0);
  m.write(pfgctl, 1 | (3 << 1), 0xFF, 10);
  EXPECT_EQ(m.read(pfgctl, 11).data, 0x16, "PFGCTL shows PENDING at the countdown's zero");
  write_entry(50);
  EXPECT_EQ(m.table_injection[0].pending, false, "the whole write takes the injection");
  EXPECT_EQ(m.stored_error(0, 1, 3), kStoredSingle, "single-bit error stored in the shadow");
  ReadResult r = m.read(shadow, 100);
  EXPECT_EQ(r.resp, kRespOkay, "read of a single-bit entry answers OKAY");
  EXPECT_EQ(r.data, s.word0(), "read of a single-bit entry returns the written data");
  EXPECT_EQ(count_code(m, kCodeSingleBit), 1, "the read records a CE");

  // The scrubber corrects it once
  m.scrub_walks(2, 200, 300);
  EXPECT_EQ(count_code(m, kCodeSingleBit), 2, "the scrubber records one CE");
  EXPECT_EQ(m.stored_error(0, 1, 3), kStoredClean, "the scrubber writes the entry back");

  // Kind 4: SLVERR and zero data, word-1 write dropped
  m.write(pfgctl, 1 | (4 << 1), 0xFF, 400);
  write_entry(450);
  r = m.read(shadow, 500);
  EXPECT_EQ(r.resp, kRespSlverr, "read of a double-bit entry answers SLVERR");
  EXPECT_EQ(r.data, 0, "read of a double-bit entry returns zero");
  EXPECT_EQ(count_code(m, kCodeHostRead), 1, "the read records HOST_READ");
  EXPECT_EQ(m.write(shadow + 8, s.word1(), 0xFF, 510), kRespSlverr, "word-1 write of a double-bit entry");
  EXPECT_EQ(count_code(m, kCodeRmwDropped), 1, "the word-1 write records RMW_DROPPED");

  // A commit's copy-back forces the entry into the other bank
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 600);
  m.write(kRegCommit, 1, 0xFF, 600);
  m.write(kRegCtrl, 1, 0xFF, 600);
  m.set_init_done(true);
  m.frame_start(1000, 2000);
  EXPECT_EQ(count_code(m, kCodeCopyForced), 1, "copy-back records COPY_FORCED");
  EXPECT_EQ(m.stored_error(0, 0, 3), kStoredDouble, "the forced pattern is bad in the new shadow");
  m.run_passes(1000);
  EXPECT_EQ(count_code(m, kCodeDoubleBit), 1, "pass 1 records the bad active entry");

  // A whole rewrite clears the shadow
  write_entry(3000);
  EXPECT_EQ(m.stored_error(0, 0, 3), kStoredClean, "a whole rewrite clears the entry");
}

static void write_onu_rate(Model& m, int p, int o, int pre, int delim, uint32_t eqd, bool rate) {
  OnuEntry e;
  e.pre = pre;
  e.delim = delim;
  e.eqd = eqd;
  e.active = true;
  e.rate = rate;
  m.write(kTblOnu + 8 * (256 * p + o), e.pack(), 0xFF, 0);
}

// The DBA case above with ONU 0 at 25G: one report word per allocation, burst rate bit set
static void test_dba_25g() {
  std::printf("dba: 25G report cost, layout and descriptors\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu_rate(m, 0, 0, 8, 1, 100, true);
  write_onu(m, 0, 1, 4, 0, 200);
  EXPECT_EQ(m.read(kTblOnu, 0).data, (1u << 27) | (1u << 26) | (1u << 24) | (8u << 18) | 100,
            "ONU entry holds the rate in bit 27");
  SlaEntry a0;
  a0.fixed = 100;
  a0.onu = 0;
  a0.enable = true;
  SlaEntry a1;
  a1.assured = 200;
  a1.onu = 0;
  a1.enable = true;
  SlaEntry a2;
  a2.nonassured = 500;
  a2.weight = 1;
  a2.onu = 1;
  a2.enable = true;
  write_sla(m, 0, 0, a0);
  write_sla(m, 0, 1, a1);
  write_sla(m, 0, 2, a2);
  m.write(kPortBase + kPregCapacity, 1000, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);

  // Frame 1: guard 16, preamble 8 and delimiter 2 before 26, then 1 + 100 words
  m.frame_start(0, 0);
  m.run_passes(0);
  const MapFrame& map1 = m.timeline[0][1];
  EXPECT_EQ(map1.bursts.size(), 1, "25G frame 1 bursts");
  EXPECT_EQ(map1.bursts[0].rate, 1, "25G burst rate");
  EXPECT_EQ(map1.allocs[0].start, 26, "25G frame 1 allocation start");
  EXPECT_EQ(map1.end, 127, "25G frame 1 end cursor");
  EXPECT_EQ(map1.burst_end(0), 127, "25G burst end after one report word");

  // Frame 2: 100 + 300 in the 25G burst (27 + 1 words of overhead), 500 in the 10G burst (23)
  m.slots[0][1][0] = ReportSlot{300, 0, true};
  m.slots[0][2][0] = ReportSlot{1000, 0, true};
  m.frame_start(1, 1);
  m.run_passes(1);
  const MapFrame& map2 = m.timeline[0][2];
  EXPECT_EQ(map2.allocs.size(), 3, "25G frame 2 allocations");
  EXPECT_EQ(map2.allocs[1].start, 127, "25G frame 2 allocation 1 start");
  EXPECT_EQ(map2.allocs[1].len, 300, "25G frame 2 allocation 1");
  EXPECT_EQ(map2.bursts.size(), 2, "25G frame 2 bursts");
  EXPECT_EQ(map2.bursts[1].start, 444, "10G burst after the 25G burst");
  EXPECT_EQ(map2.bursts[1].rate, 0, "10G burst rate");
  EXPECT_EQ(map2.allocs[2].start, 449, "10G allocation start");
  EXPECT_EQ(map2.allocs[2].len, 500, "10G excess grant in full");
  EXPECT_EQ(map2.end, 951, "25G frame 2 end cursor");

  std::vector<uint64_t> d = map2.descriptors();
  EXPECT_EQ(d[1], (3ull << 60) | (16ull << 36) | (8ull << 30) | (1ull << 28) | (1ull << 27) | 100,
            "25G burst descriptor");
  EXPECT_EQ(d[4], (3ull << 60) | (1ull << 52) | (444ull << 36) | (4ull << 30) | 200, "10G burst descriptor");
  MapFrame parsed;
  std::string error;
  EXPECT_EQ(parse_map(d, parsed, error), true, "25G map parses");
  EXPECT_EQ(parsed.bursts[0].rate, 1, "parsed 25G burst rate");
  EXPECT_EQ(parsed.bursts[1].rate, 0, "parsed 10G burst rate");
  EXPECT_EQ(parsed.burst_end(0), 428, "parsed 25G burst end");

  // Capacity 951 leaves 48 for the excess grant: 523 words asked, 48 - 23 = 25 granted
  Model tight(params);
  tight.set_init_done(true);
  write_onu_rate(tight, 0, 0, 8, 1, 100, true);
  write_onu(tight, 0, 1, 4, 0, 200);
  write_sla(tight, 0, 0, a0);
  write_sla(tight, 0, 1, a1);
  write_sla(tight, 0, 2, a2);
  tight.write(kPortBase + kPregCapacity, 474, 0xFF, 0);
  tight.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  tight.write(kRegCommit, 1, 0xFF, 0);
  tight.write(kRegCtrl, 1, 0xFF, 0);
  tight.frame_start(0, 0);
  tight.run_passes(0);
  tight.slots[0][1][0] = ReportSlot{300, 0, true};
  tight.slots[0][2][0] = ReportSlot{1000, 0, true};
  tight.frame_start(1, 1);
  tight.run_passes(1);
  const MapFrame& cut = tight.timeline[0][2];
  EXPECT_EQ(cut.allocs.size(), 3, "partial excess placed");
  EXPECT_EQ(cut.allocs[2].len, 474 - 428 - 23, "excess cut to the budget after k = 2 and the overhead");
  EXPECT_EQ(cut.end, 474, "partial excess fills capacity");
}

// Pass 2 charges a 25G run's overhead once even when it is a single word (extra = k + 1 = 2)
static void test_dba_pass2_25g() {
  std::printf("dba: pass 2 charges a 25G burst once\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu_rate(m, 0, 0, 0, 0, 0, true);
  SlaEntry excess;
  excess.nonassured = 500;
  excess.weight = 1;
  excess.onu = 0;
  excess.enable = true;
  write_sla(m, 0, 0, excess);
  write_sla(m, 0, 1, excess);
  m.write(kPortBase + kPregBurst, 16u << 8 | 4u << 24, 0xFF, 0);
  m.write(kPortBase + kPregCapacity, 1003, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.frame_start(0, 0);
  m.run_passes(0);
  m.slots[0][0][0] = ReportSlot{1000, 0, true};
  m.slots[0][1][0] = ReportSlot{1000, 0, true};
  m.frame_start(1, 1);
  m.run_passes(1);

  // 1 + 500 + 1 after a burst overhead of 1 fill 1003 words
  const MapFrame& map = m.timeline[0][2];
  EXPECT_EQ(map.bursts.size(), 1, "one 25G burst");
  EXPECT_EQ(map.allocs.size(), 2, "two excess grants");
  if (map.allocs.size() == 2) {
    EXPECT_EQ(map.allocs[0].start, 1, "first grant after a one-word delimiter");
    EXPECT_EQ(map.allocs[0].len, 500, "first excess grant");
    EXPECT_EQ(map.allocs[1].start, 502, "second grant after one report word");
    EXPECT_EQ(map.allocs[1].len, 500, "second excess grant not charged the overhead again");
  }
  EXPECT_EQ(map.end, 1003, "grants fill capacity");
}

// Two runs of one ONU that read different rates open a burst each
static void test_dba_split_runs() {
  std::printf("dba: adjacent runs of one ONU merge only at equal rate\n");
  BuildParams params{1, 32, 64};
  for (int split = 0; split < 2; ++split) {
    Model m(params);
    m.set_init_done(true);
    write_onu(m, 0, 5, 8, 1, 300);
    write_onu(m, 0, 9, 4, 0, 0);
    SlaEntry first;
    first.fixed = 100;
    first.onu = 5;
    first.enable = true;
    SlaEntry idle;
    idle.onu = 9;
    idle.enable = true;
    SlaEntry second;
    second.fixed = 50;
    second.onu = 5;
    second.enable = true;
    write_sla(m, 0, 0, first);
    write_sla(m, 0, 1, idle);
    write_sla(m, 0, 2, second);
    m.write(kPortBase + kPregCapacity, 1000, 0xFF, 0);
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    m.write(kRegCommit, 1, 0xFF, 0);
    m.write(kRegCtrl, 1, 0xFF, 0);
    OnuEntry moved = m.onu[0][5];
    moved.rate = split == 1;
    m.run_entry_read[0][2] = moved;
    m.frame_start(0, 0);
    m.run_passes(0);
    const MapFrame& map = m.timeline[0][1];
    if (split == 0) {
      EXPECT_EQ(map.bursts.size(), 1, "equal rates: one burst");
      EXPECT_EQ(map.allocs[1].start, 128, "equal rates: second run right after the first");
      EXPECT_EQ(map.end, 180, "equal rates: end cursor");
    } else {
      EXPECT_EQ(map.bursts.size(), 2, "other rate: a burst of its own");
      EXPECT_EQ(map.bursts[1].start, 144, "other rate: guard before the second burst");
      EXPECT_EQ(map.bursts[1].rate, 1, "other rate: second burst at 25G");
      EXPECT_EQ(map.bursts[1].eqd, 300, "other rate: delay of the entry");
      EXPECT_EQ(map.allocs[1].start, 154, "other rate: allocation after preamble and delimiter");
      EXPECT_EQ(map.end, 205, "other rate: one report word");
      EXPECT_EQ(m.map_trimmed, 0, "other rate: the accounting paid for both bursts");
    }
    EXPECT_EQ(m.run_entry_read[0].size(), 0, "run reads taken by the pass");
  }
}

// Port 0 with ONU 5 on allocations 0 and 2 at 10G and ONU 9 idle on allocation 1, started at
// frame 0, whose pass maps frame 1
static void setup_rate_change(Model& m, uint32_t capacity) {
  m.set_init_done(true);
  write_onu(m, 0, 5, 8, 1, 300);
  write_onu(m, 0, 9, 4, 0, 0);
  SlaEntry first;
  first.fixed = 100;
  first.onu = 5;
  first.enable = true;
  SlaEntry idle;
  idle.onu = 9;
  idle.enable = true;
  SlaEntry second;
  second.fixed = 50;
  second.onu = 5;
  second.enable = true;
  write_sla(m, 0, 0, first);
  write_sla(m, 0, 1, idle);
  write_sla(m, 0, 2, second);
  m.write(kPortBase + kPregCapacity, capacity, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.frame_start(0, 0);
}

// Host write of ONU 5's entry at a core cycle of the pass span
static void write_rate(Model& m, uint32_t pre, bool rate, int64_t now_core) {
  OnuEntry e = m.onu[0][5];
  e.pre = pre;
  e.rate = rate;
  m.write(kTblOnu + 8 * 5, e.pack(), 0xFF, now_core);
}

// A host write of the rate alone in mid-pass allows one map for each split of the ONU's runs
static void test_rate_change_in_pass() {
  std::printf("dba: rate change in mid-pass, one map for each split of the runs\n");
  BuildParams params{1, 32, 64};

  // Expected layouts by split: all 25G, first run 10G and second 25G, all 10G
  const size_t bursts[3] = {1, 2, 1};
  const int second_start[3] = {127, 154, 128};
  const int ends[3] = {178, 205, 180};
  for (int after_pass = 0; after_pass < 2; ++after_pass) {
    for (int pick = 0; pick < 3; ++pick) {
      const std::string name = std::string(after_pass ? "write after the model's pass" : "write before the pass") +
                               ", split " + std::to_string(pick);
      Model m(params);
      setup_rate_change(m, 1000);
      if (after_pass) m.run_passes(0);
      write_rate(m, 8, true, 2000);
      if (!after_pass) m.run_passes(0);
      EXPECT_EQ(m.undecided.size(), 0, (name + ": decided").c_str());
      for (const std::string& text : m.undecided) std::printf("  %s\n", text.c_str());
      EXPECT_EQ(m.map_choices[0].count(1), 1, (name + ": choices kept").c_str());
      if (!m.map_choices[0].count(1)) continue;
      const std::vector<MapFrame> choices = m.map_choices[0][1];
      EXPECT_EQ(choices.size(), 3, (name + ": one choice for each of 0, 1 and 2 runs read before").c_str());
      if (choices.size() != 3) continue;

      // Choices run from every run reading the new rate to none of them
      const MapFrame& choice = choices[pick];
      EXPECT_EQ(choice.bursts.size(), bursts[pick], (name + ": bursts").c_str());
      EXPECT_EQ(choice.allocs.size(), 2, (name + ": allocations").c_str());
      if (choice.bursts.size() != bursts[pick] || choice.allocs.size() != 2) continue;
      EXPECT_EQ(choice.bursts[0].rate, pick == 0, (name + ": rate of the first run").c_str());
      EXPECT_EQ(choice.bursts.back().rate, pick != 2, (name + ": rate of the second run").c_str());
      EXPECT_EQ(choice.allocs[1].start, second_start[pick], (name + ": second run's allocation").c_str());
      EXPECT_EQ(choice.allocs[1].len, 50, (name + ": grant unchanged").c_str());
      EXPECT_EQ(choice.end, ends[pick], (name + ": end cursor").c_str());

      // The design's map picks its split as the timeline
      std::string error = m.check_map(0, 1, choice.descriptors());
      EXPECT_EQ(error.empty(), true, (name + ": map accepted").c_str());
      if (!error.empty()) std::printf("  %s\n", error.c_str());
      EXPECT_EQ(m.timeline[0][1].bursts.size(), bursts[pick], (name + ": timeline takes the split").c_str());
      EXPECT_EQ(m.timeline[0][1].end, ends[pick], (name + ": timeline end").c_str());
      EXPECT_EQ(m.map_choices[0].size(), 0, (name + ": choices taken").c_str());
    }
  }

  // Two bursts of one ONU at 10G side by side match no split
  {
    Model m(params);
    setup_rate_change(m, 1000);
    write_rate(m, 8, true, 2000);
    m.run_passes(0);
    MapFrame wrong = m.map_choices[0].count(1) ? m.map_choices[0][1][1] : MapFrame();
    EXPECT_EQ(wrong.bursts.size(), 2, "no split: two bursts to start from");
    if (wrong.bursts.size() == 2) wrong.bursts[1].rate = false;
    std::string error = m.check_map(0, 1, wrong.descriptors());
    EXPECT_EQ(error.find("matches none of the 3 splits") != std::string::npos, true, "no split: map rejected");
  }

  // With a budget that cuts the second run, its grant depends on the split
  {
    Model m(params);
    setup_rate_change(m, 188);
    write_rate(m, 8, true, 2000);
    m.run_passes(0);
    EXPECT_EQ(m.undecided.size(), 1, "tight budget: undecided");
    EXPECT_EQ(m.map_choices[0].size(), 0, "tight budget: no choices");
    EXPECT_EQ(m.timeline[0][1].allocs.size(), 2, "tight budget: both runs granted");
    if (m.timeline[0][1].allocs.size() == 2) EXPECT_EQ(m.timeline[0][1].allocs[1].len, 34, "tight budget: cut at 25G");
  }

  // A write of another field stays undecided
  {
    Model m(params);
    setup_rate_change(m, 1000);
    write_rate(m, 6, true, 2000);
    m.run_passes(0);
    EXPECT_EQ(m.undecided.size(), 1, "other field: undecided");
    EXPECT_EQ(m.map_choices[0].size(), 0, "other field: no choices");
  }

  // Outside the span the write reaches the pass for certain
  {
    Model m(params);
    setup_rate_change(m, 1000);
    m.run_passes(0);
    write_rate(m, 8, true, (kPassWords + kTickSlackWords) * 125 / 81 + 2);
    EXPECT_EQ(m.undecided.size(), 0, "after the span: decided");
    EXPECT_EQ(m.map_choices[0].size(), 0, "after the span: no choices");
  }
}

// A 25G line word: bytes from byte_base upward, byte j in bits [8j+7:8j]
static void put_25g_bytes(PhySample& s, int byte_base) {
  s.data = 0;
  s.data_high = 0;
  for (int j = 0; j < 10; ++j) {
    uint64_t byte = static_cast<uint8_t>(byte_base + j);
    if (j < 4)
      s.data |= static_cast<uint32_t>(byte << (8 * j));
    else
      s.data_high |= byte << (8 * (j - 4));
  }
}

// Lane of a beat that holds packet bytes from n upward, zero past the packet's end
static uint32_t lane_bytes(int n, int packet_bytes) {
  uint32_t value = 0;
  for (int j = 0; j < 4; ++j)
    if (n + j < packet_bytes) value |= static_cast<uint32_t>(static_cast<uint8_t>(n + j)) << (8 * j);
  return value;
}

static void put_25g_report(PhySample& s, uint32_t global_alloc, uint32_t occupancy) {
  uint32_t w0, w1;
  make_report(global_alloc, occupancy, w0, w1);
  s.data_high = w0;
  s.data = w1;
}

// Byte packing of 25G words into beats: a word straddling two beats, a last word that completes
// two beats, poison per 32-bit lane and a closing beat after an early end
static void test_payload_25g() {
  std::printf("payload: 25G byte packing, straddling words, closing beat\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  MapFrame map;
  map.port = 0;
  map.frame = 9;
  map.quiet_start = 38784;
  map.quiet_len = 96;
  const int lens[2] = {7, 10};
  for (int b = 0; b < 2; ++b) {
    MapBurst burst;
    burst.onu = b;
    burst.start = 16 + 100 * b;
    burst.pre = 4;
    burst.delim = 1;
    burst.rate = true;
    burst.first_alloc = b;
    burst.num_allocs = 1;
    map.bursts.push_back(burst);
    MapAlloc alloc;
    alloc.alloc = b;
    alloc.onu = b;
    alloc.start = burst.start + 6;
    alloc.len = lens[b];
    map.allocs.push_back(alloc);
  }
  m.timeline[0][9] = map;

  std::vector<PhySample> s(kFrameWords);
  for (int b = 0; b < 2; ++b) {
    const MapBurst& burst = map.bursts[b];
    const int x = burst.delimiter_pos();
    const int a = map.allocs[b].start;
    const int end = map.burst_end(b);
    EXPECT_EQ(end, a + 1 + lens[b], "25G burst end");
    const int last_valid = b == 0 ? end - 1 : a + 5;
    for (int q = burst.start; q <= last_valid + 2; ++q) s[q].signal = true;
    s[x].delim = true;
    s[x].rate = true;
    for (int q = x + 1; q <= last_valid; ++q) {
      s[q].valid = true;
      s[q].rate = true;
      put_25g_bytes(s[q], 10 * (q - a - 1));
    }
    put_25g_report(s[a], b, 40 + b);
    s[a].fec_valid = true;
  }

  // Word 3 of the first packet, bytes 30 to 39, lies in an uncorrectable codeword of its own
  const int a0 = map.allocs[0].start;
  s[a0 + 4].fec_valid = true;
  s[a0 + 4].fec_uncorrectable = true;
  s[a0 + 5].fec_valid = true;

  m.supervise(0, 9, s, 0);
  EXPECT_EQ(m.outcomes.size(), 2, "two 25G outcomes");
  EXPECT_EQ(m.outcomes[0].cls, kOnTime, "complete 25G burst on time");
  EXPECT_EQ(m.outcomes[1].cls, kTruncated, "cut 25G burst truncated");
  EXPECT_EQ(m.slots[0][0][1].valid, 1, "25G report taken from one word");
  EXPECT_EQ(m.slots[0][0][1].occupancy, 40, "25G report occupancy");
  EXPECT_EQ(m.slots[0][1][1].occupancy, 41, "report of the cut burst");

  // 70 bytes in three beats, then 50 of 100 bytes in a full beat and a closing beat
  const std::deque<Beat>& beats = m.expected_beats[0];
  EXPECT_EQ(beats.size(), 5, "three beats and two beats");
  if (beats.size() == 5) {
    const int first_bytes = 70;
    for (int beat = 0; beat < 3; ++beat)
      for (int lane = 0; lane < 8; ++lane)
        EXPECT_EQ(beats[beat].data[lane], lane_bytes(32 * beat + 4 * lane, first_bytes), "packed byte lane");
    EXPECT_EQ(beats[0].keep, 0xFFFFFFFFu, "beat 0 keep");
    EXPECT_EQ(beats[1].keep, 0xFFFFFFFFu, "beat 1 keep");
    EXPECT_EQ(beats[2].keep, 0x3Fu, "last beat keeps bytes 64 to 69");
    EXPECT_EQ(beats[0].last + beats[1].last, 0, "tlast only on the last beat");
    EXPECT_EQ(beats[2].last, 1, "tlast on beat 2");
    EXPECT_EQ(beats[0].user, 0x80, "bytes 30 and 31 poison lane 7 of beat 0");
    EXPECT_EQ(beats[1].user, 0x03, "bytes 32 to 39 poison lanes 0 and 1 of beat 1");
    EXPECT_EQ(beats[2].user, 0, "last beat clean");
    EXPECT_EQ(beats[0].tid, 0, "first packet tid");

    for (int lane = 0; lane < 8; ++lane)
      EXPECT_EQ(beats[3].data[lane], lane_bytes(4 * lane, 50), "cut packet full beat");
    EXPECT_EQ(beats[3].keep, 0xFFFFFFFFu, "cut packet full beat keep");
    EXPECT_EQ(beats[4].keep, 0x3FFFFu, "closing beat holds bytes 32 to 49");
    for (int lane = 0; lane < 5; ++lane)
      EXPECT_EQ(beats[4].data[lane], lane_bytes(32 + 4 * lane, 50), "closing beat bytes");
    EXPECT_EQ(beats[4].user, 0xFF, "closing beat tuser all set");
    EXPECT_EQ(beats[4].last, 1, "closing beat tlast");
    EXPECT_EQ(beats[4].tid, 1, "cut packet tid");
  }
  EXPECT_EQ(count_code(m, kCodePoisoned), 1, "one POISONED for the first packet");
  EXPECT_EQ(m.port[0].packets_sent, 1, "one packet complete");
  EXPECT_EQ(m.port[0].packets_closed, 1, "one packet closed");
  EXPECT_EQ(beat_cost(true, 7), 3, "beat cost of seven 25G words");
  EXPECT_EQ(beat_cost(true, 16), 5, "beat cost of sixteen 25G words");
  EXPECT_EQ(beat_cost(false, 17), 3, "beat cost of seventeen 10G words");

  // A 10G packet cut right after a full beat closes with four zero bytes
  Model z(params);
  MapFrame map10 = report_frame(4, {0}, 16);
  map10.allocs[0].len = 20;
  z.timeline[0][4] = map10;
  std::vector<PhySample> t = burst_samples(map10, 0, 10);
  const int cut_at = map10.allocs[0].start + 2 + 8;
  for (int q = cut_at; q < kFrameWords; ++q) t[q].valid = false;
  z.supervise(0, 4, t, 0);
  EXPECT_EQ(z.expected_beats[0].size(), 2, "full beat and a zero closing beat");
  if (z.expected_beats[0].size() == 2) {
    EXPECT_EQ(z.expected_beats[0][1].keep, 0xF, "zero closing beat keep");
    EXPECT_EQ(z.expected_beats[0][1].data[0], 0, "zero closing beat data");
    EXPECT_EQ(z.expected_beats[0][1].user, 0xFF, "zero closing beat tuser");
  }
}

// Class order with rate mismatch, parsing at the received rate and the drift samples
static void test_rate_mismatch() {
  std::printf("supervisor: rate mismatch against other classes, parsing at the received rate\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  MapFrame map;
  map.port = 0;
  map.frame = 11;
  map.quiet_start = 38784;
  map.quiet_len = 96;
  const bool profile[4] = {false, true, true, true};
  for (int b = 0; b < 4; ++b) {
    MapBurst burst;
    burst.onu = b;
    burst.start = 16 + 200 * b;
    burst.pre = 4;
    burst.delim = 1;
    burst.rate = profile[b];
    burst.eqd = 1000;
    burst.first_alloc = b;
    burst.num_allocs = 1;
    map.bursts.push_back(burst);
    MapAlloc alloc;
    alloc.alloc = b;
    alloc.onu = b;
    alloc.start = burst.start + 6;
    alloc.len = 20;
    map.allocs.push_back(alloc);
  }
  m.timeline[0][11] = map;
  for (int o = 0; o < 4; ++o) m.eqd_history[0][o].base = 1000;

  // Burst 0: 10G profile, sent at 25G 5 words late. Burst 1: 25G profile, sent at 10G and cut
  // after 5 payload words. Burst 2: 25G profile, sent at 10G with the signal on since the window
  // start. Burst 3: 25G on time.
  const bool sent[4] = {true, false, false, true};
  const int shift[4] = {5, 0, 0, 0};
  std::vector<PhySample> s(kFrameWords);
  for (int q = map.bursts[1].start + 30; q < map.bursts[2].start; ++q) s[q].signal = true;
  for (int b = 0; b < 4; ++b) {
    const MapBurst& burst = map.bursts[b];
    const int d = shift[b];
    const int x = burst.delimiter_pos();
    const int a = map.allocs[b].start;
    const int end = map.burst_end(b);
    const int k_sent = sent[b] ? 1 : 2;
    const int last_valid = b == 1 ? a + k_sent + 4 : end - 1;
    for (int q = burst.start; q <= last_valid + 2; ++q) s[q + d].signal = true;
    for (int q = x; q <= last_valid; ++q) s[q + d].rate = sent[b];
    s[x + d].delim = true;
    for (int q = x + 1; q <= last_valid; ++q) {
      s[q + d].valid = true;
      if (sent[b])
        put_25g_bytes(s[q + d], 10 * (q - a - 1));
      else
        s[q + d].data = q;
    }
    if (sent[b]) {
      put_25g_report(s[a + d], b, 500 + b);
    } else {
      uint32_t w0, w1;
      make_report(b, 500 + b, w0, w1);
      s[a + d].data = w0;
      s[a + 1 + d].data = w1;
    }
  }

  m.supervise(0, 11, s, 0);
  EXPECT_EQ(m.outcomes.size(), 4, "four outcomes");
  if (m.outcomes.size() == 4) {
    EXPECT_EQ(m.outcomes[0].cls, kRateMismatch, "late at the other rate: rate mismatch");
    EXPECT_EQ(m.outcomes[0].offset, 5, "late burst offset");
    EXPECT_EQ(m.outcomes[0].rate, 1, "received rate of burst 0");
    EXPECT_EQ(m.outcomes[1].rate, 0, "received rate of burst 1");
    EXPECT_EQ(m.outcomes[1].cls, kRateMismatch, "cut at the other rate: rate mismatch");
    EXPECT_EQ(m.outcomes[2].cls, kOverlap, "overlapping at the other rate: overlapping");
    EXPECT_EQ(m.outcomes[3].cls, kOnTime, "25G on time");
  }
  const uint64_t misc1 = m.records.view(0).misc1;
  EXPECT_EQ(bits(misc1, 47, 40), 2, "rate mismatch counter");
  EXPECT_EQ(bits(misc1, 15, 8), 1, "overlapping counter");
  EXPECT_EQ(bits(misc1, 39, 16), 0, "no truncated, early or late");
  EXPECT_EQ(m.port[0].burst_count, 1, "one burst on time");
  EXPECT_EQ(count_code(m, kCodeRateMismatch), 2, "two RATE_MISMATCH records");
  for (const ErrorEvent& event : m.event_log)
    if (event.code == kCodeRateMismatch && event.addr == ((11ull << 48) | (static_cast<uint64_t>(map.bursts[0].delimiter_pos()) << 32)))
      EXPECT_EQ(event.severity, kSevCe, "RATE_MISMATCH is a CE with the burst class address");
  EXPECT_EQ(m.records.view(0).status & kStV, kStV, "port record holds an error");

  // Drift: rate-mismatched and on-time bursts send a sample, the overlapping one does not
  EXPECT_EQ(m.eqd_history[0][0].corrections.size(), 1, "drift sample of the late rate mismatch");
  if (!m.eqd_history[0][0].corrections.empty())
    EXPECT_EQ(m.eqd_history[0][0].corrections[0].second, 995, "delay less the offset");
  EXPECT_EQ(m.eqd_history[0][1].corrections.size(), 1, "drift sample of the cut rate mismatch");
  EXPECT_EQ(m.eqd_history[0][2].corrections.size(), 0, "no drift sample when overlapping");
  EXPECT_EQ(m.eqd_history[0][3].corrections.size(), 1, "drift sample on time");

  // Reports at the received rate: one 25G word, two 10G words
  for (int b = 0; b < 4; ++b) {
    EXPECT_EQ(m.slots[0][b][1].valid, 1, "report at the received rate taken");
    EXPECT_EQ(m.slots[0][b][1].occupancy, 500 + b, "report occupancy at the received rate");
  }

  // Payload at the received rate: 21 25G words, 5 10G words closed early, 19 10G words, 20 25G
  std::vector<int> per_packet(4, 0);
  std::vector<uint32_t> last_keep(4, 0);
  for (const Beat& beat : m.expected_beats[0]) {
    per_packet[beat.tid]++;
    if (beat.last) last_keep[beat.tid] = beat.keep;
  }
  EXPECT_EQ(per_packet[0], 7, "21 25G words in 7 beats");
  EXPECT_EQ(last_keep[0], 0x3FFFFu, "210 bytes end with 18");
  EXPECT_EQ(per_packet[1], 1, "5 10G words closed in one beat");
  EXPECT_EQ(last_keep[1], 0xFFFFFu, "closing beat of 20 bytes");
  EXPECT_EQ(per_packet[2], 3, "19 10G words in 3 beats");
  EXPECT_EQ(last_keep[2], 0xFFFu, "76 bytes end with 12");
  EXPECT_EQ(per_packet[3], 7, "20 25G words in 7 beats");
  EXPECT_EQ(last_keep[3], 0xFFu, "200 bytes end with 8");
  EXPECT_EQ(m.port[0].packets_closed, 1, "the cut packet closed");

  // The counter saturates at 255
  Record r;
  r.reset(true);
  ErrorEvent event;
  event.code = kCodeRateMismatch;
  event.burst_class = kRateMismatch;
  for (int i = 0; i < 300; ++i) r.record(event);
  EXPECT_EQ(bits(r.misc1, 47, 40), 255, "rate mismatch counter saturates");
  EXPECT_EQ(bits(r.misc1, 39, 0), 0, "other counters untouched");
  EXPECT_EQ(std::string(class_name(kRateMismatch)) == "rate mismatch", true, "class name");
  EXPECT_EQ(class_code(kRateMismatch), 0x15, "class code");
}

// Each report is clamped by the limit of its received rate
static void test_rate_clamp() {
  std::printf("ingest: occupancy limit per received rate\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.write(kPortBase + kPregOccMax, 1000, 0xFF, 0);
  m.write(kPortBase + kPregOccMax25, 400, 0xFF, 0);
  EXPECT_EQ(m.read(kPortBase + kPregOccMax25, 0).data, 400, "OCC_MAX25 reads back");
  MapFrame map;
  map.port = 0;
  map.frame = 13;
  map.quiet_start = 38784;
  map.quiet_len = 96;
  const bool profile[3] = {false, true, false};
  const bool sent[3] = {false, true, true};
  for (int b = 0; b < 3; ++b) {
    MapBurst burst;
    burst.onu = b;
    burst.start = 16 + 100 * b;
    burst.pre = 4;
    burst.delim = 1;
    burst.rate = profile[b];
    burst.first_alloc = b;
    burst.num_allocs = 1;
    map.bursts.push_back(burst);
    MapAlloc alloc;
    alloc.alloc = b;
    alloc.onu = b;
    alloc.start = burst.start + 6;
    alloc.len = 20;
    map.allocs.push_back(alloc);
  }
  m.timeline[0][13] = map;
  std::vector<PhySample> s(kFrameWords);
  for (int b = 0; b < 3; ++b) {
    const int x = map.bursts[b].delimiter_pos();
    const int a = map.allocs[b].start;
    const int end = map.burst_end(b);
    for (int q = map.bursts[b].start; q < end + 2; ++q) s[q].signal = true;
    s[x].delim = true;
    for (int q = x; q < end; ++q) s[q].rate = sent[b];
    for (int q = x + 1; q < end; ++q) s[q].valid = true;
    if (sent[b]) {
      put_25g_report(s[a], b, 500);
    } else {
      uint32_t w0, w1;
      make_report(b, 500, w0, w1);
      s[a].data = w0;
      s[a + 1].data = w1;
    }
  }
  m.supervise(0, 13, s, 0);
  EXPECT_EQ(m.slots[0][0][1].occupancy, 500, "10G report under OCC_MAX");
  EXPECT_EQ(m.slots[0][1][1].occupancy, 400, "25G report clamped to OCC_MAX25");
  EXPECT_EQ(m.slots[0][2][1].occupancy, 400, "25G report in a 10G burst clamped to OCC_MAX25");
  EXPECT_EQ(count_code(m, kCodeRptClamp), 2, "two RPT_CLAMP records");
}

// Windows at 25G: the rate latched with the request and kept through a remainder, packed
// responses, and a response at the other rate taken as a bad CRC
static void test_windows_25g() {
  std::printf("windows: 25G rate, packed responses, response at the other rate\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  m.set_init_done(true);
  write_onu(m, 0, 3, 8, 1, 555);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.write(kRegEqdTarget, 100000, 0xFF, 0);

  // A discovery window at 25G of 50,000 words and its remainder
  m.write(kPortBase + kPregWindow, 1 | 4 | (50000u << 16), 0xFF, 0);
  m.frame_start(0, 0);
  m.write(kPortBase + kPregWindow, 0, 0xFF, 0);
  m.run_passes(0);
  MapFrame own = m.expected_maps[0].at(1);
  EXPECT_EQ(own.window_rate, 1, "window rate latched at the tick");
  std::vector<uint64_t> d = own.descriptors();
  EXPECT_EQ(d[1], (2ull << 60) | (1ull << 58) | (1ull << 48) | 50000, "25G window descriptor");
  EXPECT_EQ(bits(d[d.size() - 2], 48, 48), 0, "quiet window at rate 0");
  m.frame_start(1, 60000);
  m.run_passes(1);
  MapFrame rest = m.expected_maps[0].at(2);
  d = rest.descriptors();
  EXPECT_EQ(d[1], (2ull << 60) | (1ull << 58) | (1ull << 49) | (1ull << 48) | (50000 - kFrameWords),
            "25G remainder descriptor");
  MapFrame parsed;
  std::string error;
  EXPECT_EQ(parse_map(d, parsed, error), true, "remainder map parses");
  EXPECT_EQ(parsed.window_rate, 1, "parsed window rate");

  // Two 25G responses, one of them across the boundary, and a good 10G response that the
  // window takes as a bad CRC
  std::vector<PhySample> f1(kFrameWords), f2(kFrameWords);
  auto at = [&](int q) -> PhySample& { return q < kFrameWords ? f1[q] : f2[q - kFrameWords]; };
  auto put_25g = [&](int xr, uint64_t serial) {
    for (int q = xr - 17; q <= xr + 4; ++q) at(q).signal = true;
    for (int q = xr - 17; q <= xr + 2; ++q) at(q).rate = true;
    at(xr).delim = true;
    at(xr + 1).valid = true;
    at(xr + 1).data_high = static_cast<uint32_t>(serial >> 32);
    at(xr + 1).data = static_cast<uint32_t>(serial);
    at(xr + 2).valid = true;
    at(xr + 2).data_high = discovery_crc(serial, 0);
    at(xr + 2).data = 0;
  };
  put_25g(100, 0x1122334455667788ull);
  put_25g(38878, 0xA5A5A5A5DEADBEEFull);
  put_response(f1, f2, 20000, discovery_words(0x0102030405060708ull));
  put_25g(25000, 0x0F0E0D0C0B0A0908ull);
  for (int q = 25000 - 17; q <= 25000 + 2; ++q) f1[q].rate = false;
  m.supervise(0, 1, f1, 0);
  m.supervise(0, 2, f2, kFrameWords);
  EXPECT_EQ(m.discovery.size(), 2, "two 25G responses taken");
  EXPECT_EQ(m.read(kRegDiscoverySn, 0).data, 0x1122334455667788ull, "first 25G serial number");
  m.read(kRegDiscoveryInfo, 0);
  EXPECT_EQ(m.read(kRegDiscoverySn, 0).data, 0xA5A5A5A5DEADBEEFull, "straddling 25G serial number");

  // A ranging window at 25G: one data word, {onu} in bits 63:32 and the CRC in bits 15:0
  Model r(params);
  r.set_init_done(true);
  write_onu(r, 0, 3, 8, 1, 555);
  r.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  r.write(kRegCtrl, 1, 0xFF, 0);
  r.write(kRegEqdTarget, 100000, 0xFF, 0);
  r.write(kPortBase + kPregWindow, 2 | 4 | (3u << 8) | (300u << 16), 0xFF, 0);
  r.frame_start(0, 0);
  r.run_passes(0);
  std::vector<PhySample> g1(kFrameWords), g2(kFrameWords);
  for (int q = 150 - 17; q <= 150 + 3; ++q) {
    g1[q].signal = true;
    g1[q].rate = true;
  }
  g1[150].delim = true;
  g1[151].valid = true;
  g1[151].data_high = 3;
  g1[151].data = ranging_crc(3, 0);
  r.supervise(0, 1, g1, 0);
  EXPECT_EQ(r.ranging_outcomes.size(), 1, "25G ranging decided");
  if (!r.ranging_outcomes.empty()) {
    EXPECT_EQ(r.ranging_outcomes[0].code, 0, "25G ranging response ranged");
    EXPECT_EQ(r.ranging_outcomes[0].eqd, 100000 - (150 - 17), "25G ranging delay");
  }

  // The same window answered first at 10G: a bad CRC whatever the data, here a good 25G word
  Model w(params);
  w.set_init_done(true);
  write_onu(w, 0, 3, 8, 1, 555);
  w.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  w.write(kRegCtrl, 1, 0xFF, 0);
  w.write(kPortBase + kPregWindow, 2 | 4 | (3u << 8) | (300u << 16), 0xFF, 0);
  w.frame_start(0, 0);
  w.run_passes(0);
  std::vector<PhySample> h1(kFrameWords);
  for (int q = 150 - 17; q <= 150 + 3; ++q) h1[q].signal = true;
  h1[150].delim = true;
  h1[151].valid = true;
  h1[151].data_high = 3;
  h1[151].data = ranging_crc(3, 0);
  w.supervise(0, 1, h1, 0);
  EXPECT_EQ(w.ranging_outcomes.size(), 1, "10G response in a 25G window decided");
  if (!w.ranging_outcomes.empty()) EXPECT_EQ(w.ranging_outcomes[0].code, kCodeRngCrc, "taken as a bad CRC");
}

// Hint port as a design that keeps the rules drives it: the tick 4 cycles after the line's
// frame start, hint_frame one cycle later
struct HintBench {
  Model m;
  int64_t cycle = 0;
  uint16_t shown = kHintResetFrame;
  int64_t change_at = -1;
  uint16_t next_shown = kHintResetFrame;
  std::string errors;

  explicit HintBench(const BuildParams& params) : m(params) {}
  void step(bool valid, bool ready, uint64_t data = 0) {
    if (cycle == change_at) shown = next_shown;
    errors += m.hint_cycle(cycle, valid, ready, data, shown, false);
    cycle++;
  }
  void idle(int64_t cycles) {
    for (int64_t i = 0; i < cycles; ++i) step(false, true);
  }
  void frame_start() {
    m.frame_start(cycle * 81 / 125, cycle);
    change_at = cycle + 5;
    next_shown = m.hint_frame();
  }
  // One hint taken now and decided after waiting the given cycles
  void send(uint64_t data, int64_t waits) {
    step(true, true, data);
    for (int64_t i = 0; i < waits; ++i) step(false, false);
  }
  std::string take_errors() {
    std::string seen;
    seen.swap(errors);
    return seen;
  }
};

static uint64_t hint_data(int p, int a, uint32_t frame, uint32_t words) {
  return field(words, 0, 16) | field(frame, 16, 16) | field(static_cast<uint64_t>(p) * 1024 + a, 32, 13);
}

// hint_frame from a core reset through ticks at steady, raised and lowered leads, and its wrap
static void test_hint_frame() {
  std::printf("hints: hint_frame at every tick, raised and lowered leads, wrap\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  EXPECT_EQ(m.hint_frame(), 1, "H after a core reset");
  const int leads[] = {0, 0, 2, 0, 0, 0, 1, 1};
  const uint16_t expected[] = {2, 3, 6, 6, 6, 7, 9, 10};
  for (int f = 0; f < 8; ++f) {
    m.write(kRegCtrl, static_cast<uint64_t>(leads[f]) << 1, 0xFF, 0);
    m.frame_start(f * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
    EXPECT_EQ(m.hint_frame(), expected[f], ("H after tick " + std::to_string(f)).c_str());
  }
  m.write(kRegCtrl, 0, 0xFF, 0);
  for (int f = 8; f <= 65535; ++f) m.frame_start(int64_t(f) * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
  EXPECT_EQ(m.hint_frame(), 1, "H after tick 65535 wraps to 1");
  m.core_reset();
  EXPECT_EQ(m.hint_frame(), 1, "H back at 1 after a core reset");
}

// The admission table, first matching row
static void test_hint_rule() {
  std::printf("hints: admission rule against hint_frame\n");
  BuildParams params{2, 32, 64};
  Model m(params);
  const uint16_t h = 100;
  struct Case {
    int port, local;
    uint32_t frame;
    bool busy;
    int outcome;
    const char* what;
  } cases[] = {
      {0, 0, 99, false, kHintLate, "frame before H"},
      {0, 0, 100 + 32768, false, kHintLate, "d of 32768"},
      {0, 0, 100 + 32767, false, kHintRange, "d of 32767"},
      {0, 0, 116, false, kHintRange, "d of 16"},
      {0, 0, 115, false, kHintWaiting, "d of 15"},
      {0, 0, 102, false, kHintWaiting, "d of 2"},
      {0, 0, 101, true, kHintWaiting, "d of 1, parity read by the pass"},
      {0, 0, 101, false, kHintAdmitted, "d of 1"},
      {1, 63, 100, false, kHintAdmitted, "d of 0, last allocation of the build"},
      {2, 0, 100, false, kHintRange, "port beyond the build"},
      {1, 64, 100, false, kHintRange, "local index beyond the build"},
      {7, 1023, 98, false, kHintLate, "late before out of range"},
      {0, 0, 0x10064, false, kHintAdmitted, "frame field takes 16 bits"},
  };
  for (const Case& c : cases) {
    uint64_t data = hint_data(c.port, c.local, c.frame, 10) | (0x7FFFFull << 45);
    EXPECT_EQ(m.hint_rule(data, h, c.busy), c.outcome, c.what);
  }
}

static void setup_hint_port(Model& m, int allocs, bool coop) {
  m.set_init_done(true);
  write_onu(m, 0, 0, 8, 1, 100);
  for (int a = 0; a < allocs; ++a) {
    SlaEntry s;
    s.fixed = 20;
    s.assured = 1000;
    s.onu = 0;
    s.enable = true;
    s.coop = coop;
    write_sla(m, 0, a, s);
  }
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  m.write(kRegCommit, 1, 0xFF, 0);
}

// Handshakes and decisions cycle by cycle: admitted at once, waiting for the pass and for ticks,
// late by a raised lead, and the breaches of the rules
static void test_hint_port() {
  std::printf("hints: decisions cycle by cycle against hint_frame and the pass\n");
  BuildParams params{1, 32, 64};
  HintBench b(params);
  setup_hint_port(b.m, 8, true);
  b.m.write(kRegCtrl, 1, 0xFF, 0);
  b.idle(1000);
  EXPECT_EQ(b.take_errors().empty(), true, "ready before the first tick");

  // Tick 0: H becomes 2 and pass 0 reads parity 1 until cycle 3000
  b.frame_start();
  b.idle(1000);
  EXPECT_EQ(b.shown, 2, "hint_frame after tick 0");
  b.send(hint_data(0, 0, 2, 500), 0);
  b.send(hint_data(0, 1, 3, 600), 999 - 1);
  b.step(false, true);
  b.m.run_passes(b.cycle * 81 / 125);
  std::string seen = b.take_errors();
  EXPECT_EQ(seen.empty(), true, ("admitted at once, then after the pass: " + seen).c_str());
  EXPECT_EQ(b.m.hints[0][0][0].pack(), 0x800201F4u, "slot of a hint for H");
  EXPECT_EQ(b.m.hints[0][1][1].valid, 1, "hint for H + 1 admitted at the pass's end, behind it");
  EXPECT_EQ(b.m.hint_count.admitted, 2, "admitted count");
  EXPECT_EQ(b.m.hint_count.waited, 1, "waited count");
  EXPECT_EQ(b.m.hint_log.size(), 2, "decisions logged");
  EXPECT_EQ(b.m.hint_log[1].waited, 998, "cycles waited for the pass");

  // PASS_CYCLES of pass 0 fixes its end: the hint above left right after it
  Model early = b.m;
  EXPECT_EQ(b.m.hint_pass_cycles(1996, 60000).empty(), true, "admission at the pass's end");
  EXPECT_EQ(early.hint_pass_cycles(3000, 60000).empty(), false, "admission before the pass's end is flagged");

  // Late, out of range and waits that the design must not make
  b.send(hint_data(0, 2, 1, 10), 0);
  b.send(hint_data(0, 2, 18, 10), 0);
  b.send(hint_data(1, 2, 2, 10), 0);
  b.step(false, true);
  EXPECT_EQ(b.take_errors().empty(), true, "late and out of range decided at once");
  EXPECT_EQ(b.m.hint_count.late, 1, "late count");
  EXPECT_EQ(b.m.hint_count.range, 2, "out of range count");
  b.send(hint_data(0, 2, 1, 10), 3);
  b.step(false, true);
  EXPECT_EQ(b.take_errors().empty(), false, "a late hint that waits is flagged");
  b.send(hint_data(0, 2, 5, 10), 0);
  b.step(false, true);
  EXPECT_EQ(b.take_errors().empty(), false, "a hint for H + 3 admitted at once is flagged");
  b.idle(2);
  b.step(false, false);
  EXPECT_EQ(b.take_errors().empty(), false, "tready low with no hint waiting is flagged");
  b.idle(2);
  b.take_errors();

  // A hint for H + 2 waits through tick 1 and for pass 1, which reads its parity
  HintCounts before = b.m.hint_count;
  b.send(hint_data(0, 3, 4, 700), 60000 - (b.cycle - 2000 + 1000) % 60000);
  b.frame_start();
  for (int i = 0; i < 1500; ++i) b.step(false, false);
  b.step(false, true);
  b.m.run_passes(b.cycle * 81 / 125);
  seen = b.take_errors();
  EXPECT_EQ(seen.empty(), true, ("waits for the tick and the pass: " + seen).c_str());
  EXPECT_EQ(b.m.hint_count.admitted, before.admitted + 1, "admitted after the pass of tick 1");
  EXPECT_EQ(b.m.hints[0][3][0].valid, 1, "slot written behind pass 1");
  EXPECT_EQ(b.m.hint_pass_cycles(1496, b.cycle + 60000).empty(), true, "pass 1 ends as the hint leaves");

  // A raised lead passes a waiting hint: H moves from 3 to 6 at tick 2
  b.idle(60000 - 1501 - 2);
  b.send(hint_data(0, 4, 5, 700), 58000);
  b.m.write(kRegCtrl, 1 | (2 << 1), 0xFF, b.cycle);
  for (int i = 0; i < 5; ++i) b.step(false, false);
  b.frame_start();
  for (int i = 0; i < 5; ++i) b.step(false, false);
  b.step(false, true);
  seen = b.take_errors();
  EXPECT_EQ(seen.empty(), true, ("late at the raised lead: " + seen).c_str());
  EXPECT_EQ(b.shown, 6, "hint_frame after the raised lead");
  EXPECT_EQ(b.m.hint_log.back().outcome, kHintLate, "waiting hint passed by the lead");
  EXPECT_EQ(b.m.hint_count.passed_by_lead, 1, "passed by a raised lead");
  b.m.run_passes(b.cycle * 81 / 125);

  // Reset: tready must be low, and nothing is taken
  EXPECT_EQ(b.m.hint_cycle(b.cycle, true, false, 0, 6, true).empty(), true, "tready low in reset");
  EXPECT_EQ(b.m.hint_cycle(b.cycle + 1, true, true, 0, 6, true).empty(), false, "a handshake in reset");
}

// Pass 1 adds the hinted words to the estimate of an active cooperative allocation, never
// below the hint, counts hints used and ignored, and empties every hint slot of the parity it reads
static void test_hint_pass() {
  std::printf("hints: demand, use, ignored hints and the pass's clear\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  setup_hint_port(m, 8, true);
  SlaEntry plain;
  plain.fixed = 20;
  plain.assured = 1000;
  plain.onu = 0;
  plain.enable = true;
  write_sla(m, 0, 2, plain);
  SlaEntry off = plain;
  off.coop = true;
  off.enable = false;
  write_sla(m, 0, 4, off);
  m.write(kRegCtrl, 1 | (1 << 1), 0xFF, 0);
  m.frame_start(0, 0);
  m.run_passes(0);

  // Pass 1 at lead 1 builds frame 3 and reads hint parity 1
  const uint32_t frame = 1, map_frame = 3;
  m.slots[0][1][(frame - 1) & 1] = ReportSlot{900 + 20, frame - 1, true};
  m.hints[0][0][1] = HintSlot{700, map_frame, true};
  m.hints[0][1][1] = HintSlot{300, map_frame, true};
  m.hints[0][2][1] = HintSlot{500, map_frame, true};
  m.hints[0][3][1] = HintSlot{800, map_frame + 2, true};
  m.hints[0][4][1] = HintSlot{900, map_frame, true};
  m.hints[0][5][0] = HintSlot{400, map_frame + 1, true};
  m.frame_start(kFrameWords, kCoreCyclesPerFrame);
  m.run_passes(kFrameWords);
  const MapFrame& map = m.timeline[0][map_frame];
  std::map<int, int> len;
  for (const MapAlloc& alloc : map.allocs) len[alloc.alloc] = alloc.len;
  // Pass 0 granted every active allocation its fixed 20 words in map 2. Allocation 0 has no
  // report: 0 + 700 hinted - 20 granted is below the hint, so the demand is the hint's 700.
  // Allocation 1's report of frame 0 is fresh, and map 2 lies after it: 920 + 300 - 20.
  EXPECT_EQ(len[0], 700, "hinted words, not less the fixed grant since the report");
  EXPECT_EQ(len[1], 1200, "hinted words added to a fresh report");
  EXPECT_EQ(len[2], 20, "hint of a plain allocation ignored");
  EXPECT_EQ(len[3], 20, "hint with another stamp not taken");
  EXPECT_EQ(len.count(4), 0, "disabled allocation not granted");
  EXPECT_EQ(m.hint_count.used_last, 2, "hints used by the pass");
  EXPECT_EQ(m.hint_count.ignored, 2, "hints ignored (plain and disabled)");
  for (int a = 0; a < 8; ++a) EXPECT_EQ(m.hints[0][a][1].pack(), 0, "slot of the pass's parity emptied");
  EXPECT_EQ(m.hints[0][5][0].valid, 1, "slot of the other parity kept");
  EXPECT_EQ(m.read(kRegHintUse, 10 * kCoreCyclesPerFrame).data, 2ull | (2ull << 32), "HINT_USE");
  EXPECT_EQ(m.read(kRegHintDiscards, 10 * kCoreCyclesPerFrame).data, 2ull << 32, "HINT_DISCARDS");
  int64_t hinted = 0;
  for (const GrantRecord& g : m.grants)
    if (g.frame == frame && g.hinted) hinted += g.hint_words;
  EXPECT_EQ(hinted, 1000, "hinted words in the grant records");

  // Pass 2 reads parity 0: allocation 5's hint, then HINT_USE holds that pass alone
  m.frame_start(2 * kFrameWords, 2 * kCoreCyclesPerFrame);
  m.run_passes(2 * kFrameWords);
  int len5 = 0;
  for (const MapAlloc& alloc : m.timeline[0][4].allocs)
    if (alloc.alloc == 5) len5 = alloc.len;
  // Fixed grants of 20 in maps 2 and 3 since no report: 400 - 40 is below the hint
  EXPECT_EQ(len5, 400, "hint for frame 4");
  EXPECT_EQ(m.read(kRegHintUse, 20 * kCoreCyclesPerFrame).data, 1ull | (3ull << 32), "HINT_USE after pass 2");
}

// An uncorrectable hint slot suppresses its allocation, records one UE with the parity in bit 16
// and is written good by the clear; a corrected one records a CE and is used
static void test_hint_errors() {
  std::printf("hints: stored and injected errors in hint slots, host window\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  setup_hint_port(m, 8, true);
  m.write(kRegCtrl, 1, 0xFF, 0);
  const uint32_t misc1 = kRecordBase + kRecordStride * kRecHint + kRregMisc1;
  const uint32_t pfgctl = kRecordBase + kRecordStride * kRecHint + kRregPfgctl;

  // Kind 4 on allocation 6's slot of parity 1: pass 0 (map frame 1) clears it and takes it
  m.write(misc1, 6 | (1u << 16), 0xFF, 0);
  m.write(pfgctl, 1 | (4 << 1), 0xFF, 0);
  EXPECT_EQ(m.read(pfgctl, 10).data & 0x10, 0x10, "PENDING on the hint record");
  m.frame_start(100, 200);
  m.run_passes(100);
  EXPECT_EQ(m.stored_error(kTableHint, 1, 6), kStoredDouble, "pass clear took the injection");
  ReadResult r = m.read(kTblHint + 16 * 6 + 8, 20000);
  EXPECT_EQ(r.resp, kRespSlverr, "host read of a bad hint slot");
  EXPECT_EQ(count_code(m, kCodeHostRead), 1, "HOST_READ on the hint record");

  // Pass 2 reads parity 1 again: UE, suppression, clear
  m.frame_start(kFrameWords, kCoreCyclesPerFrame);
  m.run_passes(kFrameWords);
  m.frame_start(2 * kFrameWords, 2 * kCoreCyclesPerFrame);
  m.run_passes(2 * kFrameWords);
  int ue = 0;
  for (const ErrorEvent& e : m.event_log)
    if (e.record == kRecHint && e.code == kCodeDoubleBit) {
      ue++;
      EXPECT_EQ(e.addr, 6 | (1u << 16), "ADDR of the UE: index and parity");
      EXPECT_EQ(e.source, kSerrHint, "SERR of the hint table");
    }
  EXPECT_EQ(ue, 1, "one UE for the bad slot");
  bool granted = false;
  for (const MapAlloc& alloc : m.timeline[0][3].allocs) granted = granted || alloc.alloc == 6;
  EXPECT_EQ(granted, false, "allocation 6 suppressed in frame 3");
  EXPECT_EQ(m.hint_count.suppressed, 1, "suppressed count");
  EXPECT_EQ(m.stored_error(kTableHint, 1, 6), kStoredClean, "the clear writes the slot good");
  m.frame_start(3 * kFrameWords, 3 * kCoreCyclesPerFrame);
  m.run_passes(3 * kFrameWords);
  m.frame_start(4 * kFrameWords, 4 * kCoreCyclesPerFrame);
  m.run_passes(4 * kFrameWords);
  granted = false;
  for (const MapAlloc& alloc : m.timeline[0][5].allocs) granted = granted || alloc.alloc == 6;
  EXPECT_EQ(granted, true, "allocation 6 granted at the next pass of the parity");
  EXPECT_EQ(count_code(m, kCodeDoubleBit), 1, "no further UE");
  EXPECT_EQ(m.read(kRegErrGsr, 5 * kCoreCyclesPerFrame).data >> kRecHint & 1, 1, "ERRGSR bit 12");

  // A read flip (kind 1) records a CE at the first slot that pass 1 reads and keeps its hint
  m.hints[0][0][0] = HintSlot{600, 6, true};
  m.write(pfgctl, 1 | (1 << 1), 0xFF, 5 * kCoreCyclesPerFrame);
  m.frame_start(5 * kFrameWords, 5 * kCoreCyclesPerFrame + 10);
  m.run_passes(5 * kFrameWords);
  EXPECT_EQ(count_code(m, kCodeSingleBit), 1, "CE of a corrected hint slot");
  EXPECT_EQ(m.event_log.back().addr, 0u, "CE at allocation 0, parity 0");
  // Maps 1 to 5 granted allocation 0 without a report since, so the report of frame 4 is lost
  // (age 4, not aged). Pass 4 granted it, so the floor is one frame of assured, 1,000 words,
  // above the 600 hinted words less the fixed 20.
  bool hint_taken = false;
  for (const GrantRecord& g : m.grants)
    if (g.frame == 5 && g.alloc == 0)
      hint_taken = g.hinted && g.hint_words == 600 && g.demand == 600 && g.lost && g.floor == 1000;
  EXPECT_EQ(hint_taken, true, "corrected slot used for the demand");
  EXPECT_EQ(m.timeline[0][6].allocs[0].len, 1020, "fixed 20 and the floor of 1,000 from the assured credit");

  // Window: read-only, zero filled, DECERR beyond the build, registers
  m.hints[0][2][1] = HintSlot{0x1234, 0x56, true};
  EXPECT_EQ(m.read(kTblHint + 16 * 2 + 8, 7 * kCoreCyclesPerFrame).data, 0x80561234ull, "window word 1");
  EXPECT_EQ(m.write(kTblHint + 16 * 2, 0, 0xFF, 0), kRespSlverr, "window write");
  EXPECT_EQ(m.write(kTblHint + 16 * 2, 0, 0x0F, 0), kRespSlverr, "partial window write");
  EXPECT_EQ(m.read(kTblHint + 16 * 64, 0).resp, kRespDecerr, "entry beyond the build");
  EXPECT_EQ(m.read(kTblHint + 16 * 1024, 0).resp, kRespDecerr, "port beyond the build");
  EXPECT_EQ(m.read(kTblStateHigh + 16 * 64, 0).resp, kRespDecerr, "state window past the build");
  EXPECT_EQ(m.write(kRegHints, 5, 0xFF, 0), kRespOkay, "write to HINTS ignored");
  EXPECT_EQ(m.read(kRegErrDevId, 0).data, 13, "ERRDEVID");
  EXPECT_EQ(bits(m.read(kRegId, 0).data, 31, 24), 0x12, "ID version");
  EXPECT_EQ(m.read(kRecordBase + kRecordStride * kRecHint + kRregFr, 0).data, 0x1AD, "FR of the hint record");
}

// A port that runs no pass of a hint parity for 254 frame starts takes no hint of that parity
// in its next pass, as in frame numbers. No report comes, so passes 2 to 9 find the reports of
// the fixed grants lost (age 8). The first pass after the pause owes no report (d above LEAD + 2)
// and has no grant in flight, so it takes up the lost-report grant of one frame of assured,
// 1,000 words, which the hint of 2,000 covers when it is taken.
static void test_hint_gap() {
  std::printf("hints: no hint is taken after 254 frames without a pass of its parity\n");
  BuildParams params{1, 32, 64};
  const uint32_t last_pass = 9;
  for (uint32_t skipped = 249; skipped <= 258; ++skipped) {
    Model m(params);
    setup_hint_port(m, 2, true);
    m.write(kRegCtrl, 1, 0xFF, 0);
    std::vector<uint32_t> passes;
    const uint32_t first = last_pass + 1 + skipped;
    for (uint32_t f = 0; f < first; ++f) {
      if (f == last_pass + 1) m.write(kPortBase + kPregCtrl, 0, 0xFF, 0);
      m.frame_start(f * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
      if (f <= last_pass) passes.push_back(f);
    }
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    auto hgap = [&](uint32_t f) {
      for (auto it = passes.rbegin(); it != passes.rend(); ++it)
        if (((*it + 1) & 1) == ((f + 1) & 1)) return f - *it >= 254;
      return f + 1 >= 254;
    };
    const std::string what = std::to_string(skipped) + " ticks without a pass: ";
    for (uint32_t f = first; f <= first + 1; ++f) {
      m.hints[0][0][(f + 1) & 1] = HintSlot{2000, (f + 1) & 0xFF, true};
      m.frame_start(f * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
      m.run_passes(f * kFrameWords);
      const MapFrame& map = m.timeline[0][f + 1];
      int len = map.allocs.empty() ? 0 : map.allocs[0].len;
      const int without_hint = f == first ? 1020 : 20;
      EXPECT_EQ(len, hgap(f) ? without_hint : 2000, (what + "grant of pass " + std::to_string(f - first)).c_str());
      for (const GrantRecord& g : m.grants)
        if (g.alloc == 0 && g.frame == f) {
          EXPECT_EQ(g.carried, f == first,
                    (what + "lost-report grant carried in pass " + std::to_string(f - first)).c_str());
          EXPECT_EQ(g.floor, f == first ? 1000 : 0, (what + "floor of pass " + std::to_string(f - first)).c_str());
        }
      EXPECT_EQ(m.hints[0][0][(f + 1) & 1].valid, 0, (what + "hint slot emptied").c_str());
      passes.push_back(f);
    }
  }
}

// A pass whose tick leaves H unchanged, after a lowered lead, reads and empties no hint slot,
// so the hint is used by the pass that builds its frame
static void test_hint_lowered_lead() {
  std::printf("hints: passes of a lowered lead leave the hint table alone\n");
  BuildParams params{1, 32, 64};
  Model m(params);
  setup_hint_port(m, 2, true);
  m.write(kPortBase + kPregCtrl, 0, 0xFF, 0);
  m.write(kRegCtrl, 1 | (2 << 1), 0xFF, 0);
  for (uint32_t f = 0; f < 3; ++f) {
    m.frame_start(f * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
    m.run_passes(f * kFrameWords);
  }
  EXPECT_EQ(m.hint_frame(), 6, "H at lead 2");
  m.hints[0][0][0] = HintSlot{3000, 6, true};
  m.hints[0][1][0] = HintSlot{3100, 4, true};
  m.write(kRegCtrl, 1, 0xFF, 0);
  m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
  for (uint32_t f = 3; f < 5; ++f) {
    m.frame_start(f * kFrameWords, int64_t(f) * kCoreCyclesPerFrame);
    m.run_passes(f * kFrameWords);
    EXPECT_EQ(m.hint_frame(), 6, "H held after the lowered lead");
    const MapFrame& map = m.timeline[0][f + 1];
    EXPECT_EQ(map.allocs.size(), 2, "port visited by the pass");
    EXPECT_EQ(map.allocs.empty() ? 0 : map.allocs[std::min<size_t>(1, map.allocs.size() - 1)].len, 20,
              "hint stamped with the pass's frame not used");
  }
  EXPECT_EQ(m.hints[0][0][0].valid, 1, "hint for frame 6 kept");
  EXPECT_EQ(m.hints[0][1][0].valid, 1, "hint for frame 4 kept");
  EXPECT_EQ(m.read(kRegHintUse, 10 * kCoreCyclesPerFrame).data, 0, "nothing used");
  m.frame_start(5 * kFrameWords, 5 * kCoreCyclesPerFrame);
  m.run_passes(5 * kFrameWords);
  EXPECT_EQ(m.hint_frame(), 7, "H advances again");
  // Maps 4 and 5 granted the fixed 20 words each since no report: 3000 - 40 is below the hint
  EXPECT_EQ(m.timeline[0][6].allocs[0].len, 3000, "hint used by the pass that builds frame 6");
  EXPECT_EQ(m.hints[0][1][0].valid, 0, "stale hint emptied by that pass");
}

// One port whose passes run frame by frame, with reports, hints and a small ONU queue for the
// grant accounting cases. Allocation a's ONU is ONU a, with an overhead of 26 words (guard 16,
// preamble 8, two delimiter words) and 2 report words.
struct RecordBench {
  BuildParams params{1, 32, 64};
  Model m{params};
  int lead = 0;
  uint32_t frame = 0;
  // ONU queues and their arrivals before the burst of a frame
  std::map<int, int64_t> queue;
  std::map<std::pair<int, uint32_t>, int64_t> arrivals;

  RecordBench(int map_lead, uint32_t capacity, uint32_t age_limit = 15) : lead(map_lead) {
    m.set_init_done(true);
    for (int o = 0; o < 4; ++o) write_onu(m, 0, o, 8, 1, 100);
    m.write(kPortBase + kPregCapacity, capacity, 0xFF, 0);
    m.write(kPortBase + kPregBurst, 16 | (16u << 8) | (age_limit << 24), 0xFF, 0);
    m.write(kPortBase + kPregCtrl, 1, 0xFF, 0);
    m.write(kRegCtrl, 1 | (map_lead << 1), 0xFF, 0);
  }
  int64_t now() const { return frame == 0 ? 0 : int64_t(frame) * kCoreCyclesPerFrame - 1000; }
  void sla(int a, uint32_t fixed, uint32_t assured, bool coop, uint32_t poll = 0, bool enable = true) {
    SlaEntry s;
    s.fixed = fixed;
    s.assured = assured;
    s.onu = a;
    s.poll = poll;
    s.coop = coop;
    s.enable = enable;
    write_sla(m, 0, a, s);
    m.write(kRegCommit, 1, 0xFF, now());
  }
  void sla_excess(int a, uint32_t fixed, uint32_t assured, uint32_t nonassured, uint32_t weight, bool coop,
                  uint32_t poll = 0) {
    SlaEntry s;
    s.fixed = fixed;
    s.assured = assured;
    s.nonassured = nonassured;
    s.weight = weight;
    s.onu = a;
    s.poll = poll;
    s.coop = coop;
    s.enable = true;
    write_sla(m, 0, a, s);
    m.write(kRegCommit, 1, 0xFF, now());
  }
  void set_lead(int value) {
    lead = value;
    m.write(kRegCtrl, (m.ctrl & 1) | (value << 1), 0xFF, now());
  }
  void onu_active(int o, bool active) {
    OnuEntry e = m.onu[0][o];
    e.active = active;
    m.write(kTblOnu + 8 * o, e.pack(), 0xFF, now());
  }
  uint32_t map_frame() const { return frame + 1 + lead; }
  // Report of frame F - 1 for the next pass, and a hint for its map frame
  void report(int a, uint32_t occupancy) { m.slots[0][a][(frame - 1) & 1] = ReportSlot{occupancy, (frame - 1) & 0xFF, true}; }
  void report_queue(int a) { report(a, static_cast<uint32_t>(queue[a])); }
  void hint(int a, uint32_t words) { m.hints[0][a][map_frame() & 1] = HintSlot{words, map_frame() & 0xFF, true}; }

  // The tick and pass of the next frame, then the ONUs' bursts of that frame
  void run() {
    m.frame_start(int64_t(frame) * kFrameWords, int64_t(frame) * kCoreCyclesPerFrame);
    m.run_passes(int64_t(frame) * kFrameWords);
    for (auto& entry : queue) {
      entry.second += arrivals[{entry.first, frame}];
      entry.second -= std::min<int64_t>(entry.second, granted(entry.first, frame));
    }
    frame++;
  }
  // A tick that comes while the pass of the tick before may still run, taken as an overrun
  void overrun() {
    m.frame_start(int64_t(frame - 1) * kFrameWords + 1000, int64_t(frame - 1) * kCoreCyclesPerFrame + 1600);
    m.resolve_tick(true);
    m.run_passes(int64_t(frame - 1) * kFrameWords + 1000);
    frame++;
  }
  int granted(int a, uint32_t map) const {
    auto found = m.timeline[0].find(map);
    if (found == m.timeline[0].end()) return 0;
    for (const MapAlloc& alloc : found->second.allocs)
      if (alloc.alloc == a) return alloc.len;
    return 0;
  }
  // Demand of the allocation in a pass, or -1 when it was not active
  int64_t demand(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.demand;
    return -1;
  }
  // Demand that the excess shares in a pass, or -1 when the allocation was not active
  int64_t excess_demand(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.excess_demand;
    return -1;
  }
  // Whether the pass found the report of frame F - 1 lost (owed and not fresh)
  bool lost(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.lost;
    return false;
  }
  // Floor of the pass's lost report, 0 where the lost-report rule did not apply, or -1 when the
  // allocation was not active
  int64_t floor(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.floor;
    return -1;
  }
  // Whether the pass took up the lost-report grant with no report lost
  bool carried(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.carried;
    return false;
  }
  // Why pass 1 shortened the allocation in a pass, or -1 when it was not active
  int short_reason(int a, uint32_t pass) const {
    for (const GrantRecord& g : m.grants)
      if (g.alloc == a && g.frame == pass) return g.short_reason;
    return -1;
  }
  const StateEntry& state(int a) const { return m.state[0][a]; }
};

// The record's stamp, grants and hinted words against the expected ones
static void expect_record(const StateEntry& t, uint32_t stamp, std::vector<uint32_t> g, std::vector<uint32_t> h,
                          const std::string& what) {
  EXPECT_EQ(t.stamp, stamp & 0xFF, (what + ": stamp").c_str());
  for (int i = 0; i < kRecordFrames; ++i) {
    EXPECT_EQ(t.g[i], g[i], (what + ": grant of entry " + std::to_string(i)).c_str());
    EXPECT_EQ(t.h[i], h[i], (what + ": hinted words of entry " + std::to_string(i)).c_str());
  }
}

static void expect_settled(const RecordBench& b, const std::string& what) {
  EXPECT_EQ(b.m.undecided.size(), 0, (what + ": nothing left undecided").c_str());
}

// A volume of 600 words reported once in frame 2, whose next 3, 4 or 6 reports are missing, so
// that the newest good report is older than the record. Assured credit of 100 a frame (400 at
// most) spreads the grant over maps 4 + LEAD to 6 + LEAD as 400, 100 and 100, and no word of the
// volume is granted twice when the reports come back, at every lead. The reports of frames 4 +
// LEAD on are lost, because their maps held grants, and those after the volume find the estimate
// spent and are granted the assured words of the frames since the last grant. At leads 0 and 1
// that is one frame, 100 words, for each of passes 6 to 3 + lost (maps 7 + LEAD on). At lead 2
// map 5 held no grant, so pass 6 owes no report and grants nothing, and the lost report of pass 7
// is granted two frames, 200 words in map 10, and those of passes 8 and 9 one frame each. The
// first fresh report shows the words of the recorded maps after its frame less those grants.
static void test_record_volume_once() {
  std::printf("grant accounting: a volume granted once, its reports missing for 3 to 6 frames\n");
  for (int lead = 0; lead <= 2; ++lead)
    for (uint32_t lost : {3u, 4u, 6u}) {
      const std::string what = "lead " + std::to_string(lead) + ", " + std::to_string(lost) + " reports lost";
      RecordBench b(lead, kFrameWords);
      b.sla(0, 0, 100, false);
      b.queue[0] = 0;
      b.arrivals[{0, 2}] = 600;
      const uint32_t resume = 4 + lost;

      // Grants of the lost reports after the volume, by map, and those of them in the record of
      // the first fresh report (maps resume to resume + LEAD)
      std::map<uint32_t, int> lost_grants;
      for (uint32_t pass = 6; pass < resume; ++pass) {
        if (lead < 2) lost_grants[pass + 1 + lead] = 100;
        if (lead == 2 && pass >= 7 && pass <= 9) lost_grants[pass + 3] = pass == 7 ? 200 : 100;
      }
      int recorded = 0;
      for (const auto& entry : lost_grants)
        if (entry.first >= resume && entry.first <= resume + lead) recorded += entry.second;

      for (uint32_t f = 0; f < 16; ++f) {
        if (f >= 1 && !(f >= 4 && f < resume)) b.report_queue(0);
        b.run();
        if (f == 6) {
          // State copy of passes 4 to 6: the report of frame 2 and the sums since it
          EXPECT_EQ(b.state(0).occ, 600, (what + ": occupancy of the newest good report").c_str());
          EXPECT_EQ(b.state(0).gsince, lead < 2 ? 700 : 600, (what + ": words granted since that report").c_str());
          EXPECT_EQ(b.state(0).age, 2 - lead, (what + ": age, lost reports of frames 4 + LEAD to 5").c_str());
          expect_record(b.state(0), 7 + lead, {lead < 2 ? 100u : 0u, 100, 100}, {0, 0, 0}, what + " after pass 6");
        }
        if (f == resume) {
          EXPECT_EQ(b.state(0).age, 0, (what + ": report fresh again").c_str());
          EXPECT_EQ(b.state(0).gsince, b.state(0).occ + recorded,
                    (what + ": the record's maps hold the words reported and the lost reports' grants").c_str());
        }
      }
      EXPECT_EQ(b.state(0).occ, 0, (what + ": queue reported empty").c_str());
      const int64_t demands[6] = {0, 0, 0, 600, 200, 100};
      for (uint32_t pass = 0; pass < 16; ++pass) {
        const std::string which = std::to_string(pass);
        EXPECT_EQ(b.demand(0, pass), pass < 6 ? demands[pass] : 0, (what + ": demand of pass " + which).c_str());
        const bool lost_pass = pass >= 5u + lead && pass < resume;
        EXPECT_EQ(b.lost(0, pass), lost_pass, (what + ": report lost in pass " + which).c_str());
        const int64_t floor = !lost_pass ? 0 : lead == 2 && pass == 7 ? 200 : 100;
        EXPECT_EQ(b.floor(0, pass), floor, (what + ": floor of pass " + which).c_str());
      }
      int total = 0;
      for (uint32_t map = 1; map <= 16u + lead; ++map) {
        const auto found = lost_grants.find(map);
        const int after_loss = found != lost_grants.end() ? found->second : 0;
        const int expected = map == 4u + lead ? 400 : map == 5u + lead || map == 6u + lead ? 100 : after_loss;
        EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
        total += b.granted(0, map);
      }
      const int after = lead < 2 ? 100 * (lost - 2) : lost == 3 ? 0 : lost == 4 ? 200 : 400;
      EXPECT_EQ(total, 600 + after, (what + ": the volume once, and the lost reports' grants after it").c_str());
      expect_settled(b, what);
    }
}

// A cooperative allocation hinted 300 words that arrive before its burst in frame 6, granted at
// most 100 words a frame (capacity 128 less 28 of overhead). The hinted words stay in the demand
// through the record until the reports show them, at every lead.
static void test_record_hint_shortened() {
  std::printf("grant accounting: hinted words kept by a shortened allocation\n");
  for (int lead = 0; lead <= 2; ++lead) {
    const std::string what = "lead " + std::to_string(lead);
    RecordBench b(lead, 128);
    b.sla(0, 0, 1000, true);
    b.queue[0] = 0;
    b.arrivals[{0, 6}] = 300;
    const uint32_t hinted_pass = 5 - lead;
    for (uint32_t f = 0; f < 14; ++f) {
      if (f >= 1) b.report_queue(0);
      if (f == hinted_pass) b.hint(0, 300);
      b.run();
      if (f == hinted_pass) {
        expect_record(b.state(0), 6, {100, 0, 0}, {300, 0, 0}, what + " after the hinted pass");
        EXPECT_EQ(b.state(0).hsince, 300, (what + ": hinted words since the report").c_str());
      }
    }
    EXPECT_EQ(b.demand(0, hinted_pass), 300, (what + ": demand of the hinted pass").c_str());
    EXPECT_EQ(b.demand(0, hinted_pass + 1), 200, (what + ": demand after one grant of 100").c_str());
    EXPECT_EQ(b.demand(0, hinted_pass + 2), 100, (what + ": demand after two grants of 100").c_str());
    for (uint32_t map = 1; map <= 14 + lead; ++map)
      EXPECT_EQ(b.granted(0, map), map >= 6 && map <= 8 ? 100 : 0, (what + ": grant in map " + std::to_string(map)).c_str());
    EXPECT_EQ(b.queue[0], 0, (what + ": queue emptied").c_str());
    expect_settled(b, what);
  }
}

// The first passes at lead 2: pass 8 takes a report of 300, pass 9 one of 500 less map 11's 300.
// The record then holds map 12 (200) and map 11 (300), with gsince 500.
static void record_warm_up(RecordBench& b, const std::string& what) {
  b.sla(0, 0, 1000, false);
  for (uint32_t f = 0; f < 10; ++f) {
    if (f == 8) b.report(0, 300);
    if (f == 9) b.report(0, 500);
    b.run();
  }
  EXPECT_EQ(b.granted(0, 11), 300, (what + ": grant in map 11").c_str());
  EXPECT_EQ(b.granted(0, 12), 200, (what + ": grant in map 12").c_str());
  expect_record(b.state(0), 12, {200, 300, 0}, {0, 0, 0}, what + " after pass 9");
  EXPECT_EQ(b.state(0).gsince, 500, (what + ": gsince after pass 9").c_str());
}

// A port that runs no pass for 251 to 258 frames at lead 2. From 252 on the first pass finds its
// parity unread for 254 frame starts, so gap is set and no report is fresh. From 253 on the other
// parity's count is at 254 as well, so stale is set and the record is cleared, also where the stamp
// has wrapped to 1, 2 or 3 frames before the map frame. The sums of the report of frame 8 give a
// demand of 0. No pass built map F - 1 (d is above LEAD + 2, or stale is set), so no report was
// owed and the age stays 0. The second pass has gap alone, which keeps the record.
static void test_record_gap() {
  std::printf("grant accounting: the record after a port ran no pass for 251 to 258 frames\n");
  for (uint32_t idle : {251u, 252u, 256u, 257u, 258u}) {
    const std::string what = std::to_string(idle) + " frames without a pass";
    RecordBench b(2, kFrameWords);
    record_warm_up(b, what);
    b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
    for (uint32_t i = 0; i < idle; ++i) b.run();
    b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
    const uint32_t first = b.frame;
    EXPECT_EQ((b.map_frame() - 12) & 0xFF, (idle + 1) & 0xFF, (what + ": distance of the stamp").c_str());
    b.report(0, 700);
    b.run();
    const bool gap = idle >= 252;
    const bool stale = idle >= 253;
    EXPECT_EQ(b.m.pass_gap(0), gap, (what + ": gap of the first pass").c_str());
    EXPECT_EQ(b.m.pass_stale(0), stale, (what + ": stale in the first pass").c_str());
    if (gap) {
      EXPECT_EQ(b.lost(0, first), false, (what + ": no report owed").c_str());
      EXPECT_EQ(b.state(0).age, 0, (what + ": age kept").c_str());
      EXPECT_EQ(b.demand(0, first), 0, (what + ": demand from the sums of the report of frame 8").c_str());
      expect_record(b.state(0), first + 3, {0, 0, 0}, {0, 0, 0}, what + ": record cleared");
    } else {
      EXPECT_EQ(b.demand(0, first), 700, (what + ": fresh report, nothing in the record").c_str());
      expect_record(b.state(0), first + 3, {700, 0, 0}, {0, 0, 0}, what + ": record moved on by 252");
    }

    // The second pass reads the parity that pass 8 read last, 254 frame starts before, so gap is
    // set. The first pass restarted the other count, so stale is clear and the record moves on.
    b.run();
    EXPECT_EQ(b.m.pass_gap(0), true, (what + ": gap of the second pass").c_str());
    EXPECT_EQ(b.m.pass_stale(0), false, (what + ": no stale in the second pass").c_str());
    EXPECT_EQ(b.demand(0, first + 1), 0, (what + ": demand of the second pass").c_str());
    expect_record(b.state(0), first + 4, {0, gap ? 0u : 700u, 0}, {0, 0, 0}, what + ": record kept by the second pass");

    // After 251 frames the report of frame F + 1 shows the 700 words that map F + 3 drains and
    // 300 more, and the record still holds map F + 3, so only the 300 are granted
    b.report(0, gap ? 700 : 1000);
    b.run();
    EXPECT_EQ(b.m.pass_gap(0), false, (what + ": no gap in the third pass").c_str());
    EXPECT_EQ(b.demand(0, first + 2), gap ? 700 : 300, (what + ": demand of the third pass").c_str());
    EXPECT_EQ(b.granted(0, first + 5), gap ? 700 : 300, (what + ": grant of the third pass").c_str());
    if (!gap) expect_record(b.state(0), first + 5, {300, 0, 700}, {0, 0, 0}, what + ": record after the third pass");
    expect_settled(b, what);
  }
}

// The same warm-up, then the allocation inactive (its ONU inactive) for 256 to 300 frames while
// the port runs every pass, so no gap is set. Every pass moves the record on with no grant, so
// the report after it is taken whole: a stamp left at map 12 would have wrapped to 1 or 2
// frames before the map frame at 256 and 257 frames.
static void test_record_inactive() {
  std::printf("grant accounting: an allocation inactive for 256 to 300 frames\n");
  for (uint32_t idle : {256u, 257u, 258u, 300u}) {
    const std::string what = "inactive for " + std::to_string(idle) + " frames";
    RecordBench b(2, kFrameWords);
    record_warm_up(b, what);
    b.onu_active(0, false);
    b.run();
    StateEntry moved = b.state(0);
    EXPECT_EQ(moved.occ, 500, (what + ": occupancy as read").c_str());
    EXPECT_EQ(moved.gsince, 500, (what + ": gsince as read").c_str());
    EXPECT_EQ(moved.age, 0, (what + ": age as read").c_str());
    EXPECT_EQ(moved.since, 0, (what + ": since as read").c_str());
    expect_record(moved, 13, {0, 200, 300}, {0, 0, 0}, what + ": record moved on by one frame");
    for (uint32_t i = 1; i < idle; ++i) b.run();
    expect_record(b.state(0), b.frame + 2, {0, 0, 0}, {0, 0, 0}, what + ": record at the last inactive pass");
    b.onu_active(0, true);
    const uint32_t first = b.frame;
    b.report(0, 700);
    b.run();
    EXPECT_EQ(b.m.pass_gap(0), false, (what + ": no gap").c_str());
    EXPECT_EQ(b.demand(0, first), 700, (what + ": fresh report taken whole").c_str());
    EXPECT_EQ(b.granted(0, first + 3), 700, (what + ": grant of the first active pass").c_str());
    expect_settled(b, what);
  }
}

// Passes that build no map: a port disabled for one frame and then two at lead 1, DBA_ENABLE
// clear for one tick at lead 2, and an overrun tick at lead 0. Each fresh report takes the
// grants of the maps after its frame that a pass built, and the frames that no pass built hold 0.
static void test_record_missing_passes() {
  std::printf("grant accounting: skipped passes, a disabled port and an overrun tick\n");
  {
    const std::string what = "port disabled at lead 1";
    RecordBench b(1, kFrameWords);
    b.sla(0, 0, 1000, false);
    b.run();
    b.report(0, 100);
    b.run();
    b.report(0, 300);
    b.run();
    expect_record(b.state(0), 4, {200, 100, 0}, {0, 0, 0}, what + " after pass 2");
    b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
    b.run();
    b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
    // Pass 4 builds map 6: d = 2, so map 4 (200) is kept and map 5 was never built
    b.report(0, 250);
    b.run();
    EXPECT_EQ(b.demand(0, 4), 50, (what + ": demand after one skipped pass").c_str());
    expect_record(b.state(0), 6, {50, 0, 200}, {0, 0, 0}, what + ": record after d = 2");
    b.report(0, 260);
    b.run();
    EXPECT_EQ(b.demand(0, 5), 210, (what + ": demand at d = 1 after the skip").c_str());
    expect_record(b.state(0), 7, {210, 50, 0}, {0, 0, 0}, what + " after pass 5");
    // Two skipped passes: pass 8 builds map 10 at d = 3 and keeps nothing
    b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
    b.run();
    b.run();
    b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
    b.report(0, 500);
    b.run();
    EXPECT_EQ(b.demand(0, 8), 500, (what + ": demand after two skipped passes").c_str());
    expect_record(b.state(0), 10, {500, 0, 0}, {0, 0, 0}, what + ": record after d = 3");
    expect_settled(b, what);
  }
  {
    const std::string what = "DBA_ENABLE clear at lead 2";
    RecordBench b(2, kFrameWords);
    b.sla(0, 0, 1000, false);
    const uint32_t occupancy[4] = {0, 100, 300, 600};
    for (uint32_t f = 0; f < 4; ++f) {
      if (f > 0) b.report(0, occupancy[f]);
      b.run();
    }
    expect_record(b.state(0), 6, {300, 200, 100}, {0, 0, 0}, what + " after pass 3");
    b.m.write(kRegCtrl, 2 << 1, 0xFF, b.now());
    b.run();
    b.m.write(kRegCtrl, 1 | (2 << 1), 0xFF, b.now());
    // Pass 5 builds map 8 at d = 2: maps 6 (300) and 5 (200) lie after frame 4, map 4 does not
    b.report(0, 700);
    b.run();
    EXPECT_EQ(b.demand(0, 5), 200, (what + ": demand after the tick without a pass").c_str());
    expect_record(b.state(0), 8, {200, 0, 300}, {0, 0, 0}, what + ": record after d = 2");
    b.report(0, 800);
    b.run();
    EXPECT_EQ(b.demand(0, 6), 300, (what + ": demand at d = 1").c_str());
    expect_record(b.state(0), 9, {300, 200, 0}, {0, 0, 0}, what + " after pass 6");
    expect_settled(b, what);
  }
  {
    const std::string what = "overrun tick at lead 0";
    RecordBench b(0, kFrameWords);
    b.sla(0, 0, 1000, false);
    b.run();
    b.report(0, 100);
    b.run();
    b.report(0, 150);
    b.run();
    expect_record(b.state(0), 3, {50, 100, 0}, {0, 0, 0}, what + " after pass 2");
    b.overrun();
    EXPECT_EQ(b.m.overruns, 1, (what + ": overrun counted").c_str());
    // Pass 4 builds map 5 at d = 2: map 4 was never built, so nothing is kept
    b.report(0, 400);
    b.run();
    EXPECT_EQ(b.demand(0, 4), 400, (what + ": demand after the overrun").c_str());
    expect_record(b.state(0), 5, {400, 0, 50}, {0, 0, 0}, what + ": record after d = 2");
    b.report(0, 450);
    b.run();
    EXPECT_EQ(b.demand(0, 5), 50, (what + ": demand at d = 1").c_str());
    expect_record(b.state(0), 6, {50, 400, 0}, {0, 0, 0}, what + " after pass 5");
    expect_settled(b, what);
  }
}

// MAP_LEAD raised from 0 to 1 and to 2 at tick 3, and lowered from 2 to 1 and to 0. A raised
// lead skips map frames, which hold 0; a lowered one skips the port until its frames pass the
// last one mapped, and the record stays as it was until then.
static void test_record_lead_change() {
  std::printf("grant accounting: MAP_LEAD raised and lowered\n");
  for (int raised = 1; raised <= 2; ++raised) {
    const std::string what = "lead raised from 0 to " + std::to_string(raised);
    RecordBench b(0, kFrameWords);
    b.sla(0, 0, 1000, false);
    b.run();
    b.report(0, 100);
    b.run();
    b.report(0, 250);
    b.run();
    expect_record(b.state(0), 3, {150, 100, 0}, {0, 0, 0}, what + " after pass 2");
    b.set_lead(raised);
    // Pass 3 builds map 4 + raised at d = 1 + raised: map 3 (150) lies after frame 2
    b.report(0, 400);
    b.run();
    EXPECT_EQ(b.demand(0, 3), 250, (what + ": demand of the first pass").c_str());
    if (raised == 1)
      expect_record(b.state(0), 5, {250, 0, 150}, {0, 0, 0}, what + ": record after d = 2");
    else
      expect_record(b.state(0), 6, {250, 0, 0}, {0, 0, 0}, what + ": record after d = 3");
    b.report(0, 500);
    b.run();
    EXPECT_EQ(b.demand(0, 4), 250, (what + ": demand of the second pass").c_str());
    expect_record(b.state(0), 5 + raised, {250, 250, 0}, {0, 0, 0}, what + " after pass 4");
    expect_settled(b, what);
  }
  for (int lowered = 0; lowered <= 1; ++lowered) {
    const std::string what = "lead lowered from 2 to " + std::to_string(lowered);
    RecordBench b(2, kFrameWords);
    b.sla(0, 0, 1000, false);
    b.run();
    b.report(0, 100);
    b.run();
    b.report(0, 300);
    b.run();
    expect_record(b.state(0), 5, {200, 100, 0}, {0, 0, 0}, what + " after pass 2");
    b.set_lead(lowered);
    // Passes that would build map 5 or an earlier one skip the port and leave its state
    const uint32_t resume = 5 - lowered;
    while (b.frame < resume) {
      b.report(0, 999);
      b.run();
      EXPECT_EQ(b.demand(0, b.frame - 1), -1, (what + ": port skipped by pass " + std::to_string(b.frame - 1)).c_str());
      expect_record(b.state(0), 5, {200, 100, 0}, {0, 0, 0}, what + ": record left by the skipped pass");
    }
    // The first pass builds map 6 at d = 1 and keeps map 5, and at lead 1 map 4 as well
    b.report(0, 450);
    b.run();
    EXPECT_EQ(b.demand(0, resume), lowered ? 150 : 250, (what + ": demand of the first pass").c_str());
    expect_record(b.state(0), 6, {lowered ? 150u : 250u, 200, 100}, {0, 0, 0}, what + ": record after d = 1");
    expect_settled(b, what);
  }
}

// An aged report (AGE_LIMIT 1) limits only the excess: the assured 100 a frame is granted
// against the estimate, the excess demand is the hinted words alone, and the sums keep running
// until the next fresh report. Non-assured 100 at weight 1, so a report not aged adds 100. Map 1
// held no grant, so pass 2 keeps the age at 0. The reports of frames 2 and 3 are lost (ages 1
// and 2), and only the second is aged.
static void test_record_aged() {
  std::printf("grant accounting: an aged report\n");
  RecordBench b(0, kFrameWords, 1);
  b.sla_excess(0, 0, 100, 100, 1, true);
  b.run();
  b.report(0, 1000);
  b.run();
  EXPECT_EQ(b.demand(0, 1), 1000, "fresh report");
  EXPECT_EQ(b.granted(0, 2), 300, "two frames of assured credit and 100 non-assured");
  b.run();
  EXPECT_EQ(b.lost(0, 2), false, "map 1 held no grant, so no report was owed");
  EXPECT_EQ(b.state(0).age, 0, "age kept");
  EXPECT_EQ(b.demand(0, 2), 700, "1000 less the 300 granted");
  EXPECT_EQ(b.excess_demand(0, 2), 700, "the excess shares the estimate");
  EXPECT_EQ(b.granted(0, 3), 200, "assured and non-assured");

  // Check the lost reports, the second one aged
  b.hint(0, 50);
  b.run();
  EXPECT_EQ(b.lost(0, 3), true, "report of frame 2 lost");
  EXPECT_EQ(b.demand(0, 3), 550, "lost report of age 1: 1000 + 50 hinted - 500 granted");
  EXPECT_EQ(b.excess_demand(0, 3), 550, "age 1, not aged: the excess shares the estimate");
  EXPECT_EQ(b.granted(0, 4), 200, "assured and non-assured at age 1");
  b.run();
  EXPECT_EQ(b.lost(0, 4), true, "report of frame 3 lost");
  EXPECT_EQ(b.demand(0, 4), 350, "aged report without a hint: 1000 + 50 - 700");
  EXPECT_EQ(b.excess_demand(0, 4), 0, "aged report without a hint: no excess");
  EXPECT_EQ(b.granted(0, 5), 100, "assured credit alone");
  EXPECT_EQ(b.state(0).age, 2, "age");
  EXPECT_EQ(b.state(0).gsince, 800, "gsince keeps running");
  EXPECT_EQ(b.state(0).hsince, 50, "hsince keeps running");
  expect_record(b.state(0), 5, {100, 200, 200}, {0, 50, 0}, "record after the lost reports");

  // Check the fresh report after them
  b.report(0, 350);
  b.run();
  EXPECT_EQ(b.demand(0, 5), 250, "fresh report after the aged ones: 350 less map 5");
  EXPECT_EQ(b.excess_demand(0, 5), 250, "fresh report: the excess shares the estimate again");
  EXPECT_EQ(b.granted(0, 6), 200, "assured and non-assured again");
  EXPECT_EQ(b.state(0).gsince, 300, "gsince from the record");
  EXPECT_EQ(b.state(0).hsince, 0, "hsince from the record");
  EXPECT_EQ(b.state(0).age, 0, "age of the fresh report");
  expect_settled(b, "aged report");
}

// MAP_LEAD 2, capacity 20,000 and the BURST reset values (AGE_LIMIT 4). Assured 95, poll 4, no
// excess weight. A poll of 16 at pass 3 lands in map 6, whose burst reports 3,637 words, read by
// pass 7, which grants the four frames of assured credit, 380, in map 10. Maps 7 to 9 hold no
// grant, so frames 7 to 9 carry no report and passes 8 to 10 keep the age at 0. The reports of
// frames 10 and 11 fail their CRC and the bursts of frames 12 and 13 are missing, so no slot is
// written for them, and the report of frame 14 (7,338 words) is read by pass 15. Passes 11 to 14
// find these four reports lost (ages 1 to 4, none aged) while the estimate is thousands of words,
// above the floor of one frame, and grant the assured 95 each, so maps 15 to 18 carry 380.
static void test_record_aged_lead2() {
  std::printf("grant accounting: lost reports after a poll at lead 2\n");
  RecordBench b(2, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  for (uint32_t f = 0; f < 16; ++f) {
    if (f == 7) b.report(0, 3637);
    if (f == 15) b.report(0, 7338);
    b.run();
    if (f == 10) EXPECT_EQ(b.state(0).age, 0, "age after passes 8 to 10, no report owed");
    if (f == 14) EXPECT_EQ(b.state(0).age, 4, "age after pass 14, not aged");
  }
  const int64_t demands[16] = {0, 0, 0, 0, 0, 0, 0, 3637, 3257, 3162, 3067, 2972, 2877, 2782, 2687, 7053};
  for (uint32_t pass = 0; pass < 16; ++pass) {
    const std::string which = std::to_string(pass);
    const bool lost_pass = pass >= 11 && pass <= 14;
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("demand of pass " + which).c_str());
    EXPECT_EQ(b.excess_demand(0, pass), demands[pass], ("excess demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), lost_pass, ("report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), lost_pass ? 95 : 0, ("floor of pass " + which).c_str());
  }
  for (uint32_t map = 1; map <= 18; ++map) {
    const int expected = map == 6 ? 16 : map == 10 ? 380 : map >= 11 ? 95 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
  }
  int lost_span = 0;
  for (uint32_t map = 15; map <= 18; ++map) lost_span += b.granted(0, map);
  EXPECT_EQ(lost_span, 380, "maps 15 to 18 carry four frames of assured");
  EXPECT_EQ(b.state(0).age, 0, "report of frame 14 fresh");
  EXPECT_EQ(b.state(0).gsince, 380, "gsince: the record's maps 15 to 17 and map 18");
  expect_settled(b, "lost reports at lead 2");
}

// Steady service at lead 0, capacity 656 and AGE_LIMIT 4. Allocations 0 and 1 each have assured
// 100 and non-assured 1,000 at weight 1, and both report 5,000 words. Each burst costs 28 words,
// so the excess of 400 is shared 200 and 200. Allocation 0's reports are lost after frame 2, so
// its report is aged at passes 8 to 12: it keeps its assured 100 against the estimate, its excess
// demand is 0 without a hint, and allocation 1 takes the whole excess of 400. The lost-report
// grant goes on through the aged passes, with a floor of one frame, 100, below the estimate.
static void test_record_aged_excess() {
  std::printf("grant accounting: an aged report leaves the excess to another allocation\n");
  RecordBench b(0, 656, 4);
  b.sla_excess(0, 0, 100, 1000, 1, false);
  b.sla_excess(1, 0, 100, 1000, 1, false);
  for (uint32_t f = 0; f < 14; ++f) {
    if (f >= 1 && (f <= 3 || f >= 13)) b.report(0, 5000);
    if (f >= 1) b.report(1, 5000);
    b.run();
  }
  const int64_t demands[14] = {0, 5000, 4700, 4700, 4400, 4100, 3800, 3500, 3200, 3100, 3000, 2900, 2800, 4900};
  for (uint32_t pass = 0; pass < 14; ++pass) {
    const std::string which = std::to_string(pass);
    const bool aged = pass >= 8 && pass <= 12;
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("allocation 0: demand of pass " + which).c_str());
    EXPECT_EQ(b.excess_demand(0, pass), aged ? 0 : demands[pass], ("allocation 0: excess demand of pass " + which).c_str());
    const bool lost = pass >= 4 && pass <= 12;
    EXPECT_EQ(b.lost(0, pass), lost, ("allocation 0: report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), lost ? 100 : 0, ("allocation 0: floor of pass " + which).c_str());
    const int64_t other = pass == 0 ? 0 : pass == 1 ? 5000 : pass >= 9 ? 4500 : 4700;
    EXPECT_EQ(b.demand(1, pass), other, ("allocation 1: demand of pass " + which).c_str());
  }
  for (uint32_t map = 1; map <= 14; ++map) {
    const std::string which = std::to_string(map);
    const bool aged = map >= 9 && map <= 13;
    EXPECT_EQ(b.granted(0, map), map == 1 ? 0 : aged ? 100 : 300, ("allocation 0: grant in map " + which).c_str());
    EXPECT_EQ(b.granted(1, map), map == 1 ? 0 : aged ? 500 : 300, ("allocation 1: grant in map " + which).c_str());
  }
  EXPECT_EQ(b.m.port[0].rotation, 0, "nothing short or refused");
  expect_settled(b, "aged report and the excess");
}

// Lead 0 and AGE_LIMIT 1. Allocation 0 has fixed 50 and assured 100, allocation 1 assured 100
// alone, both poll 4. Each reports 1,000 words once, in frame 0. Allocation 0's fixed grant in
// map 1 makes every later report lost, aged from pass 3 (age 2). Map 1 held nothing for
// allocation 1, so its reports are lost from pass 3 and aged from pass 4. The grants go on
// against the estimate, each lost report's floor of one frame at or below it, until it runs out:
// 950 words for allocation 0 after the 50 of map 1, and 1,000 for allocation 1. Each grant owes
// the next report, so the lost-report grant goes on although the reports are aged: allocation 0
// is granted fixed plus assured, 150, in every map from map 7, whose grant holds the last 100
// words of the estimate, and allocation 1 its assured 100 in every map from map 11.
static void test_record_aged_run_out() {
  std::printf("grant accounting: aged reports whose estimate runs out\n");
  RecordBench b(0, kFrameWords, 1);
  b.sla(0, 50, 100, false, 4);
  b.sla(1, 0, 100, false, 4);
  for (uint32_t f = 0; f < 23; ++f) {
    if (f == 1) {
      b.report(0, 1000);
      b.report(1, 1000);
    }
    b.run();
  }
  for (uint32_t pass = 0; pass < 23; ++pass) {
    const std::string which = std::to_string(pass);
    const int64_t fixed_demand[7] = {0, 950, 700, 550, 400, 250, 100};
    EXPECT_EQ(b.demand(0, pass), pass < 7 ? fixed_demand[pass] : 0, ("allocation 0: demand of pass " + which).c_str());
    const int64_t assured_demand = pass == 0 ? 0 : pass == 1 ? 1000 : pass <= 9 ? 1000 - 100 * int64_t(pass) : 0;
    EXPECT_EQ(b.demand(1, pass), assured_demand, ("allocation 1: demand of pass " + which).c_str());
  }
  int fixed_words = 0, assured_words = 0;
  for (uint32_t map = 1; map <= 23; ++map) {
    const std::string which = std::to_string(map);
    EXPECT_EQ(b.granted(0, map), map == 1 ? 50 : map == 2 ? 250 : 150, ("allocation 0: grant in map " + which).c_str());
    EXPECT_EQ(b.granted(1, map), map == 2 ? 200 : map >= 3 ? 100 : 0, ("allocation 1: grant in map " + which).c_str());
    if (map >= 2 && map <= 6) fixed_words += b.granted(0, map);
    if (map >= 2 && map <= 10) assured_words += b.granted(1, map);
    const std::string pass = std::to_string(map - 1);
    EXPECT_EQ(b.floor(0, map - 1), map >= 3 ? 100 : 0, ("allocation 0: floor of pass " + pass).c_str());
    EXPECT_EQ(b.floor(1, map - 1), map >= 4 ? 100 : 0, ("allocation 1: floor of pass " + pass).c_str());
  }
  EXPECT_EQ(fixed_words, 850, "allocation 0: maps 2 to 6 hold 850 of the report's 950 words");
  EXPECT_EQ(assured_words, 1000, "allocation 1: the report's words granted once");
  EXPECT_EQ(b.state(0).age, 15, "allocation 0: 21 lost reports, age saturated");
  EXPECT_EQ(b.state(1).age, 15, "allocation 1: 20 lost reports, age saturated");
  expect_settled(b, "estimate run out");
}

// AGE_LIMIT 15, so no report ages. Allocation 0 has gsince at its limit and the hinted words
// 500, allocation 1 hsince at its limit and no hint. Both are set to age 2, and map 1 held no
// grant for either, so pass 1 owes no report and has none in flight: it takes up the lost-report
// grant of two frames of assured, 200 words, which the sums do not end. Both have assured 100 and non-assured
// 1,000 at weight 1. The demand and the excess demand are the hinted words alone, although the
// sums would give allocation 0 an estimate of 1,000,000 + 4,000,000 + 500 - 4,194,303 = 806,197,
// until the fresh reports of frame 2.
static void test_record_saturated_excess() {
  std::printf("grant accounting: a sum at its limit for the excess demand\n");
  RecordBench b(0, kFrameWords, 15);
  b.sla_excess(0, 0, 100, 1000, 1, true);
  b.sla_excess(1, 0, 100, 1000, 1, true);
  b.run();
  StateEntry& t0 = b.m.state[0][0];
  t0.occ = 1000000;
  t0.age = 2;
  t0.gsince = 4194303;
  t0.hsince = 4000000;
  StateEntry& t1 = b.m.state[0][1];
  t1.occ = 1000000;
  t1.age = 2;
  t1.gsince = 1000;
  t1.hsince = 4194303;
  b.hint(0, 500);
  b.run();
  EXPECT_EQ(b.demand(0, 1), 500, "gsince at its limit: the demand is the hint");
  EXPECT_EQ(b.excess_demand(0, 1), 500, "gsince at its limit: the excess demand is the hint");
  EXPECT_EQ(b.granted(0, 2), 500, "200 assured and 300 non-assured");
  EXPECT_EQ(b.demand(1, 1), 0, "hsince at its limit without a hint");
  EXPECT_EQ(b.excess_demand(1, 1), 0, "hsince at its limit: no excess demand");
  EXPECT_EQ(b.carried(1, 1), true, "allocation 1: lost-report grant carried at age 2");
  EXPECT_EQ(b.floor(1, 1), 200, "allocation 1: floor of two frames");
  EXPECT_EQ(b.granted(1, 2), 200, "allocation 1: the floor alone, without a hint");
  b.hint(0, 300);
  b.run();
  EXPECT_EQ(b.demand(0, 2), 300, "gsince still at its limit");
  EXPECT_EQ(b.excess_demand(0, 2), 300, "excess demand still the hint");
  EXPECT_EQ(b.granted(0, 3), 300, "100 assured and 200 non-assured");
  EXPECT_EQ(b.carried(1, 2), false, "allocation 1: map 2's grant in flight");
  EXPECT_EQ(b.granted(1, 3), 0, "no grant while map 2's report is on its way");
  b.report(0, 700);
  b.report(1, 900);
  b.run();
  EXPECT_EQ(b.demand(0, 3), 700, "fresh report: 700 + 300 hinted - 300 granted in map 3");
  EXPECT_EQ(b.excess_demand(0, 3), 700, "fresh report: the excess shares the estimate");
  EXPECT_EQ(b.granted(0, 4), 700, "100 assured and 600 non-assured");
  EXPECT_EQ(b.demand(1, 3), 900, "fresh report of 900");
  EXPECT_EQ(b.granted(1, 4), 900, "200 assured and 700 non-assured");
  EXPECT_EQ(b.state(0).gsince, 1000, "gsince restarted: maps 3 and 4");
  EXPECT_EQ(b.state(0).hsince, 300, "hsince restarted");
  EXPECT_EQ(b.state(1).gsince, 900, "gsince restarted at map 4");
  EXPECT_EQ(b.state(1).hsince, 0, "hsince restarted");
  expect_settled(b, "saturated sums and the excess");
}

// Cooperative allocations with aged reports (age 7 and 8 against AGE_LIMIT 4), assured 500 and
// non-assured 1,000 at weight 1. The guaranteed demand is max(hw, est) and the excess demand is
// hw. Allocation 0's estimate is above its hints, allocation 1's falls below its hint of 1,200
// and then runs out. Maps 0 and 1 held no grant, so no report was owed and the ages stay at 6.
static void test_record_aged_coop() {
  std::printf("grant accounting: aged reports of cooperative allocations\n");
  RecordBench b(0, kFrameWords, 4);
  b.sla_excess(0, 0, 500, 1000, 1, true);
  b.sla_excess(1, 0, 500, 1000, 1, true);
  b.run();
  for (int a = 0; a < 2; ++a) {
    StateEntry& t = b.m.state[0][a];
    t.occ = a == 0 ? 3000 : 500;
    t.age = 6;
    t.gsince = 1000;
    t.hsince = 200;
  }
  b.hint(0, 700);
  b.hint(1, 1200);
  b.run();
  EXPECT_EQ(b.demand(0, 1), 2900, "allocation 0: 3000 + 200 + 700 - 1000");
  EXPECT_EQ(b.excess_demand(0, 1), 700, "allocation 0: the hint");
  EXPECT_EQ(b.granted(0, 2), 1000, "allocation 0: two frames of assured, the hint below them");
  EXPECT_EQ(b.demand(1, 1), 1200, "allocation 1: the hint above 500 + 200 + 1200 - 1000");
  EXPECT_EQ(b.excess_demand(1, 1), 1200, "allocation 1: the hint");
  EXPECT_EQ(b.granted(1, 2), 1200, "allocation 1: 1000 assured and 200 non-assured");
  b.hint(0, 1200);
  b.run();
  EXPECT_EQ(b.demand(0, 2), 3100, "allocation 0: 3000 + 900 + 1200 - 2000");
  EXPECT_EQ(b.excess_demand(0, 2), 1200, "allocation 0: the hint");
  EXPECT_EQ(b.granted(0, 3), 1200, "allocation 0: 500 assured and 700 non-assured");
  EXPECT_EQ(b.demand(1, 2), 0, "allocation 1: 500 + 1400 - 2200 runs out");
  EXPECT_EQ(b.excess_demand(1, 2), 0, "allocation 1: no hint");
  EXPECT_EQ(b.granted(1, 3), 0, "allocation 1: no grant");
  EXPECT_EQ(b.state(0).age, 6, "allocation 0: age kept");
  EXPECT_EQ(b.state(1).age, 6, "allocation 1: age kept");
  expect_settled(b, "aged cooperative allocations");
}

// An SLA commit that clears coop and one that sets it again, at lead 0 with capacity 128: the
// hinted words already recorded still count, and the hint of a pass without coop adds none
static void test_record_coop_commit() {
  std::printf("grant accounting: SLA commits that clear and set coop\n");
  RecordBench b(0, 128);
  b.sla(0, 0, 1000, true);
  b.queue[0] = 0;
  b.arrivals[{0, 2}] = 300;
  b.arrivals[{0, 3}] = 50;
  b.arrivals[{0, 6}] = 80;
  b.run();
  b.report_queue(0);
  b.hint(0, 300);
  b.run();
  expect_record(b.state(0), 2, {100, 0, 0}, {300, 0, 0}, "after the hinted pass");
  b.sla(0, 0, 1000, false);
  b.report_queue(0);
  b.hint(0, 50);
  b.run();
  EXPECT_EQ(b.demand(0, 2), 200, "hinted words of map 2 counted after coop is cleared");
  EXPECT_EQ(b.m.hint_count.ignored, 1, "hint of the pass without coop ignored");
  expect_record(b.state(0), 3, {100, 100, 0}, {0, 300, 0}, "no hinted words added without coop");
  EXPECT_EQ(b.state(0).hsince, 300, "hsince from the record");
  b.report_queue(0);
  b.run();
  b.report_queue(0);
  b.run();
  b.sla(0, 0, 1000, true);
  b.report_queue(0);
  b.hint(0, 80);
  b.run();
  b.report_queue(0);
  b.run();
  b.report_queue(0);
  b.run();
  const int64_t demands[8] = {0, 300, 200, 100, 50, 80, 0, 0};
  const int grants[8] = {0, 100, 100, 100, 50, 80, 0, 0};
  for (uint32_t pass = 0; pass < 8; ++pass) {
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("demand of pass " + std::to_string(pass)).c_str());
    EXPECT_EQ(b.granted(0, pass + 1), grants[pass], ("grant in map " + std::to_string(pass + 1)).c_str());
  }
  EXPECT_EQ(b.m.hint_count.used_total, 2, "hints used");
  EXPECT_EQ(b.queue[0], 0, "queue emptied");
  expect_settled(b, "coop commits");
}

// A suppressed allocation (an uncorrectable report read) and an inactive one (SLA enable clear)
// get no grant, and their records move on to the map frame with no grant and no hinted words,
// every other field as read
static void test_record_suppressed() {
  std::printf("grant accounting: suppressed and inactive allocations\n");
  RecordBench b(1, kFrameWords);
  b.sla(0, 0, 1000, true);
  b.sla(1, 50, 0, false, 0, false);
  b.run();
  b.report(0, 100);
  b.run();
  const StateEntry before = b.state(0);
  expect_record(before, 3, {100, 0, 0}, {0, 0, 0}, "before the uncorrectable read");
  b.m.table_injection[1].kind = 2;
  b.report(0, 999);
  b.hint(0, 70);
  b.run();
  EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, "UE of the report read");
  EXPECT_EQ(b.demand(0, 2), -1, "allocation suppressed");
  EXPECT_EQ(b.granted(0, 4), 0, "no grant");
  const StateEntry& t = b.state(0);
  expect_record(t, 4, {0, 100, 0}, {0, 0, 0}, "suppressed: record moved on");
  EXPECT_EQ(t.fc, before.fc, "suppressed: fixed credit as read");
  EXPECT_EQ(t.ac, before.ac, "suppressed: assured credit as read");
  EXPECT_EQ(t.occ, before.occ, "suppressed: occupancy as read");
  EXPECT_EQ(t.age, before.age, "suppressed: age as read");
  EXPECT_EQ(t.gsince, before.gsince, "suppressed: gsince as read");
  EXPECT_EQ(t.hsince, before.hsince, "suppressed: hsince as read");
  EXPECT_EQ(t.since, before.since, "suppressed: since as read");
  EXPECT_EQ(b.m.hint_count.used_total + b.m.hint_count.ignored, 0, "hint of a suppressed allocation neither used nor ignored");
  b.report(0, 250);
  b.run();
  EXPECT_EQ(b.demand(0, 3), 150, "report of frame 2 less map 3, map 4 holding 0");
  expect_record(b.state(0), 5, {150, 0, 100}, {0, 0, 0}, "after the suppressed pass");
  expect_record(b.state(1), 5, {0, 0, 0}, {0, 0, 0}, "inactive allocation's record");
  EXPECT_EQ(b.state(1).fc, 0, "inactive allocation gains no credit");
  expect_settled(b, "suppressed allocation");
}

// Poll grants count in G, so a later report subtracts them. The poll of map 2 carries the report
// of an empty queue, read by pass 3, so no report is lost.
static void test_record_poll() {
  std::printf("grant accounting: poll grants\n");
  RecordBench b(0, kFrameWords);
  b.sla(0, 0, 1000, false, 2);
  for (uint32_t f = 0; f < 4; ++f) {
    if (f == 3) b.report(0, 0);
    b.run();
  }
  for (uint32_t map = 1; map <= 4; ++map)
    EXPECT_EQ(b.granted(0, map), map % 2 == 0 ? 16 : 0, ("poll grant in map " + std::to_string(map)).c_str());
  EXPECT_EQ(b.state(0).gsince, 16, "poll grant of map 4 in gsince, since the report of frame 2");
  expect_record(b.state(0), 4, {16, 0, 16}, {0, 0, 0}, "poll grants in the record");
  b.report(0, 40);
  b.run();
  EXPECT_EQ(b.demand(0, 4), 24, "report of frame 3 less map 4's poll grant");
  EXPECT_EQ(b.state(0).gsince, 40, "gsince: map 4's 16 and map 5's 24");
  expect_settled(b, "poll grants");
}

// A withheld map grants nothing and records the hinted words as usual, which the next pass grants
static void test_record_withheld() {
  std::printf("grant accounting: a withheld map\n");
  RecordBench b(1, kFrameWords);
  b.sla(0, 0, 1000, true);
  b.run();
  b.m.map_withheld_forced[0] = true;
  b.hint(0, 200);
  b.run();
  b.m.map_withheld_forced[0] = false;
  EXPECT_EQ(b.demand(0, 1), 200, "demand of the withheld pass");
  EXPECT_EQ(b.m.port[0].maps_withheld, 1, "map withheld");
  expect_record(b.state(0), 3, {0, 0, 0}, {200, 0, 0}, "withheld map: G 0, hinted words recorded");
  EXPECT_EQ(b.state(0).hsince, 200, "hsince of the withheld map");
  EXPECT_EQ(b.state(0).ac, 2000, "withheld map uses no credit");
  b.run();
  EXPECT_EQ(b.demand(0, 2), 200, "hinted words of the withheld map");
  EXPECT_EQ(b.granted(0, 4), 200, "granted in the next map");
  expect_record(b.state(0), 4, {200, 0, 0}, {0, 200, 0}, "after the withheld map");
  b.run();
  EXPECT_EQ(b.demand(0, 3), 0, "hinted words granted once");
  expect_settled(b, "withheld map");
}

// An uncorrectable state read suppresses the allocation, and pass 2 writes the entry as zero except
// the stamp of its map frame and 65,535 in g0 to g2. At lead 1 the next two fresh reports keep
// entries 0 and 1, so they subtract the unknown grants in full, and the third is taken whole.
static void test_record_state_ue() {
  std::printf("grant accounting: an uncorrectable state entry\n");
  RecordBench b(1, kFrameWords);
  b.sla(0, 0, 1000, false);
  b.run();
  b.report(0, 100);
  b.run();
  expect_record(b.state(0), 3, {100, 0, 0}, {0, 0, 0}, "before the uncorrectable read");
  b.m.table_injection[2].kind = 2;
  b.report(0, 300);
  b.run();
  EXPECT_EQ(b.demand(0, 2), -1, "allocation suppressed");
  StateEntry written;
  written.stamp = 4;
  written.g[0] = written.g[1] = written.g[2] = 65535;
  EXPECT_EQ(b.state(0) == written, true, "entry written as zero but for the stamp and g0 to g2");
  expect_record(b.state(0), 4, {65535, 65535, 65535}, {0, 0, 0}, "record of unknown grants");
  b.report(0, 250);
  b.run();
  EXPECT_EQ(b.demand(0, 3), 0, "first report after the bad entry: 250 less 2 x 65,535");
  EXPECT_EQ(b.state(0).gsince, 131070, "gsince from the unknown grants");
  expect_record(b.state(0), 5, {0, 65535, 65535}, {0, 0, 0}, "record after the first report");
  b.report(0, 250);
  b.run();
  EXPECT_EQ(b.demand(0, 4), 0, "second report: 250 less 0 and 65,535");
  b.report(0, 250);
  b.run();
  EXPECT_EQ(b.demand(0, 5), 250, "third report taken whole");
  expect_record(b.state(0), 7, {250, 0, 0}, {0, 0, 0}, "record after the third report");
  expect_settled(b, "uncorrectable state");
}

// Lead 2, assured 1,000 a frame, 5,000 words arriving in frame 10 and 500 more in frame 14. Maps
// 14 and 15 grant 4,000 and 1,000. Pass 13 finds the state entry uncorrectable and builds map 16
// with no grant. The reports of frames 13 to 15 show words that maps 14 and 15 drain, and the
// unknown grants hold them at 0, so nothing is granted twice. The 500 words are granted late, in
// map 20, once the unknown grants leave the record.
static void test_record_state_ue_volume() {
  std::printf("grant accounting: an uncorrectable state entry during a volume, granted once\n");
  RecordBench b(2, kFrameWords);
  b.sla(0, 0, 1000, false);
  b.queue[0] = 0;
  b.arrivals[{0, 10}] = 5000;
  b.arrivals[{0, 14}] = 500;
  for (uint32_t f = 0; f < 24; ++f) {
    if (f >= 1) b.report_queue(0);
    if (f == 13) b.m.table_injection[2].kind = 2;
    b.run();
    if (f == 13) expect_record(b.state(0), 16, {65535, 65535, 65535}, {0, 0, 0}, "after the bad read");
  }
  EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, "UE of the state read");
  const int64_t demands[24] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 5000, 1000, -1, 0, 0, 0, 500, 0, 0, 0, 0, 0, 0};
  for (uint32_t pass = 0; pass < 24; ++pass)
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("demand of pass " + std::to_string(pass)).c_str());
  int total = 0;
  for (uint32_t map = 1; map <= 26; ++map) {
    const int expected = map == 14 ? 4000 : map == 15 ? 1000 : map == 20 ? 500 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
    total += b.granted(0, map);
  }
  EXPECT_EQ(total, 5500, "every word granted once");
  EXPECT_EQ(b.queue[0], 0, "queue emptied");
  expect_settled(b, "uncorrectable state during a volume");
}

// The hint gap at its limit: lead 2, the port disabled after pass 9, then lead 0 and the port
// enabled at tick T. Ticks T and T + 1 leave hint_frame where it was, so their passes use no
// hints, and pass T + 2 reads the hint parity that pass 9 read last. At T = 261 its count is 254
// and hgap is set: the hint gives no words, and the record moves on as usual. At T = 259 the
// count is 252 and the hint is taken. Poll 1 grants 16 words in every pass without demand. No
// report comes, so from pass 4 on, which reads the frame of the first poll (map 3), every report
// is lost and grants one frame of assured, 1,000 words.
static void test_record_hint_gap() {
  std::printf("grant accounting: the hint gap at its limit\n");
  for (uint32_t resume : {259u, 261u}) {
    const bool hgap = resume == 261;
    const std::string what = "port enabled at tick " + std::to_string(resume);
    RecordBench b(2, kFrameWords);
    b.sla(0, 0, 1000, true, 1);
    for (int f = 0; f < 10; ++f) b.run();
    EXPECT_EQ(b.state(0).gsince, 4 * 16 + 6 * 1000, (what + ": four poll grants and six lost reports' grants").c_str());
    b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
    while (b.frame < resume) b.run();
    b.set_lead(0);
    b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
    b.report(0, 200);
    b.run();
    EXPECT_EQ(b.demand(0, resume), 200, (what + ": pass T takes its report").c_str());
    expect_record(b.state(0), resume + 1, {200, 0, 0}, {0, 0, 0}, what + " after pass T");
    b.run();
    // At T = 261 pass T + 1 also reads the report parity that pass 8 read last, 254 frames
    // before. Pass T restarted the other count, so the record is kept.
    EXPECT_EQ(b.m.pass_gap(0), hgap, (what + ": report gap of pass T + 1").c_str());
    EXPECT_EQ(b.m.pass_stale(0), false, (what + ": no stale in pass T + 1").c_str());
    EXPECT_EQ(b.granted(0, resume + 2), 16, (what + ": poll grant of pass T + 1").c_str());
    b.report(0, 116);
    b.hint(0, 300);
    b.run();
    EXPECT_EQ(b.m.pass_gap(0), false, (what + ": no report gap in pass T + 2").c_str());
    EXPECT_EQ(b.m.hint_count.used_last, hgap ? 0 : 1, (what + ": hint used").c_str());
    EXPECT_EQ(b.demand(0, resume + 2), hgap ? 100 : 400, (what + ": demand of pass T + 2").c_str());
    if (hgap)
      expect_record(b.state(0), resume + 3, {100, 16, 200}, {0, 0, 0}, what + ": record kept, no hinted words");
    else
      expect_record(b.state(0), resume + 3, {400, 16, 200}, {300, 0, 0}, what + ": record with the hint");
    EXPECT_EQ(b.state(0).hsince, hgap ? 0 : 300, (what + ": hsince").c_str());
    expect_settled(b, what);
  }
}

// The state entry's windows: bits 127:0 at 0x60000 and bits 218:128 at 0xE0000, zero filled,
// read-only, DECERR beyond the build and SLVERR with zero data on a double-bit error
static void test_record_windows() {
  std::printf("grant accounting: the state table's two windows\n");
  RecordBench b(0, kFrameWords);
  StateEntry& t = b.m.state[0][3];
  t.fc = 1;
  t.ac = 2;
  t.occ = 3;
  t.age = 4;
  t.gsince = 0x3FFFFF;
  t.g[0] = 0xABCD;
  t.since = 0x12;
  t.hsince = 0x2AAAAA;
  t.stamp = 0x5A;
  t.h[0] = 0x1111;
  t.g[1] = 0x2222;
  t.h[1] = 0x3333;
  t.g[2] = 0x4444;
  t.h[2] = 0x5555;
  t.gr3 = true;
  EXPECT_EQ(b.m.read(kTblState + 16 * 3, 0).data, 0xD000003000080001ull, "bits 63:0");
  EXPECT_EQ(b.m.read(kTblState + 16 * 3 + 8, 0).data, 0xAAAAA12ABCDFFFFFull, "bits 127:64");
  EXPECT_EQ(b.m.read(kTblStateHigh + 16 * 3, 0).data, 0x10CCCC888844456Aull, "bits 191:128");
  EXPECT_EQ(b.m.read(kTblStateHigh + 16 * 3 + 8, 0).data, 0x5555511ull, "bits 218:192, gr3 in bit 26, zero filled");
  t.gr3 = false;
  EXPECT_EQ(b.m.read(kTblStateHigh + 16 * 3 + 8, 0).data, 0x1555511ull, "bits 218:192 with gr3 clear");
  EXPECT_EQ(b.m.write(kTblStateHigh + 16 * 3, 0, 0xFF, 0), kRespSlverr, "second window write");
  EXPECT_EQ(b.m.write(kTblStateHigh + 16 * 3 + 8, 0, 0x0F, 0), kRespSlverr, "partial second window write");
  EXPECT_EQ(b.m.read(kTblStateHigh + 16 * 64, 0).resp, kRespDecerr, "second window past the build");
  EXPECT_EQ(b.m.write(kTblStateHigh + 16 * 1024, 0, 0xFF, 0), kRespDecerr, "second window past the ports");
  EXPECT_EQ(b.m.read(kTblStateHigh + 16 * (1024 * 7 + 1023) + 8, 0).resp, kRespDecerr, "last address of the map");

  // A stored double-bit error answers both windows with SLVERR and records HOST_READ each time
  const uint32_t misc1 = kRecordBase + kRecordStride * kRecState + kRregMisc1;
  const uint32_t pfgctl = kRecordBase + kRecordStride * kRecState + kRregPfgctl;
  b.run();
  b.m.write(misc1, 5, 0xFF, b.now());
  b.m.write(pfgctl, 1 | (4 << 1), 0xFF, b.now());
  EXPECT_EQ(b.m.read(pfgctl, b.now() + 10).data & 0x10, 0x10, "PENDING on the state record");
  b.run();
  EXPECT_EQ(b.m.stored_error(2, 0, 5), kStoredDouble, "state write of an inactive allocation took the injection");
  const ReadResult low = b.m.read(kTblState + 16 * 5, 100000);
  const ReadResult high = b.m.read(kTblStateHigh + 16 * 5 + 8, 100000);
  EXPECT_EQ(low.resp, kRespSlverr, "first window of a bad entry");
  EXPECT_EQ(high.resp, kRespSlverr, "second window of a bad entry");
  EXPECT_EQ(high.data, 0, "no data from a bad entry");
  EXPECT_EQ(count_code(b.m, kCodeHostRead), 2, "HOST_READ for each window read");
  expect_settled(b, "state windows");
}

// The queue estimate saturates at 4,194,303: a report at the occupancy limit plus a hint
static void test_record_demand_limit() {
  std::printf("grant accounting: the demand at its limit\n");
  RecordBench b(0, kFrameWords);
  b.sla(0, 0, 1000, true);
  b.run();
  b.report(0, 4194303);
  b.hint(0, 1000);
  b.run();
  EXPECT_EQ(b.demand(0, 1), 4194303, "demand saturated");
  EXPECT_EQ(b.granted(0, 2), 2000, "grant of two frames' assured credit");
  EXPECT_EQ(b.state(0).gsince, 2000, "gsince");
  EXPECT_EQ(b.state(0).hsince, 1000, "hsince");
  expect_settled(b, "demand limit");
}

// A hint after a grant that drained nothing: the fixed 100 words or a poll's 16 granted to an
// empty queue in every map. The 300 words hinted for map 4 + LEAD arrive before its burst, and the
// record's LEAD + 1 grants lower the estimate below them, so the demand is the hint's 300 and the
// words are granted in their own frame, at every lead.
static void test_record_hint_floor() {
  std::printf("grant accounting: the demand floored at the hint after fixed and poll grants\n");
  for (bool poll : {false, true})
    for (int lead = 0; lead <= 2; ++lead) {
      const std::string what = std::string(poll ? "poll" : "fixed") + " grants, lead " + std::to_string(lead);
      const int each = poll ? 16 : 100;
      RecordBench b(lead, kFrameWords);
      b.sla(0, poll ? 0 : 100, 1000, true, poll ? 1 : 0);
      b.queue[0] = 0;
      b.arrivals[{0, 4u + lead}] = 300;
      for (uint32_t f = 0; f < 12; ++f) {
        if (f >= 1) b.report_queue(0);
        if (f == 3) b.hint(0, 300);
        b.run();
      }
      for (uint32_t pass = 0; pass < 12; ++pass)
        EXPECT_EQ(b.demand(0, pass), pass == 3 ? 300 : 0, (what + ": demand of pass " + std::to_string(pass)).c_str());
      for (uint32_t map = 1; map <= 12u + lead; ++map) {
        const int expected = map <= static_cast<uint32_t>(lead) ? 0 : map == 4u + lead ? 300 : each;
        EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
      }
      EXPECT_EQ(b.queue[0], 0, (what + ": hinted words granted in their own frame").c_str());
      expect_settled(b, what);
    }
}

// AGE_LIMIT 15, so no report ages. Allocation 0 has gsince one below its limit and hsince
// running on, allocation 1 hsince at its limit. Either sum at 4,194,303 gives the hinted words
// alone until the next fresh report. Maps 0 and 1 held no grant, so the ages stay at 5, and pass
// 1, with no grant in flight, takes up the lost-report grant of two frames of assured, 2,000,
// above allocation 1's hint.
static void test_record_saturated_sums() {
  std::printf("grant accounting: gsince and hsince at their limit\n");
  RecordBench b(0, kFrameWords, 15);
  b.sla(0, 0, 1000, true);
  b.sla(1, 0, 1000, true);
  b.run();
  StateEntry& t0 = b.m.state[0][0];
  t0.occ = 100000;
  t0.age = 5;
  t0.gsince = 4194302;
  t0.hsince = 4100000;
  StateEntry& t1 = b.m.state[0][1];
  t1.age = 5;
  t1.gsince = 1000;
  t1.hsince = 4194303;
  b.hint(0, 500);
  b.hint(1, 500);
  b.run();
  EXPECT_EQ(b.demand(0, 1), 6198, "gsince below its limit: 100,000 + 4,100,000 + 500 - 4,194,302");
  EXPECT_EQ(b.granted(0, 2), 2000, "two frames of assured credit");
  EXPECT_EQ(b.state(0).gsince, 4194303, "gsince saturated by the grant");
  EXPECT_EQ(b.demand(1, 1), 500, "hsince at its limit: the hint alone");
  EXPECT_EQ(b.carried(1, 1), true, "lost-report grant carried at age 5");
  EXPECT_EQ(b.granted(1, 2), 2000, "the floor of two frames of assured, above the hint");
  b.hint(0, 500);
  b.hint(1, 500);
  b.run();
  EXPECT_EQ(b.demand(0, 2), 500, "gsince at its limit: the hint alone");
  EXPECT_EQ(b.demand(1, 2), 500, "hsince still at its limit");
  EXPECT_EQ(b.state(0).age, 5, "age kept, below the limit");
  b.report(0, 300);
  b.report(1, 200);
  b.run();
  EXPECT_EQ(b.demand(0, 3), 300, "fresh report: 300 + 500 hinted - 500 granted in map 3");
  EXPECT_EQ(b.demand(1, 3), 200, "fresh report: 200 + 500 hinted - 500 granted in map 3");
  EXPECT_EQ(b.state(0).gsince, 800, "gsince restarted: map 3 and map 4");
  EXPECT_EQ(b.state(1).hsince, 500, "hsince restarted");
  expect_settled(b, "saturated sums");
}

// MAP_LEAD 2 before every even tick and 1 before every odd one up to tick 262, so every odd tick
// skips the port and no pass reads report parity 0. Pass 263, at lead 2, finds gap set on that
// parity alone. It takes no report but keeps the record of pass 262, so the report of frame 263
// subtracts both maps and the 5,000 words, 4,000 from the credit at its cap and then 1,000, are
// granted once. No pass built map 262, so pass 263 owed no report and keeps the age at 0.
static void test_record_gap_one_parity() {
  std::printf("grant accounting: gap on one report parity keeps the record\n");
  RecordBench b(2, kFrameWords);
  b.sla(0, 0, 1000, false);
  b.queue[0] = 0;
  b.arrivals[{0, 261}] = 5000;
  for (uint32_t f = 0; f < 270; ++f) {
    b.set_lead(f <= 262 && f % 2 == 1 ? 1 : 2);
    if (f >= 1) b.report_queue(0);
    b.run();
    if (f == 262) {
      EXPECT_EQ(b.m.pass_gap(0), false, "pass 262 reads the parity of every pass");
      EXPECT_EQ(b.state(0).ac, 0, "assured credit of four frames spent by pass 262");
      expect_record(b.state(0), 265, {4000, 0, 0}, {0, 0, 0}, "after pass 262");
    }
    if (f == 263) {
      EXPECT_EQ(b.m.pass_gap(0), true, "gap on the parity no pass read");
      EXPECT_EQ(b.m.pass_stale(0), false, "the other parity read a frame before");
      EXPECT_EQ(b.lost(0, 263), false, "report of frame 262 not fresh, and none owed");
      EXPECT_EQ(b.state(0).age, 0, "age kept");
      expect_record(b.state(0), 266, {1000, 4000, 0}, {0, 0, 0}, "record kept by pass 263");
    }
  }
  for (uint32_t pass = 0; pass < 270; ++pass) {
    const int64_t expected = pass == 262 ? 5000 : pass == 263 ? 1000 : pass < 262 && pass % 2 == 1 ? -1 : 0;
    EXPECT_EQ(b.demand(0, pass), expected, ("demand of pass " + std::to_string(pass)).c_str());
  }
  int total = 0;
  for (uint32_t map = 1; map <= 272; ++map) {
    const int expected = map == 265 ? 4000 : map == 266 ? 1000 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
    total += b.granted(0, map);
  }
  EXPECT_EQ(total, 5000, "every word granted once");
  EXPECT_EQ(b.queue[0], 0, "queue emptied");
  expect_settled(b, "gap on one parity");
}

// Report of frame f - 1 as the ONU sends it: in every frame up to the first map that can grant
// the allocation at the lead, and then in every frame whose map granted it, unless lost
static void report_burst(RecordBench& b, int a, const std::set<uint32_t>& lost) {
  if (b.frame == 0) return;
  const uint32_t sent = b.frame - 1;
  if (lost.count(sent)) return;
  if (sent <= 1u + b.lead || b.granted(a, sent) > 0) b.report_queue(a);
}

// An allocation offered exactly its assured 95 words a frame (fixed 0, poll 4, capacity 20,000)
// keeps no backlog. 95 words arrive before every burst, the ONU reports from frame 0 on, and maps
// 2 + LEAD on grant 95 each, so every fresh report gives a demand of exactly 95 and the queue
// after each burst holds the 95 x (LEAD + 2) words of the maps in flight. The reports of frames
// 10 to 9 + lost are lost. Each lost report finds the estimate spent (demand 0) and is granted
// one frame of assured credit, so every map carries 95 through the losses at every lead, with
// AGE_LIMIT 4 past the fifth lost report and with AGE_LIMIT 0, which ages the first.
static void test_record_lost_steady() {
  std::printf("grant accounting: fixed plus assured through 1 to 8 lost reports, AGE_LIMIT 4 and 0\n");
  const std::pair<uint32_t, uint32_t> runs[7] = {{4, 1}, {4, 2}, {4, 4}, {4, 5}, {4, 8}, {0, 1}, {0, 3}};
  for (int lead = 0; lead <= 2; ++lead)
    for (const auto& run : runs) {
      const uint32_t age_limit = run.first;
      const uint32_t lost = run.second;
      const std::string what = "lead " + std::to_string(lead) + ", AGE_LIMIT " + std::to_string(age_limit) + ", " +
                               std::to_string(lost) + " lost";
      RecordBench b(lead, 20000, age_limit);
      b.sla(0, 0, 95, false, 4);
      b.queue[0] = 0;
      std::set<uint32_t> lost_frames;
      for (uint32_t f = 0; f < 24; ++f) b.arrivals[{0, f}] = 95;
      for (uint32_t f = 10; f < 10 + lost; ++f) lost_frames.insert(f);
      for (uint32_t f = 0; f < 24; ++f) {
        report_burst(b, 0, lost_frames);
        b.run();
        if (f == 10 + lost) EXPECT_EQ(b.state(0).age, lost, (what + ": age after the lost reports").c_str());
      }
      for (uint32_t pass = 0; pass < 24; ++pass) {
        const std::string which = std::to_string(pass);
        const bool lost_pass = pass >= 11 && pass <= 10 + lost;
        EXPECT_EQ(b.lost(0, pass), lost_pass, (what + ": report lost in pass " + which).c_str());
        EXPECT_EQ(b.demand(0, pass), pass == 0 || lost_pass ? 0 : 95, (what + ": demand of pass " + which).c_str());
        EXPECT_EQ(b.floor(0, pass), lost_pass ? 95 : 0, (what + ": floor of pass " + which).c_str());
      }
      for (uint32_t map = 1; map <= 24u + lead; ++map)
        EXPECT_EQ(b.granted(0, map), map <= 1u + lead ? 0 : 95, (what + ": grant in map " + std::to_string(map)).c_str());
      EXPECT_EQ(b.state(0).age, 0, (what + ": report fresh again").c_str());
      EXPECT_EQ(b.queue[0], 95 * (lead + 2), (what + ": no backlog").c_str());
      expect_settled(b, what);
    }
}

// Lead 2 and the allocation above, whose queue holds 380 words after each burst. The report of
// frame F - 1 is owed when map F - 1 held a grant, which the record shows in entry LEAD + 2 - d,
// or in gr3 for d = 1. With every pass run the report of frame 10 is lost at d = 1 (gr3). With
// pass 10 skipped it is lost at d = 2 (g2), and with passes 10 and 11 skipped the report of
// frame 11 is lost at d = 3 (g1). Each lost report finds the estimate spent and is granted 95 by
// the lost-report rule alone. The maps that the skipped passes did not build hold no grant, so
// their frames send no report, and the passes that read them owe none.
static void test_record_owed_lead2() {
  std::printf("grant accounting: reports owed at lead 2 through gr3, g2 and g1\n");
  for (int skipped = 0; skipped <= 2; ++skipped) {
    const std::string what = std::to_string(skipped) + " passes skipped";
    RecordBench b(2, 20000, 4);
    b.sla(0, 0, 95, false, 4);
    b.queue[0] = 0;
    for (uint32_t f = 0; f < 17; ++f) b.arrivals[{0, f}] = 95;
    const uint32_t lost_frame = skipped == 2 ? 11 : 10;
    const uint32_t lost_pass = lost_frame + 1;
    for (uint32_t f = 0; f < 17; ++f) {
      report_burst(b, 0, {lost_frame});
      if (skipped > 0 && f == 10) b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
      if (skipped > 0 && f == 10u + skipped) b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
      b.run();
      if (f == 9) {
        EXPECT_EQ(b.state(0).gr3, true, (what + ": gr3 after pass 9, map 9 granted").c_str());
        expect_record(b.state(0), 12, {95, 95, 95}, {0, 0, 0}, what + ": record after pass 9");
      }
      if (f == lost_pass) {
        EXPECT_EQ(b.state(0).age, 1, (what + ": age after the lost report").c_str());
        EXPECT_EQ(b.state(0).gr3, true, (what + ": gr3 of the lost pass").c_str());
        if (skipped == 1) expect_record(b.state(0), 14, {95, 0, 95}, {0, 0, 0}, what + ": record after d = 2");
        if (skipped == 2) expect_record(b.state(0), 15, {95, 0, 0}, {0, 0, 0}, what + ": record after d = 3");
      }
      if (skipped == 1 && f == 13) EXPECT_EQ(b.state(0).gr3, false, (what + ": gr3 of map 13, not built").c_str());
      if (skipped == 2 && f == 13) EXPECT_EQ(b.state(0).gr3, false, (what + ": gr3 of map 13, not built").c_str());
      if (skipped == 2 && f == 14) EXPECT_EQ(b.state(0).gr3, false, (what + ": gr3 of map 14, not built").c_str());
    }

    // Demands and grants, worked pass by pass
    std::map<uint32_t, int64_t> demands;
    std::map<uint32_t, int> grants;
    for (uint32_t pass = 1; pass < 17; ++pass) demands[pass] = 95;
    for (uint32_t map = 4; map <= 19; ++map) grants[map] = 95;
    if (skipped == 0) demands[11] = 0;
    if (skipped == 1) {
      demands[10] = -1;
      demands[11] = 0;
      demands[12] = 190;
      demands[14] = 0;
      demands[15] = 190;
      grants[13] = 0;
      grants[15] = 190;
      grants[17] = 0;
      grants[18] = 190;
    }
    if (skipped == 2) {
      demands[10] = demands[11] = -1;
      demands[12] = 0;
      demands[13] = 285;
      demands[15] = 0;
      demands[16] = 285;
      grants[13] = grants[14] = 0;
      grants[16] = 190;
      grants[18] = 0;
      grants[19] = 190;
    }
    for (uint32_t pass = 1; pass < 17; ++pass) {
      const std::string which = std::to_string(pass);
      EXPECT_EQ(b.demand(0, pass), demands[pass], (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), pass == lost_pass, (what + ": report lost in pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= 19; ++map)
      EXPECT_EQ(b.granted(0, map), grants[map], (what + ": grant in map " + std::to_string(map)).c_str());
    EXPECT_EQ(b.queue[0], skipped == 2 ? 475 : 380, (what + ": queue after frame 16").c_str());
    expect_settled(b, what);
  }
}

// A pass-1 deferral at lead 0, capacity 656 (28 words of overhead per burst). Allocation 1 has
// assured 95 and poll 4, is offered 95 words a frame and is granted 95 in maps 2 on. Its reports
// of frames 6 to 8 are lost (ages 1 to 3), each finding the estimate spent. Allocation 0 (assured
// 200) reports 600 words to pass 8, whose grant of 600 leaves 28 words, so allocation 1 is
// deferred and map 9 holds no grant for it. Pass 9 finds allocation 1 two frames after its last
// grant, so its floor of 190 fills map 10. Frame 9 carries no report of allocation 1, and pass 10
// owes none: the age stays at 3 and the estimate, spent, grants nothing. The report of frame 10
// shows 190 words, and the grants go on every other frame from map 12.
static void test_record_deferral() {
  std::printf("grant accounting: a deferred allocation owes no report\n");
  RecordBench b(0, 656, 4);
  b.sla(0, 0, 200, false);
  b.sla(1, 0, 95, false, 4);
  b.queue[1] = 0;
  for (uint32_t f = 0; f < 14; ++f) b.arrivals[{1, f}] = 95;
  const uint32_t ages[14] = {0, 0, 0, 0, 0, 0, 0, 1, 2, 3, 3, 0, 0, 0};
  for (uint32_t f = 0; f < 14; ++f) {
    if (f == 8) b.report(0, 600);
    if (f == 10) b.report(0, 0);
    report_burst(b, 1, {6, 7, 8});
    b.run();
    EXPECT_EQ(b.state(1).age, ages[f], ("allocation 1: age after pass " + std::to_string(f)).c_str());
    if (f == 8) EXPECT_EQ(b.m.port[0].rotation, 1, "rotation to the deferred allocation");
  }
  const int64_t demands[14] = {0, 95, 95, 95, 95, 95, 95, 0, 0, 0, 0, 190, 0, 190};
  const int64_t floors[14] = {0, 0, 0, 0, 0, 0, 0, 95, 95, 190, 0, 0, 0, 0};
  for (uint32_t pass = 0; pass < 14; ++pass) {
    const std::string which = std::to_string(pass);
    EXPECT_EQ(b.demand(1, pass), demands[pass], ("allocation 1: demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(1, pass), pass >= 7 && pass <= 9, ("allocation 1: report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(1, pass), floors[pass], ("allocation 1: floor of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), false, ("allocation 0: no report lost in pass " + which).c_str());
    EXPECT_EQ(b.demand(0, pass), pass == 8 ? 600 : 0, ("allocation 0: demand of pass " + which).c_str());
  }
  for (const GrantRecord& g : b.m.grants)
    if (g.alloc == 1 && g.frame == 8) EXPECT_EQ(g.short_reason, kShortDeferred, "allocation 1 deferred in pass 8");
  const int grants[15] = {0, 0, 95, 95, 95, 95, 95, 95, 95, 0, 190, 0, 190, 0, 190};
  for (uint32_t map = 1; map <= 14; ++map) {
    const std::string which = std::to_string(map);
    EXPECT_EQ(b.granted(1, map), grants[map], ("allocation 1: grant in map " + which).c_str());
    EXPECT_EQ(b.granted(0, map), map == 9 ? 600 : 0, ("allocation 0: grant in map " + which).c_str());
  }
  expect_settled(b, "deferral");
}

// A port disabled for six passes, more than AGE_LIMIT 4, at lead 0. Assured 100 and non-assured
// 100 at weight 1, the reports showing 5,000 words. The reports of frames 4 to 6 are lost (age 3),
// then passes 8 to 13 are skipped. Pass 14 builds map 15 at d = 7, and pass 15 reads frame 14,
// whose map no pass built, so neither owes a report: the age stays at 3 and the excess is still
// shared, 200 words a map, until the report of frame 15.
static void test_record_disabled_age() {
  std::printf("grant accounting: a port disabled for more passes than AGE_LIMIT\n");
  RecordBench b(0, kFrameWords, 4);
  b.sla_excess(0, 0, 100, 100, 1, false);
  for (uint32_t f = 0; f < 17; ++f) {
    if ((f >= 1 && f <= 4) || f == 16) b.report(0, 5000);
    if (f == 8) b.m.write(kPortBase + kPregCtrl, 0, 0xFF, b.now());
    if (f == 14) b.m.write(kPortBase + kPregCtrl, 1, 0xFF, b.now());
    b.run();
    if (f == 7 || f == 14 || f == 15) EXPECT_EQ(b.state(0).age, 3, ("age after pass " + std::to_string(f)).c_str());
  }
  EXPECT_EQ(b.state(0).age, 0, "report of frame 15 fresh");
  const int64_t demands[17] = {0, 5000, 4700, 4800, 4800, 4600, 4400, 4200, -1, -1, -1, -1, -1, -1, 4000, 3800, 4800};
  for (uint32_t pass = 0; pass < 17; ++pass) {
    const std::string which = std::to_string(pass);
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("demand of pass " + which).c_str());
    if (demands[pass] >= 0)
      EXPECT_EQ(b.excess_demand(0, pass), demands[pass], ("excess demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), pass >= 5 && pass <= 7, ("report lost in pass " + which).c_str());
  }
  for (uint32_t map = 1; map <= 17; ++map) {
    const int expected = map == 1 ? 0 : map == 2 ? 300 : map >= 9 && map <= 14 ? 0 : 200;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
  }
  expect_settled(b, "port disabled");
}

// An idle allocation (assured 100, poll 1, its queue empty) is polled in every map from 1 + LEAD
// on, and each poll's burst reports 0. The report of frame 5 is lost: pass 6 grants one frame of
// assured, 100 words, to the empty queue in map 7 + LEAD, and the report of frame 6 that follows
// brings the polls back.
static void test_record_lost_poll() {
  std::printf("grant accounting: an idle allocation whose poll report is lost\n");
  for (int lead : {0, 2}) {
    const std::string what = "lead " + std::to_string(lead);
    RecordBench b(lead, kFrameWords, 4);
    b.sla(0, 0, 100, false, 1);
    b.queue[0] = 0;
    for (uint32_t f = 0; f < 12; ++f) {
      if (f >= 1 && f - 1 != 5 && b.granted(0, f - 1) > 0) b.report_queue(0);
      b.run();
      if (f == 6) EXPECT_EQ(b.state(0).age, 1, (what + ": age after the lost report").c_str());
      if (f == 7) EXPECT_EQ(b.state(0).age, 0, (what + ": report of frame 6 fresh").c_str());
    }
    for (uint32_t pass = 0; pass < 12; ++pass) {
      const std::string which = std::to_string(pass);
      EXPECT_EQ(b.demand(0, pass), 0, (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), pass == 6, (what + ": report lost in pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= 12u + lead; ++map) {
      const int expected = map <= static_cast<uint32_t>(lead) ? 0 : map == 7u + lead ? 100 : 16;
      EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
    }
    EXPECT_EQ(b.queue[0], 0, (what + ": queue empty").c_str());
    expect_settled(b, what);
  }
}

// AGE_LIMIT 4 and eight lost reports in a row at lead 0, frames 3 to 10. Allocation 0 (assured
// 100, non-assured 100 at weight 1) reports 1,450 words in frame 2: passes 4 to 7 (ages 1 to 4)
// grant 200 against the estimate, and passes 8 to 11 are aged, so the excess demand is hw (0)
// and the assured 100 is granted, against the estimate (250, 150) and then by the floor of one
// frame (50, 0). The report of frame 11 shows 300 words, less map 12's 100, and map 13 grants
// them. Map 12 held a grant, so the report of frame 12, not sent, is lost at pass 13, whose
// floor takes the assured 100 with the estimate spent. Allocation 1 (assured 100, poll 4) is
// offered 100 words a frame with no backlog: passes 4 to 11 find its estimate spent and grant
// 100 by the floor, aged or not, so every map carries 100 and its report of frame 11 shows 200
// words, 100 of them granted in map 12.
static void test_record_aged_floor() {
  std::printf("grant accounting: five and more lost reports, aged\n");
  RecordBench b(0, kFrameWords, 4);
  b.sla_excess(0, 0, 100, 100, 1, false);
  b.sla(1, 0, 100, false, 4);
  b.queue[1] = 0;
  for (uint32_t f = 0; f < 14; ++f) b.arrivals[{1, f}] = 100;
  const uint32_t ages0[14] = {0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 0, 1};
  const uint32_t ages1[14] = {0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 0, 0};
  for (uint32_t f = 0; f < 14; ++f) {
    if (f == 1) b.report(0, 1000);
    if (f == 3) b.report(0, 1450);
    if (f == 12) b.report(0, 300);
    report_burst(b, 1, {3, 4, 5, 6, 7, 8, 9, 10});
    b.run();
    const std::string which = std::to_string(f);
    EXPECT_EQ(b.state(0).age, ages0[f], ("allocation 0: age after pass " + which).c_str());
    EXPECT_EQ(b.state(1).age, ages1[f], ("allocation 1: age after pass " + which).c_str());
  }
  const int64_t demands0[14] = {0, 1000, 700, 1250, 1050, 850, 650, 450, 250, 150, 50, 0, 200, 0};
  const int64_t demands1[14] = {0, 100, 100, 100, 0, 0, 0, 0, 0, 0, 0, 0, 100, 100};
  for (uint32_t pass = 0; pass < 14; ++pass) {
    const std::string which = std::to_string(pass);
    const bool aged = pass >= 8 && pass <= 11;
    EXPECT_EQ(b.demand(0, pass), demands0[pass], ("allocation 0: demand of pass " + which).c_str());
    EXPECT_EQ(b.excess_demand(0, pass), aged ? 0 : demands0[pass], ("allocation 0: excess demand of pass " + which).c_str());
    const bool lost0 = (pass >= 4 && pass <= 11) || pass == 13;
    EXPECT_EQ(b.lost(0, pass), lost0, ("allocation 0: report lost in pass " + which).c_str());
    EXPECT_EQ(b.demand(1, pass), demands1[pass], ("allocation 1: demand of pass " + which).c_str());
    const bool lost1 = pass >= 4 && pass <= 11;
    EXPECT_EQ(b.lost(1, pass), lost1, ("allocation 1: report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), lost0 ? 100 : 0, ("allocation 0: floor of pass " + which).c_str());
    EXPECT_EQ(b.floor(1, pass), lost1 ? 100 : 0, ("allocation 1: floor of pass " + which).c_str());
  }
  const int grants0[15] = {0, 0, 300, 200, 200, 200, 200, 200, 200, 100, 100, 100, 100, 200, 100};
  const int grants1[15] = {0, 0, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100};
  for (uint32_t map = 1; map <= 14; ++map) {
    const std::string which = std::to_string(map);
    EXPECT_EQ(b.granted(0, map), grants0[map], ("allocation 0: grant in map " + which).c_str());
    EXPECT_EQ(b.granted(1, map), grants1[map], ("allocation 1: grant in map " + which).c_str());
  }
  expect_settled(b, "aged lost reports");
}

// An uncorrectable state read at pass 10, lead 2, for the allocation of the steady test. Pass 2
// writes gr3 as 0 with the rest of the entry, although map 10 held 95. The report of frame 10 is
// then missing, and pass 11 owes none (age 0, demand 0, no grant). The 65,535 that g2 holds for
// map 11 counts as no grant, so gr3 stays 0 after pass 11 and the missing report of frame 11 is
// not owed at pass 12 either: maps 13 to 15 hold no grant.
static void test_record_state_ue_gr3() {
  std::printf("grant accounting: gr3 of an uncorrectable state entry\n");
  RecordBench b(2, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  b.queue[0] = 0;
  for (uint32_t f = 0; f < 13; ++f) b.arrivals[{0, f}] = 95;
  for (uint32_t f = 0; f < 13; ++f) {
    report_burst(b, 0, {10, 11});
    if (f == 10) b.m.table_injection[2].kind = 2;
    b.run();
    if (f == 9) EXPECT_EQ(b.state(0).gr3, true, "gr3 before the bad read");
    if (f == 10) {
      StateEntry written;
      written.stamp = 13;
      written.g[0] = written.g[1] = written.g[2] = 65535;
      EXPECT_EQ(b.state(0) == written, true, "entry written as zero but for the stamp and g0 to g2");
      EXPECT_EQ(b.state(0).gr3, false, "gr3 written as 0");
      EXPECT_EQ(b.m.read(kTblStateHigh + 8, b.now()).data, 0x3FFull, "bits 218:192: g2's top bits, gr3 clear");
    }
    if (f == 11) {
      EXPECT_EQ(b.state(0).gr3, false, "gr3 from the mark of map 11, no grant");
      expect_record(b.state(0), 14, {0, 65535, 65535}, {0, 0, 0}, "record after pass 11");
    }
  }
  EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, "UE of the state read");
  EXPECT_EQ(b.demand(0, 10), -1, "allocation suppressed");
  EXPECT_EQ(b.lost(0, 11), false, "pass 11 owes no report");
  EXPECT_EQ(b.demand(0, 11), 0, "pass 11: the zero entry's estimate");
  EXPECT_EQ(b.lost(0, 12), false, "pass 12 owes no report");
  EXPECT_EQ(b.demand(0, 12), 0, "pass 12: the zero entry's estimate");
  EXPECT_EQ(b.state(0).age, 0, "age kept at the zero entry's 0");
  for (uint32_t map = 4; map <= 15; ++map) {
    const int expected = map >= 13 ? 0 : 95;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
  }
  expect_settled(b, "gr3 of an uncorrectable entry");
}

// gr3 moves with the record of every allocation whose entry is correctable. At lead 2 both
// allocations have the steady service above. Pass 10 suppresses allocation 0 (an uncorrectable
// report read) and passes 10 to 12 find allocation 1 inactive (its ONU inactive). Their records
// move on with no grant, gr3 taking map stamp - 3, and the frames of the maps that those passes
// built carry no report, which no pass counts as lost.
static void test_record_gr3_moves() {
  std::printf("grant accounting: gr3 of suppressed and inactive allocations\n");
  RecordBench b(2, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  b.sla(1, 0, 95, false, 4);
  for (int a = 0; a < 2; ++a) {
    b.queue[a] = 0;
    for (uint32_t f = 0; f < 18; ++f) b.arrivals[{a, f}] = 95;
  }
  // gr3 after pass P >= 1 is whether map P held a grant
  const bool gr3_0[18] = {0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1, 1, 1, 0};
  const bool gr3_1[18] = {0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 1, 1};
  for (uint32_t f = 0; f < 18; ++f) {
    report_burst(b, 0, {});
    report_burst(b, 1, {});
    if (f == 10) {
      b.m.table_injection[1].kind = 2;
      b.onu_active(1, false);
    }
    if (f == 13) b.onu_active(1, true);
    b.run();
    const std::string which = std::to_string(f);
    EXPECT_EQ(b.state(0).gr3, gr3_0[f], ("allocation 0: gr3 after pass " + which).c_str());
    EXPECT_EQ(b.state(1).gr3, gr3_1[f], ("allocation 1: gr3 after pass " + which).c_str());
    if (f == 10) {
      expect_record(b.state(0), 13, {0, 95, 95}, {0, 0, 0}, "allocation 0: suppressed, record moved on");
      expect_record(b.state(1), 13, {0, 95, 95}, {0, 0, 0}, "allocation 1: inactive, record moved on");
    }
    if (f == 12) expect_record(b.state(1), 15, {0, 0, 0}, {0, 0, 0}, "allocation 1: record after three inactive passes");
  }
  EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, "UE of the report read");
  EXPECT_EQ(b.demand(0, 10), -1, "allocation 0 suppressed");
  for (uint32_t pass = 10; pass <= 12; ++pass) EXPECT_EQ(b.demand(1, pass), -1, "allocation 1 inactive");
  for (uint32_t pass = 0; pass < 18; ++pass) {
    const std::string which = std::to_string(pass);
    EXPECT_EQ(b.lost(0, pass), false, ("allocation 0: no report lost in pass " + which).c_str());
    EXPECT_EQ(b.lost(1, pass), false, ("allocation 1: no report lost in pass " + which).c_str());
  }
  EXPECT_EQ(b.granted(0, 13), 0, "allocation 0: no grant in map 13");
  for (uint32_t map = 13; map <= 15; ++map) EXPECT_EQ(b.granted(1, map), 0, "allocation 1: no grant while inactive");
  expect_settled(b, "gr3 moves");
}

// UEs that a table's reads recorded with a code
static int count_table_code(const Model& m, int table, int code) {
  int n = 0;
  for (const ErrorEvent& event : m.event_log) n += event.record == kRecSla + table && event.code == code;
  return n;
}

// Lead, the table whose read is made uncorrectable (1 the report slot, 0 the SLA entry), and an
// age set before the suppressed pass
struct SuppressedCase {
  int lead;
  int table;
  uint32_t age;
};

// A suppressed allocation whose report was owed counts it as lost. At lead 0 the allocation of
// the sparse test is granted 190 in every even map (words from frame 2), and at lead 2 the one of
// the gr3 test is granted 174 in map 10 (words from frame 5). Pass 13 (lead 0, map 12 owed
// through g1) or pass 11 (lead 2, map 10 owed through gr3) is suppressed by a double-bit error in
// the report slot that holds the owed report, or by one in the SLA entry, which leaves the good
// fresh report in its slot unread. Either way the pass empties the slot, raises age by 1 (14 and
// 15 give 15) and moves the record on with no grant, every other field as read, so since stays at
// 1 or 3. The next pass owes no report, as the suppressed pass built map 14 with no grant, and has
// none in flight, so it takes up the lost-report grant: since + 1 frames, 190 in map 15 at lead 0
// (two frames, although three have passed since map 12), and four, 380 in map 15 at lead 2. At
// lead 0 the report of frame 15 shows 285, granted in map 17, and 190 follows in every odd map. At
// lead 2 it shows 475, of which map 19 takes the capped 380 and map 20 the 95 left.
static void test_record_suppressed_owed() {
  std::printf("grant accounting: the owed report of a suppressed allocation is lost\n");
  const SuppressedCase cases[] = {{0, 1, 0}, {0, 0, 0}, {0, 1, 14}, {0, 1, 15}, {2, 1, 0}, {2, 0, 0}};
  for (const SuppressedCase& c : cases) {
    std::string what = "lead " + std::to_string(c.lead) + (c.table == 1 ? ", report slot UE" : ", SLA entry UE");
    if (c.age > 0) what += ", age " + std::to_string(c.age) + " before";
    const bool lead0 = c.lead == 0;
    const uint32_t first_words = lead0 ? 2 : 5;
    const uint32_t suppressed = lead0 ? 13 : 11;
    const uint32_t frames = lead0 ? 24 : 18;
    const uint32_t fresh_pass = 16;
    const uint32_t raised = std::min<uint32_t>(c.age + 1, 15);
    const int parity = (suppressed - 1) & 1;
    RecordBench b(c.lead, 20000, 4);
    b.sla(0, 0, 95, false, 4);
    b.queue[0] = 0;
    for (uint32_t f = first_words; f < frames; ++f) b.arrivals[{0, f}] = 95;
    for (uint32_t f = 0; f < frames; ++f) {
      report_burst(b, 0, {});
      if (f == suppressed) {
        EXPECT_EQ(b.m.slots[0][0][parity].valid, true, (what + ": owed report in its slot").c_str());
        EXPECT_EQ(b.state(0).age, 0, (what + ": age before the suppressed pass").c_str());
        if (c.age > 0) b.m.state[0][0].age = c.age;
        b.m.table_injection[c.table].kind = 2;
      }
      b.run();
      const std::string which = std::to_string(f);

      // Check the entry written for the suppressed pass
      if (f == suppressed) {
        const StateEntry& t = b.state(0);
        EXPECT_EQ(t.age, raised, (what + ": age raised by the suppressed pass").c_str());
        EXPECT_EQ(t.since, lead0 ? 1 : 3, (what + ": since as read").c_str());
        EXPECT_EQ(t.ac, lead0 ? 206 : 380, (what + ": assured credit as read").c_str());
        EXPECT_EQ(t.fc, 0, (what + ": fixed credit as read").c_str());
        EXPECT_EQ(t.occ, lead0 ? 190 : 174, (what + ": occupancy as read, report not taken").c_str());
        EXPECT_EQ(t.gsince, lead0 ? 190 : 174, (what + ": gsince as read").c_str());
        EXPECT_EQ(t.hsince, 0, (what + ": hsince as read").c_str());
        expect_record(t, 14, {0, 0, lead0 ? 190u : 0u}, {0, 0, 0}, what + ": record moved on");
        EXPECT_EQ(t.gr3, false, (what + ": gr3 of a map without grant").c_str());
        EXPECT_EQ(b.m.slots[0][0][parity].valid, false, (what + ": slot emptied").c_str());
      }
      if (f == suppressed + 1) {
        EXPECT_EQ(b.state(0).ac, lead0 ? 111 : 0, (what + ": assured credit after the floor").c_str());
        EXPECT_EQ(b.state(0).since, 0, (what + ": since after the floor's grant").c_str());
      }
      const uint32_t age = f >= suppressed && f < fresh_pass ? raised : 0;
      EXPECT_EQ(b.state(0).age, age, (what + ": age after pass " + which).c_str());
    }
    EXPECT_EQ(count_table_code(b.m, c.table, kCodeDoubleBit), 1, (what + ": one UE of the table read").c_str());
    EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, (what + ": no other UE").c_str());

    // Demands, floors and grants, worked pass by pass
    std::map<uint32_t, int64_t> demands;
    std::map<uint32_t, int> grants;
    if (lead0) {
      demands = {{5, 269}, {7, 190}, {9, 190}, {11, 190}, {13, -1}, {16, 285}, {18, 190}, {20, 190}, {22, 190}};
      grants = {{4, 16},   {6, 269},  {8, 190},  {10, 190}, {12, 190},
                {15, 190}, {17, 285}, {19, 190}, {21, 190}, {23, 190}};
    } else {
      demands = {{7, 174}, {11, -1}, {16, 475}, {17, 95}};
      grants = {{6, 16}, {10, 174}, {15, 380}, {19, 380}, {20, 95}};
    }
    for (uint32_t pass = 0; pass < frames; ++pass) {
      const std::string which = std::to_string(pass);
      const int64_t floor = pass == suppressed ? -1 : pass == suppressed + 1 ? (lead0 ? 190 : 380) : 0;
      EXPECT_EQ(b.demand(0, pass), demands[pass], (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), false, (what + ": no active pass finds a report lost, pass " + which).c_str());
      EXPECT_EQ(b.floor(0, pass), floor, (what + ": floor of pass " + which).c_str());
      EXPECT_EQ(b.carried(0, pass), pass == suppressed + 1,
                (what + ": lost-report grant taken up in pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= frames + c.lead; ++map)
      EXPECT_EQ(b.granted(0, map), grants[map], (what + ": grant in map " + std::to_string(map)).c_str());
    EXPECT_EQ(b.queue[0], lead0 ? 190 : 665, (what + ": queue after the last burst").c_str());
    expect_settled(b, what);
  }
}

// A suppressed pass that owes no report keeps the age. At lead 0, the allocation granted 190 in
// every even map has the report of frame 10 lost, so pass 11 raises age to 1 and grants the floor
// of 190 in map 12. Pass 12 reads an empty slot with a double-bit error and is suppressed. Map 11
// held no grant, so nothing was owed: age stays at 1, and since (0) and the assured credit (111)
// stay as read. The report of frame 12 is fresh at pass 13 and shows 190, granted in map 14 from
// the credit of 206, and the grants of every even map go on.
static void test_record_suppressed_not_owed() {
  std::printf("grant accounting: a suppressed pass that owes no report keeps the age\n");
  RecordBench b(0, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  b.queue[0] = 0;
  for (uint32_t f = 2; f < 18; ++f) b.arrivals[{0, f}] = 95;
  for (uint32_t f = 0; f < 18; ++f) {
    report_burst(b, 0, {10});
    if (f == 12) {
      EXPECT_EQ(b.m.slots[0][0][1].valid, false, "no report of frame 11 in its slot");
      b.m.table_injection[1].kind = 2;
    }
    b.run();
    const std::string which = std::to_string(f);
    if (f == 12) {
      const StateEntry& t = b.state(0);
      EXPECT_EQ(t.since, 0, "since as read");
      EXPECT_EQ(t.ac, 111, "assured credit as read");
      EXPECT_EQ(t.gsince, 380, "gsince as read");
      expect_record(t, 13, {0, 190, 0}, {0, 0, 0}, "record moved on");
      EXPECT_EQ(t.gr3, true, "gr3 of map 10");
    }
    EXPECT_EQ(b.state(0).age, f == 11 || f == 12 ? 1 : 0, ("age after pass " + which).c_str());
  }
  EXPECT_EQ(count_table_code(b.m, 1, kCodeDoubleBit), 1, "one UE of the report read");
  std::map<uint32_t, int64_t> demands = {{5, 269}, {7, 190}, {9, 190}, {12, -1}, {13, 190}, {15, 190}, {17, 190}};
  for (uint32_t pass = 0; pass < 18; ++pass) {
    const std::string which = std::to_string(pass);
    EXPECT_EQ(b.demand(0, pass), demands[pass], ("demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), pass == 11, ("report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), pass == 11 ? 190 : pass == 12 ? -1 : 0, ("floor of pass " + which).c_str());
    EXPECT_EQ(b.carried(0, pass), false, ("no lost-report grant taken up in pass " + which).c_str());
  }
  for (uint32_t map = 1; map <= 18; ++map) {
    const int expected = map == 4 ? 16 : map == 6 ? 269 : map >= 8 && map % 2 == 0 ? 190 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
  }
  EXPECT_EQ(b.queue[0], 285, "queue after the last burst");
  expect_settled(b, "suppressed pass without an owed report");
}

// An inactive allocation keeps every field as read, its age included, even when its report was
// owed. At lead 0 the allocation granted 190 in every even map is inactive at pass 13, its ONU
// inactive or its SLA entry committed with enable clear, while the report of frame 12 (map 12
// granted) waits in its slot. The pass empties the slot and moves the record on, and age stays
// 0, so pass 14 has no lost-report grant. Passes 14 and 15 grant nothing, and pass 16, four
// passes after the last grant (since is kept at 1 by pass 13), polls with 16 words in map 17.
// That burst reports 649 words (frames 12 to 17 less the poll), so pass 18 grants the capped
// 380 in map 19 and pass 19 the 95 of its credit in map 20 against the 269 left.
static void test_record_inactive_owed() {
  std::printf("grant accounting: an inactive allocation keeps its age\n");
  for (bool onu_off : {true, false}) {
    const std::string what = onu_off ? "ONU inactive" : "SLA enable clear";
    RecordBench b(0, 20000, 4);
    b.sla(0, 0, 95, false, 4);
    b.queue[0] = 0;
    for (uint32_t f = 2; f < 20; ++f) b.arrivals[{0, f}] = 95;
    for (uint32_t f = 0; f < 20; ++f) {
      report_burst(b, 0, {});
      if (f == 13) {
        EXPECT_EQ(b.m.slots[0][0][0].valid, true, (what + ": owed report in its slot").c_str());
        if (onu_off)
          b.onu_active(0, false);
        else
          b.sla(0, 0, 95, false, 4, false);
      }
      if (f == 14) {
        if (onu_off)
          b.onu_active(0, true);
        else
          b.sla(0, 0, 95, false, 4);
      }
      b.run();
      if (f == 13) {
        const StateEntry& t = b.state(0);
        EXPECT_EQ(t.since, 1, (what + ": since as read").c_str());
        EXPECT_EQ(t.ac, 206, (what + ": assured credit as read").c_str());
        EXPECT_EQ(t.occ, 190, (what + ": occupancy as read").c_str());
        EXPECT_EQ(t.gsince, 190, (what + ": gsince as read").c_str());
        expect_record(t, 14, {0, 0, 190}, {0, 0, 0}, what + ": record moved on");
        EXPECT_EQ(t.gr3, false, (what + ": gr3 of map 11").c_str());
        EXPECT_EQ(b.m.slots[0][0][0].valid, false, (what + ": slot emptied").c_str());
      }
      EXPECT_EQ(b.state(0).age, 0, (what + ": age after pass " + std::to_string(f)).c_str());
    }
    EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 0, (what + ": no UE").c_str());
    std::map<uint32_t, int64_t> demands = {{5, 269}, {7, 190}, {9, 190}, {11, 190}, {13, -1}, {18, 649}, {19, 269}};
    for (uint32_t pass = 0; pass < 20; ++pass) {
      const std::string which = std::to_string(pass);
      EXPECT_EQ(b.demand(0, pass), demands[pass], (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), false, (what + ": no report lost in pass " + which).c_str());
      EXPECT_EQ(b.floor(0, pass), pass == 13 ? -1 : 0, (what + ": floor of pass " + which).c_str());
      EXPECT_EQ(b.carried(0, pass), false, (what + ": no lost-report grant in pass " + which).c_str());
    }
    std::map<uint32_t, int> grants = {{4, 16}, {6, 269}, {8, 190}, {10, 190}, {12, 190}, {17, 16}, {19, 380}, {20, 95}};
    for (uint32_t map = 1; map <= 20; ++map)
      EXPECT_EQ(b.granted(0, map), grants[map], (what + ": grant in map " + std::to_string(map)).c_str());
    EXPECT_EQ(b.queue[0], 459, (what + ": queue after the last burst").c_str());
    expect_settled(b, what);
  }
}

// An allocation offered exactly its assured 95 words a frame (fixed 0, poll 4, capacity 20,000,
// AGE_LIMIT 4) from the frame before its first poll settles into grants every other frame at lead
// 0 and every third frame at lead 1. Lead 0, words from frame 2: the poll of map 4 reports 269,
// granted in map 6, and each fresh report of an even frame then shows 190, granted in the next
// even map with the credit at 301. Lead 1, words from frame 4: the poll of map 5 reports 174,
// granted in map 8, and each fresh report then shows 285, granted every third map from 11 with
// the credit at its cap of 380. The odd maps (lead 0) or the two maps between (lead 1) hold no
// grant, so their frames send no report and owe none. Each lost report finds the estimate spent
// (demand 0) and is granted the assured words of the two or three frames since the last grant,
// 190 or 285, so every map carries the grant of the run without losses and the 95 words of every
// frame are granted.
static void test_record_lost_sparse() {
  std::printf("grant accounting: lost reports of grants every second and third frame\n");
  for (int lead = 0; lead <= 1; ++lead)
    for (uint32_t lost : {1u, 2u, 4u}) {
      const std::string what = "lead " + std::to_string(lead) + ", " + std::to_string(lost) + " lost";
      const uint32_t period = lead == 0 ? 2 : 3;
      const uint32_t each = 95 * period;
      const uint32_t first_words = lead == 0 ? 2 : 4;
      const uint32_t poll_map = lead == 0 ? 4 : 5;
      const uint32_t catch_up_map = lead == 0 ? 6 : 8;
      const uint32_t catch_up = lead == 0 ? 269 : 174;
      const uint32_t steady_map = lead == 0 ? 8 : 11;
      const uint32_t frames = lead == 0 ? 40 : 45;
      RecordBench b(lead, 20000, 4);
      b.sla(0, 0, 95, false, 4);
      b.queue[0] = 0;
      for (uint32_t f = first_words; f < frames; ++f) b.arrivals[{0, f}] = 95;
      std::set<uint32_t> lost_frames;
      for (uint32_t k = 0; k < lost; ++k) lost_frames.insert(steady_map + period * (1 + k));
      const uint32_t last_lost_pass = *lost_frames.rbegin() + 1;
      for (uint32_t f = 0; f < frames; ++f) {
        report_burst(b, 0, lost_frames);
        b.run();
        if (f == last_lost_pass) EXPECT_EQ(b.state(0).age, lost, (what + ": age after the lost reports").c_str());
      }

      // Demands: the catch-up, then each grant of the pattern, and none for a lost report
      for (uint32_t pass = 0; pass < frames; ++pass) {
        const std::string which = std::to_string(pass);
        const bool lost_pass = lost_frames.count(pass - 1) != 0;
        const bool grant_pass = pass + 1 + lead >= steady_map && (pass + 1 + lead - steady_map) % period == 0;
        const int64_t expected = pass + 1 + lead == catch_up_map ? catch_up : grant_pass && !lost_pass ? each : 0;
        EXPECT_EQ(b.demand(0, pass), expected, (what + ": demand of pass " + which).c_str());
        EXPECT_EQ(b.lost(0, pass), lost_pass, (what + ": report lost in pass " + which).c_str());
        EXPECT_EQ(b.floor(0, pass), lost_pass ? each : 0, (what + ": floor of pass " + which).c_str());
      }
      // Grants, and whole periods from the one that ends at the first steady map
      const uint32_t window_first = steady_map + 1 - period;
      const uint32_t window_last = steady_map + period * ((frames - steady_map) / period);
      int window = 0;
      for (uint32_t map = 1; map <= frames + lead; ++map) {
        const bool grant_map = map >= steady_map && (map - steady_map) % period == 0;
        const int expected = map == poll_map ? 16 : map == catch_up_map ? catch_up : grant_map ? each : 0;
        EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
        if (map >= window_first && map <= window_last) window += b.granted(0, map);
      }
      EXPECT_EQ(window, 95 * (window_last - window_first + 1),
                (what + ": 95 words for every frame of maps " + std::to_string(window_first) + " to " +
                 std::to_string(window_last)).c_str());
      EXPECT_EQ(b.state(0).age, 0, (what + ": report fresh again").c_str());
      // The last burst leaves the 285 words of the steady pattern: frames 38 and 39 at lead 0 (the
      // 190 of frame 38 less its grant of 190 shown again), frames 42 to 44 at lead 1
      EXPECT_EQ(b.queue[0], 285, (what + ": no backlog after the last burst").c_str());
      expect_settled(b, what);
    }
}

// Lead 0 and the allocation above, the report of map 6's frame lost. The catch-up grant of 269
// in map 6 leaves the assured credit at 111. Pass 7, two frames after that grant, finds the
// estimate spent and grants the floor of 190, not the owed map's 269, in map 8, which leaves the
// credit of 301 at 111 again. The report of frame 8 shows 190, granted in map 10, and the pattern
// of 190 every other frame goes on as without the loss: 95 words for each of frames 7 to 40.
static void test_record_lost_catch_up() {
  std::printf("grant accounting: a lost report after a catch-up grant\n");
  RecordBench b(0, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  b.queue[0] = 0;
  for (uint32_t f = 2; f < 40; ++f) b.arrivals[{0, f}] = 95;
  for (uint32_t f = 0; f < 40; ++f) {
    report_burst(b, 0, {6});
    b.run();
    if (f == 5) EXPECT_EQ(b.state(0).ac, 111, "assured credit after the catch-up grant");
    if (f == 7) {
      EXPECT_EQ(b.state(0).age, 1, "age after the lost report");
      EXPECT_EQ(b.state(0).ac, 111, "assured credit after the lost report's grant");
    }
  }
  for (uint32_t pass = 0; pass < 40; ++pass) {
    const std::string which = std::to_string(pass);
    const int64_t expected = pass == 5 ? 269 : pass >= 9 && pass % 2 == 1 ? 190 : 0;
    EXPECT_EQ(b.demand(0, pass), expected, ("demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), pass == 7, ("report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), pass == 7 ? 190 : 0, ("floor of pass " + which).c_str());
  }
  int window = 0;
  for (uint32_t map = 1; map <= 40; ++map) {
    const int expected = map == 4 ? 16 : map == 6 ? 269 : map >= 8 && map % 2 == 0 ? 190 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
    if (map >= 7) window += b.granted(0, map);
  }
  EXPECT_EQ(window, 95 * 34, "95 words for every frame from 7 to 40");
  EXPECT_EQ(b.queue[0], 285, "no backlog after the last burst");
  expect_settled(b, "lost report after the catch-up");
}

// Lead 2 and the allocation above with words from frame 5. The poll of map 6 reports 174, granted
// in map 10, and maps 11 to 13 hold no grant. The report of frame 10 is lost at pass 11, owed
// through gr3 (d = 1, o = 3), which holds no grant size. Pass 11 comes four frames after pass
// 7's grant, so its floor is four frames of assured, 380 words, granted in map 14 from the credit
// at its cap. Maps 15 to 17 hold no grant and owe no report, and the report of frame 14 shows the
// 380 words of frames 11 to 14, granted in map 18.
static void test_record_lost_gr3_floor() {
  std::printf("grant accounting: a lost report owed through gr3, four frames after the last grant\n");
  RecordBench b(2, 20000, 4);
  b.sla(0, 0, 95, false, 4);
  b.queue[0] = 0;
  for (uint32_t f = 5; f < 16; ++f) b.arrivals[{0, f}] = 95;
  for (uint32_t f = 0; f < 16; ++f) {
    report_burst(b, 0, {10});
    b.run();
    if (f == 10) {
      EXPECT_EQ(b.state(0).gr3, true, "gr3 after pass 10, map 10 granted");
      EXPECT_EQ(b.state(0).since, 3, "passes since the grant of map 10");
      EXPECT_EQ(b.state(0).ac, 380, "assured credit at its cap");
    }
    if (f == 11) {
      EXPECT_EQ(b.state(0).age, 1, "age after the lost report");
      EXPECT_EQ(b.state(0).ac, 0, "assured credit spent by the floor");
    }
  }
  for (uint32_t pass = 0; pass < 16; ++pass) {
    const std::string which = std::to_string(pass);
    const int64_t expected = pass == 7 ? 174 : pass == 15 ? 380 : 0;
    EXPECT_EQ(b.demand(0, pass), expected, ("demand of pass " + which).c_str());
    EXPECT_EQ(b.lost(0, pass), pass == 11, ("report lost in pass " + which).c_str());
    EXPECT_EQ(b.floor(0, pass), pass == 11 ? 380 : 0, ("floor of pass " + which).c_str());
  }
  for (uint32_t map = 1; map <= 18; ++map) {
    const int expected = map == 6 ? 16 : map == 10 ? 174 : map == 14 || map == 18 ? 380 : 0;
    EXPECT_EQ(b.granted(0, map), expected, ("grant in map " + std::to_string(map)).c_str());
  }
  EXPECT_EQ(b.queue[0], 475, "the words of frames 11 to 15 queued after the last burst");
  expect_settled(b, "lost report through gr3");
}

// Frames since the last grant, a since set before the lost pass (or -1), the assured words from
// the lost pass on, whether gsince is set at its limit, and the floor and grant expected
struct FloorCase {
  uint32_t frames;
  int since;
  uint32_t assured;
  bool unknown;
  int64_t floor;
  int grant;
};

// One lost report of a cooperative allocation with assured 100 a frame (fixed 0, poll 0,
// capacity 20,000, AGE_LIMIT 15) whose words are all hinted. Hints of 100 words for maps X = 9 +
// LEAD (pass 8) and P + 1 + LEAD (pass P, where P is not 8) arrive before their bursts, so the
// queue is empty after every burst and each hinted pass grants its 100. The report of frame X is
// lost at pass F = 10 + LEAD, which finds the estimate spent and grants the floor in map F + 1 +
// LEAD, the assured words of the k = F - P frames since the last grant, this one included. The
// record's lost map lies at most LEAD + 2 passes back, so k runs from 1 to LEAD + 2, and the
// credit, at its cap of 400 before pass 8 and again at pass F, covers every floor. The cases of
// 4 or more frames set t.since to 3, 4 or 255 before pass F and take four frames, 400 words, at
// every lead. An SLA commit of assured 300 at tick F raises the floor of four frames to 1,200,
// above the assured credit of 700, which then bounds the grant, and gsince at its limit makes
// the estimate unknown, which leaves the floor as it is.
static void test_record_lost_floor() {
  std::printf("grant accounting: the floor of a lost report at 1 to 4 and more frames since the last grant\n");
  for (int lead = 0; lead <= 2; ++lead) {
    std::vector<FloorCase> cases;
    for (uint32_t k = 1; k <= 2u + lead; ++k) cases.push_back({k, -1, 100, false, 100 * int64_t(k), 100 * int(k)});
    for (int since : {3, 4, 255}) cases.push_back({2u + lead, since, 100, false, 400, 400});
    if (lead == 2) cases.push_back({4, -1, 300, false, 1200, 700});
    if (lead == 0) cases.push_back({1, -1, 100, true, 100, 100});
    for (const FloorCase& c : cases) {
      const uint32_t first = 8, lost_pass = 10 + lead, last = lost_pass - c.frames;
      const uint32_t lost_map = first + 1 + lead, last_map = last + 1 + lead, floor_map = lost_pass + 1 + lead;
      std::string what = "lead " + std::to_string(lead) + ", " + std::to_string(c.frames) + " frames";
      if (c.since >= 0) what += ", since set to " + std::to_string(c.since);
      if (c.assured != 100) what += ", assured raised to " + std::to_string(c.assured);
      if (c.unknown) what += ", gsince at its limit";
      RecordBench b(lead, 20000, 15);
      b.sla(0, 0, 100, true);
      b.queue[0] = 0;
      b.arrivals[{0, lost_map}] = 100;
      b.arrivals[{0, last_map}] = 100;
      for (uint32_t f = 0; f < 20; ++f) {
        report_burst(b, 0, {lost_map});
        if (f == first || f == last) b.hint(0, 100);
        if (f == lost_pass) {
          if (c.since >= 0) b.m.state[0][0].since = c.since;
          if (c.assured != 100) b.sla(0, 0, c.assured, true);
          if (c.unknown) b.m.state[0][0].gsince = kGsinceMax;
          // Check the credit that pass F reads: the last grant took 100 of 400, and each pass
          // after it added 100 up to the cap
          EXPECT_EQ(b.state(0).ac, c.frames == 1 ? 300 : 400, (what + ": assured credit before the lost pass").c_str());
        }
        b.run();
        if (f == lost_pass) EXPECT_EQ(b.state(0).age, 1, (what + ": age after the lost report").c_str());
      }
      for (uint32_t pass = 0; pass < 20; ++pass) {
        const std::string which = std::to_string(pass);
        EXPECT_EQ(b.lost(0, pass), pass == lost_pass, (what + ": report lost in pass " + which).c_str());
        const bool hinted = pass == first || pass == last;
        EXPECT_EQ(b.demand(0, pass), hinted ? 100 : 0, (what + ": demand of pass " + which).c_str());
        EXPECT_EQ(b.floor(0, pass), pass == lost_pass ? c.floor : 0, (what + ": floor of pass " + which).c_str());
      }
      for (uint32_t map = 1; map <= 20u + lead; ++map) {
        const int expected = map == lost_map || map == last_map ? 100 : map == floor_map ? c.grant : 0;
        EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
      }
      EXPECT_EQ(b.queue[0], 0, (what + ": every hinted word granted in its own frame").c_str());
      expect_settled(b, what);
    }
  }
}

// Lost-report grants carried into a later pass, at leads 0 and 1, for the allocation offered
// exactly its assured 95 words a frame that settles into grants every other frame (lead 0, from
// map 8) or every third frame (lead 1, from map 11). The report of grant map X (12 or 14) is lost
// at pass X + 1, which finds the estimate spent and has a floor of the grant, 190 or 285, but
// pass 1 defers it (budget 0) or its map is withheld, so map X + 2 + LEAD holds no grant. Pass
// X + 2 finds no report owed, because map X + 1 held no grant, and none in flight, so it takes up
// the lost-report grant with since at 2 or 3: three or four frames of assured, 285 or 380, from
// the credit at its cap. The report of that grant is in flight at pass X + 3, which grants
// nothing, and the fresh report after it restarts the pattern one frame later, with the 95 words
// of every frame granted. With the report of map X fresh and the same deferral (age 0) there
// is no lost-report grant: pass X + 2 grants the report's words by the demand, and the catch-up
// of the deferred frame follows one period later.
static void test_record_lost_carried() {
  std::printf("grant accounting: the lost-report grant carried after a deferral and a withheld map\n");
  enum { kDeferred, kWithheld, kDeferredAlone };
  for (int lead = 0; lead <= 1; ++lead)
    for (int kind : {kDeferred, kWithheld, kDeferredAlone}) {
      const char* names[3] = {"lost report, pass deferred", "lost report, map withheld",
                               "pass deferred, no report lost"};
      const std::string what = "lead " + std::to_string(lead) + ", " + names[kind];
      const uint32_t period = lead == 0 ? 2 : 3;
      const uint32_t each = 95 * period;
      const uint32_t longer = 95 * (period + 1);
      const uint32_t first_words = lead == 0 ? 2 : 4;
      const uint32_t poll_map = lead == 0 ? 4 : 5;
      const uint32_t catch_up_map = lead == 0 ? 6 : 8;
      const uint32_t catch_up = lead == 0 ? 269 : 174;
      const uint32_t steady_map = lead == 0 ? 8 : 11;
      const uint32_t frames = lead == 0 ? 40 : 45;
      const uint32_t x = lead == 0 ? 12 : 14;
      const bool lost = kind != kDeferredAlone;
      RecordBench b(lead, 20000, 4);
      b.sla(0, 0, 95, false, 4);
      b.queue[0] = 0;
      for (uint32_t f = first_words; f < frames; ++f) b.arrivals[{0, f}] = 95;
      std::set<uint32_t> lost_frames;
      if (lost) lost_frames.insert(x);
      for (uint32_t f = 0; f < frames; ++f) {
        report_burst(b, 0, lost_frames);
        if (f == x + 1 && kind == kWithheld) b.m.map_withheld_forced[0] = true;
        if (f == x + 1 && kind != kWithheld) b.m.write(kPortBase + kPregCapacity, 0, 0xFF, b.now());
        if (f == x + 2) {
          b.m.map_withheld_forced[0] = false;
          b.m.write(kPortBase + kPregCapacity, 20000, 0xFF, b.now());
          EXPECT_EQ(b.state(0).since, period, (what + ": passes since the last grant, read by pass X + 2").c_str());
        }
        b.run();
        if (f == x + 1 || f == x + 2)
          EXPECT_EQ(b.state(0).age, lost ? 1 : 0, (what + ": age after pass " + std::to_string(f)).c_str());
      }

      // Flags, floors and demands of the passes around the event
      for (uint32_t pass = steady_map; pass < frames; ++pass) {
        const std::string which = std::to_string(pass);
        EXPECT_EQ(b.lost(0, pass), lost && pass == x + 1, (what + ": report lost in pass " + which).c_str());
        EXPECT_EQ(b.carried(0, pass), lost && pass == x + 2,
                  (what + ": lost-report grant carried in pass " + which).c_str());
        const int64_t floor = !lost ? 0 : pass == x + 1 ? each : pass == x + 2 ? longer : 0;
        EXPECT_EQ(b.floor(0, pass), floor, (what + ": floor of pass " + which).c_str());
      }
      EXPECT_EQ(b.demand(0, x + 1), lost ? 0 : each, (what + ": demand of the deferred pass").c_str());
      EXPECT_EQ(b.demand(0, x + 2), lost ? 0 : each, (what + ": demand of pass X + 2").c_str());
      if (kind == kWithheld)
        EXPECT_EQ(b.m.port[0].maps_withheld, 1, (what + ": one map withheld").c_str());
      else
        EXPECT_EQ(b.short_reason(0, x + 1), kShortDeferred, (what + ": deferred in pass X + 1").c_str());

      // Grants: the pattern up to map X, then the carried grant or the demand one period on
      const uint32_t resumed = x + period + 1;
      const uint32_t window_first = steady_map + 1 - period;
      const uint32_t window_last = resumed + period * ((frames - 1 - resumed) / period);
      int window = 0;
      for (uint32_t map = 1; map <= frames + lead; ++map) {
        int expected = 0;
        if (map == poll_map)
          expected = 16;
        else if (map == catch_up_map)
          expected = catch_up;
        else if (map <= x)
          expected = map >= steady_map && (map - steady_map) % period == 0 ? each : 0;
        else if (map >= resumed && (map - resumed) % period == 0)
          expected = map == (lost ? resumed : resumed + period) ? longer : each;
        EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
        if (map >= window_first && map <= window_last) window += b.granted(0, map);
      }
      EXPECT_EQ(window, 95 * (window_last - window_first + 1),
                (what + ": 95 words for every frame of maps " + std::to_string(window_first) + " to " +
                 std::to_string(window_last)).c_str());
      EXPECT_EQ(b.state(0).age, 0, (what + ": report fresh again").c_str());
      expect_settled(b, what);
    }
}

// The allocation offered exactly its assured 95 words a frame with grants in every map (the
// steady case above), pass 10 deferred (budget 0), so map 11 + LEAD holds no grant, and the
// report of frame 10 + LEAD lost. Pass 11 + LEAD finds it lost and grants its floor, one frame
// (at lead 0 two, as pass 10 granted nothing). Pass 12 + LEAD finds no report owed, since map 11 +
// LEAD held no grant, but the grants of maps 12 + LEAD on are in flight, so it waits for their
// reports and grants nothing, its estimate spent. Pass 13 + LEAD reads the report of map 12 +
// LEAD, which holds the deferred frame's words.
static void test_record_lost_in_flight() {
  std::printf("grant accounting: no lost-report grant while a grant is in flight\n");
  for (int lead = 0; lead <= 2; ++lead) {
    const std::string what = "lead " + std::to_string(lead);
    const uint32_t lost_pass = 11 + lead;
    const uint32_t frames = 14 + lead;
    RecordBench b(lead, 20000, 4);
    b.sla(0, 0, 95, false, 4);
    b.queue[0] = 0;
    for (uint32_t f = 0; f < frames; ++f) b.arrivals[{0, f}] = 95;
    for (uint32_t f = 0; f < frames; ++f) {
      report_burst(b, 0, {10u + lead});
      if (f == 10) b.m.write(kPortBase + kPregCapacity, 0, 0xFF, b.now());
      if (f == 11) b.m.write(kPortBase + kPregCapacity, 20000, 0xFF, b.now());
      b.run();
      if (f == lost_pass || f == lost_pass + 1)
        EXPECT_EQ(b.state(0).age, 1, (what + ": age after pass " + std::to_string(f)).c_str());
    }
    EXPECT_EQ(b.short_reason(0, 10), kShortDeferred, (what + ": pass 10 deferred").c_str());
    for (uint32_t pass = 0; pass < frames; ++pass) {
      const std::string which = std::to_string(pass);
      int64_t demand = pass == 0 ? 0 : 95;
      if (pass == 11) demand = lead == 0 ? 95 : 190;
      if (pass >= lost_pass && pass <= lost_pass + 1) demand = lead == 0 && pass == lost_pass ? 95 : 0;
      if (pass == lost_pass + 2) demand = 190;
      EXPECT_EQ(b.demand(0, pass), demand, (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), pass == lost_pass, (what + ": report lost in pass " + which).c_str());
      EXPECT_EQ(b.carried(0, pass), false, (what + ": no lost-report grant carried in pass " + which).c_str());
      const int64_t floor = pass != lost_pass ? 0 : lead == 0 ? 190 : 95;
      EXPECT_EQ(b.floor(0, pass), floor, (what + ": floor of pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= frames + lead; ++map) {
      int expected = map <= 1u + lead ? 0 : 95;
      if (map == 11u + lead || map == 13u + 2 * lead) expected = 0;
      if (map == 12u + lead || map == 14u + 2 * lead) expected = 190;
      EXPECT_EQ(b.granted(0, map), expected, (what + ": grant in map " + std::to_string(map)).c_str());
    }
    EXPECT_EQ(b.state(0).age, 0, (what + ": report fresh again").c_str());
    expect_settled(b, what);
  }
}

// A silent ONU at AGE_LIMIT 4: no report ever comes. Allocation 0 (fixed 50, assured 100, poll 4)
// is granted its fixed 50 in maps 1 + LEAD on, so from pass 2 + LEAD every pass finds a report
// lost and grants the floor of one frame beside the fixed words: fixed plus assured, 150, in
// every map from 3 + 2 x LEAD, aged or not. Allocation 1 (fixed 0, assured 100, poll 4) is polled
// by pass 3 (map 4 + LEAD), whose report is lost at pass 5 + LEAD, LEAD + 1 passes after the
// poll: its floor of LEAD + 2 frames, and every LEAD + 2 passes the next one, as each grant's
// report is lost and the passes between have it in flight. That is its assured 100 a frame.
static void test_record_lost_silent() {
  std::printf("grant accounting: a silent ONU granted fixed plus assured\n");
  for (int lead = 0; lead <= 2; ++lead) {
    const std::string what = "lead " + std::to_string(lead);
    const uint32_t frames = 30;
    const uint32_t period = lead + 2;
    RecordBench b(lead, 20000, 4);
    b.sla(0, 50, 100, false, 4);
    b.sla(1, 0, 100, false, 4);
    const uint32_t first_lost1 = 5 + lead;
    auto lost1 = [&](uint32_t pass) { return pass >= first_lost1 && (pass - first_lost1) % period == 0; };
    uint32_t ages1 = 0;
    for (uint32_t f = 0; f < frames; ++f) {
      b.run();
      const std::string which = std::to_string(f);
      const uint32_t ages0 = f >= 2u + lead ? std::min<uint32_t>(f - 1 - lead, 15) : 0;
      if (lost1(f)) ages1 = std::min<uint32_t>(ages1 + 1, 15);
      EXPECT_EQ(b.state(0).age, ages0, (what + ": allocation 0: age after pass " + which).c_str());
      EXPECT_EQ(b.state(1).age, ages1, (what + ": allocation 1: age after pass " + which).c_str());
    }
    for (uint32_t pass = 0; pass < frames; ++pass) {
      const std::string which = std::to_string(pass);
      const bool lost0 = pass >= 2u + lead;
      EXPECT_EQ(b.lost(0, pass), lost0, (what + ": allocation 0: report lost in pass " + which).c_str());
      EXPECT_EQ(b.floor(0, pass), lost0 ? 100 : 0, (what + ": allocation 0: floor of pass " + which).c_str());
      EXPECT_EQ(b.lost(1, pass), lost1(pass), (what + ": allocation 1: report lost in pass " + which).c_str());
      EXPECT_EQ(b.floor(1, pass), lost1(pass) ? 100 * period : 0,
                (what + ": allocation 1: floor of pass " + which).c_str());
      EXPECT_EQ(b.carried(0, pass) || b.carried(1, pass), false, (what + ": nothing carried in pass " + which).c_str());
      EXPECT_EQ(b.demand(0, pass), 0, (what + ": allocation 0: demand of pass " + which).c_str());
      EXPECT_EQ(b.demand(1, pass), 0, (what + ": allocation 1: demand of pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= frames + lead; ++map) {
      const std::string which = std::to_string(map);
      const int fixed = map <= 0u + lead ? 0 : map <= 2u + 2 * lead ? 50 : 150;
      EXPECT_EQ(b.granted(0, map), fixed, (what + ": allocation 0: grant in map " + which).c_str());
      const uint32_t pass = map - 1 - lead;
      const int assured = map == 4u + lead ? 16 : map >= 1u + lead && lost1(pass) ? 100 * int(period) : 0;
      EXPECT_EQ(b.granted(1, map), assured, (what + ": allocation 1: grant in map " + which).c_str());
    }
    expect_settled(b, what);
  }
}

// Each credit holds four frames of its rate. Fixed 50 and assured 100 at lead 0, the maps of
// passes 0 to 4 withheld, so no credit is used: the fixed credit runs 50, 100, 150, 200 and stays
// at 200, the assured credit 100 to 400 and stays at 400. Pass 5 takes a report of 1,000 words and
// grants both caps, 600 words, and pass 6 the next frame of each, 150 words, against the 400
// words left.
static void test_record_credit_caps() {
  std::printf("grant accounting: both credits capped at four frames\n");
  RecordBench b(0, 20000, 15);
  b.sla(0, 50, 100, false);
  for (uint32_t f = 0; f < 5; ++f) {
    b.m.map_withheld_forced[0] = true;
    b.run();
    const std::string which = std::to_string(f);
    const uint32_t frames = std::min<uint32_t>(f + 1, 4);
    EXPECT_EQ(b.state(0).fc, 50 * frames, ("fixed credit after withheld pass " + which).c_str());
    EXPECT_EQ(b.state(0).ac, 100 * frames, ("assured credit after withheld pass " + which).c_str());
  }
  b.m.map_withheld_forced[0] = false;
  EXPECT_EQ(b.m.port[0].maps_withheld, 5, "maps withheld");
  b.report(0, 1000);
  b.run();
  EXPECT_EQ(b.demand(0, 5), 1000, "report after the withheld maps");
  EXPECT_EQ(b.granted(0, 6), 600, "four frames of fixed and four of assured credit");
  EXPECT_EQ(b.state(0).fc, 0, "fixed credit spent");
  EXPECT_EQ(b.state(0).ac, 0, "assured credit spent");
  b.report(0, 1000);
  b.run();
  EXPECT_EQ(b.demand(0, 6), 400, "report less map 6");
  EXPECT_EQ(b.granted(0, 7), 150, "one frame of each credit");
  expect_settled(b, "credit caps");
}

// A stored double-bit error in the state entry of an idle allocation (assured 100, poll 0, no
// words), at every lead. Pass 5 stores the entry with the error and pass 6 finds it uncorrectable,
// suppresses the allocation and writes it as zero with 65,535 in g0 to g2. The marks count as no
// grant: no pass owes a report, and no grant follows. gr3 written from them is 0, which lead 2
// reads at passes 7 to 9. The marks leave the record by pass 9.
static void test_record_state_ue_idle() {
  std::printf("grant accounting: the marks of an uncorrectable entry owe no report\n");
  const uint32_t misc1 = kRecordBase + kRecordStride * kRecState + kRregMisc1;
  const uint32_t pfgctl = kRecordBase + kRecordStride * kRecState + kRregPfgctl;
  for (int lead = 0; lead <= 2; ++lead) {
    const std::string what = "lead " + std::to_string(lead);
    RecordBench b(lead, 20000, 4);
    b.sla(0, 0, 100, false, 0);
    b.queue[0] = 0;
    for (uint32_t f = 0; f < 14; ++f) {
      report_burst(b, 0, {});
      if (f == 5) {
        b.m.write(misc1, 0, 0xFF, b.now());
        b.m.write(pfgctl, 1 | (4 << 1), 0xFF, b.now());
      }
      b.run();
      const std::string which = std::to_string(f);
      if (f == 5) EXPECT_EQ(b.m.stored_error(2, 0, 0), kStoredDouble, (what + ": pass 5 stored the error").c_str());
      if (f == 6) {
        StateEntry written;
        written.stamp = 7 + lead;
        for (int i = 0; i < kRecordFrames; ++i) written.g[i] = 65535;
        EXPECT_EQ(b.state(0) == written, true, (what + ": entry written as zero but for the stamp and g0 to g2").c_str());
      }
      if (f == 7) {
        expect_record(b.state(0), 8 + lead, {0, 65535, 65535}, {0, 0, 0}, what + ": record after pass 7");
        EXPECT_EQ(b.m.read(kTblStateHigh + 8, b.now()).data, 0x3FFull, (what + ": bits 218:192, gr3 clear").c_str());
      }
      if (f == 8) expect_record(b.state(0), 9 + lead, {0, 0, 65535}, {0, 0, 0}, what + ": record after pass 8");
      if (f == 9) expect_record(b.state(0), 10 + lead, {0, 0, 0}, {0, 0, 0}, what + ": record after pass 9");
      EXPECT_EQ(b.state(0).gr3, false, (what + ": gr3 after pass " + which).c_str());
      EXPECT_EQ(b.state(0).age, 0, (what + ": age after pass " + which).c_str());
    }
    EXPECT_EQ(count_code(b.m, kCodeDoubleBit), 1, (what + ": UE of the state read").c_str());
    EXPECT_EQ(b.m.stored_error(2, 0, 0), kStoredClean, (what + ": the zero write stores the entry good").c_str());
    for (uint32_t pass = 0; pass < 14; ++pass) {
      const std::string which = std::to_string(pass);
      EXPECT_EQ(b.demand(0, pass), pass == 6 ? -1 : 0, (what + ": demand of pass " + which).c_str());
      EXPECT_EQ(b.lost(0, pass), false, (what + ": no report lost in pass " + which).c_str());
      EXPECT_EQ(b.floor(0, pass), pass == 6 ? -1 : 0, (what + ": no floor in pass " + which).c_str());
    }
    for (uint32_t map = 1; map <= 14u + lead; ++map)
      EXPECT_EQ(b.granted(0, map), 0, (what + ": no grant in map " + std::to_string(map)).c_str());
    expect_settled(b, what);
  }
}

int main() {
  test_crc();
  test_dba_plain();
  test_dba_rotation();
  test_records();
  test_lost_event();
  test_lost_events_register();
  test_supervisor();
  test_slot_clear();
  test_slot_clear_injected();
  test_slot_gap();
  test_reset_started_reports();
  test_line_reset_cut();
  test_cut_packet();
  test_windows();
  test_window_rogue();
  test_stored_errors();
  test_dba_25g();
  test_dba_pass2_25g();
  test_dba_split_runs();
  test_rate_change_in_pass();
  test_payload_25g();
  test_rate_mismatch();
  test_rate_clamp();
  test_windows_25g();
  test_hint_frame();
  test_hint_rule();
  test_hint_port();
  test_hint_pass();
  test_hint_errors();
  test_hint_gap();
  test_hint_lowered_lead();
  test_record_volume_once();
  test_record_hint_shortened();
  test_record_gap();
  test_record_inactive();
  test_record_missing_passes();
  test_record_lead_change();
  test_record_aged();
  test_record_aged_lead2();
  test_record_aged_excess();
  test_record_aged_run_out();
  test_record_saturated_excess();
  test_record_aged_coop();
  test_record_lost_steady();
  test_record_owed_lead2();
  test_record_deferral();
  test_record_disabled_age();
  test_record_lost_poll();
  test_record_aged_floor();
  test_record_state_ue_gr3();
  test_record_gr3_moves();
  test_record_suppressed_owed();
  test_record_suppressed_not_owed();
  test_record_inactive_owed();
  test_record_lost_sparse();
  test_record_lost_catch_up();
  test_record_lost_gr3_floor();
  test_record_lost_floor();
  test_record_lost_carried();
  test_record_lost_in_flight();
  test_record_lost_silent();
  test_record_credit_caps();
  test_record_state_ue_idle();
  test_record_coop_commit();
  test_record_suppressed();
  test_record_poll();
  test_record_withheld();
  test_record_state_ue();
  test_record_state_ue_volume();
  test_record_hint_gap();
  test_record_windows();
  test_record_demand_limit();
  test_record_hint_floor();
  test_record_saturated_sums();
  test_record_gap_one_parity();
  std::printf("model unit tests: %d checks, %d failed\n", checks, failures);
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  if (failures == 0) std::printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
