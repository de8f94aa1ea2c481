#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

using Complex = std::complex<double>;

constexpr double SAMPLE_RATE = 480e6;
constexpr int SENSE_LANES = 4;
constexpr int SAMPLE_MAX = 8191;
constexpr int SAMPLE_MIN = -8192;

// per-shot settings, picked when the gate rises
struct ShotOptics {
  double reference_gain = 1.0;
  double probe_phase = 0.0;
};

struct OpticsConfig {
  double if_offset_hz = 0.0;
  double reference_amplitude = 4000.0;
  double reference_snr_db = 200.0;
  bool reference_noise = false;
  double sense_noise_rms = 0.0;
  double linewidth_hz = 0.0;
  double modulator_delay = 64.0;
  double delay_drift_per_second = 0.0;
  double initial_phase = 0.0;

  // sinusoidal strain, added to every lag at or beyond strain_lag
  int strain_lag = -1;
  double strain_amplitude = 0.0;
  double strain_hz = 0.0;
  double strain_step = 0.0;
  uint64_t strain_step_cycle = UINT64_MAX;
};

// synthesizes the converter lanes from the block's own code bit and gate.
// The probe q(e) = gate(e) * chip(e) * exp(j theta(e)) leaves at clock e. The
// reference tap sees it after the modulator delay, the sensing lanes see
// every reflector at lag L chips 8L clocks later again.
class Optics {
 public:
  explicit Optics(uint64_t seed) : random_(seed), probe_(HISTORY) {}

  // reflectivity per lane and lag in chips
  void clear_reflectors() {
    for (auto &lane : reflectivity) lane.clear();
  }

  void rayleigh(int first_lag, int last_lag, double rms) {
    std::normal_distribution<double> gauss(0.0, rms / std::sqrt(2.0));
    for (auto &lane : reflectivity) {
      lane.assign(last_lag + 1, Complex(0, 0));
      for (int lag = first_lag; lag <= last_lag; lag++)
        lane[lag] = Complex(gauss(random_), gauss(random_));
    }
  }

  void reflector(int lag, Complex value, unsigned lane_mask = 0xF) {
    for (int lane = 0; lane < SENSE_LANES; lane++) {
      if (!(lane_mask >> lane & 1)) continue;
      if (int(reflectivity[lane].size()) <= lag) reflectivity[lane].resize(lag + 1);
      reflectivity[lane][lag] = value;
    }
  }

  double strain_phase(uint64_t cycle) const {
    double phase = config.strain_amplitude *
                   std::sin(2 * M_PI * config.strain_hz * double(cycle) / SAMPLE_RATE);
    if (cycle >= config.strain_step_cycle) phase += config.strain_step;
    return phase;
  }

  double delay_at(uint64_t cycle) const {
    return config.modulator_delay +
           config.delay_drift_per_second * double(cycle) / SAMPLE_RATE;
  }

  // light leaving the modulator in this clock
  void emit(uint64_t cycle, bool code_bit, bool gate) {
    if (gate && !last_gate_) {
      shot_count++;
      shot = ShotOptics();
      if (on_launch) on_launch(shot_count - 1, shot);
    }
    last_gate_ = gate;

    if (config.linewidth_hz > 0) {
      std::normal_distribution<double> gauss(0.0, std::sqrt(2 * M_PI * config.linewidth_hz /
                                                            SAMPLE_RATE));
      laser_phase_ += gauss(random_);
    }
    Complex probe(0, 0);
    if (gate) {
      probe = std::polar(code_bit ? -1.0 : 1.0,
                         laser_phase_ + shot.probe_phase + config.initial_phase);
    }
    probe_[cycle % HISTORY] = {probe, shot.reference_gain};
    emitted_ = cycle;
  }

