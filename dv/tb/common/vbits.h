// Bit fields of Verilated ports
#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace wk_tb {

// Mask of a field
inline uint64_t field_mask(int width) {
  return width >= 64 ? ~0ull : ((1ull << width) - 1);
}

// Write a field of a port, scalar or wide
template <typename T>
inline void put_bits(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t field = field_mask(width) << lsb;
    const uint64_t word = (static_cast<uint64_t>(port) & ~field) | ((value << lsb) & field);
    port = static_cast<T>(word);
  } else {
    for (int i = 0; i < width; ++i) {
      const int bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      port[bit / 32] = ((value >> i) & 1u) ? (port[bit / 32] | mask) : (port[bit / 32] & ~mask);
    }
  }
}

// Read a field of a port, scalar or wide
template <typename T>
inline uint64_t get_bits(const T& port, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(port) >> lsb) & field_mask(width);
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      const int bit = lsb + i;
      if ((port[bit / 32] >> (bit % 32)) & 1u) value |= 1ull << i;
    }
    return value;
  }
}

// Packed operating point: vid [7:0], ratio [13:8], power [29:14], energy scale [45:30]
constexpr int kVfEntryW = 46;
constexpr int kVfVidLsb = 0;
constexpr int kVfRatioLsb = 8;
constexpr int kVfPowerLsb = 14;
constexpr int kVfEnergyLsb = 30;

}  // namespace wk_tb
