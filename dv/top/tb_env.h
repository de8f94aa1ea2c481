#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_top.h"
#include "Vmth_top___024root.h"
#include "axi_lite_host.h"
#include "axi_mem_slave.h"
#include "golay.h"
#include "optics.h"
#include "sim_check.h"
#include "mth_regs.h"
#include "verilated.h"

// register map from the register header
namespace reg {
constexpr uint32_t ID = MTH_ID;
constexpr uint32_t CAPS = MTH_CAPS;
constexpr uint32_t CONTROL = MTH_CONTROL;
constexpr uint32_t COMMIT = MTH_COMMIT;
constexpr uint32_t STATUS = MTH_STATUS;
constexpr uint32_t IRQ_STATUS = MTH_IRQ_STATUS;
constexpr uint32_t IRQ_ENABLE = MTH_IRQ_ENABLE;
constexpr uint32_t TIME_SECONDS_SET = MTH_TIME_SECONDS_SET;
constexpr uint32_t TIME_TICKS = MTH_TIME_TICKS;
constexpr uint32_t TIME_SECONDS = MTH_TIME_SECONDS;
constexpr uint32_t LOOP_FREQ = MTH_LOOP_FREQ;
constexpr uint32_t LOOP_DELAY = MTH_LOOP_DELAY;
constexpr uint32_t GRID_PERIOD = MTH_GRID_PERIOD;
constexpr uint32_t GRID_OFFSET = MTH_GRID_OFFSET;
constexpr uint32_t GRID_LAUNCH_DELAY = MTH_GRID_LAUNCH_DELAY;
constexpr uint32_t RING_BASE_LO = MTH_RING_BASE_LO;
constexpr uint32_t RING_BASE_HI = MTH_RING_BASE_HI;
constexpr uint32_t RING_SLOTS = MTH_RING_SLOTS;
constexpr uint32_t RING_SLOT_PAGES = MTH_RING_SLOT_PAGES;
constexpr uint32_t RING_PRODUCER = MTH_RING_PRODUCER;
constexpr uint32_t RING_CONSUMER = MTH_RING_CONSUMER;
constexpr uint32_t STAGING = MTH_STAGING;
constexpr uint32_t ACTIVE = MTH_ACTIVE;
constexpr uint32_t EPOCH = MTH_EPOCH;
constexpr uint32_t COUNT = MTH_COUNT(0);

// bank offsets
constexpr uint32_t CODE = MTH_BANK_CODE;
constexpr uint32_t BINS = MTH_BANK_BINS;
constexpr uint32_t BIN_OFFSET = MTH_BANK_BIN_OFFSET;
constexpr uint32_t ROUND_TRIP = MTH_BANK_ROUND_TRIP;
constexpr uint32_t GUARD = MTH_BANK_GUARD;
constexpr uint32_t GAUGE = MTH_BANK_GAUGE;
constexpr uint32_t FIBERS = MTH_BANK_FIBERS;
constexpr uint32_t FADE = MTH_BANK_FADE;
constexpr uint32_t UNWRAP = MTH_BANK_UNWRAP;
constexpr uint32_t MOD_DELAY = MTH_BANK_MOD_DELAY;
constexpr uint32_t SEARCH = MTH_BANK_SEARCH;
constexpr uint32_t BURST_ENERGY = MTH_BANK_BURST_ENERGY;
constexpr uint32_t BURST_PEAK = MTH_BANK_BURST_PEAK;
constexpr uint32_t CLIP = MTH_BANK_CLIP;
constexpr uint32_t LOOP = MTH_BANK_LOOP;
constexpr uint32_t BANK_WORDS = MTH_BANK_WORDS;

constexpr uint32_t STATUS_RUNNING = MTH_STATUS_RUNNING;
constexpr uint32_t STATUS_LOST_LOCK = MTH_STATUS_LOST_LOCK;
constexpr uint32_t STATUS_REF_FAULT = MTH_STATUS_REF_FAULT;
constexpr uint32_t STATUS_TIMING_LOCKED = MTH_STATUS_TIMING_LOCKED;
constexpr uint32_t STATUS_DMA_IDLE = MTH_STATUS_DMA_IDLE;
}  // namespace reg

