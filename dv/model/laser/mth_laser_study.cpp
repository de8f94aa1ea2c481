#include <algorithm>
#include <array>
#include <atomic>
#include <cinttypes>
#include <chrono>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "mth_laser_correction.h"
#include "mth_laser_drive.h"
#include "mth_model.h"
#include "mth_model_laser.h"
#include "mth_model_stage.h"
#include "optics.h"

using laser::launch_phase;
using laser::wrap;
using mth::CplxD;

namespace {

int failures = 0;

void expect(bool condition, const char *format, ...) {
  va_list args;
  va_start(args, format);
  std::printf(condition ? "pass: " : "FAIL: ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  if (!condition) failures++;
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// processing of one run: which correction angle the sensing chips get, and
// whether the reference chips get it too before the launch phase
enum AuxKind { AUX_NONE, AUX_LANE, AUX_QUARTER, AUX_IDEAL, AUX_KINDS };

struct Processing {
  const char *name;
  AuxKind aux;
  bool tap_corrected;
};

enum {
  UNCORRECTED,
  LANE,
  LANE_TAP,
  QUARTER,
  QUARTER_TAP,
  IDEAL,
  IDEAL_TAP,
  PROCESSINGS
};

const Processing PROCESSING[PROCESSINGS] = {
    {"uncorrected", AUX_NONE, false},
    {"fs/6 lane", AUX_LANE, false},
    {"fs/6 lane, tap corrected", AUX_LANE, true},
    {"fs/4 beat", AUX_QUARTER, false},
    {"fs/4 beat, tap corrected", AUX_QUARTER, true},
    {"ideal aux", AUX_IDEAL, false},
    {"ideal aux, tap corrected", AUX_IDEAL, true},
};

// what the probe does in one clock: launched since the first launch, the shot,
// the clock within the shot's period, and the gate and code bit
struct Probe {
  bool launched = false;
  bool gate = false;
  bool bit = false;
  unsigned shot = 0;
  unsigned offset = 0;
};

struct Scene {
  Layout layout = Layout::D;
  mth::Config config;
  unsigned period = 0;  // clocks from launch to launch
  unsigned hold = 64;   // held delay, the modulator delay in samples
  OpticsConfig optics;
  std::function<void(Optics &)> place;
  mth::STables tables;
  unsigned pairs = 8;
  unsigned spacing = 0;          // unmeasured pairs between measured ones
  unsigned acquire_shots = 16;   // shots of the frequency aid
  double settle = 5.0;           // narrow loop time constants after the wide one
  double bandwidth_scale = 1.0;  // loop bandwidth in units of 0.005 / round trip
  // The unit's tracker with loop shift s on every aux chip, in shots and
  // between them, after its aid and wide stage. At 0 the tracker runs in
  // the shot windows only, at bandwidth_scale * 0.005 / round trip.
  unsigned shift = 0;
  bool fs6 = true;  // with the unit's tracker, the fs/6 lane is made and tracked too
  laser::AuxConfig aux;
  bool keep_bins = false;
  uint64_t seed = 1;

  unsigned code() const { return config.code_length(); }
  unsigned chips() const { return config.bin_offset + config.bins + code() - 1; }
  double round_trip_seconds() const { return config.round_trip * laser::CHIP / laser::RATE; }
  double bandwidth() const {
    if (shift) return laser::shift_bandwidth(shift);
    return bandwidth_scale * 0.005 / round_trip_seconds();
  }
  // loop time constant 1 / (damping * natural frequency), in shots
  double loop_shots() const {
    if (shift) return std::ldexp(double(laser::CHIP), int(shift) + 1) / period;
    double natural = 2.0 * bandwidth() / (0.707 + 0.25 / 0.707);
    return laser::RATE / (0.707 * natural) / period;
  }
  // measured pairs about this many loop time constants apart
  void spread(double constants) { spacing = unsigned(std::ceil(constants * loop_shots() / 2.0)); }
  mth::Variant variant() const { return layout == Layout::D ? mth::Variant::D : mth::Variant::S; }

  Probe probe(uint64_t cycle, uint64_t first_launch) const {
    Probe state;
    state.launched = cycle >= first_launch;
    if (!state.launched) return state;
    state.shot = unsigned((cycle - first_launch) / period);
    state.offset = unsigned((cycle - first_launch) % period);
    if (state.offset < laser::CHIP * code()) {
      state.gate = true;
      state.bit = mth::golay_chip(state.shot & 1, config.code_log2, state.offset / laser::CHIP) < 0;
    }
    return state;
  }
};

struct Output {
  std::vector<double> phase;
  std::vector<double> magnitude;
  std::vector<bool> selected;  // selection of the accuracy bound
  std::vector<std::vector<CplxD>> bins;
};

struct PairResult {
  uint64_t launch_a = 0;
  uint64_t launch_b = 0;
  std::array<Output, PROCESSINGS> out;
};

struct RunResult {
  std::vector<PairResult> pairs;
  double seconds = 0.0;
  unsigned warmup_shots = 0;
  double bandwidth = 0.0;
  // tracker of the fs/6 lane and of the fs/4 beat: predicted against true
  // beat phase at the first and last measured shot and rms after the warm-up
  std::array<double, 2> tracker_phase_start{};
  std::array<double, 2> tracker_phase_end{};
  std::array<double, 2> tracker_hz_end{};
  std::array<double, 2> tracker_rms{};
  uint64_t skipped = 0;
  uint64_t sense_clipped = 0;
  bool fs6 = true;
};

struct ShotData {
  uint64_t launch = 0;
  bool code_b = false;
  std::vector<std::vector<CplxD>> chips;  // [sensing lane][chip]
  std::vector<CplxD> reference;           // lane 0, chips of the code
  std::array<std::vector<double>, AUX_KINDS> angle;
};

std::vector<std::vector<CplxD>> shot_bins(const ShotData &shot, const std::vector<double> &angle,
                                          const mth::Config &config) {
  std::vector<std::vector<CplxD>> bins(shot.chips.size());
  for (size_t lane = 0; lane < shot.chips.size(); lane++) {
    std::vector<CplxD> chips = shot.chips[lane];
    for (size_t chip = 0; chip < chips.size(); chip++) chips[chip] *= std::polar(1.0, angle[chip]);
    chips = mth::derotate_double(chips, 0);
    std::vector<CplxD> corr_a, corr_b;
    mth::golay_lattice(chips, config.code_log2, corr_a, corr_b);
    const std::vector<CplxD> &own = shot.code_b ? corr_b : corr_a;
    bins[lane].assign(own.begin() + config.bin_offset,
                      own.begin() + config.bin_offset + config.bins);
  }
  return bins;
}

Output pair_output(const Scene &scene, const ShotData &a, const ShotData &b,
                   const Processing &processing) {
  const mth::Config &config = scene.config;
  const std::vector<double> &angle_a = a.angle[processing.aux];
  const std::vector<double> &angle_b = b.angle[processing.aux];
  std::vector<std::vector<CplxD>> bins = shot_bins(a, angle_a, config);
  std::vector<std::vector<CplxD>> bins_b = shot_bins(b, angle_b, config);
  bool tap = processing.tap_corrected;
  double phase_a = launch_phase(a.reference, false, config.code_log2, tap ? &angle_a : nullptr);
  double phase_b = launch_phase(b.reference, true, config.code_log2, tap ? &angle_b : nullptr);
  double difference = phase_a - phase_b;
  int phasor_re = int(std::lround(std::cos(difference) * (1 << mth::PHASOR_FRAC)));
  int phasor_im = int(std::lround(std::sin(difference) * (1 << mth::PHASOR_FRAC)));
  for (size_t lane = 0; lane < bins.size(); lane++)
    for (unsigned bin = 0; bin < config.bins; bin++)
      bins[lane][bin] = mth::pair_add_double(bins[lane][bin], bins_b[lane][bin], phasor_re, phasor_im);

  Output out;
  mth::DoubleModel model(scene.variant());
  if (scene.layout == Layout::D) {
    std::vector<mth::DoubleOut> outputs = model.phase(bins, config);
    for (const mth::DoubleOut &output : outputs) {
      out.phase.push_back(output.phase);
      out.magnitude.push_back(output.magnitude);
    }
    out.selected = mth::select_outputs(outputs, model.amplitudes(bins, config), config,
                                       mth::Variant::D, mth::Selection::OUTPUTS);
  } else {
    mth::SensorReference reference =
        model.sensors(bins, mth::select_reflectors(scene.tables, config), scene.tables, config);
    for (const mth::SensorDouble &sensor : reference.sensors) {
      out.phase.push_back(sensor.out.phase);
      out.magnitude.push_back(sensor.out.magnitude);
    }
    out.selected = mth::select_sensors(reference, mth::Selection::OUTPUTS);
  }
  if (scene.keep_bins) out.bins = bins;
  return out;
}

// one run of a scene at one linewidth: a launch every period, A and B in
// turn, warm-up shots for the aux trackers, then the measured pairs
RunResult run(const Scene &scene, double linewidth) {
  auto start = std::chrono::steady_clock::now();
  Optics optics(scene.seed, scene.layout);
  optics.config = scene.optics;
  optics.config.linewidth_hz = linewidth;
  optics.config.modulator_delay = scene.hold;
  if (scene.place) scene.place(optics);
  int sense = optics.sense_lanes();

  unsigned code = scene.code();
  unsigned chips = scene.chips();
  unsigned window = laser::CHIP * chips;
  if (scene.period < scene.hold + window) {
    std::printf("FAIL: period %u shorter than the sensing window\n", scene.period);
    std::exit(1);
  }

  RunResult result;
  result.bandwidth = scene.bandwidth();
  result.fs6 = scene.fs6 || !scene.shift;
  laser::CorrectionConfig tracked;
  tracked.bandwidth_hz = result.bandwidth;
  tracked.duty = double(window) / scene.period;
  tracked.acquire_chips = scene.acquire_shots * (chips - 1);
  tracked.weak = 0.25 * 3.0 * scene.aux.amplitude;
  tracked.gain = laser::CHIP / scene.aux.delay;
  // ten time constants of the wide loop, then the narrow one settles
  double wide_shots = 10.0 * scene.loop_shots() / tracked.wide;
  tracked.wide_chips = uint64_t(std::ceil(wide_shots)) * chips;
  unsigned settle = unsigned(std::ceil(wide_shots + scene.settle * scene.loop_shots()));
  result.warmup_shots = (scene.acquire_shots + settle + 1) & ~1u;
  if (scene.shift) {
    tracked.shift = scene.shift;
    tracked.duty = 1.0;
    tracked.acquire_chips = 1u << 14;
    tracked.wide_chips = uint64_t(1) << (scene.shift + 1);
    double warmup_chips = double(tracked.acquire_chips + tracked.wide_chips) +
                          scene.settle * std::ldexp(1.0, int(scene.shift) + 1);
    result.warmup_shots = (unsigned(std::ceil(warmup_chips * laser::CHIP / scene.period)) + 2) & ~1u;
  }

  // the lane at the IF of the plan, a beat at fs/4, and an ideal lane
  laser::AuxConfig lane_config = scene.aux;
  lane_config.if_period = 6;
  lane_config.seed = scene.aux.seed + 7919 * scene.seed;
  laser::AuxConfig quarter_config = lane_config;
  quarter_config.if_period = 4;
  quarter_config.seed = lane_config.seed + 1000;
  laser::AuxConfig ideal_config;
  ideal_config.delay = scene.aux.delay;
  ideal_config.amplitude = scene.aux.amplitude;
  ideal_config.noise = false;
  ideal_config.quantize = false;
  laser::AuxLane lanes[AUX_KINDS] = {laser::AuxLane(ideal_config), laser::AuxLane(lane_config),
                                     laser::AuxLane(quarter_config),
                                     laser::AuxLane(ideal_config)};
  laser::CorrectionConfig frozen;
  frozen.frozen = true;
  frozen.gain = laser::CHIP / scene.aux.delay;
  laser::Correction corrections[AUX_KINDS] = {laser::Correction(frozen),
                                              laser::Correction(tracked),
                                              laser::Correction(tracked),
                                              laser::Correction(frozen)};

  std::vector<double> history(64, 0.0);
  auto laser_at = [&](uint64_t cycle, double back) {
    double position = double(cycle) - back;
    if (position <= 0) return 0.0;
    uint64_t whole = uint64_t(std::floor(position));
    double fraction = position - double(whole);
    double early = history[whole % 64];
    if (fraction == 0.0) return early;
    return early * (1 - fraction) + history[(whole + 1) % 64] * fraction;
  };

  std::vector<double> aux_lane(window), aux_quarter(window);
  std::vector<laser::Cplx> aux_ideal(window);
  std::vector<std::vector<int16_t>> samples(LANES, std::vector<int16_t>(window));
  const uint64_t first_launch = 600;
  unsigned total_shots = result.warmup_shots + 2 * scene.pairs * (scene.spacing + 1);
  std::array<double, 2> tracker_square{};
  unsigned tracker_count = 0;
  uint64_t end = first_launch + uint64_t(total_shots) * scene.period;
  ShotData held;
  bool first_measured = true;

  // both tracked lanes share theta and the offset, only their noise differs
  auto tracker_error = [&](int tracker, uint64_t clock, double *hz) {
    const laser::Correction &correction = corrections[tracker ? AUX_QUARTER : AUX_LANE];
    double truth = lanes[AUX_LANE].beat_phase(clock) +
                   3.5 * (2.0 * M_PI * scene.aux.offset_hz / laser::RATE);
    double truth_hz = scene.aux.offset_hz + scene.aux.drift / (2.0 * M_PI);
    *hz = correction.frequency() * laser::RATE / (2.0 * M_PI) - truth_hz;
    return wrap(correction.predicted(clock) - truth);
  };

  // aux chips of the unit's tracker, realigned at every launch
  std::array<std::vector<double>, 2> ring = {std::vector<double>(laser::CHIP),
                                             std::vector<double>(laser::CHIP)};
  std::array<std::vector<double>, 2> running = {std::vector<double>(chips),
                                                std::vector<double>(chips)};
  uint64_t dump_start = 0;
  unsigned dump_chip = 0;

  auto finish_shot = [&](unsigned shot, uint64_t launch) {
    bool code_b = shot & 1;
    uint64_t first_dump = launch + scene.hold;
    ShotData data;
    data.launch = launch;
    data.code_b = code_b;
    for (int kind = 0; kind < AUX_KINDS; kind++) {
      data.angle[kind].assign(chips, 0.0);
      if (!scene.shift || (kind != AUX_LANE && kind != AUX_QUARTER)) corrections[kind].start_shot();
    }
    if (scene.shift) {
      data.angle[AUX_LANE] = running[0];
      data.angle[AUX_QUARTER] = running[1];
    }
    for (unsigned chip = 0; chip < chips; chip++) {
      uint64_t clock = first_dump + laser::CHIP * chip;
      size_t at = laser::CHIP * chip;
      bool clipped = false;
      laser::Cplx value;
      if (!scene.shift) {
        value = laser::ddc_dump(&aux_lane[at], clock, 6, &clipped);
        data.angle[AUX_LANE][chip] = corrections[AUX_LANE].chip(clock, value, clipped);
        value = laser::ddc_dump(&aux_quarter[at], clock, 4, &clipped);
        data.angle[AUX_QUARTER][chip] = corrections[AUX_QUARTER].chip(clock, value, clipped);
      }
      value = laser::analytic_dump(&aux_ideal[at], clock, 6);
      data.angle[AUX_IDEAL][chip] = corrections[AUX_IDEAL].chip(clock, value, false);
    }
    if (shot < result.warmup_shots) return;
    tracker_count++;
    for (int tracker = 0; tracker < 2; tracker++) {
      double error = tracker_error(tracker, first_dump, &result.tracker_hz_end[tracker]);
      tracker_square[tracker] += error * error;
      if (first_measured) result.tracker_phase_start[tracker] = error;
      result.tracker_phase_end[tracker] = error;
    }
    first_measured = false;
    if ((shot - result.warmup_shots) / 2 % (scene.spacing + 1) != 0) return;

    mth::SampleSource source = [&](uint64_t clock, int lane) {
      return int(samples[lane][clock - first_dump]);
    };
    for (int lane = 0; lane < sense; lane++)
      data.chips.push_back(mth::ddc_chips_double(source, lane + 1, launch, scene.hold, chips));
    data.reference = mth::ddc_chips_double(source, 0, launch, scene.hold, code);
    if (!code_b) {
      held = std::move(data);
      return;
    }
    PairResult pair;
    pair.launch_a = held.launch;
    pair.launch_b = data.launch;
    for (int index = 0; index < PROCESSINGS; index++)
      pair.out[index] = pair_output(scene, held, data, PROCESSING[index]);
    result.pairs.push_back(std::move(pair));
  };

  int16_t converter[LANES];
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    auto [launched, gate, bit, shot, offset] = scene.probe(cycle, first_launch);
    optics.emit(cycle, bit, gate);
    double now = optics.laser_phase(cycle);
    history[cycle % 64] = now;
    if (scene.shift && launched && (shot > 0 || offset >= scene.hold)) {
      if (offset == scene.hold) {
        dump_start = cycle;
        dump_chip = 0;
        corrections[AUX_LANE].start_shot();
        corrections[AUX_QUARTER].start_shot();
      }
      double before = laser_at(cycle, scene.aux.delay);
      size_t at = size_t(cycle - dump_start);
      if (scene.fs6) ring[0][at] = lanes[AUX_LANE].sample(cycle, now, before);
      ring[1][at] = lanes[AUX_QUARTER].sample(cycle, now, before);
      if (at == laser::CHIP - 1) {
        for (int tracker = scene.fs6 ? 0 : 1; tracker < 2; tracker++) {
          bool clipped = false;
          laser::Cplx value = laser::ddc_dump(ring[tracker].data(), dump_start, tracker ? 4 : 6, &clipped);
          double angle = corrections[tracker ? AUX_QUARTER : AUX_LANE].chip(dump_start, value, clipped);
          if (dump_chip < chips) running[tracker][dump_chip] = angle;
        }
        dump_chip++;
        dump_start += laser::CHIP;
      }
    }
    if (!launched || offset < scene.hold || offset >= scene.hold + window) continue;

    unsigned index = offset - scene.hold;
    double before = laser_at(cycle, scene.aux.delay);
    if (!scene.shift) {
      aux_lane[index] = lanes[AUX_LANE].sample(cycle, now, before);
      aux_quarter[index] = lanes[AUX_QUARTER].sample(cycle, now, before);
    }
    aux_ideal[index] = lanes[AUX_IDEAL].analytic(cycle, now, before);
    if (shot >= result.warmup_shots && (shot - result.warmup_shots) / 2 % (scene.spacing + 1) == 0) {
      optics.sample(cycle, converter);
      for (int lane = 0; lane <= sense; lane++) samples[lane][index] = converter[lane];
    }
    if (index == window - 1) finish_shot(shot, first_launch + uint64_t(shot) * scene.period);
  }
  for (int tracker = 0; tracker < 2; tracker++)
    result.tracker_rms[tracker] = tracker_count ? std::sqrt(tracker_square[tracker] / tracker_count) : 0.0;
  result.skipped = corrections[AUX_LANE].skipped() + corrections[AUX_QUARTER].skipped();
  result.sense_clipped = optics.sense_clipped;
  result.seconds = seconds_since(start);
  return result;
}

// rms of the laser-induced phase over the chosen outputs: a processing of
// the run with the laser against the uncorrected run without it
struct Rms {
  double square = 0.0;
  unsigned count = 0;
  void add(double value) {
    square += value * value;
    count++;
  }
  double rms() const { return count ? std::sqrt(square / count) : 0.0; }
};

using Mask = std::function<bool(size_t pair, size_t output)>;

Rms laser_noise(const RunResult &with, int processing, const RunResult &without, int base,
                const Mask &mask) {
  Rms rms;
  for (size_t pair = 0; pair < with.pairs.size() && pair < without.pairs.size(); pair++) {
    const Output &seen = with.pairs[pair].out[processing];
    const Output &reference = without.pairs[pair].out[base];
    for (size_t index = 0; index < seen.phase.size(); index++)
      if (mask(pair, index)) rms.add(wrap(seen.phase[index] - reference.phase[index]));
  }
  return rms;
}

Mask selected_by(const RunResult &reference) {
  return [&reference](size_t pair, size_t index) {
    return bool(reference.pairs[pair].out[UNCORRECTED].selected[index]);
  };
}

// outputs at or above their fiber's mean output magnitude in the frame
Mask strong_by(const RunResult &reference, unsigned fibers) {
  std::vector<std::vector<bool>> strong;
  for (const PairResult &pair : reference.pairs) {
    const Output &out = pair.out[UNCORRECTED];
    std::vector<double> mean(fibers, 0.0);
    for (size_t index = 0; index < out.magnitude.size(); index++)
      mean[index % fibers] += out.magnitude[index] * fibers / out.magnitude.size();
    std::vector<bool> chosen(out.magnitude.size());
    for (size_t index = 0; index < out.magnitude.size(); index++)
      chosen[index] = out.magnitude[index] >= mean[index % fibers];
    strong.push_back(chosen);
  }
  return [strong](size_t pair, size_t index) { return bool(strong[pair][index]); };
}

double db(double ratio) { return 20.0 * std::log10(ratio); }

// laser phase variance per clock, rad^2
double step_variance(double linewidth) { return 2.0 * M_PI * linewidth / laser::RATE; }

// variance of the difference of two window means of a Wiener phase, windows
// of length window and lag apart, in units of the step variance
double window_lag(double lag, double window) {
  if (lag <= window) return lag * lag / window - lag * lag * lag / (3.0 * window * window);
  return lag - window / 3.0;
}

void print_tracker(const RunResult &result) {
  std::printf("  trackers at %.1f Hz, %u warm-up shots, %llu aux chips skipped, %.1f s:\n",
              result.bandwidth, result.warmup_shots, (unsigned long long)result.skipped,
              result.seconds);
  for (int tracker = result.fs6 ? 0 : 1; tracker < 2; tracker++)
    std::printf("    %s: phase error %.2e rad at the first measured shot, %.2e at the last, "
                "%.2e rms after the warm-up, frequency error %.3f Hz at the end\n",
                tracker ? "fs/4 beat" : "fs/6 lane", result.tracker_phase_start[tracker],
                result.tracker_phase_end[tracker], result.tracker_rms[tracker],
                result.tracker_hz_end[tracker]);
}

laser::AuxConfig nominal_aux() {
  laser::AuxConfig aux;
  aux.delay = 8.0;
  aux.snr_chip_db = 60.0;
  aux.offset_hz = 73e3;
  aux.bias = 1.0;
  aux.drift = 2.0;
  aux.seed = 17;
  return aux;
}

unsigned period_for(const mth::Config &config) {
  unsigned least = 8 * (config.round_trip + config.code_length() + config.guard);
  return (least + 23) / 24 * 24;
}

// scenes

// D at 64-chip codes and gauge 16 over a whole fiber of the given bins
Scene d_gauge16_scene(unsigned bins) {
  Scene scene;
  scene.config = mth::Config::reset_value(mth::Variant::D);
  scene.config.code_log2 = 6;
  scene.config.gauge = 16;
  scene.config.bins = bins;
  scene.config.round_trip = bins;
  scene.period = period_for(scene.config);
  return scene;
}

// D: two reflectors 16 chips apart per gauge output, on every lane, the
// groups 96 chips apart
Scene d_reflector_scene(unsigned groups, unsigned pairs, uint64_t seed) {
  Scene scene = d_gauge16_scene(40 + 96 * groups);
  scene.optics.noise(40, 1.0);
  scene.place = [groups](Optics &optics) {
    std::mt19937_64 random(99);
    std::uniform_real_distribution<double> size(150, 300), angle(-M_PI, M_PI);
    for (unsigned group = 0; group < groups; group++)
      for (unsigned lag : {40 + 96 * group, 56 + 96 * group})
        for (int lane = 0; lane < optics.sense_lanes(); lane++)
          optics.add(lane, lag, std::polar(size(random), angle(random)));
  };
  scene.pairs = pairs;
  scene.aux = nominal_aux();
  scene.seed = seed;
  return scene;
}

Mask d_reflector_mask(unsigned groups) {
  return [groups](size_t, size_t index) {
    size_t bin = index / 2;
    for (unsigned group = 0; group < groups; group++)
      if (bin == 40 + 96 * group) return true;
    return false;
  };
}

// S: seven fibers (lane 8 carries the aux), reflectors every 80 chips,
// sensors over neighbours and from the first reflector to every later one
constexpr unsigned S_FIBERS = 7;
constexpr unsigned S_SPACING = 80;

Scene s_reflector_scene(unsigned reflectors, unsigned pairs, uint64_t seed) {
  Scene scene;
  scene.layout = Layout::S;
  scene.config = mth::Config::reset_value(mth::Variant::S);
  scene.config.code_log2 = 6;
  scene.config.bins = 20 + S_SPACING * reflectors;
  scene.config.round_trip = scene.config.bins;
  scene.config.fiber_enable = (1u << S_FIBERS) - 1;
  scene.period = period_for(scene.config);
  scene.optics.noise(40, 1.0);
  for (unsigned fiber = 0; fiber < S_FIBERS; fiber++) {
    for (unsigned r = 0; r < reflectors; r++) scene.tables.mark(fiber, 20 + S_SPACING * r);
    unsigned sensor = 0;
    for (unsigned r = 1; r < reflectors; r++) scene.tables.set_sensor(fiber, sensor++, r - 1, r);
    for (unsigned r = 2; r < reflectors; r++) scene.tables.set_sensor(fiber, sensor++, 0, r);
    scene.tables.write_sensors(fiber, sensor);
  }
  scene.place = [reflectors](Optics &optics) {
    std::mt19937_64 random(77);
    std::uniform_real_distribution<double> size(150, 300), angle(-M_PI, M_PI);
    for (unsigned fiber = 0; fiber < S_FIBERS; fiber++)
      for (unsigned r = 0; r < reflectors; r++)
        optics.add(fiber, 20 + S_SPACING * r, std::polar(size(random), angle(random)));
  };
  scene.pairs = pairs;
  scene.aux = nominal_aux();
  scene.seed = seed;
  return scene;
}

// sensor outputs in walk order: per fiber reflectors - 1 neighbours, then
// reflectors - 2 spans from reflector 0
Mask s_span_mask(unsigned reflectors, bool neighbours) {
  return [reflectors, neighbours](size_t, size_t index) {
    size_t per_fiber = 2 * reflectors - 3;
    size_t sensor = index % per_fiber;
    return neighbours == (sensor < reflectors - 1);
  };
}

Scene d_rayleigh_scene(unsigned bins, unsigned pairs, uint64_t seed) {
  Scene scene = d_gauge16_scene(bins);
  scene.optics.noise(40, 1.0);
  scene.place = [bins](Optics &optics) { optics.rayleigh(0, int(bins) - 1, 200); };
  scene.pairs = pairs;
  scene.aux = nominal_aux();
  scene.seed = seed;
  return scene;
}

// isolated reflectors 200 chips apart on every lane, no sensing noise
Scene isl_scene(unsigned reflectors, unsigned pairs, uint64_t seed) {
  Scene scene = d_gauge16_scene(100 + 200 * reflectors);
  scene.optics.noise(40, 0.0);
  scene.place = [reflectors](Optics &optics) {
    for (unsigned r = 0; r < reflectors; r++)
      for (int lane = 0; lane < optics.sense_lanes(); lane++)
        optics.add(lane, 100 + 200 * r, Complex(250, 0));
  };
  scene.pairs = pairs;
  scene.aux = nominal_aux();
  scene.keep_bins = true;
  scene.seed = seed;
  return scene;
}

// the scene of the top-level strain case of D
Scene d_strain_scene(uint64_t seed) {
  Scene scene;
  scene.config = mth::Config::reset_value(mth::Variant::D);
  scene.config.code_log2 = 6;
  scene.config.bins = 64;
  scene.config.round_trip = 64;
  scene.config.gauge = 4;
  scene.period = 1203;
  scene.optics.noise(40, 1.0);
  scene.optics.strain_lag = 30;
  scene.optics.strain_amplitude = 20.0;
  scene.optics.strain_hz = 32;
  scene.place = [](Optics &optics) { optics.rayleigh(0, 63, 300); };
  scene.pairs = 160;
  scene.aux = nominal_aux();
  scene.seed = seed;
  return scene;
}

// the scene of the top-level strain case of S: 128-chip codes, a common
// reference reflector and 40 others two chips apart on fiber 2
struct SStrain {
  Scene scene;
  std::vector<unsigned> bins;
  std::vector<std::pair<unsigned, unsigned>> sensors;
};

SStrain s_strain_scene(uint64_t seed) {
  SStrain strain;
  Scene &scene = strain.scene;
  scene.layout = Layout::S;
  scene.config = mth::Config::reset_value(mth::Variant::S);
  scene.config.code_log2 = 7;
  scene.config.bins = 100;
  scene.config.bin_offset = 4;
  scene.config.round_trip = 110;
  scene.config.fiber_enable = 0x06;
  scene.period = 4300;
  scene.optics.noise(40, 1.0);
  scene.optics.strain_amplitude = 8.0;
  scene.optics.strain_hz = 60;
  scene.optics.strain_fiber = 2;
  scene.optics.strain_lag = 50 + 4;
  strain.bins.push_back(3);
  for (unsigned bin = 10; strain.bins.size() < 41; bin += 2) strain.bins.push_back(bin);
  for (unsigned index = 1; index <= 40; index++) strain.sensors.push_back({0, index});
  strain.sensors.push_back({10, 30});
  strain.sensors.push_back({20, 30});
  strain.sensors.push_back({30, 0});
  for (unsigned bin : strain.bins) scene.tables.mark(2, bin);
  for (size_t index = 0; index < strain.sensors.size(); index++)
    scene.tables.set_sensor(2, unsigned(index), strain.sensors[index].first,
                            strain.sensors[index].second);
  scene.tables.write_sensors(2, unsigned(strain.sensors.size()));
  scene.tables.mark(1, 20);
  scene.tables.mark(1, 60);
  scene.tables.set_sensor(1, 0, 0, 1);
  scene.tables.write_sensors(1, 1);
  std::vector<unsigned> bins = strain.bins;
  scene.place = [bins, seed](Optics &optics) {
    std::mt19937_64 random(seed * 11 + 5);
    std::uniform_real_distribution<double> angle(-M_PI, M_PI);
    optics.add(2, 3 + 4, Complex(150, 40));
    for (size_t index = 1; index < bins.size(); index++) {
      double size = std::uniform_real_distribution<double>(80, 160)(random);
      optics.add(2, bins[index] + 4, std::polar(size, angle(random)));
    }
    optics.add(1, 20 + 4, Complex(150, 0));
    optics.add(1, 60 + 4, Complex(0, 150));
  };
  scene.pairs = 50;
  scene.aux = nominal_aux();
  scene.seed = seed;
  return strain;
}

// accumulated phase of every output, from the first measured pair on
std::vector<std::vector<double>> accumulate(const RunResult &result, int processing) {
  std::vector<std::vector<double>> sums;
  for (size_t pair = 0; pair < result.pairs.size(); pair++) {
    const Output &out = result.pairs[pair].out[processing];
    if (pair == 0) {
      sums.push_back(std::vector<double>(out.phase.size(), 0.0));
      continue;
    }
    const Output &before = result.pairs[pair - 1].out[processing];
    std::vector<double> next = sums.back();
    for (size_t index = 0; index < out.phase.size(); index++)
      next[index] += wrap(out.phase[index] - before.phase[index]);
    sums.push_back(next);
  }
  return sums;
}

// strain tracking error of the D case: bins 26 to 29 of both fibers, outputs
// above a tenth of the frame's mean magnitude, against the mean strain of
// the A and B echo of lag 30
double d_strain_error(const Scene &scene, const RunResult &result, int processing) {
  Optics truth(1, Layout::D);
  truth.config = scene.optics;
  auto strain = [&](const PairResult &pair) {
    uint64_t echo = scene.hold + 8 * 30;
    return 0.5 * (truth.strain_phase(pair.launch_a + echo) +
                  truth.strain_phase(pair.launch_b + echo));
  };
  std::vector<std::vector<double>> sums = accumulate(result, processing);
  Rms rms;
  for (size_t pair = 0; pair < result.pairs.size(); pair++) {
    const Output &out = result.pairs[pair].out[processing];
    double expected = strain(result.pairs[pair]) - strain(result.pairs[0]);
    double mean = 0.0;
    for (double magnitude : out.magnitude) mean += magnitude / out.magnitude.size();
    for (size_t bin = 26; bin < 30; bin++)
      for (size_t fiber = 0; fiber < 2; fiber++) {
        size_t index = bin * 2 + fiber;
        if (out.magnitude[index] < 0.1 * mean) continue;
        rms.add(sums[pair][index] - expected);
      }
  }
  return rms.rms();
}

// strain tracking error of the S case over the sensors across the strain
double s_strain_error(const SStrain &strain, const RunResult &result, int processing) {
  const Scene &scene = strain.scene;
  Optics truth(1, Layout::S);
  truth.config = scene.optics;
  unsigned chips = scene.code();
  auto strain_at = [&](const PairResult &pair, unsigned bin) {
    if (bin + scene.config.bin_offset < unsigned(scene.optics.strain_lag)) return 0.0;
    uint64_t echo = scene.hold + 8 * (bin + scene.config.bin_offset) + 4 * chips;
    return 0.5 * (truth.strain_phase(pair.launch_a + echo) +
                  truth.strain_phase(pair.launch_b + echo));
  };
  std::vector<std::vector<double>> sums = accumulate(result, processing);
  Rms rms;
  for (size_t pair = 0; pair < result.pairs.size(); pair++) {
    const PairResult &seen = result.pairs[pair];
    const PairResult &first = result.pairs[0];
    for (size_t index = 0; index < strain.sensors.size(); index++) {
      unsigned one = strain.bins[strain.sensors[index].first];
      unsigned two = strain.bins[strain.sensors[index].second];
      if (strain_at(seen, one) == strain_at(seen, two)) continue;
      double expected =
          strain_at(seen, two) - strain_at(seen, one) - (strain_at(first, two) - strain_at(first, one));
      // fiber 1 holds one sensor ahead of fiber 2 in walk order
      rms.add(sums[pair][1 + index] - expected);
    }
  }
  return rms.rms();
}

// integrated sidelobes of isolated reflectors over their mainlobes
double isolated_sidelobes(const Scene &scene, const RunResult &result, int processing,
                          unsigned reflectors) {
  double side = 0.0, main = 0.0;
  unsigned code = scene.code();
  for (const PairResult &pair : result.pairs) {
    const Output &out = pair.out[processing];
    for (const std::vector<CplxD> &lane : out.bins)
      for (unsigned r = 0; r < reflectors; r++) {
        unsigned lag = 100 + 200 * r;
        main += std::norm(lane[lag]);
        for (unsigned k = 1; k < code; k++) side += std::norm(lane[lag - k]) + std::norm(lane[lag + k]);
      }
  }
  return side / main;
}

// chip-level check of the correction unit: a known laser phase, an ideal aux
// lane and the tracker held at the true bias and offset; phi-hat(m) must be
// the laser phase at the centre of chip m less that of chip -1
double known_phase_error(int if_period, double amplitude, double frequency_hz, unsigned chips) {
  laser::AuxConfig aux;
  aux.if_period = if_period;
  aux.noise = false;
  aux.quantize = false;
  aux.offset_hz = 37e3;
  aux.bias = 1.3;
  aux.drift = 50.0;
  laser::AuxLane lane(aux);
  double frequency = (2.0 * M_PI * aux.offset_hz + aux.drift) / laser::RATE;
  laser::CorrectionConfig config;
  config.frozen = true;
  config.frequency0 = frequency;
  config.phase0 = aux.bias + 3.5 * frequency;
  laser::Correction correction(config);
  auto phase = [&](double t) {
    return amplitude * std::sin(2.0 * M_PI * frequency_hz * t / laser::RATE + 0.4);
  };
  const uint64_t first = 100000;
  std::vector<double> samples(laser::CHIP * chips);
  for (size_t index = 0; index < samples.size(); index++) {
    double t = double(first + index);
    samples[index] = lane.sample(first + index, phase(t), phase(t - aux.delay));
  }
  correction.start_shot();
  double worst = 0.0;
  for (unsigned chip = 0; chip < chips; chip++) {
    uint64_t clock = first + laser::CHIP * chip;
    laser::Cplx value = laser::ddc_dump(&samples[laser::CHIP * chip], clock, if_period, nullptr);
    double angle = correction.chip(clock, value, false);
    double truth = phase(double(clock) + 3.5) - phase(double(first) + 3.5 - laser::CHIP);
    worst = std::max(worst, std::fabs(wrap(angle - truth)));
  }
  return worst;
}

// Error of the aux chip phase against the laser change over the chip, the
// kernel-weighted mean of phi over the chip less that over the chip before,
// for an ideal beat at fs/6 or fs/4; and the same error summed over 80 chips.
struct Fold {
  double chip = 0.0;
  double neighbour = 0.0;  // correlation of adjacent chips
  double sum = 0.0;
};

Fold fold_error(int if_period, double linewidth, unsigned chips) {
  std::mt19937_64 random(5);
  std::normal_distribution<double> step(0.0, std::sqrt(step_variance(linewidth)));
  std::vector<double> phase(laser::CHIP * (chips + 1), 0.0);
  for (size_t t = 1; t < phase.size(); t++) phase[t] = phase[t - 1] + step(random);
  laser::AuxConfig aux;
  aux.if_period = if_period;
  aux.noise = false;
  aux.quantize = false;
  laser::AuxLane lane(aux);
  std::vector<double> samples(phase.size(), 0.0);
  for (size_t t = laser::CHIP; t < phase.size(); t++)
    samples[t] = lane.sample(t, phase[t], phase[t - laser::CHIP]);
  std::vector<double> errors;
  for (unsigned chip = 1; chip < chips; chip++) {
    size_t start = laser::CHIP * chip;
    double measured = std::arg(laser::ddc_dump(&samples[start], start, if_period, nullptr));
    double truth = 0.0;
    for (int t = 0; t < laser::CHIP; t++)
      truth += laser::DUMP_KERNEL[t] * (phase[start + t] - phase[start + t - laser::CHIP]) / 24.0;
    errors.push_back(wrap(measured - truth));
  }
  Fold fold;
  double square = 0.0, product = 0.0, sums = 0.0;
  unsigned blocks = 0;
  for (size_t index = 0; index < errors.size(); index++) {
    square += errors[index] * errors[index];
    if (index) product += errors[index] * errors[index - 1];
  }
  for (size_t first = 0; first + 80 <= errors.size(); first += 80, blocks++) {
    double sum = 0.0;
    for (size_t index = first; index < first + 80; index++) sum += errors[index];
    sums += sum * sum;
  }
  fold.chip = std::sqrt(square / errors.size());
  fold.neighbour = product / square;
  fold.sum = std::sqrt(sums / blocks);
  return fold;
}

// laser-induced phase of every processing, and what each correction does
// without the laser; runs of several seeds add up
struct Figures {
  std::array<Rms, PROCESSINGS> with{};
  std::array<Rms, PROCESSINGS> alone{};
  unsigned count() const { return with[UNCORRECTED].count; }
  double laser(int processing) const { return with[processing].rms(); }
  double quiet(int processing) const { return alone[processing].rms(); }
  double reduction(int processing) const { return db(laser(UNCORRECTED) / laser(processing)); }
};

void add(Figures &figures, const RunResult &with, const RunResult &without, const Mask &mask) {
  for (int index = 0; index < PROCESSINGS; index++) {
    Rms noise = laser_noise(with, index, without, UNCORRECTED, mask);
    figures.with[index].square += noise.square;
    figures.with[index].count += noise.count;
    Rms quiet = laser_noise(without, index, without, UNCORRECTED, mask);
    figures.alone[index].square += quiet.square;
    figures.alone[index].count += quiet.count;
  }
}

Figures measure(const RunResult &with, const RunResult &without, const Mask &mask) {
  Figures figures;
  add(figures, with, without, mask);
  return figures;
}

void print_figures(const char *what, const Figures &figures, bool fs6 = true) {
  std::printf("  %s, %u outputs, laser-induced mrad rms (reduction; the correction alone "
              "without laser):\n",
              what, figures.count());
  for (int index = 0; index < PROCESSINGS; index++) {
    if (!fs6 && PROCESSING[index].aux == AUX_LANE) continue;
    std::printf("    %-26s %9.3f", PROCESSING[index].name, 1e3 * figures.laser(index));
    if (index != UNCORRECTED)
      std::printf("  (%5.1f dB; %.3f)", figures.reduction(index), 1e3 * figures.quiet(index));
    std::printf("\n");
  }
}

// theory: laser phase over the lag of a product, window means of the code,
// A and B independent; and the aux noise summed over the same span
double theory_laser(double linewidth, double lag_chips, unsigned code) {
  return std::sqrt(step_variance(linewidth) * window_lag(8.0 * lag_chips, 8.0 * code) / 2.0);
}

double theory_floor(double snr_db, double lag_chips, unsigned code) {
  double chip_variance = 0.5 * std::pow(10.0, -snr_db / 10.0);
  return std::sqrt(chip_variance * window_lag(lag_chips, code) / 2.0);
}

// the laser frequency noise within the loop bandwidth, which the loop takes
// for bias, summed over the span and common to A and B
double theory_loop(double linewidth, double bandwidth, double lag_chips) {
  double span = lag_chips * laser::CHIP / laser::RATE;
  return std::sqrt(2.0 * 2.0 * M_PI * linewidth * bandwidth) * span;
}

const double LINEWIDTH = 5e3;

struct Theory {
  double laser = 0.0;
  double floor = 0.0;
  double loop = 0.0;
};

Theory theory(const Scene &scene, const RunResult &with, double lag_chips) {
  Theory result;
  result.laser = theory_laser(LINEWIDTH, lag_chips, scene.code());
  result.floor = theory_floor(scene.aux.snr_chip_db, lag_chips, scene.code());
  result.loop = theory_loop(LINEWIDTH, with.bandwidth, lag_chips);
  std::printf("  theory at %.0f chips: uncorrected %.3f mrad, aux noise %.3f mrad, loop %.3f "
              "mrad, aux noise and loop %.3f mrad\n",
              lag_chips, 1e3 * result.laser, 1e3 * result.floor, 1e3 * result.loop,
              1e3 * std::hypot(result.floor, result.loop));
  return result;
}

// bit-true chain with the correction: the aux lane through the aux DDC
// dumps and the laser model, its angle added in the derotation

struct BitTrueRun {
  std::vector<std::vector<double>> corrected;  // [measured pair][output], rad
  std::vector<std::vector<double>> uncorrected;
  unsigned applied = 0;
  unsigned preroll_chips = 0;
  uint64_t skipped = 0;
  uint32_t freq = 0;
  double seconds = 0.0;
};

// s = 8 + BANDWIDTH at least log2(75 ROUND_TRIP)
unsigned laser_bandwidth(unsigned round_trip) {
  int s = int(std::ceil(std::log2(75.0 * round_trip)));
  return unsigned(std::max(s - 8, 2));
}

unsigned laser_bandwidth(const mth::Config &config) { return laser_bandwidth(config.round_trip); }

// BANDWIDTH of the rule derived from the sweep of the unit's tracker
unsigned laser_bandwidth_rule(unsigned round_trip) {
  int s = int(std::ceil(std::log2(150.0 * round_trip)));
  return unsigned(std::min(std::max(s - 8, 2), 14));
}

// a quarter of the nominal chip magnitude, CORDIC gain included
unsigned laser_aux_min(const laser::AuxConfig &aux) {
  return unsigned(std::lround(0.25 * 3.0 * aux.amplitude * 1.6467603 / 16.0));
}

mth::LaserShot laser_shot(const Scene &scene, bool code_b, uint32_t pair, bool apply) {
  mth::LaserShot shot;
  shot.apply = apply;
  shot.code_b = code_b;
  shot.pair = pair;
  shot.enable = true;
  shot.gain = unsigned(std::lround(1024.0 * laser::CHIP / scene.aux.delay));
  shot.bin_offset = scene.config.bin_offset;
  shot.bins = scene.config.bins;
  shot.code_log2 = scene.config.code_log2;
  return shot;
}

double phase_rad(const mth::PhaseOut &out) {
  return wrap(2.0 * M_PI * double(out.phase) / double(1 << mth::PHASE_W));
}

// Same launches, laser and scatter as run(), with the aux lane made in every
// clock. The tracker first runs on an aux lane without laser, on the same
// launch grid, until it has locked and settled, because its acquisition is
// longer than the warm-up of the double model.
BitTrueRun run_bit_true(const Scene &scene, double linewidth, unsigned warmup_shots,
                        unsigned settle_chips) {
  auto start = std::chrono::steady_clock::now();
  const mth::Config &config = scene.config;
  Optics optics(scene.seed, scene.layout);
  optics.config = scene.optics;
  optics.config.linewidth_hz = linewidth;
  optics.config.modulator_delay = scene.hold;
  if (scene.place) scene.place(optics);
  int sense = optics.sense_lanes();
  int aux_lane = mth::aux_lane(scene.variant());

  unsigned code = scene.code();
  unsigned chips = scene.chips();
  unsigned window = laser::CHIP * chips;
  laser::AuxConfig aux_config = scene.aux;
  aux_config.if_period = 6;
  aux_config.seed = scene.aux.seed + 7919 * scene.seed + 104729;
  laser::AuxLane lane(aux_config);
  mth::LaserModel tracker;
  mth::LaserBank bank{laser_bandwidth(config), laser_aux_min(scene.aux)};

  BitTrueRun result;
  std::vector<int> aux_ring(64, 0);
  mth::SampleSource aux_source = [&](uint64_t clock, int) { return aux_ring[clock % 64]; };
  std::vector<uint32_t> angles(chips, 0);

  // one aux clock: a dump whose window ends here, on the grid of starts
  auto aux_clock = [&](uint64_t clock, uint64_t grid, uint64_t first_start) {
    if (clock < first_start + laser::CHIP - 1) return;
    uint64_t begin = clock - (laser::CHIP - 1);
    if ((begin - first_start) % laser::CHIP != 0) return;
    uint64_t offset = (begin - first_start) % grid;
    std::vector<mth::AuxChip> dumps =
        mth::aux_chips(aux_source, aux_lane, begin, begin + laser::CHIP, mth::Mixer::FS6);
    mth::LaserChip chip;
    chip.i = int(dumps[0].value.real());
    chip.q = int(dumps[0].value.imag());
    chip.clip = dumps[0].clip;
    chip.first = offset == 0;
    mth::LaserOut out = tracker.chip(dumps[0].clock, chip, bank);
    result.skipped += out.skipped;
    unsigned index = unsigned(offset / laser::CHIP);
    if (index < chips) angles[index] = out.angle;
  };

  // aux lane without laser on the launch grid, until locked and settled
  uint64_t clock = 0;
  const uint64_t first_launch = 600;
  uint64_t first_start = first_launch + scene.hold;
  unsigned settled = 0;
  for (; settled < settle_chips; clock++) {
    if (clock >= first_launch && (clock - first_launch) % scene.period == 0) {
      uint64_t shot = (clock - first_launch) / scene.period;
      tracker.launch(clock, laser_shot(scene, shot & 1, uint32_t(shot / 2), tracker.locked_before(clock)));
    }
    aux_ring[clock % 64] = int(lane.sample(clock, 0.0, 0.0));
    aux_clock(clock, scene.period, first_start);
    if ((clock + 1 - first_start) % laser::CHIP == 0 && clock >= first_start) {
      result.preroll_chips++;
      settled = tracker.locked() ? settled + 1 : 0;
    }
  }

  // the measured run, its clock 0 at the next launch of the grid
  uint64_t base = first_launch + ((clock - first_launch) / scene.period + 1) * scene.period - first_launch;
  for (; clock < base; clock++) {
    aux_ring[clock % 64] = int(lane.sample(clock, 0.0, 0.0));
    aux_clock(clock, scene.period, first_start);
  }

  std::vector<double> history(64, 0.0);
  auto laser_at = [&](uint64_t cycle, double back) {
    double position = double(cycle) - back;
    if (position <= 0) return 0.0;
    uint64_t whole = uint64_t(std::floor(position));
    double fraction = position - double(whole);
    double early = history[whole % 64];
    if (fraction == 0.0) return early;
    return early * (1 - fraction) + history[(whole + 1) % 64] * fraction;
  };

  std::vector<std::vector<int16_t>> samples(LANES, std::vector<int16_t>(window));
  unsigned total_shots = warmup_shots + 2 * scene.pairs * (scene.spacing + 1);
  uint64_t end = first_launch + uint64_t(total_shots) * scene.period;
  mth::BitModel model(scene.variant());
  mth::ShotTrace held_off, held_on;
  double held_phase = 0.0;
  bool held_applied = false;
  int16_t converter[LANES];

  for (uint64_t cycle = 0; cycle < end; cycle++) {
    auto [launched, gate, bit, shot, offset] = scene.probe(cycle, first_launch);
    if (launched && offset == 0)
      tracker.launch(base + cycle,
                     laser_shot(scene, shot & 1, 1000000 + shot / 2, tracker.locked_before(base + cycle)));
    optics.emit(cycle, bit, gate);
    double now = optics.laser_phase(cycle);
    history[cycle % 64] = now;
    uint64_t aux_at = base + cycle;
    aux_ring[aux_at % 64] = int(lane.sample(aux_at, now, laser_at(cycle, scene.aux.delay)));
    aux_clock(aux_at, scene.period, first_start);
    if (!launched || offset < scene.hold || offset >= scene.hold + window) continue;

    unsigned index = offset - scene.hold;
    bool measured = shot >= warmup_shots && (shot - warmup_shots) / 2 % (scene.spacing + 1) == 0;
    if (measured) {
      optics.sample(cycle, converter);
      for (int lane_index = 0; lane_index <= sense; lane_index++)
        samples[lane_index][index] = converter[lane_index];
    }
    if (index != window - 1 || !measured) continue;

    uint64_t launch = first_launch + uint64_t(shot) * scene.period;
    uint64_t first_dump = launch + scene.hold;
    mth::SampleSource source = [&](uint64_t at, int lane_index) {
      return int(samples[lane_index][at - first_dump]);
    };
    mth::ShotControl control;
    control.launch_clock = launch;
    control.code_b = shot & 1;
    control.held_delay = scene.hold;
    mth::ShotTrace off = model.shot(source, control, config);
    control.laser_angle = angles;
    mth::ShotTrace on = model.shot(source, control, config);
    bool applied = false;
    for (uint32_t angle : angles) applied = applied || angle != 0;
    double phase = launch_phase(mth::ddc_chips_double(source, 0, launch, scene.hold, code),
                                control.code_b, config.code_log2, nullptr);
    if (!control.code_b) {
      held_off = std::move(off);
      held_on = std::move(on);
      held_phase = phase;
      held_applied = applied;
      continue;
    }
    mth::PairControl pair;
    double difference = held_phase - phase;
    pair.phasor_re = int(std::lround(std::cos(difference) * (1 << mth::PHASOR_FRAC)));
    pair.phasor_im = int(std::lround(std::sin(difference) * (1 << mth::PHASOR_FRAC)));
    std::vector<double> corrected, uncorrected;
    for (const mth::PhaseOut &out : model.phase(model.pair_bins(held_off, off, pair, config), config))
      uncorrected.push_back(phase_rad(out));
    for (const mth::PhaseOut &out : model.phase(model.pair_bins(held_on, on, pair, config), config))
      corrected.push_back(phase_rad(out));
    result.uncorrected.push_back(uncorrected);
    result.corrected.push_back(corrected);
    result.applied += held_applied && applied;
  }
  result.freq = uint32_t(uint64_t(tracker.frequency() >> 29));
  result.seconds = seconds_since(start);
  return result;
}

// the bit-true chain against the double model on D Rayleigh scatter at gauge
// 16, seeds added up
void part_bit_true(unsigned bins, unsigned pairs, uint64_t first_seed, unsigned seeds) {
  Figures figures;
  Rms off, on, alone;
  bool sizes = true;
  bool corrected = true;
  for (uint64_t seed = first_seed; seed < first_seed + seeds; seed++) {
    Scene scene = d_rayleigh_scene(bins, pairs, seed);
    unsigned bandwidth = laser_bandwidth(scene.config);
    std::printf("D Rayleigh: %u bins, gauge 16, period %u clocks, %u pairs, seed %llu, bit-true "
                "tracker at BANDWIDTH %u (Bn %.0f Hz), AUX_MIN %u\n",
                bins, scene.period, pairs, (unsigned long long)seed, bandwidth,
                2.25e7 * std::ldexp(1.0, -int(8 + bandwidth)), laser_aux_min(scene.aux));
    RunResult without = run(scene, 0.0);
    print_tracker(without);
    RunResult with = run(scene, LINEWIDTH);
    print_tracker(with);
    Mask mask = selected_by(without);
    add(figures, with, without, mask);

    // settled for five time constants of the narrow loop past the wide stage
    double natural = 2.0 * 2.25e7 * std::ldexp(1.0, -int(8 + bandwidth)) / (0.707 + 0.25 / 0.707);
    unsigned settle = unsigned(5.0 * laser::RATE / laser::CHIP / (0.707 * natural));
    BitTrueRun quiet = run_bit_true(scene, 0.0, without.warmup_shots, settle);
    BitTrueRun noisy = run_bit_true(scene, LINEWIDTH, with.warmup_shots, settle);
    for (const BitTrueRun *run : {&quiet, &noisy})
      std::printf("  bit-true tracker: %u aux chips before the grid of the run, %.0f Hz, %llu "
                  "chips skipped, %u of %zu measured pairs corrected, %.1f s\n",
                  run->preroll_chips,
                  double(int32_t(run->freq)) / 4294967296.0 * laser::RATE / laser::CHIP,
                  (unsigned long long)run->skipped, run->applied, run->corrected.size(),
                  run->seconds);
    corrected = corrected && noisy.applied == noisy.corrected.size() &&
                quiet.applied == quiet.corrected.size() && !noisy.corrected.empty();

    sizes = sizes && noisy.corrected.size() == without.pairs.size() &&
            quiet.corrected.size() == without.pairs.size();
    for (size_t pair = 0; sizes && pair < without.pairs.size(); pair++) {
      size_t outputs = without.pairs[pair].out[UNCORRECTED].phase.size();
      if (noisy.corrected[pair].size() != outputs || quiet.corrected[pair].size() != outputs) {
        sizes = false;
        break;
      }
      for (size_t index = 0; index < outputs; index++) {
        if (!mask(pair, index)) continue;
        double reference = quiet.uncorrected[pair][index];
        off.add(wrap(noisy.uncorrected[pair][index] - reference));
        on.add(wrap(noisy.corrected[pair][index] - reference));
        alone.add(wrap(quiet.corrected[pair][index] - reference));
      }
    }
  }

  double bit_true = db(off.rms() / on.rms());
  double reference = figures.reduction(LANE);
  std::printf("D Rayleigh, %u bins, seeds %llu to %llu:\n", bins, (unsigned long long)first_seed,
              (unsigned long long)(first_seed + seeds - 1));
  std::printf("  %u outputs; double model: uncorrected %.1f mrad, corrected %.1f mrad (%.2f dB), "
              "correction alone %.2f mrad\n",
              figures.count(), 1e3 * figures.laser(UNCORRECTED), 1e3 * figures.laser(LANE),
              reference, 1e3 * figures.quiet(LANE));
  std::printf("  %u outputs; bit-true chain: uncorrected %.1f mrad, corrected %.1f mrad (%.2f dB), "
              "correction alone %.2f mrad\n",
              off.count, 1e3 * off.rms(), 1e3 * on.rms(), bit_true, 1e3 * alone.rms());
  expect(sizes, "the bit-true chain gives the outputs of the double model's pairs");
  expect(corrected, "every measured pair of the bit-true chain was corrected");
  expect(std::fabs(bit_true - reference) <= 1.0,
         "bit-true reduction %.2f dB within 1 dB of the double model's %.2f dB", bit_true,
         reference);
}

// parts

// the fs/3 fold of a real lane: at fs/6 the chip errors add up over a
// span, at fs/4 with tau_a of 8 samples they cancel in pairs
void part_fold() {
  for (int if_period : {6, 4}) {
    Fold fold = fold_error(if_period, LINEWIDTH, 40000);
    std::printf("ideal aux beat at fs/%d, %.0f Hz: chip phase error %.3f mrad rms, adjacent chips "
                "correlated %.3f, summed over 80 chips %.3f mrad rms\n",
                if_period, LINEWIDTH, 1e3 * fold.chip, fold.neighbour, 1e3 * fold.sum);
    if (if_period == 6)
      expect(fold.sum > 0.5 * std::sqrt(80.0) * fold.chip,
             "fs/6: the fold error accumulates over 80 chips");
    else
      expect(fold.sum < 2.0 * fold.chip, "fs/4: the fold error does not accumulate over 80 chips");
  }
}

void part_known_phase() {
  for (int if_period : {6, 4}) {
    double worst = known_phase_error(if_period, 3.0, 100e3, 600);
    std::printf("known laser phase of 3 rad at 100 kHz, ideal aux at fs/%d, tracker at the "
                "truth: phi-hat within %.2e rad of the laser phase over 600 chips\n",
                if_period, worst);
    expect(worst < 1e-4, "fs/%d: correction recovers a known laser phase within 1e-4 rad",
           if_period);
  }
}

struct ReflectorRuns {
  Figures d;
  Figures s_near;
  Figures s_far;
  Theory d_theory;
  Theory s_theory;
};

// With a bandwidth rule, the unit's tracker at the BANDWIDTH that the rule
// gives for the scene's round trip, settled for three time constants.
using BandwidthRule = std::function<unsigned(unsigned round_trip)>;

void use_unit(Scene &scene, const BandwidthRule &rule) {
  if (!rule) return;
  scene.shift = 8 + rule(scene.config.round_trip);
  scene.settle = 3.0;
}

ReflectorRuns reflector_runs(unsigned groups, unsigned reflectors, unsigned pairs, double spread,
                             bool d = true, bool s = true, const BandwidthRule &rule = nullptr,
                             bool fs6 = true) {
  ReflectorRuns runs;
  Scene scene = d_reflector_scene(groups, pairs, 1);
  use_unit(scene, rule);
  scene.fs6 = fs6 || !rule;
  scene.spread(spread);
  if (d) {
  std::printf("D reflectors: %u gauge outputs per fiber, gauge 16, %u bins, period %u clocks, "
              "%u pairs %u pairs apart, seed %llu\n",
              groups, scene.config.bins, scene.period, scene.pairs, scene.spacing + 1,
              (unsigned long long)scene.seed);
  RunResult without = run(scene, 0.0);
  print_tracker(without);
  RunResult with = run(scene, LINEWIDTH);
  print_tracker(with);
  runs.d = measure(with, without, d_reflector_mask(groups));
  print_figures("gauge-16 products of two reflectors 16 chips apart", runs.d, scene.fs6);
  runs.d_theory = theory(scene, with, 16);
  }
  if (!s) return runs;

  scene = s_reflector_scene(reflectors, pairs, 1);
  use_unit(scene, rule);
  scene.fs6 = fs6 || !rule;
  scene.spread(spread);
  std::printf("S reflectors: %u per fiber %u chips apart, %u fibers, %u bins, period %u "
              "clocks, %u pairs %u pairs apart, seed %llu\n",
              reflectors, S_SPACING, S_FIBERS, scene.config.bins, scene.period, scene.pairs,
              scene.spacing + 1, (unsigned long long)scene.seed);
  RunResult without = run(scene, 0.0);
  print_tracker(without);
  RunResult with = run(scene, LINEWIDTH);
  print_tracker(with);
  runs.s_near = measure(with, without, s_span_mask(reflectors, true));
  runs.s_far = measure(with, without, s_span_mask(reflectors, false));
  print_figures("sensors over neighbouring reflectors, 80 chips", runs.s_near, scene.fs6);
  print_figures("sensors from the first reflector, 160 chips and more", runs.s_far, scene.fs6);
  runs.s_theory = theory(scene, with, S_SPACING);
  return runs;
}

// what the model must show: the laser as theory has it, the correction
// recovering a known laser phase, and changing nothing but its own noise
// when there is no laser
void part_quick() {
  part_known_phase();
  part_fold();
  ReflectorRuns runs = reflector_runs(4, 6, 8, 0.0);
  const Theory &d = runs.d_theory;
  const Theory &s = runs.s_theory;
  expect(runs.d.count() >= 64 && runs.s_near.count() >= 200, "%u D and %u S products measured",
         runs.d.count(), runs.s_near.count());
  expect(std::fabs(runs.d.laser(UNCORRECTED) / d.laser - 1.0) < 0.25,
         "D: uncorrected laser noise %.3f mrad within 25%% of theory %.3f",
         1e3 * runs.d.laser(UNCORRECTED), 1e3 * d.laser);
  expect(std::fabs(runs.s_near.laser(UNCORRECTED) / s.laser - 1.0) < 0.25,
         "S: uncorrected laser noise %.3f mrad within 25%% of theory %.3f",
         1e3 * runs.s_near.laser(UNCORRECTED), 1e3 * s.laser);
  for (int index : {LANE, QUARTER}) {
    expect(std::fabs(runs.d.quiet(index) / d.floor - 1.0) < 0.4,
           "D, %s: without laser the correction moves the products by %.3f mrad, its aux "
           "noise of %.3f mrad within 40%%",
           PROCESSING[index].name, 1e3 * runs.d.quiet(index), 1e3 * d.floor);
    expect(std::fabs(runs.s_near.quiet(index) / s.floor - 1.0) < 0.4,
           "S, %s: without laser the correction moves the products by %.3f mrad, its aux "
           "noise of %.3f mrad within 40%%",
           PROCESSING[index].name, 1e3 * runs.s_near.quiet(index), 1e3 * s.floor);
  }
  expect(runs.d.quiet(IDEAL) < 1e-6 && runs.s_near.quiet(IDEAL) < 1e-6,
         "without laser an ideal aux lane changes nothing (%.1e and %.1e rad)",
         runs.d.quiet(IDEAL), runs.s_near.quiet(IDEAL));
  double bound = std::hypot(s.floor, s.loop);
  expect(runs.s_near.laser(QUARTER) < 1.5 * bound,
         "S, fs/4 beat: laser-induced phase %.3f mrad within 1.5 times its aux noise and loop "
         "terms, %.3f mrad",
         1e3 * runs.s_near.laser(QUARTER), 1e3 * bound);
  expect(runs.s_near.reduction(IDEAL_TAP) >= 30.0,
         "S: an ideal aux lane removes %.1f dB of the laser phase of reflectors more than N "
         "chips apart, at least 30 dB",
         runs.s_near.reduction(IDEAL_TAP));
}

// The target: at least 20 dB less laser phase noise on reflectors spaced
// more than N chips apart, with the aux beat at fs/4 and the unit's tracker
// at the bandwidth rule; measured pairs a loop time constant apart so that
// the loop's share is sampled.
void part_target(bool d) {
  ReflectorRuns runs = reflector_runs(4, 6, 8, 1.0, d, !d, laser_bandwidth_rule, false);
  if (d) {
    expect(runs.d.reduction(QUARTER) >= 20.0,
           "D: the correction reduces the laser phase of gauge-16 reflector products by %.1f "
           "dB, at least 20 dB",
           runs.d.reduction(QUARTER));
    return;
  }
  expect(runs.s_near.reduction(QUARTER) >= 20.0,
         "S: the correction reduces the laser phase of sensors over reflectors 80 chips apart "
         "by %.1f dB, at least 20 dB",
         runs.s_near.reduction(QUARTER));
  expect(runs.s_far.reduction(QUARTER) >= 20.0,
         "S: the correction reduces the laser phase of sensors over 160 chips and more by %.1f "
         "dB, at least 20 dB",
         runs.s_far.reduction(QUARTER));
}

void part_rayleigh(unsigned bins, unsigned pairs, uint64_t first_seed, unsigned seeds) {
  const unsigned parts = 4;
  Figures bound, strong;
  std::array<Figures, parts> ranges;
  for (uint64_t seed = first_seed; seed < first_seed + seeds; seed++) {
    Scene scene = d_rayleigh_scene(bins, pairs, seed);
    std::printf("D Rayleigh: %u bins, gauge 16, period %u clocks, %u pairs, seed %llu\n", bins,
                scene.period, pairs, (unsigned long long)seed);
    RunResult without = run(scene, 0.0);
    print_tracker(without);
    RunResult with = run(scene, LINEWIDTH);
    print_tracker(with);
    std::printf("  clipped sensing samples %llu without the laser, %llu with it\n",
                (unsigned long long)without.sense_clipped, (unsigned long long)with.sense_clipped);
    Mask mask = selected_by(without);
    add(bound, with, without, mask);
    add(strong, with, without, strong_by(without, 2));
    for (unsigned part = 0; part < parts; part++) {
      unsigned size = bins / parts;
      Mask range = [mask, size, part](size_t pair, size_t index) {
        size_t bin = index / 2;
        return mask(pair, index) && bin >= part * size && bin < (part + 1) * size;
      };
      add(ranges[part], with, without, range);
    }
  }
  std::printf("D Rayleigh, %u bins, seeds %llu to %llu:\n", bins, (unsigned long long)first_seed,
              (unsigned long long)(first_seed + seeds - 1));
  print_figures("outputs above a tenth of their fiber's mean", bound);
  print_figures("outputs at or above their fiber's mean", strong);
  for (unsigned part = 0; part < parts; part++) {
    unsigned size = bins / parts;
    std::string what = "bins " + std::to_string(part * size) + " to " +
                       std::to_string((part + 1) * size - 1) + ", above a tenth of the mean";
    print_figures(what.c_str(), ranges[part]);
  }
}

void part_isl(unsigned pairs) {
  const unsigned reflectors = 8;
  Scene scene = isl_scene(reflectors, pairs, 1);
  std::printf("isolated reflectors: %u per lane, 200 chips apart, %u pairs, no sensing noise\n",
              reflectors, pairs);
  RunResult without = run(scene, 0.0);
  RunResult with = run(scene, LINEWIDTH);
  double plan = 2.0 * M_PI * LINEWIDTH * scene.code() * laser::CHIP / laser::RATE / 6.0;
  std::printf("  integrated sidelobes over the mainlobe, 2 pi dnu N T / 6 = %.1f dB:\n",
              10 * std::log10(plan));
  std::printf("    %-26s %6.1f dB\n", "without laser",
              10 * std::log10(isolated_sidelobes(scene, without, UNCORRECTED, reflectors) + 1e-30));
  for (int index = 0; index < PROCESSINGS; index++)
    std::printf("    %-26s %6.1f dB\n", PROCESSING[index].name,
                10 * std::log10(isolated_sidelobes(scene, with, index, reflectors)));
}

// runs of one processing: rms over runs, median run and runs above the bound
struct Spread {
  std::vector<double> runs;
  double rms() const {
    double square = 0.0;
    for (double value : runs) square += value * value;
    return runs.empty() ? 0.0 : std::sqrt(square / runs.size());
  }
  double median() const {
    std::vector<double> sorted = runs;
    std::sort(sorted.begin(), sorted.end());
    size_t half = sorted.size() / 2;
    if (sorted.empty()) return 0.0;
    return sorted.size() % 2 ? sorted[half] : 0.5 * (sorted[half - 1] + sorted[half]);
  }
  unsigned above(double bound) const {
    return unsigned(std::count_if(runs.begin(), runs.end(), [&](double v) { return v >= bound; }));
  }
};

void part_strain(const std::vector<double> &linewidths, unsigned seeds) {
  std::printf("strain tracking in the scenes of the top-level strain cases, seeds 1 to %u per "
              "linewidth: rms over the runs, median run and runs at 20 mrad or above\n",
              seeds);
  const int shown[] = {UNCORRECTED, LANE, QUARTER_TAP, IDEAL_TAP};
  for (double linewidth : linewidths) {
    std::array<Spread, PROCESSINGS> d, s;
    double seconds = 0.0;
    for (unsigned seed = 1; seed <= seeds; seed++) {
      Scene scene = d_strain_scene(seed);
      RunResult result = run(scene, linewidth);
      seconds += result.seconds;
      for (int index = 0; index < PROCESSINGS; index++)
        d[index].runs.push_back(d_strain_error(scene, result, index));
      SStrain strain = s_strain_scene(seed);
      RunResult sensors = run(strain.scene, linewidth);
      seconds += sensors.seconds;
      for (int index = 0; index < PROCESSINGS; index++)
        s[index].runs.push_back(s_strain_error(strain, sensors, index));
    }
    std::printf("  %.0f Hz (%.0f s)\n", linewidth, seconds);
    for (const char *variant : {"D", "S"}) {
      const std::array<Spread, PROCESSINGS> &spread = variant[0] == 'D' ? d : s;
      for (int index : shown)
        std::printf("    %s %-26s %8.2f mrad, median %7.2f, %2u of %u runs above, runs from "
                    "%.2f to %.2f\n",
                    variant, PROCESSING[index].name, 1e3 * spread[index].rms(),
                    1e3 * spread[index].median(), spread[index].above(0.020), seeds,
                    1e3 * *std::min_element(spread[index].runs.begin(), spread[index].runs.end()),
                    1e3 * *std::max_element(spread[index].runs.begin(), spread[index].runs.end()));
    }
  }
}

// the correction's own noise on continuous scatter, without a laser, at
// several aux SNRs per chip
void part_floor(unsigned bins, unsigned pairs) {
  std::printf("correction alone without laser, D Rayleigh, %u bins, gauge 16, %u pairs, seed 1, "
              "mrad rms over outputs above a tenth of their fiber's mean / at or above the mean\n",
              bins, pairs);
  for (double snr : {60.0, 70.0, 80.0}) {
    Scene scene = d_rayleigh_scene(bins, pairs, 1);
    scene.aux.snr_chip_db = snr;
    RunResult without = run(scene, 0.0);
    Figures bound = measure(without, without, selected_by(without));
    Figures strong = measure(without, without, strong_by(without, 2));
    std::printf("  %2.0f dB: fs/6 lane %.3f / %.3f, fs/4 beat, tap corrected %.3f / %.3f  (%.0f s)\n",
                snr, 1e3 * bound.laser(LANE), 1e3 * strong.laser(LANE),
                1e3 * bound.laser(QUARTER_TAP), 1e3 * strong.laser(QUARTER_TAP), without.seconds);
  }
}

// one aux or tracker setting changed at a time, fs/6 lane and fs/4 beat, on
// the S reflector scene
void part_sensitivity(unsigned pairs) {
  const unsigned reflectors = 6;
  Scene base = s_reflector_scene(reflectors, pairs, 1);
  base.spread(1.0);
  RunResult without = run(base, 0.0);
  struct Case {
    const char *name;
    std::function<void(Scene &)> change;
  };
  const Case cases[] = {
      {"nominal", [](Scene &) {}},
      {"loop bandwidth x 0.1", [](Scene &scene) { scene.bandwidth_scale = 0.1; }},
      {"loop bandwidth x 0.3", [](Scene &scene) { scene.bandwidth_scale = 0.3; }},
      {"loop bandwidth x 10", [](Scene &scene) { scene.bandwidth_scale = 10.0; }},
      {"aux SNR 50 dB per chip", [](Scene &scene) { scene.aux.snr_chip_db = 50.0; }},
      {"aux SNR 40 dB per chip", [](Scene &scene) { scene.aux.snr_chip_db = 40.0; }},
      {"beat offset -100 kHz", [](Scene &scene) { scene.aux.offset_hz = -100e3; }},
      {"bias drift 200 rad/s", [](Scene &scene) { scene.aux.drift = 200.0; }},
      {"bias walk 1e-4 rad^2/s", [](Scene &scene) { scene.aux.walk = 1e-4; }},
      {"bias tone 100 urad at 1 kHz",
       [](Scene &scene) {
         scene.aux.tone = 1e-4;
         scene.aux.tone_hz = 1e3;
       }},
      {"dropouts of 20 chips, 1e-3 per chip",
       [](Scene &scene) {
         scene.aux.dropout_rate = 1e-3;
         scene.aux.dropout_chips = 20;
       }},
      {"clipped bursts of 20 chips, 1e-3 per chip",
       [](Scene &scene) {
         scene.aux.clip_rate = 1e-3;
         scene.aux.clip_chips = 20;
       }},
      {"tau_a 7 samples, G = 8/7", [](Scene &scene) { scene.aux.delay = 7.0; }},
  };
  std::printf("sensitivity on the S reflectors (%u per fiber, 80 chips apart, %u pairs %u pairs "
              "apart), laser-induced mrad rms at %.0f Hz, neighbours / spans of 160 chips and "
              "more\n",
              reflectors, pairs, base.spacing + 1, LINEWIDTH);
  std::printf("  %-42s %17s %25s %25s %17s %8s\n", "case", "uncorrected", "fs/6 lane (dB)",
              "fs/4 beat (dB)", "fs/4, no laser", "skipped");
  for (const Case &entry : cases) {
    Scene scene = base;
    entry.change(scene);
    RunResult with = run(scene, LINEWIDTH);
    RunResult alone = run(scene, 0.0);
    Figures near = measure(with, without, s_span_mask(reflectors, true));
    Figures far = measure(with, without, s_span_mask(reflectors, false));
    Figures quiet_near = measure(alone, without, s_span_mask(reflectors, true));
    Figures quiet_far = measure(alone, without, s_span_mask(reflectors, false));
    std::printf("  %-42s %8.2f /%7.2f %6.2f /%6.2f (%4.1f/%4.1f) %6.2f /%6.2f (%4.1f/%4.1f) "
                "%8.2f /%7.2f %8llu  (%.0f s)\n",
                entry.name, 1e3 * near.laser(UNCORRECTED), 1e3 * far.laser(UNCORRECTED),
                1e3 * near.laser(LANE), 1e3 * far.laser(LANE), near.reduction(LANE),
                far.reduction(LANE), 1e3 * near.laser(QUARTER), 1e3 * far.laser(QUARTER),
                near.reduction(QUARTER), far.reduction(QUARTER), 1e3 * quiet_near.laser(QUARTER),
                1e3 * quiet_far.laser(QUARTER), (unsigned long long)with.skipped,
                with.seconds + alone.seconds);
    print_tracker(with);
  }
}


int64_t round_symmetric_study(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  int64_t half = int64_t(1) << (shift - 1);
  return value >= 0 ? (value + half) >> shift : -((-value + half) >> shift);
}

// The top-level target case of S from the launches and frames that it wrote:
// the converter samples are made again with the testbench optics, and the
// double chain is driven by the block's own control values.
struct TopLaunch {
  uint64_t cycle = 0;
  int64_t grid = -1;
  std::string chips;  // code bit of every chip, '1' for -1
};

struct TopLook {
  uint32_t freq = 0;  // LOOP_FREQ before the launch
  uint32_t status = 0;
};

struct TopRun {
  uint64_t release = 0;
  int aux_period = 6;
  std::vector<TopLaunch> launches;
  std::map<int64_t, TopLook> looks;  // by grid index
  std::vector<laser::PairValues> pairs;
  laser::RunPhases block;
  std::map<uint32_t, int32_t> freq;
};

constexpr unsigned TOP_BINS = 200;
constexpr unsigned TOP_SPACING = 80;
constexpr unsigned TOP_OUTPUTS = 21;
constexpr uint32_t TRAILER_APPLIED = 1u << 1;

TopRun read_top_run(const std::string &path) {
  TopRun run;
  FILE *file = std::fopen(path.c_str(), "r");
  if (!file) {
    std::printf("FAIL: cannot read %s\n", path.c_str());
    std::exit(1);
  }
  char word[16];
  std::map<int64_t, uint64_t> by_grid;
  while (std::fscanf(file, "%15s", word) == 1) {
    std::string kind = word;
    if (kind == "release") {
      unsigned long long release = 0;
      if (std::fscanf(file, "%llu", &release) != 1) break;
      run.release = release;
    } else if (kind == "aux") {
      if (std::fscanf(file, "%d", &run.aux_period) != 1) break;
    } else if (kind == "launch") {
      unsigned long long cycle = 0;
      long long grid = 0;
      char chips[1024] = {0};
      if (std::fscanf(file, "%llu %lld %1023s", &cycle, &grid, chips) != 3) break;
      run.launches.push_back({cycle, grid, chips});
      if (grid >= 0) by_grid[grid] = cycle;
    } else if (kind == "look") {
      long long grid = 0;
      TopLook look;
      if (std::fscanf(file, "%lld %u %u", &grid, &look.freq, &look.status) != 3) break;
      run.looks[grid] = look;
    } else if (kind == "frame") {
      unsigned pair, flags, delay, phase_a, phase_b, trailer;
      int freq, phasor_re, phasor_im;
      if (std::fscanf(file, "%u %u %u %d %u %u %d %d %u", &pair, &flags, &delay, &freq, &phase_a,
                      &phase_b, &phasor_re, &phasor_im, &trailer) != 9)
        break;
      laser::PairPhases phases;
      phases.applied = trailer & TRAILER_APPLIED;
      phases.init = flags & 1;
      for (unsigned index = 0; index < TOP_OUTPUTS; index++) {
        unsigned body = 0;
        if (std::fscanf(file, "%u", &body) != 1) break;
        int32_t value = int32_t(body << 8) >> 8;
        phases.phase.push_back(double(value) * 2.0 * M_PI / 16384.0);
      }
      auto a = by_grid.find(2 * int64_t(pair));
      auto b = by_grid.find(2 * int64_t(pair) + 1);
      if (a == by_grid.end() || b == by_grid.end()) continue;
      laser::PairValues values;
      values.pair = pair;
      values.launch_a = a->second - run.release;
      values.launch_b = b->second - run.release;
      values.held_delay = delay;
      values.held_freq = freq;
      values.phase_a = uint16_t(phase_a);
      values.phase_b = uint16_t(phase_b);
      values.applied = phases.applied;
      values.init = phases.init;
      run.pairs.push_back(values);
      run.block[pair] = phases;
      run.freq[pair] = freq;
    }
  }
  std::fclose(file);
  return run;
}

Complex top_reflector(std::mt19937_64 &random, double low, double high) {
  std::uniform_real_distribution<double> size(low, high), angle(-M_PI, M_PI);
  return std::polar(size(random), angle(random));
}

// converter samples of every clock of the run, as the testbench drove them:
// the optics take the light of a clock, then give the samples of the next
std::vector<std::array<int16_t, LANES>> top_samples(const TopRun &run, double linewidth,
                                                    int aux_period) {
  Optics optics(1 * 13 + 5, Layout::S);
  optics.config.noise(40, 1.0);
  optics.config.linewidth_hz = linewidth;
  optics.aux.enabled = true;
  optics.aux.if_period = aux_period;
  optics.aux.delay = 8.0;
  optics.aux.offset_hz = 73e3;
  optics.aux.bias = 1.0;
  optics.aux.drift = 2.0;
  optics.aux.snr_chip_db = 60.0;
  std::mt19937_64 random(77);
  for (int fiber = 0; fiber < 7; fiber++)
    for (unsigned bin = 20; bin < TOP_BINS; bin += TOP_SPACING)
      optics.add(fiber, bin, top_reflector(random, 150, 300));

  uint64_t end = run.launches.empty() ? 0 : run.launches.back().cycle;
  end += 8 * (64 + TOP_BINS + 64) + 64;
  std::vector<std::array<int16_t, LANES>> samples(end + 1);
  size_t next = 0;
  int16_t lanes[LANES];
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    while (next + 1 < run.launches.size() && run.launches[next + 1].cycle <= cycle) next++;
    bool gate = false, bit = false;
    if (next < run.launches.size()) {
      const TopLaunch &launch = run.launches[next];
      uint64_t offset = cycle - launch.cycle;
      if (cycle >= launch.cycle && offset < 8 * launch.chips.size()) {
        gate = true;
        bit = launch.chips[offset / 8] == '1';
      }
    }
    optics.emit(cycle, bit, gate);
    optics.sample(cycle + 1, lanes);
    std::copy(lanes, lanes + LANES, samples[cycle + 1].begin());
  }
  return samples;
}

laser::DriveSetup top_setup(int aux_period) {
  laser::DriveSetup setup;
  setup.variant = mth::Variant::S;
  setup.config = mth::Config::reset_value(mth::Variant::S);
  setup.config.code_log2 = 6;
  setup.config.bins = TOP_BINS;
  setup.config.bin_offset = 0;
  setup.config.round_trip = TOP_BINS;
  setup.config.fiber_enable = 0x7F;
  for (unsigned fiber = 0; fiber < 7; fiber++) {
    for (unsigned bin = 20; bin < TOP_BINS; bin += TOP_SPACING) setup.tables.mark(fiber, bin);
    setup.tables.set_sensor(fiber, 0, 0, 1);
    setup.tables.set_sensor(fiber, 1, 1, 2);
    setup.tables.set_sensor(fiber, 2, 0, 2);
    setup.tables.write_sensors(fiber, 3);
  }
  setup.aux_period = aux_period;
  setup.bandwidth = 6;
  return setup;
}

// one way of running the model in the top-level scene
struct TopModel {
  const char *name;
  int aux_period;
  bool seeded;
  unsigned bandwidth;
};

const TopModel TOP_MODELS[] = {
    {"fs/6, acquired as the unit, BANDWIDTH 6", 6, false, 6},
    {"fs/6, settled, BANDWIDTH 6", 6, true, 6},
    {"fs/6, settled, BANDWIDTH 8", 6, true, 8},
    {"fs/4, acquired as the unit, BANDWIDTH 6", 4, false, 6},
    {"fs/4, settled, BANDWIDTH 6", 4, true, 6},
    {"fs/4, settled, BANDWIDTH 8", 4, true, 8},
};
constexpr size_t TOP_MODEL_COUNT = sizeof(TOP_MODELS) / sizeof(TOP_MODELS[0]);

using TopPhases = std::array<laser::RunPhases, laser::DRIVES>;

// the double chain over one run, once per way of running the model
std::vector<TopPhases> drive_top(const TopRun &run, double linewidth) {
  std::vector<TopPhases> result(TOP_MODEL_COUNT);
  std::vector<laser::DriveLaunch> launches;
  unsigned delay = 64;
  for (const TopLaunch &launch : run.launches) {
    if (launch.cycle < run.release) continue;
    for (const laser::PairValues &values : run.pairs)
      if (values.launch_a == launch.cycle - run.release) delay = values.held_delay;
    launches.push_back({launch.cycle - run.release, delay, (launch.grid & 1) == 1});
  }
  for (int aux_period : {6, 4}) {
    std::vector<std::array<int16_t, LANES>> samples = top_samples(run, linewidth, aux_period);
    mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
      uint64_t index = clock + run.release;
      return index < samples.size() ? samples[index][lane] : 0;
    };
    for (size_t model = 0; model < TOP_MODEL_COUNT; model++) {
      if (TOP_MODELS[model].aux_period != aux_period) continue;
      laser::DriveSetup setup = top_setup(aux_period);
      setup.bandwidth = TOP_MODELS[model].bandwidth;
      // chip phase of the beat at clock 0, the mixer counting from the release
      double frequency = (2.0 * M_PI * 73e3 + 2.0) / laser::RATE;
      setup.seeded = TOP_MODELS[model].seeded;
      setup.seed_phase = 1.0 + 2.0 * M_PI * double(run.release % aux_period) / aux_period +
                         frequency * (double(run.release) + 3.5);
      setup.seed_frequency = frequency;
      laser::DoubleDrive drive(setup);
      result[model] = drive.run(source, launches, run.pairs);
    }
  }
  return result;
}

