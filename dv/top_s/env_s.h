#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_top.h"
#include "axi_lite_host.h"
#include "axi_mem_slave.h"
#include "mth_regs.h"
#include "optics_s.h"
#include "sim_check.h"
#include "verilated.h"

// build parameters, as in test.mk
constexpr uint32_t CLOCKS_PER_SECOND = 200000;
constexpr uint32_t MAX_BINS = 1024;
constexpr uint32_t MAX_CODE_LOG2 = 9;
constexpr uint32_t REFERENCE_PERIOD = 48;

constexpr uint32_t REFLECTOR_MAX = 512;
constexpr uint32_t SENSOR_MAX = 256;
constexpr uint32_t WALK_CLOCKS = 4224;
constexpr uint32_t INVALID_WORD = 0x01000000;
constexpr uint32_t BITMAP_WORDS = MAX_BINS / 32;
constexpr uint32_t FLAG_OVER_MARKS = 1u << 5;
constexpr uint32_t CAUSE_WALK = 10;

// S tables on the control slave
inline uint32_t sensors_addr(int fiber) { return 0x0300 + 4 * fiber; }
inline uint32_t bitmap_addr(int fiber, uint32_t word) { return 0x4000 + 512 * fiber + 4 * word; }
inline uint32_t sensor_addr(int fiber, uint32_t sensor) {
  return 0x8000 + 1024 * fiber + 4 * sensor;
}
inline uint32_t sensor_entry(uint32_t first, uint32_t second) { return first | second << 16; }

enum Event {
  EV_FRAME = MTH_EV_FRAME,
  EV_REF_FAULT = MTH_EV_REF_FAULT,
  EV_LOST_LOCK = MTH_EV_LOST_LOCK,
  EV_LAUNCH_SKIP = MTH_EV_LAUNCH_SKIP,
  EV_MISSING = MTH_EV_MISSING,
  EV_CLIPPED = MTH_EV_CLIPPED,
  EV_JUMP = MTH_EV_JUMP,
  EV_UNLOCKED = MTH_EV_UNLOCKED,
  EV_B_WITHOUT_A = MTH_EV_B_WITHOUT_A,
  EV_A_WITHOUT_B = MTH_EV_A_WITHOUT_B,
  EV_RING_FULL = MTH_EV_RING_FULL,
  EV_OVERFLOW = MTH_EV_OVERFLOW,
  EV_WRITE_ERROR = MTH_EV_WRITE_ERROR,
  EV_COUNT = MTH_EV_COUNT
};

// PPS and 10 MHz sources
struct TimingSources {
  uint64_t pps_first = 3000;
  uint64_t pps_period = CLOCKS_PER_SECOND;
  uint64_t pps_width = 20;
  std::map<uint64_t, int64_t> pps_shift;  // pulse index to clocks late
  std::vector<uint64_t> pps_edges;
  uint64_t tick_phase = 7;

  uint64_t pps_edge(uint64_t index) const {
    auto shift = pps_shift.find(index);
    return pps_first + index * pps_period + (shift == pps_shift.end() ? 0 : shift->second);
  }

  uint64_t next_pps_index(uint64_t cycle) const {
    if (cycle <= pps_first) return 0;
    return (cycle - pps_first + pps_period - 1) / pps_period;
  }

  bool pps_level(uint64_t cycle) const {
    if (cycle + 4 < pps_first) return false;
    uint64_t base = (cycle + 4 - pps_first) / pps_period;
    for (uint64_t index = base > 0 ? base - 1 : 0; index <= base + 1; index++) {
      uint64_t edge = pps_edge(index);
      if (cycle >= edge && cycle < edge + pps_width) return true;
    }
    return false;
  }

  bool tick_level(uint64_t cycle) const {
    if (cycle < tick_phase) return false;
    return (cycle - tick_phase) % REFERENCE_PERIOD < REFERENCE_PERIOD / 2;
  }
};

struct Launch {
  uint64_t cycle = 0;
  uint64_t clocks = 0;
  std::vector<uint8_t> bits;
  bool finished = false;
};

struct Frame {
  uint64_t seen_cycle = 0;
  uint32_t slot = 0;
  uint32_t pair = 0;
  uint32_t outputs = 0;
  uint32_t flags = 0;
  uint32_t ticks = 0;
  uint32_t seconds = 0;
  int32_t freq = 0;
  uint32_t held_delay = 0;
  uint32_t epoch = 0;
  uint32_t layout_epoch = 0;
  uint32_t phase_a = 0;
  uint32_t phase_b = 0;
  int32_t phasor_re = 0;
  int32_t phasor_im = 0;
  std::vector<uint32_t> body;
};

// bursts of one frame as they reach memory, by slot offset
struct BurstRun {
  uint64_t slot_addr = 0;
  uint32_t pair = 0;
  uint32_t bursts = 0;
  uint32_t expected = 0;
  uint64_t first_cycle = 0;
};

inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return int64_t(value ^ sign) - int64_t(sign);
}

class Env {
 public:
  Env(VerilatedContext *context, uint64_t seed)
      : seed(seed),
        context_(context),
        top(new Vmth_top(context, "top")),
        host(top.get(), [this] { tick(); }),
        mem(top.get(), seed * 7 + 1),
        optics(seed * 13 + 5) {
    top->i_rst_n = 0;
    top->i_clk = 0;
    top->i_pps = 0;
    top->i_ref_tick = 0;
    for (int word = 0; word < 4; word++) top->i_lane[word] = 0;
    mem.on_burst = [this](const MemBurst &burst) { watch_burst(burst); };
  }

  ~Env() { top->final(); }

  void tick() {
    sim_errors().cycle = cycle;
    top->i_clk = 0;
    top->eval();

    bool reset_release = !rst_low_ && rst_low_previous_;
    bool quiet = rst_low_ || reset_release;
    if (quiet) {
      check(!top->o_code_bit && !top->o_ao_gate && !top->o_irq,
            "reset: code_bit %d ao_gate %d irq %d", top->o_code_bit, top->o_ao_gate, top->o_irq);
    }
    host.sample(quiet);
    mem.sample(quiet, cycle);
    monitor_launch();
    if (!top->o_ao_gate) check(!top->o_code_bit, "code bit high with the gate low");
    if (on_clock) on_clock();

    top->i_clk = 1;
    top->eval();
    check(!context_->gotError(), "simulator reported an error (assertion)");
    if (context_->gotError() || context_->gotFinish()) abort_run("assertion or $finish");
    cycle++;
    check(cycle < watchdog, "watchdog: %llu clocks", (unsigned long long)watchdog);
    if (cycle >= watchdog) abort_run("watchdog");

    rst_low_previous_ = rst_low_;
    if (rst_low_) {
      host.reset();
      mem.reset();
    } else {
      host.drive();
      mem.drive(cycle);
    }
    top->i_pps = sources.pps_level(cycle);
    top->i_ref_tick = sources.tick_level(cycle);
    bool pps = top->i_pps;
    if (pps && !pps_previous_) sources.pps_edges.push_back(cycle);
    pps_previous_ = pps;
    drive_lanes();
  }

  void run(uint64_t clocks) {
    for (uint64_t index = 0; index < clocks; index++) tick();
  }

  void run_until(uint64_t target) {
    while (cycle < target) tick();
  }

  // reset held for some clocks; the interconnect and memory reset with it
  void reset(uint64_t clocks = 8) {
    rst_low_ = true;
    top->i_rst_n = 0;
    host.reset();
    mem.reset();
    run(clocks);
    rst_low_ = false;
    top->i_rst_n = 1;
    release_cycle = cycle;
    launch_active_ = false;
    runs_.clear();
    run(1);
  }

  uint32_t read(uint32_t addr) { return host.read(addr); }
  uint32_t write(uint32_t addr, uint32_t data) { return host.write(addr, data); }
  void write_ok(uint32_t addr, uint32_t data) {
    uint32_t resp = host.write(addr, data);
    check(resp == AXI_OKAY, "write 0x%04x = 0x%08x answered %u", addr, data, resp);
  }
  uint32_t count(int event) { return read(MTH_COUNT(event)); }
  std::vector<uint32_t> counts() {
    std::vector<uint32_t> values;
    for (int event = 0; event < EV_COUNT; event++) values.push_back(count(event));
    return values;
  }
  void print_counts(const char *label) {
    std::vector<uint32_t> values = counts();
    std::string line;
    for (int event = 0; event < EV_COUNT; event++)
      line += " " + std::to_string(event) + ":" + std::to_string(values[event]);
    note("%s counters%s", label, line.c_str());
  }

  void stage(uint32_t offset, uint32_t value) { write_ok(MTH_STAGING + offset, value); }

  // commit and wait until PENDING reads 0; false when refused
  bool commit(uint64_t limit = 400000) {
    write_ok(MTH_COMMIT, 1);
    uint64_t start = cycle;
    for (;;) {
      uint32_t value = read(MTH_COMMIT);
      commit_value = value;
      if (value & MTH_COMMIT_ERROR) return false;
      if (!(value & MTH_COMMIT_PENDING)) return true;
      if (cycle - start > limit) {
        check(false, "commit still pending after %llu clocks", (unsigned long long)limit);
        return false;
      }
    }
  }

