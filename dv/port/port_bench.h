#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <set>
#include <vector>

#include "aux_trailer.h"
#include "env_base.h"
#include "mth_model.h"

// Build parameters come from the make rule, because a synthesized netlist
// has no parameters left to read back. CAPS is checked against them.
#if !defined(PORT_MAX_BINS) || !defined(PORT_MAX_CODE_LOG2) || !defined(PORT_CLOCKS_PER_SECOND)
#error "PORT_MAX_BINS, PORT_MAX_CODE_LOG2 and PORT_CLOCKS_PER_SECOND must be defined"
#endif
constexpr uint32_t MAX_BINS = PORT_MAX_BINS;
constexpr uint32_t MAX_CODE_LOG2 = PORT_MAX_CODE_LOG2;
constexpr uint64_t CLOCKS_PER_SECOND = PORT_CLOCKS_PER_SECOND;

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

  // trailer word n after the body, 0 when the frame was cut short
  uint32_t trailer(unsigned n = 0) const {
    size_t word = 2 * mth::HEADER_BEATS + header.outputs + n;
    if (word / 2 >= beats.size()) return 0;
    return uint32_t(beats[word / 2] >> (32 * (word % 2)));
  }
};

// trailer words of a frame, two when header flag 6 is set
inline unsigned frame_trailers(const mth::Header &header) { return (header.flags >> 6 & 1) ? 2 : 1; }

// header, body and trailer in bytes, padded to whole bursts
inline uint64_t frame_bytes(unsigned outputs, unsigned trailers = 1) {
  return (32 + 4ull * outputs + 4ull * trailers + 255) / 256 * 256;
}

// The port-only bench: the case schedules every PPS edge itself, every
// converter sample is kept for the model, and frames are followed on the
// write channels and in memory from the ports alone
class Bench : public EnvBase {
 public:
  Bench(VerilatedContext *context, uint64_t seed, Layout layout = Layout::D)
      : EnvBase(context, seed, layout, 0) {
    watchdog = 200000;
    record_samples = true;
    ring_slots = 1;
    mem.on_burst = [this](const MemBurst &burst) { take_burst(burst); };
    mem.on_response = [this](const MemBurst &burst) { take_response(burst); };
  }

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
      uint64_t base = slot_address(slot);
      mth::Header header;
      std::array<uint64_t, mth::HEADER_BEATS> head;
      for (int beat = 0; beat < mth::HEADER_BEATS; beat++) head[beat] = mem.read64(base + 8 * beat);
      header = mth::Header::unpack(head);
      uint64_t bytes = std::min(frame_bytes(header.outputs, frame_trailers(header)), slot_bytes());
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

  // event ring; records 0 while it is not in use
  void event_setup(uint64_t base, uint32_t records) {
    write_ok(0x0068, uint32_t(base));
    write_ok(0x006C, uint32_t(base >> 32));
    write_ok(0x0070, records);
    write_ok(0x0078, 0);
    event_base = base;
    event_records = records;
    mem.set_event_ring(base, 8ull * records);
  }

  uint32_t producer_model = 0;
  std::vector<std::vector<uint64_t>> host_frames;

  uint64_t event_base = 0;
  uint32_t event_records = 0;
  std::vector<MemBurst> event_bursts;
  unsigned event_responses = 0, event_error_responses = 0;

  std::vector<BusFrame> bus_frames;
  std::vector<uint64_t> publications;
  std::vector<uint64_t> irq_rises;
  uint64_t irq_cleared_cycle = 0;
  uint64_t irq_latency = 16;
  unsigned irq_late = 0;

 protected:
  void monitor(bool in_reset) override {
    (void)in_reset;
    monitor_irq();
  }

 private:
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
    if (burst.event) {
      event_bursts.push_back(burst);
      return;
    }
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
      frame.bursts_expected =
          unsigned(frame_bytes(frame.header.outputs, frame_trailers(frame.header)) / 256);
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
    if (burst.event) {
      event_responses++;
      event_error_responses += burst.resp != AXI_OKAY;
      return;
    }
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

  bool irq_previous_ = false;
  bool irq_waiting_ = false;
};