// the double model driven by the block's control values against the block,
// and the share of each control value and of the aux path in the residual
void part_block_values(const std::string &prefix) {
  auto start = std::chrono::steady_clock::now();
  TopRun laser_run = read_top_run(prefix + ".laser");
  TopRun dark_run = read_top_run(prefix + ".dark");
  int block_aux = laser_run.aux_period;
  size_t as_block = 0;
  while (as_block + 1 < TOP_MODEL_COUNT &&
         (TOP_MODELS[as_block].aux_period != block_aux || TOP_MODELS[as_block].seeded))
    as_block++;
  std::vector<TopPhases> with = drive_top(laser_run, LINEWIDTH);
  std::vector<TopPhases> without = drive_top(dark_run, 0.0);
  unsigned applied = 0;
  for (const auto &entry : laser_run.block) applied += entry.second.applied;
  std::printf("S top-level target scene: reflectors at bins 20, 100 and 180 of fibers 0 to 6, "
              "64-chip codes, %zu and %zu pairs, %u applied, 5 kHz, the block's aux beat at "
              "fs/%d, %.1f s\n",
              laser_run.pairs.size(), dark_run.pairs.size(), applied, block_aux,
              seconds_since(start));

  // the samples made again must give the block's own outputs
  auto all = [](size_t) { return true; };
  laser::LaserFigure datapath =
      laser::laser_figure(dark_run.block, without[as_block][laser::BLOCK_VALUES], all);
  laser::LaserFigure datapath_laser =
      laser::laser_figure(laser_run.block, with[as_block][laser::BLOCK_VALUES], all);
  std::printf("  block against the double model with its values: %.2f mrad rms without the laser "
              "(%u outputs), %.2f / %.2f mrad on uncorrected / corrected pairs with it\n",
              1e3 * datapath.uncorrected, datapath.uncorrected_count,
              1e3 * datapath_laser.uncorrected, 1e3 * datapath_laser.corrected);
  expect(datapath.uncorrected_count >= 400 && datapath.uncorrected < 0.01,
         "the samples made again give the block's outputs within 10 mrad rms (%.2f mrad)",
         1e3 * datapath.uncorrected);

  // held frequency of the laser run against the run without it
  Rms freq_applied, freq_plain;
  for (const laser::PairValues &values : laser_run.pairs) {
    auto dark = dark_run.freq.find(values.pair);
    if (dark == dark_run.freq.end() || values.init) continue;
    double hz = double(values.held_freq - dark->second) * laser::RATE / laser::CHIP / 16777216.0;
    (values.applied ? freq_applied : freq_plain).add(hz);
  }
  double per_hz = 2.0 * M_PI / (laser::RATE / laser::CHIP);
  std::printf("  held frequency of the laser run less that of the run without it: %.0f Hz rms "
              "on uncorrected pairs (latest estimate, a ramp of %.1f / %.1f mrad over 80 / 160 "
              "chips), %.0f Hz rms on corrected pairs (average, %.1f / %.1f mrad)\n",
              freq_plain.rms(), 1e3 * per_hz * freq_plain.rms() * 80,
              1e3 * per_hz * freq_plain.rms() * 160, freq_applied.rms(),
              1e3 * per_hz * freq_applied.rms() * 80, 1e3 * per_hz * freq_applied.rms() * 160);

  const char *spans[2] = {"80 chips", "160 chips"};
  for (int far = 0; far < 2; far++) {
    auto chosen = [far](size_t index) { return (index % 3 == 2) == (far == 1); };
    laser::LaserFigure block = laser::laser_figure(laser_run.block, dark_run.block, chosen);
    std::printf("  sensors over %s, laser-induced mrad rms on uncorrected / corrected pairs:\n",
                spans[far]);
    std::printf("    %-64s %7.2f / %6.2f  (%4.1f dB, %u / %u outputs)\n", "block",
                1e3 * block.uncorrected, 1e3 * block.corrected, block.reduction_db(),
                block.uncorrected_count, block.corrected_count);
    for (size_t model = 0; model < TOP_MODEL_COUNT; model++)
      for (int drive : {laser::BLOCK_VALUES, laser::IDEAL_VALUES, laser::BLOCK_FREQUENCY,
                        laser::BLOCK_PHASES}) {
        laser::LaserFigure figure =
            laser::laser_figure(with[model][drive], without[model][drive], chosen);
        std::string name = std::string(TOP_MODELS[model].name) + ", " + laser::drive_name(drive);
        std::printf("    %-64s %7.2f / %6.2f  (%4.1f dB)\n", name.c_str(),
                    1e3 * figure.uncorrected, 1e3 * figure.corrected, figure.reduction_db());
        if (model == as_block && drive == laser::BLOCK_VALUES)
          expect(std::fabs(figure.reduction_db() - block.reduction_db()) <= 1.0,
                 "over %s the block (%.1f dB) is within 1 dB of the double model driven by its "
                 "own control values (%.1f dB)",
                 spans[far], block.reduction_db(), figure.reduction_db());
      }
  }
}


