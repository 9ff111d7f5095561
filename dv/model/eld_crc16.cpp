// Report CRC-16

#include "eld_crc16.h"

namespace eld {

uint16_t crc16_bits(uint64_t value, int width) {
  uint16_t crc = 0xFFFF;
  for (int bit = width - 1; bit >= 0; --bit) {
    int in = (value >> bit) & 1;
    int top = (crc >> 15) & 1;
    crc = static_cast<uint16_t>(crc << 1);
    if (in ^ top) crc ^= 0x1021;
  }
  return crc;
}

// Byte-wise table form, kept separate from the bit form so each checks the other
uint16_t crc16_bytes(const uint8_t* data, size_t length) {
  static uint16_t table[256];
  static bool ready = false;
  if (!ready) {
    for (int byte = 0; byte < 256; ++byte) {
      uint16_t value = static_cast<uint16_t>(byte << 8);
      for (int step = 0; step < 8; ++step)
        value = (value & 0x8000) ? static_cast<uint16_t>((value << 1) ^ 0x1021)
                                 : static_cast<uint16_t>(value << 1);
      table[byte] = value;
    }
    ready = true;
  }
  uint16_t crc = 0xFFFF;
  for (size_t i = 0; i < length; ++i)
    crc = static_cast<uint16_t>((crc << 8) ^ table[((crc >> 8) ^ data[i]) & 0xFF]);
  return crc;
}

uint16_t report_crc(uint32_t word0, uint32_t word1_high) {
  uint64_t covered = (static_cast<uint64_t>(word0) << 16) | (word1_high & 0xFFFF);
  return crc16_bits(covered, 48);
}

void make_report(uint32_t global_alloc, uint32_t occupancy, uint32_t& word0, uint32_t& word1) {
  word0 = ((global_alloc & 0x1FFF) << 16) | ((occupancy >> 8) & 0xFFFF);
  uint32_t high = (occupancy & 0xFF) << 8;
  word1 = (high << 16) | report_crc(word0, high);
}

uint16_t discovery_crc(uint64_t serial, uint32_t word2_high) {
  uint8_t bytes[10];
  for (int b = 0; b < 8; ++b) bytes[b] = static_cast<uint8_t>(serial >> (56 - 8 * b));
  bytes[8] = static_cast<uint8_t>(word2_high >> 8);
  bytes[9] = static_cast<uint8_t>(word2_high);
  return crc16_bytes(bytes, 10);
}

uint16_t ranging_crc(uint32_t word0, uint32_t word1_high) { return report_crc(word0, word1_high); }

}  // namespace eld
