#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "mth_model.h"
#include "mth_model_scene.h"
#include "mth_model_stage.h"

using namespace mth;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what);
  }
}

const double PHASE_LSB = 2.0 * M_PI / (1 << PHASE_W);

double phase_radians(unsigned phase) {
  return static_cast<double>(sign_extend(phase, PHASE_W)) * PHASE_LSB;
}

int phase_difference(unsigned first, unsigned second) {
  return static_cast<int>(sign_extend((first - second) & ((1u << PHASE_W) - 1), PHASE_W));
}

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

// discrete reflector on one fiber, delay in samples after launch
struct Reflector {
  double delay;
  CplxD amplitude;
  double strain_gain = 0.0;  // times the strain of the launch
};

// optics of the eight single-lane fibers; lane k + 1 carries fiber k and the
// reference lane stays at zero
struct FiberOptics {
  struct Launch {
    uint64_t clock;
    std::vector<int> code;
    double phase;
    double strain;
  };
  std::vector<Launch> launches;
  std::array<std::vector<Reflector>, FIBER_MAX> fibers;
  double noise = 0.0;
  uint64_t noise_seed = 1;
  double if_offset = 0.0;  // cycles per sample above fs/6

  void launch(uint64_t clock, bool code_b, unsigned code_log2, double phase,
              double strain = 0.0) {
    launches.push_back({clock, golay_code(code_b, code_log2), phase, strain});
  }

  void place(unsigned fiber, unsigned held_delay, double lag, CplxD amplitude,
             double strain_gain = 0.0) {
    fibers[fiber].push_back({held_delay + CHIP_SAMPLES * lag, amplitude, strain_gain});
  }

  double gaussian(uint64_t clock, int lane) const {
    uint64_t first = mix(noise_seed ^ (clock << 4) ^ static_cast<uint64_t>(lane));
    uint64_t second = mix(first);
    double u = (static_cast<double>(first >> 11) + 0.5) / 9007199254740992.0;
    double v = static_cast<double>(second >> 11) / 9007199254740992.0;
    return std::sqrt(-2.0 * std::log(u)) * std::cos(2.0 * M_PI * v);
  }

  int sample(uint64_t clock, int lane) const {
    if (lane < 1 || lane > FIBER_MAX) return 0;
    double carrier = 2.0 * M_PI * static_cast<double>(clock % IF_PERIOD) / IF_PERIOD +
                     2.0 * M_PI * if_offset * static_cast<double>(clock);
    double value = 0.0;
    for (const Launch &launch : launches) {
      double length = static_cast<double>(launch.code.size() * CHIP_SAMPLES);
      double since_launch = static_cast<double>(clock) - static_cast<double>(launch.clock);
      if (since_launch < 0) continue;
      for (const Reflector &reflector : fibers[lane - 1]) {
        double since = since_launch - reflector.delay;
        if (since < 0 || since >= length) continue;
        int sign = launch.code[static_cast<size_t>(since) / CHIP_SAMPLES];
        double phase = carrier + launch.phase + reflector.strain_gain * launch.strain;
        value += sign * std::real(reflector.amplitude * std::polar(1.0, phase));
      }
    }
    if (noise > 0.0) value += noise * gaussian(clock, lane);
    long rounded = std::lround(value);
    long limit = (1L << (SAMPLE_W - 1)) - 1;
    return static_cast<int>(std::max(-limit - 1, std::min(limit, rounded)));
  }

  SampleSource source() const {
    return [this](uint64_t clock, int lane) { return sample(clock, lane); };
  }
};

Config s_config(unsigned code_log2, unsigned bins, unsigned fibers) {
  Config config = Config::reset_value(Variant::S);
  config.code_log2 = code_log2;
  config.bins = bins;
  config.round_trip = bins + 16;
  config.fiber_enable = fibers;
  config.layout_epoch = 1;
  return config;
}

// selection from the tables alone