// The run of the S target case again, with LOCKED taken from the dwell rule:
// a pair is corrected when the block corrected it and its A launch lies at
// least 16,384 + 4 * 2^(s+1) chips after the first launch (the aid, the wide
// stage and three narrow time constants, which end a lock window). Other
// pairs hold the LOOP_FREQ read before their A, as the block then holds it.
// One cause at a time is changed in the double model over those pairs: the
// tracker's settling, the held frequency (the average at other shifts,
// formed from the block's own burst estimates, or exact) and the loop width.
int32_t top_average(const TopRun &run, int64_t launch, unsigned shift) {
  int64_t average = 0;
  uint32_t count = 0;
  for (auto entry = run.looks.begin(); entry != run.looks.end() && entry->first <= launch;
       ++entry) {
    if (entry->first == 0) continue;
    int32_t freq = int32_t(entry->second.freq << 8) >> 8;
    count = std::min<uint32_t>(count + 1, 65535);
    unsigned log2 = 31 - unsigned(__builtin_clz(count));
    unsigned step = std::min(shift, log2);
    average += round_symmetric_study(int64_t(freq) * 32768 - average, step);
  }
  return int32_t(round_symmetric_study(average, 15));
}

void part_dwell(const std::string &prefix) {
  auto start = std::chrono::steady_clock::now();
  TopRun laser_run = read_top_run(prefix + ".laser");
  TopRun dark_run = read_top_run(prefix + ".dark");
  expect(laser_run.aux_period == 4 && !laser_run.looks.empty(),
         "the case wrote an fs/4 run with its LOOP_FREQ reads (aux fs/%d, %zu reads)",
         laser_run.aux_period, laser_run.looks.size());
  const unsigned bandwidth = 6, shift = 8 + bandwidth;
  // the block's SHIFT: the one whose average, made again from LOOP_FREQ, is
  // the held frequency of every corrected pair
  unsigned block_average = 16;
  for (unsigned k = 0; k < 16 && block_average == 16; k++) {
    bool all = true;
    for (const laser::PairValues &values : laser_run.pairs)
      if (values.applied && top_average(laser_run, 2 * int64_t(values.pair), k) != values.held_freq)
        all = false;
    if (all) block_average = k;
  }
  uint64_t first = 0;
  for (const TopLaunch &launch : laser_run.launches)
    if (launch.grid >= 0) {
      first = launch.cycle;
      break;
    }
  uint64_t lock_chips = 16384 + 4 * (uint64_t(1) << (shift + 1));
  uint64_t lock_clock = first + 8 * lock_chips;

  // the held values of the dwell rule, and the average made again from LOOP_FREQ
  std::vector<laser::PairValues> pairs;
  unsigned applied = 0, held_same = 0, held_checked = 0, first_applied = 0;
  for (laser::PairValues values : laser_run.pairs) {
    auto look = laser_run.looks.find(2 * int64_t(values.pair));
    if (values.applied) {
      held_checked++;
      held_same += top_average(laser_run, 2 * int64_t(values.pair), block_average) ==
                   values.held_freq;
    }
    if (values.applied && values.launch_a + laser_run.release < lock_clock) {
      values.applied = false;
      if (look == laser_run.looks.end()) continue;
      values.held_freq = int32_t(look->second.freq << 8) >> 8;
    }
    if (values.applied && !applied++) first_applied = values.pair;
    pairs.push_back(values);
  }
  expect(block_average < 16 && held_checked > 0 && held_same == held_checked,
         "the average at SHIFT %u made again from LOOP_FREQ is the held frequency of every "
         "corrected pair (%u of %u)",
         block_average, held_same, held_checked);
  std::printf("S target scene, %zu pairs, SHIFT %u, lock by the dwell rule %" PRIu64
              " chips after the first launch: %u pairs corrected from pair %u\n",
              pairs.size(), block_average, lock_chips, applied, first_applied);

  std::vector<laser::DriveLaunch> launches;
  unsigned delay = 64;
  for (const TopLaunch &launch : laser_run.launches) {
    if (launch.cycle < laser_run.release) continue;
    for (const laser::PairValues &values : laser_run.pairs)
      if (values.launch_a == launch.cycle - laser_run.release) delay = values.held_delay;
    launches.push_back({launch.cycle - laser_run.release, delay, (launch.grid & 1) == 1});
  }
  std::vector<std::array<int16_t, LANES>> with_samples = top_samples(laser_run, LINEWIDTH, 4);
  std::vector<std::array<int16_t, LANES>> dark_samples = top_samples(dark_run, 0.0, 4);
  auto source_of = [](const std::vector<std::array<int16_t, LANES>> &samples, uint64_t release) {
    return mth::SampleSource([&samples, release](uint64_t clock, int lane) -> int {
      uint64_t index = clock + release;
      return index < samples.size() ? samples[index][lane] : 0;
    });
  };
  auto setup_of = [&](bool seeded, unsigned width) {
    laser::DriveSetup setup = top_setup(4);
    setup.bandwidth = width;
    double frequency = (2.0 * M_PI * 73e3 + 2.0) / laser::RATE;
    setup.seeded = seeded;
    setup.seed_phase = 1.0 + 2.0 * M_PI * double(laser_run.release % 4) / 4 +
                       frequency * (double(laser_run.release) + 3.5);
    setup.seed_frequency = frequency;
    return setup;
  };

  // the run without the laser is never corrected, so one drive serves every case
  std::vector<laser::DriveLaunch> dark_launches;
  for (const TopLaunch &launch : dark_run.launches) {
    if (launch.cycle < dark_run.release) continue;
    unsigned dark_delay = 64;
    for (const laser::PairValues &values : dark_run.pairs)
      if (values.launch_a == launch.cycle - dark_run.release) dark_delay = values.held_delay;
    dark_launches.push_back({launch.cycle - dark_run.release, dark_delay, (launch.grid & 1) == 1});
  }
  laser::DoubleDrive dark_drive(setup_of(false, bandwidth));
  TopPhases dark = dark_drive.run(source_of(dark_samples, dark_run.release), dark_launches,
                                  dark_run.pairs);

  struct Case {
    const char *name;
    bool seeded;
    unsigned width;
    unsigned average;  // SHIFT of the held average, 0 for the block's own
    int drive;
  };
  const Case cases[] = {
      {"as the case: acquired, BANDWIDTH 6, the block's SHIFT", false, 6, 0, laser::BLOCK_VALUES},
      {"tracker settled", true, 6, 0, laser::BLOCK_VALUES},
      {"held average at SHIFT 6", false, 6, 6, laser::BLOCK_VALUES},
      {"held average at SHIFT 8", false, 6, 8, laser::BLOCK_VALUES},
      {"held frequency exact", false, 6, 0, laser::BLOCK_PHASES},
      {"BANDWIDTH 7, settled", true, 7, 0, laser::BLOCK_VALUES},
      {"BANDWIDTH 8, settled", true, 8, 0, laser::BLOCK_VALUES},
      {"tracker settled, SHIFT 8", true, 6, 8, laser::BLOCK_VALUES},
      {"tracker settled, held frequency exact", true, 6, 0, laser::BLOCK_PHASES},
      {"BANDWIDTH 7, settled, SHIFT 8", true, 7, 8, laser::BLOCK_VALUES},
      {"BANDWIDTH 8, settled, SHIFT 8", true, 8, 8, laser::BLOCK_VALUES},
      {"BANDWIDTH 8, settled, held frequency exact", true, 8, 0, laser::BLOCK_PHASES},
  };
  const char *spans[2] = {"80 chips", "160 chips"};
  std::printf("  laser-induced phase, mrad rms on uncorrected / corrected pairs (reduction)\n");
  std::printf("    %-48s %-26s %-26s %s\n", "change", spans[0], spans[1], "held error, Hz rms");
  for (const Case &one : cases) {
    std::vector<laser::PairValues> held = pairs;
    Rms error;
    for (laser::PairValues &values : held) {
      if (!values.applied) continue;
      if (one.average)
        values.held_freq = top_average(laser_run, 2 * int64_t(values.pair), one.average);
      auto dark_freq = dark_run.freq.find(values.pair);
      if (dark_freq != dark_run.freq.end())
        error.add(one.drive == laser::BLOCK_PHASES
                      ? 0.0
                      : double(values.held_freq - dark_freq->second) * laser::RATE / laser::CHIP /
                            16777216.0);
    }
    laser::DoubleDrive drive(setup_of(one.seeded, one.width));
    TopPhases with = drive.run(source_of(with_samples, laser_run.release), launches, held);
    std::printf("    %-48s", one.name);
    for (int far = 0; far < 2; far++) {
      auto chosen = [far](size_t index) { return (index % 3 == 2) == (far == 1); };
      laser::LaserFigure figure = laser::laser_figure(with[one.drive], dark[one.drive], chosen);
      char text[64];
      std::snprintf(text, sizeof text, "%6.1f / %5.1f (%4.1f dB)", 1e3 * figure.uncorrected,
                    1e3 * figure.corrected, figure.reduction_db());
      std::printf(" %-26s", text);
    }
    std::printf(" %6.0f\n", error.rms());
    std::fflush(stdout);
  }
  std::printf("  %.1f s\n", seconds_since(start));
}

