#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "golay.h"

namespace mth {

// bank fields that the code-start loop of mth_timing takes at a launch
struct TimingBank {
  int64_t mod_delay = 64;
  unsigned code_log2 = 6;
  uint32_t search = 0x04020810;
  uint32_t loop = 0x2644;
  int64_t burst_energy = 0x100;
  int64_t burst_peak = 0x100;

  int64_t chips() const { return int64_t(1) << code_log2; }
  int64_t window_unlocked() const { return search & 0xFF; }
  int64_t window_locked() const { return search >> 8 & 0xFF; }
  int64_t tolerance() const { return search >> 16 & 0xFF; }
  unsigned miss_limit() const { return search >> 24 & 0xF; }
  unsigned gain_shift() const { return loop >> 8 & 0xF; }
  unsigned hysteresis() const { return loop >> 12 & 0x7; }
};

// the first check of the table that a missing burst fails
enum class TimingCheck { NONE, ENERGY, PEAK, SPREAD, HALF, SEGMENT };

struct TimingVerdict {
  bool locked_at_launch = false;
  bool missing = false;
  bool jump = false;
  bool update = false;
  bool moved = false;       // locked, found off the predicted chip within the tolerance
  bool energy_low = false;  // missing on the energy check
  bool marginal = false;    // an outcome that a check near its threshold could turn
  TimingCheck failed = TimingCheck::NONE;
  int64_t predicted = 0;    // R, samples
  int64_t window = 0;       // W', chips
  int64_t lag = 0;          // L of the peak, chips
  int64_t offset = 0;       // true start from R, chips
  int64_t peak_chips = 0;   // C, |correlation| of the winning lag, in chips
  int64_t energy_chips = 0; // code chips in the dumps of S, from which the energy is taken
  int64_t spread_chips = 0; // S, code chips in its dumps
  int64_t halves[2] = {0, 0};    // H1 and H2, chips
  int64_t segments[3] = {0, 0, 0}; // G0 to G2, chips, those of the code length only
  bool whole_chips = true;  // start a whole number of chips from R
  bool took_a = false;      // a B searched with its A's delay and window
  int64_t held = 0;         // H of the record, a B's repeated from its A
};

// Loop rules of mth_timing for code starts that lie on whole chips of the
// sample grid. The coarse correlator is worked out on the chips of the code:
// dump j holds chip j - W' - offset, or nothing outside the code, and every
// chip dump has the magnitude chip_level. The peak is then chip_level / 64
// times the winning correlation, and the energy chip_level / 64 times the
// chips in the dumps of S. C, S, the halves and the segments compare as
// their counts in chips. The detector offset of such a start is taken as 0.
//
// noise_floor is the mean magnitude of a dump that holds no chip, in the
// units of chip_level. Every empty dump of S adds it to the energy and S,
// which matters for a window that holds only a few chips of the code.
class TimingRules {
 public:
  // H is 0 in reset and takes the prediction of the reset bank before the
  // first launch, which comes three clocks or more after reset
  explicit TimingRules(double chip_level, double noise_floor = 0.0)
      : chip_level_(chip_level), noise_floor_(noise_floor) {
    for (int log2 = 6; log2 <= 9; log2++) golay_pair(log2, code_a_[log2], code_b_[log2]);
    settle_held();
  }

