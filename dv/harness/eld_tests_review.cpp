// Tests for the design-review cases, table errors and the register rules

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "eld_harness.h"

#include "Veld_top.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

static uint32_t all_ports(const Harness& h) { return (1u << h.params.ports) - 1; }

// Frames in which an allocation was granted, from the checked maps
struct GrantWatch {
  std::map<std::pair<int, int>, std::vector<uint32_t>> frames;
  void attach(Harness& h) {
    h.on_map = [this](int p, const MapFrame& map, const std::vector<int64_t>&) {
      for (const auto& a : map.allocs) frames[{p, a.alloc}].push_back(map.frame);
    };
  }
  bool granted_between(int p, int a, uint32_t from, uint32_t to) const {
    auto found = frames.find({p, a});
    if (found == frames.end()) return false;
    for (uint32_t f : found->second)
      if (f >= from && f <= to) return true;
    return false;
  }
};

// Register access rules, W1C against a racing error, write before read
static void test_axil_rules(Harness& h) {
  h.power_on();
  h.wait_init_done();
  h.note("write then read back");
  h.write(kRegQuiet, 0x111);
  h.read(kRegQuiet);
  h.write(kRegQuiet, 0x222);
  h.read(kRegQuiet);
  h.write(kRegEqdTarget, 0x333);
  h.write(kRegQuiet, 0x444);
  h.read(kRegQuiet);
  h.read(kRegEqdTarget);
  h.write(kRegQuiet, 96);
  h.write(kRegEqdTarget, 0);
  h.note("reset values and access rules");
  h.read(kRegId);
  h.read(kRegFrame);
  h.read(kRegCommit);
  h.read(kRegErrDevId);
  h.read(kRegErrGsr);
  h.read(kRegDiscoverySn);
  h.read(kRegDiscoveryInfo);
  for (int n = 0; n < kNumRecords; ++n)
    for (uint32_t offset = 0; offset < kRecordStride; offset += 8) h.read(record_reg(n, offset));
  for (int p = 0; p < h.params.ports; ++p)
    for (uint32_t offset = 0; offset <= kPregPayload; offset += 8) h.read(port_block(p) + offset);

  // Gaps in the register map
  const uint32_t unmapped[] = {
      kRegHintUse + 8,
      kPortBase - 8,
      kPortBase + kPortStride * kMaxPorts,
      kRecordBase - 8,
      record_reg(kNumRecords, 0),
      kRegErrGsr - 8,
      kRegErrGsr + 8,
      kRegErrDevId - 8,
      kRegErrDevId + 8,
      0x2000,
      kTblSlaShadow - 8,
      kTblOnu + 8 * kOnuStride * kMaxPorts,
      kTblSlaActive - 8,
  };
  for (uint32_t addr : unmapped) h.read(addr);

  // Port blocks and entries beyond the build
  if (h.params.ports < 8) {
    h.read(port_block(h.params.ports));
    h.read(port_block(kMaxPorts - 1) + kPregOccMax25);
    h.read(kTblSlaShadow + 16 * (kAllocStride * h.params.ports));
    h.read(kTblSlaActive + 16 * (kAllocStride * h.params.ports));
    h.read(kTblHint + 16 * (kAllocStride * h.params.ports));
    h.read(kTblOnu + 8 * (kOnuStride * h.params.ports));
  }
  if (h.params.allocs < 1024) {
    h.read(kTblReport + 16 * h.params.allocs);
    h.read(kTblState + 16 * h.params.allocs);
    h.read(kTblStateHigh + 16 * h.params.allocs + 8);
    h.read(kTblHint + 16 * h.params.allocs + 8);
  }
  if (h.params.onus < 256) h.read(kTblOnu + 8 * h.params.onus);

  // Writes: read-only registers, read-only tables, partial strobes
  h.write(kRegId, 0x1234);
  h.write(kRegFrame, 0x1234);
  h.read(kRegId);
  h.write(kTblState, 1);
  h.write(kTblStateHigh + 8, 1);
  h.write(kTblReport, 1);
  h.write(kTblSlaActive, 1);
  h.write(kTblSlaShadow, 1, 0x0F);
  h.write(kTblOnu, 1, 0x01);
  h.write(kRegHintUse + 8, 5);
  h.write(record_reg(kNumRecords, 0), 5);
  h.write(kTblOnu + 8 * kOnuStride * kMaxPorts, 5);

  // RW registers hold their fields; address bits 2:0 are ignored
  h.write(kRegQuiet + 4, 200);
  h.read(kRegQuiet);
  h.write(kRegEqdTarget, 12345);
  h.read(kRegEqdTarget + 3);
  h.write(port_block(0) + kPregOccMax, 0x12345);
  h.read(port_block(0) + kPregOccMax);
  h.write(record_reg(3, kRregAddr), 0xDEADBEEF12345678ull);
  h.read(record_reg(3, kRregAddr));
  h.write(record_reg(3, kRregCtlr), 0x30D);

  // SLA staging: word 0 alone does nothing, word 1 of another entry is a read-modify-write
  SlaEntry entry;
  entry.fixed = 11;
  entry.assured = 22;
  entry.onu = 3;
  entry.enable = true;
  h.write(sla_addr(0, 5), entry.word0());
  h.read(sla_addr(0, 5));
  h.write(sla_addr(0, 6) + 8, entry.word1());
  h.read(sla_addr(0, 6));
  h.read(sla_addr(0, 6) + 8);
  h.write(sla_addr(0, 5) + 8, entry.word1());
  h.read(sla_addr(0, 5));
  h.read(sla_addr(0, 5) + 8);
  h.write(kTblOnu + 8 * 7, 0x04ABCDEF);
  h.read(kTblOnu + 8 * 7);

  // Injected CE, then a second error between the read and the write-back
  h.note("write-back clear against a racing error");
  h.write(record_reg(2, kRregPfgcdn), 10);
  h.write(record_reg(2, kRregPfgctl), 1 | (1 << 1));
  h.run_core_cycles(100);
  uint64_t status = h.read(record_reg(2, kRregStatus), false);
  if (!(status & kStV) || bits(status, 15, 8) != kCodeInjected)
    h.fail("injected CE not recorded: " + hex64(status));
  h.write(record_reg(2, kRregPfgcdn), 5);
  h.write(record_reg(2, kRregPfgctl), 1 | (3 << 1));
  h.run_core_cycles(50);
  h.write(record_reg(2, kRregStatus), status);
  uint64_t after = h.read(record_reg(2, kRregStatus), false);
  if (!(after & kStV) || !(after & kStOf) || !(after & kStDe))
    h.fail("stale write-back was not ignored: " + hex64(after));
  h.check_records();
  h.write(record_reg(2, kRregStatus), after);
  after = h.read(record_reg(2, kRregStatus), false);
  if (after & (kStV | kStOf | kStDe | kStCeMask)) h.fail("write-back of the current value left " + hex64(after));
  h.check_records();

  // Injection kinds on a port record and the interrupts they raise
  h.note("injected UE and CI raise the interrupts");
  h.write(record_reg(4, kRregPfgcdn), 3);
  h.write(record_reg(4, kRregPfgctl), 1 | (2 << 1));
  h.run_core_cycles(50);
  if (!h.top()->irq_fhi) h.fail("FHI not raised by an injected UE");
  h.write(record_reg(5, kRregPfgcdn), 3);
  h.write(record_reg(5, kRregPfgctl), 1 | (4 << 1));
  h.run_core_cycles(50);
  if (!h.top()->irq_cri) h.fail("CRI not raised by an injected CI");
  h.read(record_reg(4, kRregPfgctl));
  h.check_records();
  status = h.read(record_reg(5, kRregStatus), false);
  h.write(record_reg(5, kRregStatus), status);
  h.run_core_cycles(10);
  if (h.top()->irq_cri) h.fail("CRI still high after clearing the record");

  // A read and a write waiting in the same cycle: the write goes first
  h.note("write and read presented together");
  if (h.axi_prime_writes) h.write(kRegHintUse + 8, 321);
  h.drain_axi();
  h.manual_axi = true;
  Veld_top* t = h.top();
  t->s_axil_awvalid = 1;
  t->s_axil_awaddr = kRegQuiet;
  t->s_axil_wvalid = 1;
  t->s_axil_wdata = 321;
  t->s_axil_wstrb = 0xFF;
  t->s_axil_bready = 1;
  t->s_axil_arvalid = 1;
  t->s_axil_araddr = kRegQuiet;
  t->s_axil_rready = 1;
  h.manual_bresp = h.manual_rresp = -1;
  h.run_until([&] { return h.manual_bresp >= 0 && h.manual_rresp >= 0; }, 2000, "both responses");
  h.manual_axi = false;
  h.model.write(kRegQuiet, 321, 0xFF, h.core_cycle);
  if (h.manual_rdata != 321) h.fail("read presented with a write returned " + hex64(h.manual_rdata));
  h.note("write answered at cycle " + std::to_string(h.manual_bcycle) + ", read at " +
         std::to_string(h.manual_rcycle));
  h.read(kRegQuiet);
}

