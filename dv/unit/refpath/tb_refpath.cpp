#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_refpath.h"
#include "golay.h"
#include "mth_model_timing.h"
#include "sim_check.h"
#include "verilated.h"

namespace {

bool verbose = false;
double fraction = -1.0;

constexpr double FS = 480e6;
constexpr double CHIP_RATE = FS / 8.0;
constexpr double TWO_PI = 6.283185307179586;
constexpr int BURST_LATENCY = 96;
constexpr int REFERENCE_LATENCY = 80;
constexpr int DDC_PRESENT = 12;
constexpr uint64_t WATCHDOG_CYCLES = 60'000'000;

// per-run settings, the registers of the active bank that the loops read
struct Setup {
  int code_log2 = 6;
  int mod_delay = 64;
  uint32_t search = 0x04020810;
  int energy_min = 2000;
  int peak_min = 4000;
  int clip_max = 16;
  int loop = 0x2644;
  int period = 0;
  double amplitude = 3000.0;
  double snr_db = 30.0;
  double linewidth_hz = 100.0;
  int tap_delay = 20;
  int laser_average = 6;
  bool random_shift = false;
  int shift_max = 15;
};

// truth of one shot
struct Shot {
  uint64_t launch = 0;
  double start = 0.0;
  double amplitude = 0.0;
  bool code_b = false;
  int shift_limit = 0;
  int ref_delay = 0;
  int window = 0;
  int own_delay = -1;   // o_ref_delay and o_window in the clock after the launch
  int own_window = -1;
  uint64_t reference_last = 0;  // on-time dump of chip N - 1 of the reference lane
  int held = 0;
  bool locked_at_launch = false;
  bool result_seen = false;
  double estimate = 0.0;
  bool published = false;
  uint64_t publish_cycle = 0;
  bool missing = false;
  bool clipped = false;
  bool jump = false;
  bool update = false;
  int phase = 0;
  int32_t freq = 0;
  int phasor_re = 0;
  int phasor_im = 0;
  int32_t track_freq_after = 0;
  int32_t average_after = 0;
  int track_delay_after = 0;
  bool locked_after = false;
  int fits = 0;
  std::vector<std::pair<int, int>> dumps;  // on-time dumps from i_ref_first on
};

int32_t sign_extend(uint32_t value, int bits) {
  uint32_t mask = 1u << (bits - 1);
  value &= (1u << bits) - 1;
  return (int32_t)((value ^ mask) - mask);
}

double wrap_pi(double angle) {
  while (angle > M_PI) angle -= TWO_PI;
  while (angle <= -M_PI) angle += TWO_PI;
  return angle;
}

// v / 2^s rounded to the nearest integer, ties away from zero, on the magnitude
int64_t round_symmetric(int64_t value, int shift) {
  if (shift == 0) return value;
  int64_t magnitude = value < 0 ? -value : value;
  int64_t rounded = (magnitude + (int64_t(1) << (shift - 1))) >> shift;
  return value < 0 ? -rounded : rounded;
}

bool is_tie(int64_t value, int shift) {
  if (shift == 0) return false;
  int64_t magnitude = value < 0 ? -value : value;
  return (magnitude & ((int64_t(1) << shift) - 1)) == (int64_t(1) << (shift - 1));
}

// first-order average of the estimates that updated the frequency loop, 15
// fraction bits below the 24-bit frequency, with a saturating update count
struct FrequencyAverage {
  static constexpr int FRACTION = 15;
  static constexpr int64_t COUNT_MAX = 65535;
  int64_t value = 0;
  int64_t count = 0;
  int count_log2 = 0;
  int shift = 0;
  int64_t difference = 0;
  void take(int32_t estimate, int limit) {
    count = std::min(count + 1, COUNT_MAX);
    count_log2 = 0;
    while ((count >> (count_log2 + 1)) != 0) count_log2++;
    shift = std::min(limit, count_log2);
    difference = (int64_t)estimate * (int64_t(1) << FRACTION) - value;
    value += round_symmetric(difference, shift);
  }
  int32_t output() const { return (int32_t)round_symmetric(value, FRACTION); }
  // launch with a shift other than the previous launch's
  void restart(int shift_old, int shift_new) {
    count = std::min(count, int64_t(1) << std::min(shift_old, shift_new));
  }
};

// what the average cases saw of the arithmetic
struct AverageTally {
  int loads = 0;
  int steps = 0;
  int holds = 0;
  int negative = 0;
  int positive = 0;
  int shifts[16] = {};
  int limited = 0;
  int limit_changes = 0;
  int step_ties[2] = {};
  int output_ties[2] = {};
  // restarts by raised or lowered shift, count cut or already below 2^min
  int restarts[2][2] = {};
  // restarting launches in the clock of an update and up to two clocks after it
  int restart_near_update[3] = {};
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_refpath> top;
  std::mt19937_64 random;
  std::mt19937 scramble{0x5eedu};
  std::normal_distribution<double> gauss{0.0, 1.0};
  Setup setup;
  std::vector<int> code_a[10];
  std::vector<int> code_b[10];
  uint64_t cycle = 0;
  uint64_t watchdog = WATCHDOG_CYCLES;
  uint64_t reset_end = 0;
  double phase0 = 0.0;
  double offset_hz = 0.0;
  double walk = 0.0;
  std::vector<double> walk_history;
  std::vector<Shot> shots;
  size_t result_shot = 0;
  size_t publish_shot = 0;
  size_t dump_shot = 0;
  size_t ref_bursts = 0;
  int dump_index = -1;
  int override_shot = -1;
  bool average_checked = false;
  FrequencyAverage average;
  AverageTally tally;
  int previous_limit = -1;
  int launch_shift = 0;
  uint64_t last_update_cycle = 0;
  bool after_launch = false;
  bool record_dumps = false;
  int track_delay_before = 0;  // o_track_delay in the clock before, the copy a launch takes

  // every publication of the run, locked or not
  int latency_all_worst = -1000;
  int reference_worst = -1000;
  int b_with_a_values = 0;
  int b_with_own_values = 0;

  Bench(int argc, char **argv, uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vtb_refpath>(context.get());
    for (int log2 = 6; log2 <= 9; log2++) golay_pair(log2, code_a[log2], code_b[log2]);
  }

  int chip_value(const Shot &shot, long index) const {
    int chips = 1 << setup.code_log2;
    if (index < 0 || index >= chips) return 0;
    return shot.code_b ? code_b[setup.code_log2][index] : code_a[setup.code_log2][index];
  }

  // chip waveform averaged over the sample period that starts at the clock
  double envelope(uint64_t clock) const {
    for (size_t k = shots.size(); k-- > 0;) {
      const Shot &shot = shots[k];
      if (clock < shot.launch) continue;
      double begin = (double)(clock - shot.launch) - shot.start;
      double end = begin + 1.0;
      long first = (long)std::floor(begin / 8.0);
      long last = (long)std::floor(end / 8.0);
      if (first == last) return shot.amplitude * chip_value(shot, first);
      double split = 8.0 * (double)last;
      return shot.amplitude *
             (chip_value(shot, first) * (split - begin) + chip_value(shot, last) * (end - split));
    }
    return 0.0;
  }

  // carrier phase without laser noise, at a clock position
  double carrier_phase(double clock) const {
    return phase0 + TWO_PI * offset_hz * (clock - (double)reset_end) / FS;
  }

  int lane_sample() {
    double sigma = setup.amplitude / std::sqrt(2.0 * std::pow(10.0, setup.snr_db / 10.0));
    walk += gauss(random) * std::sqrt(TWO_PI * setup.linewidth_hz / FS);
    walk_history.push_back(walk);
    double laser = 0.0;
    if (walk_history.size() > (size_t)setup.tap_delay) {
      laser = walk - walk_history[walk_history.size() - 1 - setup.tap_delay];
    }
    if (walk_history.size() > 4096) walk_history.erase(walk_history.begin(), walk_history.begin() + 2048);
    double lo = TWO_PI * (double)((cycle - reset_end) % 6) / 6.0;
    double value = envelope(cycle) * std::cos(lo + carrier_phase((double)cycle) + laser) +
                   sigma * gauss(random);
    long rounded = std::lround(value);
    if (rounded > 8191) rounded = 8191;
    if (rounded < -8192) rounded = -8192;
    return (int)rounded;
  }

  void drive_config() {
    top->i_code_log2 = setup.code_log2;
    top->i_mod_delay = setup.mod_delay;
    top->i_search = setup.search;
    top->i_energy_min = setup.energy_min;
    top->i_peak_min = setup.peak_min;
    top->i_clip_max = setup.clip_max;
    top->i_loop = setup.loop;
    top->i_laser_average = shots.empty() ? setup.laser_average : shots.back().shift_limit;
  }

  // the units take the shot record in the launch clock only, so it holds
  // noise in every other clock
  void scramble_record() {
    top->i_shot_num = scramble();
    top->i_code_b = scramble() & 1;
    top->i_pair = scramble();
    top->i_after_a = scramble() & 1;
    top->i_code_log2 = scramble() & 0xf;
    top->i_mod_delay = scramble() & 0xffff;
    top->i_search = scramble() & 0xfffffff;
    top->i_energy_min = scramble() & 0xffff;
    top->i_peak_min = scramble() & 0xffff;
    top->i_clip_max = scramble() & 0x3ff;
    top->i_loop = scramble() & 0x7fff;
    top->i_laser_average = scramble() & 0xf;
  }

  // one clock: inputs of clock c, outputs of clock c, then edge c
  void step(bool launch) {
    sim_errors().cycle = cycle;
    if (launch) {
      drive_config();
    } else {
      scramble_record();
    }
    top->i_launch = launch;
    top->i_lane0 = (uint16_t)lane_sample() & 0x3fff;
    top->i_clk = 0;
    top->eval();
    if (top->i_rst_n) observe(launch);
    top->i_clk = 1;
    top->eval();
    cycle++;
    check(cycle < watchdog, "watchdog");
    if (cycle >= watchdog) finish(1);
  }