void test_selection(std::mt19937 &generator) {
  check(Config::reset_value(Variant::S).fiber_enable == 0, "S bank resets with no fiber enabled");

  STables tables;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++)
    for (unsigned word = 0; word < S_MAX_BINS / BITMAP_WORD_BINS; word++)
      tables.write_bitmap(fiber, word, static_cast<uint32_t>(generator()));
  Config config = s_config(6, 100, 0xb5);
  Reflectors reflectors = select_reflectors(tables, config);
  bool counts = true;
  bool positions = true;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    bool enabled = (config.fiber_enable >> fiber) & 1;
    std::vector<unsigned> expected;
    for (unsigned word = 0; enabled && word * BITMAP_WORD_BINS < config.bins; word++) {
      uint32_t bits = tables.bitmap[fiber][word];
      unsigned end = std::min<unsigned>(BITMAP_WORD_BINS, config.bins - word * BITMAP_WORD_BINS);
      if (end < 32) bits &= (uint32_t{1} << end) - 1;
      while (bits) {
        expected.push_back(word * BITMAP_WORD_BINS + __builtin_ctz(bits));
        bits &= bits - 1;
      }
    }
    counts = counts && reflectors.marks[fiber] == expected.size();
    positions = positions && reflectors.bins[fiber] == expected;
  }
  check(counts, "mark counts: marked window bins of enabled fibers, 0 for the others");
  check(positions, "reflector r is the r-th marked bin of the window");
  check(!reflectors.overflow, "no overflow below 512 marks");

  // the 512 limit and the window edge
  STables many;
  for (unsigned bin = 0; bin < 600; bin++) many.mark(3, bin);
  for (unsigned bin = 0; bin < 512; bin++) many.mark(4, 2 * bin);
  for (unsigned bin = 0; bin < 700; bin++) many.mark(5, bin);
  Reflectors limited = select_reflectors(many, s_config(6, 1200, 0x08));
  check(limited.marks[3] == 512 && limited.bins[3].back() == 511 && limited.overflow,
        "marks past the 512th are dropped and set the overflow flag");
  Reflectors exact = select_reflectors(many, s_config(6, 1200, 0x10));
  check(exact.marks[4] == 512 && exact.bins[4].back() == 1022 && !exact.overflow,
        "exactly 512 marks do not overflow, and a disabled fiber's marks are not counted");
  Reflectors window = select_reflectors(many, s_config(6, 400, 0x20));
  check(window.marks[5] == 400 && !window.overflow, "marks beyond the window are ignored");
  many.mark(4, 1100);
  check(select_reflectors(many, s_config(6, 1101, 0x10)).overflow, "the 513th mark overflows");
  check(!select_reflectors(many, s_config(6, 1100, 0x10)).overflow,
        "a mark one bin past the window is ignored");

  // register images
  STables words;
  words.write_sensor(2, 7, 0xffffffff);
  check(words.sensor[2][7].first == 511 && words.sensor[2][7].second == 511 &&
            words.sensor_word(2, 7) == 0x01ff01ff,
        "sensor entry keeps bits 8:0 and 24:16");
  words.write_sensor(2, 8, 0x00120034);
  check(words.sensor[2][8].first == 0x34 && words.sensor[2][8].second == 0x12,
        "FIRST in bits 8:0, SECOND in bits 24:16");
  check(words.write_sensors(1, 256) && !words.write_sensors(1, 257) && words.sensors[1] == 256,
        "a sensor count above 256 is refused");
  words.write_sensors(0, 5);
  words.write_sensors(6, 9);
  check(words.outputs(s_config(6, 64, 0x42)) == 265, "outputs sum SENSORS of enabled fibers");
  std::printf("selection: mark counts, positions, the 512 limit and table words checked\n");
}

// one reflector per fiber, no noise, whole-chip lags

void test_single_reflector(std::mt19937 &generator) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  unsigned cases = 0;
  long sidelobes = 0;
  bool single = true;
  bool sparse_single = true;
  for (unsigned code_log2 = CODE_LOG2_MIN; code_log2 <= CODE_LOG2_MIN + 1; code_log2++) {
    for (unsigned offset = 0; offset < IF_PERIOD; offset++) {
      Config config = s_config(code_log2, 96, 0xff);
      config.bin_offset = offset;
      unsigned held_delay = 61 + offset;
      FiberOptics optics;
      std::array<unsigned, FIBER_MAX> lag{};
      for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
        lag[fiber] = 4 + 11 * fiber + offset;
        optics.place(fiber, held_delay, offset + lag[fiber],
                     std::polar(500.0 + 7000.0 * fraction(generator),
                                2.0 * M_PI * fraction(generator)));
      }
      PairControl control = make_pair(600 + offset, 6 * 500 + offset, held_delay);
      optics.launch(control.a.launch_clock, false, code_log2, 0.0);
      optics.launch(control.b.launch_clock, true, code_log2, 0.0);
      SampleSource source = optics.source();

      BitModel model(Variant::S);
      STables tables;
      for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++)
        for (unsigned word = 0; word < 4; word++) tables.write_bitmap(fiber, word, 0xffffffff);
      SensorTrace trace;
      model.sensor_frame(source, control, config, tables, &trace);
      std::array<unsigned, FIBER_MAX> nonzero{};
      for (const ReflectorSum &sum : trace.sums) {
        if (sum.sum == Cplx(0, 0)) continue;
        nonzero[sum.fiber]++;
        single = single && sum.bin == lag[sum.fiber] && sum.index == lag[sum.fiber];
      }
      for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
        single = single && nonzero[fiber] == 1 && trace.reflectors.marks[fiber] == config.bins;
        for (unsigned bin = 0; bin < config.bins; bin++)
          if (bin != lag[fiber] && trace.a.bins[fiber][bin] != Cplx(0, 0)) sidelobes++;
      }

      // every third bin marked, and the reflector's own
      STables sparse;
      for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
        for (unsigned bin = 0; bin < config.bins; bin += 3) sparse.mark(fiber, bin);
        sparse.mark(fiber, lag[fiber]);
      }
      model.sensor_frame(source, control, config, sparse, &trace);
      nonzero.fill(0);
      for (const ReflectorSum &sum : trace.sums) {
        if (sum.sum == Cplx(0, 0)) continue;
        nonzero[sum.fiber]++;
        unsigned rank = (lag[sum.fiber] + 2) / 3;
        sparse_single = sparse_single && sum.bin == lag[sum.fiber] && sum.index == rank;
      }
      for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++)
        sparse_single = sparse_single && nonzero[fiber] == 1;
      cases++;
    }
  }
  check(single, "isolated reflector gives exactly one nonzero selected bin per fiber");
  check(sparse_single, "with sparse marks the one nonzero sum carries the reflector's rank");
  check(sidelobes > 0, "A alone has sidelobes in marked bins");
  std::printf("single reflector: one nonzero sum per fiber in %u cases of 8 fibers, "
              "%ld nonzero sidelobe bins in A alone\n",
              cases, sidelobes);
}

