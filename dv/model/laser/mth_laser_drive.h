#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "mth_laser_correction.h"
#include "mth_model.h"
#include "mth_model_stage.h"

namespace laser {

// Launch phase of a burst as mth_carrier forms it, in double precision:
// 32-chip segment sums of the code-wiped chips, unwrapped, and a
// least-squares line evaluated at the centre of chip 0. The slope of that
// line, in turns per chip, is the burst frequency.
struct BurstLine {
  double phase = 0.0;      // rad
  double frequency = 0.0;  // turns per chip
};

inline BurstLine burst_line(const std::vector<mth::CplxD> &reference, bool code_b, unsigned log2,
                            const std::vector<double> *angle = nullptr) {
  std::vector<int> code = mth::golay_code(code_b, log2);
  unsigned segments = unsigned(code.size()) / 32;
  std::vector<mth::CplxD> sums(segments, 0.0);
  for (size_t chip = 0; chip < code.size(); chip++) {
    mth::CplxD value = double(code[chip]) * reference[chip];
    if (angle) value *= std::polar(1.0, (*angle)[chip]);
    sums[chip / 32] += value;
  }
  double base = std::arg(sums[0]);
  std::vector<double> unwrapped(segments, 0.0);
  for (unsigned m = 1; m < segments; m++) {
    double step = m >= 2 ? unwrapped[m - 1] - unwrapped[m - 2] : 0.0;
    double predicted = unwrapped[m - 1] + step;
    unwrapped[m] = predicted + wrap(std::arg(sums[m]) - base - predicted);
  }
  double mean_x = 0.0, mean_u = 0.0;
  for (unsigned m = 0; m < segments; m++) {
    mean_x += (32.0 * m + 15.5) / segments;
    mean_u += unwrapped[m] / segments;
  }
  double sxy = 0.0, sxx = 0.0;
  for (unsigned m = 0; m < segments; m++) {
    double x = 32.0 * m + 15.5 - mean_x;
    sxy += x * (unwrapped[m] - mean_u);
    sxx += x * x;
  }
  double slope = sxx > 0 ? sxy / sxx : 0.0;
  return {base + mean_u - slope * mean_x, slope / (2.0 * M_PI)};
}

inline double launch_phase(const std::vector<mth::CplxD> &reference, bool code_b, unsigned log2,
                           const std::vector<double> *angle = nullptr) {
  return burst_line(reference, code_b, log2, angle).phase;
}

// noise bandwidth of the unit's narrow loop at shift s
inline double shift_bandwidth(unsigned shift) { return 2.25e7 * std::ldexp(1.0, -int(shift)); }

// every launch of the block, in clock order
struct DriveLaunch {
  uint64_t clock = 0;
  unsigned held_delay = 64;
  bool code_b = false;
};

// control values of one pair, as its frame header and trailer give them
struct PairValues {
  uint32_t pair = 0;
  uint64_t launch_a = 0;
  uint64_t launch_b = 0;
  unsigned held_delay = 64;
  int32_t held_freq = 0;  // turns per chip * 2^24
  uint16_t phase_a = 0;   // turns * 2^16
  uint16_t phase_b = 0;
  bool applied = false;
  bool init = false;
};

struct DriveSetup {
  mth::Variant variant = mth::Variant::S;
  mth::Config config;
  mth::STables tables;
  int aux_period = 4;        // aux mixer at fs / aux_period
  unsigned bandwidth = 6;    // LASER.BANDWIDTH
  double gain = 1.0;         // LASER.GAIN / 1024
  double weak = 0.0;         // aux chips below this magnitude are skipped
  double ideal_freq = 0.0;   // true derotation frequency, turns per chip * 2^24
  // The tracker starts in its narrow loop at a known chip phase (at clock
  // 0) and beat frequency, in place of the aid and the wide loop.
  bool seeded = false;
  double seed_phase = 0.0;      // rad
  double seed_frequency = 0.0;  // rad per sample
};

// control values that drive the double chain: the block's, the ideal
// ones, or the block's held frequency or launch phases alone
enum Drive { BLOCK_VALUES, IDEAL_VALUES, BLOCK_FREQUENCY, BLOCK_PHASES, DRIVES };

inline const char *drive_name(int drive) {
  static const char *names[DRIVES] = {"block's values", "ideal values",
                                      "block's held frequency", "block's launch phases"};
  return names[drive];
}

// output phases of one pair (sensors in walk order, or D gauge outputs)
struct PairPhases {
  bool applied = false;
  bool init = false;
  std::vector<double> phase;
};

using RunPhases = std::map<uint32_t, PairPhases>;

// The double-precision chain driven by the block's launches and control
// values. track() runs the tracker on the aux chips of every launch's dump
// grid, in and between shots, with the unit's acquisition: a frequency aid
// over 16,384 chips, the wide loop for 2^(s+1) chips, then the narrow loop.
// pair() gives the outputs of a pair for every drive. The correction is
// applied to the pairs that the block applied it to.
class DoubleDrive {
 public:
  explicit DoubleDrive(const DriveSetup &setup) : setup_(setup) {}