  void observe(bool launch) {
    if (launch) {
      Shot &shot = shots.back();
      shot.ref_delay = top->o_ref_delay;
      shot.window = top->o_window;
      shot.locked_at_launch = top->o_locked;
      if (!shot.code_b || shots.size() < 2) {
        shot.held = track_delay_before;
      } else {
        shot.held = shots[shots.size() - 2].held;
      }
    } else if (after_launch) {
      shots.back().own_delay = top->o_ref_delay;
      shots.back().own_window = top->o_window;
    }
    after_launch = launch;
    track_delay_before = top->o_track_delay;
    // on-time dumps of the reference lane
    if (top->o_ref_valid) {
      if (top->o_ref_first) {
        dump_index = 0;
        dump_shot = ref_bursts++;
      } else if (dump_index >= 0) {
        dump_index++;
      }
      if (dump_index >= 0 && dump_shot < shots.size()) {
        Shot &shot = shots[dump_shot];
        if (record_dumps) shot.dumps.push_back({(int16_t)top->o_ref_i, (int16_t)top->o_ref_q});
        if (dump_index == shot.window + (1 << setup.code_log2) - 1) shot.reference_last = cycle;
      }
    }
    if (top->o_fit_done && dump_index >= 0 && dump_shot < shots.size()) shots[dump_shot].fits++;
    if (top->o_result_valid) {
      check(result_shot < shots.size(), "result without a shot");
      if (result_shot < shots.size()) {
        Shot &shot = shots[result_shot++];
        shot.result_seen = true;
        shot.estimate = shot.ref_delay + 8.0 * shot.window +
                        sign_extend(top->o_result_offset, 12) / 256.0;
      }
    }
    if (top->o_verdict_valid && publish_shot < shots.size()) {
      shots[publish_shot].update = top->o_verdict_update;
    }
    if (top->o_burst_valid) {
      check(publish_shot < shots.size(), "publication without a shot");
      if (publish_shot < shots.size()) {
        Shot &shot = shots[publish_shot];
        check(top->o_burst_shot == publish_shot, "shot number %u, expected %zu",
              (unsigned)top->o_burst_shot, publish_shot);
        shot.published = true;
        shot.publish_cycle = cycle;
        shot.missing = top->o_burst_missing;
        shot.clipped = top->o_burst_clipped;
        shot.jump = top->o_burst_jump;
        shot.phase = top->o_burst_phase;
        shot.freq = sign_extend(top->o_burst_freq, 24);
        shot.phasor_re = (int16_t)top->o_burst_re;
        shot.phasor_im = (int16_t)top->o_burst_im;
        publish_shot++;
        if (average_checked) take_average(shot);
      }
    }
    if (average_checked) {
      int32_t seen = sign_extend(top->o_freq_average, 24);
      check(seen == average.output(), "frequency average %d, model %d", seen, average.output());
      check(top->o_average_count == average.count, "average count %u, model %lld",
            (unsigned)top->o_average_count, (long long)average.count);
      int64_t inside = (int64_t)(top->o_average << 25) >> 25;
      check(inside == average.value, "average %lld * 2^-39, model %lld", (long long)inside,
            (long long)average.value);
    }
    if (launch) {
      int shift = shots.back().shift_limit;
      if (shift != launch_shift) {
        int64_t limit = int64_t(1) << std::min(shift, launch_shift);
        tally.restarts[shift > launch_shift][average.count > limit]++;
        if (cycle >= last_update_cycle && cycle - last_update_cycle <= 2 && last_update_cycle > 0) {
          tally.restart_near_update[cycle - last_update_cycle]++;
        }
        average.restart(launch_shift, shift);
      }
      launch_shift = shift;
    }
  }

  // the average moves in the clock the held frequency takes the burst
  // estimate, which is the publication clock
  void take_average(const Shot &shot) {
    if (!shot.update) {
      tally.holds++;
      return;
    }
    check(!shot.missing && !shot.clipped && !shot.jump,
          "shot %u updated the loops with missing %d clipped %d jump %d", (unsigned)top->o_burst_shot,
          shot.missing, shot.clipped, shot.jump);
    int32_t held = sign_extend(top->o_track_freq, 24);
    check(held == shot.freq, "held frequency %d at publication, burst frequency %d", held,
          shot.freq);
    if (average.count == 0) {
      tally.loads++;
    } else {
      tally.steps++;
    }
    if (previous_limit >= 0 && previous_limit != shot.shift_limit) tally.limit_changes++;
    previous_limit = shot.shift_limit;
    last_update_cycle = cycle;
    average.take(shot.freq, shot.shift_limit);
    tally.shifts[average.shift]++;
    if (average.count_log2 > shot.shift_limit) tally.limited++;
    if (is_tie(average.difference, average.shift)) tally.step_ties[average.difference < 0]++;
    if (is_tie(average.value, FrequencyAverage::FRACTION)) tally.output_ties[average.value < 0]++;
    if (average.value < 0) tally.negative++;
    if (average.value > 0) tally.positive++;
  }

  void reset(double offset, double phase, int settle = 32) {
    shots.clear();
    result_shot = 0;
    publish_shot = 0;
    ref_bursts = 0;
    dump_index = -1;
    offset_hz = offset;
    phase0 = phase;
    average = FrequencyAverage();
    previous_limit = -1;
    launch_shift = 0;
    last_update_cycle = 0;
    top->i_rst_n = 0;
    for (int k = 0; k < 8; k++) step(false);
    top->i_rst_n = 1;
    reset_end = cycle;
    after_launch = false;
    for (int k = 0; k < settle; k++) step(false);
  }

  // LASER_AVERAGE.SHIFT of the next shot's bank
  int shift_limit() {
    if (!setup.random_shift) return setup.laser_average;
    return (int)(random() % (setup.shift_max + 1));
  }

  // a launch whose burst is cut by a reset after the given clocks
  void cut_shot(double start, double amplitude, int clocks) {
    Shot next;
    next.launch = cycle;
    next.start = start;
    next.amplitude = amplitude;
    next.code_b = shots.size() % 2 == 1;
    next.shift_limit = shift_limit();
    shots.push_back(next);
    top->i_shot_num = (uint32_t)(shots.size() - 1);
    top->i_code_b = next.code_b;
    top->i_pair = (uint32_t)((shots.size() - 1) / 2);
    top->i_after_a = next.code_b;
    step(true);
    for (int k = 1; k < clocks; k++) step(false);
  }

  // one shot: launch, then run to the next launch
  void shot(double start, double amplitude) {
    Shot next;
    next.launch = cycle;
    next.start = start;
    next.amplitude = amplitude;
    next.code_b = shots.size() % 2 == 1;
    next.shift_limit = shift_limit();
    shots.push_back(next);
    top->i_shot_num = (uint32_t)(shots.size() - 1);
    top->i_code_b = next.code_b;
    top->i_pair = (uint32_t)((shots.size() - 1) / 2);
    top->i_after_a = next.code_b;
    step(true);
    for (int k = 1; k < setup.period; k++) step(false);
    Shot &done = shots.back();
    done.track_freq_after = sign_extend(top->o_track_freq, 24);
    done.average_after = sign_extend(top->o_freq_average, 24);
    done.track_delay_after = top->o_track_delay;
    done.locked_after = top->o_locked;
  }

  double truth_phase(const Shot &shot) const {
    return carrier_phase((double)shot.launch + shot.start + 3.5);
  }

  double freq_error_hz(int32_t freq) const {
    return (double)freq / 16777216.0 * CHIP_RATE - offset_hz;
  }

