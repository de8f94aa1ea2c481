#pragma once

#include <cstdint>

// fields of packed ports and structs held in 32-bit words (VlWide or an array)
template <class Words>
void put_bits(Words &words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

template <class Words>
uint64_t get_bits(const Words &words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

// the low width bits as a two's complement number
inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = uint64_t(1) << (width - 1);
  value &= (sign << 1) - 1;
  return int64_t((value ^ sign) - sign);
}