enum Event {
  EV_FRAME = 0,
  EV_REF_FAULT = 1,
  EV_LOST_LOCK = 2,
  EV_LAUNCH_SKIP = 3,
  EV_MISSING = 4,
  EV_CLIPPED = 5,
  EV_JUMP = 6,
  EV_UNLOCKED = 7,
  EV_B_WITHOUT_A = 8,
  EV_A_WITHOUT_B = 9,
  EV_RING_FULL = 10,
  EV_OVERFLOW = 11,
  EV_WRITE_ERROR = 12,
  EV_COUNT = 13
};

// build parameters, as in test.mk
constexpr uint32_t CLOCKS_PER_SECOND = 200000;
constexpr uint32_t MAX_BINS = 512;
constexpr uint32_t MAX_CODE_LOG2 = 9;
constexpr uint32_t REFERENCE_PERIOD = 48;

// PPS and 10 MHz sources, each with its own faults
struct TimingSources {
  uint64_t pps_first = 3000;
  uint64_t pps_period = CLOCKS_PER_SECOND;
  uint64_t pps_width = 20;
  std::map<uint64_t, int64_t> pps_shift;  // pulse index to clocks late
  std::map<uint64_t, bool> pps_missing;
  std::vector<uint64_t> pps_edges;

  uint64_t tick_phase = 7;
  std::map<uint64_t, int64_t> tick_shift;  // edge index to clocks late
  std::map<uint64_t, bool> tick_missing;

  uint64_t tick_edge(uint64_t index) const {
    auto shift = tick_shift.find(index);
    return tick_phase + index * REFERENCE_PERIOD + (shift == tick_shift.end() ? 0 : shift->second);
  }

  uint64_t pps_edge(uint64_t index) const {
    auto shift = pps_shift.find(index);
    return pps_first + index * pps_period + (shift == pps_shift.end() ? 0 : shift->second);
  }

  // first nominal pulse index whose edge is at or after cycle
  uint64_t next_pps_index(uint64_t cycle) const {
    if (cycle <= pps_first) return 0;
    return (cycle - pps_first + pps_period - 1) / pps_period;
  }

  bool pps_level(uint64_t cycle) const {
    if (cycle + 4 < pps_first) return false;
    uint64_t base = (cycle + 4 - pps_first) / pps_period;
    for (uint64_t index = base > 0 ? base - 1 : 0; index <= base + 1; index++) {
      if (pps_missing.count(index)) continue;
      uint64_t edge = pps_edge(index);
      if (cycle >= edge && cycle < edge + pps_width) return true;
    }
    return false;
  }

  bool tick_level(uint64_t cycle) const {
    if (cycle < tick_phase) return false;
    uint64_t index = (cycle - tick_phase) / REFERENCE_PERIOD;
    for (uint64_t edge_index = index > 0 ? index - 1 : 0; edge_index <= index + 1; edge_index++) {
      if (tick_missing.count(edge_index)) continue;
      uint64_t edge = tick_edge(edge_index);
      if (cycle >= edge && cycle < edge + REFERENCE_PERIOD / 2) return true;
    }
    return false;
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
  std::array<uint64_t, 4> header_beats{};
};

template <size_t WORDS>
uint64_t wide_bits(const VlWide<WORDS> &wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned index = lsb + bit;
    if (index / 32 < WORDS && (wide[index / 32] >> (index % 32) & 1)) value |= 1ull << bit;
  }
  return value;
}