  [[noreturn]] void finish(int code) {
    top->final();
    std::exit(code);
  }
};

// A B launched directly after its A takes the A's delay and window when
// its own prediction, read in the clock after its launch, lies more than 16
// samples after the held delay of its sensing lanes. Its burst then neither
// updates the loops nor locks, and it is a jump when timing was locked at
// its launch.
void check_b_after_a(Bench &bench, size_t k) {
  const Shot &shot = bench.shots[k];
  if (!shot.code_b || k == 0 || bench.shots[k - 1].code_b) return;
  const Shot &a = bench.shots[k - 1];
  int own = shot.own_delay + 8 * shot.own_window;
  if (own - shot.held <= 16) {
    bench.b_with_own_values++;
    check(shot.ref_delay == shot.own_delay && shot.window == shot.own_window,
          "B shot %zu: delay %d window %d at its launch, %d and %d after it", k, shot.ref_delay,
          shot.window, shot.own_delay, shot.own_window);
    return;
  }
  bench.b_with_a_values++;
  check(shot.ref_delay == a.ref_delay && shot.window == a.window,
        "B shot %zu: delay %d window %d, its own prediction %d lies %d samples after the held "
        "delay (A delay %d window %d)", k, shot.ref_delay, shot.window, own, own - shot.held,
        a.ref_delay, a.window);
  check(!shot.update, "B shot %zu with its A's delay updated the loops", k);
  if (!shot.missing && !shot.clipped)
    check(shot.jump == shot.locked_at_launch, "B shot %zu with its A's delay: jump %d, locked %d",
          k, shot.jump, shot.locked_at_launch);
}

// common checks on every published burst of a run
void check_publications(Bench &bench, int &latency_worst) {
  int chips = 1 << bench.setup.code_log2;
  for (size_t k = 0; k + 1 < bench.shots.size(); k++) {
    const Shot &shot = bench.shots[k];
    check(shot.published, "shot %zu not published", k);
    if (!shot.published) continue;
    check(shot.fits == 1, "shot %zu: %d line fits of the segment phases", k, shot.fits);
    if (verbose) {
      std::printf("shot %zu: delay %d window %d held %d start %.2f est %.2f miss %d clip %d jump %d "
                  "upd %d phase %d (truth %.0f) freq %.0f Hz after %.0f Hz locked %d\n",
                  k, shot.ref_delay, shot.window, shot.held, shot.start, shot.estimate,
                  shot.missing, shot.clipped, shot.jump, shot.update, shot.phase,
                  std::fmod(bench.truth_phase(shot) / TWO_PI * 65536.0 + 65536.0 * 64, 65536.0),
                  bench.freq_error_hz(shot.freq), bench.freq_error_hz(shot.track_freq_after),
                  shot.locked_after);
    }
    long sensing_last = (long)shot.launch + shot.held + 8 * (chips - 1) + DDC_PRESENT;
    int latency = (int)((long)shot.publish_cycle - sensing_last);
    bench.latency_all_worst = std::max(bench.latency_all_worst, latency);
    check(latency <= BURST_LATENCY, "shot %zu published %d clocks after the last sensing chip", k,
          latency);
    check(shot.reference_last > 0, "shot %zu: no reference dump of chip N - 1", k);
    if (shot.reference_last > 0) {
      int reference = (int)((long)shot.publish_cycle - (long)shot.reference_last);
      bench.reference_worst = std::max(bench.reference_worst, reference);
      check(reference <= REFERENCE_LATENCY,
            "shot %zu published %d clocks after the reference dump of chip N - 1", k, reference);
    }
    check_b_after_a(bench, k);
    if (!shot.locked_at_launch) continue;
    if (latency > latency_worst) latency_worst = latency;
    if (shot.code_b && k > 0) {
      const Shot &a = bench.shots[k - 1];
      int difference = (a.phase - shot.phase) & 0xffff;
      if (difference == 0) {
        check(shot.phasor_re == 16384 && shot.phasor_im == 0, "equal phases gave (%d, %d)",
              shot.phasor_re, shot.phasor_im);
      } else {
        double angle = TWO_PI * difference / 65536.0;
        double re = 16384.0 * std::cos(angle);
        double im = 16384.0 * std::sin(angle);
        check(std::fabs(shot.phasor_re - re) <= 3.0 && std::fabs(shot.phasor_im - im) <= 3.0,
              "shot %zu phasor (%d, %d), expected (%.1f, %.1f)", k, shot.phasor_re,
              shot.phasor_im, re, im);
      }
    } else {
      check(shot.phasor_re == 16384 && shot.phasor_im == 0, "A shot %zu phasor (%d, %d)", k,
            shot.phasor_re, shot.phasor_im);
    }
  }
}

struct Stats {
  double sum = 0.0;
  double square = 0.0;
  int count = 0;
  void add(double value) {
    sum += value;
    square += value * value;
    count++;
  }
  double rms() const { return count ? std::sqrt(square / count) : 0.0; }
  double mean() const { return count ? sum / count : 0.0; }
  double deviation() const {
    if (count < 2) return 0.0;
    double m = mean();
    return std::sqrt(std::max(0.0, square / count - m * m));
  }
};

// acquisition after a reset that cuts a burst, at random offsets, then
// tracking
int case_acquire(Bench &bench, int trials, int shots_per_trial) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Stats freq_first;
  Stats freq_tracked;
  Stats phase_error;
  Stats pair_error;
  Stats start_error;
  int latency_worst = -1000;
  int lock_worst = 0;
  int equal_phases = 0;
  double start_span = bench.setup.code_log2 == 6 ? 40.0 : 120.0;
  for (int trial = 0; trial < trials; trial++) {
    double start = bench.setup.mod_delay + (unit(bench.random) - 0.5) * start_span;
    if (fraction >= 0.0) start = std::floor(start) + fraction;
    if (trial > 0) {
      int chips = 1 << bench.setup.code_log2;
      int cut = bench.setup.mod_delay + (int)(unit(bench.random) * 8 * (chips + 16));
      bench.cut_shot(start, bench.setup.amplitude, cut);
    }
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < shots_per_trial; k++) bench.shot(start, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    int first_update = -1;
    int lock_shot = -1;
    for (int k = 0; k + 1 < shots_per_trial; k++) {
      const Shot &shot = bench.shots[k];
      check(!shot.missing && !shot.clipped, "trial %d shot %d flagged missing %d clipped %d",
            trial, k, shot.missing, shot.clipped);
      if (shot.locked_after && lock_shot < 0) lock_shot = k;
      if (shot.update && first_update < 0) {
        first_update = k;
        freq_first.add(bench.freq_error_hz(shot.track_freq_after));
      } else if (shot.update) {
        freq_tracked.add(bench.freq_error_hz(shot.track_freq_after));
      }
      if (shot.update) {
        double error = wrap_pi(TWO_PI * shot.phase / 65536.0 - bench.truth_phase(shot));
        phase_error.add(error);
        check(shot.result_seen, "no timing result for shot %d", k);
        start_error.add(shot.estimate - start);
        if (shot.code_b && bench.shots[k - 1].update) {
          const Shot &a = bench.shots[k - 1];
          double measured = TWO_PI * (((a.phase - shot.phase) & 0xffff) / 65536.0);
          double truth = bench.truth_phase(a) - bench.truth_phase(shot);
          pair_error.add(wrap_pi(measured - truth));
          if (a.phase == shot.phase) equal_phases++;
        }
      }
    }
    check(lock_shot >= 0 && lock_shot <= 4, "trial %d locked after shot %d", trial, lock_shot);
    if (lock_shot > lock_worst) lock_worst = lock_shot;
    const Shot &last = bench.shots[shots_per_trial - 2];
    check(last.locked_after, "trial %d not locked at the end", trial);
    check(std::fabs(last.track_delay_after - start) <= 2.5, "trial %d held delay %d, start %.2f",
          trial, last.track_delay_after, start);
  }
  int chips = 1 << bench.setup.code_log2;
  std::printf("measured %d chips, %d trials of %d shots, SNR %.1f dB per converter sample, "
              "laser linewidth %.0f Hz over a %d-sample tap delay\n",
              chips, trials, shots_per_trial, bench.setup.snr_db, bench.setup.linewidth_hz,
              bench.setup.tap_delay);
  if (fraction >= 0.0) std::printf("  code start fixed at %.2f samples past a whole sample\n", fraction);
  std::printf("  frequency error after the first burst: %.0f Hz rms (mean %.0f Hz, %d trials)\n",
              freq_first.rms(), freq_first.mean(), freq_first.count);
  std::printf("  frequency error after later bursts: %.0f Hz rms (%d bursts)\n", freq_tracked.rms(),
              freq_tracked.count);
  std::printf("  launch-phase error: %.2f mrad rms (mean %.2f mrad, %d bursts)\n",
              1e3 * phase_error.rms(), 1e3 * phase_error.mean(), phase_error.count);
  std::printf("  pair phase difference error: %.2f mrad rms (%d pairs, %d with equal phases)\n",
              1e3 * pair_error.rms(), pair_error.count, equal_phases);
  std::printf("  code-start error: %.3f samples std, %.3f chip std, mean %.3f samples (%d bursts)\n",
              start_error.deviation(), start_error.deviation() / 8.0, start_error.mean(),
              start_error.count);
  std::printf("  lock after at most %d bursts, publication at most %d clocks after the last "
              "sensing chip\n",
              lock_worst + 1, latency_worst);
  check(freq_first.count == trials, "only %d trials updated the frequency", freq_first.count);
  check(freq_first.rms() < 2000.0, "frequency error %.0f Hz rms, target 2000", freq_first.rms());
  check(phase_error.rms() < 10e-3, "launch-phase error %.2f mrad rms, target 10",
        1e3 * phase_error.rms());
  check(start_error.deviation() < 0.5, "code-start deviation %.3f samples, target 0.5",
        start_error.deviation());
  return 0;
}

// missing and clipped bursts while locked
int case_bad(Bench &bench) {
  bench.reset(37e3, 1.0);
  double start = bench.setup.mod_delay + 3.3;
  int latency_worst = -1000;
  const int shots = 24;
  for (int k = 0; k < shots; k++) {
    double amplitude = bench.setup.amplitude;
    if (k == 10 || k == 17) amplitude = 0.0;
    if (k == 13 || k == 20) amplitude = 12000.0;
    bench.shot(start, amplitude);
  }
  check_publications(bench, latency_worst);
  int missing = 0;
  int clipped = 0;
  for (int k = 8; k + 1 < shots; k++) {
    const Shot &shot = bench.shots[k];
    const Shot &before = bench.shots[k - 1];
    bool bad_missing = k == 10 || k == 17;
    bool bad_clipped = k == 13 || k == 20;
    check(shot.missing == bad_missing, "shot %d missing %d", k, shot.missing);
    check(shot.clipped == bad_clipped, "shot %d clipped %d", k, shot.clipped);
    check(!shot.jump, "shot %d jump", k);
    check(shot.locked_after, "shot %d unlocked", k);
    if (bad_missing || bad_clipped) {
      check(!shot.update, "bad shot %d updated the loops", k);
      check(shot.track_freq_after == before.track_freq_after, "shot %d moved the frequency", k);
      check(shot.track_delay_after == before.track_delay_after, "shot %d moved the delay", k);
      check(shot.freq == before.track_freq_after, "shot %d published frequency %d, held %d", k,
            shot.freq, before.track_freq_after);
    } else {
      check(shot.update, "good shot %d did not update", k);
    }
    missing += shot.missing;
    clipped += shot.clipped;
  }
  std::printf("bad bursts: %d missing and %d clipped flagged of 2 and 2, loops held, latency at "
              "most %d clocks\n",
              missing, clipped, latency_worst);
  return 0;
}

// modulator delay ramp across chip boundaries
int case_ramp(Bench &bench, int shots, double rate) {
  bench.reset(-61e3, 2.0);
  double start = bench.setup.mod_delay - 3.0;
  int latency_worst = -1000;
  for (int k = 0; k < shots; k++) bench.shot(start + rate * k, bench.setup.amplitude);
  check_publications(bench, latency_worst);
  int hysteresis = (bench.setup.loop >> 12) & 7;
  int steps = 0;
  double worst = 0.0;
  Stats start_error;
  for (int k = 6; k + 1 < shots; k++) {
    const Shot &shot = bench.shots[k];
    const Shot &before = bench.shots[k - 1];
    double truth = start + rate * k;
    check(!shot.missing && !shot.jump && !shot.clipped, "shot %d flagged", k);
    check(shot.locked_after, "shot %d unlocked", k);
    int move = shot.track_delay_after - before.track_delay_after;
    check(move >= 0, "held delay moved back by %d at shot %d", -move, k);
    if (move != 0) {
      steps++;
      check(std::fabs(shot.track_delay_after - truth) <= 0.75,
            "held delay stepped to %d, start %.2f at shot %d", shot.track_delay_after, truth, k);
    }
    double distance = std::fabs(shot.track_delay_after - truth);
    if (distance > worst) worst = distance;
    check(distance <= hysteresis + 0.75, "held delay %d, start %.2f at shot %d",
          shot.track_delay_after, truth, k);
    if (shot.update) start_error.add(shot.estimate - truth);
  }
  std::printf("ramp of %.1f samples over %d shots: held delay stepped %d times, each to the "
              "nearest sample, at most %.2f samples from the code start (hysteresis %d)\n",
              rate * shots, shots, steps, worst, hysteresis);
  std::printf("  code-start error during the ramp: %.3f samples std, mean %.3f\n",
              start_error.deviation(), start_error.mean());
  check(steps >= (int)(rate * shots) / (hysteresis + 1) - 1, "held delay stepped only %d times",
        steps);
  return 0;
}

