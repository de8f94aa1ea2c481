#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "aux_trailer.h"
#include "env_base.h"
#include "mth_model.h"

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
  uint32_t trailer = 0;
  uint32_t span = 0;        // second trailer word, with flag 6
  uint32_t span_pairs = 0;  // PAIRS of the header at the DMA input
  std::array<uint64_t, 4> header_beats{};

  bool two_trailers() const { return flags >> 6 & 1; }
};

// trailer word of a frame
constexpr uint32_t TRAILER_ENABLED = 1u << 0;
constexpr uint32_t TRAILER_APPLIED = 1u << 1;
constexpr uint32_t TRAILER_DEGRADED = 1u << 2;
constexpr uint32_t TRAILER_LOCK_LOST = 1u << 3;
constexpr uint32_t TRAILER_SKIP_MAX = 4095;

inline uint32_t trailer_skipped_a(uint32_t word) { return word >> 4 & 0xFFF; }
inline uint32_t trailer_skipped_b(uint32_t word) { return word >> 16 & 0xFFF; }

inline uint32_t trailer_word(uint32_t flags, uint32_t skipped_a, uint32_t skipped_b) {
  return flags | std::min(skipped_a, TRAILER_SKIP_MAX) << 4 |
         std::min(skipped_b, TRAILER_SKIP_MAX) << 16;
}

// LASER bank word
constexpr uint32_t LASER_RESET = 0x04040080;

// bank offsets of the decimation words
constexpr uint32_t BANK_DECIMATE_PAIRS = 0x84;
constexpr uint32_t BANK_DECIMATE_BINS = 0x88;

inline uint32_t laser_field(bool enable, uint32_t bandwidth, uint32_t gain, uint32_t aux_min) {
  return (enable ? 1u : 0u) | (bandwidth & 0xF) << 4 | (gain & 0xFFF) << 8 | (aux_min & 0xFFF) << 20;
}

// one configuration bank, field by field
struct Bank {
  uint32_t code = 6;
  uint32_t bins = 64;
  uint32_t bin_offset = 0;
  uint32_t round_trip = 64;
  uint32_t guard = 16;
  uint32_t gauge = 1;
  uint32_t fibers = 0x3;
  uint32_t fade = 0;
  uint32_t unwrap = 0;
  uint32_t mod_delay = 64;
  uint32_t search = MTH_BANK_SEARCH_RESET;
  uint32_t laser = LASER_RESET;
  uint32_t laser_average = LASER_AVERAGE_RESET;
  uint32_t decimate_pairs = 1;
  uint32_t decimate_bins = 1;

  bool laser_enable() const { return laser & 1; }
  uint32_t laser_bandwidth() const { return laser >> 4 & 0xF; }
  uint32_t laser_gain() const { return laser >> 8 & 0xFFF; }
  uint32_t laser_aux_min() const { return laser >> 20 & 0xFFF; }
  uint32_t average_shift() const { return laser_average & 0xF; }

  // chips of a shot that reach its bins, the laser window
  uint32_t window_chips(uint32_t code_log2) const { return bin_offset + bins + (1u << code_log2) - 1; }

  // code length as log2, bins, lag of bin 0 and round trip in chips
  void window(uint32_t code_log2, uint32_t bin_count, uint32_t offset, uint32_t trip) {
    code = code_log2;
    bins = bin_count;
    bin_offset = offset;
    round_trip = trip;
  }

  // least launch spacing of the grid
  uint32_t spacing() const { return 8 * (round_trip + (1u << code) + guard); }
};

inline mth::Config bank_config(const Bank &bank, mth::Variant variant) {
  mth::Config config = mth::Config::reset_value(variant);
  config.code_log2 = bank.code;
  config.bins = bank.bins;
  config.bin_offset = bank.bin_offset;
  config.round_trip = bank.round_trip;
  config.guard = bank.guard;
  config.gauge = bank.gauge;
  config.fiber_enable = bank.fibers;
  config.fade = bank.fade;
  config.accumulate = bank.unwrap & 1;
  config.highpass = bank.unwrap >> 1 & 1;
  config.highpass_shift = bank.unwrap >> 4 & 0xF;
  config.mod_delay = bank.mod_delay;
  config.decimate_pairs = bank.decimate_pairs;
  config.decimate_bins = bank.decimate_bins;
  return config;
}

