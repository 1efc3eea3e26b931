#pragma once

#include <cstdint>

#include "verilated.h"

namespace mv {

inline bool get_bit(CData value, int index) { return (value >> index) & 1; }
inline bool get_bit(SData value, int index) { return (value >> index) & 1; }
inline bool get_bit(IData value, int index) { return (value >> index) & 1; }
inline bool get_bit(QData value, int index) { return (value >> index) & 1; }
template <std::size_t Words>
inline bool get_bit(const VlWide<Words>& value, int index) {
  return (value[index >> 5] >> (index & 31)) & 1;
}

template <typename T>
inline void put_bit(T& value, int index, bool level) {
  if (level) value = static_cast<T>(value | (static_cast<T>(1) << index));
  else value = static_cast<T>(value & ~(static_cast<T>(1) << index));
}
template <std::size_t Words>
inline void put_bit(VlWide<Words>& value, int index, bool level) {
  if (level) value[index >> 5] |= 1u << (index & 31);
  else value[index >> 5] &= ~(1u << (index & 31));
}

inline bool is_zero(CData value) { return value == 0; }
inline bool is_zero(IData value) { return value == 0; }
inline bool is_zero(QData value) { return value == 0; }
template <std::size_t Words>
inline bool is_zero(const VlWide<Words>& value) {
  for (std::size_t word = 0; word < Words; ++word)
    if (value[word]) return false;
  return true;
}

// slices start on a 32-bit boundary in every build
template <std::size_t Words>
inline void put_bytes(VlWide<Words>& value, int bit_offset, const uint8_t* bytes, int count) {
  int first = bit_offset >> 5;
  for (int index = 0; index < count; index += 4) {
    uint32_t word = 0;
    for (int lane = 0; lane < 4 && index + lane < count; ++lane) word |= static_cast<uint32_t>(bytes[index + lane]) << (8 * lane);
    value[first + index / 4] = word;
  }
}
template <std::size_t Words>
inline void get_bytes(const VlWide<Words>& value, int bit_offset, uint8_t* bytes, int count) {
  int first = bit_offset >> 5;
  for (int index = 0; index < count; ++index) bytes[index] = static_cast<uint8_t>(value[first + index / 4] >> (8 * (index % 4)));
}
template <std::size_t Words>
inline bool all_ones(const VlWide<Words>& value, int bit_offset, int count) {
  for (int index = 0; index < count; ++index)
    if (!get_bit(value, bit_offset + index)) return false;
  return true;
}
template <std::size_t Words>
inline void put_ones(VlWide<Words>& value, int bit_offset, int count) {
  for (int index = 0; index < count; index += 32) value[(bit_offset + index) >> 5] = 0xFFFFFFFFu;
}

}  // namespace mv