// sensors from the first reflector to reflectors first to last, spans of 80 r chips
Mask s_reach_mask(unsigned reflectors, unsigned first, unsigned last) {
  return [reflectors, first, last](size_t, size_t index) {
    size_t sensor = index % (2 * reflectors - 3);
    if (sensor < reflectors - 1) return false;
    unsigned reach = unsigned(sensor - (reflectors - 1)) + 2;
    return reach >= first && reach <= last;
  };
}

// The unit's tracker at every BANDWIDTH against the round trip, on S
// reflectors 80 chips apart over the whole round trip, with the fs/4 beat.
// Measured pairs lie a narrow-loop time constant apart, at most cap pairs.
struct SweepPoint {
  unsigned reflectors = 0;
  unsigned bandwidth = 0;
  unsigned spacing = 0;
  double near = 0.0;     // reductions, dB
  double reach = 0.0;    // 160 chips
  double far = 0.0;      // 160 chips and more
  double longest = 0.0;  // the longest quarter of the spans
  double longest_uncorrected = 0.0;  // rad rms
  double longest_corrected = 0.0;
  double seconds = 0.0;
};

void run_jobs(size_t count, unsigned threads, const std::function<void(size_t)> &job) {
  std::atomic<size_t> next{0};
  std::vector<std::thread> workers;
  for (unsigned worker = 0; worker < std::max(1u, threads); worker++)
    workers.emplace_back([&] {
      for (size_t index = next++; index < count; index = next++) job(index);
    });
  for (std::thread &worker : workers) worker.join();
}