// Every limited field written past its limit reads back as written, and traffic under the
// effective values gives the model's maps: no grants while the quiet window covers the frame,
// then a quiet window from the margin floor
static void test_register_limits(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.load = 0.8;
  setup.min_grant = 0;
  setup.capacity = 0xFFFF;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);

  h.note("limited fields past their limits");
  SupConfig sup;
  sup.margin = 255;
  sup.filter = 0;
  sup.rogue_count = 3;
  h.write(kRegSupCfg, sup.reg());
  h.write(kRegQuiet, 0xFFFF);
  h.write(kRegScrub, 1);
  for (int p = 0; p < h.params.ports; ++p) {
    h.write(port_block(p) + kPregWindow, 3 | (2u << 8) | (400u << 16));
    h.read(port_block(p) + kPregWindow);
    h.read(port_block(p) + kPregCapacity);
    h.read(port_block(p) + kPregBurst);
  }
  h.read(kRegSupCfg);
  h.read(kRegQuiet);
  h.read(kRegScrub);
  h.note("effective quiet interval " + std::to_string(h.model.quiet_interval()) + ", usable end " +
         std::to_string(h.model.usable_end(0)));

  h.start_scheduler((1u << h.params.ports) - 1, 3);
  h.read(kRegCtrl);
  h.wait_frames(3);
  for (int p = 0; p < h.params.ports; ++p) h.read(port_block(p) + kPregWindow);
  uint64_t maps = h.maps_compared, packets = h.packets_compared;
  h.note("quiet window over the whole frame: " + std::to_string(maps) + " maps compared, " +
         std::to_string(packets) + " packets");
  if (packets != 0) h.fail("payload arrived while the quiet window covered the frame");

  h.note("quiet interval below the margin floor");
  h.wait_line_position(36000);
  h.write(kRegQuiet, 0);
  h.read(kRegQuiet);
  h.note("effective quiet interval " + std::to_string(h.model.quiet_interval()) + ", usable end " +
         std::to_string(h.model.usable_end(0)));
  h.wait_frames(5);
  if (h.maps_compared < maps + 4 * static_cast<uint64_t>(h.params.ports) || h.packets_compared == packets)
    h.fail("too little traffic was checked under the effective values");
  h.finish_traffic();
  h.note(std::to_string(h.maps_compared) + " maps and " + std::to_string(h.packets_compared) +
         " packets compared with the model");
}

// Single- and double-bit errors injected into each table's pass-1 read
static void test_table_errors(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.poll = 2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(2);
  for (int table = 0; table < 4; ++table)
    for (int kind = 1; kind <= 2; ++kind) {
      h.wait_line_position(36000);
      h.note("injecting kind " + std::to_string(kind) + " into table record " + std::to_string(8 + table));
      h.write(record_reg(8 + table, kRregPfgcdn), 50);
      h.write(record_reg(8 + table, kRregPfgctl), 1 | (kind << 1));
      h.wait_frames(2);
      h.check_records();
    }
  h.finish_traffic();
  h.check_tables(0);
}