  void track(const mth::SampleSource &source, const std::vector<DriveLaunch> &launches) {
    const mth::Config &config = setup_.config;
    unsigned shift = 8 + setup_.bandwidth;
    CorrectionConfig tracked;
    tracked.shift = shift;
    tracked.acquire_chips = 1u << 14;
    tracked.wide_chips = uint64_t(1) << (shift + 1);
    tracked.weak = setup_.weak;
    tracked.gain = setup_.gain;
    tracked.seeded = setup_.seeded;
    tracked.phase0 = setup_.seed_phase;
    tracked.frequency0 = setup_.seed_frequency;
    Correction tracker(tracked);
    int lane = mth::aux_lane(setup_.variant);
    unsigned window = mth::shot_chips(config);
    double samples[CHIP];
    for (size_t index = 0; index < launches.size(); index++) {
      uint64_t start = launches[index].clock + launches[index].held_delay;
      uint64_t next = index + 1 < launches.size()
                          ? launches[index + 1].clock + launches[index + 1].held_delay
                          : start + uint64_t(CHIP) * window;
      std::vector<double> &angles = angles_[launches[index].clock];
      tracker.start_shot();
      for (unsigned chip = 0; start + uint64_t(CHIP) * chip + CHIP - 1 < next; chip++) {
        uint64_t clock = start + uint64_t(CHIP) * chip;
        for (int t = 0; t < CHIP; t++) samples[t] = source(clock + t, lane);
        bool clipped = false;
        Cplx value = ddc_dump(samples, clock, setup_.aux_period, &clipped);
        double angle = tracker.chip(clock, value, clipped);
        if (chip < window) angles.push_back(angle);
      }
    }
    skipped_ = tracker.skipped();
  }

  std::array<PairPhases, DRIVES> pair(const mth::SampleSource &source,
                                      const PairValues &values) const {
    const mth::Config &config = setup_.config;
    unsigned chips = mth::shot_chips(config);
    unsigned code = config.code_length();
    int lanes = mth::sense_lanes(setup_.variant);
    auto found_a = angles_.find(values.launch_a);
    auto found_b = angles_.find(values.launch_b);
    bool corrected = values.applied && found_a != angles_.end() && found_b != angles_.end() &&
                     found_a->second.size() == chips && found_b->second.size() == chips;

    // chips of both shots, corrected, and derotated by the block's or the ideal frequency
    std::array<std::vector<std::vector<mth::CplxD>>, 2> bins_block, bins_ideal;
    std::array<double, 2> phase_block, phase_ideal;
    for (int shot = 0; shot < 2; shot++) {
      bool code_b = shot == 1;
      uint64_t launch = code_b ? values.launch_b : values.launch_a;
      const std::vector<double> *angle =
          corrected ? &(code_b ? found_b : found_a)->second : nullptr;
      std::vector<std::vector<mth::CplxD>> raw(lanes);
      for (int lane = 0; lane < lanes; lane++)
        raw[lane] = mth::ddc_chips_double(source, lane + 1, launch, values.held_delay, chips);
      for (int derotation = 0; derotation < 2; derotation++) {
        double frequency = derotation == 0 ? double(values.held_freq) : setup_.ideal_freq;
        std::vector<mth::CplxD> rotation(chips);
        for (unsigned chip = 0; chip < chips; chip++) {
          double turns = std::ldexp(frequency, -mth::NCO_W) * chip;
          rotation[chip] = std::polar(1.0, (angle ? (*angle)[chip] : 0.0) - 2.0 * M_PI * turns);
        }
        std::vector<std::vector<mth::CplxD>> &bins =
            derotation == 0 ? bins_block[shot] : bins_ideal[shot];
        bins.resize(lanes);
        for (int lane = 0; lane < lanes; lane++) {
          std::vector<mth::CplxD> derotated = raw[lane];
          for (unsigned chip = 0; chip < chips; chip++) derotated[chip] *= rotation[chip];
          std::vector<mth::CplxD> corr_a, corr_b;
          mth::golay_lattice(derotated, config.code_log2, corr_a, corr_b);
          const std::vector<mth::CplxD> &own = code_b ? corr_b : corr_a;
          bins[lane].assign(own.begin() + config.bin_offset,
                            own.begin() + config.bin_offset + config.bins);
        }
      }
      phase_block[shot] =
          2.0 * M_PI * double(code_b ? values.phase_b : values.phase_a) / 65536.0;
      std::vector<mth::CplxD> reference =
          mth::ddc_chips_double(source, 0, launch, values.held_delay, code);
      phase_ideal[shot] = launch_phase(reference, code_b, config.code_log2);
    }

    std::array<PairPhases, DRIVES> result;
    for (int drive = 0; drive < DRIVES; drive++) {
      bool block_freq = drive == BLOCK_VALUES || drive == BLOCK_FREQUENCY;
      bool block_phases = drive == BLOCK_VALUES || drive == BLOCK_PHASES;
      const auto &bins = block_freq ? bins_block : bins_ideal;
      const auto &phases = block_phases ? phase_block : phase_ideal;
      Cplx phasor = std::polar(1.0, phases[0] - phases[1]);
      std::vector<std::vector<mth::CplxD>> sum = bins[0];
      for (size_t lane = 0; lane < sum.size(); lane++)
        for (size_t bin = 0; bin < sum[lane].size(); bin++) sum[lane][bin] += bins[1][lane][bin] * phasor;
      result[drive].applied = values.applied;
      result[drive].init = values.init;
      result[drive].phase = outputs(sum);
    }
    return result;
  }