void part_bandwidth(unsigned pairs, unsigned threads, unsigned cap) {
  const std::vector<unsigned> sizes = {3, 6, 12, 25, 50};
  const unsigned first = 2, last = 14;
  std::vector<RunResult> without(sizes.size());
  run_jobs(sizes.size(), threads, [&](size_t index) {
    Scene scene = s_reflector_scene(sizes[index], pairs, 1);
    scene.shift = 10;
    scene.fs6 = false;
    without[index] = run(scene, 0.0);
  });

  // the outputs without the laser do not depend on the tracker or the spacing
  Scene other = s_reflector_scene(sizes[0], pairs, 1);
  other.shift = 12;
  other.fs6 = false;
  other.spacing = 3;
  RunResult check_run = run(other, 0.0);
  Rms same = laser_noise(check_run, UNCORRECTED, without[0], UNCORRECTED,
                         [](size_t, size_t) { return true; });
  expect(same.count > 0 && same.rms() < 1e-9,
         "runs without the laser give the same outputs at any loop shift and spacing (%.1e rad)",
         same.rms());

  std::vector<SweepPoint> points;
  for (unsigned reflectors : sizes)
    for (unsigned bandwidth = first; bandwidth <= last; bandwidth++) {
      SweepPoint point;
      point.reflectors = reflectors;
      point.bandwidth = bandwidth;
      points.push_back(point);
    }
  run_jobs(points.size(), threads, [&](size_t index) {
    SweepPoint &point = points[index];
    Scene scene = s_reflector_scene(point.reflectors, pairs, 1);
    scene.shift = 8 + point.bandwidth;
    scene.fs6 = false;
    scene.settle = 3.0;
    scene.spread(1.0);
    scene.spacing = std::min(scene.spacing, cap);
    point.spacing = scene.spacing;
    RunResult with = run(scene, LINEWIDTH);
    const RunResult &reference = without[size_t(std::find(sizes.begin(), sizes.end(),
                                                          point.reflectors) - sizes.begin())];
    unsigned r = point.reflectors;
    auto reduction = [&](const Mask &mask) {
      return db(laser_noise(with, UNCORRECTED, reference, UNCORRECTED, mask).rms() /
                laser_noise(with, QUARTER, reference, UNCORRECTED, mask).rms());
    };
    point.near = reduction(s_span_mask(r, true));
    point.reach = reduction(s_reach_mask(r, 2, 2));
    point.far = reduction(s_span_mask(r, false));
    Mask longest = s_reach_mask(r, std::max(2u, (3 * (r - 1) + 3) / 4), r - 1);
    point.longest = reduction(longest);
    point.longest_uncorrected = laser_noise(with, UNCORRECTED, reference, UNCORRECTED, longest).rms();
    point.longest_corrected = laser_noise(with, QUARTER, reference, UNCORRECTED, longest).rms();
    point.seconds = with.seconds;
  });

  std::printf("unit's tracker against the round trip: S reflectors 80 chips apart over the "
              "round trip, fs/4 beat, %.0f Hz, %u pairs a loop time constant apart (at most %u), "
              "reductions in dB over 80 chips / 160 chips / 160 chips and more / the longest "
              "quarter of the spans\n",
              LINEWIDTH, pairs, cap);
  for (size_t size = 0; size < sizes.size(); size++) {
    unsigned r = sizes[size];
    unsigned round_trip = 20 + S_SPACING * r;
    unsigned from = std::max(2u, (3 * (r - 1) + 3) / 4);
    double square = 0.0;
    for (unsigned reach = from; reach <= r - 1; reach++)
      square += std::pow(theory_laser(LINEWIDTH, S_SPACING * reach, 64), 2) / (r - from);
    std::printf("  ROUND_TRIP %u (spans up to %u chips, the longest quarter from %u, uncorrected "
                "theory there %.0f mrad), BANDWIDTH %u by log2(75 ROUND_TRIP), %u by log2(150 "
                "ROUND_TRIP):\n",
                round_trip, S_SPACING * (r - 1), S_SPACING * from, 1e3 * std::sqrt(square),
                laser_bandwidth(round_trip), laser_bandwidth_rule(round_trip));
    unsigned widest = 0;
    for (const SweepPoint &point : points) {
      if (point.reflectors != r) continue;
      double bn = laser::shift_bandwidth(8 + point.bandwidth);
      double loop = 10.0 * std::log10(4.0 * bn * S_SPACING * (r - 1) * laser::CHIP / laser::RATE);
      std::printf("    BANDWIDTH %2u (Bn %8.1f Hz, loop at the longest span %5.1f dB): %5.1f / %5.1f "
                  "/ %5.1f / %5.1f  (longest quarter %.0f / %.1f mrad, %u pairs apart, %.0f s)\n",
                  point.bandwidth, bn, loop, point.near, point.reach, point.far, point.longest,
                  1e3 * point.longest_uncorrected, 1e3 * point.longest_corrected,
                  point.spacing + 1, point.seconds);
      bool holds = point.near >= 20.0 && point.reach >= 20.0 && point.far >= 20.0 &&
                   point.longest >= 20.0;
      if (!holds) widest = 0;
      else if (!widest) widest = point.bandwidth;
    }
    if (widest)
      std::printf("    20 dB over every span from BANDWIDTH %u on (s = %u, %.1f log2 units above "
                  "log2(ROUND_TRIP))\n",
                  widest, 8 + widest, 8 + widest - std::log2(double(round_trip)));
    else
      std::printf("    20 dB over every span at no BANDWIDTH\n");
  }
}

