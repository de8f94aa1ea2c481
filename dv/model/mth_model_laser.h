#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

namespace mth {

// laser fields of a launch, from its shot record
struct LaserShot {
  uint32_t shot = 0;
  bool code_b = false;
  uint32_t pair = 0;
  bool enable = false;
  bool apply = false;  // APPLIED of the record, taken at an A launch
  unsigned gain = 1024;
  unsigned bin_offset = 0;
  unsigned bins = 64;
  unsigned code_log2 = 6;

  unsigned window_chips() const { return bin_offset + bins + (1u << code_log2) - 1; }
};

// fields of the active bank read in every chip
struct LaserBank {
  unsigned bandwidth = 8;
  unsigned aux_min = 0;
  bool enable = false;
};

struct LaserChip {
  int i = 0;
  int q = 0;
  bool clip = false;
  bool first = false;
};

struct LaserStatus {
  bool locked = false;
  unsigned stage = 0;
  uint32_t freq = 0;
  unsigned mag = 0;

  bool operator==(const LaserStatus &other) const {
    return locked == other.locked && stage == other.stage && freq == other.freq &&
           mag == other.mag;
  }
};

struct LaserOut {
  uint32_t angle = 0;
  bool first = false;
  LaserStatus status;
  // not on the ports
  unsigned phase = 0;
  bool skipped = false;
  int residual = 0;
};

// a verdict names the B shot of its pair
struct LaserVerdict {
  uint32_t shot = 0;
  uint32_t word = 0;
  bool degraded = false;
  // not on the ports
  uint32_t pair = 0;
};

enum LaserTrailer : uint32_t {
  TRAILER_ENABLED = 1u << 0,
  TRAILER_APPLIED = 1u << 1,
  TRAILER_DEGRADED = 1u << 2,
  TRAILER_LOCK_LOST = 1u << 3,
};

// Frequency average of the bursts that update the carrier loop, held for
// the corrected pairs: A in turns per chip * 2^39 and its update count n.
class FreqAverage {
 public:
  static constexpr int FRAC = 15;
  static constexpr unsigned COUNT_MAX = 65535;
  static constexpr unsigned SHIFT_MAX = 15;

  void reset() { *this = FreqAverage(); }

  // f is the burst frequency taken as the held estimate, turns per chip *
  // 2^24, and shift the LASER_AVERAGE.SHIFT of the burst's own bank
  void update(int32_t freq, unsigned shift) {
    count_ = std::min(count_ + 1, COUNT_MAX);
    unsigned log2 = 0;
    while ((2u << log2) <= count_) log2++;
    int step = int(std::min(shift, log2));
    value_ += rsym(int64_t(freq) * (int64_t(1) << FRAC) - value_, step);
  }

  // settled at the bank's shift, which must not be above that of the latest launch
  bool settled(unsigned shift) const {
    return count_ >= (1u << shift) && shift <= launch_shift_;
  }

  // a launch with its bank's shift: a change of shift restarts the count at
  // 2^min(old, new), after any update of the same clock
  void launch(unsigned shift) {
    if (shift != launch_shift_) count_ = std::min(count_, 1u << std::min(shift, launch_shift_));
    launch_shift_ = shift;
  }
  int32_t held() const { return int32_t(rsym(value_, FRAC)); }
  unsigned count() const { return count_; }
  int64_t value() const { return value_; }

  // v / 2^s rounded to nearest, ties away from zero
  static int64_t rsym(int64_t value, int shift) {
    if (shift == 0) return value;
    int64_t half = int64_t(1) << (shift - 1);
    return value >= 0 ? (value + half) >> shift : -((-value + half) >> shift);
  }

 private:
  int64_t value_ = 0;
  unsigned count_ = 0;
  unsigned launch_shift_ = 0;
};

// APPLIED and the held frequency of an A launch, from the bank's ENABLE and
// SHIFT, the lock, the average, the loop estimate and whether the A changes
// LASER against the previous launch, all as they are in the clock before the
// launch clock
struct HeldChoice {
  bool apply = false;
  int32_t freq = 0;
};

// BANDWIDTH and ENABLE of the latest launch since reset, 0 before the first
struct LaserChange {
  unsigned bandwidth = 0;
  bool enable = false;