// discrete reflectors and sensor tables

struct Array {
  Config config;
  STables tables;
  FiberOptics optics;
  PairControl control;
  std::array<std::vector<CplxD>, FIBER_MAX> amplitude;  // by reflector
};

// reflectors at whole-chip lags, marked exactly, equal launch phases
void build_array(Array &array, std::mt19937 &generator, unsigned count, double scale) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  std::uniform_int_distribution<unsigned> spacing(1, 4);
  unsigned held_delay = 64;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    unsigned lag = 2 + fiber;
    for (unsigned reflector = 0; reflector < count && lag < array.config.bins; reflector++) {
      CplxD amplitude =
          std::polar(scale * (0.3 + 0.7 * fraction(generator)), 2.0 * M_PI * fraction(generator));
      array.optics.place(fiber, held_delay, lag, amplitude);
      array.tables.mark(fiber, lag);
      array.amplitude[fiber].push_back(amplitude);
      lag += spacing(generator);
    }
  }
  array.control = make_pair(1200, 6 * 1000, held_delay);
  array.control.layout_epoch = array.config.layout_epoch;
  array.optics.launch(array.control.a.launch_clock, false, array.config.code_log2, 0.7);
  array.optics.launch(array.control.b.launch_clock, true, array.config.code_log2, 0.7);
}

