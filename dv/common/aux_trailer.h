#pragma once

#include <algorithm>
#include <cstdint>

// release 1.2 and the laser correction's registers
constexpr uint32_t VERSION_EXPECTED = 0x00000102;
constexpr uint32_t REG_LASER_STATUS = 0x0034;
constexpr uint32_t REG_LASER_FREQ = 0x0038;
constexpr uint32_t BANK_LASER = 0x3C;
constexpr uint32_t BANK_LASER_AVERAGE = 0x80;
constexpr uint32_t LASER_AVERAGE_RESET = 6;
constexpr uint32_t LASER_STATUS_SETTLED = 1u << 3;
constexpr int EVENT_LASER = 13;
constexpr int EVENTS = 17;
constexpr uint32_t CAUSE_SLOT = 8;
constexpr uint32_t CAUSE_LASER_FIBER = 11;
constexpr uint32_t CAUSE_LASER_BANDWIDTH = 12;

// LASER reset word and the trailer word, apart from the names of the D
// environment
namespace aux {
constexpr uint32_t LASER_RESET = 0x04040080;
constexpr uint32_t ENABLED = 1u << 0;
constexpr uint32_t APPLIED = 1u << 1;
constexpr uint32_t DEGRADED = 1u << 2;
constexpr uint32_t LOCK_LOST = 1u << 3;
constexpr uint32_t RESERVED = 0xF0000000u;
constexpr uint32_t SKIP_MAX = 4095;
}  // namespace aux

inline uint32_t trailer_skips_a(uint32_t word) { return word >> 4 & 0xFFF; }
inline uint32_t trailer_skips_b(uint32_t word) { return word >> 16 & 0xFFF; }

// bank field LASER
struct LaserField {
  bool enable = false;
  uint32_t bandwidth = 8;
  uint32_t gain = 1024;
  uint32_t aux_min = 64;

  static LaserField from(uint32_t word) {
    LaserField field;
    field.enable = word & 1;
    field.bandwidth = word >> 4 & 0xF;
    field.gain = word >> 8 & 0xFFF;
    field.aux_min = word >> 20 & 0xFFF;
    return field;
  }

  uint32_t word() const {
    return (enable ? 1u : 0u) | (bandwidth & 0xF) << 4 | (gain & 0xFFF) << 8 |
           (aux_min & 0xFFF) << 20;
  }

  uint32_t shift() const { return 8 + bandwidth; }
};

// chips 0 to BIN_OFFSET + BINS + N - 2 of a shot
inline uint32_t window_chips(uint32_t bin_offset, uint32_t bins, uint32_t code_log2) {
  return bin_offset + bins + (1u << code_log2) - 1;
}

// An aux chip is below 16 * AUX_MIN for sure when every sample of the lane
// stays small. The dump gives at most 6 M on I and 5.2 M on Q for samples up
// to M, and the vectoring adds its gain of 1.65, so 14 M and a few units of
// rounding bound the magnitude.
inline bool aux_always_skipped(int largest_sample, uint32_t aux_min) {
  return 14ull * uint64_t(largest_sample) + 16 < 16ull * aux_min;
}

// The tracker reads locked at the earliest after 2^14 aid chips, 2^(s+1)
// wide chips and one window of 1,024, and aux chips are at least 8 clocks
// apart.
inline uint64_t lock_earliest(uint64_t release_cycle, uint32_t shift_min) {
  return release_cycle + 8ull * ((1ull << 14) + (1ull << (shift_min + 1)) + 1023);
}

// what the specification fixes of a trailer: the bits under mask equal
// value, and both skip counts are at most skip_limit
struct TrailerExpect {
  uint32_t value = 0;
  uint32_t mask = 0;
  uint32_t skip_limit = aux::SKIP_MAX;

  bool matches(uint32_t word) const {
    return (word & mask) == value && trailer_skips_a(word) <= skip_limit &&
           trailer_skips_b(word) <= skip_limit;
  }
};

// A tracker whose aux chips were all skipped since reset never leaves the
// aid, so it never reads locked and every window chip is counted. Otherwise
// only the reserved bits, the enable, the bound of the skip counts and a lock
// that cannot have come yet are fixed.
inline TrailerExpect expect_trailer(bool enabled, uint32_t window, bool all_skipped,
                                    bool before_lock) {
  TrailerExpect expect;
  uint32_t skips = std::min(window, aux::SKIP_MAX);
  expect.skip_limit = skips;
  expect.mask = aux::RESERVED | aux::ENABLED;
  expect.value = enabled ? aux::ENABLED : 0;
  if (!enabled) expect.mask |= aux::APPLIED | aux::DEGRADED;
  if (all_skipped || before_lock) {
    expect.mask |= aux::APPLIED | aux::DEGRADED | aux::LOCK_LOST;
    expect.value |= aux::LOCK_LOST | (enabled ? aux::DEGRADED : 0);
  }
  if (all_skipped) {
    expect.mask |= 0x0FFFFFF0u;
    expect.value |= skips << 4 | skips << 16;
  }
  return expect;
}