  // the launch has a change of LASER; its values become the latest
  bool launch(unsigned new_bandwidth, bool new_enable) {
    bool change = new_bandwidth != bandwidth || (new_enable && !enable);
    bandwidth = new_bandwidth;
    enable = new_enable;
    return change;
  }
};

inline HeldChoice held_choice(bool enable, bool locked, const FreqAverage &average,
                              unsigned shift, int32_t estimate, bool change = false) {
  HeldChoice choice;
  choice.apply = enable && locked && average.settled(shift) && !change;
  choice.freq = choice.apply ? average.held() : estimate;
  return choice;
}

// Calls come in clock order. A launch and a chip in the same clock are
// given launch first. The status outputs follow the i_valid of their chip
// by the latencies of the unit page. An A launch takes APPLIED from its
// record, which the caller forms with locked_before() of the launch clock.
class LaserModel {
 public:
  static constexpr int STAGE_AID = 0;
  static constexpr int STAGE_WIDE = 1;
  static constexpr int STAGE_NARROW = 2;
  static constexpr int SHIFT_BASE = 8;
  static constexpr int64_t TRACK_MASK = (int64_t(1) << 40) - 1;
  static constexpr int64_t FREQ_MAX = (int64_t(1) << 53) - 1;
  static constexpr int64_t FREQ_MIN = -(int64_t(1) << 53);
  static constexpr int AID_CHIPS = 1 << 14;
  static constexpr int LOCK_WINDOW = 1 << 10;
  static constexpr int64_t SKIP_WEIGHT = 1 << 14;
  static constexpr int64_t LOCK_BELOW = int64_t(1) << 22;
  static constexpr int64_t RESTART_AT = int64_t(1) << 23;
  static constexpr unsigned SKIP_MAX = 4095;
  static constexpr uint32_t SUM_MASK = (1u << 26) - 1;

  static constexpr unsigned LOCKED_LATENCY = 15;
  static constexpr unsigned TRACKER_LATENCY = 11;
  static constexpr unsigned MAGNITUDE_LATENCY = 9;

  void reset() { *this = LaserModel(); }

  // status on the ports in a clock
  LaserStatus shown(uint64_t clock) {
    show_status(clock);
    return shown_;
  }

  // o_locked in the clock before this one, as the record of a launch in
  // this clock takes it
  bool locked_before(uint64_t clock) { return shown(clock ? clock - 1 : 0).locked; }

  // 18-bit vectoring of one chip: phase in turns * 2^16 and magnitude
  static void vector(int in_i, int in_q, unsigned *phase, unsigned *magnitude) {
    int64_t x = in_i;
    int64_t y = in_q;
    int64_t w = 0;
    if (in_i < 0) {
      x = -x;
      y = -y;
      w = -(int64_t(1) << 17);
    }
    for (int k = 0; k < 16; k++) {
      int64_t shifted_x = round_half_away(x, k);
      int64_t shifted_y = round_half_away(y, k);
      if (y < 0) {
        x -= shifted_y;
        y += shifted_x;
        w -= cordic_angle(k);
      } else {
        x += shifted_y;
        y -= shifted_x;
        w += cordic_angle(k);
      }
      w = wrap_signed(w, 18);
    }
    *phase = unsigned((w + 2 - (w < 0 ? 1 : 0)) >> 2) & 0xFFFF;
    *magnitude = unsigned(x > 65535 ? 65535 : x);
  }

  void launch(uint64_t clock, const LaserShot &shot) {
    show_status(clock);
    Record record;
    record.shot = shot;
    record.valid = true;
    if (!shot.code_b) {
      record.applied = shot.apply;
      record.has_a = true;
    } else if (last_launch_.valid && !last_launch_.shot.code_b &&
               last_launch_.shot.pair == shot.pair) {
      record.applied = last_launch_.applied;
      record.shot.enable = last_launch_.shot.enable;
      record.shot.gain = last_launch_.shot.gain;
      record.has_a = true;
    } else {
      record.applied = false;
      record.has_a = false;
    }
    last_launch_ = record;
  }