void test_sensors(std::mt19937 &generator) {
  Array array;
  array.config = s_config(CODE_LOG2_MIN, 200, 0xf7);
  build_array(array, generator, 41, 300.0);
  STables &tables = array.tables;
  std::uniform_int_distribution<unsigned> any(0, 40);

  // fiber 0: reference, reversed, equal, invalid and random entries
  unsigned sensor = 0;
  for (unsigned other = 1; other <= 40; other++) tables.set_sensor(0, sensor++, 0, other);
  for (unsigned other = 1; other <= 40; other++) tables.set_sensor(0, sensor++, other, 0);
  const unsigned equal = sensor;
  tables.set_sensor(0, sensor++, 5, 5);
  const unsigned invalid_first = sensor;
  tables.set_sensor(0, sensor++, 41, 0);
  tables.set_sensor(0, sensor++, 0, 41);
  tables.set_sensor(0, sensor++, 511, 511);
  tables.set_sensor(0, sensor++, 40, 40);
  while (sensor < 120) tables.set_sensor(0, sensor++, any(generator), any(generator));
  tables.write_sensors(0, sensor);
  // fiber 1 enabled without sensors, fiber 2 full, fiber 3 disabled
  tables.write_sensors(1, 0);
  std::uniform_int_distribution<unsigned> wide(0, 45);
  for (unsigned index = 0; index < SENSOR_MAX; index++)
    tables.set_sensor(2, index, wide(generator), wide(generator));
  tables.write_sensors(2, 256);
  for (unsigned index = 0; index < 10; index++) tables.set_sensor(3, index, 0, index);
  tables.write_sensors(3, 10);
  for (unsigned fiber = 4; fiber < FIBER_MAX; fiber++) {
    unsigned count = 1 + 37 * (fiber - 4);
    for (unsigned index = 0; index < count; index++)
      tables.set_sensor(fiber, index, any(generator), any(generator));
    tables.write_sensors(fiber, count);
  }

  BitModel model(Variant::S);
  DoubleModel reference(Variant::S);
  SampleSource source = array.optics.source();
  SensorTrace trace;
  Frame frame = model.sensor_frame(source, array.control, array.config, tables, &trace);
  SensorReference exact = reference.sensors(source, array.control, array.config, tables);
  const std::vector<SensorOut> &walk = trace.sensors;

  // order and count
  unsigned expected_outputs = 120 + 0 + 256 + 1 + 38 + 75 + 112;
  check(frame.header.outputs == expected_outputs && frame.body.size() == expected_outputs &&
            tables.outputs(array.config) == expected_outputs,
        "output count is the sum of SENSORS over enabled fibers");
  bool order = walk.size() == expected_outputs;
  for (size_t index = 1; order && index < walk.size(); index++) {
    const SensorOut &out = walk[index];
    const SensorOut &before = walk[index - 1];
    order = out.fiber != 1 && out.fiber != 3 &&
            (out.fiber == before.fiber ? out.sensor == before.sensor + 1
                                       : out.fiber > before.fiber && out.sensor == 0);
  }
  check(order && walk[0].index() == 0 && walk.back().index() == 7 * 256 + 111,
        "walk runs fibers ascending and sensors in table order");
  check((frame.header.flags & FLAG_INIT) && !(frame.header.flags & FLAG_REFLECTOR_OVERFLOW),
        "first frame initializes, no overflow");

  // invalid entries
  bool invalid = true;
  unsigned invalid_count = 0;
  for (size_t index = 0; index < walk.size(); index++) {
    const SensorOut &out = walk[index];
    bool expected = out.first >= trace.reflectors.marks[out.fiber] ||
                    out.second >= trace.reflectors.marks[out.fiber];
    invalid = invalid && out.invalid == expected;
    if (!expected) continue;
    invalid_count++;
    invalid = invalid && frame.body[index] == 0x01000000 && out.out.phase == 0 &&
              out.out.magnitude == 0 && out.out.fade;
  }
  check(invalid && walk[invalid_first].invalid && walk[invalid_first + 1].invalid &&
            walk[invalid_first + 2].invalid && !walk[invalid_first + 3].invalid,
        "indices not below the mark count give 0x0100_0000");
  check(invalid_count > 10, "the random entries hold invalid indices");

  // phases against the optics
  double square = 0.0;
  double worst = 0.0;
  double double_square = 0.0;
  unsigned used = 0;
  for (size_t index = 0; index < walk.size(); index++) {
    const SensorOut &out = walk[index];
    if (out.invalid) continue;
    const std::vector<CplxD> &amplitude = array.amplitude[out.fiber];
    double expected = std::arg(std::conj(amplitude[out.first]) * amplitude[out.second]);
    double error = std::remainder(phase_radians(out.out.phase) - expected, 2.0 * M_PI);
    square += error * error;
    worst = std::max(worst, std::fabs(error));
    double double_error = std::remainder(exact.sensors[index].out.phase - expected, 2.0 * M_PI);
    double_square += double_error * double_error;
    used++;
  }
  double rms = std::sqrt(square / used);
  double double_rms = std::sqrt(double_square / used);
  check(rms < 2e-3 && worst < 8e-3, "bit-true sensor phases follow the reflector phases");

  // double sums against a direct correlation of the port samples, mixed
  // with exp(-j 2 pi clock / 6) under the dump kernel
  static const double kernel[CHIP_SAMPLES] = {1, 3, 4, 4, 4, 4, 3, 1};
  auto dump = [&](const ShotControl &shot, unsigned fiber, unsigned chip) {
    CplxD value = 0.0;
    for (unsigned t = 0; t < CHIP_SAMPLES; t++) {
      uint64_t clock = shot.launch_clock + shot.held_delay + CHIP_SAMPLES * chip + t;
      value += kernel[t] * 2.0 * std::polar(1.0, -2.0 * M_PI * (clock % IF_PERIOD) / IF_PERIOD) *
               static_cast<double>(source(clock, static_cast<int>(fiber) + 1));
    }
    return value / 8.0;
  };
  std::vector<int> code_a = golay_code(false, array.config.code_log2);
  std::vector<int> code_b = golay_code(true, array.config.code_log2);
  double direct_worst = 0.0;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    for (unsigned index = 0; index < trace.reflectors.marks[fiber]; index++) {
      unsigned lag = array.config.bin_offset + trace.reflectors.bins[fiber][index];
      CplxD sum_a = 0.0;
      CplxD sum_b = 0.0;
      for (size_t chip = 0; chip < code_a.size(); chip++) {
        sum_a += static_cast<double>(code_a[chip]) *
                 dump(array.control.a, fiber, lag + static_cast<unsigned>(chip));
        sum_b += static_cast<double>(code_b[chip]) *
                 dump(array.control.b, fiber, lag + static_cast<unsigned>(chip));
      }
      CplxD direct = sum_a + sum_b;
      direct_worst =
          std::max(direct_worst, std::abs(direct - exact.sums[fiber][index]) / std::abs(direct));
    }
  }
  check(direct_worst < 1e-9, "double reflector sums equal a direct correlation");

  // reversed order and equal indices
  bool reversed = true;
  unsigned reversed_exact = 0;
  for (unsigned other = 0; other < 40; other++) {
    const PhaseOut &forward = walk[other].out;
    const PhaseOut &backward = walk[40 + other].out;
    int sum = phase_difference(forward.phase, (0u - backward.phase) & ((1u << PHASE_W) - 1));
    reversed = reversed && std::abs(sum) <= 1 && forward.magnitude == backward.magnitude;
    if (sum == 0) reversed_exact++;
  }
  check(reversed, "reversed order negates the phase within 1 LSB, same magnitude");
  check(std::abs(phase_difference(walk[equal].out.phase, 0)) <= 1,
        "FIRST equal to SECOND gives phase 0 within 1 LSB");

  // magnitude from the sums
  std::vector<Cplx> sums(FIBER_MAX * REFLECTOR_MAX);
  for (const ReflectorSum &sum : trace.sums) sums[sum.fiber * REFLECTOR_MAX + sum.index] = sum.sum;
  bool magnitude = true;
  std::vector<unsigned> magnitudes;
  for (const SensorOut &out : walk) {
    if (out.invalid) continue;
    CplxD first(sums[out.fiber * REFLECTOR_MAX + out.first].real(),
                sums[out.fiber * REFLECTOR_MAX + out.first].imag());
    CplxD second(sums[out.fiber * REFLECTOR_MAX + out.second].real(),
                 sums[out.fiber * REFLECTOR_MAX + out.second].imag());
    double expected = 1.6467603 * std::abs(std::conj(first) * second) / std::ldexp(1.0, 26);
    magnitude = magnitude && std::fabs(out.out.magnitude - expected) <= 1.0 + 2e-3 * expected;
    magnitudes.push_back(out.out.magnitude);
  }
  check(magnitude, "magnitude is 1.647 |conj(x1) x2| / 2^26");
  check(*std::min_element(magnitudes.begin(), magnitudes.end()) > 16,
        "sensor magnitudes well inside the 16-bit range");
  check(*std::max_element(magnitudes.begin(), magnitudes.end()) < 65535,
        "sensor magnitudes well inside the 16-bit range");

  // fade level between the magnitudes of the frame
  std::sort(magnitudes.begin(), magnitudes.end());
  Config faded = array.config;
  faded.fade = magnitudes[magnitudes.size() / 2];
  faded.layout_epoch = 2;
  BitModel fade_model(Variant::S);
  SensorTrace fade_trace;
  Frame fade_frame = fade_model.sensor_frame(source, array.control, faded, tables, &fade_trace);
  bool fade = true;
  unsigned flagged = 0;
  for (size_t index = 0; index < fade_trace.sensors.size(); index++) {
    const SensorOut &out = fade_trace.sensors[index];
    bool expected = out.invalid || out.out.magnitude < faded.fade;
    fade = fade && out.out.fade == expected && ((fade_frame.body[index] >> 24) & 1) == expected;
    if (!out.invalid && expected) flagged++;
    if (!out.invalid)
      fade = fade && fade_frame.body[index] == body_word(0, expected, out.out.magnitude);
  }
  check(fade && flagged > 0 && flagged < used, "fade flag below FADE, body word of an init frame");

  std::printf("sensors: %zu outputs, %u invalid, %.3f mrad rms and %.3f mrad worst against the "
              "reflector phases over %u (double model %.3f mrad rms), %u of 40 "
              "reversed sensors exactly negated\n",
              walk.size(), invalid_count, rms * 1e3, worst * 1e3, used, double_rms * 1e3,
              reversed_exact);
}

