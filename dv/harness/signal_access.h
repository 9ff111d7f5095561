// Access to flat port vectors of any width
#pragma once

#include <algorithm>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace eld {

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_bits(T& signal, int lsb, int width,
                                                                   uint64_t value) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  signal = static_cast<T>((static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  if ((lsb % 32) == 0 && width == 32) {
    signal[lsb / 32] = static_cast<uint32_t>(value);
    return;
  }
  // Write a 32-bit word's worth at a time
  for (int i = 0; i < width;) {
    int bit = lsb + i;
    int offset = bit % 32;
    int count = std::min(32 - offset, width - i);
    uint32_t mask = (count == 32 ? ~0u : ((1u << count) - 1)) << offset;
    uint32_t bits = static_cast<uint32_t>((value >> i) << offset);
    signal[bit / 32] = (signal[bit / 32] & ~mask) | (bits & mask);
    i += count;
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T& signal,
                                                                             int lsb, int width) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  if ((lsb % 32) == 0 && width == 64)
    return static_cast<uint64_t>(signal[lsb / 32]) |
           (static_cast<uint64_t>(signal[lsb / 32 + 1]) << 32);
  if ((lsb % 32) == 0 && width == 32) return signal[lsb / 32];
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

}  // namespace eld