// Injections armed after a pass while the other clients use the tables until the next tick:
// host reads of both SLA banks and of every other table, SLA word-1 writes and a commit with
// its copy-back, report writes by ingest, drift updates of the ONU table and the scrubber. Each
// injection must reach the next pass-1 read and no other.
static void test_table_errors_busy(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.poll = 2;
  setup.load = 1.2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.queue_write(kRegScrub, 1 | (5u << 16));
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(2);

  static const uint32_t kTableBase[4] = {kTblSlaActive, kTblReport, kTblState, kTblOnu};
  int host_reads = 0, rmw_writes = 0;
  for (int table = 0; table < 4; ++table)
    for (int kind = 1; kind <= 2; ++kind) {
      h.wait_line_position(32000);
      h.note("injecting kind " + std::to_string(kind) + " into table record " + std::to_string(8 + table) +
             " ahead of host reads, table writes and the scrubber");
      h.write(record_reg(8 + table, kRregPfgcdn), 50);
      h.write(record_reg(8 + table, kRregPfgctl), 1 | (kind << 1));
      int64_t next_tick = h.core_time_of_line(h.frame_start_time.at(h.model.frame()) + kFrameWords);

      // Read-modify-writes of the SLA shadow, then a commit whose copy-back meets pass 1
      if (table == 0) {
        for (int p = 0; p < h.params.ports; ++p)
          for (int a = kind - 1; a < setup.allocs; a += 4) {
            h.queue_write(sla_addr(p, a) + 8, h.onus.allocs[p][a].sla.word1());
            rmw_writes++;
          }
        h.queue_write(kRegCommit, all_ports(h));
      }

      // Host reads of the armed table, answered OKAY before the tick, from the last entry down so
      // that the first differs from the entry that pass 1 reads first
      std::vector<std::shared_ptr<AxiOp>> reads;
      for (int p = h.params.ports - 1; p >= 0; --p) {
        int entries = table == 3 ? setup.onus : setup.allocs;
        for (int e = entries - 1; e >= 0; --e) {
          bool exact = table != 1;
          if (table == 3) {
            reads.push_back(h.queue_read(onu_addr(p, e), exact));
            continue;
          }
          uint32_t base = table == 0 && (e & 1) ? kTblSlaShadow : kTableBase[table];
          uint32_t addr = base + 16 * (kAllocStride * p + e);
          reads.push_back(h.queue_read(addr, exact));
          reads.push_back(h.queue_read(addr + 8, exact));
        }
      }
      h.drain_axi();
      int late = 0;
      for (const auto& op : reads) {
        host_reads++;
        if (op->resp != kRespOkay)
          h.fail("table read " + hex64(op->addr) + " answered " + std::to_string(op->resp) + " while an injection was armed");
        if (op->completed >= next_tick) late++;
      }
      if (late) h.fail(std::to_string(late) + " host reads completed after the tick, not while the injection was armed");
      h.wait_frames(2);
      h.check_records();
    }
  std::printf("RESULT table_errors_busy host_reads %d sla_word1_writes %d\n", host_reads, rmw_writes);
  h.finish_traffic();
  h.check_tables(0);
}

// R1: allocations come back through polling
static void test_poll_recovery(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  setup.fixed = 0;
  setup.assured = 1000;
  setup.poll = 3;
  setup.load = 0.3;
  setup_port(h, 0, setup);
  GrantWatch watch;
  watch.attach(h);
  h.start_scheduler(1, 0);
  h.wait_frames(4);
  const uint32_t poll = setup.poll;

  // Queue empties, then refills
  int a = 4;
  h.onus.allocs[0][a].arrivals_on = false;
  h.onus.allocs[0][a].queue = 0;
  h.wait_frames(5);
  uint32_t refill = h.model.frame() + 1;
  h.onus.allocs[0][a].queue = 3000;
  h.wait_frames(poll + 4);
  if (!watch.granted_between(0, a, refill, refill + poll + 2))
    h.fail("allocation " + std::to_string(a) + " not granted within poll + 2 frames after refill");

  // The only report after a grant fails its CRC
  int b = 9;
  h.onus.allocs[0][b].arrivals_on = false;
  h.onus.allocs[0][b].queue = 0;
  h.wait_frames(5);
  uint32_t bad = h.model.frame() + 2;
  h.onus.faults[{0, bad}][h.onus.allocs[0][b].onu] = FaultRequest{kFaultBadCrc, 0};
  h.onus.allocs[0][b].queue = 2000;
  h.wait_frames(poll + 5);
  if (!watch.granted_between(0, b, bad + 1, bad + poll + 2))
    h.fail("allocation " + std::to_string(b) + " not granted within poll + 2 frames after a bad report");

  // A silent ONU returns
  int c = 20;
  int onu = h.onus.allocs[0][c].onu;
  h.onus.onus[0][onu].silent = true;
  h.wait_frames(6);
  h.onus.onus[0][onu].silent = false;
  uint32_t back = h.model.frame() + 1;
  h.wait_frames(poll + 4);
  if (!watch.granted_between(0, c, back, back + poll + 2))
    h.fail("allocation " + std::to_string(c) + " not granted within poll + 2 frames after its ONU returned");

  // A double-bit error in the report slot read
  h.wait_line_position(36000);
  h.write(record_reg(kRecReport, kRregPfgcdn), 20);
  h.write(record_reg(kRecReport, kRregPfgctl), 1 | (2 << 1));
  uint32_t hit = h.model.frame() + 1;
  h.wait_frames(poll + 4);
  int first = h.model.port[0].rotation;
  (void)first;
  bool any = false;
  for (int k = 0; k < std::min(32, h.params.allocs); ++k)
    any = any || watch.granted_between(0, k, hit + 1, hit + poll + 2);
  if (!any) h.fail("no allocation granted after the report-slot error");
  h.on_map = nullptr;
  h.finish_traffic();
}