// header-only frame and the full table

void test_frame_sizes(std::mt19937 &generator) {
  Array array;
  array.config = s_config(CODE_LOG2_MIN, 160, 0x06);
  build_array(array, generator, 30, 300.0);
  array.control.pair = 77;
  array.control.b.pps_failed = true;
  SampleSource source = array.optics.source();
  BitModel model(Variant::S);
  SensorTrace trace;
  Frame empty = model.sensor_frame(source, array.control, array.config, array.tables, &trace);
  std::vector<uint64_t> beats = empty.beats();
  bool padding = beats.size() == 32;
  for (size_t index = HEADER_BEATS; index < beats.size(); index++)
    padding = padding && beats[index] == 0;
  check(empty.body.empty() && empty.header.outputs == 0 && padding,
        "a pair without sensors gives its header alone, padded to 256 bytes");
  check(empty.header.pair == 77 && (empty.header.flags & FLAG_LOST_LOCK) &&
            (empty.header.flags & FLAG_INIT) && trace.sums.size() > 0,
        "header of the empty frame");

  std::uniform_int_distribution<unsigned> any(0, 29);
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    for (unsigned index = 0; index < SENSOR_MAX; index++)
      array.tables.set_sensor(fiber, index, any(generator), any(generator));
    array.tables.write_sensors(fiber, SENSOR_MAX);
  }
  array.config.fiber_enable = 0xff;
  array.config.layout_epoch = 2;
  array.control.layout_epoch = 2;
  Frame full = model.sensor_frame(source, array.control, array.config, array.tables, &trace);
  bool valid = true;
  for (const SensorOut &out : trace.sensors) valid = valid && !out.invalid;
  check(full.header.outputs == 2048 && full.body.size() == 2048 && valid,
        "256 sensors on eight fibers give 2048 outputs");
  check(full.beats().size() == (32 + 8192 + 255) / 256 * 32, "2048 outputs pad to 33 bursts");
  check(trace.sensors[2047].index() == 7 * 256 + 255, "last output index is 7 * 256 + 255");

  // every bin of a 600-bin window marked on fiber 0
  Config wide = s_config(CODE_LOG2_MIN, 600, 0x01);
  wide.round_trip = 700;
  wide.layout_epoch = 3;
  array.control.layout_epoch = 3;
  STables marked;
  for (unsigned bin = 0; bin < wide.bins; bin++) marked.mark(0, bin);
  marked.set_sensor(0, 0, 2, 511);
  marked.set_sensor(0, 1, 511, 0);
  marked.write_sensors(0, 2);
  Frame overflow = model.sensor_frame(source, array.control, wide, marked, &trace);
  check((overflow.header.flags & FLAG_REFLECTOR_OVERFLOW) && trace.sums.size() == 512 &&
            trace.sums.back().bin == 511,
        "more than 512 marks set flag bit 5 and only the first 512 are summed");
  check(overflow.body.size() == 2 && !trace.sensors[0].invalid && !trace.sensors[1].invalid,
        "with 512 reflectors every 9-bit index is valid");
  check(!(full.header.flags & FLAG_REFLECTOR_OVERFLOW), "no flag bit 5 below the limit");
  std::printf("frames: header-only frame of 256 bytes, 2048 outputs in %zu beats, "
              "flag bit 5 past 512 marks\n",
              full.beats().size());
}