// code start moves by one chip inside the jump tolerance: the peak is found
// one chip off the prediction, the loop takes the whole error at once and
// stays locked, and the burst is published as a jump because its launch
// phase comes from a chip grid off its code
int case_step(Bench &bench) {
  bench.reset(-21e3, 2.0);
  double start = bench.setup.mod_delay + 2.4;
  int tolerance = (bench.setup.search >> 16) & 0xff;
  int latency_worst = -1000;
  const int moved = 12;
  const int shots = 24;
  for (int k = 0; k < shots; k++) bench.shot(start + (k >= moved ? 8.0 : 0.0), bench.setup.amplitude);
  check_publications(bench, latency_worst);
  check(bench.shots[moved - 1].locked_after, "not locked before the step");
  check(std::fabs(bench.shots[moved - 1].track_delay_after - start) <= 2.5,
        "held delay %d before the step, start %.2f", bench.shots[moved - 1].track_delay_after, start);
  for (int k = moved; k + 1 < shots; k++) {
    const Shot &shot = bench.shots[k];
    bool off_grid = k == moved;
    check(!shot.missing && shot.jump == off_grid && shot.update == !off_grid,
          "shot %d missing %d jump %d update %d", k, shot.missing, shot.jump, shot.update);
    check(shot.locked_after, "shot %d unlocked", k);
    check(std::fabs(shot.track_delay_after - (start + 8.0)) <= 2.5,
          "shot %d held delay %d, start %.2f", k, shot.track_delay_after, start + 8.0);
  }
  std::printf("start moved one chip at shot %d with a jump tolerance of %d samples: jump %d, "
              "locked %d, held delay %d at once\n",
              moved, tolerance, bench.shots[moved].jump, bench.shots[moved].locked_after,
              bench.shots[moved].track_delay_after);
  return 0;
}

// a launch as soon as the reference delay has left its reset value, three
// clocks after a reset that follows locked shots, so the timing detector
// registers still hold the last burst
int case_first(Bench &bench, int trials) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  double worst = 0.0;
  for (int trial = 0; trial < trials; trial++) {
    double before = bench.setup.mod_delay + 4.0 * (unit(bench.random) - 0.5);
    double start = bench.setup.mod_delay + 4.0 * (unit(bench.random) - 0.5);
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 4; k++) bench.shot(before, bench.setup.amplitude);
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random), 3);
    for (int k = 0; k < 6; k++) bench.shot(start, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    const Shot &first = bench.shots[0];
    check(!first.missing && !first.clipped, "trial %d: first shot flagged missing %d clipped %d",
          trial, first.missing, first.clipped);
    check(first.result_seen, "trial %d: no timing result for the first shot", trial);
    double error = std::fabs(first.estimate - start);
    if (error > worst) worst = error;
    check(error <= 1.0, "trial %d: first shot code start %.2f, truth %.2f", trial, first.estimate,
          start);
  }
  std::printf("launch three clocks after reset, %d trials: first code start at most %.3f "
              "samples off, latency at most %d clocks\n",
              trials, worst, latency_worst);
  return 0;
}

// code start leaves the locked window, then a jump inside it
int case_reacquire(Bench &bench) {
  bench.reset(12e3, 0.5);
  double start = bench.setup.mod_delay + 1.6;
  int miss_limit = (bench.setup.search >> 24) & 15;
  int latency_worst = -1000;
  const int moved = 12;
  const int jumped = 40;
  const int shots = 56;
  for (int k = 0; k < shots; k++) {
    double now = start + (k >= moved ? 48.0 : 0.0) + (k >= jumped ? 16.0 : 0.0);
    bench.shot(now, bench.setup.amplitude);
  }
  check_publications(bench, latency_worst);
  int32_t freq_before = bench.shots[moved - 1].track_freq_after;
  check(bench.shots[moved - 1].locked_after, "not locked before the move");
  int misses = 0;
  int unlock_shot = -1;
  int relock_shot = -1;
  for (int k = moved; k < jumped; k++) {
    const Shot &shot = bench.shots[k];
    if (shot.missing) misses++;
    if (unlock_shot < 0 && !shot.locked_after) {
      unlock_shot = k;
      check(shot.track_freq_after == freq_before, "frequency lost at unlock");
    }
    if (unlock_shot >= 0 && relock_shot < 0 && shot.locked_after) relock_shot = k;
    if (unlock_shot < 0) check(shot.missing && !shot.jump, "shot %d before unlock not missing", k);
  }
  check(unlock_shot == moved + miss_limit - 1, "unlocked at shot %d, expected %d", unlock_shot,
        moved + miss_limit - 1);
  check(relock_shot > 0 && relock_shot <= unlock_shot + 4, "locked again at shot %d",
        relock_shot);
  const Shot &settled = bench.shots[jumped - 1];
  check(std::fabs(settled.track_delay_after - (start + 48.0)) <= 2.5,
        "held delay %d after re-acquisition, start %.2f", settled.track_delay_after, start + 48.0);
  check(std::fabs(bench.freq_error_hz(settled.track_freq_after)) < 3000.0,
        "frequency after re-acquisition off by %.0f Hz", bench.freq_error_hz(settled.track_freq_after));
  const Shot &jump = bench.shots[jumped];
  check(jump.jump && !jump.missing && !jump.update, "shot %d jump %d missing %d", jumped, jump.jump,
        jump.missing);
  check(!jump.locked_after, "locked after the jump");
  int jump_relock = -1;
  for (int k = jumped + 1; k + 1 < shots; k++) {
    check(!bench.shots[k].jump, "second jump at shot %d", k);
    if (jump_relock < 0 && bench.shots[k].locked_after) jump_relock = k;
  }
  check(jump_relock > 0 && jump_relock <= jumped + 4, "locked again at shot %d after the jump",
        jump_relock);
  const Shot &last = bench.shots[shots - 2];
  check(std::fabs(last.track_delay_after - (start + 64.0)) <= 2.5, "held delay %d at the end",
        last.track_delay_after);
  std::printf("start moved 6 chips at shot %d: %d bursts missing, unlocked at shot %d, locked "
              "again at shot %d, frequency kept\n",
              moved, misses, unlock_shot, relock_shot);
  std::printf("start moved 2 chips at shot %d: jump flagged, locked again at shot %d\n", jumped,
              jump_relock);
  return 0;
}

// check table of the coarse correlator, worked out from the on-time dumps
// of the reference lane: peak, energy and the whole-code figures of the
// winning start as the units compare them
struct BurstChecks {
  bool complete = false;
  int lag = 0;
  int64_t peak = 0;
  int64_t energy = 0;
  int64_t size = 0;      // C
  int64_t spread = 0;    // S
  int64_t halves[2] = {};
  int64_t segments[3] = {};  // |G(m)|, those of the code length only
  const char *failed = "";
  bool missing = false;
};

int64_t magnitude(int64_t re, int64_t im) {
  int64_t large = std::max(std::llabs(re), std::llabs(im));
  int64_t small = std::min(std::llabs(re), std::llabs(im));
  return large + (small >> 1);
}

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
  int64_t size() const { return magnitude(re, im); }
};

// x(j) from dump first on against count chips of a pattern
Complex correlate(const Shot &shot, const std::vector<int> &pattern, int first, int from,
                  int count) {
  Complex sum;
  for (int chip = 0; chip < count; chip++) {
    sum.re += pattern[from + chip] * (shot.dumps[first + chip].first >> 4);
    sum.im += pattern[from + chip] * (shot.dumps[first + chip].second >> 4);
  }
  return sum;
}

BurstChecks burst_checks(const Bench &bench, const Shot &shot) {
  BurstChecks checks;
  int window = shot.window;
  int chips = 1 << bench.setup.code_log2;
  int segments = chips >= 256 ? chips / 256 + 1 : 1;
  if ((int)shot.dumps.size() < 2 * window + 64 * segments) return checks;
  checks.complete = true;
  std::vector<int> reference(64);
  for (int chip = 0; chip < 64; chip++) reference[chip] = bench.chip_value(shot, chip);
  int64_t best = -1;
  int first = 0;
  for (int start = 0; start <= 2 * window; start++) {
    int64_t size = correlate(shot, reference, start, 0, 64).size();
    if (size > best) {
      best = size;
      first = start;
    }
  }
  checks.lag = first - window;
  checks.size = best;
  checks.peak = best >> 2;

  // whole code in the window of the winning start, from the block of dump
  // first - 1 on; the dumps before dump 0 count as 0
  for (int dump = first > 0 ? (first - 1) / 8 * 8 : 0; dump <= first + 63; dump++)
    checks.spread += magnitude(shot.dumps[dump].first >> 4, shot.dumps[dump].second >> 4);
  checks.energy = checks.spread >> 2;
  checks.halves[0] = correlate(shot, reference, first, 0, 32).size();
  checks.halves[1] = correlate(shot, reference, first + 32, 32, 32).size();
  Complex before = correlate(shot, reference, first, 0, 64);
  checks.segments[0] = before.size();
  bool segments_passed = true;
  for (int segment = 1; segment < segments; segment++) {
    const std::vector<int> &pattern = segment == 1 ? bench.code_b[6] : bench.code_a[6];
    Complex now = correlate(shot, pattern, first + 64 * segment, 0, 64);
    checks.segments[segment] = now.size();
    int64_t same = magnitude(before.re + now.re, before.im + now.im);
    int64_t opposite = magnitude(before.re - now.re, before.im - now.im);
    segments_passed = segments_passed && 2 * now.size() >= best && same > opposite;
    before = now;
  }

  if (checks.energy < bench.setup.energy_min) {
    checks.failed = "energy";
  } else if (checks.peak < bench.setup.peak_min) {
    checks.failed = "peak";
  } else if (8 * best <= 5 * checks.spread) {
    checks.failed = "spread";
  } else if (4 * checks.halves[0] < best || 4 * checks.halves[1] < best) {
    checks.failed = "half";
  } else if (!segments_passed) {
    checks.failed = "segment";
  }
  checks.missing = *checks.failed != 0;
  return checks;
}

