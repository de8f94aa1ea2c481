#pragma once

#include <cstdint>
#include <functional>

#include "optics.h"

constexpr int S_FIBERS = 8;

// Eight single-lane fibers from two four-lane optics models fed with the
// same probe: fibers 0 to 3 are the sensing lanes of the first, fibers 4 to
// 7 those of the second, and lane 0 is the reference tap of the first. The
// laser phase is drawn in each model separately, so the linewidth must stay
// 0 to keep both halves on one laser.
class FiberOptics {
 public:
  explicit FiberOptics(uint64_t seed) : low_(seed), high_(seed * 31 + 17) {}

  // weak backscatter on every lag of every fiber, before the reflectors
  void floor(int last_lag, double rms) {
    low_.rayleigh(0, last_lag, rms);
    high_.rayleigh(0, last_lag, rms);
  }

  void reflector(int fiber, int lag, Complex value) {
    half(fiber).reflector(lag, value, 1u << (fiber % SENSE_LANES));
  }

  void emit(uint64_t cycle, bool code_bit, bool gate) {
    low_.config = config;
    high_.config = config;
    high_.config.reference_noise = false;
    low_.on_launch = on_launch;
    high_.on_launch = on_launch;
    low_.emit(cycle, code_bit, gate);
    high_.emit(cycle, code_bit, gate);
  }

  void sample(uint64_t cycle, int16_t lanes[9]) {
    int16_t upper[9];
    low_.sample(cycle, lanes);
    high_.sample(cycle, upper);
    for (int lane = 1; lane <= SENSE_LANES; lane++) lanes[SENSE_LANES + lane] = upper[lane];
  }

  uint64_t shot_count() const { return low_.shot_count; }
  uint64_t reference_clipped() const { return low_.reference_clipped; }

  OpticsConfig config;
  std::function<void(uint64_t, ShotOptics &)> on_launch;

 private:
  Optics &half(int fiber) { return fiber < SENSE_LANES ? low_ : high_; }

  Optics low_;
  Optics high_;
};