// pairs in sequence: unwrap by sensor index, steps of half a turn

void test_unwrap(std::mt19937 &generator) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  Config config = s_config(CODE_LOG2_MIN, 200, 0x21);
  config.layout_epoch = 4;
  FiberOptics optics;
  STables tables;
  unsigned held_delay = 64;
  for (unsigned fiber : {0u, 5u}) {
    // The strained reflectors sit more than a code length beyond the others,
    // so that a strain of half a turn negates every sample that carries them.
    for (unsigned reflector = 0; reflector < 40; reflector++) {
      unsigned lag = (reflector < 20 ? 3 + 3 * reflector : 130 + 3 * (reflector - 20)) + fiber;
      optics.place(fiber, held_delay, lag,
                   std::polar(300.0 * (0.4 + 0.6 * fraction(generator)),
                              2.0 * M_PI * fraction(generator)),
                   reflector >= 20 ? 1.0 : 0.0);
      tables.mark(fiber, lag);
    }
    unsigned sensor = 0;
    for (unsigned other = 1; other < 40; other++) tables.set_sensor(fiber, sensor++, 0, other);
    for (unsigned other = 1; other < 40; other++) tables.set_sensor(fiber, sensor++, other, 0);
    tables.set_sensor(fiber, sensor++, 10, 30);
    tables.set_sensor(fiber, sensor++, 0, 60);
    tables.write_sensors(fiber, sensor);
  }
  auto straddles = [](const SensorOut &out) { return (out.first >= 20) != (out.second >= 20); };

  BitModel increments(Variant::S);
  BitModel accumulated(Variant::S);
  Config accumulate = config;
  accumulate.accumulate = true;
  bool init = true;
  bool static_zero = true;
  bool step = true;
  bool invalid = true;
  bool relayout = true;
  for (unsigned pair = 0; pair < 10; pair++) {
    double strain = pair >= 5 ? M_PI : 0.0;
    PairControl control = make_pair(1200 + 6 * 2000 * pair, 6 * 1000, held_delay);
    control.pair = pair;
    control.layout_epoch = pair >= 8 ? 5 : 4;
    optics.launch(control.a.launch_clock, false, config.code_log2, 0.0, strain);
    optics.launch(control.b.launch_clock, true, config.code_log2, 0.0, strain);
    SampleSource source = optics.source();
    SensorTrace trace;
    Frame frame = increments.sensor_frame(source, control, config, tables, &trace);
    Frame total = accumulated.sensor_frame(source, control, accumulate, tables);
    bool first = pair == 0 || pair == 8;
    if (first) {
      bool zero = (frame.header.flags & FLAG_INIT) && (total.header.flags & FLAG_INIT);
      for (size_t index = 0; index < frame.body.size(); index++)
        zero = zero && (frame.body[index] & 0xffffff) == 0 && (total.body[index] & 0xffffff) == 0;
      (pair == 0 ? init : relayout) = zero;
    } else {
      static_zero = static_zero && !(frame.header.flags & FLAG_INIT) &&
                    (total.header.flags & FLAG_ACCUMULATE) && !(frame.header.flags & FLAG_ACCUMULATE);
    }
    for (size_t index = 0; index < trace.sensors.size(); index++) {
      const SensorOut &out = trace.sensors[index];
      if (out.invalid) {
        invalid = invalid && frame.body[index] == INVALID_SENSOR_WORD &&
                  total.body[index] == INVALID_SENSOR_WORD;
        continue;
      }
      if (first) continue;
      int64_t difference = sign_extend(frame.body[index] & 0xffffff, ACC_W);
      int64_t sum = sign_extend(total.body[index] & 0xffffff, ACC_W);
      bool across = straddles(out);
      int64_t expected_step = (pair == 5 && across) ? -(1 << (PHASE_W - 1)) : 0;
      int64_t expected_sum = (pair >= 5 && pair < 8 && across) ? -(1 << (PHASE_W - 1)) : 0;
      if (pair != 5) static_zero = static_zero && difference == 0 && sum == expected_sum;
      else step = step && difference == expected_step && sum == expected_sum;
    }
  }
  check(init, "first frame initializes every sensor, words [23:0] zero");
  check(static_zero, "a static scene gives zero increments and holds the accumulators");
  check(step, "half a turn between two reflectors reads exactly -8192 and accumulates");
  check(invalid, "invalid sensors give 0x0100_0000 in both modes and every frame");
  check(relayout, "a layout epoch change initializes again");
  std::printf("unwrap: steps of half a turn exact over 10 pairs of 2 fibers, re-initialized "
              "by a layout change\n");

  // slow strain with noise against the double model, unwrapped by hand
  FiberOptics noisy = optics;
  noisy.launches.clear();
  noisy.noise = 3.0;
  noisy.noise_seed = generator();
  BitModel tracker(Variant::S);
  DoubleModel reference(Variant::S);
  std::vector<double> start;
  std::vector<double> previous;
  std::vector<double> unwrapped;
  double square = 0.0;
  double strain_square = 0.0;
  unsigned used = 0;
  for (unsigned pair = 0; pair < 14; pair++) {
    double strain = 1.5 * std::sin(2.0 * M_PI * pair / 7.0);
    PairControl control = make_pair(1200 + 6 * 2000 * pair, 6 * 1000, held_delay);
    control.pair = pair;
    control.layout_epoch = 9;
    noisy.launch(control.a.launch_clock, false, config.code_log2, 0.0, strain);
    noisy.launch(control.b.launch_clock, true, config.code_log2, 0.0, strain);
    SampleSource source = noisy.source();
    SensorTrace trace;
    Frame frame = tracker.sensor_frame(source, control, accumulate, tables, &trace);
    SensorReference exact = reference.sensors(source, control, accumulate, tables);
    if (pair == 0) {
      for (const SensorDouble &out : exact.sensors) start.push_back(out.out.phase);
      previous = start;
      unwrapped.assign(start.size(), 0.0);
    }
    for (size_t index = 0; index < trace.sensors.size(); index++) {
      const SensorOut &out = trace.sensors[index];
      if (out.invalid) continue;
      double phase = exact.sensors[index].out.phase;
      unwrapped[index] += std::remainder(phase - previous[index], 2.0 * M_PI);
      previous[index] = phase;
      double measured = sign_extend(frame.body[index] & 0xffffff, ACC_W) * PHASE_LSB;
      double error = measured - unwrapped[index];
      square += error * error;
      double sign = out.first >= 20 ? -1.0 : 1.0;
      double injected = straddles(out) ? sign * strain : 0.0;
      strain_square += (measured - injected) * (measured - injected);
      used++;
    }
  }
  double rms = std::sqrt(square / used);
  double strain_rms = std::sqrt(strain_square / used);
  check(rms < 2e-3, "accumulated phase within 2 mrad rms of the double model");
  std::printf("unwrap: 1.5 rad strain over %u outputs, %.3f mrad rms against the double model, "
              "%.3f mrad rms against the injected strain\n",
              used, rms * 1e3, strain_rms * 1e3);
}

