// Unit tests of the reference model

#include <cstdio>
#include <cstdlib>
#include <random>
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

int main() {
  test_crc();
  test_dba_plain();
  test_dba_rotation();
  test_records();
  test_supervisor();
  std::printf("model unit tests: %d checks, %d failed\n", checks, failures);
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  if (failures == 0) std::printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