  // one launch, with the bank, the code and the pair number of its own
  // record and the true start in samples
  TimingVerdict launch(const TimingBank &bank, bool code_b, uint32_t pair, int64_t start) {
    TimingVerdict verdict;
    verdict.locked_at_launch = locked_;
    bool after_own_a = code_b && after_a_ && a_pair_ == pair;
    verdict.held = after_own_a ? a_held_ : held_;

    // prediction from the bank of the launch before
    int64_t rounded = round_samples(previous_.mod_delay * 256 + drift_);
    int64_t width = locked_ ? previous_.window_locked() : previous_.window_unlocked();
    width = std::min({width, previous_.chips() - 56, int64_t(63),
                      std::max<int64_t>(rounded, 0) / 8});

    // a B far behind the held delay of its A takes the A's delay and window
    verdict.took_a = after_own_a && rounded - a_held_ > 16;
    if (verdict.took_a) {
      rounded = a_rounded_;
      width = a_window_;
    }
    if (!code_b) {
      a_rounded_ = rounded;
      a_window_ = width;
      a_held_ = held_;
      a_pair_ = pair;
    }
    after_a_ = !code_b;
    previous_ = bank;
    settle_held();
    verdict.predicted = rounded;
    verdict.window = width;

    // coarse correlator and checks
    int64_t distance = start - rounded;
    verdict.whole_chips = distance % 8 == 0;
    verdict.offset = distance >= 0 ? (distance + 4) / 8 : -((-distance + 4) / 8);
    Dumps dumps{&(code_b ? code_b_ : code_a_)[bank.code_log2], width + verdict.offset};
    const std::vector<int> &reference = bank.code_log2 == 6 && code_b ? code_b_[6] : code_a_[6];
    std::vector<int64_t> sizes;
    for (int64_t first = 0; first <= 2 * width; first++) {
      sizes.push_back(std::llabs(dumps.correlate(reference, first, 0, 64)));
      if (sizes.back() > verdict.peak_chips) {
        verdict.peak_chips = sizes.back();
        verdict.lag = first - width;
      }
    }
    Checks winner = burst_checks(dumps, reference, bank, width + verdict.lag, &verdict);
    Test energy_test = winner.energy;
    Test peak_test = winner.peak;

    // a start within 25 % of the winning size could win with noise, so its
    // own outcome must not differ
    for (int64_t first = 0; first <= 2 * width; first++) {
      if (first == width + verdict.lag || 5 * sizes[size_t(first)] <= 4 * verdict.peak_chips)
        continue;
      Checks rival = burst_checks(dumps, reference, bank, first, nullptr);
      bool differs = rival.energy.passed != energy_test.passed || rival.energy.near ||
                     (rival.energy.passed && (rival.peak.passed || rival.peak.near));
      if (differs || (energy_test.passed && peak_test.passed)) peak_test.near = true;
    }
    verdict.marginal = energy_test.near || (energy_test.passed && peak_test.near);
    verdict.energy_low = !energy_test.passed;
    if (verdict.energy_low) verdict.failed = TimingCheck::ENERGY;
    if (!energy_test.passed || !peak_test.passed) {
      verdict.missing = true;
      if (energy_test.passed && bank.miss_limit() && ++misses_ >= bank.miss_limit()) {
        locked_ = false;
        misses_ = 0;
      }
      return verdict;
    }

    // measured start, with the half-chip step when the magnitude at L = 0
    // is at least half the peak
    int64_t at_zero = sizes[size_t(width)];
    int64_t step = 8;
    if (std::llabs(verdict.lag) == 1 && 2 * at_zero >= verdict.peak_chips) step = 4;
    int64_t measured = (rounded + step * verdict.lag) * 256;

    // loop update
    int64_t error = measured - bank.mod_delay * 256 - drift_;
    bool aligned = verdict.lag == 0;
    misses_ = 0;
    if (!locked_) {
      drift_ = measured - bank.mod_delay * 256;
      locked_ = aligned;
      verdict.update = aligned;
    } else if (verdict.took_a || std::llabs(error) > bank.tolerance() * 256) {
      verdict.jump = true;
      locked_ = false;
      drift_ = measured - bank.mod_delay * 256;
    } else if (aligned) {
      drift_ += error >> bank.gain_shift();
      verdict.update = true;
    } else {
      drift_ += error;
      verdict.jump = true;
      verdict.moved = true;
    }
    settle_held();
    return verdict;
  }

  bool locked() const { return locked_; }
  int64_t held() const { return held_; }

 private:
  static int64_t round_samples(int64_t value) {
    return value >= 0 ? (value + 128) >> 8 : -((-value + 128) >> 8);
  }

  // outcome of a test, near when within 25 % of its threshold
  struct Test {
    bool passed = true;
    bool near = false;
  };

  static Test compare(double value, double threshold) {
    return {value >= threshold,
            threshold > 0 && value > 0.8 * threshold && value < 1.25 * threshold};
  }

  // all of two tests, near unless one fails far from its threshold
  static Test both(Test first, Test second) {
    bool far_fail = (!first.passed && !first.near) || (!second.passed && !second.near);
    return {first.passed && second.passed, !far_fail && (first.near || second.near)};
  }

  // dump j holds chip j - start of the code, or nothing
  struct Dumps {
    const std::vector<int> *code;
    int64_t start;

