#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <set>
#include <vector>

#include "Vmth_top.h"
#include "axi_lite_host.h"
#include "axi_mem_slave.h"
#include "mth_model.h"
#include "mth_regs.h"
#include "optics.h"
#include "sim_check.h"
#include "verilated.h"

// Build parameters come from the make rule, because a synthesized netlist
// has no parameters left to read back. CAPS is checked against them.
#if !defined(PORT_MAX_BINS) || !defined(PORT_MAX_CODE_LOG2) || !defined(PORT_CLOCKS_PER_SECOND)
#error "PORT_MAX_BINS, PORT_MAX_CODE_LOG2 and PORT_CLOCKS_PER_SECOND must be defined"
#endif
constexpr uint32_t MAX_BINS = PORT_MAX_BINS;
constexpr uint32_t MAX_CODE_LOG2 = PORT_MAX_CODE_LOG2;
constexpr uint64_t CLOCKS_PER_SECOND = PORT_CLOCKS_PER_SECOND;
constexpr uint64_t REFERENCE_PERIOD = 48;

// launch as seen on o_ao_gate and o_code_bit
struct Launch {
  uint64_t cycle = 0;
  std::vector<uint8_t> bits;
  bool finished = false;
};

// frame as it crossed the write channels
struct BusFrame {
  mth::Header header;
  std::array<uint64_t, mth::HEADER_BEATS> header_beats{};
  std::vector<uint64_t> beats;
  uint64_t slot_address = 0;
  unsigned bursts_expected = 0;
  std::vector<uint64_t> burst_indices;
  unsigned responses = 0;
  bool error = false;
  bool closed = false;
  bool published = false;
  uint64_t closed_cycle = 0;
};

// PPS and 10 MHz sources; edges are scheduled by the case
struct TimingSources {
  uint64_t tick_phase = 7;
  std::set<uint64_t> tick_missing;
  std::vector<uint64_t> pps_edges;
  uint64_t pps_width = 20;

  uint64_t tick_edge(uint64_t index) const { return tick_phase + index * REFERENCE_PERIOD; }

  bool tick_level(uint64_t cycle) const {
    if (cycle < tick_phase) return false;
    uint64_t index = (cycle - tick_phase) / REFERENCE_PERIOD;
    if (tick_missing.count(index)) return false;
    return cycle - tick_edge(index) < REFERENCE_PERIOD / 2;
  }

  bool pps_level(uint64_t cycle) const {
    for (uint64_t edge : pps_edges)
      if (cycle >= edge && cycle < edge + pps_width) return true;
    return false;
  }
};