  // both steps over a whole run
  std::array<RunPhases, DRIVES> run(const mth::SampleSource &source,
                                    const std::vector<DriveLaunch> &launches,
                                    const std::vector<PairValues> &pairs) {
    track(source, launches);
    std::array<RunPhases, DRIVES> result;
    for (const PairValues &values : pairs) {
      std::array<PairPhases, DRIVES> phases = pair(source, values);
      for (int drive = 0; drive < DRIVES; drive++) result[drive][values.pair] = phases[drive];
    }
    return result;
  }

  uint64_t skipped() const { return skipped_; }

 private:
  std::vector<double> outputs(const std::vector<std::vector<mth::CplxD>> &bins) const {
    mth::DoubleModel model(setup_.variant);
    std::vector<double> phases;
    if (setup_.variant == mth::Variant::D) {
      for (const mth::DoubleOut &out : model.phase(bins, setup_.config)) phases.push_back(out.phase);
      return phases;
    }
    mth::SensorReference reference = model.sensors(
        bins, mth::select_reflectors(setup_.tables, setup_.config), setup_.tables, setup_.config);
    for (const mth::SensorDouble &sensor : reference.sensors) phases.push_back(sensor.out.phase);
    return phases;
  }

  DriveSetup setup_;
  std::map<uint64_t, std::vector<double>> angles_;  // window chips by launch clock
  uint64_t skipped_ = 0;
};

// Laser figure of a run pair as the top-level target case forms it. The
// laser-induced phase of an output is its phase in the run with the laser
// less that in the run without it. Pairs are split by APPLIED of the run
// with the laser, initialization pairs of either run are left out, and
// every output's mean over each set is removed, because accumulated phases
// carry the noise of their first pair.
struct LaserFigure {
  double uncorrected = 0.0;  // rad rms
  double corrected = 0.0;
  unsigned uncorrected_count = 0;
  unsigned corrected_count = 0;
  double reduction_db() const {
    return corrected > 0 && uncorrected > 0 ? 20.0 * std::log10(uncorrected / corrected) : 0.0;
  }
};

inline double set_rms(const RunPhases &with, const RunPhases &without, bool applied,
                      const std::function<bool(size_t)> &chosen, unsigned *count) {
  std::map<size_t, std::vector<double>> differences;
  for (const auto &entry : with) {
    auto other = without.find(entry.first);
    if (other == without.end() || entry.second.applied != applied) continue;
    if (entry.second.init || other->second.init) continue;
    const std::vector<double> &seen = entry.second.phase;
    const std::vector<double> &reference = other->second.phase;
    for (size_t index = 0; index < seen.size() && index < reference.size(); index++)
      if (chosen(index)) differences[index].push_back(wrap(seen[index] - reference[index]));
  }
  double square = 0.0;
  *count = 0;
  for (const auto &entry : differences) {
    // wrapped about the first value, so that a mean near pi stays whole
    const std::vector<double> &values = entry.second;
    double mean = 0.0;
    for (double value : values) mean += wrap(value - values[0]) / double(values.size());
    for (double value : values) square += std::pow(wrap(value - values[0]) - mean, 2);
    *count += unsigned(values.size());
  }
  return *count ? std::sqrt(square / *count) : 0.0;
}

inline LaserFigure laser_figure(const RunPhases &with, const RunPhases &without,
                                const std::function<bool(size_t)> &chosen) {
  LaserFigure figure;
  figure.uncorrected = set_rms(with, without, false, chosen, &figure.uncorrected_count);
  figure.corrected = set_rms(with, without, true, chosen, &figure.corrected_count);
  return figure;
}

}  // namespace laser