// R2: model-exact maps on every port with bad reports, bursts late on the last port
static void test_stamped_reports(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 32;
  setup.allocs = 128;
  setup.load = 1.4;
  setup.nonassured = 600;
  setup.max = 1500;
  h.onus.bad_report_rate = 0.1;
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = p == h.params.ports - 1 ? 4095 : 0;
    setup_port(h, p, setup);
  }
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(6);
  h.finish_traffic();
  h.check_tables(256);
}

// R3: drift steps up to 1.5 guard settle within 3 frames
static void test_drift_tracking(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 16;
  setup.load = 0.9;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(3);
  int onu = 6;
  int step = static_cast<int>(h.model.sup.margin);
  int total = 0;
  int target = 3 * setup.guard / 2;
  while (total < target) {
    int amount = std::min(step, target - total);
    uint32_t frame = h.model.frame() + 2;
    h.onus.faults[{0, frame}][onu] = FaultRequest{kFaultLate, amount};
    total += amount;
    h.wait_frames(6);
    int worst_after = 0;
    for (const auto& o : h.model.outcomes)
      if (o.port == 0 && o.onu == onu && o.frame >= frame + 3)
        worst_after = std::max(worst_after, std::abs(o.offset));
    h.note("step of " + std::to_string(amount) + " in frame " + std::to_string(frame) +
           " (total " + std::to_string(total) + "): largest offset from frame +3 on is " +
           std::to_string(worst_after));
    if (worst_after > static_cast<int>(h.model.sup.tolerance))
      h.fail("offset did not return within tolerance within 3 frames");
  }
  h.finish_traffic();
}

// R7: 512 minimum grants clustered at the frame start on every port
static void test_min_grant_burst(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = h.params.onus;
  setup.allocs = std::min(512, h.params.allocs);
  setup.allocs_per_onu = std::max(2, setup.allocs / std::min(256, h.params.onus));
  setup.fixed = 16;
  setup.assured = 0;
  setup.nonassured = 0;
  setup.max = 0;
  setup.weight = 0;
  setup.load = 0.3;
  h.up_ready_probability = 0.8;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 1);
  h.wait_frames(5);
  h.note("allocations per port " + std::to_string(setup.allocs));
  h.finish_traffic();
}

// R8: drift on every ONU of every port at light load
static void test_drift_all_onus(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = h.params.onus;
  setup.allocs = h.params.onus;
  setup.allocs_per_onu = 1;
  setup.load = 0.2;
  setup.fixed = 16;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(3);
  for (int f = 0; f < 6; ++f) {
    uint32_t frame = h.model.frame() + 2;
    for (int p = 0; p < h.params.ports; ++p)
      for (int o = 0; o < h.params.onus; ++o)
        if (h.rng() % 3 == 0)
          h.onus.faults[{p, frame}][o] = FaultRequest{h.rng() % 2 ? kFaultEarly : kFaultLate, 1};
    h.wait_frames(1);
  }
  h.wait_frames(3);
  int outside = 0;
  for (const auto& o : h.model.outcomes)
    if (o.cls == kEarly || o.cls == kLate) outside++;
  h.note("bursts outside tolerance: " + std::to_string(outside));
  if (outside) h.fail("drift of one word left bursts outside tolerance");
  h.finish_traffic();
}

// R9, the part reachable from the ports: a double-bit SLA read suppresses the allocation
static void test_sla_uncorrectable(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  GrantWatch watch;
  watch.attach(h);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(2);
  h.wait_line_position(36000);
  int first = h.model.port[0].rotation;
  h.write(record_reg(kRecSla, kRregPfgcdn), 20);
  h.write(record_reg(kRecSla, kRregPfgctl), 1 | (2 << 1));
  uint32_t map_frame = h.model.frame() + 2;
  h.wait_frames(3);
  if (watch.granted_between(0, first, map_frame, map_frame))
    h.fail("allocation with an uncorrectable SLA read was granted");
  h.check_records();
  h.on_map = nullptr;
  h.finish_traffic();
}

// R10: disabling a port does not stall the others
static void test_port_disable(Harness& h) {
  if (h.params.ports < 2) {
    h.note("needs two ports; checking disable and re-enable on port 0 alone");
  }
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 32;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(3);
  int victim = h.params.ports > 1 ? 1 : 0;
  h.ports_unchecked = 1u << victim;
  h.write(port_block(victim) + kPregCtrl, 0);
  h.wait_frames(4);
  h.write(port_block(victim) + kPregCtrl, 1);
  h.wait_frames(4);
  h.finish_traffic();
}

// R11: output held off through whole frames of traffic and opened for set spans in the quiet
// window, where no payload word is on its way, so that the model can predict every outcome
static void test_buffer_overflow(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 16;
  setup.fixed = 0;
  setup.assured = 64;
  setup.nonassured = 0;
  setup.max = 0;
  setup.weight = 0;
  setup.load = 0.0186;
  // One receiving port, because which port's beats the shared output stage holds is free
  const int ports = 1;
  for (int p = 0; p < ports; ++p) setup_port(h, p, setup);
  const int quiet = 4000;
  const int hold_from = kFrameWords - quiet + 1000;
  h.queue_write(kRegQuiet, quiet);
  h.start_scheduler((1u << ports) - 1, 0);
  h.wait_frames(3);

  // Open spans in core cycles after a frame held whole: partly drained, drained, none
  const int kFull = 2400;
  const int opens[] = {40, kFull, 0, kFull, 100, 60, kFull, kFull};
  h.up_ready_probability = 1.0;
  for (int open : opens) {
    h.wait_line_position(hold_from);
    h.up_ready_forced_low = true;
    h.wait_line_position(100);
    h.wait_line_position(hold_from);
    h.up_ready_forced_low = false;
    h.run_core_cycles(open);
    h.up_ready_forced_low = true;
    uint64_t* counts = h.model.buffer_outcomes[0];
    h.note("output opened for " + std::to_string(open) + " cycles; port 0 so far: complete " +
           std::to_string(counts[kBufferComplete]) + ", closed " + std::to_string(counts[kBufferClosed]) +
           ", dropped " + std::to_string(counts[kBufferDropped]));
  }
  h.up_ready_forced_low = false;
  h.up_ready_probability = 0.8;
  h.finish_traffic();

  // Every outcome must have been reached and agreed with the model beat by beat
  for (int p = 0; p < ports; ++p) {
    uint64_t* counts = h.model.buffer_outcomes[p];
    h.note("port " + std::to_string(p) + ": complete " + std::to_string(counts[kBufferComplete]) +
           ", closed " + std::to_string(counts[kBufferClosed]) + ", dropped " +
           std::to_string(counts[kBufferDropped]));
    if (!counts[kBufferComplete] || !counts[kBufferClosed] || !counts[kBufferDropped])
      h.fail("port " + std::to_string(p) + " did not reach every buffer outcome");
  }
}

