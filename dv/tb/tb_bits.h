// =============================================================================
// tb_bits.h : bit-field access to Verilator port signals
// =============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tb {

inline uint64_t mask_of(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// -----------------------------------------------------------------------------
// Scalar signals (CData, SData, IData, QData)
// -----------------------------------------------------------------------------
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint64_t get_bits(const T& signal, int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & mask_of(width);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void set_bits(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t field = mask_of(width) << lsb;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~field) | ((value << lsb) & field);
  signal = static_cast<T>(word);
}

// -----------------------------------------------------------------------------
// Wide signals (VlWide, 32-bit words)
// -----------------------------------------------------------------------------
template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit += 0) {
    const int index = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = std::min(32 - offset, width - bit);
    const uint64_t chunk = (static_cast<uint64_t>(signal[index]) >> offset) & mask_of(take);
    value |= chunk << bit;
    bit += take;
  }
  return value;
}

template <std::size_t N>
inline void set_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit += 0) {
    const int index = (lsb + bit) / 32;
    const int offset = (lsb + bit) % 32;
    const int take = std::min(32 - offset, width - bit);
    const uint32_t field = static_cast<uint32_t>(mask_of(take) << offset);
    const uint32_t chunk = static_cast<uint32_t>(((value >> bit) & mask_of(take)) << offset);
    signal[index] = (signal[index] & ~field) | chunk;
    bit += take;
  }
}

// Lane access for per-hart packed arrays
template <typename T>
inline uint64_t lane(const T& signal, int index, int width) {
  return get_bits(signal, index * width, width);
}

template <typename T>
inline void set_lane(T& signal, int index, int width, uint64_t value) {
  set_bits(signal, index * width, width, value);
}

}  // namespace tb