  // converter samples of a clock after the latest emit
  void sample(uint64_t cycle, int16_t lanes[9]) {
    double omega = 2 * M_PI * (1.0 / 6.0 + config.if_offset_hz / SAMPLE_RATE);
    double carrier_phase = std::fmod(omega * double(cycle), 2 * M_PI);
    if (config.if_offset_hz == 0.0) carrier_phase = M_PI / 3.0 * double(cycle % 6);
    Complex carrier = std::polar(1.0, carrier_phase);
    double delay = delay_at(cycle);

    // reference tap
    double gain = 0.0;
    Complex reference = delayed(cycle, delay, &gain);
    double value = config.reference_amplitude * gain * (reference * carrier).real();
    // SNR per converter sample: beat power A^2 / 2 over the white noise variance
    if (config.reference_noise) {
      double snr = std::pow(10.0, config.reference_snr_db / 10.0);
      double sigma = config.reference_amplitude / std::sqrt(2.0 * snr);
      value += std::normal_distribution<double>(0.0, sigma)(random_);
    }
    lanes[0] = quantize(value, &reference_clipped);

    // sensing lanes
    double strain = strain_phase(cycle);
    for (int lane = 0; lane < SENSE_LANES; lane++) {
      Complex sum(0, 0);
      const auto &lags = reflectivity[lane];
      for (size_t lag = 0; lag < lags.size(); lag++) {
        if (lags[lag] == Complex(0, 0)) continue;
        Complex echo = delayed(cycle, delay + 8.0 * double(lag), nullptr);
        if (echo == Complex(0, 0)) continue;
        if (config.strain_lag >= 0 && int(lag) >= config.strain_lag)
          echo *= std::polar(1.0, strain);
        sum += lags[lag] * echo;
      }
      double sample = (sum * carrier).real();
      if (config.sense_noise_rms > 0)
        sample += std::normal_distribution<double>(0.0, config.sense_noise_rms)(random_);
      lanes[lane + 1] = quantize(sample, nullptr);
    }
    for (int lane = SENSE_LANES + 1; lane < 9; lane++) lanes[lane] = 0;
  }

  OpticsConfig config;
  std::vector<Complex> reflectivity[SENSE_LANES];
  ShotOptics shot;
  uint64_t shot_count = 0;
  uint64_t reference_clipped = 0;
  std::function<void(uint64_t, ShotOptics &)> on_launch;

 private:
  static constexpr size_t HISTORY = 1 << 15;

  struct ProbeSample {
    Complex probe;
    double reference_gain;
  };

  // linear between clocks, so a fractional delay gives one-sample chip edges
  Complex delayed(uint64_t cycle, double delay, double *gain) const {
    double position = double(cycle) - delay;
    if (position < 0) return Complex(0, 0);
    uint64_t whole = uint64_t(std::floor(position));
    double fraction = position - double(whole);
    if (cycle - whole >= HISTORY - 1 || whole + 1 > emitted_ + 1) return Complex(0, 0);
    if (fraction > 0 && whole + 1 > emitted_) fraction = 0.0;
    const ProbeSample &early = probe_[whole % HISTORY];
    if (fraction == 0.0) {
      if (gain) *gain = early.reference_gain;
      return early.probe;
    }
    const ProbeSample &late = probe_[(whole + 1) % HISTORY];
    if (gain) *gain = early.reference_gain * (1 - fraction) + late.reference_gain * fraction;
    return early.probe * (1 - fraction) + late.probe * fraction;
  }

  static int16_t quantize(double value, uint64_t *clipped) {
    double rounded = std::round(value);
    if (rounded > SAMPLE_MAX || rounded < SAMPLE_MIN) {
      if (clipped) (*clipped)++;
      rounded = rounded > 0 ? SAMPLE_MAX : SAMPLE_MIN;
    }
    return int16_t(rounded);
  }

  std::mt19937_64 random_;
  std::vector<ProbeSample> probe_;
  double laser_phase_ = 0.0;
  bool last_gate_ = false;
  uint64_t emitted_ = 0;
};
