// Error record model

#include "eld_records.h"

#include <cstdio>
#include <sstream>

namespace eld {

static uint64_t severity_bit(Severity severity) {
  switch (severity) {
    case kSevCe: return kStCe;
    case kSevDe: return kStDe;
    case kSevUe: return kStUe;
    case kSevCi: return kStCi;
    default: return 0;
  }
}

Severity Record::max_severity() const {
  if (status & kStCi) return kSevCi;
  if (status & kStUe) return kSevUe;
  if (status & kStDe) return kSevDe;
  if (status & kStCeMask) return kSevCe;
  return kSevNone;
}

void Record::reset(bool port) {
  *this = Record();
  is_port = port;
}

void Record::record(const ErrorEvent& event) {
  // Count corrected errors whatever ED says
  if (event.severity == kSevCe) {
    uint64_t count = bits(misc0, 39, 32);
    count = (count + 1) & 0xFF;
    misc0 = (misc0 & ~(0xFFull << 32)) | (count << 32);
    if (count == 0) misc0 |= 1ull << 47;
  }

  // Count burst classes
  if (is_port && event.burst_class > 0) {
    int lsb = class_counter_lsb(event.burst_class);
    uint64_t count = bits(misc1, lsb + 7, lsb);
    if (count < 255) count++;
    misc1 = (misc1 & ~(0xFFull << lsb)) | (count << lsb);
  }

  if (!(ctlr & 1)) return;

  bool uncovered = event.severity == kSevUe && !event.covered;
  Syndrome syndrome{event.severity, event.code, event.source, event.addr, event.addr_known,
                    event.time, event.time_late < 0 ? event.time : event.time_late, event.unit,
                    event.order, static_cast<int64_t>(recorded.size())};
  if (!(status & kStV)) {
    uint64_t uet = uncovered ? 0 : (1ull << 20);
    status = kStV | kStAv | kStMv | severity_bit(event.severity) | uet |
             field(event.code, 8, 8) | field(event.source, 0, 8);
    addr = event.addr;
    recorded.clear();
    recorded.push_back(syndrome);
    any_uncovered_ue = uncovered;
    return;
  }

  Severity before = max_severity();
  status |= kStOf | severity_bit(event.severity);
  if (event.severity > before) {
    status = (status & ~0xFFFFull) | field(event.code, 8, 8) | field(event.source, 0, 8);
    addr = event.addr;
    status |= kStAv;
  }
  if (uncovered) {
    status &= ~kStUetMask;
    any_uncovered_ue = true;
  }
  recorded.push_back(syndrome);
}

void Record::write_status(uint64_t value) {
  uint64_t sticky = kStV | kStUe | kStDe | kStOf | kStCeMask;
  uint64_t held = status & sticky;
  if (held & ~value) return;
  status &= ~(value & 0xFFFFFFFFull);
  if (value & kStV) {
    status &= ~(0xFFFFull | kStUetMask);
    recorded.clear();
    any_uncovered_ue = false;
  }
}

bool Record::fhi() const {
  bool valid = status & kStV;
  bool severe = status & (kStUe | kStDe);
  bool overflow = misc0 & (1ull << 47);
  return (valid && severe && (ctlr & (1 << 3))) || (overflow && (ctlr & (1 << 8)));
}

bool Record::eri() const {
  return (status & kStV) && (status & kStUe) && !(status & kStUetMask) && (ctlr & (1 << 2));
}

bool Record::cri() const { return (status & kStCi) && (ctlr & (1 << 9)); }

void RecordSet::reset() {
  for (int n = 0; n < kNumRecords; ++n) records[n].reset(n < 8);
}

void RecordSet::record(const ErrorEvent& event) { records[event.record].record(event); }

void RecordSet::write_status(int record, uint64_t value) { records[record].write_status(value); }

void RecordSet::write_ctlr(int record, uint64_t value) { records[record].ctlr = value & 0x30D; }

void RecordSet::write_misc(int record, int which, uint64_t value) {
  if (which == 0)
    records[record].misc0 = value & ((0xFFull << 32) | (1ull << 47));
  else
    records[record].misc1 = value & (records[record].is_port ? 0xFFFFFFFFFFFFull : 0x1FFFFull);
}

void RecordSet::write_addr(int record, uint64_t value) {
  // Hold the written value as the address of every syndrome kept so far
  records[record].addr = value;
  for (auto& syndrome : records[record].recorded) {
    syndrome.addr = value;
    syndrome.addr_known = true;
  }
}

bool RecordSet::irq_fhi() const {
  for (const auto& record : records)
    if (record.fhi()) return true;
  return false;
}

bool RecordSet::irq_eri() const {
  for (const auto& record : records)
    if (record.eri()) return true;
  return false;
}

bool RecordSet::irq_cri() const {
  for (const auto& record : records)
    if (record.cri()) return true;
  return false;
}

bool recorded_before(const Syndrome& first, const Syndrome& second) {
  if (first.unit == second.unit) {
    switch (first.unit) {
      case kUnitLane:
      case kUnitIngest:
        return first.time < second.time || (first.time == second.time && first.order < second.order);
      case kUnitTable:
        return first.order + kTableFreeReads < second.order;
      case kUnitInject:
      case kUnitTableCopy:
      case kUnitTableScrub:
      case kUnitTableRmw:
        return first.time_late + kOrderFreeWords < second.time;
      default:
        return first.sequence < second.sequence;
    }
  }

  // A report error against the lane errors of its port
  if (first.unit == kUnitLane && second.unit == kUnitIngest) return first.time <= second.time;
  if (first.unit == kUnitIngest && second.unit == kUnitLane)
    return second.time >= first.time + kReportFreeWords;
  return first.time_late + kOrderFreeWords < second.time;
}

std::string compare_record(const Record& expected, const RecordReadback& seen) {
  std::ostringstream out;
  uint64_t flag_mask = kStAv | kStV | kStUe | kStOf | kStMv | kStCeMask | kStDe | kStCi;
  if ((seen.status & flag_mask) != (expected.status & flag_mask))
    out << "status flags " << hex64(seen.status & flag_mask) << " expected "
        << hex64(expected.status & flag_mask) << "; ";
  if (bits(seen.misc0, 47, 32) != bits(expected.misc0, 47, 32))
    out << "MISC0 " << hex64(seen.misc0) << " expected " << hex64(expected.misc0) << "; ";
  if (expected.is_port && bits(seen.misc1, 47, 0) != bits(expected.misc1, 47, 0))
    out << "MISC1 " << hex64(seen.misc1) << " expected " << hex64(expected.misc1) << "; ";
  if (!expected.is_port && seen.misc1 != expected.misc1)
    out << "MISC1 " << hex64(seen.misc1) << " expected " << hex64(expected.misc1) << " (stored error target); ";

  // UET: 0b01 while V is set and no uncovered UE was recorded since
  uint64_t uet_expected = ((expected.status & kStV) && !expected.any_uncovered_ue) ? 1 : 0;
  if (bits(seen.status, 21, 20) != uet_expected)
    out << "UET " << bits(seen.status, 21, 20) << " expected " << uet_expected << "; ";

  // Syndrome of the first error of the highest severity; where the order of two is free,
  // either may be held
  if (expected.status & kStV) {
    Severity top = expected.max_severity();
    std::vector<const Syndrome*> tops;
    for (const auto& s : expected.recorded)
      if (s.severity == top) tops.push_back(&s);
    bool matched = false;
    std::ostringstream candidates;
    for (const Syndrome* s : tops) {
      bool follows = false;
      for (const Syndrome* other : tops)
        if (other != s && recorded_before(*other, *s)) follows = true;
      if (follows) continue;
      candidates << " {code " << s->code << " src " << s->source << " addr " << hex64(s->addr) << "}";
      if (bits(seen.status, 15, 8) != static_cast<uint64_t>(s->code)) continue;
      if (bits(seen.status, 7, 0) != static_cast<uint64_t>(s->source)) continue;
      if (s->addr_known && seen.addr != s->addr) continue;
      matched = true;
    }
    if (!matched)
      out << "syndrome IERR " << bits(seen.status, 15, 8) << " SERR " << bits(seen.status, 7, 0)
          << " ADDR " << hex64(seen.addr) << " not among" << candidates.str() << "; ";
  }
  return out.str();
}

std::string RecordSet::compare(int record, const RecordReadback& seen) const {
  return compare_record(records[record], seen);
}

std::string RecordSet::describe(int record) const {
  const Record& r = view(record);
  std::ostringstream out;
  out << "status " << hex64(r.status) << " addr " << hex64(r.addr) << " misc0 " << hex64(r.misc0)
      << " misc1 " << hex64(r.misc1) << " errors " << r.recorded.size();
  return out.str();
}

}  // namespace eld