// every shot of a run with starts on whole chips against the loop rules,
// and every missing flag against the check table on the recorded dumps
unsigned compare_rules(Bench &bench, const char *run, bool flags_only = false) {
  mth::TimingBank bank;
  bank.mod_delay = bench.setup.mod_delay;
  bank.code_log2 = unsigned(bench.setup.code_log2);
  bank.search = bench.setup.search;
  bank.loop = uint32_t(bench.setup.loop);
  bank.burst_energy = bench.setup.energy_min;
  bank.burst_peak = bench.setup.peak_min;
  mth::TimingRules rules(3.0 * bench.setup.amplitude);
  unsigned moved = 0;
  for (size_t k = 0; k + 1 < bench.shots.size(); k++) {
    const Shot &shot = bench.shots[k];
    mth::TimingVerdict verdict =
        rules.launch(bank, shot.code_b, uint32_t(k / 2), std::llround(shot.start));
    moved += verdict.moved;
    bool same = shot.missing == verdict.missing && shot.jump == verdict.jump &&
                shot.update == verdict.update && shot.locked_after == rules.locked() &&
                !shot.clipped && shot.locked_at_launch == verdict.locked_at_launch;
    if (!flags_only)
      same = same && shot.ref_delay + 8 * shot.window == verdict.predicted &&
             shot.held == verdict.held && shot.window == verdict.window;
    if (!flags_only) same = same && shot.track_delay_after == rules.held();
    check(same, "%s, shot %zu: R %d W' %d H %d locked %d missing %d jump %d update %d locked "
          "after %d H after %d, model %lld %lld %lld %d %d %d %d %d %lld", run, k,
          shot.ref_delay + 8 * shot.window, shot.window, shot.held, shot.locked_at_launch,
          shot.missing, shot.jump, shot.update, shot.locked_after, shot.track_delay_after,
          (long long)verdict.predicted, (long long)verdict.window, (long long)verdict.held,
          verdict.locked_at_launch, verdict.missing, verdict.jump, verdict.update, rules.locked(),
          (long long)rules.held());
    check(!verdict.marginal, "%s, shot %zu: a check of the model lies near its threshold", run, k);
    if (!bench.record_dumps) continue;
    BurstChecks checks = burst_checks(bench, shot);
    check(checks.complete, "%s, shot %zu: %zu on-time dumps for a window of %d", run, k,
          shot.dumps.size(), shot.window);
    if (!checks.complete) continue;
    check(checks.missing == shot.missing,
          "%s, shot %zu: peak %lld at L %d, energy %lld, missing %d (check table %d)", run, k,
          (long long)checks.peak, checks.lag, (long long)checks.energy, shot.missing,
          checks.missing);
    if (!checks.missing && !shot.clipped)
      check(checks.lag == verdict.lag, "%s, shot %zu: peak at L %d, model %lld", run, k,
            checks.lag, (long long)verdict.lag);
    if (verbose || shot.missing)
      std::printf("%s, shot %zu: R %lld W' %lld start %+lld chips, peak %lld at L %d, energy "
                  "%lld (%.2f), C %lld S %lld halves %lld %lld segments %lld %lld %lld, missing "
                  "%d (%s), model peak %lld, energy %lld and S %lld chips\n",
                  run, k, (long long)verdict.predicted, (long long)verdict.window,
                  (long long)verdict.offset, (long long)checks.peak, checks.lag,
                  (long long)checks.energy,
                  checks.energy ? double(checks.peak) / double(checks.energy) : 0.0,
                  (long long)checks.size, (long long)checks.spread, (long long)checks.halves[0],
                  (long long)checks.halves[1], (long long)checks.segments[0],
                  (long long)checks.segments[1], (long long)checks.segments[2], shot.missing,
                  checks.failed, (long long)verdict.peak_chips, (long long)verdict.energy_chips,
                  (long long)verdict.spread_chips);
  }
  return moved;
}

// energy check against the check table, with bursts from below to above
// the threshold; the peak threshold is 0, so a missing burst is one that
// fails the energy check
int case_energy(Bench &bench) {
  bench.record_dumps = true;
  bench.reset(23e3, 0.3);
  double start = bench.setup.mod_delay + 1.7;
  int latency_worst = -1000;
  const int shots = 60;
  for (int k = 0; k < shots; k++) {
    double scale = 0.5 + 0.05 * ((k * 7) % 20);
    bench.shot(start, bench.setup.amplitude * scale);
  }
  check_publications(bench, latency_worst);
  int passed = 0;
  int failed = 0;
  int64_t lowest = INT64_MAX;
  int64_t highest = 0;
  for (int k = 0; k + 1 < shots; k++) {
    const Shot &shot = bench.shots[k];
    BurstChecks checks = burst_checks(bench, shot);
    check(checks.complete, "shot %d: %zu on-time dumps for a window of %d", k, shot.dumps.size(),
          shot.window);
    bool enough = checks.energy >= bench.setup.energy_min;
    check(shot.missing == !enough, "shot %d: energy %lld, threshold %d, missing %d", k,
          (long long)checks.energy, bench.setup.energy_min, shot.missing);
    if (enough) passed++; else failed++;
    lowest = std::min(lowest, checks.energy);
    highest = std::max(highest, checks.energy);
  }
  std::printf("energy check: %d bursts passed and %d failed a threshold of %d, energies %lld to "
              "%lld\n",
              passed, failed, bench.setup.energy_min, (long long)lowest, (long long)highest);
  check(passed > 0 && failed > 0, "both outcomes of the energy check were not exercised");
  return 0;
}

// MOD_DELAY and the code start at base, then a step of 1 to 8 chips at the
// A launch of shot 8, later or earlier
int case_steps(Bench &bench, int base, int direction) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.setup.mod_delay = base;
  bench.record_dumps = true;
  for (int chips = 1; chips <= 8; chips++) {
    int step = direction * 8 * chips;
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 20; k++) bench.shot(base + (k >= 8 ? step : 0), bench.setup.amplitude);
    check_publications(bench, latency_worst);
    char run[40];
    std::snprintf(run, sizeof run, "step %+d", step);
    compare_rules(bench, run);
    check(bench.shots[8].jump, "%s: no jump at shot 8", run);
  }
  std::printf("MOD_DELAY %d, steps of %s1 to 8 chips at shot 8, every shot against the loop "
              "rules\n", base, direction > 0 ? "+" : "-");
  return 0;
}

// MOD_DELAY and the code start of 12 to 16 chips, the first A predicted
// with the reset MOD_DELAY of 64
int case_start(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.record_dumps = true;
  for (int base = 96; base <= 128; base += 8) {
    bench.setup.mod_delay = base;
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 10; k++) bench.shot(base, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    char run[40];
    std::snprintf(run, sizeof run, "MOD_DELAY %d", base);
    compare_rules(bench, run);
  }
  std::printf("MOD_DELAY and code start of 96 to 128 samples from reset, every shot against the "
              "loop rules\n");
  return 0;
}

// Every burst published without a flag must carry the launch phase of its
// own code. The launch-phase target of 10 mrad rms is met with a wide margin
// at 30 dB, and a grid one chip off the code gives an error of the order of
// a tenth of a turn, so 0.01 turn (63 mrad) separates the two.
constexpr double PHASE_BOUND_TURNS = 0.01;

double unflagged_phase_worst(Bench &bench, const char *run) {
  double worst = 0.0;
  for (size_t k = 0; k + 1 < bench.shots.size(); k++) {
    const Shot &shot = bench.shots[k];
    if (!shot.published || shot.missing || shot.clipped || shot.jump || !shot.locked_at_launch)
      continue;
    double error = wrap_pi(TWO_PI * shot.phase / 65536.0 - bench.truth_phase(shot)) / TWO_PI;
    worst = std::max(worst, std::fabs(error));
    check(std::fabs(error) <= PHASE_BOUND_TURNS, "%s, shot %zu: launch phase %.4f turn off, "
          "bound %.2f", run, k, error, PHASE_BOUND_TURNS);
  }
  return worst;
}

// Locked window of 5 chips at 64 chips and the reset thresholds. The start
// moves 5 chips earlier at an A, which is a jump, and R becomes 24, so
// W' = min(W, N - 56, floor(R / 8)) = 3. It returns to 64 samples 8 shots
// later, 5 chips after the prediction and outside the window: bursts with
// energy and only a partial correlation, missing, and timing unlocks at the
// miss limit. A move back to 24 samples locks timing again.
int case_grid_outside(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.setup.search = 0x04020510;
  bench.setup.energy_min = 0x100;
  bench.setup.peak_min = 0x100;
  bench.record_dumps = true;
  const int early = 8, back = 16, again = 32, shots = 44;
  bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
  for (int k = 0; k < shots; k++) {
    bool moved = (k >= early && k < back) || k >= again;
    bench.shot(moved ? 24.0 : 64.0, bench.setup.amplitude);
  }
  check_publications(bench, latency_worst);
  compare_rules(bench, "outside");
  double worst = unflagged_phase_worst(bench, "outside");

  int missing = 0, unlocked_at = -1, relocked_at = -1;
  double ratio = 0.0;
  for (int k = back; k < again; k++) {
    const Shot &shot = bench.shots[k];
    missing += shot.missing;
    if (unlocked_at < 0 && !shot.locked_after) unlocked_at = k;
    check(shot.missing && !shot.jump && !shot.update, "shot %d outside the window: missing %d "
          "jump %d update %d", k, shot.missing, shot.jump, shot.update);
    BurstChecks checks = burst_checks(bench, shot);
    if (checks.energy) ratio = std::max(ratio, double(checks.peak) / double(checks.energy));
  }
  for (int k = again; k + 1 < shots && relocked_at < 0; k++)
    if (bench.shots[k].locked_after) relocked_at = k;
  int limit = (bench.setup.search >> 24) & 15;
  check(bench.shots[early].jump && bench.shots[back - 1].locked_after,
        "step to 24 samples: jump %d, locked before the return %d", bench.shots[early].jump,
        bench.shots[back - 1].locked_after);
  check(unlocked_at == back + limit - 1, "unlocked at shot %d, expected %d", unlocked_at,
        back + limit - 1);
  check(relocked_at == again, "locked again at shot %d, expected %d", relocked_at, again);
  std::printf("start 5 chips outside W' = 3: %d bursts missing, peak at most %.3f of the "
              "energy, unlocked at shot %d (miss limit %d), locked again at shot %d; unflagged "
              "launch phases at most %.4f turn off\n",
              missing, ratio, unlocked_at, limit, relocked_at, worst);
  return 0;
}