// POISONED for allocations whose poison never reaches the output: the output is held from an
// empty buffer through one frame of fixed grants, and only words past the buffer's room carry an
// uncorrectable codeword, so the closed and dropped allocations alone hold poisoned words
static void test_poisoned_unsent(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 8;
  setup.allocs = 16;
  setup.allocs_per_onu = 2;
  setup.fixed = 256;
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

  // Poison one codeword of every burst from the first whose codeword lies past the buffer's room
  const int kBeatsWritten = kPayloadBufferBeats - 1 + kOutputStageBeats;
  const int kMargin = 8;
  uint32_t poison_frame = 0;
  int bursts_poisoned = 0;
  h.before_plan = [&](int p, const MapFrame& map) {
    if (p != 0 || map.frame != poison_frame) return;
    int beats = 0;
    for (const auto& burst : map.bursts) {
      for (int k = 1; k <= 3; ++k) {
        int first_word = kCodewordWords * k - 2;
        if (beats + first_word / 8 < kBeatsWritten + kMargin) continue;
        if (first_word + kCodewordWords > map.allocs[burst.first_alloc].len) break;
        h.onus.faults[{p, map.frame}][burst.onu] = FaultRequest{kFaultUncorrectable, k};
        bursts_poisoned++;
        break;
      }
      for (int i = 0; i < burst.num_allocs; ++i) beats += (map.allocs[burst.first_alloc + i].len + 7) / 8;
    }
    h.note("frame " + std::to_string(map.frame) + ": " + std::to_string(beats) + " beats, " +
           std::to_string(bursts_poisoned) + " bursts poisoned past the buffer's room");
  };

  // Hold the output from the quiet part of the frame before until the poisoned frame's payload is in
  h.wait_line_position(36000);
  poison_frame = h.model.frame() + 2;
  h.wait_frames(1);
  h.wait_line_position(36000);
  h.note("holding the output with every buffer empty");
  h.up_ready_forced_low = true;
  h.wait_line_position(20000);
  h.up_ready_forced_low = false;
  h.note("output released");
  h.before_plan = nullptr;
  h.wait_frames(1);
  h.check_records();

  uint64_t* counts = h.model.buffer_outcomes[0];
  std::printf("RESULT poisoned_unsent bursts_poisoned %d allocations_poisoned %llu poison_unsent %llu closed %llu "
              "dropped %llu\n",
              bursts_poisoned, static_cast<unsigned long long>(h.model.poisoned_allocs),
              static_cast<unsigned long long>(h.model.poisoned_unsent),
              static_cast<unsigned long long>(counts[kBufferClosed]),
              static_cast<unsigned long long>(counts[kBufferDropped]));
  if (bursts_poisoned == 0 || h.model.poisoned_unsent == 0)
    h.fail("no poisoned allocation was closed or dropped; the test did not reach its case");
  if (h.model.poisoned_unsent != h.model.poisoned_allocs)
    h.fail("a poisoned word reached the output, so the record would not tell the readings of POISONED apart");
  h.finish_traffic();
}

// A line reset of the minimum length just before port 0's boundary brings the next tick a few
// cycles after the pass starts. Whether that tick is an overrun is free, so the test reads it from
// DBA_STATS and the model checks the record, the count and the maps that follow.
static void test_pass_overrun(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.load = 0.8;
  setup.offset = 3000;
  setup.allocs = h.params.allocs;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 1);
  h.wait_frames(4);
  int overruns = 0;
  for (int round = 0; round < 2; ++round) {
    h.wait_line_position(2950);
    uint64_t before = bits(h.read(kRegDbaStats, false), 47, 32);
    h.note("line reset 50 words before port 0's boundary");
    // Hold it over at least 16 line clock edges, the shortest line reset allowed
    h.line_reset_pulse(26);
    h.run_until([&] { return h.model.tick_open(); }, 4000, "the tick after the line reset");
    h.run_core_cycles(200);
    uint64_t after = bits(h.read(kRegDbaStats, false), 47, 32);
    bool overrun = after > before;
    h.model.resolve_tick(overrun);
    overruns += overrun;
    h.note(std::string("the tick after the line reset ") + (overrun ? "was" : "was not") + " an overrun");
    h.wait_frames(3);
    h.check_records();
    uint64_t status = h.read(record_reg(0, kRregStatus), false);
    h.write(record_reg(0, kRregStatus), status);
  }
  if (overruns == 0) h.fail("no tick found the pass running; the test did not reach its case");
  h.finish_traffic();
}

// SLA commit under traffic
static void test_sla_commit(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = 64;
  setup.load = 1.2;
  for (int p = 0; p < h.params.ports; ++p) setup_port(h, p, setup);
  h.start_scheduler(all_ports(h), 0);
  h.wait_frames(2);
  for (int round = 0; round < 3; ++round) {
    for (int p = 0; p < h.params.ports; ++p)
      for (int a = 0; a < std::min(64, h.params.allocs); a += 3) {
        SlaEntry& s = h.onus.allocs[p][a].sla;
        s.fixed = h.rng() % 100;
        s.assured = h.rng() % 200;
        s.enable = h.rng() % 5 != 0;
        h.queue_write(sla_addr(p, a), s.word0());
        h.queue_write(sla_addr(p, a) + 8, s.word1());
      }
    h.drain_axi();
    h.write(kRegCommit, all_ports(h));
    h.wait_frames(2);
    for (int p = 0; p < h.params.ports; ++p) h.read(port_block(p) + kPregCommitStatus);
  }
  h.finish_traffic();
}

