#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace laser {

using Cplx = std::complex<double>;

constexpr double RATE = 480e6;
constexpr int CHIP = 8;
constexpr int FULL_SCALE_HIGH = 8191;
constexpr int FULL_SCALE_LOW = -8192;

inline double wrap(double angle) {
  return angle - 2.0 * M_PI * std::floor((angle + M_PI) / (2.0 * M_PI));
}

// aux interferometer lane: the laser beaten against itself tau_a earlier,
// shifted to fs/6 or fs/4 plus a beat offset, on one converter lane
struct AuxConfig {
  int if_period = 6;          // beat at fs / if_period plus the offset, 6 or 4
  double delay = 8.0;         // tau_a, samples
  double amplitude = 4000.0;  // converter LSB
  double snr_chip_db = 60.0;  // chip power over chip noise variance, aux DDC output
  bool noise = true;
  bool quantize = true;
  double offset_hz = 0.0;  // beat offset from fs / if_period
  double bias = 0.0;       // theta at clock 0, rad
  double drift = 0.0;      // theta drift, rad/s
  double walk = 0.0;       // theta random walk, rad^2/s
  double tone = 0.0;       // theta disturbance, rad peak
  double tone_hz = 0.0;
  double dropout_rate = 0.0;  // chance per chip that a dropout starts
  unsigned dropout_chips = 0;
  double dropout_depth = 0.0;  // amplitude factor during a dropout
  double clip_rate = 0.0;      // chance per chip that a clipped burst starts
  unsigned clip_chips = 0;
  double clip_gain = 3.0;
  uint64_t seed = 1;
};

// The aux DDC gives 3A for a tone of amplitude A and a noise variance of
// sigma^2 * 84 / 16 (kernel power 84, mixer power 4 in every sample), which
// sets the converter noise for an SNR per chip.
inline double aux_sigma(const AuxConfig &config) {
  double snr = std::pow(10.0, config.snr_chip_db / 10.0);
  return config.amplitude * std::sqrt(9.0 / (5.25 * snr));
}

class AuxLane {
 public:
  explicit AuxLane(const AuxConfig &config)
      : config_(config), random_(config.seed), sigma_(aux_sigma(config)) {}

  // theta and the beat offset at a clock, without the IF and the laser
  double beat_phase(uint64_t cycle) {
    double offset = 2.0 * M_PI * std::fmod(config_.offset_hz * double(cycle) / RATE, 1.0);
    return bias(cycle) + offset;
  }

  // converter sample; laser phase at the clock and tau_a earlier
  double sample(uint64_t cycle, double laser_now, double laser_delayed) {
    double gain = 1.0;
    if (config_.dropout_rate > 0 || config_.clip_rate > 0) {
      std::uniform_real_distribution<double> uniform(0.0, 1.0);
      if (dropout_left_ == 0 && uniform(random_) < config_.dropout_rate / CHIP)
        dropout_left_ = config_.dropout_chips * CHIP;
      if (clip_left_ == 0 && uniform(random_) < config_.clip_rate / CHIP)
        clip_left_ = config_.clip_chips * CHIP;
      if (dropout_left_ > 0) {
        gain *= config_.dropout_depth;
        dropout_left_--;
      }
      if (clip_left_ > 0) {
        gain *= config_.clip_gain;
        clip_left_--;
      }
    }
    double phase = carrier(cycle) + beat_phase(cycle) + laser_now - laser_delayed;
    double value = config_.amplitude * gain * std::cos(phase);
    if (config_.noise) value += std::normal_distribution<double>(0.0, sigma_)(random_);
    if (!config_.quantize) return value;
    double rounded = std::round(value);
    return std::max<double>(FULL_SCALE_LOW, std::min<double>(FULL_SCALE_HIGH, rounded));
  }

  // the beat without its negative-frequency half, for an image-free front end
  Cplx analytic(uint64_t cycle, double laser_now, double laser_delayed) {
    return config_.amplitude *
           std::polar(1.0, carrier(cycle) + beat_phase(cycle) + laser_now - laser_delayed);
  }