// Burst frequency of the reference tap, as mth_carrier's line gives it, over
// bursts of one code with the IF exact, so the estimate is its own error.
std::vector<double> burst_frequencies(unsigned code_log2, unsigned bursts, double linewidth,
                                      uint64_t seed) {
  Optics optics(seed, Layout::D);
  optics.config.noise(40, 0.0);
  optics.config.linewidth_hz = linewidth;
  unsigned code = 1u << code_log2;
  const unsigned hold = 64;
  unsigned period = (8 * (code + 32) + 23) / 24 * 24;
  unsigned window = 8 * code;
  std::vector<int> lane(window);
  std::vector<double> hz;
  int16_t converter[LANES];
  const uint64_t first_launch = 600;
  uint64_t end = first_launch + uint64_t(bursts) * period;
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    bool launched = cycle >= first_launch;
    unsigned shot = launched ? unsigned((cycle - first_launch) / period) : 0;
    unsigned offset = launched ? unsigned((cycle - first_launch) % period) : 0;
    bool gate = launched && offset < window;
    bool bit = gate && mth::golay_chip(shot & 1, code_log2, offset / 8) < 0;
    optics.emit(cycle, bit, gate);
    if (!launched || offset < hold || offset >= hold + window) continue;
    optics.sample(cycle, converter);
    uint64_t start = first_launch + uint64_t(shot) * period + hold;
    lane[cycle - start] = converter[0];
    if (offset != hold + window - 1) continue;
    std::vector<CplxD> chips = mth::ddc_chips_double(
        [&](uint64_t clock, int) { return lane[clock - start]; }, 0, start - hold, hold, code);
    hz.push_back(laser::burst_line(chips, shot & 1, code_log2).frequency * laser::RATE / laser::CHIP);
  }
  return hz;
}