// Steps inside the jump tolerance at an A: 16 samples later with a
// tolerance of 52, and 8 samples earlier with a tolerance of 9. The A is
// found off its predicted chip while locked, so it is published as a jump,
// the loop takes the whole error and timing stays locked.
int case_grid_tolerance(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.setup.energy_min = 0x100;
  bench.setup.peak_min = 0x100;
  bench.record_dumps = true;
  const struct {
    uint32_t search;
    int step;
  } runs[] = {{0x04340810, 16}, {0x04090810, -8}};
  const int moved = 8, shots = 20;
  for (const auto &run : runs) {
    bench.setup.search = run.search;
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < shots; k++) bench.shot(64.0 + (k >= moved ? run.step : 0), bench.setup.amplitude);
    check_publications(bench, latency_worst);
    char name[40];
    std::snprintf(name, sizeof name, "step %+d, tolerance %u", run.step, run.search >> 16 & 0xFF);
    unsigned off_grid = compare_rules(bench, name);
    double worst = unflagged_phase_worst(bench, name);
    const Shot &step = bench.shots[moved];
    check(off_grid == 1 && step.jump && !step.update && step.locked_after,
          "%s: %u bursts off the chip grid, shot %d jump %d update %d locked %d", name, off_grid,
          moved, step.jump, step.update, step.locked_after);
    for (int k = moved + 1; k + 1 < shots; k++)
      check(!bench.shots[k].jump && bench.shots[k].update, "%s: shot %d jump %d update %d", name,
            k, bench.shots[k].jump, bench.shots[k].update);
    std::printf("%s: shot %d jump %d, held delay %d after it, locked %d; unflagged launch "
                "phases at most %.4f turn off\n",
                name, moved, step.jump, step.track_delay_after, step.locked_after, worst);
  }
  return 0;
}

// Runs with the code start outside the search window on a sidelobe or on a
// repeat of the first 64 chips. Every burst is compared with the loop rules
// and the check table, and the shots of a run are laid out as
// [0, first) at base, [first, last) at moved and from last on at base.
struct OutsideRun {
  const char *name;
  int base;
  int moved;
  int first;
  int last;
  int shots;
  double offset_hz;
};

// what the bursts outside the window gave
struct OutsideTally {
  int missing = 0;
  int energy_low = 0;
  double ratio = 0.0;  // C / S at most, over bursts that passed the energy check
  double half = 0.0;   // the smaller half over C at most
  std::string failed;
};

OutsideTally run_outside(Bench &bench, const OutsideRun &run) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.record_dumps = true;
  bench.reset(run.offset_hz, TWO_PI * unit(bench.random));
  for (int k = 0; k < run.shots; k++) {
    bool moved = k >= run.first && k < run.last;
    bench.shot(moved ? run.moved : run.base, bench.setup.amplitude);
  }
  check_publications(bench, latency_worst);
  compare_rules(bench, run.name);
  unflagged_phase_worst(bench, run.name);

  // outside the window, unlocked at the miss limit of the check table
  OutsideTally tally;
  int limit = (bench.setup.search >> 24) & 15;
  int misses = 0;
  bool locked = run.first > 0 && bench.shots[run.first - 1].locked_after;
  for (int k = run.first; k < run.last; k++) {
    const Shot &shot = bench.shots[k];
    check(shot.missing && !shot.jump && !shot.update,
          "%s, shot %d outside the window: missing %d jump %d update %d", run.name, k,
          shot.missing, shot.jump, shot.update);
    BurstChecks checks = burst_checks(bench, shot);
    bool energy_low = checks.energy < bench.setup.energy_min;
    if (!energy_low && limit && ++misses == limit) {
      locked = false;
      misses = 0;
    }
    check(shot.locked_after == locked, "%s, shot %d outside the window: locked %d, expected %d",
          run.name, k, shot.locked_after, locked);
    tally.missing += shot.missing;
    if (energy_low) {
      tally.energy_low++;
      continue;
    }
    if (checks.spread > 0)
      tally.ratio = std::max(tally.ratio, double(checks.size) / double(checks.spread));
    if (checks.size > 0)
      tally.half = std::max(tally.half, double(std::min(checks.halves[0], checks.halves[1])) /
                                            double(checks.size));
    if (tally.failed.find(checks.failed) == std::string::npos)
      tally.failed += std::string(tally.failed.empty() ? "" : " ") + checks.failed;
  }

  // back in the window: locked at once, every burst updates
  for (int k = run.last; k + 1 < run.shots; k++) {
    const Shot &shot = bench.shots[k];
    check(!shot.missing && !shot.jump && shot.update && shot.locked_after,
          "%s, shot %d back in the window: missing %d jump %d update %d locked %d", run.name, k,
          shot.missing, shot.jump, shot.update, shot.locked_after);
  }
  std::printf("%s: %d of %d bursts outside the window missing, %d on the energy check, check "
              "table of the others %s, C / S at most %.2f, smaller half at most %.2f of C; "
              "locked again at shot %d\n",
              run.name, tally.missing, run.last - run.first, tally.energy_low,
              tally.failed.empty() ? "none" : tally.failed.c_str(), tally.ratio, tally.half,
              run.last);
  return tally;
}

// locked runs: timing is locked before the move
void run_locked_outside(Bench &bench, const OutsideRun &run) {
  run_outside(bench, run);
  check(bench.shots[run.first - 1].locked_after, "%s: not locked before the move", run.name);
}

// N 64 at W' 8, start 45 chips later at the A of pair 4 for four pairs
int case_sidelobe(Bench &bench) {
  bench.setup.mod_delay = 64;
  OutsideRun run{"45 chips later", 64, 64 + 8 * 45, 8, 16, 28, -98e3};
  run_locked_outside(bench, run);
  return 0;
}

// N 64 at W' 8, steps of 33 to 64 chips later, one run per step
int case_sidelobe_sweep(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  bench.setup.mod_delay = 64;
  int runs = 0;
  for (int chips = 33; chips <= 64; chips++) {
    char name[40];
    std::snprintf(name, sizeof name, "%d chips later", chips);
    OutsideRun run{name, 64, 64 + 8 * chips, 8, 16, 24, offset(bench.random)};
    run_locked_outside(bench, run);
    runs++;
  }
  std::printf("%d steps of 33 to 64 chips later at W' 8\n", runs);
  return 0;
}

// N 256 from MOD_DELAY 1088: 128 chips earlier, onto the repeat of the
// first 64 chips, and 128 chips later. N 512 from MOD_DELAY 3136: 128, 256
// and 384 chips earlier.
int case_repeat(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  int chips = 1 << bench.setup.code_log2;
  if (chips == 256) {
    bench.setup.mod_delay = 1088;
    bench.setup.period = 3576;
    OutsideRun earlier{"128 chips earlier", 1088, 64, 8, 16, 28, 99e3};
    run_locked_outside(bench, earlier);
    // the later code runs past the grid period of the first run
    bench.setup.period = 4400;
    OutsideRun later{"128 chips later", 1088, 1088 + 1024, 8, 16, 28, offset(bench.random)};
    run_locked_outside(bench, later);
  } else {
    bench.setup.mod_delay = 3136;
    bench.setup.period = 7600;
    const int steps[] = {128, 256, 384};
    for (int step : steps) {
      char name[40];
      std::snprintf(name, sizeof name, "%d chips earlier", step);
      double hz = step == 256 ? -97e3 : offset(bench.random);
      OutsideRun run{name, 3136, 3136 - 8 * step, 8, 16, 28, hz};
      run_locked_outside(bench, run);
    }
  }
  return 0;
}

// From reset with the start outside the unlocked window: on the 45-chip
// sidelobe at 64 chips, and on the repeat 128 chips earlier at 256 chips
// and 384 chips earlier at 512 chips. Timing must stay unlocked until the
// start comes back at shot 12, an A, and lock there.
int case_outside_unlocked(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  const struct {
    int code_log2;
    int mod_delay;
    int moved;
    int period;
    double offset_hz;
  } runs[] = {{6, 64, 64 + 8 * 45, 1554, 96e3},
              {8, 1600, 1600 - 8 * 128, 4000, offset(bench.random)},
              {9, 3648, 3648 - 8 * 384, 8200, offset(bench.random)}};
  for (const auto &setting : runs) {
    bench.setup.code_log2 = setting.code_log2;
    bench.setup.mod_delay = setting.mod_delay;
    bench.setup.period = setting.period;
    char name[60];
    std::snprintf(name, sizeof name, "%d chips, start %d from reset", 1 << setting.code_log2,
                  setting.moved);
    OutsideRun run{name, setting.mod_delay, setting.moved, 0, 12, 24, setting.offset_hz};
    run_outside(bench, run);
  }
  return 0;
}

// N 64 at W' 5 from reset, 20 dB and +100 kHz, with the start 66 chips
// before the prediction, so that the last three chips of the code fall on
// dumps 0 to 2 of the window. Every burst must be missing and timing must
// never lock. The first pair is searched at the reset MOD_DELAY of 64, which
// would find the code, so its code starts after that window instead.
int case_code_end(Bench &bench, int bursts) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.setup.search = 0x04020505;
  bench.setup.mod_delay = 600;
  bench.record_dumps = true;
  bench.reset(100e3, TWO_PI * unit(bench.random));
  const int lead = 2;
  for (int k = 0; k <= lead + bursts; k++)
    bench.shot(k < lead ? 700 : 600 - 8 * 66, bench.setup.amplitude);
  check_publications(bench, latency_worst);
  compare_rules(bench, "66 chips before");

  int energy_low = 0, lags[3] = {}, other_lags = 0;
  std::string failed;
  double ratio = 0.0;
  for (int k = 0; k < lead + bursts; k++) {
    const Shot &shot = bench.shots[k];
    check(shot.missing && !shot.jump && !shot.update && !shot.locked_after,
          "shot %d: missing %d jump %d update %d locked %d", k, shot.missing, shot.jump,
          shot.update, shot.locked_after);
    if (k < lead) continue;
    BurstChecks checks = burst_checks(bench, shot);
    int start = checks.lag + shot.window;
    if (start < 3) lags[start]++; else other_lags++;
    if (checks.energy < bench.setup.energy_min) {
      energy_low++;
      continue;
    }
    if (checks.spread > 0) ratio = std::max(ratio, double(checks.size) / double(checks.spread));
    if (failed.find(checks.failed) == std::string::npos)
      failed += std::string(failed.empty() ? "" : " ") + checks.failed;
  }
  std::printf("66 chips before the prediction at W' %d: %d bursts, %d failed the energy check, "
              "check table of the others %s, C / S at most %.2f; winning start 0, 1, 2 and later "
              "%d %d %d %d\n",
              bench.shots[lead].window, bursts, energy_low, failed.empty() ? "none" : failed.c_str(),
              ratio, lags[0], lags[1], lags[2], other_lags);
  return 0;
}