// rare reference bursts without light or clipped, from shot 21 on
inline void rare_bad_bursts(Optics &optics, std::mt19937_64 &random, unsigned one_in) {
  optics.on_launch = [&random, one_in](uint64_t shot, ShotOptics &light) {
    if (shot > 20 && random() % one_in == 0) light.reference_gain = 0.0;
    if (shot > 20 && random() % one_in == 1) light.reference_gain = 3.5;
  };
}

// rare error responses once the first bursts have gone through
inline void rare_write_errors(AxiMemSlave<Vmth_top> &mem, std::mt19937_64 &random, uint64_t after,
                              unsigned one_in) {
  mem.response_for = [&random, after, one_in](const MemBurst &burst) -> uint32_t {
    return burst.index > after && random() % one_in == 0 ? AXI_SLVERR : AXI_OKAY;
  };
}

// LOOP_FREQ, LOOP_DELAY and STATUS read twice before the launch of a grid
// point, early and late. When both reads agree they are the loop values that
// the launch holds, and LOOP_FREQ is the estimate after the burst before it.
struct LoopSample {
  static constexpr unsigned READS = 6;

  uint64_t launch = 0;
  uint32_t freq[2] = {0, 0};
  uint32_t delay[2] = {0, 0};
  uint32_t status[2] = {0, 0};
  unsigned reads = 0;
  bool late = false;

  bool stable() const {
    uint32_t locked = MTH_STATUS_TIMING_LOCKED;
    return reads == READS && !late && freq[0] == freq[1] && delay[0] == delay[1] &&
           (status[0] & locked) == (status[1] & locked);
  }
  int32_t frequency() const { return int32_t(freq[1]); }
  uint32_t held_delay() const { return delay[1] & 0xFFFF; }
  bool timing_locked() const { return status[1] & MTH_STATUS_TIMING_LOCKED; }
};

// The host of the top-level cases: it commits banks, takes an origin at a
// PPS edge, and polls the frame ring, reading and releasing frames as they
// are published. Bursts are watched against the ring the host holds.
class TopEnv : public EnvBase {
 public:
  TopEnv(VerilatedContext *context, uint64_t seed, Layout layout, uint64_t clocks_per_second)
      : EnvBase(context, seed, layout, clocks_per_second),
        clocks_per_second_(clocks_per_second) {
    mem.on_burst = [this](const MemBurst &burst) { watch_burst(burst); };
  }

