// Report CRC-16
#pragma once

#include <cstddef>
#include <cstdint>

namespace eld {

// CRC-16/CCITT, polynomial 0x1021, initial 0xFFFF, MSB first, no final XOR
uint16_t crc16_bits(uint64_t value, int width);
uint16_t crc16_bytes(const uint8_t* data, size_t length);

// Report words and the 48 bits the CRC covers
uint16_t report_crc(uint32_t word0, uint32_t word1_high);
void make_report(uint32_t global_alloc, uint32_t occupancy, uint32_t& word0, uint32_t& word1);

// Window response CRCs: discovery over SN and the third word's upper half, ranging over the
// first word and the second word's upper half
uint16_t discovery_crc(uint64_t serial, uint32_t word2_high);
uint16_t ranging_crc(uint32_t word0, uint32_t word1_high);

}  // namespace eld
