#pragma once

#include <algorithm>
#include <array>
#include <cinttypes>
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
constexpr uint32_t BANK_EVENT = MTH_BANK_EVENT;

// EVENT bank word and the event ring after reset
constexpr uint32_t EVENT_RESET = 0x4000;
constexpr uint32_t EVENT_RECORDS_RESET = 8;
constexpr uint32_t THRESHOLD_MAX = 0x3FFF;

inline uint32_t event_field(bool enable, uint32_t zone, uint32_t limit) {
  return (enable ? 1u : 0u) | (zone & 0xF) << 4 | (limit & 0x7F) << 8;
}

// one record of the event ring
struct EventRecord {
  uint64_t raw = 0;
  uint32_t pair = 0;  // low 31 bits
  bool more = false;
  int increment = 0;
  uint32_t fiber = 0;
  uint32_t output = 0;

  static EventRecord unpack(uint64_t beat) {
    EventRecord record;
    record.raw = beat;
    record.pair = uint32_t(beat) & 0x7FFFFFFF;
    record.more = beat >> 31 & 1;
    record.increment = int(sign_extend(beat >> 32, 14));
    record.fiber = uint32_t(beat >> 46) & 0x7;
    record.output = uint32_t(beat >> 49) & 0x7FFF;
    return record;
  }
};

