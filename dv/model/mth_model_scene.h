#pragma once

#include <cmath>
#include <random>
#include <vector>

#include "mth_model.h"

namespace mth {

// one sensing-lane scatterer, lag in samples after launch
struct Scatterer {
  double delay;
  CplxD amplitude;
};

// D optics: every launch sends its code on every sensing lane, the
// reference lane is left at zero
struct Optics {
  struct Launch {
    uint64_t clock;
    bool code_b;
    unsigned code_log2;
    double phase;
    double strain = 0.0;  // extra phase of scatterers at or beyond strain_delay
  };
  double strain_delay = 1e30;
  std::vector<Launch> launches;
  std::vector<std::vector<Scatterer>> lanes;  // per sensing lane
  double noise = 0.0;
  uint32_t noise_seed = 1;
  double if_offset = 0.0;  // cycles per sample above fs/6

  int sample(uint64_t clock, int lane) const {
    if (lane < 1 || lane > static_cast<int>(lanes.size())) return 0;
    double value = 0.0;
    for (const Launch &launch : launches) {
      unsigned chips = 1u << launch.code_log2;
      for (const Scatterer &scatterer : lanes[lane - 1]) {
        double since = static_cast<double>(clock) - static_cast<double>(launch.clock) -
                       scatterer.delay;
        if (since < 0 || since >= chips * CHIP_SAMPLES) continue;
        unsigned chip = static_cast<unsigned>(since) / CHIP_SAMPLES;
        int sign = golay_chip(launch.code_b, launch.code_log2, chip);
        double carrier = 2.0 * M_PI * static_cast<double>(clock % IF_PERIOD) / IF_PERIOD +
                         2.0 * M_PI * if_offset * static_cast<double>(clock);
        double extra = scatterer.delay >= strain_delay ? launch.strain : 0.0;
        value += sign * std::real(scatterer.amplitude *
                                  std::polar(1.0, carrier + launch.phase + extra));
      }
    }
    if (noise > 0.0) {
      std::mt19937 generator(noise_seed ^ static_cast<uint32_t>(clock * 2654435761u) ^
                             static_cast<uint32_t>(lane * 40503u));
      std::normal_distribution<double> normal(0.0, noise);
      value += normal(generator);
    }
    long rounded = std::lround(value);
    long limit = (1L << (SAMPLE_W - 1)) - 1;
    if (rounded > limit) rounded = limit;
    if (rounded < -limit - 1) rounded = -limit - 1;
    return static_cast<int>(rounded);
  }
};

// A and B launched a multiple of 6 clocks apart, so the phasor is 1 when
// both launch phases are equal and the IF is exactly fs/6
inline PairControl make_pair(uint64_t clock_a, uint64_t spacing, unsigned held_delay) {
  PairControl control;
  control.a.launch_clock = clock_a;
  control.a.held_delay = held_delay;
  control.b = control.a;
  control.b.launch_clock = clock_a + spacing;
  control.b.code_b = true;
  return control;
}

// held frequency of an IF offset in cycles per sample, and the phasor
// exp(j(phi_A - phi_B)) of the two launch phases at the IF
inline void set_held_values(PairControl &control, double if_offset, double phase_a,
                            double phase_b) {
  int32_t held_freq = static_cast<int32_t>(std::lround(if_offset * CHIP_SAMPLES * (1 << NCO_W)));
  control.a.held_freq = held_freq;
  control.b.held_freq = held_freq;
  control.freq = held_freq;
  double difference = phase_a - phase_b +
                      2.0 * M_PI * if_offset *
                          (static_cast<double>(control.a.launch_clock) -
                           static_cast<double>(control.b.launch_clock));
  control.phasor_re = static_cast<int>(std::lround(std::cos(difference) * (1 << PHASOR_FRAC)));
  control.phasor_im = static_cast<int>(std::lround(std::sin(difference) * (1 << PHASOR_FRAC)));
}

// D accuracy scene: a Rayleigh scatterer per chip at a random fraction of a
// chip on each lane, converter noise of 4 LSB, an IF offset of up to 100 kHz
// and 200 bins; the code length and gauge follow from the trial
struct AccuracyScene {
  Config config;
  PairControl control;
  Optics optics;
};

inline void draw_accuracy_scene(std::mt19937 &generator, int trial, AccuracyScene &scene) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  std::normal_distribution<double> normal(0.0, 1.0);
  Config &config = scene.config;
  config = Config::reset_value(Variant::D);
  config.code_log2 = CODE_LOG2_MIN + trial % 2;
  config.bins = 200;
  config.round_trip = 512;
  const unsigned gauges[] = {1, 4, 16};
  config.gauge = gauges[trial % 3];

  Optics &optics = scene.optics;
  optics.lanes.resize(sense_lanes(Variant::D));
  optics.noise = 4.0;
  optics.noise_seed = static_cast<uint32_t>(generator());
  optics.if_offset = (2.0 * fraction(generator) - 1.0) * 100e3 / 480e6;
  unsigned held_delay = 60 + trial;
  for (auto &lane : optics.lanes)
    for (unsigned lag = 0; lag < config.bins + 20; lag++)
      lane.push_back({held_delay + CHIP_SAMPLES * (lag + fraction(generator)),
                      CplxD(normal(generator), normal(generator)) * 100.0});

  PairControl &control = scene.control;
  control = make_pair(900 + trial, 4100 + 7 * trial, held_delay);
  double phase_a = 2.0 * M_PI * fraction(generator);
  double phase_b = 2.0 * M_PI * fraction(generator);
  set_held_values(control, optics.if_offset, phase_a, phase_b);
  optics.launches.push_back({control.a.launch_clock, false, config.code_log2, phase_a});
  optics.launches.push_back({control.b.launch_clock, true, config.code_log2, phase_b});
}

}  // namespace mth
