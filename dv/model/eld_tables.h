// Table entry formats
#pragma once

#include <cstdint>

#include "eld_model_defs.h"

namespace eld {

// Outcome of a checked read
enum ReadCheck { kReadGood = 0, kReadCorrected = 1, kReadUncorrectable = 2 };

struct SlaEntry {
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t nonassured = 0;
  uint32_t max = 0;
  uint32_t weight = 0;
  uint32_t onu = 0;
  uint32_t poll = 0;
  bool be = false;
  bool enable = false;
  bool coop = false;

  uint64_t word0() const {
    return field(fixed, 0, 16) | field(assured, 16, 16) | field(nonassured, 32, 16) |
           field(max, 48, 16);
  }
  uint64_t word1() const {
    return field(weight, 0, 8) | field(onu, 8, 8) | field(poll, 16, 8) | field(be, 24, 1) |
           field(enable, 25, 1) | field(coop, 26, 1);
  }
  static SlaEntry unpack(uint64_t word0, uint64_t word1) {
    SlaEntry entry;
    entry.fixed = bits(word0, 15, 0);
    entry.assured = bits(word0, 31, 16);
    entry.nonassured = bits(word0, 47, 32);
    entry.max = bits(word0, 63, 48);
    entry.weight = bits(word1, 7, 0);
    entry.onu = bits(word1, 15, 8);
    entry.poll = bits(word1, 23, 16);
    entry.be = bits(word1, 24, 24);
    entry.enable = bits(word1, 25, 25);
    entry.coop = bits(word1, 26, 26);
    return entry;
  }
};

struct ReportSlot {
  uint32_t occupancy = 0;
  uint32_t stamp = 0;
  bool valid = false;

  uint32_t pack() const {
    return field(occupancy, 0, 22) | field(stamp, 23, 8) | field(valid, 31, 1);
  }
  static ReportSlot unpack(uint32_t value) {
    ReportSlot slot;
    slot.occupancy = bits(value, 21, 0);
    slot.stamp = bits(value, 30, 23);
    slot.valid = bits(value, 31, 31);
    return slot;
  }
};

struct HintSlot {
  uint32_t words = 0;
  uint32_t stamp = 0;
  bool valid = false;

  uint32_t pack() const { return field(words, 0, 16) | field(stamp, 16, 8) | field(valid, 31, 1); }
  static HintSlot unpack(uint32_t value) {
    HintSlot slot;
    slot.words = bits(value, 15, 0);
    slot.stamp = bits(value, 23, 16);
    slot.valid = bits(value, 31, 31);
    return slot;
  }
};

// A record grant that is neither 0 nor the mark of an uncorrectable entry
inline bool record_held(uint32_t grant) { return grant > 0 && grant < kRecordUnknown; }

struct StateEntry {
  uint32_t fc = 0;
  uint32_t ac = 0;
  uint32_t occ = 0;
  uint32_t age = 0;
  uint32_t gsince = 0;
  uint32_t since = 0;
  uint32_t hsince = 0;
  // Record of the last three map frames: entry i holds map frame stamp - i, and gr3 whether map
  // frame stamp - 3 held a grant
  uint32_t stamp = 0;
  uint32_t g[kRecordFrames] = {0, 0, 0};
  uint32_t h[kRecordFrames] = {0, 0, 0};
  bool gr3 = false;

  // Data bits 64 * n + 63 to 64 * n, as the state windows show them
  uint64_t word(int n) const {
    uint64_t packed[4] = {0, 0, 0, 0};
    auto put = [&](uint64_t value, int lsb, int width) {
      for (int b = 0; b < width; ++b)
        if ((value >> b) & 1) packed[(lsb + b) / 64] |= 1ull << ((lsb + b) % 64);
    };
    put(fc, 0, 18);
    put(ac, 18, 18);
    put(occ, 36, 22);
    put(age, 58, 4);
    put(gsince, 62, 22);
    put(g[0], 84, 16);
    put(since, 100, 8);
    put(hsince, 108, 22);
    put(stamp, 130, 8);
    put(h[0], 138, 16);
    put(g[1], 154, 16);
    put(h[1], 170, 16);
    put(g[2], 186, 16);
    put(h[2], 202, 16);
    put(gr3, 218, 1);
    return packed[n & 3];
  }
  uint64_t word0() const { return word(0); }
  uint64_t word1() const { return word(1); }
  bool operator==(const StateEntry& other) const {
    for (int n = 0; n < 4; ++n)
      if (word(n) != other.word(n)) return false;
    return true;
  }
};

struct OnuEntry {
  uint32_t eqd = 0;
  uint32_t pre = 0;
  uint32_t delim = 0;
  bool active = false;
  bool rate = false;  // 0 10G, 1 25G

  uint32_t pack() const {
    return field(eqd, 0, 18) | field(pre, 18, 6) | field(delim, 24, 2) | field(active, 26, 1) | field(rate, 27, 1);
  }
  static OnuEntry unpack(uint32_t value) {
    OnuEntry entry;
    entry.eqd = bits(value, 17, 0);
    entry.pre = bits(value, 23, 18);
    entry.delim = bits(value, 25, 24);
    entry.active = bits(value, 26, 26);
    entry.rate = bits(value, 27, 27);
    return entry;
  }
  uint32_t delim_words() const { return delim + 1; }
};

}  // namespace eld