    int chip(int64_t dump) const {
      int64_t index = dump - start;
      return index >= 0 && index < int64_t(code->size()) ? (*code)[size_t(index)] : 0;
    }
    bool filled(int64_t dump) const { return chip(dump) != 0; }

    // dumps first on against count chips of the pattern from chip from
    int64_t correlate(const std::vector<int> &pattern, int64_t first, int64_t from,
                      int64_t count) const {
      int64_t sum = 0;
      for (int64_t index = 0; index < count; index++)
        sum += pattern[size_t(from + index)] * chip(first + index);
      return sum;
    }
  };

  struct Checks {
    Test energy;
    Test peak;
  };

  // energy and peak checks of start first: the energy from S, then the
  // peak, C against S, halves and segments
  Checks burst_checks(const Dumps &dumps, const std::vector<int> &reference,
                      const TimingBank &bank, int64_t first, TimingVerdict *verdict) const {
    int64_t correlation = dumps.correlate(reference, first, 0, 64);
    int64_t size = std::llabs(correlation);

    // S from dump 8 floor((s - 1) / 8) on, none before dump 0
    int64_t chips = 0;
    int64_t empty = 0;
    int64_t from = first > 0 ? (first - 1) / 8 * 8 : 0;
    for (int64_t dump = from; dump <= first + 63; dump++) {
      chips += dumps.filled(dump);
      empty += !dumps.filled(dump);
    }
    double floor_chips = chip_level_ > 0.0 ? noise_floor_ / chip_level_ : 0.0;
    double spread = double(chips) + floor_chips * double(empty);
    Checks result;
    result.energy = compare(chip_level_ * spread / 64.0, double(bank.burst_energy));

    int64_t halves[2] = {dumps.correlate(reference, first, 0, 32),
                         dumps.correlate(reference, first + 32, 32, 32)};
    int64_t segments[3] = {correlation, 0, 0};

    Test tests[4];
    tests[0] = compare(chip_level_ * double(size) / 64.0, double(bank.burst_peak));
    tests[1] = compare(double(8 * size), 5.0 * spread);
    tests[1].passed = double(8 * size) > 5.0 * spread;
    tests[2] = both(compare(double(4 * std::llabs(halves[0])), double(size)),
                    compare(double(4 * std::llabs(halves[1])), double(size)));
    int64_t count = std::min<int64_t>(int64_t(dumps.code->size()) / 128, 3);
    for (int64_t segment = 1; segment < count; segment++) {
      const std::vector<int> &pattern = segment == 1 ? code_b_[6] : code_a_[6];
      segments[segment] = dumps.correlate(pattern, first + 64 * segment, 0, 64);
      int64_t before = segments[segment - 1];
      int64_t now = segments[segment];
      tests[3] = both(tests[3], compare(double(2 * std::llabs(now)), double(size)));
      tests[3] = both(tests[3], compare(double(std::llabs(before + now)),
                                        double(std::llabs(before - now) + 1)));
    }

    for (const Test &test : tests) result.peak = both(result.peak, test);
    if (!verdict) return result;
    verdict->energy_chips = chips;
    verdict->spread_chips = chips;
    verdict->halves[0] = halves[0];
    verdict->halves[1] = halves[1];
    for (int segment = 0; segment < 3; segment++) verdict->segments[segment] = segments[segment];
    const TimingCheck names[] = {TimingCheck::PEAK, TimingCheck::SPREAD, TimingCheck::HALF,
                                 TimingCheck::SEGMENT};
    for (int test = 3; test >= 0; test--)
      if (!tests[test].passed) verdict->failed = names[test];
    return result;
  }

  // H takes R once the tracked start leaves the hysteresis band around it
  void settle_held() {
    int64_t tracked = previous_.mod_delay * 256 + drift_;
    if (std::llabs(tracked - held_ * 256) > int64_t(previous_.hysteresis()) * 256)
      held_ = round_samples(tracked);
  }

  double chip_level_;
  double noise_floor_;
  std::vector<int> code_a_[10];
  std::vector<int> code_b_[10];
  TimingBank previous_;
  int64_t drift_ = 0;
  int64_t held_ = 0;
  bool locked_ = false;
  unsigned misses_ = 0;
  bool after_a_ = false;
  uint32_t a_pair_ = 0;
  int64_t a_rounded_ = 0;
  int64_t a_window_ = 0;
  int64_t a_held_ = 0;
};

}  // namespace mth
