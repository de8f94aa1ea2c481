#pragma once

#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "bits.h"
#include "shot_fields.h"
#include "sim_check.h"
#include "verilated.h"

// shot_t, lsb of each field that the benches drive or read
inline const int CFG_BITS = total_width(CFG_FIELDS);
inline const int SHOT_BITS = total_width(SHOT_FIELDS) + CFG_BITS;
inline const int SHOT_NUMBER_LSB = field_lsb(SHOT_FIELDS, CFG_BITS, "shot");
inline const int HELD_FREQ_LSB = field_lsb(SHOT_FIELDS, CFG_BITS, "held_freq");
inline const int CODE_LOG2_LSB = field_lsb(CFG_FIELDS, 0, "code_log2");

constexpr int CORR_BITS = 25;

// the field positions above hold only for a port of SHOT_BITS
template <class Port>
bool shot_port_fits(const Port &port) {
  size_t bits = sizeof(port) * 8;
  if (bits >= size_t(SHOT_BITS) && bits < size_t(SHOT_BITS) + 32) return true;
  std::printf("FAIL: shot_t is %zu words, the testbench expects %d bits\n", sizeof(port) / 4, SHOT_BITS);
  return false;
}

// the SHOT_BITS bits of a record port, 32 to a word, for comparing whole records
template <class Port>
std::vector<uint32_t> record_words(const Port &port) {
  std::vector<uint32_t> words;
  for (int lsb = 0; lsb < SHOT_BITS; lsb += 32) {
    int width = (SHOT_BITS - lsb < 32) ? SHOT_BITS - lsb : 32;
    words.push_back(uint32_t(get_bits(port, lsb, width)));
  }
  return words;
}

// 16-bit lanes of a packed chip port, in one word of up to four lanes or in a wide one
inline void set_lane(uint64_t &port, int lane, int value) {
  uint64_t mask = uint64_t(0xFFFF) << (16 * lane);
  port = (port & ~mask) | (uint64_t(uint16_t(value)) << (16 * lane));
}

template <size_t WORDS>
void set_lane(VlWide<WORDS> &port, int lane, int value) {
  put_bits(port, 16 * lane, 16, uint16_t(value));
}

inline int64_t corr_value(uint32_t word) { return sign_extend(word, CORR_BITS); }

template <class Top>
void clock_edge(Top &top) {
  top.i_clk = 0;
  top.eval();
  top.i_clk = 1;
  top.eval();
}

// five clocks of reset with no chip
template <class Top>
void reset_stream(Top &top) {
  top.i_rst_n = 0;
  top.i_valid = 0;
  top.i_first = 0;
  for (int clock = 0; clock < 5; clock++) clock_edge(top);
  top.i_rst_n = 1;
}

// one clock of the stream; false once the case has failed, because an
// assertion or $finish stopped the model or the watchdog ran out
template <class Top>
bool stream_clock(VerilatedContext &context, Top &top, uint64_t clock, uint64_t watchdog) {
  sim_errors().cycle = clock;
  if (clock > watchdog) {
    std::printf("FAIL: watchdog\n");
    return false;
  }
  clock_edge(top);
  if (!context.gotFinish() && !context.gotError()) return true;
  std::printf("FAIL: assertion or $finish at clock %llu\n", (unsigned long long)clock);
  return false;
}