  const AuxConfig &config() const { return config_; }

 private:
  double carrier(uint64_t cycle) const {
    return 2.0 * M_PI / config_.if_period * double(cycle % uint64_t(config_.if_period));
  }

  double bias(uint64_t cycle) {
    if (config_.walk > 0 && cycle > walk_clock_) {
      double variance = config_.walk * double(cycle - walk_clock_) / RATE;
      walk_ += std::normal_distribution<double>(0.0, std::sqrt(variance))(random_);
      walk_clock_ = cycle;
    }
    double seconds = double(cycle) / RATE;
    return config_.bias + config_.drift * seconds + walk_ +
           config_.tone * std::sin(2.0 * M_PI * config_.tone_hz * seconds);
  }

  AuxConfig config_;
  std::mt19937_64 random_;
  double sigma_;
  double walk_ = 0.0;
  uint64_t walk_clock_ = 0;
  unsigned dropout_left_ = 0;
  unsigned clip_left_ = 0;
};

constexpr int DUMP_KERNEL[CHIP] = {1, 3, 4, 4, 4, 4, 3, 1};

// Chip dump of the mth_ddc kernel in double precision, for samples that may
// carry fractions. At fs/6 the mixer is that of mth_ddc. At fs/4 it is
// 2 exp(-j pi t / 2), which needs no multiplier either. The sensing lanes use
// the model's own double DDC.
inline Cplx ddc_dump(const double *samples, uint64_t start, int if_period, bool *clipped) {
  static const int in_phase_6[6] = {2, 1, -1, -2, -1, 1};
  static const int quadrature_6[6] = {0, -1, -1, 0, 1, 1};
  static const int in_phase_4[4] = {2, 0, -2, 0};
  static const int quadrature_4[4] = {0, -2, 0, 2};
  double real = 0.0;
  double imag = 0.0;
  bool rail = false;
  for (int t = 0; t < CHIP; t++) {
    uint64_t clock = start + t;
    if (if_period == 4) {
      real += DUMP_KERNEL[t] * in_phase_4[clock % 4] * samples[t];
      imag += DUMP_KERNEL[t] * quadrature_4[clock % 4] * samples[t];
    } else {
      real += DUMP_KERNEL[t] * in_phase_6[clock % 6] * samples[t];
      imag += DUMP_KERNEL[t] * quadrature_6[clock % 6] * samples[t] * std::sqrt(3.0);
    }
    rail = rail || samples[t] >= FULL_SCALE_HIGH || samples[t] <= FULL_SCALE_LOW;
  }
  if (clipped) *clipped = rail;
  return Cplx(real / 8.0, imag / 8.0);
}

// the same dump of an analytic signal, mixed by exp(-j 2 pi t / if_period)
inline Cplx analytic_dump(const Cplx *samples, uint64_t start, int if_period) {
  Cplx sum = 0.0;
  for (int t = 0; t < CHIP; t++) {
    double carrier = 2.0 * M_PI / if_period * double((start + t) % uint64_t(if_period));
    sum += double(DUMP_KERNEL[t]) * samples[t] * std::polar(1.0, -carrier);
  }
  return sum / 8.0;
}

// Correction unit: every aux chip is vectored, a tracker predicts the bias
// theta plus the beat offset, and the residual, the laser phase change over
// tau_a, is summed from the code start of each shot.
struct CorrectionConfig {
  double bandwidth_hz = 100.0;  // loop noise bandwidth in real time
  double damping = 0.707;
  double duty = 1.0;            // share of clocks that carry aux chips
  unsigned acquire_chips = 4096;  // cross products of the frequency aid
  double wide = 10.0;             // loop bandwidth factor right after the aid
  uint64_t wide_chips = 0;        // chips tracked at the wide bandwidth
  double weak = 0.0;              // chips below this magnitude add nothing
  double gain = 1.0;              // G = chip / tau_a
  unsigned shift = 0;             // the unit's loop shift s, in place of the bandwidth
  bool frozen = false;            // tracker held at phase0 + frequency0 * clock
  bool seeded = false;            // narrow loop from phase0 + frequency0 * clock on
  double phase0 = 0.0;
  double frequency0 = 0.0;  // rad per sample
};