// Light is the optics model: emit() takes the probe outputs of a clock and
// sample() gives the nine converter lanes of the next
template <class Light>
class BenchOf {
 public:
  BenchOf(VerilatedContext *context, uint64_t seed)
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
    mem.on_burst = [this](const MemBurst &burst) { take_burst(burst); };
    mem.on_response = [this](const MemBurst &burst) { take_response(burst); };
  }

  ~BenchOf() { top->final(); }

  void tick() {
    sim_errors().cycle = cycle;
    top->i_clk = 0;
    top->eval();

    // reset quiet rule, every clock with i_rst_n low and the release clock
    bool quiet = rst_low_ || rst_low_previous_;
    if (quiet)
      check(!top->o_code_bit && !top->o_ao_gate && !top->o_irq,
            "reset: code_bit %d ao_gate %d irq %d", top->o_code_bit, top->o_ao_gate, top->o_irq);
    host.sample(quiet);
    mem.sample(quiet, cycle);
    monitor_launch();
    monitor_irq();
    if (!top->o_ao_gate) check(!top->o_code_bit, "code bit high with the gate low");

    top->i_clk = 1;
    top->eval();
    check(!context_->gotError(), "simulator reported an error");
    if (!stop_on_error) {
      context_->gotError(false);
      context_->gotFinish(false);
    }
    if (context_->gotError() || context_->gotFinish()) abort_run("simulator error or $finish");
    cycle++;
    if (cycle >= watchdog) {
      check(false, "watchdog: %llu clocks", (unsigned long long)watchdog);
      abort_run("watchdog");
    }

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
    drive_lanes();
  }

  void run_until(uint64_t target) {
    while (cycle < target) tick();
  }

  void reset(uint64_t clocks) {
    rst_low_ = true;
    top->i_rst_n = 0;
    host.reset();
    mem.reset();
    for (uint64_t index = 0; index < clocks; index++) tick();
    rst_low_ = false;
    top->i_rst_n = 1;
    release_cycle = cycle;
    tick();
  }

  uint32_t read(uint32_t addr) { return host.read(addr); }

  void write_ok(uint32_t addr, uint32_t data) {
    uint32_t resp = host.write(addr, data);
    check(resp == AXI_OKAY, "write 0x%04x = 0x%08x answered %u", addr, data, resp);
  }

  uint32_t count(int event) { return read(MTH_COUNT(event)); }

  // ring
  void ring_setup(uint64_t base, uint32_t slots, uint32_t pages) {
    ring_base = base;
    ring_slots = slots;
    ring_pages = pages;
    write_ok(MTH_RING_BASE_LO, uint32_t(base));
    write_ok(MTH_RING_BASE_HI, uint32_t(base >> 32));
    write_ok(MTH_RING_SLOTS, slots);
    write_ok(MTH_RING_SLOT_PAGES, pages);
  }

  uint64_t slot_bytes() const { return uint64_t(ring_pages) * 4096; }

  // host side: take published frames from memory and release them
  void service_ring() {
    uint32_t producer = read(MTH_RING_PRODUCER);
    uint32_t wrap = 2 * ring_slots;
    check(producer < wrap, "RING_PRODUCER %u out of range", producer);
    uint32_t fresh = (producer + wrap - consumer) % wrap;
    check(fresh <= ring_slots, "ring holds %u frames in %u slots", fresh, ring_slots);
    for (uint32_t index = 0; index < fresh; index++) {
      uint32_t slot = (consumer + index) % ring_slots;
      std::vector<uint64_t> beats;
      uint64_t base = ring_base + slot * slot_bytes();
      mth::Header header;
      std::array<uint64_t, mth::HEADER_BEATS> head;
      for (int beat = 0; beat < mth::HEADER_BEATS; beat++) head[beat] = mem.read64(base + 8 * beat);
      header = mth::Header::unpack(head);
      uint64_t bytes = (32 + 4ull * header.outputs + 255) / 256 * 256;
      bytes = std::min(bytes, slot_bytes());
      for (uint64_t offset = 0; offset < bytes; offset += 8) beats.push_back(mem.read64(base + offset));
      host_frames.push_back(beats);
    }
    if (fresh) {
      write_ok(MTH_IRQ_STATUS, 1u << MTH_EV_FRAME);
      irq_cleared_cycle = cycle;
      consumer = producer;
      write_ok(MTH_RING_CONSUMER, consumer);
    }
  }

  uint64_t seed;
  VerilatedContext *context_;
  std::unique_ptr<Vmth_top> top;
  AxiLiteHost<Vmth_top> host;
  AxiMemSlave<Vmth_top> mem;
  Light optics;
  TimingSources sources;

  uint64_t cycle = 0;
  uint64_t watchdog = 200000;
  bool stop_on_error = true;
  uint64_t release_cycle = 0;

  uint64_t ring_base = 0;
  uint32_t ring_slots = 1;
  uint32_t ring_pages = 1;
  uint32_t consumer = 0;
  uint32_t producer_model = 0;
  std::vector<std::vector<uint64_t>> host_frames;

  std::vector<Launch> launches;
  std::vector<BusFrame> bus_frames;
  std::vector<uint64_t> publications;
  std::vector<uint64_t> irq_rises;
  uint64_t irq_cleared_cycle = 0;
  uint64_t irq_latency = 16;
  unsigned irq_late = 0;

  // converter samples by clock
  std::vector<std::array<int16_t, mth::LANE_COUNT>> samples;

 private:
  [[noreturn]] void abort_run(const char *why) {
    std::printf("FAIL: run stopped (%s) after %llu errors\n", why,
                (unsigned long long)sim_errors().count);
    std::fflush(stdout);
    top->final();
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
    samples.resize(cycle + 1);
    for (int lane = 0; lane < mth::LANE_COUNT; lane++) samples[cycle][lane] = lanes[lane];
  }

  void monitor_launch() {
    bool gate = top->o_ao_gate;
    bool bit = top->o_code_bit;
    optics.emit(cycle, bit, gate);
    if (gate && !launch_active_) {
      launches.push_back(Launch());
      launches.back().cycle = cycle;
      launch_active_ = true;
    }
    if (!launch_active_) return;
    if (gate) {
      launches.back().bits.push_back(bit);
    } else {
      launches.back().finished = true;
      launch_active_ = false;
    }
  }

  // o_irq enables only the frame event: it must rise after every
  // publication and never without one
  void monitor_irq() {
    bool irq = top->o_irq;
    if (irq && !irq_previous_) {
      irq_rises.push_back(cycle);
      bool caused = !publications.empty() && cycle - publications.back() <= irq_latency;
      check(caused, "o_irq rose with no publication in the %llu clocks before",
            (unsigned long long)irq_latency);
    }
    irq_previous_ = irq;
    if (irq_waiting_ && irq) irq_waiting_ = false;
    if (irq_waiting_ && cycle > publications.back() + irq_latency) {
      check(false, "o_irq low %llu clocks after the publication at %llu",
            (unsigned long long)irq_latency, (unsigned long long)publications.back());
      irq_late++;
      irq_waiting_ = false;
    }
  }

  // bursts in address order; a burst at a slot start opens a frame
  void take_burst(const MemBurst &burst) {
    uint64_t ring_bytes = slot_bytes() * ring_slots;
    check(burst.addr >= ring_base && burst.addr < ring_base + ring_bytes,
          "burst 0x%llx outside the ring", (unsigned long long)burst.addr);
    uint64_t offset = (burst.addr - ring_base) % slot_bytes();
    uint64_t slot = (burst.addr - ring_base) / slot_bytes();
    if (offset == 0) {
      if (!bus_frames.empty()) {
        const BusFrame &previous = bus_frames.back();
        check(previous.beats.size() == 32ull * previous.bursts_expected,
              "frame pair %u left after %zu of %u bursts", previous.header.pair,
              previous.beats.size() / 32, previous.bursts_expected);
        check(previous.closed, "a frame started before the one of pair %u closed",
              previous.header.pair);
      }
      check(slot == producer_model % ring_slots, "frame written to slot %llu, P is %u",
            (unsigned long long)slot, producer_model);
      uint32_t held = (producer_model + 2 * ring_slots - consumer) % (2 * ring_slots);
      check(held < ring_slots, "frame written to a full ring (P %u, C %u)", producer_model,
            consumer);
      BusFrame frame;
      frame.slot_address = burst.addr;
      for (int beat = 0; beat < mth::HEADER_BEATS; beat++) frame.header_beats[beat] = burst.data[beat];
      frame.header = mth::Header::unpack(frame.header_beats);
      frame.bursts_expected = unsigned((32 + 4ull * frame.header.outputs + 255) / 256);
      bus_frames.push_back(frame);
    } else {
      check(!bus_frames.empty(), "burst 0x%llx before any frame start",
            (unsigned long long)burst.addr);
      if (bus_frames.empty()) return;
    }
    BusFrame &frame = bus_frames.back();
    uint64_t expected = frame.slot_address + 256ull * (frame.beats.size() / 32);
    check(burst.addr == expected, "burst at 0x%llx, frame pair %u expects 0x%llx",
          (unsigned long long)burst.addr, frame.header.pair, (unsigned long long)expected);
    check(frame.beats.size() / 32 < frame.bursts_expected, "frame pair %u: more than %u bursts",
          frame.header.pair, frame.bursts_expected);
    frame.beats.insert(frame.beats.end(), burst.data.begin(), burst.data.end());
    frame.burst_indices.push_back(burst.index);
  }

  void take_response(const MemBurst &burst) {
    for (BusFrame &frame : bus_frames) {
      if (std::find(frame.burst_indices.begin(), frame.burst_indices.end(), burst.index) ==
          frame.burst_indices.end())
        continue;
      frame.responses++;
      if (burst.resp != AXI_OKAY) frame.error = true;
      if (frame.responses == frame.bursts_expected) {
        frame.closed = true;
        frame.closed_cycle = cycle;
        if (!frame.error) {
          frame.published = true;
          producer_model = (producer_model + 1) % (2 * ring_slots);
          publications.push_back(cycle);
          irq_waiting_ = true;
        }
      }
      return;
    }
    check(false, "response to burst %llu of no frame", (unsigned long long)burst.index);
  }

  bool rst_low_ = true;
  bool rst_low_previous_ = false;
  bool launch_active_ = false;
  bool irq_previous_ = false;
  bool irq_waiting_ = false;
};

using Bench = BenchOf<Optics>;