  LaserOut chip(uint64_t clock, const LaserChip &in, const LaserBank &bank,
                std::vector<LaserVerdict> *verdicts = nullptr) {
    show_status(clock);
    unsigned n = have_clock_ ? unsigned(std::min<uint64_t>(clock - last_clock_, 15)) : 8;
    have_clock_ = true;
    last_clock_ = clock;

    // window of the current shot cut by a chip 0
    if (in.first) {
      if (in_window_) end_window(verdicts);
      if (last_launch_.valid) {
        current_ = last_launch_;
        in_window_ = true;
        window_chip_ = 0;
        skip_count_ = 0;
        lock_lost_ = false;
      } else {
        current_ = Record();
        in_window_ = false;
      }
      sum_ = 0;
    }

    unsigned phase = 0;
    unsigned magnitude = 0;
    vector(in.i, in.q, &phase, &magnitude);
    bool skipped = in.clip || magnitude < 16 * bank.aux_min;
    int s = SHIFT_BASE + int(bank.bandwidth);
    int stage = stage_;
    bool change = bank.bandwidth != prev_bandwidth_ || (bank.enable && !prev_enable_);
    prev_bandwidth_ = bank.bandwidth;
    prev_enable_ = bank.enable;
    bool was_locked = locked_;

    int64_t q = (p_ + ((f_ * int64_t(n)) >> 24)) & TRACK_MASK;
    int e = int(wrap_signed(int64_t(phase) - (q >> 24), 16));
    int e_used = (stage == STAGE_AID || skipped) ? 0 : e;

    // frequency aid, then the loop
    if (stage == STAGE_AID) {
      int d = int(wrap_signed(int64_t(phase) - int64_t(a_prev_), 16));
      if (!skipped && !prev_skipped_ && have_prev_ && n == 8) {
        aid_sum_ += d;
        aid_count_++;
      }
      if (aid_count_ >= AID_CHIPS) {
        f_ = clamp(aid_sum_ * (int64_t(1) << 31));
        p_ = int64_t(phase) << 24;
        stage_ = STAGE_WIDE;
        wide_chips_ = 0;
        lock_sum_ = 0;
        lock_chips_ = 0;
      } else {
        p_ = q;
      }
    } else if (skipped) {
      p_ = q;
    } else {
      int kp = stage == STAGE_WIDE ? s - 4 : s;
      int ki = stage == STAGE_WIDE ? 2 * s - 7 : 2 * s + 1;
      p_ = (q + int64_t(e) * (int64_t(1) << (24 - kp))) & TRACK_MASK;
      f_ = clamp(f_ + int64_t(e) * (int64_t(1) << (45 - ki)));
    }
    // the dwell count C shares T's register and starts with the narrow stage
    int64_t dwell_end = 3 * (int64_t(1) << (s + 1));
    if (stage == STAGE_WIDE) {
      wide_chips_++;
      if (wide_chips_ >= (int64_t(1) << (s + 1))) {
        stage_ = STAGE_NARROW;
        dwell_ = 0;
      }
    } else if (stage == STAGE_NARROW) {
      dwell_ = std::min(dwell_ + 1, dwell_end);
      if (change) dwell_ = 0;
    }

    // lock window
    bool restarted = false;
    if (stage != STAGE_AID) {
      lock_sum_ += skipped ? SKIP_WEIGHT : std::abs(int64_t(e));
      lock_chips_++;
      if (lock_chips_ >= LOCK_WINDOW) {
        if (lock_sum_ >= RESTART_AT) {
          enter_aid();
          restarted = true;
          locked_ = false;
        } else if (stage == STAGE_NARROW && lock_sum_ >= LOCK_BELOW) {
          locked_ = false;
          dwell_ = 0;
        } else {
          locked_ = stage == STAGE_NARROW && dwell_ == dwell_end;
        }
        lock_sum_ = 0;
        lock_chips_ = 0;
      }
    }
    if (stage == STAGE_NARROW && change) locked_ = false;
    if (locked_ != was_locked) lock_edges.push_back({clock + LOCKED_LATENCY, locked_});
    // the chip that restarts the aid is not a previous chip of it
    a_prev_ = phase;
    prev_skipped_ = skipped;
    have_prev_ = !restarted;

    // sum from the code start
    sum_ = uint32_t(int64_t(sum_) + int64_t(current_.shot.gain) * e_used) & SUM_MASK;

    LaserOut out;
    out.first = in.first;
    out.angle = current_.applied ? (sum_ >> 2) : 0;
    out.status.locked = locked_;
    out.status.stage = unsigned(stage_);
    out.status.freq = uint32_t(uint64_t(f_ >> 29));
    out.status.mag = magnitude;
    out.phase = phase;
    out.skipped = skipped;
    out.residual = e;
    pending_locked_.push_back({clock, out.status});
    pending_.push_back({clock, out.status});
    pending_magnitude_.push_back({clock, out.status});

    // window counts of the shot
    if (in_window_) {
      if (skipped && skip_count_ < SKIP_MAX) skip_count_++;
      if (!locked_) lock_lost_ = true;
      window_chip_++;
      if (window_chip_ >= current_.shot.window_chips()) end_window(verdicts);
    }
    return out;
  }

  // clocks in which o_locked changes, and its new value
  std::vector<std::pair<uint64_t, bool>> lock_edges;

  // live state
  int stage() const { return stage_; }
  bool locked() const { return locked_; }
  int64_t frequency() const { return f_; }
  int64_t phase() const { return p_; }
  unsigned aid_count() const { return unsigned(aid_count_); }
  int64_t dwell() const { return dwell_; }