  // commit and wait until PENDING reads 0; false when refused
  bool commit(uint64_t limit = 400000) {
    write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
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
      write_ok(MTH_RING_CONSUMER, 0);
    }
    first_frame_of_origin = frames.size();
    loop_samples.clear();
    loop_reads_.clear();
    origin_cleared();
    run_until(edge - 100);
    uint32_t producer_before = read(MTH_RING_PRODUCER);
    expect_first_slot = ring_slots != 0;
    write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE);
    check(cycle < edge - 10, "enable write too close to the PPS edge");
    uint64_t written = cycle;
    uint32_t producer_after = read(MTH_RING_PRODUCER);
    check(producer_after == 0, "RING_PRODUCER %u after ENABLE rose (%u before)", producer_after,
          producer_before);
    if (producer_before != 0) enables_from_nonzero++;
    run_until(edge + 1);
    auto seen = std::lower_bound(sources.pps_edges.begin(), sources.pps_edges.end(), written);
    check(seen != sources.pps_edges.end() && *seen == edge, "no PPS edge driven at %llu",
          (unsigned long long)edge);
    origin = edge;
    return edge;
  }

  void ring_setup(uint64_t base, uint32_t slots, uint32_t pages) {
    EnvBase::ring_setup(base, slots, pages);
    producer_seen = 0;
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
    uint64_t trailer = 32 + 4ull * frame.outputs;
    uint64_t bytes = trailer + (frame.two_trailers() ? 8 : 4);
    uint64_t padded = (bytes + 255) / 256 * 256;
    check(padded <= slot_bytes(), "frame of %u outputs larger than its slot", frame.outputs);
    padded = std::min<uint64_t>(padded, slot_bytes());
    for (uint64_t offset = 32; offset < padded; offset += 4) {
      uint32_t word = mem.read32(base + offset);
      if (offset < trailer)
        frame.body.push_back(word);
      else if (offset == trailer)
        frame.trailer = word;
      else if (offset == trailer + 4 && frame.two_trailers())
        frame.span = word;
      else
        check(word == 0, "frame pair %u: padding word at byte %llu is 0x%08x", frame.pair,
              (unsigned long long)offset, word);
    }
    return frame;
  }

  // host side of the ring: read P, take new frames, release per policy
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
      frame_read(frame);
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

  // polls stop short of the target so that it is not overshot
  void run_polling_until(uint64_t target) {
    while (cycle + 40 < target) poll_ring();
    run_until(target);
  }

  // grid point k of the current origin
  uint64_t grid_point(uint64_t k) const { return origin + grid_offset + k * grid_period; }

  // grid index of a launch, -1 when it is off the grid
  int64_t grid_index(uint64_t launch_cycle) const {
    uint64_t first = origin + grid_offset + launch_delay;
    if (launch_cycle < first || grid_period == 0) return -1;
    uint64_t distance = launch_cycle - first;
    if (distance % grid_period) return -1;
    return int64_t(distance / grid_period);
  }

  uint64_t clocks_per_second() const { return clocks_per_second_; }

  void stage_bank(const Bank &bank) {
    stage(MTH_BANK_CODE, bank.code);
    stage(MTH_BANK_BINS, bank.bins);
    stage(MTH_BANK_BIN_OFFSET, bank.bin_offset);
    stage(MTH_BANK_ROUND_TRIP, bank.round_trip);
    stage(MTH_BANK_GUARD, bank.guard);
    stage(MTH_BANK_GAUGE, bank.gauge);
    stage(MTH_BANK_FIBERS, bank.fibers);
    stage(MTH_BANK_FADE, bank.fade);
    stage(MTH_BANK_UNWRAP, bank.unwrap);
    stage(MTH_BANK_MOD_DELAY, bank.mod_delay);
    stage(MTH_BANK_SEARCH, bank.search);
    stage(MTH_BANK_LASER, bank.laser);
    stage(MTH_BANK_LASER_AVERAGE, bank.laser_average);
    stage(BANK_DECIMATE_PAIRS, bank.decimate_pairs);
    stage(BANK_DECIMATE_BINS, bank.decimate_bins);
  }

  uint32_t commit_value = 0;
  uint64_t origin = 0;
  uint64_t grid_period = 0;
  uint64_t grid_offset = 0;
  uint64_t launch_delay = 8;

  uint32_t producer_seen = 0;
  bool release_frames = true;
  bool expect_first_slot = false;
  unsigned enables_from_nonzero = 0;
  std::vector<Frame> frames;
  size_t first_frame_of_origin = 0;
  std::function<void(const Frame &)> on_frame;

  // loop values before every launch of the current origin, by grid index
  bool sample_loops = false;
  std::map<int64_t, LoopSample> loop_samples;

  uint64_t loop_read_early = 300;
  uint64_t loop_read_late = 60;

 protected:
  // the sample reads go out between the host's own transfers, from the
  // origin until the next reset
  void between_clocks() override {
    if (!sample_loops || grid_period == 0 || origin == 0 || release_cycle > origin) return;
    uint64_t first = origin + grid_offset + launch_delay;
    int64_t k = cycle < first ? 0 : int64_t((cycle - first) / grid_period) + 1;
    uint64_t launch = first + uint64_t(k) * grid_period;
    for (int late = 0; late < 2; late++)
      if (cycle + (late ? loop_read_late : loop_read_early) == launch) {
        loop_samples[k].launch = launch;
        for (int which = 0; which < 3; which++) loop_reads_.push_back({k, late, which, false});
      }

    CsrResult result;
    if (host.take_side_result(&result) && !loop_reads_.empty() && loop_reads_.front().started) {
      const LoopRead &read = loop_reads_.front();
      LoopSample &sample = loop_samples[read.k];
      uint32_t *values[] = {sample.freq, sample.delay, sample.status};
      values[read.which][read.late] = result.data;
      sample.reads++;
      if (cycle > sample.launch || result.resp != AXI_OKAY) sample.late = true;
      loop_reads_.pop_front();
    }
    if (!loop_reads_.empty() && !loop_reads_.front().started && !host.side_busy()) {
      LoopRead &read = loop_reads_.front();
      const uint32_t addresses[] = {MTH_LOOP_FREQ, MTH_LOOP_DELAY, MTH_STATUS};
      read.started = host.start_side_read(addresses[read.which]);
    }
  }

  // a frame taken from the ring, before the case sees it
  virtual void frame_read(const Frame &frame) { (void)frame; }

  // state that a new origin starts afresh
  virtual void origin_cleared() {}

  // the first burst after ENABLE rose goes to slot 0, and no burst lands on
  // a published slot the host has not released
  virtual void watch_burst(const MemBurst &burst) {
    if (ring_slots == 0) return;
    if (expect_first_slot) {
      check(burst.addr == ring_base, "first burst after ENABLE rose at 0x%llx, slot 0 at 0x%llx",
            (unsigned long long)burst.addr, (unsigned long long)ring_base);
      expect_first_slot = false;
    }
    check(burst.addr >= ring_base && burst.addr < ring_base + slot_bytes() * ring_slots,
          "burst 0x%llx outside the ring", (unsigned long long)burst.addr);
    uint32_t slot = uint32_t((burst.addr - ring_base) / slot_bytes());
    uint32_t wrap = 2 * ring_slots;
    uint32_t held = (producer_seen + wrap - consumer) % wrap;
    for (uint32_t index = 0; index < held; index++)
      check(slot != (consumer + index) % ring_slots,
            "burst 0x%llx overwrites slot %u, published and not released (P %u C %u)",
            (unsigned long long)burst.addr, slot, producer_seen, consumer);
  }

 private:
  struct LoopRead {
    int64_t k;
    int late;
    int which;
    bool started;
  };

  uint64_t clocks_per_second_;
  std::deque<LoopRead> loop_reads_;
};