// one lane bin at the mth_pair output, seen on the top-level wires
struct BinSample {
  uint64_t cycle;
  uint32_t lane;
  int64_t re;
  int64_t im;
  bool first;
  bool last;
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
  }

  ~Env() { top->final(); }

  // one clock: inputs of this clock are set, the low phase settles, the
  // monitors look at the handshakes, then the rising edge
  void tick() {
    sim_errors().cycle = cycle;
    top->i_clk = 0;
    top->eval();

    // the ports are quiet in every clock with i_rst_n low, the first included,
    // and in the clock in which it returns high
    bool reset_release = !rst_low_ && rst_low_previous_;
    bool quiet = rst_low_ || reset_release;
    if (quiet) {
      check(!top->o_code_bit && !top->o_ao_gate && !top->o_irq,
            "reset: code_bit %d ao_gate %d irq %d", top->o_code_bit, top->o_ao_gate, top->o_irq);
    }
    host.sample(quiet);
    mem.sample(quiet, cycle);
    monitor_launch();
    // internal streams carry nothing defined until reset has been applied
    if (!rst_low_) {
      monitor_bins();
      monitor_dma_input();
    }
    if (!top->o_ao_gate) check(!top->o_code_bit, "code bit high with the gate low");
    if (on_clock) on_clock();

    top->i_clk = 1;
    top->eval();
    check(!context_->gotError(), "simulator reported an error (assertion)");
    if (context_->gotError() || context_->gotFinish()) abort_run("assertion or $finish");
    cycle++;
    check(cycle < watchdog, "watchdog: %llu clocks", (unsigned long long)watchdog);
    if (cycle >= watchdog) abort_run("watchdog");

    // inputs of the next clock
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
    seconds_set_clock = UINT64_MAX;
    launch_active_ = false;
    dma_headers_.clear();
    dma_words.clear();
    dma_header_fields.clear();
    run(1);
  }

  // register helpers
  uint32_t read(uint32_t addr) { return host.read(addr); }
  uint32_t write(uint32_t addr, uint32_t data) { return host.write(addr, data); }
  void write_ok(uint32_t addr, uint32_t data) {
    uint32_t resp = host.write(addr, data);
    check(resp == AXI_OKAY, "write 0x%04x = 0x%08x answered %u", addr, data, resp);
  }
  uint32_t count(int event) { return read(reg::COUNT + 4 * event); }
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

  void print_loops(const char *label) {
    uint32_t status = read(reg::STATUS);
    uint32_t freq = read(reg::LOOP_FREQ);
    uint32_t delay = read(reg::LOOP_DELAY);
    note("%s: STATUS 0x%02x, LOOP_FREQ %d, LOOP_DELAY %u", label, status,
         int32_t(sign_extend(freq, 24)), delay);
  }

  void stage(uint32_t offset, uint32_t value) { write_ok(reg::STAGING + offset, value); }

  // commit and wait until PENDING reads 0; false when refused
  bool commit(uint64_t limit = 200000) {
    write_ok(reg::COMMIT, 1);
    uint64_t start = cycle;
    for (;;) {
      uint32_t value = read(reg::COMMIT);
      if (value & 2) return false;
      if (!(value & 1)) return true;
      if (cycle - start > limit) {
        check(false, "commit still pending after %llu clocks", (unsigned long long)limit);
        return false;
      }
    }
  }

  // origin: enable just before a PPS edge far enough from the write. The ring
  // position restarts when ENABLE rises, so the host takes C back to 0 first,
  // and pair numbers restart at the origin.
  uint64_t enable_at_next_pps() {
    uint64_t index = sources.next_pps_index(cycle + 200);
    while (sources.pps_missing.count(index)) index++;
    uint64_t edge = sources.pps_edge(index);
    run_until(edge - 300);
    if (ring_slots) {
      consumer = 0;
      producer_seen = 0;
      write_ok(reg::RING_CONSUMER, 0);
    }
    first_frame_of_origin = frames.size();
    dma_headers_.clear();
    dma_words.clear();
    dma_header_fields.clear();
    run_until(edge - 100);
    uint32_t producer_before = read(reg::RING_PRODUCER);
    expect_first_slot = ring_slots != 0;
    write_ok(reg::CONTROL, 1);
    check(cycle < edge - 10, "enable write too close to the PPS edge");
    uint64_t written = cycle;
    uint32_t producer_after = read(reg::RING_PRODUCER);
    check(producer_after == 0, "RING_PRODUCER %u after ENABLE rose (%u before)", producer_after,
          producer_before);
    if (producer_before != 0) enables_from_nonzero++;
    run_until(edge + 1);
    auto seen = std::lower_bound(sources.pps_edges.begin(), sources.pps_edges.end(), written);
    check(seen != sources.pps_edges.end() && *seen == edge, "no PPS edge driven at %llu",
          (unsigned long long)edge);
    origin = edge;
    epoch_expected = read(reg::EPOCH);
    return edge;
  }

  // ring set-up, ring registers need ENABLE 0 and the DMA idle
  void ring_setup(uint64_t base, uint32_t slots, uint32_t pages) {
    ring_base = base;
    ring_slots = slots;
    ring_pages = pages;
    write_ok(reg::RING_BASE_LO, uint32_t(base));
    write_ok(reg::RING_BASE_HI, uint32_t(base >> 32));
    write_ok(reg::RING_SLOTS, slots);
    write_ok(reg::RING_SLOT_PAGES, pages);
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
    for (int beat = 0; beat < 4; beat++) frame.header_beats[beat] = mem.read64(base + 8 * beat);
    uint64_t beat0 = frame.header_beats[0], beat1 = frame.header_beats[1];
    uint64_t beat2 = frame.header_beats[2], beat3 = frame.header_beats[3];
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

  // host side of the ring: read P, take new frames, release per policy
  void poll_ring() {
    uint32_t producer = read(reg::RING_PRODUCER);
    uint32_t wrap = 2 * ring_slots;
    check(producer < wrap, "producer %u out of range", producer);
    uint32_t fresh = (producer + wrap - producer_seen) % wrap;
    uint32_t held = (producer + wrap - consumer) % wrap;
    check(held <= ring_slots, "ring holds %u frames in %u slots (P %u C %u)", held, ring_slots,
          producer, consumer);
    for (uint32_t index = 0; index < fresh && held <= ring_slots; index++) {
      Frame frame = read_frame((producer_seen + index) % ring_slots);
      if (frames.size() > first_frame_of_origin) {
        check(frame.pair > frames.back().pair, "frame order: pair %u after %u", frame.pair,
              frames.back().pair);
      }
      auto words = dma_words.find(frame.pair);
      check(words != dma_words.end(), "frame pair %u never entered the DMA", frame.pair);
      if (words != dma_words.end()) {
        check(words->second == frame.body,
              "frame pair %u: body differs from the DMA input (%zu words in, %zu out)",
              frame.pair, words->second.size(), frame.body.size());
        bodies_compared++;
      }
      auto fields = dma_header_fields.find(frame.pair);
      if (fields != dma_header_fields.end()) {
        const Frame &in = fields->second;
        check(in.outputs == frame.outputs && in.flags == frame.flags && in.ticks == frame.ticks &&
                  in.seconds == frame.seconds && in.freq == frame.freq &&
                  in.held_delay == frame.held_delay && in.epoch == frame.epoch &&
                  in.layout_epoch == frame.layout_epoch && in.phase_a == frame.phase_a &&
                  in.phase_b == frame.phase_b && in.phasor_re == frame.phasor_re &&
                  in.phasor_im == frame.phasor_im,
              "frame pair %u: header differs from the one given to the DMA", frame.pair);
      }
      if (on_frame) on_frame(frame);
      frames.push_back(frame);
    }
    producer_seen = producer;
    if (release_frames) release((producer + wrap - consumer) % wrap);
  }

  void release(uint32_t frames_count) {
    if (frames_count == 0) return;
    consumer = (consumer + frames_count) % (2 * ring_slots);
    write_ok(reg::RING_CONSUMER, consumer);
  }

  void run_polling(uint64_t clocks) { run_polling_until(cycle + clocks); }

  // polls stop short of the target so that it is not overshot
  void run_polling_until(uint64_t target) {
    while (cycle + 40 < target) poll_ring();
    run_until(target);
  }

  // grid point k of the current origin
  uint64_t grid_point(uint64_t k) const { return origin + grid_offset + k * grid_period; }

  // bursts must not land on a published slot the host has not released
  void guard_ring() {
    mem.on_burst = [this](const MemBurst &burst) {
      if (ring_slots == 0) return;
      if (expect_first_slot) {
        check(burst.addr == ring_base, "first burst after ENABLE rose at 0x%llx, slot 0 at 0x%llx",
              (unsigned long long)burst.addr, (unsigned long long)ring_base);
        expect_first_slot = false;
      }
      uint64_t slot_bytes = uint64_t(ring_pages) * 4096;
      check(burst.addr >= ring_base && burst.addr < ring_base + slot_bytes * ring_slots,
            "burst 0x%llx outside the ring", (unsigned long long)burst.addr);
      uint32_t slot = uint32_t((burst.addr - ring_base) / slot_bytes);
      uint32_t wrap = 2 * ring_slots;
      uint32_t held = (producer_seen + wrap - consumer) % wrap;
      for (uint32_t index = 0; index < held; index++) {
        check(slot != (consumer + index) % ring_slots,
              "burst 0x%llx overwrites slot %u, published and not released (P %u C %u)",
              (unsigned long long)burst.addr, slot, producer_seen, consumer);
      }
    };
  }

  uint64_t seed;
  VerilatedContext *context_;
  std::unique_ptr<Vmth_top> top;
  AxiLiteHost<Vmth_top> host;
  AxiMemSlave<Vmth_top> mem;
  Optics optics;
  TimingSources sources;

  uint64_t cycle = 0;
  uint64_t watchdog = 4000000;
  uint64_t release_cycle = 0;
  uint64_t origin = 0;
  uint64_t grid_period = 0;
  uint64_t grid_offset = 0;
  uint64_t launch_delay = 8;
  int64_t epoch_expected = -1;
  uint64_t seconds_set_clock = UINT64_MAX;
  uint64_t seconds_set_value = 0;

  uint64_t ring_base = 0;
  uint32_t ring_slots = 0;
  uint32_t ring_pages = 1;
  uint32_t consumer = 0;
  uint32_t producer_seen = 0;
  bool release_frames = true;
  bool expect_first_slot = false;
  unsigned enables_from_nonzero = 0;
  std::vector<Frame> frames;
  size_t first_frame_of_origin = 0;
  std::function<void(const Frame &)> on_frame;

  std::vector<Launch> launches;
  std::vector<BinSample> bins;
  std::map<uint32_t, std::pair<int32_t, uint32_t>> loops_before_a;
  unsigned loops_compared = 0;
  unsigned loops_unsettled = 0;
  std::map<uint32_t, std::vector<uint32_t>> dma_words;
  std::map<uint32_t, Frame> dma_header_fields;
  uint64_t bodies_compared = 0;
  bool record_bins = false;
  std::function<void()> on_clock;

  // converter samples of every clock, by clock
  std::vector<std::array<int16_t, SENSE_LANES + 1>> samples;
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
      if (samples.size() < cycle) samples.resize(cycle);
      std::array<int16_t, SENSE_LANES + 1> row;
      for (int lane = 0; lane <= SENSE_LANES; lane++) row[lane] = lanes[lane];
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

  void monitor_bins() {
    if (!record_bins) return;
    auto *root = top->rootp;
    if (!root->mth_top__DOT__bin_valid) return;
    BinSample sample;
    sample.cycle = cycle;
    sample.lane = root->mth_top__DOT__bin_lane;
    sample.re = sign_extend(root->mth_top__DOT__bin_i, 26);
    sample.im = sign_extend(root->mth_top__DOT__bin_q, 26);
    sample.first = root->mth_top__DOT__bin_first;
    sample.last = root->mth_top__DOT__bin_last;
    bins.push_back(sample);
  }

  // header_t from the LSB: phasor_im 16, phasor_re 16, phase_b 16, phase_a 16,
  // freq 32, held_delay 16, layout_epoch 8, epoch 8, ticks 32, seconds 32,
  // outputs 16, flags 16, pair 32
  static Frame decode_header(const VlWide<8> &wide) {
    Frame header;
    header.phasor_im = int32_t(sign_extend(wide_bits(wide, 0, 16), 16));
    header.phasor_re = int32_t(sign_extend(wide_bits(wide, 16, 16), 16));
    header.phase_b = uint32_t(wide_bits(wide, 32, 16));
    header.phase_a = uint32_t(wide_bits(wide, 48, 16));
    header.freq = int32_t(uint32_t(wide_bits(wide, 64, 32)));
    header.held_delay = uint32_t(wide_bits(wide, 96, 16));
    header.layout_epoch = uint32_t(wide_bits(wide, 112, 8));
    header.epoch = uint32_t(wide_bits(wide, 120, 8));
    header.ticks = uint32_t(wide_bits(wide, 128, 32));
    header.seconds = uint32_t(wide_bits(wide, 160, 32));
    header.outputs = uint32_t(wide_bits(wide, 192, 16));
    header.flags = uint32_t(wide_bits(wide, 208, 16));
    header.pair = uint32_t(wide_bits(wide, 224, 32));
    return header;
  }

  // frames entering mth_dma: header first, then the body words
  void monitor_dma_input() {
    auto *root = top->rootp;
    if (root->mth_top__DOT__header_valid) {
      Frame header = decode_header(root->mth_top__DOT__header);
      dma_headers_.push_back(header.pair);
      dma_header_fields[header.pair] = header;
    }
    if (!root->mth_top__DOT__word_valid) return;
    if (root->mth_top__DOT__word_first) {
      if (dma_headers_.empty()) {
        check(false, "body words without a header at the DMA input");
        dma_pair_ = UINT32_MAX;
      } else {
        dma_pair_ = dma_headers_.front();
        dma_headers_.pop_front();
      }
      dma_words[dma_pair_].clear();
    }
    dma_words[dma_pair_].push_back(root->mth_top__DOT__word);
  }

  std::deque<uint32_t> dma_headers_;
  uint32_t dma_pair_ = UINT32_MAX;
  bool rst_low_ = true;
  bool rst_low_previous_ = false;
  bool pps_previous_ = false;
  bool launch_active_ = false;
};