 private:
  struct Record {
    LaserShot shot;
    bool valid = false;
    bool applied = false;
    bool has_a = false;
  };

  struct Shown {
    uint64_t clock;
    LaserStatus status;
  };

  static int64_t round_half_away(int64_t value, int shift) {
    if (shift == 0) return value;
    int64_t half = int64_t(1) << (shift - 1);
    return value >= 0 ? (value + half) >> shift : -((-value + half) >> shift);
  }

  static int64_t cordic_angle(int k) {
    const long double pi = 3.14159265358979323846264338327950288L;
    long double turns = std::atan(std::ldexp(1.0L, -k)) / (2.0L * pi);
    return (std::llround(std::ldexp(turns, 32)) + (1 << 13)) >> 14;
  }

  static int64_t wrap_signed(int64_t value, int width) {
    uint64_t mask = (uint64_t(1) << width) - 1;
    uint64_t sign = uint64_t(1) << (width - 1);
    return int64_t(((uint64_t(value) & mask) ^ sign) - sign);
  }

  static int64_t clamp(int64_t value) {
    return value > FREQ_MAX ? FREQ_MAX : (value < FREQ_MIN ? FREQ_MIN : value);
  }

  void enter_aid() {
    stage_ = STAGE_AID;
    aid_sum_ = 0;
    aid_count_ = 0;
    have_prev_ = false;
  }

  void show_status(uint64_t clock) {
    while (!pending_locked_.empty() && pending_locked_.front().clock + LOCKED_LATENCY <= clock) {
      shown_.locked = pending_locked_.front().status.locked;
      pending_locked_.pop_front();
    }
    while (!pending_.empty() && pending_.front().clock + TRACKER_LATENCY <= clock) {
      shown_.stage = pending_.front().status.stage;
      shown_.freq = pending_.front().status.freq;
      pending_.pop_front();
    }
    while (!pending_magnitude_.empty() &&
           pending_magnitude_.front().clock + MAGNITUDE_LATENCY <= clock) {
      shown_.mag = pending_magnitude_.front().status.mag;
      pending_magnitude_.pop_front();
    }
  }

  void end_window(std::vector<LaserVerdict> *verdicts) {
    in_window_ = false;
    if (!current_.shot.code_b) {
      a_pair_ = current_.shot.pair;
      a_skips_ = skip_count_;
      a_lock_lost_ = lock_lost_;
      a_done_ = true;
      return;
    }
    bool has_a = current_.has_a;
    bool from_a = a_done_ && a_pair_ == current_.shot.pair;
    a_done_ = false;
    if (!has_a) return;
    unsigned a_skips = from_a ? a_skips_ : 0;
    bool lost = lock_lost_ || (from_a && a_lock_lost_);
    uint32_t word = 0;
    if (current_.shot.enable) word |= TRAILER_ENABLED;
    if (current_.applied) word |= TRAILER_APPLIED;
    if (lost) word |= TRAILER_LOCK_LOST;
    bool degraded = current_.shot.enable && (!current_.applied || lost || a_skips || skip_count_);
    if (degraded) word |= TRAILER_DEGRADED;
    word |= uint32_t(a_skips) << 4;
    word |= uint32_t(skip_count_) << 16;
    if (verdicts) verdicts->push_back({current_.shot.shot, word, degraded, current_.shot.pair});
  }


  // tracker
  int stage_ = STAGE_AID;
  bool locked_ = false;
  int64_t p_ = 0;
  int64_t f_ = 0;
  int64_t aid_sum_ = 0;
  int64_t aid_count_ = 0;
  int64_t wide_chips_ = 0;
  int64_t dwell_ = 0;
  unsigned prev_bandwidth_ = 0;
  bool prev_enable_ = false;
  int64_t lock_sum_ = 0;
  int64_t lock_chips_ = 0;
  unsigned a_prev_ = 0;
  bool prev_skipped_ = false;
  bool have_prev_ = false;
  bool have_clock_ = false;
  uint64_t last_clock_ = 0;

  // status as the ports show it
  std::deque<Shown> pending_locked_;
  std::deque<Shown> pending_;
  std::deque<Shown> pending_magnitude_;
  LaserStatus shown_;

  // shots
  Record last_launch_;
  Record current_;
  uint32_t sum_ = 0;
  bool in_window_ = false;
  unsigned window_chip_ = 0;
  unsigned skip_count_ = 0;
  bool lock_lost_ = false;
  bool a_done_ = false;
  uint32_t a_pair_ = 0;
  unsigned a_skips_ = 0;
  bool a_lock_lost_ = false;
};

}  // namespace mth
