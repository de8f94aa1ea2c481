#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <utility>
#include <vector>

#include "sim_check.h"

using Complex = std::complex<double>;

constexpr double SAMPLE_RATE = 480e6;
constexpr int LANES = 9;
constexpr int SENSE_LANES_MAX = LANES - 1;
constexpr int SAMPLE_MAX = 8191;
constexpr int SAMPLE_MIN = -8192;

// D: lanes 1 and 2 carry fiber 0 X and Y, lanes 3 and 4 fiber 1.
// S: lane k carries fiber k - 1. Lane 0 is the reference tap in both.
enum class Layout { D, S };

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

  // sinusoidal strain, added to every lag at or beyond strain_lag of the
  // strained fiber (every fiber when strain_fiber is negative)
  int strain_lag = -1;
  int strain_fiber = -1;
  double strain_amplitude = 0.0;
  double strain_hz = 0.0;
  double strain_step = 0.0;
  uint64_t strain_step_cycle = UINT64_MAX;

  // white noise on the reference tap at an SNR, and on every sensing lane
  void noise(double snr_db, double sense_rms) {
    reference_noise = true;
    reference_snr_db = snr_db;
    sense_noise_rms = sense_rms;
  }
};

// Aux interferometer on the aux lane (D lane 5, S lane 8): the laser beaten
// against itself tau_a earlier, shifted by fs/4 plus a beat offset.
// The SNR per chip is the chip power over the noise variance per chip at the
// aux mth_ddc output. With either mixer that DDC gives a chip of 3 A for a
// tone of amplitude A, and 84 / 16 times the variance of white converter
// noise (exactly at fs/4, whatever the LO phase of the window), so the
// converter noise has sigma = A sqrt(9 / (5.25 SNR)).
struct AuxOptics {
  bool enabled = false;
  int if_period = 4;  // samples per cycle of the aux beat's shift, fs/4 or fs/6
  double delay = 8.0;  // tau_a, samples
  double amplitude = 4000.0;
  double snr_chip_db = 60.0;
  bool noise = true;
  double offset_hz = 0.0;
  double bias = 0.0;   // theta at the start, rad
  double drift = 0.0;  // theta drift, rad/s
  double dc_offset = 0.0;  // constant converter offset of the lane, LSB, dark or lit

  // theta steps by the second value from the clock of the first on
  std::vector<std::pair<uint64_t, double>> bias_steps;

  // The beat is dark before this clock, and its shift, offset and theta run
  // from it, so moving the start by whole chips moves a noiseless aux scene
  // with it.
  uint64_t start = 0;

  double noise_sigma() const {
    double snr = std::pow(10.0, snr_chip_db / 10.0);
    return amplitude * std::sqrt(9.0 / (5.25 * snr));
  }

  // nominal chip at the aux DDC output, before the vectoring gain
  double chip_magnitude() const { return 3.0 * amplitude; }
};

// a span of aux samples whose amplitude is scaled: above 1 a clip burst,
// below 1 a dropout
struct AuxBurst {
  uint64_t first = 0;
  uint64_t last = 0;
  double gain = 1.0;
};

struct Reflector {
  double lag = 0.0;  // chips after the code start, may lie between chips
  Complex value;
};

// Converter lanes synthesized from the block's own code bit and gate. One
// laser feeds both the probe and the local oscillator. Its phase phi(t) is a
// Wiener phase whose step in each clock has a variance of 2 pi linewidth / fs.
// The probe leaves the modulator at clock e as gate(e) chip(e) exp(j phi(e)).
// Lane 0 sees it after the modulator delay, a sensing lane sees a scatterer
// at lag L 8L clocks later again, and every lane beats what arrives at clock
// t against the local oscillator exp(-j phi(t)).
class Optics {
 public:
  Optics(uint64_t seed, Layout layout)
      : layout(layout),
        random_(seed),
        laser_random_(seed * 7919 + 11),
        aux_random_(seed * 104729 + 3),
        probe_(HISTORY_MIN) {}

