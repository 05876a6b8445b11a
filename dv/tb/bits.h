// Field access on Verilated signals of any width
#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tb {

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint64_t get_field(const T& signal, int lsb, int width) {
  uint64_t value = static_cast<uint64_t>(signal) >> lsb;
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

template <std::size_t N>
inline uint64_t get_field(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  int done = 0;
  while (done < width) {
    const int bit = lsb + done;
    const int offset = bit & 31;
    const int take = std::min(32 - offset, width - done);
    uint64_t part = static_cast<uint64_t>(signal[bit >> 5]) >> offset;
    part &= (take >= 32) ? 0xFFFFFFFFull : ((uint64_t{1} << take) - 1);
    value |= part << done;
    done += take;
  }
  return value;
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void set_field(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lsb;
  const uint64_t merged = (static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask);
  signal = static_cast<T>(merged);
}

template <std::size_t N>
inline void set_field(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  int done = 0;
  while (done < width) {
    const int bit = lsb + done;
    const int offset = bit & 31;
    const int take = std::min(32 - offset, width - done);
    const uint32_t mask = (take >= 32 ? 0xFFFFFFFFu : ((1u << take) - 1)) << offset;
    const uint32_t part = static_cast<uint32_t>((value >> done) << offset) & mask;
    signal[bit >> 5] = (signal[bit >> 5] & ~mask) | part;
    done += take;
  }
}

template <typename T>
inline void get_bytes(const T& signal, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(get_field(signal, lsb + 8 * i, 8));
}

template <typename T>
inline void set_bytes(T& signal, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; ++i) set_field(signal, lsb + 8 * i, 8, bytes[i]);
}

}  // namespace tb
