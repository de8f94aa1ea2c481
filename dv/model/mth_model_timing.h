#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>

namespace mth {

// bank fields that the code-start loop of mth_timing takes at a launch
struct TimingBank {
  int64_t mod_delay = 64;
  unsigned code_log2 = 6;
  uint32_t search = 0x04020810;
  uint32_t loop = 0x2644;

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
  int64_t predicted = 0;    // R, samples
  int64_t window = 0;       // W', chips
  int64_t lag = 0;          // L, chips
  bool whole_chips = true;  // start a whole number of chips from R
  bool took_a = false;      // a B searched with its A's delay and window
  int64_t held = 0;         // H of the record, a B's repeated from its A
};

// Loop rules of mth_timing for code starts that lie on whole chips of the
// sample grid. The detector offset of such a start is taken as 0, and the
// half-chip rule never applies, because one chip off the peak the coarse
// correlator sees a Golay sidelobe of at most 2 in 64.
class TimingRules {
 public:
  // H is 0 in reset and takes the prediction of the reset bank before the
  // first launch, which comes three clocks or more after reset
  TimingRules() { settle_held(); }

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

    // search
    int64_t distance = start - rounded;
    verdict.lag = distance >= 0 ? (distance + 4) / 8 : -((-distance + 4) / 8);
    verdict.whole_chips = distance % 8 == 0;
    if (std::llabs(verdict.lag) > width) {
      verdict.missing = true;
      if (locked_ && bank.miss_limit() && ++misses_ >= bank.miss_limit()) {
        locked_ = false;
        misses_ = 0;
      }
      return verdict;
    }

    // loop update
    int64_t measured = start * 256;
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

  // H takes R once the tracked start leaves the hysteresis band around it
  void settle_held() {
    int64_t tracked = previous_.mod_delay * 256 + drift_;
    if (std::llabs(tracked - held_ * 256) > int64_t(previous_.hysteresis()) * 256)
      held_ = round_samples(tracked);
  }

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
