// Error record model
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "eld_model_defs.h"

namespace eld {

// One error offered to a record
struct ErrorEvent {
  int record = 0;
  Severity severity = kSevCe;
  int code = 0;
  int source = kSerrPort;
  uint64_t addr = 0;
  bool addr_known = true;
  bool covered = false;
  int burst_class = -1;

  // When and where it is recorded: line time (earliest and latest), unit and order within the unit
  int64_t time = 0;
  int64_t time_late = -1;
  int unit = kUnitLane;
  int64_t order = 0;
};

// Syndrome that may be held by a record
struct Syndrome {
  Severity severity;
  int code;
  int source;
  uint64_t addr;
  bool addr_known;
  int64_t time;
  int64_t time_late;
  int unit;
  int64_t order;
  int64_t sequence;
};

// Whether the first error must be recorded before the second
bool recorded_before(const Syndrome& first, const Syndrome& second);

struct Record {
  bool is_port = false;
  uint64_t ctlr = 0x30D;
  uint64_t status = 0;
  uint64_t addr = 0;
  uint64_t misc0 = 0;
  uint64_t misc1 = 0;
  uint64_t pfgctl = 0;
  uint64_t pfgcdn = 0;
  int64_t inject_at = -1;
  bool any_uncovered_ue = false;
  std::vector<Syndrome> recorded;

  uint64_t fr() const { return is_port ? 0x3AD : 0x1AD; }
  Severity max_severity() const;
  void reset(bool port);
  void record(const ErrorEvent& event);
  void write_status(uint64_t value);
  bool fhi() const;
  bool eri() const;
  bool cri() const;
};

struct RecordReadback {
  uint64_t status;
  uint64_t addr;
  uint64_t misc0;
  uint64_t misc1;
};

class RecordSet {
 public:
  void reset();
  void record(const ErrorEvent& event);
  void write_status(int record, uint64_t value);
  void write_ctlr(int record, uint64_t value);
  void write_misc(int record, int which, uint64_t value);
  void write_addr(int record, uint64_t value);
  Record& at(int record) { return records[record]; }
  const Record& view(int record) const { return records[record]; }
  bool irq_fhi() const;
  bool irq_eri() const;
  bool irq_cri() const;

  // Compare one record read from the design; returns an empty string on a match
  std::string compare(int record, const RecordReadback& seen) const;
  std::string describe(int record) const;

  std::vector<Record> records = std::vector<Record>(kNumRecords);
};

std::string compare_record(const Record& expected, const RecordReadback& seen);

}  // namespace eld