  // ENABLE written shortly before a PPS edge; C goes back to 0 first
  uint64_t enable_at_next_pps() {
    uint64_t index = sources.next_pps_index(cycle + 200);
    uint64_t edge = sources.pps_edge(index);
    run_until(edge - 300);
    consumer = 0;
    producer_seen = 0;
    write_ok(MTH_RING_CONSUMER, 0);
    first_frame_of_origin = frames.size();
    run_until(edge - 100);
    write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE);
    check(cycle < edge - 10, "enable write too close to the PPS edge");
    uint32_t producer = read(MTH_RING_PRODUCER);
    check(producer == 0, "RING_PRODUCER %u after ENABLE rose", producer);
    run_until(edge + 1);
    origin = edge;
    return edge;
  }

  void ring_setup(uint64_t base, uint32_t slots, uint32_t pages) {
    ring_base = base;
    ring_slots = slots;
    ring_pages = pages;
    write_ok(MTH_RING_BASE_LO, uint32_t(base));
    write_ok(MTH_RING_BASE_HI, uint32_t(base >> 32));
    write_ok(MTH_RING_SLOTS, slots);
    write_ok(MTH_RING_SLOT_PAGES, pages);
    consumer = 0;
    producer_seen = 0;
  }

  uint64_t slot_address(uint32_t slot) const {
    return ring_base + uint64_t(slot) * ring_pages * 4096ull;
  }

  Frame read_frame(uint32_t slot) {
    Frame frame;
    frame.slot = slot;
    frame.seen_cycle = cycle;
    uint64_t base = slot_address(slot);
    uint64_t beat0 = mem.read64(base), beat1 = mem.read64(base + 8);
    uint64_t beat2 = mem.read64(base + 16), beat3 = mem.read64(base + 24);
    frame.pair = uint32_t(beat0);
    frame.outputs = uint32_t(beat0 >> 32) & 0xFFFF;
    frame.flags = uint32_t(beat0 >> 48);
    frame.ticks = uint32_t(beat1);
    frame.seconds = uint32_t(beat1 >> 32);
    frame.freq = int32_t(uint32_t(beat2));
    frame.held_delay = uint32_t(beat2 >> 32) & 0xFFFF;
    frame.epoch = uint32_t(beat2 >> 48) & 0xFF;
    frame.layout_epoch = uint32_t(beat2 >> 56);
    frame.phase_a = uint32_t(beat3) & 0xFFFF;
    frame.phase_b = uint32_t(beat3 >> 16) & 0xFFFF;
    frame.phasor_re = int32_t(sign_extend(beat3 >> 32, 16));
    frame.phasor_im = int32_t(sign_extend(beat3 >> 48, 16));
    uint64_t bytes = 32 + 4ull * frame.outputs;
    uint64_t padded = (bytes + 255) / 256 * 256;
    check(padded <= uint64_t(ring_pages) * 4096, "frame of %u outputs larger than its slot",
          frame.outputs);
    padded = std::min<uint64_t>(padded, uint64_t(ring_pages) * 4096);
    for (uint64_t offset = 32; offset < padded; offset += 4) {
      uint32_t word = mem.read32(base + offset);
      if (offset < bytes)
        frame.body.push_back(word);
      else
        check(word == 0, "frame pair %u: padding word at byte %llu is 0x%08x", frame.pair,
              (unsigned long long)offset, word);
    }
    return frame;
  }

  // host side of the ring: read P, take new frames, release them
  void poll_ring() {
    uint32_t producer = read(MTH_RING_PRODUCER);
    uint32_t wrap = 2 * ring_slots;
    check(producer < wrap, "producer %u out of range", producer);
    uint32_t fresh = (producer + wrap - producer_seen) % wrap;
    uint32_t held = (producer + wrap - consumer) % wrap;
    check(held <= ring_slots, "ring holds %u frames in %u slots (P %u C %u)", held, ring_slots,
          producer, consumer);
    for (uint32_t index = 0; index < fresh && held <= ring_slots; index++) {
      Frame frame = read_frame((producer_seen + index) % ring_slots);
      if (frames.size() > first_frame_of_origin)
        check(frame.pair > frames.back().pair, "frame order: pair %u after %u", frame.pair,
              frames.back().pair);
      if (on_frame) on_frame(frame);
      frames.push_back(frame);
    }
    producer_seen = producer;
    if (release_frames) release((producer + wrap - consumer) % wrap);
  }

  void release(uint32_t count_frames) {
    if (count_frames == 0) return;
    consumer = (consumer + count_frames) % (2 * ring_slots);
    write_ok(MTH_RING_CONSUMER, consumer);
  }

  void run_polling(uint64_t clocks) { run_polling_until(cycle + clocks); }

  void run_polling_until(uint64_t target) {
    while (cycle + 40 < target) poll_ring();
    run_until(target);
  }

  uint64_t grid_point(uint64_t k) const { return origin + grid_offset + k * grid_period; }

  // grid index of a launch, -1 when it is off the grid
  int64_t grid_index(uint64_t launch_cycle) const {
    uint64_t first = origin + grid_offset + launch_delay;
    if (launch_cycle < first || grid_period == 0) return -1;
    uint64_t distance = launch_cycle - first;
    if (distance % grid_period) return -1;
    return int64_t(distance / grid_period);
  }

  uint64_t seed;
  VerilatedContext *context_;
  std::unique_ptr<Vmth_top> top;
  AxiLiteHost<Vmth_top> host;
  AxiMemSlave<Vmth_top> mem;
  FiberOptics optics;
  TimingSources sources;

  uint64_t cycle = 0;
  uint32_t commit_value = 0;
  uint64_t watchdog = 6000000;
  uint64_t release_cycle = 0;
  uint64_t origin = 0;
  uint64_t grid_period = 0;
  uint64_t grid_offset = 0;
  uint64_t launch_delay = 8;

  uint64_t ring_base = 0;
  uint32_t ring_slots = 0;
  uint32_t ring_pages = 1;
  uint32_t consumer = 0;
  uint32_t producer_seen = 0;
  bool release_frames = true;
  std::vector<Frame> frames;
  size_t first_frame_of_origin = 0;
  std::function<void(const Frame &)> on_frame;
  std::function<void()> on_clock;

  std::vector<Launch> launches;
  std::vector<BurstRun> burst_runs;  // finished or cut-off frames at memory
  uint64_t burst_order_errors = 0;

  // converter samples of every clock since reset release, lane 0 to 8
  std::vector<std::array<int16_t, 9>> samples;
  bool record_samples = false;

 private:
  [[noreturn]] void abort_run(const char *why) {
    std::printf("FAIL: run stopped (%s) after %llu errors\n", why,
                (unsigned long long)sim_errors().count);
    top->final();
    std::fflush(stdout);
    std::exit(1);
  }

  void drive_lanes() {
    int16_t lanes[9];
    optics.sample(cycle, lanes);
    for (int word = 0; word < 4; word++) top->i_lane[word] = 0;
    for (int lane = 0; lane < 9; lane++) {
      uint32_t value = uint32_t(lanes[lane]) & 0x3FFF;
      int bit = 14 * lane;
      top->i_lane[bit / 32] |= value << (bit % 32);
      if (bit % 32 > 32 - 14) top->i_lane[bit / 32 + 1] |= value >> (32 - bit % 32);
    }
    if (record_samples) {
      std::array<int16_t, 9> row;
      for (int lane = 0; lane < 9; lane++) row[lane] = lanes[lane];
      if (samples.size() < cycle) samples.resize(cycle);
      samples.resize(cycle);
      samples.push_back(row);
    }
  }

  void monitor_launch() {
    bool gate = top->o_ao_gate;
    bool bit = top->o_code_bit;
    optics.emit(cycle, bit, gate);
    if (gate && !launch_active_) {
      Launch launch;
      launch.cycle = cycle;
      launches.push_back(launch);
      launch_active_ = true;
    }
    if (launch_active_) {
      if (gate) {
        launches.back().clocks++;
        launches.back().bits.push_back(bit);
      } else {
        launches.back().finished = true;
        launch_active_ = false;
      }
    }
  }

  // A frame's bursts go to its slot at offsets 0, 256, 512 and on, in order.
  // A burst at offset 0 starts a frame, and its first beat names the pair.
  // A frame cut off by a mid-frame drop simply stops.
  void watch_burst(const MemBurst &burst) {
    if (ring_slots == 0) return;
    uint64_t slot_bytes = uint64_t(ring_pages) * 4096;
    check(burst.addr >= ring_base && burst.addr < ring_base + slot_bytes * ring_slots,
          "burst 0x%llx outside the ring", (unsigned long long)burst.addr);
    uint32_t slot = uint32_t((burst.addr - ring_base) / slot_bytes);
    uint64_t offset = (burst.addr - ring_base) % slot_bytes;

    // no published slot the host still holds may be written
    uint32_t wrap = 2 * ring_slots;
    uint32_t held = (producer_seen + wrap - consumer) % wrap;
    for (uint32_t index = 0; index < held; index++)
      check(slot != (consumer + index) % ring_slots,
            "burst 0x%llx overwrites slot %u, published and not released (P %u C %u)",
            (unsigned long long)burst.addr, slot, producer_seen, consumer);

    if (offset == 0) {
      BurstRun run;
      run.slot_addr = burst.addr;
      run.pair = uint32_t(burst.data[0]);
      uint32_t outputs = uint32_t(burst.data[0] >> 32) & 0xFFFF;
      run.expected = (32 + 4 * outputs + 255) / 256;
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

  std::vector<BurstRun> runs_;
  bool rst_low_ = true;
  bool rst_low_previous_ = false;
  bool pps_previous_ = false;
  bool launch_active_ = false;
};