// N 256 and 512 from reset at an unlocked half-width of 63, the start 62
// and 63 chips after the prediction. The first pair is searched at the reset
// MOD_DELAY of 64 and W' 8, far before the code, and is missing. The A of
// pair 1 is found at the lag of the start, its B with the A's delay and
// window as well, and the A of pair 2 locks timing. The 63-chip runs are at
// 40 dB, because the dumps W' to W' + 63 then hold one chip and too little
// noise to pass BURST_ENERGY, which the energy must not depend on.
int case_late_in_window(Bench &bench) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.setup.search = 0x0402083F;
  bench.record_dumps = true;
  const struct {
    int code_log2;
    int mod_delay;
    int period;
    int chips;
    double snr_db;
  } runs[] = {{8, 1088, 4400, 62, 30.0}, {8, 1088, 4400, 63, 40.0}, {9, 3136, 8200, 62, 30.0},
              {9, 3136, 8200, 63, 40.0}};
  const int found = 2, locked = 4, shots = 14;
  for (const auto &setting : runs) {
    bench.setup.code_log2 = setting.code_log2;
    bench.setup.mod_delay = setting.mod_delay;
    bench.setup.period = setting.period;
    bench.setup.snr_db = setting.snr_db;
    double hz = offset(bench.random);
    bench.reset(hz, TWO_PI * unit(bench.random));
    for (int k = 0; k < shots; k++)
      bench.shot(setting.mod_delay + 8 * setting.chips, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    char name[80];
    std::snprintf(name, sizeof name, "%d chips, %d chips late at %.0f dB and %+.0f Hz",
                  1 << setting.code_log2, setting.chips, setting.snr_db, hz);
    compare_rules(bench, name);

    for (int k = 0; k < shots - 1; k++) {
      const Shot &shot = bench.shots[k];
      BurstChecks checks = burst_checks(bench, shot);
      if (k < found) {
        check(shot.missing && !shot.locked_after, "%s, shot %d before the code: missing %d "
              "locked %d", name, k, shot.missing, shot.locked_after);
      } else if (k < locked) {
        check(!shot.missing && shot.window == 63 && checks.lag == setting.chips &&
              !shot.locked_after, "%s, shot %d: missing %d at W' %d and L %d, locked %d", name,
              k, shot.missing, shot.window, checks.lag, shot.locked_after);
      } else {
        check(!shot.missing && !shot.jump && shot.update && shot.locked_after,
              "%s, shot %d: missing %d jump %d update %d locked %d", name, k, shot.missing,
              shot.jump, shot.update, shot.locked_after);
      }
    }
    BurstChecks late = burst_checks(bench, bench.shots[found]);
    std::printf("%s: shot %d found at L %d of W' %d with energy %lld, locked from shot %d\n",
                name, found, late.lag, bench.shots[found].window, (long long)late.energy,
                locked);
  }
  return 0;
}

