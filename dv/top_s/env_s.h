#pragma once

#include <cstdint>
#include <cstdlib>
#include <vector>

#include "mth_model_events.h"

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
constexpr uint32_t RELEASE_VERSION = 0x00000105;
constexpr uint32_t CAUSE_DECIMATE_PAIRS = 13;
constexpr uint32_t CAUSE_DECIMATE_BINS = 14;
constexpr uint32_t FLAG_TWO_TRAILERS = 1u << 6;

// event ring registers, the EVENT bank word and the thresholds
constexpr uint32_t EVENT_BASE_LO = 0x0068;
constexpr uint32_t EVENT_BASE_HI = 0x006C;
constexpr uint32_t EVENT_RECORDS = 0x0070;
constexpr uint32_t EVENT_PRODUCER = 0x0074;
constexpr uint32_t EVENT_CONSUMER = 0x0078;
constexpr uint32_t CAUSE_EVENT_LIMIT = 15;

inline uint32_t threshold_addr(int fiber, uint32_t zone) { return 0x0400 + 256u * fiber + 4 * zone; }

// one record as the host read it from the event ring
struct EventSeen {
  uint64_t beat = 0;
  uint32_t index = 0;  // ring index, 0 to 2R - 1
  uint64_t seen_cycle = 0;
};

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

  // event ring as the host set it up; records 0 while it is not in use
  uint64_t event_base = 0;
  uint32_t event_records = 0;
  uint32_t event_consumer = 0;
  uint32_t event_seen = 0;
  bool release_events = true;
  std::vector<MemBurst> event_bursts;  // in address order at memory
  std::vector<EventSeen> events_seen;  // in ring order, as published
  uint64_t event_polls = 0;

  void event_setup(uint64_t base, uint32_t records) {
    write_ok(EVENT_BASE_LO, uint32_t(base));
    write_ok(EVENT_BASE_HI, uint32_t(base >> 32));
    write_ok(EVENT_RECORDS, records);
    write_ok(EVENT_CONSUMER, 0);
    event_base = base;
    event_records = records;
    event_consumer = 0;
    event_seen = 0;
    mem.set_event_ring(base, 8ull * records);
  }

  void write_thresholds(const mth_events::Thresholds &table, uint32_t fiber_mask) {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!(fiber_mask >> fiber & 1)) continue;
      for (uint32_t zone = 0; zone < mth_events::ZONES; zone++)
        write_ok(threshold_addr(fiber, zone), table.value[fiber][zone]);
    }
  }

  // host side of the event ring: read P, take the new records, release them
  void poll_events() {
    uint32_t producer = read(EVENT_PRODUCER);
    uint32_t wrap = 2 * event_records;
    event_polls++;
    check(producer < wrap, "EVENT_PRODUCER %u out of range", producer);
    uint32_t fresh = (producer + wrap - event_seen) % wrap;
    uint32_t held = (producer + wrap - event_consumer) % wrap;
    check(held <= event_records, "event ring holds %u records in %u (P %u C %u)", held, event_records, producer,
          event_consumer);
    for (uint32_t step = 0; step < fresh && held <= event_records; step++) {
      uint32_t index = (event_seen + step) % wrap;
      events_seen.push_back({mem.read64(event_base + 8ull * (index % event_records)), index, cycle});
    }
    event_seen = producer;
    if (release_events && held) {
      event_consumer = producer;
      write_ok(EVENT_CONSUMER, event_consumer);
    }
  }

  void poll_ring() {
    TopEnv::poll_ring();
    if (event_records) poll_events();
  }
  void run_polling(uint64_t clocks) { run_polling_until(cycle + clocks); }
  void run_polling_until(uint64_t target) {
    while (cycle + 40 < target) poll_ring();
    run_until(target);
  }

  // largest magnitude on the aux lane (fiber 7's) since reset
  int aux_largest = 0;

 protected:
  void released() override {
    runs_.clear();
    aux_largest = 0;
    event_records = 0;
    event_base = 0;
    mem.set_event_ring(0, 0);
  }

  // the producer returns to 0 when ENABLE rises, so the host takes C back first
  void origin_cleared() override {
    if (!event_records) return;
    write_ok(EVENT_CONSUMER, 0);
    event_consumer = 0;
    event_seen = 0;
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
    if (burst.event) {
      event_bursts.push_back(burst);
      return;
    }
    check(!event_records || burst.addr + 256 <= event_base || burst.addr >= event_base + 8ull * event_records,
          "frame burst 0x%llx in the event ring", (unsigned long long)burst.addr);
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