// an event group as it left on the write channel, burst by burst
struct EventGroup {
  uint32_t pair = 0;
  uint32_t first_index = 0;  // ring index mod R of its first record
  std::vector<EventRecord> records;
  std::vector<uint64_t> bursts;  // burst indexes of the memory slave
  std::vector<uint64_t> addresses;
  std::vector<unsigned> beats;
  uint64_t first_aw = 0;
  uint64_t last_response = UINT64_MAX;  // until every response is in
  unsigned responses = 0;
  bool error = false;
  bool cut = false;  // a reset came before its last response
};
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
  uint32_t burst_energy = MTH_BANK_BURST_ENERGY_RESET;
  uint32_t burst_peak = MTH_BANK_BURST_PEAK_RESET;
  uint32_t laser = LASER_RESET;
  uint32_t laser_average = LASER_AVERAGE_RESET;
  uint32_t decimate_pairs = 1;
  uint32_t decimate_bins = 1;
  uint32_t event = EVENT_RESET;

  bool event_enable() const { return event & 1; }
  uint32_t event_zone() const { return event >> 4 & 0xF; }
  uint32_t event_limit() const { return event >> 8 & 0x7F; }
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
    mem.on_response = [this](const MemBurst &burst) {
      if (burst.event) take_event_response(burst);
    };
    mem.set_event_ring(0, 8 * EVENT_RECORDS_RESET);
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
    if (event_records) {
      event_consumer = 0;
      event_producer_seen = 0;
      uint64_t start = cycle;
      write_ok(MTH_EVENT_CONSUMER, 0);
      consumer_writes.push_back({start, cycle, 0});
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
    enable_rises.push_back(written);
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
    while (cycle + 40 < target) {
      poll_ring();
      if (cycle + 40 < target) poll_events();
    }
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
    // thresholds written only when a case moves them, so that every other
    // bring-up keeps its register traffic and clocks
    if (bank.burst_energy != MTH_BANK_BURST_ENERGY_RESET)
      stage(MTH_BANK_BURST_ENERGY, bank.burst_energy);
    if (bank.burst_peak != MTH_BANK_BURST_PEAK_RESET) stage(MTH_BANK_BURST_PEAK, bank.burst_peak);
    stage(MTH_BANK_LASER, bank.laser);
    stage(MTH_BANK_LASER_AVERAGE, bank.laser_average);
    stage(BANK_DECIMATE_PAIRS, bank.decimate_pairs);
    stage(BANK_DECIMATE_BINS, bank.decimate_bins);
    stage(BANK_EVENT, bank.event);
  }

  // event ring registers, taken only with ENABLE 0 and the DMA idle
  void event_setup(uint64_t base, uint32_t records) {
    event_base = base;
    event_records = records;
    write_ok(MTH_EVENT_BASE_LO, uint32_t(base));
    write_ok(MTH_EVENT_BASE_HI, uint32_t(base >> 32));
    write_ok(MTH_EVENT_RECORDS, records);
    mem.set_event_ring(base, 8ull * records);
    event_consumer = 0;
    event_producer_seen = 0;
  }

  // thresholds, with the clocks between which each write took effect
  void write_threshold(uint32_t fiber, uint32_t zone, uint32_t value) {
    uint64_t start = cycle;
    write_ok(MTH_THRESHOLD(fiber, zone), value);
    threshold_writes.push_back({start, cycle, fiber, zone, value & THRESHOLD_MAX});
  }

  void write_thresholds(uint32_t fiber, const std::vector<uint32_t> &zones) {
    for (uint32_t zone = 0; zone < zones.size(); zone++) write_threshold(fiber, zone, zones[zone]);
  }

  // host side of the event ring: P against the groups seen, new records
  // read from memory, released at once unless the case holds them
  void poll_events() {
    if (!event_records) return;
    uint64_t asked = cycle;
    uint32_t producer = read(MTH_EVENT_PRODUCER);
    uint32_t wrap = 2 * event_records;
    check(producer < wrap, "EVENT_PRODUCER %u out of range", producer);
    producer_reads.push_back({asked, cycle, producer});
    uint32_t fresh = (producer + wrap - event_producer_seen) % wrap;
    uint32_t held = (producer + wrap - event_consumer) % wrap;
    check(held <= event_records, "event ring holds %u records of %u (P %u C %u)", held,
          event_records, producer, event_consumer);
    for (uint32_t index = 0; index < fresh && held <= event_records; index++) {
      uint32_t slot = (event_producer_seen + index) % event_records;
      published.push_back(EventRecord::unpack(mem.read64(event_base + 8ull * slot)));
    }
    event_producer_seen = producer;
    if (release_events && held) release_records(held);
  }

  void release_records(uint32_t count_records) {
    event_consumer = (event_consumer + count_records) % (2 * event_records);
    uint64_t start = cycle;
    write_ok(MTH_EVENT_CONSUMER, event_consumer);
    consumer_writes.push_back({start, cycle, event_consumer});
  }

  // a register write that took effect between two clocks
  struct TimedWrite {
    uint64_t start = 0;
    uint64_t end = 0;
    uint32_t value = 0;
  };
  struct ThresholdWrite {
    uint64_t start = 0;
    uint64_t end = 0;
    uint32_t fiber = 0;
    uint32_t zone = 0;
    uint32_t value = 0;
  };

  uint64_t event_base = 0;
  uint32_t event_records = 0;
  uint32_t event_consumer = 0;
  uint32_t event_producer_seen = 0;
  bool release_events = true;
  std::vector<EventRecord> published;
  std::vector<EventGroup> groups;
  std::vector<TimedWrite> consumer_writes;
  std::vector<TimedWrite> producer_reads;
  std::vector<ThresholdWrite> threshold_writes;
  std::vector<uint64_t> enable_rises;
  uint64_t event_bursts = 0;
  unsigned ring_resets = 0;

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
    if (burst.event) {
      take_event_burst(burst);
      return;
    }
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

  // Groups are rebuilt from the bursts: a burst continues the group before
  // it when its records carry the same pair and follow on in the ring.
  void take_event_burst(const MemBurst &burst) {
    event_bursts++;
    check(event_records != 0, "event burst at 0x%llx without an event ring",
          (unsigned long long)burst.addr);
    if (!event_records) return;
    uint32_t index = uint32_t((burst.addr - event_base) / 8);
    std::vector<EventRecord> records;
    for (uint64_t beat : burst.data) records.push_back(EventRecord::unpack(beat));
    uint32_t pair = records.empty() ? 0 : records[0].pair;
    for (const EventRecord &record : records)
      check(record.pair == pair, "event burst 0x%llx holds pairs %u and %u",
            (unsigned long long)burst.addr, pair, record.pair);
    bool joins = false;
    if (!groups.empty()) {
      const EventGroup &last = groups.back();
      uint32_t next = (last.first_index + uint32_t(last.records.size())) % event_records;
      joins = !last.cut && last.pair == pair && next == index;
    }
    if (!joins) {
      groups.emplace_back();
      groups.back().pair = pair;
      groups.back().first_index = index;
      groups.back().first_aw = burst.aw_cycle;
    }
    EventGroup &group = groups.back();
    for (EventRecord &record : records) group.records.push_back(record);
    group.bursts.push_back(burst.index);
    group.addresses.push_back(burst.addr);
    group.beats.push_back(burst.beats);
  }

  void take_event_response(const MemBurst &burst) {
    for (auto group = groups.rbegin(); group != groups.rend(); ++group) {
      if (std::find(group->bursts.begin(), group->bursts.end(), burst.index) == group->bursts.end())
        continue;
      group->responses++;
      group->error = group->error || burst.resp != AXI_OKAY;
      if (group->responses == group->bursts.size()) group->last_response = burst.response_cycle;
      return;
    }
  }

  // a reset cuts off the groups in flight and returns the event ring
  // registers to their reset values
  void events_released() {
    for (EventGroup &group : groups)
      if (group.responses < group.bursts.size()) group.cut = true;
    if (event_records) ring_resets++;
    event_records = 0;
    event_base = 0;
    event_consumer = 0;
    event_producer_seen = 0;
    mem.set_event_ring(0, 8 * EVENT_RECORDS_RESET);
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

// control values of a pair from its header and the launch clocks of its A and
// B, counted from the release of reset
inline mth::PairControl header_pair_control(const Frame &header, uint64_t a_clock,
                                            uint64_t b_clock) {
  mth::PairControl control;
  control.pair = header.pair;
  control.a.launch_clock = a_clock;
  control.b.launch_clock = b_clock;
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
  return control;
}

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
  control = header_pair_control(header, launch_a->cycle - env.release_cycle,
                                launch_b->cycle - env.release_cycle);
  return true;
}

// Clocks until reached() holds, for at most 20 grid points, with the ring
// polled now and then so that it does not fill. This is a template because
// the sensor bench hides poll_ring with its own.
template <class BenchEnv, class Reached>
void run_to_reset_point(BenchEnv &env, const char *point, Reached reached) {
  uint64_t limit = env.cycle + 20 * env.grid_period;
  uint64_t polled = env.cycle;
  while (!reached() && env.cycle < limit) {
    if (env.cycle > polled + 600) {
      env.poll_ring();
      polled = env.cycle;
    } else {
      env.run(1);
    }
  }
  check(env.cycle < limit, "no clock %s within 20 grid points", point);
  note("one-clock reset at %" PRIu64 " %s: %u bursts outstanding, AW %d, W %d, gate %d",
       env.cycle, point, env.mem.outstanding(), env.top->o_mem_awvalid, env.top->o_mem_wvalid,
       env.top->o_ao_gate);
}
