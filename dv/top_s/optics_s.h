#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "optics.h"

constexpr int FIBERS = 8;

struct Reflector {
  double lag = 0.0;  // chips after the code start, may lie between chips
  Complex value;
};

// Eight single-lane fibers, each a discrete reflector array. The probe and
// the reference tap follow the D optics: lane 0 sees the probe after the
// modulator delay and lane f + 1 sees reflector r of fiber f 8 * lag clocks
// later again. Strain turns every reflector of its fiber at or beyond
// strain_lag, so a sensor whose two reflectors straddle that lag sees it.
class FiberOptics {
 public:
  explicit FiberOptics(uint64_t seed) : random_(seed), probe_(HISTORY) {}

  void clear() {
    for (auto &fiber : reflectors) fiber.clear();
  }

  void add(int fiber, double lag, Complex value) {
    auto &list = reflectors[fiber];
    list.push_back({lag, value});
    std::sort(list.begin(), list.end(),
              [](const Reflector &a, const Reflector &b) { return a.lag < b.lag; });
  }

  Complex at(int fiber, double lag) const {
    for (const Reflector &reflector : reflectors[fiber])
      if (reflector.lag == lag) return reflector.value;
    return Complex(0, 0);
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

  void emit(uint64_t cycle, bool code_bit, bool gate) {
    if (gate && !last_gate_) {
      shot_count++;
      shot = ShotOptics();
      if (on_launch) on_launch(shot_count - 1, shot);
      gates_.push_back({cycle, UINT64_MAX});
      while (gates_.size() > 4) gates_.pop_front();
    }
    if (!gate && last_gate_ && !gates_.empty()) gates_.back().second = cycle;
    last_gate_ = gate;

    if (config.linewidth_hz > 0) {
      std::normal_distribution<double> gauss(
          0.0, std::sqrt(2 * M_PI * config.linewidth_hz / SAMPLE_RATE));
      laser_phase_ += gauss(random_);
    }
    Complex probe(0, 0);
    if (gate)
      probe = std::polar(code_bit ? -1.0 : 1.0,
                         laser_phase_ + shot.probe_phase + config.initial_phase);
    probe_[cycle % HISTORY] = {probe, shot.reference_gain};
    emitted_ = cycle;
  }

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
    if (config.reference_noise) {
      double snr = std::pow(10.0, config.reference_snr_db / 10.0);
      double sigma = config.reference_amplitude / std::sqrt(2.0 * snr);
      value += std::normal_distribution<double>(0.0, sigma)(random_);
    }
    lanes[0] = quantize(value, &reference_clipped);

    // only lags whose echo falls inside a recent gate can be nonzero
    Complex strain = std::polar(1.0, strain_phase(cycle));
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      Complex sum(0, 0);
      const auto &list = reflectors[fiber];
      for (const auto &gate : gates_) {
        double newest = double(cycle) - delay - double(gate.first) + 1.0;
        double end = gate.second == UINT64_MAX ? double(cycle) : double(gate.second);
        double oldest = double(cycle) - delay - end - 1.0;
        if (newest < 0) continue;
        auto from = std::lower_bound(list.begin(), list.end(), oldest / 8.0,
                                     [](const Reflector &r, double lag) { return r.lag < lag; });
        for (auto it = from; it != list.end() && it->lag <= newest / 8.0; ++it) {
          Complex echo = delayed(cycle, delay + 8.0 * it->lag, nullptr);
          if (echo == Complex(0, 0)) continue;
          if (fiber == strain_fiber && it->lag >= config.strain_lag) echo *= strain;
          sum += it->value * echo;
        }
      }
      double sample = (sum * carrier).real();
      if (config.sense_noise_rms > 0)
        sample += std::normal_distribution<double>(0.0, config.sense_noise_rms)(random_);
      lanes[fiber + 1] = quantize(sample, &sense_clipped);
    }
  }

  OpticsConfig config;
  int strain_fiber = -1;
  std::vector<Reflector> reflectors[FIBERS];
  ShotOptics shot;
  uint64_t shot_count = 0;
  uint64_t reference_clipped = 0;
  uint64_t sense_clipped = 0;
  std::function<void(uint64_t, ShotOptics &)> on_launch;

 private:
  static constexpr size_t HISTORY = 1 << 16;

  struct ProbeSample {
    Complex probe;
    double reference_gain;
  };

  // linear between clocks, as in the D optics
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
  std::deque<std::pair<uint64_t, uint64_t>> gates_;
  double laser_phase_ = 0.0;
  bool last_gate_ = false;
  uint64_t emitted_ = 0;
};