  int sense_lanes() const { return layout == Layout::D ? 4 : 8; }
  int fiber_of(int lane) const { return layout == Layout::D ? lane / 2 : lane; }

  // converter lane of the aux interferometer; in S it is fiber 7's lane
  int aux_lane() const { return layout == Layout::D ? 5 : 8; }

  // aux clip burst or dropout over converter samples first to last
  void aux_burst(uint64_t first, uint64_t samples, double gain) {
    aux_bursts_.push_back({first, first + samples - 1, gain});
  }

  // scatterers of a sensing lane (0 is converter lane 1), sorted by lag
  const std::vector<Reflector> &reflectors(int lane) const { return lanes_[lane]; }

  void clear() {
    for (auto &lane : lanes_) lane.clear();
  }

  // Rayleigh backscatter at every whole lag of every sensing lane, in place
  // of what the lane held
  void rayleigh(int first_lag, int last_lag, double rms) {
    std::normal_distribution<double> gauss(0.0, rms / std::sqrt(2.0));
    for (int lane = 0; lane < sense_lanes(); lane++) {
      lanes_[lane].clear();
      // the imaginary part is drawn first, which keeps the scenes of
      // earlier runs
      for (int lag = first_lag; lag <= last_lag; lag++) {
        double im = gauss(random_);
        double re = gauss(random_);
        add(lane, lag, Complex(re, im));
      }
    }
  }

  void add(int lane, double lag, Complex value) {
    auto &list = lanes_[lane];
    auto place = std::upper_bound(list.begin(), list.end(), lag,
                                  [](double key, const Reflector &r) { return key < r.lag; });
    list.insert(place, {lag, value});
    longest_lag_ = std::max(longest_lag_, lag);
  }

  // the scatterer at exactly this lag takes the value, or one is added
  void set(int lane, double lag, Complex value) {
    for (Reflector &reflector : lanes_[lane]) {
      if (reflector.lag != lag) continue;
      reflector.value = value;
      return;
    }
    add(lane, lag, value);
  }

