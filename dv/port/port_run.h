#pragma once

#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <functional>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "golay.h"
#include "port_bench.h"

constexpr uint64_t RING_BASE = 0x2345600000ull;
constexpr uint32_t RING_SLOTS = 4;
constexpr uint32_t SECONDS_AT_ORIGIN = 1000;
constexpr int S_FIBERS = 8;

// releases 1.3 and 1.4 and their bank words
constexpr uint32_t RELEASE_VERSION = 0x00000105;
constexpr uint32_t BANK_DECIMATE_PAIRS = 0x84;
constexpr uint32_t BANK_DECIMATE_BINS = 0x88;
constexpr uint32_t CAUSE_DECIMATE_PAIRS = 13;
constexpr uint32_t CAUSE_DECIMATE_BINS = 14;
constexpr uint16_t FLAG_TWO_TRAILERS = 1u << 6;
constexpr uint32_t BANK_EVENT = 0x8C;

struct Bank {
  mth::Variant variant = mth::Variant::D;
  uint32_t code = 6;
  uint32_t bins = 40;
  uint32_t bin_offset = 0;
  uint32_t round_trip = 48;
  uint32_t guard = 16;
  uint32_t gauge = 2;
  uint32_t fibers = 0x3;
  uint32_t fade = 0;
  uint32_t unwrap = MTH_UNWRAP_ACCUMULATE;
  uint32_t mod_delay = 64;
  uint32_t laser = aux::LASER_RESET;
  uint32_t average = LASER_AVERAGE_RESET;
  uint32_t decimate_pairs = 1;
  uint32_t decimate_bins = 1;

  // D frames only
  uint32_t outputs() const { return __builtin_popcount(fibers & 0x3) * ((bins - gauge) / decimate_bins); }
  unsigned trailers() const { return decimate_pairs > 1 ? 2 : 1; }

  mth::Config model() const {
    mth::Config config = mth::Config::reset_value(variant);
    for (const auto &word : words()) config.write(word.first, word.second);
    return config;
  }

  std::vector<std::pair<uint32_t, uint32_t>> words() const {
    return {{MTH_BANK_CODE, code},         {MTH_BANK_BINS, bins},
            {MTH_BANK_BIN_OFFSET, bin_offset}, {MTH_BANK_ROUND_TRIP, round_trip},
            {MTH_BANK_GUARD, guard},       {MTH_BANK_GAUGE, gauge},
            {MTH_BANK_FIBERS, fibers},     {MTH_BANK_FADE, fade},
            {MTH_BANK_UNWRAP, unwrap},     {MTH_BANK_MOD_DELAY, mod_delay},
            {BANK_LASER, laser},           {BANK_LASER_AVERAGE, average},
            {BANK_DECIMATE_PAIRS, decimate_pairs}, {BANK_DECIMATE_BINS, decimate_bins}};
  }
};

// what the case knows of the run, from the ports and registers only, with
// the grid of the D cases unless a case sets its own
struct Run {
  Bank bank;
  uint32_t period = 1031;
  uint32_t offset = 517;
  uint32_t launch_delay = 40;
  uint64_t origin = 0;
  uint32_t epoch = 0;
  uint32_t pairs = 0;
  std::map<uint32_t, std::pair<int32_t, uint32_t>> loops_before_a;
  unsigned loops_unsettled = 0;
  std::vector<uint64_t> pps_events;
  std::vector<uint64_t> ref_events;

  // EPOCH from a pair on, after commits while running
  std::map<uint32_t, uint32_t> epoch_from;

  uint32_t epoch_of(uint32_t pair) const {
    auto later = epoch_from.upper_bound(pair);
    return later == epoch_from.begin() ? epoch : std::prev(later)->second;
  }

  uint64_t grid_point(uint64_t k) const { return origin + offset + k * period; }
  uint64_t launch(uint64_t k) const { return grid_point(k) + launch_delay; }
};

// the host answers o_irq whenever it has time before the next deadline
inline void run_serviced(Bench &bench, uint64_t target) {
  while (bench.cycle < target) {
    if (bench.top->o_irq && bench.cycle + 80 < target) {
      size_t published = bench.publications.size();
      bench.service_ring();
      if (bench.publications.size() == published)
        check(!bench.top->o_irq, "o_irq high after IRQ_STATUS was cleared");
    } else {
      bench.tick();
    }
  }
}

