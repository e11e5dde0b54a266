// ----------------------------------------------------------------------------
// coh_bits.h
// Field access on Verilated ports
// ----------------------------------------------------------------------------

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace coh {

constexpr int kLineWords = 8;
constexpr int kBeatWords = 4;

using Line = std::array<uint64_t, kLineWords>;

inline uint64_t low_mask(int width) {
  return width >= 64 ? ~0ull : ((1ull << width) - 1);
}

// ----------------------------------------------------------------------------
// Scalar ports
// ----------------------------------------------------------------------------

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline uint64_t get_bits(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & low_mask(width);
}

template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline void put_bits(T& port, int lsb, int width, uint64_t value) {
  uint64_t all = static_cast<uint64_t>(port);
  uint64_t mask = low_mask(width) << lsb;
  all = (all & ~mask) | ((value << lsb) & mask);
  port = static_cast<T>(all);
}

// ----------------------------------------------------------------------------
// Wide ports
// ----------------------------------------------------------------------------

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint64_t one = (port[pos / 32] >> (pos % 32)) & 1u;
    value |= one << bit;
  }
  return value;
}

template <std::size_t N>
inline void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u) {
      port[pos / 32] |= mask;
    } else {
      port[pos / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
inline void clear_wide(VlWide<N>& port) {
  for (std::size_t word = 0; word < N; word++) port[word] = 0;
}

// ----------------------------------------------------------------------------
// Line and beat data
// ----------------------------------------------------------------------------

template <std::size_t N>
inline Line get_line(const VlWide<N>& port) {
  Line line{};
  for (int word = 0; word < kLineWords; word++) {
    line[word] = static_cast<uint64_t>(port[2 * word]) |
                 (static_cast<uint64_t>(port[2 * word + 1]) << 32);
  }
  return line;
}

template <std::size_t N>
inline void put_line(VlWide<N>& port, const Line& line) {
  for (int word = 0; word < kLineWords; word++) {
    port[2 * word] = static_cast<uint32_t>(line[word]);
    port[2 * word + 1] = static_cast<uint32_t>(line[word] >> 32);
  }
}

template <std::size_t N>
inline void get_beat(const VlWide<N>& port, int beat, Line& line) {
  for (int word = 0; word < kBeatWords; word++) {
    line[beat * kBeatWords + word] = static_cast<uint64_t>(port[2 * word]) |
                                     (static_cast<uint64_t>(port[2 * word + 1]) << 32);
  }
}

template <std::size_t N>
inline void put_beat(VlWide<N>& port, int beat, const Line& line) {
  for (int word = 0; word < kBeatWords; word++) {
    uint64_t value = line[beat * kBeatWords + word];
    port[2 * word] = static_cast<uint32_t>(value);
    port[2 * word + 1] = static_cast<uint32_t>(value >> 32);
  }
}

}  // namespace coh