  void reflector(double lag, Complex value, unsigned lane_mask = 0xFF) {
    for (int lane = 0; lane < sense_lanes(); lane++)
      if (lane_mask >> lane & 1) set(lane, lag, value);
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

  double linewidth() const {
    return linewidth_override >= 0 ? linewidth_override : config.linewidth_hz;
  }

  // laser phase at a clock; the walk is drawn forward only, from its own
  // generator, so the noise of a scene does not depend on the linewidth
  double laser_phase(uint64_t cycle) {
    check(cycle + 1 >= laser_next_, "optics: laser phase of clock %llu asked after %llu",
          (unsigned long long)cycle, (unsigned long long)laser_next_);
    bool walk = linewidth() > 0;
    double step = walk ? std::sqrt(2 * M_PI * linewidth() / SAMPLE_RATE) : 1.0;
    std::normal_distribution<double> gauss(0.0, step);
    for (; laser_next_ <= cycle; laser_next_++) {
      if (walk) laser_ += gauss(laser_random_);
      laser_history_[laser_next_ % LASER_HISTORY] = laser_;
    }
    return laser_;
  }

  // laser phase at a fractional clock within the recent history, linear
  // between clocks
  double laser_phase_before(uint64_t cycle, double delay) {
    laser_phase(cycle);
    double position = double(cycle) - delay;
    if (position <= 0) return laser_history_[0];
    uint64_t whole = uint64_t(std::floor(position));
    double fraction = position - double(whole);
    check(whole + LASER_HISTORY > cycle + 1, "optics: aux delay %.2f beyond the laser history",
          delay);
    double early = laser_history_[whole % LASER_HISTORY];
    if (fraction == 0.0) return early;
    return early * (1 - fraction) + laser_history_[(whole + 1) % LASER_HISTORY] * fraction;
  }

  // theta plus the beat offset at a clock, without the IF and the laser
  double aux_beat_phase(uint64_t cycle) const {
    double seconds = double(cycle - std::min(cycle, aux.start)) / SAMPLE_RATE;
    double offset = 2 * M_PI * std::fmod(aux.offset_hz * seconds, 1.0);
    double steps = 0.0;
    for (const auto &step : aux.bias_steps)
      if (cycle >= step.first) steps += step.second;
    return aux.bias + aux.drift * seconds + offset + steps;
  }

  // light leaving the modulator in this clock
  void emit(uint64_t cycle, bool code_bit, bool gate) {
    if (gate && !last_gate_) {
      shot_count++;
      shot = ShotOptics();
      if (on_launch) on_launch(shot_count - 1, shot);
      gates_.push_back({cycle, UINT64_MAX});
      while (gates_.size() > GATES) gates_.pop_front();
    }
    if (!gate && last_gate_ && !gates_.empty()) gates_.back().second = cycle;
    last_gate_ = gate;

    double phase = laser_phase(cycle);
    Complex probe(0, 0);
    if (gate)
      probe = std::polar(code_bit ? -1.0 : 1.0, phase + shot.probe_phase + config.initial_phase);
    probe_[cycle % probe_.size()] = {probe, shot.reference_gain};
    emitted_ = cycle;
  }

  // converter samples of a clock after the latest emit
  void sample(uint64_t cycle, int16_t lanes[LANES]) {
    double omega = 2 * M_PI * (1.0 / 6.0 + config.if_offset_hz / SAMPLE_RATE);
    double carrier_phase = std::fmod(omega * double(cycle), 2 * M_PI);
    if (config.if_offset_hz == 0.0) carrier_phase = M_PI / 3.0 * double(cycle % 6);
    Complex carrier = std::polar(1.0, carrier_phase);
    if (linewidth() > 0) carrier *= std::polar(1.0, -laser_phase(cycle));
    double delay = delay_at(cycle);
    keep_history(delay + 8.0 * longest_lag_ + 2.0);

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

    // only lags whose echo falls in a recent gate can be lit
    std::vector<std::pair<double, double>> windows = lit_lags(cycle, delay);
    Complex strain = std::polar(1.0, strain_phase(cycle));
    for (int lane = 0; lane < sense_lanes(); lane++) {
      const auto &list = lanes_[lane];
      bool strained = config.strain_lag >= 0 &&
                      (config.strain_fiber < 0 || config.strain_fiber == fiber_of(lane));
      Complex sum(0, 0);
      for (const auto &window : windows) {
        auto from = std::lower_bound(list.begin(), list.end(), window.first,
                                     [](const Reflector &r, double lag) { return r.lag < lag; });
        for (auto it = from; it != list.end() && it->lag <= window.second; ++it) {
          if (it->value == Complex(0, 0)) continue;
          Complex echo = delayed(cycle, delay + 8.0 * it->lag, nullptr);
          if (echo == Complex(0, 0)) continue;
          if (strained && it->lag >= config.strain_lag) echo *= strain;
          sum += it->value * echo;
        }
      }
      double sample = (sum * carrier).real();
      if (config.sense_noise_rms > 0)
        sample += std::normal_distribution<double>(0.0, config.sense_noise_rms)(random_);
      lanes[lane + 1] = quantize(sample, &sense_clipped);
    }
    for (int lane = sense_lanes() + 1; lane < LANES; lane++) lanes[lane] = 0;
    if (aux.enabled) lanes[aux_lane()] = aux_sample(cycle);
  }

  const Layout layout;
  OpticsConfig config;
  ShotOptics shot;
  uint64_t shot_count = 0;
  uint64_t reference_clipped = 0;
  uint64_t sense_clipped = 0;
  std::function<void(uint64_t, ShotOptics &)> on_launch;

  // a linewidth for the whole run in place of the one the case sets, when
  // not negative
  double linewidth_override = -1.0;

  AuxOptics aux;
  uint64_t aux_clipped = 0;

 private:
  static constexpr size_t HISTORY_MIN = 1 << 16;
  static constexpr size_t GATES = 8;
  static constexpr size_t LASER_HISTORY = 256;

  struct ProbeSample {
    Complex probe;
    double reference_gain;
  };

  // The probe history is also the laser history, since every probe sample
  // carries the laser phase of its clock. It grows before a lookup would
  // reach past it.
  void keep_history(double longest_delay) {
    size_t needed = size_t(std::ceil(longest_delay)) + 2;
    if (needed < probe_.size()) return;
    size_t size = probe_.size();
    while (size <= needed) size *= 2;
    std::vector<ProbeSample> grown(size, ProbeSample{Complex(0, 0), 0.0});
    uint64_t oldest = emitted_ + 1 > probe_.size() ? emitted_ + 1 - probe_.size() : 0;
    for (uint64_t clock = oldest; clock <= emitted_; clock++)
      grown[clock % size] = probe_[clock % probe_.size()];
    probe_.swap(grown);
  }

  // lag spans, merged, whose echo lies within a gate of the recent shots
  std::vector<std::pair<double, double>> lit_lags(uint64_t cycle, double delay) const {
    std::vector<std::pair<double, double>> spans;
    for (const auto &gate : gates_) {
      double newest = double(cycle) - delay - double(gate.first) + 1.0;
      double end = gate.second == UINT64_MAX ? double(cycle) : double(gate.second);
      double oldest = double(cycle) - delay - end - 1.0;
      if (newest < 0) continue;
      spans.push_back({oldest / 8.0, newest / 8.0});
    }
    std::sort(spans.begin(), spans.end());
    std::vector<std::pair<double, double>> merged;
    for (const auto &span : spans) {
      if (!merged.empty() && span.first <= merged.back().second)
        merged.back().second = std::max(merged.back().second, span.second);
      else
        merged.push_back(span);
    }
    return merged;
  }

  // linear between clocks, so a fractional delay gives one-sample chip edges
  Complex delayed(uint64_t cycle, double delay, double *gain) const {
    double position = double(cycle) - delay;
    if (position < 0) return Complex(0, 0);
    uint64_t whole = uint64_t(std::floor(position));
    double fraction = position - double(whole);
    if (whole + 1 > emitted_ + 1) return Complex(0, 0);
    if (fraction > 0 && whole + 1 > emitted_) fraction = 0.0;
    const ProbeSample &early = probe_[whole % probe_.size()];
    if (fraction == 0.0) {
      if (gain) *gain = early.reference_gain;
      return early.probe;
    }
    const ProbeSample &late = probe_[(whole + 1) % probe_.size()];
    if (gain) *gain = early.reference_gain * (1 - fraction) + late.reference_gain * fraction;
    return early.probe * (1 - fraction) + late.probe * fraction;
  }

  // The aux noise comes from its own generator, so an aux lane leaves the
  // noise of every other lane as it was.
  int16_t aux_sample(uint64_t cycle) {
    double gain = 1.0;
    for (const AuxBurst &burst : aux_bursts_)
      if (cycle >= burst.first && cycle <= burst.last) gain *= burst.gain;
    if (cycle < aux.start) gain = 0.0;
    uint64_t since = cycle - std::min(cycle, aux.start);
    double carrier = 2.0 * M_PI / aux.if_period * double(since % uint64_t(aux.if_period));
    double laser = laser_phase(cycle) - laser_phase_before(cycle, aux.delay);
    double value = aux.amplitude * gain * std::cos(carrier + aux_beat_phase(cycle) + laser);
    value += aux.dc_offset;
    if (aux.noise) value += std::normal_distribution<double>(0.0, aux.noise_sigma())(aux_random_);
    return quantize(value, &aux_clipped);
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
  std::mt19937_64 laser_random_;
  std::mt19937_64 aux_random_;
  std::vector<AuxBurst> aux_bursts_;
  double laser_history_[LASER_HISTORY] = {};
  std::vector<Reflector> lanes_[SENSE_LANES_MAX];
  std::vector<ProbeSample> probe_;
  std::deque<std::pair<uint64_t, uint64_t>> gates_;
  double longest_lag_ = 0.0;
  double laser_ = 0.0;
  uint64_t laser_next_ = 0;
  bool last_gate_ = false;
  uint64_t emitted_ = 0;
};