// ID, CAPS and STATUS right after reset
inline void check_identity(Bench &bench, mth::Variant variant) {
  uint32_t id = bench.read(MTH_ID);
  check(id == MTH_ID_VALUE, "ID 0x%08x", id);
  uint32_t caps = bench.read(MTH_CAPS);
  uint32_t caps_expected = (variant == mth::Variant::S ? MTH_CAPS_VARIANT_S : 0) |
                           (MAX_CODE_LOG2 << MTH_CAPS_CODE_LOG2_SHIFT) |
                           (std::min<uint32_t>(MAX_BINS, 65535) << MTH_CAPS_BINS_SHIFT);
  check(caps == caps_expected, "CAPS 0x%08x, build expects 0x%08x", caps, caps_expected);
  uint32_t status = bench.read(MTH_STATUS);
  check(status == MTH_STATUS_DMA_IDLE, "STATUS 0x%02x after reset", status);
}

inline void setup_host(Bench &bench, const Run &run) {
  bench.write_ok(MTH_IRQ_ENABLE, 1u << MTH_EV_FRAME);
  bench.ring_setup(RING_BASE, RING_SLOTS, 1);
  bench.write_ok(MTH_GRID_PERIOD, run.period);
  bench.write_ok(MTH_GRID_OFFSET, run.offset);
  bench.write_ok(MTH_GRID_LAUNCH_DELAY, run.launch_delay);
}

inline void write_staging(Bench &bench, const Bank &bank) {
  for (const auto &word : bank.words()) bench.write_ok(MTH_STAGING + word.first, word.second);
}

// COMMIT polled until PENDING clears or the deadline passes
inline uint32_t wait_commit(Bench &bench, uint64_t deadline) {
  uint32_t commit = bench.read(MTH_COMMIT);
  while ((commit & MTH_COMMIT_PENDING) && bench.cycle < deadline) {
    run_serviced(bench, bench.cycle + 16);
    commit = bench.read(MTH_COMMIT);
  }
  return commit;
}

inline void check_active(Bench &bench, const Bank &bank) {
  mth::Config expected = bank.model();
  for (uint32_t offset = 0; offset <= BANK_DECIMATE_BINS; offset += 4) {
    if (offset > BANK_LASER && offset < BANK_LASER_AVERAGE) continue;
    uint32_t active = bench.read(MTH_ACTIVE + offset);
    uint32_t value = offset == BANK_LASER            ? bank.laser
                     : offset == BANK_LASER_AVERAGE  ? bank.average
                     : offset == BANK_DECIMATE_PAIRS ? bank.decimate_pairs
                     : offset == BANK_DECIMATE_BINS  ? bank.decimate_bins
                                                     : expected.read(offset);
    check(active == value, "active bank word 0x%02x reads 0x%08x, expected 0x%08x", offset,
          active, value);
  }
}

// ENABLE, then the origin PPS a little later
inline void enable(Bench &bench, Run &run) {
  bench.write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE);
  run.origin = bench.cycle + 64;
  bench.sources.pps_scheduled.push_back(run.origin);
  bench.run_until(run.origin + 4);
  uint32_t status = bench.read(MTH_STATUS);
  check(status & MTH_STATUS_RUNNING, "STATUS 0x%02x after the origin, RUNNING low", status);
  run.epoch = bench.read(MTH_EPOCH);
  check(bench.read(MTH_RING_PRODUCER) == 0, "RING_PRODUCER not 0 after ENABLE rose");
}

// LOOP_FREQ and LOOP_DELAY twice before an A launch; equal reads are the
// values that the launch holds
inline void sample_loops(Bench &bench, Run &run, uint32_t pair) {
  uint64_t launch = run.launch(2ull * pair);
  run_serviced(bench, launch - 300);
  uint32_t freq = bench.read(MTH_LOOP_FREQ);
  uint32_t delay = bench.read(MTH_LOOP_DELAY);
  bench.run_until(launch - 40);
  uint32_t freq_again = bench.read(MTH_LOOP_FREQ);
  uint32_t delay_again = bench.read(MTH_LOOP_DELAY);
  check(bench.cycle < launch, "loop reads ran into the launch of pair %u", pair);
  if (freq == freq_again && delay == delay_again)
    run.loops_before_a[pair] = {int32_t(mth::sign_extend(freq, mth::FREQ_W)), delay & 0xFFFF};
  else
    run.loops_unsettled++;
}

