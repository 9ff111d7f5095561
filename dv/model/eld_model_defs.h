// Erlian-DBA model constants
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace eld {

// Frame and format limits
constexpr int kFrameWords = 38880;
constexpr int kCoreCyclesPerFrame = 60000;
constexpr int kMaxPorts = 8;
constexpr int kAllocStride = 1024;
constexpr int kOnuStride = 256;
constexpr int kMaxAllocsFrame = 512;
constexpr int kMaxBurstsFrame = 256;
constexpr int kMinGrantFloor = 16;
constexpr int kMapWorstEntries = 772;
constexpr int kMapFifoDepth = 1024;
constexpr int kNumRecords = 13;
constexpr uint32_t kGsinceMax = 4194303;
// Frames of its rate that a credit holds, and of assured words that a lost report's floor takes
constexpr int64_t kCreditFrames = 4;
// Map frames in the DBA state entry's record
constexpr int kRecordFrames = 3;
// Grant written into the record of a state entry read as uncorrectable
constexpr uint32_t kRecordUnknown = 65535;
constexpr uint32_t kEqdMax = 262143;
constexpr int kCodewordWords = 62;
constexpr int kPayloadBufferBeats = 128;
constexpr int kOutputStageBeats = 2;
constexpr int kPayloadLatencyWords = 64;
constexpr int kLineResetLostWords = 4;
// Frame starts without a pass of a slot parity after which no report of it is fresh
constexpr uint32_t kUnreadLimit = 254;
constexpr int kDiscoveryDepth = 16;
constexpr int kWindowMax = 65535;

// Burst profiles: report words and payload bytes of a word by rate (0 10G, 1 25G)
constexpr int kReportWords10G = 2;
constexpr int kReportWords25G = 1;
constexpr int kWordBytes10G = 4;
constexpr int kWordBytes25G = 10;
constexpr int kBeatBytes = 32;
inline int report_words(bool rate) { return rate ? kReportWords25G : kReportWords10G; }
inline int word_bytes(bool rate) { return rate ? kWordBytes25G : kWordBytes10G; }
// Beats of a packet of the given payload words
inline int beat_cost(bool rate, int words) { return (word_bytes(rate) * words + kBeatBytes - 1) / kBeatBytes; }

// Descriptor types
constexpr uint64_t kDescHeader = 0x1;
constexpr uint64_t kDescWindow = 0x2;
constexpr uint64_t kDescBurst = 0x3;
constexpr uint64_t kDescAlloc = 0x4;
constexpr uint64_t kDescTrailer = 0xF;

// Window kinds
constexpr int kWinQuiet = 0;
constexpr int kWinDiscovery = 1;
constexpr int kWinRanging = 2;

// Window responses: preamble and delimiter words, then data words per kind
constexpr int kResponsePreamble = 16;
constexpr int kResponseDelimiter = 2;
constexpr int kDiscoveryDataWords = 3;
constexpr int kRangingDataWords = 2;
constexpr int kResponseWords = kResponsePreamble + kResponseDelimiter + kDiscoveryDataWords;
constexpr int kWindowMin = 21;
constexpr int kDiscoveryDelayMax = 3300;

// Record numbers
constexpr int kRecSla = 8;
constexpr int kRecReport = 9;
constexpr int kRecState = 10;
constexpr int kRecOnu = 11;
constexpr int kRecHint = 12;

// Tables in record order: SLA, report, state, ONU, hint
constexpr int kNumTables = 5;
constexpr int kTableHint = 4;

// Severities, ranked
enum Severity { kSevNone = 0, kSevCe = 1, kSevDe = 2, kSevUe = 3, kSevCi = 4 };

// Record sources
constexpr int kSerrPort = 1;
constexpr int kSerrSla = 2;
constexpr int kSerrReport = 3;
constexpr int kSerrState = 4;
constexpr int kSerrOnu = 5;
constexpr int kSerrHint = 6;

// Error codes
constexpr int kCodeFecCorrected = 0x01;
constexpr int kCodeRptCrc = 0x02;
constexpr int kCodeRptClamp = 0x03;
constexpr int kCodeRptAlloc = 0x04;
constexpr int kCodeRptFec = 0x05;
constexpr int kCodeRptTrunc = 0x06;
constexpr int kCodeMissing = 0x10;
constexpr int kCodeOverlap = 0x11;
constexpr int kCodeTruncated = 0x12;
constexpr int kCodeEarly = 0x13;
constexpr int kCodeLate = 0x14;
constexpr int kCodeRateMismatch = 0x15;
constexpr int kCodeRngNone = 0x18;
constexpr int kCodeRngOnu = 0x19;
constexpr int kCodeRngCrc = 0x1A;
constexpr int kCodeRngLost = 0x1B;
constexpr int kCodePoisoned = 0x20;
constexpr int kCodeBufOverflow = 0x30;
constexpr int kCodeAllocDropped = 0x31;
constexpr int kCodeInOverflow = 0x32;
constexpr int kCodeMapWithheld = 0x33;
constexpr int kCodeRptDropped = 0x34;
constexpr int kCodeMapTrimmed = 0x35;
constexpr int kCodePassOverrun = 0x36;
constexpr int kCodeEvLost = 0x37;
constexpr int kCodeRogue = 0x40;
constexpr int kCodeInjected = 0x7F;
constexpr int kCodeSingleBit = 0x01;
constexpr int kCodeDoubleBit = 0x02;
constexpr int kCodeRmwDropped = 0x03;
constexpr int kCodeCopyForced = 0x04;
constexpr int kCodeHostRead = 0x05;

// Units that record errors, in the order that decides a tie in one core cycle
enum ErrorUnit { kUnitInput = 0, kUnitIngest, kUnitDba, kUnitMap, kUnitTable, kUnitPayload, kUnitLane, kUnitInject };

// Table clients other than DBA pass 1, whose errors are ordered by time windows alone
constexpr int kUnitTableHost = 16;
constexpr int kUnitTableCopy = 17;
constexpr int kUnitTableScrub = 18;
constexpr int kUnitTableRmw = 19;

// Two errors of different units within 64 core cycles (41 line words) may be recorded in either
// order, and a line event reaches the core some time after its position, taken as at most the
// payload path's latency
constexpr int64_t kOrderFreeWords = 42 + kPayloadLatencyWords;
constexpr int64_t kReportFreeWords = 16;
constexpr int64_t kTableFreeReads = 4;
constexpr int64_t kPassWords = 48000 * 81 / 125;
// The core tick follows the line's frame start through a synchronizer, taken as within 64 words
constexpr int64_t kTickSlackWords = 64;
// A drift update is taken as written within this many words of its burst's end
constexpr int64_t kDriftWriteWords = 1000;
// Whether a write within 4 core cycles of an injection's zero takes it is free
constexpr int64_t kInjectFreeWords = 3;

// Burst classes. The precedence is missing, overlapping, rate mismatch, truncated, early, late.
// kNumClasses counts the classes of a 10G-only configuration, which arrays sized by it hold;
// rate mismatch comes after them and kClassCount counts every class.
enum BurstClass { kOnTime = 0, kMissing, kOverlap, kTruncated, kEarly, kLate, kNumClasses, kRateMismatch = kNumClasses };
constexpr int kClassCount = kRateMismatch + 1;
const char* class_name(int cls);
int class_code(int cls);
// Lowest bit of a class counter in MISC1, -1 for on time
int class_counter_lsb(int cls);

// Register map
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x010;
constexpr uint32_t kRegFrame = 0x018;
constexpr uint32_t kRegPassCycles = 0x020;
constexpr uint32_t kRegSupCfg = 0x028;
constexpr uint32_t kRegQuiet = 0x030;
constexpr uint32_t kRegCommit = 0x038;
constexpr uint32_t kRegScrub = 0x040;
constexpr uint32_t kRegIrq = 0x048;
constexpr uint32_t kRegDiscoverySn = 0x050;
constexpr uint32_t kRegDbaStats = 0x058;
constexpr uint32_t kRegDiscoveryInfo = 0x060;
constexpr uint32_t kRegEqdTarget = 0x068;
constexpr uint32_t kRegHints = 0x070;
constexpr uint32_t kRegHintDiscards = 0x078;
constexpr uint32_t kRegHintUse = 0x080;
constexpr uint32_t kPortBase = 0x400;
constexpr uint32_t kPortStride = 0x80;
constexpr uint32_t kPregCtrl = 0x00;
constexpr uint32_t kPregCapacity = 0x08;
constexpr uint32_t kPregBurst = 0x10;
constexpr uint32_t kPregOffset = 0x18;
constexpr uint32_t kPregOccMax = 0x20;
constexpr uint32_t kPregWindow = 0x28;
constexpr uint32_t kPregCommitStatus = 0x30;
constexpr uint32_t kPregRotation = 0x38;
constexpr uint32_t kPregBurstCount = 0x40;
constexpr uint32_t kPregReports = 0x48;
constexpr uint32_t kPregDrift = 0x50;
constexpr uint32_t kPregMaps = 0x58;
constexpr uint32_t kPregPayload = 0x60;
constexpr uint32_t kPregRanging = 0x68;
constexpr uint32_t kPregLostEvents = 0x70;
constexpr uint32_t kPregOccMax25 = 0x78;
constexpr uint32_t kRecordBase = 0x1000;
constexpr uint32_t kRecordStride = 0x40;
constexpr uint32_t kRregFr = 0x00;
constexpr uint32_t kRregCtlr = 0x08;
constexpr uint32_t kRregStatus = 0x10;
constexpr uint32_t kRregAddr = 0x18;
constexpr uint32_t kRregMisc0 = 0x20;
constexpr uint32_t kRregMisc1 = 0x28;
constexpr uint32_t kRregPfgctl = 0x30;
constexpr uint32_t kRregPfgcdn = 0x38;
constexpr uint32_t kRegErrGsr = 0x1E00;
constexpr uint32_t kRegErrDevId = 0x1FC8;
constexpr uint32_t kTblSlaShadow = 0x20000;
constexpr uint32_t kTblReport = 0x40000;
constexpr uint32_t kTblState = 0x60000;
constexpr uint32_t kTblOnu = 0x80000;
constexpr uint32_t kTblSlaActive = 0xA0000;
constexpr uint32_t kTblHint = 0xC0000;
constexpr uint32_t kTblStateHigh = 0xE0000;

// Release in ID [31:24]
constexpr uint32_t kIdVersion = 0x12;

// Hint admission: frames a hint may lead hint_frame by, and H after a core reset
constexpr uint32_t kHintAhead = 16;
constexpr uint32_t kHintResetFrame = 1;

// AXI responses
constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

// Record STATUS bits
constexpr uint64_t kStAv = 1ull << 31;
constexpr uint64_t kStV = 1ull << 30;
constexpr uint64_t kStUe = 1ull << 29;
constexpr uint64_t kStOf = 1ull << 27;
constexpr uint64_t kStMv = 1ull << 26;
constexpr uint64_t kStCe = 2ull << 24;
constexpr uint64_t kStCeMask = 3ull << 24;
constexpr uint64_t kStDe = 1ull << 23;
constexpr uint64_t kStUetMask = 3ull << 20;
constexpr uint64_t kStCi = 1ull << 19;

// Bit field helpers
inline uint64_t bits(uint64_t value, int msb, int lsb) {
  int width = msb - lsb + 1;
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value >> lsb) & mask;
}

inline uint64_t field(uint64_t value, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (value & mask) << lsb;
}

inline int64_t sat0(int64_t value) { return value < 0 ? 0 : value; }

// Build parameters
struct BuildParams {
  int ports = 8;
  int onus = 256;
  int allocs = 1024;
};

std::string hex64(uint64_t value);

}  // namespace eld