// bit-true against double over random scenes

bool test_accuracy(std::mt19937 &generator, int trial, Selection selection,
                   AccuracyTally &checked, AccuracyTally &reported) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  std::normal_distribution<double> normal(0.0, 1.0);
  unsigned code_log2 = trial % 2 ? CODE_LOG2_MAX : CODE_LOG2_MIN;
  Config config = s_config(code_log2, 300, 0xff);
  config.bin_offset = 3 * trial;
  config.round_trip = 1024;
  FiberOptics optics;
  optics.noise = 4.0;
  optics.noise_seed = generator();
  optics.if_offset = (2.0 * fraction(generator) - 1.0) * 100e3 / 480e6;
  unsigned held_delay = 60 + trial;
  bool between = trial >= 4;
  STables tables;
  std::array<unsigned, FIBER_MAX> count{};
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    unsigned bin = 1 + fiber % 3;
    while (bin + 1 < config.bins) {
      double offset = between ? fraction(generator) : 0.0;
      optics.place(fiber, held_delay, config.bin_offset + bin + offset,
                   CplxD(normal(generator), normal(generator)) * 80.0);
      tables.mark(fiber, offset > 0.5 ? bin + 1 : bin);
      count[fiber]++;
      bin += 2 + generator() % 6;
    }
    // an empty bin marked as well
    tables.mark(fiber, 0);
  }
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    unsigned marks = count[fiber] + 1;
    unsigned sensor = 0;
    for (unsigned index = 0; index + 1 < marks && sensor < SENSOR_MAX; index++)
      tables.set_sensor(fiber, sensor++, index, index + 1);
    for (unsigned index = 2; index < marks && sensor < SENSOR_MAX; index++)
      tables.set_sensor(fiber, sensor++, 1, index);
    while (sensor < SENSOR_MAX)
      tables.set_sensor(fiber, sensor++, generator() % marks, generator() % marks);
    tables.write_sensors(fiber, SENSOR_MAX - 40 * (fiber % 3));
  }

  PairControl control = make_pair(900 + trial, 6 * 1000 + 7 * trial, held_delay);
  control.layout_epoch = config.layout_epoch;
  double phase_a = 2.0 * M_PI * fraction(generator);
  double phase_b = 2.0 * M_PI * fraction(generator);
  set_held_values(control, optics.if_offset, phase_a, phase_b);
  optics.launch(control.a.launch_clock, false, code_log2, phase_a);
  optics.launch(control.b.launch_clock, true, code_log2, phase_b);
  SampleSource source = optics.source();

  BitModel model(Variant::S);
  DoubleModel reference(Variant::S);
  SensorTrace trace;
  Frame frame = model.sensor_frame(source, control, config, tables, &trace);
  SensorReference exact = reference.sensors(source, control, config, tables);
  Selection other = selection == Selection::BINS ? Selection::OUTPUTS : Selection::BINS;
  Accuracy accuracy = sensor_accuracy(trace.sensors, exact, selection);
  Accuracy second = sensor_accuracy(trace.sensors, exact, other);
  checked.add(accuracy);
  reported.add(second);
  check(frame.body.size() == accuracy.total && accuracy.total == tables.outputs(config),
        "every sensor measured");
  check(accuracy.used > accuracy.total / 2,
        selection == Selection::BINS
            ? "most sensors above a tenth of the fiber mean"
            : "most sensors above a tenth of the fiber's mean sensor magnitude");
  bool within = accuracy.rms_rad < 2e-3;
  check(within, "bit-true sensor phase within 2 mrad rms of the double model");
  std::printf("accuracy: %3u chips, offset %+6.1f kHz, reflectors %s: %.3f mrad rms, %.3f mrad "
              "max over %u of %u sensors by %s (by %s %.3f mrad rms over %u)\n",
              config.code_length(), optics.if_offset * 480e3,
              between ? "between chips" : "on chips   ", accuracy.rms_rad * 1e3,
              accuracy.max_rad * 1e3, accuracy.used, accuracy.total, selection_name(selection),
              selection_name(other), second.rms_rad * 1e3, second.used);
  return within;
}

}  // namespace

int sensor_tests(unsigned seed, const std::string &part, Selection selection) {
  std::mt19937 generator(seed);
  if (part == "s_core") {
    test_selection(generator);
    test_single_reflector(generator);
    test_sensors(generator);
    test_frame_sizes(generator);
    test_unwrap(generator);
  } else if (part == "s_accuracy") {
    AccuracyTally checked;
    AccuracyTally reported;
    unsigned passed = 0;
    const int scenes = 8;
    for (int trial = 0; trial < scenes; trial++)
      if (test_accuracy(generator, trial, selection, checked, reported)) passed++;
    Selection other = selection == Selection::BINS ? Selection::OUTPUTS : Selection::BINS;
    std::printf("S accuracy by %s: %u of %d scenes under 2 mrad rms, worst scene %.3f mrad rms, "
                "all scenes %.3f mrad rms (checked)\n",
                selection_name(selection), passed, scenes, checked.largest() * 1e3,
                checked.rms() * 1e3);
    std::printf("S accuracy by %s: worst scene %.3f mrad rms, all scenes %.3f mrad rms\n",
                selection_name(other), reported.largest() * 1e3, reported.rms() * 1e3);
  } else {
    std::printf("FAIL: unknown part %s\n", part.c_str());
    return 1;
  }
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