inline void check_launches(Bench &bench, const Run &run, unsigned expected) {
  std::vector<int> code_a, code_b;
  golay_pair(run.bank.code, code_a, code_b);
  uint64_t clocks = 8ull << run.bank.code;
  check(bench.launches.size() == expected, "%zu launches, expected %u", bench.launches.size(),
        expected);
  for (size_t k = 0; k < bench.launches.size(); k++) {
    const Launch &launch = bench.launches[k];
    check(launch.cycle == run.launch(k), "launch %zu at %" PRIu64 ", grid expects %" PRIu64, k,
          launch.cycle, run.launch(k));
    check(launch.finished && launch.bits.size() == clocks,
          "launch %zu: gate high %zu clocks, expected %" PRIu64, k, launch.bits.size(), clocks);
    const std::vector<int> &code = (k & 1) ? code_b : code_a;
    unsigned wrong = 0;
    for (size_t clock = 0; clock < launch.bits.size() && clock < clocks; clock++)
      wrong += launch.bits[clock] != (code[clock / 8] < 0 ? 1 : 0);
    check(wrong == 0, "launch %zu (%c): %u clocks with a wrong code bit", k, (k & 1) ? 'B' : 'A',
          wrong);
  }
}

// stop between the last B and the next A, then let the last frame out
inline void stop_and_drain(Bench &bench, const Run &run, uint64_t periods) {
  uint64_t last_b = run.launch(2ull * run.pairs - 1);
  run_serviced(bench, last_b + 200);
  bench.write_ok(MTH_CONTROL, 0);
  check(bench.cycle < run.launch(2ull * run.pairs), "ENABLE cleared too late");
  run_serviced(bench, last_b + periods * run.period);
  bench.service_ring();
  uint32_t status = bench.read(MTH_STATUS);
  check((status & (MTH_STATUS_RUNNING | MTH_STATUS_DMA_IDLE)) == MTH_STATUS_DMA_IDLE,
        "STATUS 0x%02x after ENABLE cleared", status);
  check_launches(bench, run, 2 * run.pairs);
}

// the host's copies against the frames published on the bus
inline void check_host_copies(const Bench &bench) {
  std::vector<const BusFrame *> published;
  for (const BusFrame &frame : bench.bus_frames)
    if (frame.published) published.push_back(&frame);
  check(bench.host_frames.size() == published.size(), "host took %zu frames, %zu published",
        bench.host_frames.size(), published.size());
  for (size_t index = 0; index < std::min(published.size(), bench.host_frames.size()); index++)
    check(bench.host_frames[index] == published[index]->beats,
          "frame %zu read by the host differs from the one written (pair %u)", index,
          published[index]->header.pair);
}

// every counter against its expected value; the counts in a line of text
inline std::string check_counts(Bench &bench, const uint32_t expected[EVENTS],
                                uint32_t counts[EVENTS]) {
  std::string line;
  for (int event = 0; event < EVENTS; event++) {
    counts[event] = bench.count(event);
    line += " " + std::to_string(counts[event]);
    check(counts[event] == expected[event], "COUNT[%d] %u, expected %u", event, counts[event],
          expected[event]);
  }
  return line;
}

// held values against the loop registers read before the A launch, and the
// phasor against the two launch phases
inline void check_held(const Run &run, const mth::Header &header) {
  uint32_t pair = header.pair;
  auto loops = run.loops_before_a.find(pair);
  check(loops != run.loops_before_a.end(), "pair %u: loop registers moving before its A", pair);
  if (loops != run.loops_before_a.end()) {
    check(header.freq == loops->second.first, "pair %u: held frequency %d, LOOP_FREQ %d", pair,
          header.freq, loops->second.first);
    check(header.held_delay == loops->second.second, "pair %u: held delay %u, LOOP_DELAY %u",
          pair, header.held_delay, loops->second.second);
  }
  double angle = 2 * M_PI * double(uint16_t(header.phase_a - header.phase_b)) / 65536.0;
  double re = 16384 * std::cos(angle), im = 16384 * std::sin(angle);
  check(std::fabs(header.phasor_re - re) <= 4 && std::fabs(header.phasor_im - im) <= 4,
        "pair %u: phasor (%d, %d) for launch phases %u and %u", pair, header.phasor_re,
        header.phasor_im, header.phase_a, header.phase_b);
}

