#pragma once

#include <cstdint>
#include <cstdlib>
#include <vector>

#include "aux_trailer.h"
#include "top_env.h"

// build parameters, as in test.mk
constexpr uint32_t CLOCKS_PER_SECOND = 200000;
constexpr uint32_t MAX_BINS = 1024;
constexpr uint32_t MAX_CODE_LOG2 = 9;
constexpr int FIBERS = 8;

constexpr uint32_t REFLECTOR_MAX = 512;
constexpr uint32_t SENSOR_MAX = 256;
constexpr uint32_t WALK_CLOCKS = 4224;
constexpr uint32_t INVALID_WORD = 0x01000000;
constexpr uint32_t BITMAP_WORDS = MAX_BINS / 32;
constexpr uint32_t FLAG_OVER_MARKS = 1u << 5;
constexpr uint32_t CAUSE_WALK = 10;

// releases 1.3 and 1.4: output decimation and event triggers
constexpr uint32_t RELEASE_VERSION = 0x00000104;
constexpr uint32_t CAUSE_DECIMATE_PAIRS = 13;
constexpr uint32_t CAUSE_DECIMATE_BINS = 14;
constexpr uint32_t FLAG_TWO_TRAILERS = 1u << 6;

// S tables on the control slave
inline uint32_t sensors_addr(int fiber) { return MTH_SENSORS(fiber); }
inline uint32_t bitmap_addr(int fiber, uint32_t word) { return MTH_BITMAP(fiber, word); }
inline uint32_t sensor_addr(int fiber, uint32_t sensor) { return MTH_SENSOR(fiber, sensor); }
inline uint32_t sensor_entry(uint32_t first, uint32_t second) { return first | second << 16; }

// bursts of one frame as they reach memory, by slot offset
struct BurstRun {
  uint64_t slot_addr = 0;
  uint32_t pair = 0;
  uint32_t bursts = 0;
  uint32_t expected = 0;
  uint64_t first_cycle = 0;
};

// S: the top-level host, and every frame followed burst by burst at memory
class Env : public TopEnv {
 public:
  Env(VerilatedContext *context, uint64_t seed)
      : TopEnv(context, seed, Layout::S, CLOCKS_PER_SECOND) {
    watchdog = 6000000;
  }

  std::vector<BurstRun> burst_runs;  // finished or cut-off frames at memory
  uint64_t burst_order_errors = 0;

  // largest magnitude on the aux lane (fiber 7's) since reset
  int aux_largest = 0;

 protected:
  void released() override {
    runs_.clear();
    aux_largest = 0;
  }

  void monitor(bool in_reset) override {
    if (in_reset) return;
    const int bit = 14 * 8;
    uint32_t raw = top->i_lane[bit / 32] >> (bit % 32) & 0x3FFF;
    int sample = int(sign_extend(raw, 14));
    aux_largest = std::max(aux_largest, std::abs(sample));
  }

  // A frame's bursts go to its slot at offsets 0, 256, 512 and on, in order.
  // A burst at offset 0 starts a frame, and its first beat names the pair.
  // A frame cut off by a mid-frame drop simply stops.
  void watch_burst(const MemBurst &burst) override {
    TopEnv::watch_burst(burst);
    if (ring_slots == 0) return;
    uint64_t offset = (burst.addr - ring_base) % slot_bytes();
    if (offset == 0) {
      BurstRun run;
      run.slot_addr = burst.addr;
      run.pair = uint32_t(burst.data[0]);
      uint32_t outputs = uint32_t(burst.data[0] >> 32) & 0xFFFF;
      uint32_t trailers = (burst.data[0] >> 48) & FLAG_TWO_TRAILERS ? 2 : 1;
      run.expected = (32 + 4 * outputs + 4 * trailers + 255) / 256;
      run.bursts = 1;
      run.first_cycle = cycle;
      runs_.push_back(run);
      burst_runs.push_back(run);
      return;
    }
    bool good = !runs_.empty() && runs_.back().slot_addr + offset == burst.addr &&
                offset == 256ull * runs_.back().bursts && runs_.back().bursts < runs_.back().expected;
    if (!good) burst_order_errors++;
    check(good, "burst 0x%llx (offset %llu) does not continue the frame in progress",
          (unsigned long long)burst.addr, (unsigned long long)offset);
    if (good) {
      runs_.back().bursts++;
      burst_runs.back().bursts++;
    }
  }

 private:
  std::vector<BurstRun> runs_;
};
