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

struct TimingVerdict {
  bool locked_at_launch = false;
  bool missing = false;
  bool jump = false;
  bool update = false;
  bool moved = false;       // locked, found off the predicted chip within the tolerance
  bool energy_low = false;  // missing on the energy check
  bool marginal = false;    // a check within 25 % of its threshold
  int64_t predicted = 0;    // R, samples
  int64_t window = 0;       // W', chips
  int64_t lag = 0;          // L of the peak, chips
  int64_t offset = 0;       // true start from R, chips
  int64_t peak_chips = 0;   // |correlation| of the winning lag, in chips
  int64_t energy_chips = 0; // code chips in the energy window
  bool whole_chips = true;  // start a whole number of chips from R
  bool took_a = false;      // a B searched with its A's delay and window
  int64_t held = 0;         // H of the record, a B's repeated from its A
};

// Loop rules of mth_timing for code starts that lie on whole chips of the
// sample grid. The coarse correlator is worked out on the chips of the code:
// dump j holds chip j - W' - offset, or nothing outside the code, and every
// chip dump has the magnitude chip_level. The peak and the energy of the
// check table are then chip_level / 64 times the winning correlation and
// the chips in the energy window. The detector offset of such a start is
// taken as 0.
class TimingRules {
 public:
  // H is 0 in reset and takes the prediction of the reset bank before the
  // first launch, which comes three clocks or more after reset
  explicit TimingRules(double chip_level) : chip_level_(chip_level) {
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
    width = std::min({width, previous_.chips() - 56, std::max<int64_t>(rounded, 0) / 8});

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
    const std::vector<int> &code = code_b ? code_b_[bank.code_log2] : code_a_[bank.code_log2];
    int64_t at_zero = 0;
    for (int64_t lag = -width; lag <= width; lag++) {
      int64_t size = std::llabs(correlation(code, lag - verdict.offset));
      if (lag == 0) at_zero = size;
      if (size > verdict.peak_chips) {
        verdict.peak_chips = size;
        verdict.lag = lag;
      }
    }
    for (int64_t dump = 0; dump < 64; dump++) {
      int64_t chip = dump - verdict.offset;
      verdict.energy_chips += chip >= 0 && chip < int64_t(code.size());
    }
    double energy = chip_level_ * double(verdict.energy_chips) / 64.0;
    double peak = chip_level_ * double(verdict.peak_chips) / 64.0;
    bool energy_passed = energy >= double(bank.burst_energy);
    bool peak_passed = peak >= double(bank.burst_peak) &&
                       2 * verdict.peak_chips >= verdict.energy_chips;
    verdict.marginal = near(energy, double(bank.burst_energy)) ||
                       near(peak, double(bank.burst_peak)) ||
                       near(double(2 * verdict.peak_chips), double(verdict.energy_chips));
    verdict.energy_low = !energy_passed;
    if (!energy_passed || !peak_passed) {
      verdict.missing = true;
      if (energy_passed && bank.miss_limit() && ++misses_ >= bank.miss_limit()) {
        locked_ = false;
        misses_ = 0;
      }
      return verdict;
    }

    // measured start, with the half-chip step when the magnitude at L = 0
    // is at least half the peak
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

  static bool near(double value, double threshold) {
    return threshold > 0 && value > 0.8 * threshold && value < 1.25 * threshold;
  }

  // correlation of the first 64 chips of the code with 64 dumps that hold
  // the code from chip shift on
  static int64_t correlation(const std::vector<int> &code, int64_t shift) {
    int64_t sum = 0;
    for (int64_t index = 0; index < 64; index++) {
      int64_t chip = index + shift;
      if (chip >= 0 && chip < int64_t(code.size())) sum += code[size_t(index)] * code[size_t(chip)];
    }
    return sum;
  }

  // H takes R once the tracked start leaves the hysteresis band around it
  void settle_held() {
    int64_t tracked = previous_.mod_delay * 256 + drift_;
    if (std::llabs(tracked - held_ * 256) > int64_t(previous_.hysteresis()) * 256)
      held_ = round_samples(tracked);
  }

  double chip_level_;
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