// Ranging and discovery windows in the layout
static void test_windows(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = 16;
  setup.allocs = 64;
  setup.load = 1.2;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(2);
  h.write(port_block(0) + kPregWindow, 1 | (0u << 8) | (2000u << 16));
  h.wait_frames(2);
  h.read(port_block(0) + kPregWindow);
  h.write(port_block(0) + kPregWindow, 2 | (5u << 8) | (300u << 16));
  h.wait_frames(2);

  // Run windows into the next frame with remainders of 1, 20 and 21 words
  const uint32_t long_windows[][2] = {{1, 38881}, {2, 38900}, {1, 38901}};
  for (const auto& window : long_windows) {
    h.note("window of kind " + std::to_string(window[0]) + " and " + std::to_string(window[1]) + " words");
    h.write(port_block(0) + kPregWindow, window[0] | (5u << 8) | (window[1] << 16));
    h.wait_frames(3);
    h.read(port_block(0) + kPregWindow);
  }
  h.wait_line_position(36000);
  h.write(kRegQuiet, 500);
  h.wait_frames(3);
  h.finish_traffic();
}

// Map stream held off until the map FIFO lacks room and maps are withheld
static void test_map_withheld(Harness& h) {
  h.power_on();
  h.wait_init_done();
  PortSetup setup;
  setup.onus = std::min(32, h.params.onus);
  setup.allocs = std::min(128, h.params.allocs);
  setup.load = 0.5;
  setup.poll = 1;
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(3);
  h.wait_line_position(30000);
  h.note("holding the map stream of port 0");
  h.map_ready_forced_low[0] = true;
  h.late_maps_allowed = 1;
  h.before_passes = [&] {
    size_t outstanding = 0;
    for (const auto& entry : h.model.expected_maps[0])
      if (!h.received_maps[0].count(entry.first)) outstanding += entry.second.descriptors().size();
    h.model.map_withheld_forced[0] = h.map_ready_forced_low[0] &&
                                     kMapFifoDepth - static_cast<int>(outstanding) < kMapWorstEntries;
    if (h.model.map_withheld_forced[0]) h.note("model withholds the next map, " + std::to_string(outstanding) + " descriptors queued");
  };
  h.wait_frames(5);
  h.map_ready_forced_low[0] = false;
  h.wait_frames(1);
  h.before_passes = nullptr;
  h.model.map_withheld_forced[0] = false;
  uint64_t maps = h.read(port_block(0) + kPregMaps);
  if (bits(maps, 63, 32) == 0) h.fail("no map was withheld");
  h.wait_frames(3);
  h.late_maps_allowed = 0;
  h.finish_traffic();
}