// control values of a pair from its header and the launches seen at the ports
inline bool pair_control(const TopEnv &env, const Frame &header, mth::PairControl &control) {
  const Launch *launch_a = nullptr;
  const Launch *launch_b = nullptr;
  for (const Launch &launch : env.launches) {
    if (launch.cycle < env.origin) continue;
    int64_t k = env.grid_index(launch.cycle);
    if (k == 2 * int64_t(header.pair)) launch_a = &launch;
    if (k == 2 * int64_t(header.pair) + 1) launch_b = &launch;
  }
  if (!launch_a || !launch_b) return false;
  control.pair = header.pair;
  control.a.launch_clock = launch_a->cycle - env.release_cycle;
  control.b.launch_clock = launch_b->cycle - env.release_cycle;
  control.a.code_b = false;
  control.b.code_b = true;
  control.a.held_delay = control.b.held_delay = header.held_delay;
  control.a.held_freq = control.b.held_freq = header.freq;
  control.a.launch_phase = header.phase_a;
  control.b.launch_phase = header.phase_b;
  control.phasor_re = header.phasor_re;
  control.phasor_im = header.phasor_im;
  control.flags = uint16_t(header.flags);
  control.launch_ticks = header.ticks;
  control.launch_seconds = header.seconds;
  control.freq = header.freq;
  control.epoch = header.epoch;
  control.layout_epoch = header.layout_epoch;
  return true;
}