// recursion of the frequency average over a sequence of bursts, in
// units of the burst values; error of the held average after each update
std::vector<double> frequency_average(const std::vector<double> &bursts, unsigned shift) {
  const double scale = 1 << 15;
  auto rsym = [](double value, int shift) {
    double scaled = std::ldexp(value, -shift);
    return std::copysign(std::floor(std::fabs(scaled) + 0.5), scaled);
  };
  std::vector<double> held;
  double average = 0.0;
  uint64_t count = 0;
  for (double burst : bursts) {
    // bursts in units of 1/64 Hz stand in for the NCO increment
    double f = std::round(burst * 64.0);
    count = std::min<uint64_t>(count + 1, 65535);
    int s = std::min<int>(int(shift), int(std::floor(std::log2(double(count)))));
    average += rsym(f * scale - average, s);
    held.push_back(rsym(average, 15) / 64.0);
  }
  return held;
}

// corrected laser-induced phase of the 160-chip sensors (reflectors at 20,
// 100 and 180) at a launch period and round trip, fs/4 beat, the unit's
// tracker at loop shift s; measured pairs a loop time constant apart, at
// most cap pairs
struct Residual {
  double uncorrected = 0.0;
  double corrected = 0.0;
  double near = 0.0;
  double seconds = 0.0;
};