// the model's header and body with its trailer words and the padding
inline std::vector<uint64_t> expected_beats(const mth::Frame &frame,
                                            const std::vector<uint32_t> &trailers) {
  std::array<uint64_t, mth::HEADER_BEATS> head = frame.header.pack();
  std::vector<uint64_t> beats(head.begin(), head.end());
  std::vector<uint32_t> words(frame.body.begin(), frame.body.end());
  words.insert(words.end(), trailers.begin(), trailers.end());
  words.resize((frame_bytes(unsigned(frame.body.size()), unsigned(trailers.size())) - 32) / 4, 0);
  for (size_t index = 0; index < words.size(); index += 2)
    beats.push_back(uint64_t{words[index]} | uint64_t{words[index + 1]} << 32);
  return beats;
}

// largest aux sample magnitude from reset up to a clock
inline int aux_largest(const Bench &bench, int aux_lane, uint64_t until) {
  int largest = 0;
  for (uint64_t clock = bench.release_cycle; clock < bench.samples.size() && clock <= until; clock++)
    largest = std::max(largest, std::abs(int(bench.samples[clock][aux_lane])));
  return largest;
}

// the trailer of a frame as far as the aux lane and the run fix it, with the
// correction disabled throughout
inline bool check_trailer(const Bench &bench, const Bank &bank, const BusFrame &frame,
                          int aux_lane) {
  LaserField laser = LaserField::from(bank.laser);
  uint64_t until = frame.closed ? frame.closed_cycle : bench.cycle;
  bool dark = aux_always_skipped(aux_largest(bench, aux_lane, until), laser.aux_min);
  bool early = until < lock_earliest(bench.release_cycle, laser.shift());
  TrailerExpect expect =
      expect_trailer(laser.enable, window_chips(bank.bin_offset, bank.bins, bank.code), dark, early);
  uint32_t word = frame.trailer();
  check(expect.matches(word),
        "pair %u: trailer 0x%08x, expected 0x%08x under mask 0x%08x, skips at most %u",
        frame.header.pair, word, expect.value, expect.mask, expect.skip_limit);
  return dark;
}

// body and padding words of a bus frame against the model's beats under a
// mask; report is called with each differing word
inline unsigned words_differing(const BusFrame &frame, const std::vector<uint64_t> &beats,
                               uint32_t mask,
                               const std::function<void(size_t, uint32_t, uint32_t)> &report) {
  check(beats.size() == frame.beats.size(), "pair %u: %zu beats, model %zu", frame.header.pair,
        frame.beats.size(), beats.size());
  unsigned wrong = 0;
  for (size_t beat = mth::HEADER_BEATS; beat < std::min(beats.size(), frame.beats.size());
       beat++) {
    for (int half = 0; half < 2; half++) {
      uint32_t seen = uint32_t(frame.beats[beat] >> (32 * half)) & mask;
      uint32_t model_word = uint32_t(beats[beat] >> (32 * half)) & mask;
      if (seen == model_word) continue;
      report(2 * (beat - mth::HEADER_BEATS) + half, seen, model_word);
      wrong++;
    }
  }
  check(wrong == 0, "pair %u: %u body or padding words differ from the model", frame.header.pair,
        wrong);
  return wrong;
}

inline bool in_span(const std::vector<uint64_t> &events, uint64_t from, uint64_t to) {
  for (uint64_t event : events)
    if (event >= from && event < to) return true;
  return false;
}

// cases of variant S
void test_s_frames(VerilatedContext *context, uint64_t seed);
void test_s_tables(VerilatedContext *context, uint64_t seed);

// register cases of either variant
void test_registers(VerilatedContext *context, uint64_t seed);
void test_s_registers(VerilatedContext *context, uint64_t seed);