// Map lead 2 with ONUs out to 20 km, then leads 1, 0 and the field value 3
static void test_map_lead(Harness& h) {
  h.power_on();
  h.wait_init_done();

  // Put the equalized delay one frame beyond the 200 us round trip of 20 km of fibre
  const int64_t far_round_trip = 62208;
  const uint32_t eqd_target = static_cast<uint32_t>(far_round_trip) + kFrameWords;
  auto reach = [](int lead) { return static_cast<int64_t>((125 * lead + 67) * 31104ll / 100); };
  h.write(kRegEqdTarget, eqd_target);

  // Spread every port's ONUs evenly from 0 to 20 km, out of service until ranged
  PortSetup setup;
  setup.onus = std::min(16, h.params.onus);
  setup.allocs = std::min(128, h.params.allocs);
  setup.load = 0.9;
  for (int p = 0; p < h.params.ports; ++p) {
    setup.offset = p == 0 ? 0 : p == h.params.ports - 1 ? 4095 : static_cast<int>(h.rng() % 4096);
    setup_port(h, p, setup);
    for (int o = 0; o < setup.onus; ++o) {
      OnuState& onu = h.onus.onus[p][o];
      onu.round_trip = far_round_trip * o / (setup.onus - 1);
      onu.eqd = eqd_target - static_cast<uint32_t>(onu.round_trip);
      onu.active = false;
      onu.answers_ranging = true;
      OnuEntry entry;
      entry.pre = onu.pre;
      entry.delim = onu.delim;
      h.queue_write(onu_addr(p, o), entry.pack());
    }
  }

  // The lead guarantee is stated for a map stream that takes the map, so it is never held here
  for (int p = 0; p < h.params.ports; ++p) h.map_ready_probability[p] = 1.0;
  h.up_ready_probability = 0.8;

  // Range ONU o of every port at once, with a window that just reaches it
  h.drain_axi();
  h.wait_frames(1);
  h.write(kRegCommit, all_ports(h));
  h.write(kRegCtrl, 1 | (2 << 1));
  h.wait_frames(2);
  for (int o = 0; o < setup.onus; ++o) {
    int64_t length = std::min<int64_t>(kWindowMax, h.onus.onus[0][o].round_trip + kResponseWords + 64);
    for (int p = 0; p < h.params.ports; ++p)
      h.queue_write(port_block(p) + kPregWindow,
                    kWinRanging | (static_cast<uint32_t>(o) << 8) | (static_cast<uint32_t>(length) << 16));
    h.drain_axi();
    int frames = 0;
    while (h.read(port_block(h.params.ports - 1) + kPregWindow) & 3) {
      if (++frames > 3) {
        h.fail("ranging request for ONU " + std::to_string(o) + " not taken");
        break;
      }
      h.wait_frames(1);
    }
  }

  // Read once the model has decided every window, which for the last one is at the hook after
  // its remainder's frame, some 4,000 words after the design has written the ONU entry
  const size_t windows = static_cast<size_t>(setup.onus) * static_cast<size_t>(h.params.ports);
  h.run_until([&] { return h.model.ranging_outcomes.size() >= windows; }, 6ll * kCoreCyclesPerFrame,
              "the model's outcome of every ranging window");
  h.note("the model decided " + std::to_string(h.model.ranging_outcomes.size()) + " ranging windows");
  int ranged = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    h.read(port_block(p) + kPregRanging);
    for (int o = 0; o < setup.onus; ++o) {
      uint64_t entry = h.read(onu_addr(p, o), false);
      uint32_t truth = h.onus.onus[p][o].eqd;
      if (entry != h.model.onu[p][o].pack() || h.model.onu[p][o].eqd != truth)
        h.fail("port " + std::to_string(p) + " ONU " + std::to_string(o) + " ranged to " +
               hex64(entry) + ", model " + hex64(h.model.onu[p][o].pack()) + ", fibre delay " +
               std::to_string(truth));
      else
        ranged++;
    }
  }
  h.note(std::to_string(ranged) + " ONUs ranged through the window");
  for (int p = 0; p < h.params.ports; ++p) h.write(port_block(p) + kPregCtrl, 0);
  h.wait_frames(2);
  h.write(kRegCtrl, 2 << 1);
  h.wait_frames(1);

  // Watch when every map leaves against the first burst it places
  int phase_lead = 0;
  uint64_t phase_maps = 0;
  int64_t least_ahead = INT64_MAX;
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    phase_maps++;
    if (map.lead != phase_lead)
      h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) +
             " has lead " + std::to_string(map.lead) + ", expected " + std::to_string(phase_lead));
    if (map.bursts.empty()) return;
    int64_t boundary = h.frame_start_time.at(h.model.frame()) + h.offset[p] +
                       static_cast<int64_t>(static_cast<int32_t>(map.frame - h.model.frame())) * kFrameWords;
    int64_t ahead = boundary + map.bursts.front().start - h.line_cycle;
    least_ahead = std::min(least_ahead, ahead);
    if (ahead < reach(phase_lead))
      h.fail("port " + std::to_string(p) + " map for frame " + std::to_string(map.frame) + " left " +
             std::to_string(ahead) + " words ahead of its first burst, less than " +
             std::to_string(reach(phase_lead)) + " for lead " + std::to_string(phase_lead));
  };

  const int fields[] = {2, 1, 0, 3};
  const int frames[] = {8, 5, 5, 5};
  for (int step = 0; step < 4; ++step) {
    int field = fields[step];
    phase_lead = field == 3 ? 2 : field;

    // Activate the ONUs within the lead's reach, enable every port and start
    int active = 0;
    for (int p = 0; p < h.params.ports; ++p)
      for (int o = 0; o < setup.onus; ++o) {
        OnuState& onu = h.onus.onus[p][o];
        onu.active = onu.round_trip <= reach(phase_lead);
        if (onu.active && p == 0) active++;
        OnuEntry entry = h.model.onu[p][o];
        entry.active = onu.active;
        h.queue_write(onu_addr(p, o), entry.pack());
      }
    h.drain_axi();
    h.write(kRegCtrl, field << 1);
    h.read(kRegCtrl);
    for (int p = 0; p < h.params.ports; ++p) h.write(port_block(p) + kPregCtrl, 1);
    size_t first_outcome = h.model.outcomes.size();
    uint64_t late_before = h.onus.bursts_map_late;
    phase_maps = 0;
    least_ahead = INT64_MAX;
    h.onus.least_map_slack = INT64_MAX;
    h.write(kRegCtrl, 1 | (field << 1));
    h.note("scheduler started with lead field " + std::to_string(field) + ", " + std::to_string(active) +
           " ONUs per port active out to " + std::to_string(h.onus.onus[0][active - 1].round_trip) +
           " words of round trip");
    for (int f = 0; f < frames[step]; ++f) {
      h.wait_frames(1);
      h.note("maps compared " + std::to_string(h.maps_compared) + ", packets " +
             std::to_string(h.packets_compared) + ", beats " + std::to_string(h.beats_compared));
    }
    h.finish_traffic();

    // Every burst on time, none lost to a late map, the farthest active ONU among them
    uint64_t late = h.onus.bursts_map_late - late_before;
    if (late) h.fail(std::to_string(late) + " bursts were not sent because their map reached the ONU too late");
    int on_time = 0, far_on_time = 0, beyond_frame = 0, other = 0;
    for (size_t i = first_outcome; i < h.model.outcomes.size(); ++i) {
      const BurstOutcome& o = h.model.outcomes[i];
      int64_t round_trip = h.onus.onus[o.port][o.onu].round_trip;
      if (o.cls != kOnTime) {
        if (++other <= 8)
          h.note("port " + std::to_string(o.port) + " frame " + std::to_string(o.frame) + " ONU " +
                 std::to_string(o.onu) + " at round trip " + std::to_string(round_trip) + " classed " +
                 class_name(o.cls));
        continue;
      }
      on_time++;
      if (o.onu == active - 1) far_on_time++;
      if (round_trip > kFrameWords) beyond_frame++;
    }
    if (other) h.fail(std::to_string(other) + " bursts were not on time");
    h.note("lead " + std::to_string(phase_lead) + ": " + std::to_string(phase_maps) + " maps, " +
           std::to_string(on_time) + " bursts on time, " + std::to_string(beyond_frame) +
           " of them beyond a frame of round trip, " + std::to_string(far_on_time) +
           " from the farthest ONU; least lead " + std::to_string(least_ahead) + " words (spec " +
           std::to_string(reach(phase_lead)) + "), least fibre slack " +
           std::to_string(h.onus.least_map_slack) + " words");
    if (phase_maps == 0 || on_time == 0 || far_on_time == 0)
      h.fail("lead " + std::to_string(phase_lead) + " phase checked no burst of its farthest ONU");
    if (phase_lead > 0 && beyond_frame == 0) h.fail("no burst came from beyond a frame of round trip");

    // Let ticks take every port disabled, then stop, so that the lead changes with all ports off
    if (step == 3) break;
    for (int p = 0; p < h.params.ports; ++p) h.write(port_block(p) + kPregCtrl, 0);
    h.write(kRegCtrl, 1 | (field << 1));
    uint64_t maps_before = phase_maps;
    h.wait_frames(2);
    if (phase_maps != maps_before) h.fail("a map was sent while every port was disabled");
    h.write(kRegCtrl, field << 1);
    h.wait_frames(1);
  }
  h.on_map = nullptr;
  h.check_tables(256);
}

