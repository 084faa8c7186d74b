// Bit fields of Verilated ports
#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace wk_tb {

// Write a field of a port, scalar or wide
template <typename T>
inline void put_bits(T& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const bool one = (value >> i) & 1u;
    if constexpr (std::is_integral_v<T>) {
      const T mask = static_cast<T>(T(1) << bit);
      port = one ? static_cast<T>(port | mask) : static_cast<T>(port & ~mask);
    } else {
      const uint32_t mask = 1u << (bit % 32);
      port[bit / 32] = one ? (port[bit / 32] | mask) : (port[bit / 32] & ~mask);
    }
  }
}

// Read a field of a port, scalar or wide
template <typename T>
inline uint64_t get_bits(const T& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    uint64_t one;
    if constexpr (std::is_integral_v<T>)
      one = (static_cast<uint64_t>(port) >> bit) & 1u;
    else
      one = (port[bit / 32] >> (bit % 32)) & 1u;
    value |= one << i;
  }
  return value;
}

// Packed operating point: vid [7:0], ratio [13:8], power [29:14], energy scale [45:30]
constexpr int kVfEntryW = 46;
constexpr int kVfVidLsb = 0;
constexpr int kVfRatioLsb = 8;
constexpr int kVfPowerLsb = 14;
constexpr int kVfEnergyLsb = 30;

}  // namespace wk_tb