class Correction {
 public:
  explicit Correction(const CorrectionConfig &config) : config_(config) {
    gains(config.bandwidth_hz, &proportional_, &integral_);
    gains(config.wide * config.bandwidth_hz, &wide_proportional_, &wide_integral_);
    if (config.shift) {
      int s = int(config.shift);
      proportional_ = std::ldexp(1.0, -s);
      integral_ = std::ldexp(1.0, -(2 * s + 1));
      wide_proportional_ = std::ldexp(1.0, -(s - 4));
      wide_integral_ = std::ldexp(1.0, -(2 * s - 7));
    }
    if (config.seeded) {
      tracking_ = true;
      phase_ = config.phase0;
      frequency_ = config.frequency0;
      tracked_chips_ = config.wide_chips;
    }
  }

  void start_shot() {
    angle_ = 0.0;
    previous_valid_ = false;
  }

  // one aux chip, its dump start clock and clip flag; the angle phi-hat(m)
  double chip(uint64_t clock, Cplx value, bool clipped) {
    if (clipped || std::abs(value) < config_.weak) {
      skipped_++;
      previous_valid_ = false;
      return angle_;
    }
    double measured = std::arg(value);
    if (config_.frozen) {
      double error = wrap(measured - (config_.phase0 + config_.frequency0 * double(clock)));
      angle_ = wrap(angle_ + config_.gain * error);
      return angle_;
    }

    // frequency aid, then the phase loop from the aid's estimate
    if (!tracking_) {
      if (previous_valid_ && clock == previous_clock_ + CHIP) {
        aid_sum_ += std::arg(value * std::conj(previous_value_));
        aid_count_++;
      }
      previous_value_ = value;
      previous_clock_ = clock;
      previous_valid_ = true;
      if (aid_count_ >= config_.acquire_chips) {
        tracking_ = true;
        frequency_ = aid_sum_ / (CHIP * double(aid_count_));
        phase_ = measured;
        clock_ = clock;
      }
      return angle_;
    }

    // the aid leaves a frequency error within the lock-in range of the wide loop
    bool wide = tracked_chips_++ < config_.wide_chips;
    double error = wrap(measured - predicted(clock));
    phase_ = wrap(predicted(clock) + (wide ? wide_proportional_ : proportional_) * error);
    frequency_ += (wide ? wide_integral_ : integral_) * error / CHIP;
    clock_ = clock;
    angle_ = wrap(angle_ + config_.gain * error);
    return angle_;
  }

  double predicted(uint64_t clock) const {
    if (config_.frozen) return wrap(config_.phase0 + config_.frequency0 * double(clock));
    return wrap(phase_ + frequency_ * double(int64_t(clock - clock_)));
  }
  double frequency() const { return config_.frozen ? config_.frequency0 : frequency_; }
  bool tracking() const { return tracking_ || config_.frozen; }
  uint64_t skipped() const { return skipped_; }

 private:
  void gains(double bandwidth, double *proportional, double *integral) const {
    double natural = 2.0 * bandwidth / (config_.damping + 0.25 / config_.damping);
    double update = CHIP / RATE / config_.duty;
    *proportional = 2.0 * config_.damping * natural * update;
    *integral = (natural * update) * (natural * update);
  }

  CorrectionConfig config_;
  double proportional_ = 0.0;
  double integral_ = 0.0;
  double wide_proportional_ = 0.0;
  double wide_integral_ = 0.0;
  uint64_t tracked_chips_ = 0;
  bool tracking_ = false;
  double phase_ = 0.0;
  double frequency_ = 0.0;  // rad per sample
  uint64_t clock_ = 0;
  double angle_ = 0.0;
  double aid_sum_ = 0.0;
  uint64_t aid_count_ = 0;
  bool previous_valid_ = false;
  Cplx previous_value_;
  uint64_t previous_clock_ = 0;
  uint64_t skipped_ = 0;
};

}  // namespace laser