// Check a map's layout on its own: each burst's allocations follow its delimiter back to back
// with the report words of its rate, each burst starts a guard after the previous one's end,
// and two neighbouring bursts of one ONU differ in rate. Returns the first rule broken.
static std::string layout_error(const MapFrame& map, int guard) {
  int cursor = map.window_part();
  for (size_t b = 0; b < map.bursts.size(); ++b) {
    const MapBurst& burst = map.bursts[b];
    const std::string where = "burst " + std::to_string(b) + " of ONU " + std::to_string(burst.onu);
    if (burst.start != cursor + guard)
      return where + " starts at " + std::to_string(burst.start) + ", expected " + std::to_string(cursor + guard);
    if (b > 0 && map.bursts[b - 1].onu == burst.onu && map.bursts[b - 1].rate == burst.rate)
      return where + " follows a burst of its ONU at the same rate";
    int next = burst.delimiter_pos() + 1;
    for (int i = 0; i < burst.num_allocs; ++i) {
      const MapAlloc& alloc = map.allocs[burst.first_alloc + i];
      if (alloc.start != next)
        return where + " allocation " + std::to_string(alloc.alloc) + " starts at " + std::to_string(alloc.start) +
               ", expected " + std::to_string(next);
      next = alloc.start + dual::report_words(burst.rate) + alloc.len;
    }
    cursor = next;
  }
  return "";
}

// An ONU's rate changed by the host in mid-pass, between the reads of its two runs: ONU 5 owns
// allocations 0, 1 and 3 onwards, allocation 2 of ONU 9 gets no grant. Each frame the rate
// toggles at a later word of the pass span. Every map must be laid out legally, with the two
// runs in one burst only at one rate, and agree with one of the splits that the model allows.
static void test_rate_change(Harness& h) {
  h.power_on();
  h.wait_init_done();
  const int owner = 5, other = 9;
  PortSetup setup;
  setup.onus = 16;
  setup.capacity = kFrameWords;
  const int count = std::min(h.params.allocs, 67);
  setup.allocations.resize(count);
  // The other ONU's allocations between the two runs get no grant, so the runs meet in the
  // layout while the pass reads their entries some 24 cycles apart
  const int gap_end = 26;
  for (int a = 0; a < count; ++a) {
    AllocSetup& alloc = setup.allocations[a];
    const bool gap = a >= 2 && a < gap_end;
    alloc.onu = gap ? other : owner;
    if (gap) continue;
    alloc.fixed = 48;
    alloc.assured = 40;
    alloc.poll = 2;
    alloc.rate = 120;
  }
  setup_port(h, 0, setup);
  h.start_scheduler(1, 0);
  h.wait_frames(2);

  // Check every map of port 0 on its own as it arrives
  int maps = 0, split = 0, merged = 0;
  h.on_map = [&](int p, const MapFrame& map, const std::vector<int64_t>&) {
    if (p != 0) return;
    maps++;
    std::string error = layout_error(map, static_cast<int>(h.model.port[0].guard));
    if (!error.empty()) h.fail("port 0 map for frame " + std::to_string(map.frame) + ": " + error);
    int owner_bursts = 0;
    bool rates[2] = {};
    for (const MapBurst& burst : map.bursts)
      if (burst.onu == owner) {
        owner_bursts++;
        rates[burst.rate] = true;
      }
    if (rates[0] && rates[1]) split++;
    if (owner_bursts == 1) merged++;
  };

  // Toggle the rate at swept words of the pass span, which runs from the port boundary. The
  // design reads the two runs' entries within the first few dozen words, so the sweep is dense
  // there and a write lands before both reads, between them or after both.
  const int positions[] = {0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 24, 40, 160, 480, 880};
  bool rate = false;
  h.axi_safe_window = false;
  for (int position : positions) {
    h.wait_line_position(position);
    rate = !rate;
    h.onus.onus[0][owner].rate = rate;
    queue_onu_rate(h, 0, owner, rate);
    h.drain_axi();
    h.note("ONU " + std::to_string(owner) + " moved to " + (rate ? "25G" : "10G") + " from word " +
           std::to_string(position));
    h.wait_line_position(4200);
  }
  h.axi_safe_window = true;
  h.wait_frames(2);
  h.on_map = nullptr;
  std::printf("RESULT rate_change maps %d with_runs_split_by_rate %d one_burst %d bursts_at_other_rate %llu\n", maps,
              split, merged, static_cast<unsigned long long>(h.onus.bursts_other_rate));
  if (maps < 10) h.fail("too few maps were checked");
  if (split == 0) h.fail("no map split ONU " + std::to_string(owner) + "'s runs by rate");
  if (merged == 0) h.fail("no map put ONU " + std::to_string(owner) + "'s runs in one burst");
  h.finish_traffic();
}

void register_extra_tests(std::map<std::string, TestFunction>& tests) {
  tests["rate_change"] = test_rate_change;
  tests["map_lead"] = test_map_lead;
  tests["map_withheld"] = test_map_withheld;
  tests["axil_rules"] = test_axil_rules;
  tests["table_errors"] = test_table_errors;
  tests["table_errors_busy"] = test_table_errors_busy;
  tests["poll_recovery"] = test_poll_recovery;
  tests["stamped_reports"] = test_stamped_reports;
  tests["drift_tracking"] = test_drift_tracking;
  tests["min_grant_burst"] = test_min_grant_burst;
  tests["drift_all_onus"] = test_drift_all_onus;
  tests["sla_uncorrectable"] = test_sla_uncorrectable;
  tests["port_disable"] = test_port_disable;
  tests["buffer_overflow"] = test_buffer_overflow;
  tests["poisoned_unsent"] = test_poisoned_unsent;
  tests["pass_overrun"] = test_pass_overrun;
  tests["register_limits"] = test_register_limits;
  tests["sla_commit"] = test_sla_commit;
  tests["windows"] = test_windows;
}

}  // namespace eld