// pair phasor: a carrier with no offset and no noise gives A and B equal
// launch phases, and the phasor must then be exactly one
int case_phasor(Bench &bench) {
  int latency_worst = -1000;
  int equal = 0;
  int pairs = 0;
  for (int trial = 0; trial < 8; trial++) {
    bench.reset(0.0, 0.8 * trial);
    for (int k = 0; k < 12; k++) bench.shot(bench.setup.mod_delay + 0.5 * trial, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    for (int k = 7; k + 1 < 12; k += 2) {
      const Shot &a = bench.shots[k - 1];
      const Shot &b = bench.shots[k];
      check(a.update && b.update, "trial %d pair %d not used", trial, k / 2);
      pairs++;
      if (a.phase == b.phase) equal++;
    }
  }
  std::printf("phasor: %d of %d pairs with equal launch phases, each gave exactly (16384, 0)\n",
              equal, pairs);
  check(equal > 0, "no pair with equal launch phases, the exact-one rule was not exercised");
  return 0;
}

// the load of the average: the first burst that updates the loops after a
// reset sets the average to its own estimate
void check_first_load(Bench &bench, const char *what) {
  for (size_t k = 0; k + 1 < bench.shots.size(); k++) {
    const Shot &shot = bench.shots[k];
    if (!shot.update) continue;
    check(shot.average_after == shot.track_freq_after, "%s: first estimate %d, average %d", what,
          shot.track_freq_after, shot.average_after);
    return;
  }
  check(false, "%s: no burst updated the loops", what);
}

// frequency average: exact against its model over acquisitions, bad bursts
// and jumps, then its noise against the held frequency's at a 5 kHz laser
int case_average(Bench &bench, int noise_shots) {
  std::uniform_real_distribution<double> offset(-100e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.average_checked = true;

  // acquisitions from reset
  for (int trial = 0; trial < 6; trial++) {
    double start = bench.setup.mod_delay + (unit(bench.random) - 0.5) * 40.0;
    if (trial > 0) {
      int cut = bench.setup.mod_delay + (int)(unit(bench.random) * 8 * (64 + 16));
      bench.cut_shot(start, bench.setup.amplitude, cut);
    }
    bench.reset(offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 16; k++) bench.shot(start, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    check_first_load(bench, "acquisition");
  }

  // missing bursts before the first estimate, then missing and clipped ones
  bench.reset(37e3, 1.0);
  double start = bench.setup.mod_delay + 3.3;
  for (int k = 0; k < 28; k++) {
    double amplitude = bench.setup.amplitude;
    if (k < 2 || k == 10 || k == 17) amplitude = 0.0;
    if (k == 13 || k == 20) amplitude = 12000.0;
    bench.shot(start, amplitude);
  }
  check_publications(bench, latency_worst);
  check_first_load(bench, "missing first bursts");
  int missing = 0;
  int clipped = 0;
  for (int k = 0; k + 1 < 28; k++) {
    missing += bench.shots[k].missing;
    clipped += bench.shots[k].clipped;
  }
  check(bench.shots[0].missing && bench.shots[1].missing, "first two bursts not missing");
  check(missing >= 4 && clipped == 2, "%d missing and %d clipped bursts", missing, clipped);

  // code start out of the window, then a jump
  uint32_t search = bench.setup.search;
  bench.setup.search = 0x04020210;
  bench.reset(12e3, 0.5);
  int jumps = 0;
  for (int k = 0; k < 56; k++) {
    double now = start + (k >= 12 ? 48.0 : 0.0) + (k >= 40 ? 16.0 : 0.0);
    bench.shot(now, bench.setup.amplitude);
  }
  check_publications(bench, latency_worst);
  for (int k = 0; k + 1 < 56; k++) jumps += bench.shots[k].jump;
  check(jumps > 0, "no jump flagged");
  bench.setup.search = search;
  const AverageTally &tally = bench.tally;
  std::printf("average against its model: %d loads, %d steps, %d bursts held (bad-burst run %d "
              "missing and %d clipped, jump run %d jumps)\n",
              tally.loads, tally.steps, tally.holds, missing, clipped, jumps);
  std::printf("  %d negative and %d positive averages, output ties %d positive and %d negative\n",
              tally.negative, tally.positive, tally.output_ties[0], tally.output_ties[1]);
  check(tally.loads == 8, "%d loads of the average, 8 resets", tally.loads);
  check(tally.holds >= missing + clipped + jumps, "%d bursts held, %d flagged", tally.holds,
        missing + clipped + jumps);
  check(tally.negative > 0 && tally.positive > 0,
        "average of one sign only, %d negative and %d positive", tally.negative, tally.positive);

  // steady offset, laser frequency noise over the tap path
  bench.setup.linewidth_hz = 5000.0;
  bench.setup.tap_delay = 64;
  const double steady = 23e3;
  const int settle = 320;
  bench.reset(steady, 2.1);
  start = bench.setup.mod_delay + 2.0;
  for (int k = 0; k < noise_shots; k++) bench.shot(start, bench.setup.amplitude);
  check_publications(bench, latency_worst);
  Stats held_error;
  Stats average_error;
  for (int k = settle; k + 1 < noise_shots; k++) {
    const Shot &shot = bench.shots[k];
    check(shot.update, "shot %d did not update the loops", k);
    held_error.add(bench.freq_error_hz(shot.track_freq_after));
    average_error.add(bench.freq_error_hz(shot.average_after));
  }
  // an average that moves by 1/64 of the error passes 1/127 of a white
  // input's power
  double expected = 1.0 / std::sqrt(127.0);
  double ratio = average_error.rms() / held_error.rms();
  std::printf("%.0f Hz laser over a %d-sample tap, offset %.0f Hz, %d bursts after %d:\n",
              bench.setup.linewidth_hz, bench.setup.tap_delay, steady, held_error.count, settle);
  std::printf("  held frequency error %.0f Hz rms (mean %.0f Hz)\n", held_error.rms(),
              held_error.mean());
  std::printf("  average error %.0f Hz rms (mean %.0f Hz)\n", average_error.rms(),
              average_error.mean());
  std::printf("  rms ratio %.3f, %.3f for white estimates\n", ratio, expected);
  check(held_error.count == noise_shots - settle - 1, "%d bursts measured", held_error.count);
  check(ratio < 0.2, "average error %.0f Hz rms against %.0f Hz for the held frequency",
        average_error.rms(), held_error.rms());
  return 0;
}

// restarts of the update count by kind
void report_restarts(const AverageTally &tally) {
  std::printf("  restarts: shift raised with the count at or below 2^min %d, above %d; "
              "lowered at or below %d, above %d\n",
              tally.restarts[1][0], tally.restarts[1][1], tally.restarts[0][0],
              tally.restarts[0][1]);
  std::printf("  restarting launches in the clock of an update, one and two clocks after it:");
  for (int offset = 0; offset < 3; offset++) std::printf(" %d", tally.restart_near_update[offset]);
  std::printf("\n");
  for (int raised = 0; raised < 2; raised++) {
    for (int above = 0; above < 2; above++) {
      check(tally.restarts[raised][above] > 0, "no restart with the shift %s and the count %s 2^min",
            raised ? "raised" : "lowered", above ? "above" : "at or below");
    }
  }
}

// the average's shift and rounding against the model: the shift limit drawn
// anew for every burst after eight resets at offsets of both signs, then a ramp
// at a limit of 15, a limit of 8 from 560 updates on and random limits again
int case_average_shift(Bench &bench) {
  std::uniform_real_distribution<double> offset(20e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.average_checked = true;

  // short runs from reset
  bench.setup.random_shift = true;
  for (int trial = 0; trial < 8; trial++) {
    double start = bench.setup.mod_delay + (unit(bench.random) - 0.5) * 40.0;
    double sign = trial % 2 ? -1.0 : 1.0;
    bench.reset(sign * offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 24; k++) bench.shot(start, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    check_first_load(bench, "random limits");
  }

  // long run
  bench.setup.random_shift = false;
  bench.setup.laser_average = 15;
  bench.reset(-41e3, 0.7);
  double start = bench.setup.mod_delay + 1.4;
  for (int k = 0; k < 1100; k++) {
    if (k == 560) bench.setup.laser_average = 8;
    if (k == 900) bench.setup.random_shift = true;
    bench.shot(start, bench.setup.amplitude);
  }
  check_publications(bench, latency_worst);
  int updates = 0;
  for (int k = 0; k + 1 < 1100; k++) updates += bench.shots[k].update;

  const AverageTally &tally = bench.tally;
  std::printf("average against its model: %d loads, %d steps, %d bursts held, %d updates of "
              "the long run\n",
              tally.loads, tally.steps, tally.holds, updates);
  std::printf("  updates by shift:");
  for (int shift = 0; shift < 16; shift++) std::printf(" %d", tally.shifts[shift]);
  std::printf("\n  %d updates with the shift at the limit below log2 n, %d limit changes "
              "between updating bursts\n",
              tally.limited, tally.limit_changes);
  std::printf("  step ties %d positive and %d negative, output ties %d positive and %d "
              "negative\n",
              tally.step_ties[0], tally.step_ties[1], tally.output_ties[0], tally.output_ties[1]);
  report_restarts(tally);
  check(tally.loads == 9, "%d loads of the average, 9 resets", tally.loads);
  check(updates > 1000, "%d updates in the long run", updates);
  for (int shift = 0; shift <= 9; shift++) {
    check(tally.shifts[shift] > 0, "no update at a shift of %d", shift);
  }
  check(tally.limited > 0 && tally.limit_changes > 0, "%d limited updates, %d limit changes",
        tally.limited, tally.limit_changes);
  check(tally.step_ties[0] > 0 && tally.step_ties[1] > 0, "step ties %d positive, %d negative",
        tally.step_ties[0], tally.step_ties[1]);
  check(tally.output_ties[0] > 0 && tally.output_ties[1] > 0,
        "output ties %d positive, %d negative", tally.output_ties[0], tally.output_ties[1]);
  return 0;
}

// restarts at launches placed in the publication clock of an updating burst
// and one or two clocks after it, with the shift drawn from 0 to 7 for every
// shot, so that the count lies above and below 2^min. Commit check 9 keeps
// every estimate ahead of the next launch, so no launch is placed earlier.
int case_average_restart(Bench &bench) {
  std::uniform_real_distribution<double> offset(20e3, 100e3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int latency_worst = -1000;
  bench.average_checked = true;
  bench.setup.random_shift = true;
  bench.setup.shift_max = 7;
  const int normal_period = bench.setup.period;
  for (int trial = 0; trial < 6; trial++) {
    double start = bench.setup.mod_delay + (unit(bench.random) - 0.5) * 8.0;
    double sign = trial % 2 ? -1.0 : 1.0;
    bench.setup.period = normal_period;
    bench.reset(sign * offset(bench.random), TWO_PI * unit(bench.random));
    for (int k = 0; k < 8; k++) bench.shot(start, bench.setup.amplitude);
    const Shot &measured = bench.shots[6];
    check(measured.published && measured.update, "trial %d: shot 6 not used", trial);
    int latency = (int)(measured.publish_cycle - measured.launch);

    // the next launch in the publication clock or up to two clocks after it
    for (int k = 0; k < 90; k++) {
      bench.setup.period = latency + k % 3;
      bench.shot(start, bench.setup.amplitude);
    }
    bench.setup.period = normal_period;
    bench.shot(start, bench.setup.amplitude);
    check_publications(bench, latency_worst);
    check_first_load(bench, "restarts");
  }
  bench.setup.period = normal_period;
  const AverageTally &tally = bench.tally;
  std::printf("average against its model: %d loads, %d steps, %d bursts held\n", tally.loads,
              tally.steps, tally.holds);
  report_restarts(tally);
  for (int offset = 0; offset < 3; offset++) {
    check(tally.restart_near_update[offset] > 0, "no restarting launch %d clocks after an update",
          offset);
  }
  check(tally.loads == 6, "%d loads of the average, 6 resets", tally.loads);
  return 0;
}

// the update count up to its saturation and past it, at a limit of 15
int case_average_count(Bench &bench, int shots) {
  int latency_worst = -1000;
  bench.average_checked = true;
  bench.setup.laser_average = 15;
  bench.watchdog = (uint64_t)(shots + 40) * bench.setup.period;
  bench.reset(-17e3, 2.9);
  double start = bench.setup.mod_delay + 0.6;
  int saturated_at = -1;
  for (int k = 0; k < shots; k++) {
    bench.shot(start, bench.setup.amplitude);
    if (saturated_at < 0 && bench.average.count == FrequencyAverage::COUNT_MAX) saturated_at = k;
  }
  check_publications(bench, latency_worst);
  int after = 0;
  for (int k = saturated_at + 1; saturated_at >= 0 && k + 1 < shots; k++) {
    after += bench.shots[k].update;
  }
  const AverageTally &tally = bench.tally;
  std::printf("average against its model over %d bursts: %d loads, %d steps, %d bursts held\n",
              shots, tally.loads, tally.steps, tally.holds);
  std::printf("  count saturated at burst %d, %d updates after it, %d updates at a shift of 15\n",
              saturated_at, after, tally.shifts[15]);
  check(saturated_at > 0, "update count never reached 65535");
  check(after > 0, "no update after the count saturated");
  check(bench.top->o_average_count == FrequencyAverage::COUNT_MAX, "final count %u",
        (unsigned)bench.top->o_average_count);
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test_case = "acquire";
  uint64_t seed = 1;
  int code_log2 = 6;
  int trials = 40;
  double snr_db = 30.0;
  double linewidth = 100.0;
  int tap_delay = 20;
  int direction = 1;
  for (int k = 1; k < argc; k++) {
    if (!std::strncmp(argv[k], "+case=", 6)) test_case = argv[k] + 6;
    if (!std::strncmp(argv[k], "+seed=", 6)) seed = std::strtoull(argv[k] + 6, nullptr, 10);
    if (!std::strncmp(argv[k], "+code_log2=", 11)) code_log2 = std::atoi(argv[k] + 11);
    if (!std::strncmp(argv[k], "+trials=", 8)) trials = std::atoi(argv[k] + 8);
    if (!std::strcmp(argv[k], "+verbose")) verbose = true;
    if (!std::strncmp(argv[k], "+fraction=", 10)) fraction = std::atof(argv[k] + 10);
    if (!std::strncmp(argv[k], "+snr=", 5)) snr_db = std::atof(argv[k] + 5);
    if (!std::strncmp(argv[k], "+linewidth=", 11)) linewidth = std::atof(argv[k] + 11);
    if (!std::strncmp(argv[k], "+tap_delay=", 11)) tap_delay = std::atoi(argv[k] + 11);
    if (!std::strncmp(argv[k], "+direction=", 11)) direction = std::atoi(argv[k] + 11);
  }
  Bench bench(argc, argv, seed);
  bench.setup.code_log2 = code_log2;
  bench.setup.snr_db = snr_db;
  bench.setup.linewidth_hz = linewidth;
  bench.setup.tap_delay = tap_delay;
  bench.setup.period = 8 * (64 + (1 << code_log2) + 16);
  std::printf("case %s, seed %llu, code of %d chips\n", test_case.c_str(),
              (unsigned long long)seed, 1 << code_log2);
  if (test_case == "acquire") {
    case_acquire(bench, trials, 10);
  } else if (test_case == "bad") {
    case_bad(bench);
  } else if (test_case == "ramp") {
    bench.setup.loop = 0x2244;
    case_ramp(bench, 480, 0.05);
  } else if (test_case == "phasor") {
    bench.setup.snr_db = 200.0;
    bench.setup.linewidth_hz = 0.0;
    case_phasor(bench);
  } else if (test_case == "energy") {
    bench.setup.peak_min = 0;
    bench.setup.energy_min = 8000;
    case_energy(bench);
  } else if (test_case == "first") {
    case_first(bench, trials);
  } else if (test_case == "step") {
    bench.setup.search = 0x04100810;
    case_step(bench);
  } else if (test_case == "average") {
    case_average(bench, trials);
  } else if (test_case == "average_shift") {
    case_average_shift(bench);
  } else if (test_case == "average_restart") {
    case_average_restart(bench);
  } else if (test_case == "average_count") {
    case_average_count(bench, trials);
  } else if (test_case == "reacquire") {
    bench.setup.search = 0x04020210;
    case_reacquire(bench);
  } else if (test_case == "steps") {
    case_steps(bench, direction > 0 ? 64 : 72, direction);
  } else if (test_case == "start") {
    case_start(bench);
  } else if (test_case == "grid_outside") {
    case_grid_outside(bench);
  } else if (test_case == "grid_tolerance") {
    case_grid_tolerance(bench);
  } else if (test_case == "sidelobe") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    bench.setup.period = 1554;
    case_sidelobe(bench);
  } else if (test_case == "sidelobe_sweep") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    bench.setup.period = 1554;
    case_sidelobe_sweep(bench);
  } else if (test_case == "repeat") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    case_repeat(bench);
  } else if (test_case == "outside_unlocked") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    case_outside_unlocked(bench);
  } else if (test_case == "code_end") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    bench.setup.period = 1554;
    case_code_end(bench, trials);
  } else if (test_case == "late_in_window") {
    bench.setup.energy_min = 0x100;
    bench.setup.peak_min = 0x100;
    case_late_in_window(bench);
  } else {
    check(false, "unknown case %s", test_case.c_str());
  }
  std::printf("publication at most %d clocks after the last sensing chip and %d after the "
              "reference dump of chip N - 1 over every shot; B shots with the delay of their A %d, "
              "with their own %d\n",
              bench.latency_all_worst, bench.reference_worst, bench.b_with_a_values,
              bench.b_with_own_values);
  std::printf("%llu errors\n", (unsigned long long)sim_errors().count);
  bench.finish(sim_errors().count ? 1 : 0);
}