Residual residual_at(unsigned period, unsigned round_trip, unsigned shift, unsigned pairs,
                     unsigned cap) {
  Scene scene = s_reflector_scene(3, pairs, 1);
  scene.config.round_trip = round_trip;
  scene.period = period;
  scene.shift = shift;
  scene.fs6 = false;
  scene.settle = 3.0;
  scene.spread(1.0);
  scene.spacing = std::min(scene.spacing, cap);
  Residual result;
  RunResult with = run(scene, LINEWIDTH);
  scene.shift = 10;
  RunResult without = run(scene, 0.0);
  result.uncorrected = laser_noise(with, UNCORRECTED, without, UNCORRECTED, s_reach_mask(3, 2, 2)).rms();
  result.corrected = laser_noise(with, QUARTER, without, UNCORRECTED, s_reach_mask(3, 2, 2)).rms();
  result.near = laser_noise(with, QUARTER, without, UNCORRECTED, s_span_mask(3, true)).rms();
  result.seconds = with.seconds + without.seconds;
  return result;
}

// shift k of the frequency average: its error over 160 chips at most a
// third of the corrected residual there
void part_average(unsigned bursts, unsigned pairs, unsigned cap) {
  std::printf("burst frequency of the reference tap (MOD_DELAY 64 samples, 40 dB per sample), "
              "%.0f Hz laser, %u bursts, IF exact:\n",
              LINEWIDTH, bursts);
  double sigma64 = 0.0;
  std::map<unsigned, double> sigma;
  for (unsigned code_log2 : {6u, 7u, 8u, 9u}) {
    std::vector<double> hz = burst_frequencies(code_log2, bursts, LINEWIDTH, 3);
    Rms rms;
    double lag = 0.0;
    for (size_t index = 0; index < hz.size(); index++) {
      rms.add(hz[index]);
      if (index) lag += hz[index] * hz[index - 1];
    }
    double correlation = lag / rms.square;
    sigma[1u << code_log2] = rms.rms();
    std::printf("  %3u chips: %7.0f Hz rms, adjacent bursts correlated %+.3f\n", 1u << code_log2,
                rms.rms(), correlation);
    if (code_log2 == 6) {
      sigma64 = rms.rms();
      expect(std::fabs(correlation) < 0.05, "64 chips: burst estimates independent (%+.3f)",
             correlation);
      // the recursion against white-noise theory at shifts the sequence covers
      for (unsigned shift : {4u, 6u, 8u}) {
        std::vector<double> held = frequency_average(hz, shift);
        Rms error;
        for (size_t index = size_t(20) << shift; index < held.size(); index++) error.add(held[index]);
        double alpha = std::ldexp(1.0, -int(shift));
        double theory = rms.rms() * std::sqrt(alpha / (2.0 - alpha));
        std::printf("    average at k = %u: %.0f Hz rms over %u bursts, white theory %.0f Hz\n",
                    shift, error.rms(), error.count, theory);
        expect(std::fabs(error.rms() / theory - 1.0) < 0.2,
               "k = %u: the average's error within 20%% of white theory", shift);
      }
    }
  }

  // corrected residual over 160 chips at the two rates
  struct Rate {
    const char *name;
    double hz;
  };
  const Rate rates[] = {{"S at 20 kHz", 20e3}, {"D at 1.8 kHz", 1.8e3}};
  double per_hz = 2.0 * M_PI * 160.0 / (laser::RATE / laser::CHIP);
  for (const Rate &rate : rates) {
    unsigned period = unsigned(laser::RATE / rate.hz) / 24 * 24;
    unsigned round_trip = period / 8 - 64 - 16;
    unsigned shift = 8 + laser_bandwidth_rule(round_trip);
    Residual residual = residual_at(period, round_trip, shift, pairs, cap);
    std::printf("%s: period %u clocks, ROUND_TRIP %u, s = %u (Bn %.1f Hz): over 160 chips %.2f "
                "mrad uncorrected, %.2f mrad corrected (%.1f dB), 80 chips %.2f mrad (%.0f s)\n",
                rate.name, period, round_trip, shift, laser::shift_bandwidth(shift),
                1e3 * residual.uncorrected, 1e3 * residual.corrected,
                db(residual.uncorrected / residual.corrected), 1e3 * residual.near,
                residual.seconds);
    unsigned chosen = 0;
    for (unsigned shift_k = 0; shift_k <= 15; shift_k++) {
      double alpha = std::ldexp(1.0, -int(shift_k));
      double error = per_hz * sigma64 * std::sqrt(alpha / (2.0 - alpha));
      double total = std::hypot(residual.corrected, error);
      if (shift_k >= 6)
        std::printf("  k = %2u: average %6.0f Hz rms, %5.2f mrad over 160 chips, residual %.2f "
                    "mrad (+%.2f dB), settled after %.3f s\n",
                    shift_k, sigma64 * std::sqrt(alpha / (2.0 - alpha)), 1e3 * error, 1e3 * total,
                    db(total / residual.corrected), std::ldexp(1.0, int(shift_k)) / rate.hz);
      if (!chosen && error <= residual.corrected / 3.0) chosen = shift_k;
    }
    std::printf("  smallest k with the average's error at most a third of the residual: %u, "
                "settled after %.3f s\n",
                chosen, std::ldexp(1.0, int(chosen)) / rate.hz);
    std::printf("  the same for longer codes:");
    for (const auto &entry : sigma) {
      unsigned shift_k = 0;
      while (shift_k < 15) {
        double alpha = std::ldexp(1.0, -int(shift_k));
        if (per_hz * entry.second * std::sqrt(alpha / (2.0 - alpha)) <= residual.corrected / 3.0) break;
        shift_k++;
      }
      std::printf(" %u chips k = %u (%.3f s);", entry.first, shift_k,
                  std::ldexp(1.0, int(shift_k)) / rate.hz);
    }
    std::printf("\n");
  }
}
}  // namespace

int main(int argc, char **argv) {
  std::string part = "quick";
  uint64_t seed = 1;
  unsigned pairs = 0;
  unsigned seeds = 16;
  bool seeds_given = false;
  std::string values = "build/top_s/laser_target";
  unsigned threads = 2;
  unsigned cap = 150;
  bool cap_given = false;
  unsigned bursts = 0;
  unsigned bins = 0;
  std::vector<double> linewidths = {0, 10, 20, 30, 50, 70, 100, 150, 200, 300, 500, 1000};
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], "+seeds=", 7) == 0) {
      seeds = std::atoi(argv[index] + 7);
      seeds_given = true;
    }
    if (std::strncmp(argv[index], "+bins=", 6) == 0) bins = std::atoi(argv[index] + 6);
    if (std::strncmp(argv[index], "+linewidths=", 12) == 0) {
      linewidths.clear();
      for (char *text = argv[index] + 12; *text;) {
        linewidths.push_back(std::strtod(text, &text));
        if (*text == ',') text++;
      }
    }
    if (std::strncmp(argv[index], "+part=", 6) == 0) part = argv[index] + 6;
    if (std::strncmp(argv[index], "+seed=", 6) == 0)
      seed = std::strtoull(argv[index] + 6, nullptr, 10);
    if (std::strncmp(argv[index], "+pairs=", 7) == 0) pairs = std::atoi(argv[index] + 7);
    if (std::strncmp(argv[index], "+values=", 8) == 0) values = argv[index] + 8;
    if (std::strncmp(argv[index], "+threads=", 9) == 0) threads = std::atoi(argv[index] + 9);
    if (std::strncmp(argv[index], "+cap=", 5) == 0) {
      cap = std::atoi(argv[index] + 5);
      cap_given = true;
    }
    if (std::strncmp(argv[index], "+bursts=", 8) == 0) bursts = std::atoi(argv[index] + 8);
  }
  auto start = std::chrono::steady_clock::now();
  if (part == "quick") {
    part_quick();
  } else if (part == "target_d") {
    part_target(true);
  } else if (part == "target_s") {
    part_target(false);
  } else if (part == "average") {
    part_average(bursts ? bursts : 20000, pairs ? pairs : 16, cap_given ? cap : 64);
  } else if (part == "bandwidth") {
    part_bandwidth(pairs ? pairs : 16, threads, cap);
  } else if (part == "quarter") {
    reflector_runs(6, 8, pairs ? pairs : 32, 1.0, true, true,
                   [](unsigned round_trip) { return laser_bandwidth(round_trip); });
    reflector_runs(6, 8, pairs ? pairs : 32, 1.0, true, true, laser_bandwidth_rule);
  } else if (part == "reflectors") {
    reflector_runs(6, 8, pairs ? pairs : 32, 1.0);
  } else if (part == "rayleigh") {
    part_rayleigh(400, pairs ? pairs : 16, seed, 4);
  } else if (part == "full") {
    part_rayleigh(32768, pairs ? pairs : 4, seed, 1);
  } else if (part == "floor") {
    part_floor(bins ? bins : 32768, pairs ? pairs : 4);
  } else if (part == "isl") {
    part_isl(pairs ? pairs : 16);
  } else if (part == "strain") {
    part_strain(linewidths, seeds);
  } else if (part == "bit_true") {
    part_bit_true(bins ? bins : 400, pairs ? pairs : 16, seed, seeds_given ? seeds : 1);
  } else if (part == "block_values") {
    part_block_values(values);
  } else if (part == "dwell") {
    part_dwell(values);
  } else if (part == "sensitivity") {
    part_sensitivity(pairs ? pairs : 16);
  } else {
    std::printf("FAIL: unknown part %s\n", part.c_str());
    return 1;
  }
  if (sim_errors().count) failures++;
  std::printf("%s: %d failed, %.1f s\n", part.c_str(), failures, seconds_since(start));
  return failures ? 1 : 0;
}
