#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>

#include "../mth_model.h"
#include "../mth_model_scene.h"
#include "../mth_model_stage.h"

using namespace mth;

namespace {

using Lanes = std::vector<std::vector<CplxD>>;

// fraction bits of the rotator and width of the normalization ahead of
// the multipliers in pair and phase, as on their unit pages
constexpr int ROTATOR_FRACTION = 4;
constexpr int NORM_BITS = 14;

int failures = 0;
unsigned prototype_mismatches = 0;
std::vector<std::string> pending;

// failures are printed after the table row they belong to
void check(bool condition, const std::string &what) {
  if (!condition) {
    failures++;
    pending.push_back("FAIL: " + what);
  }
}

void flush_failures() {
  for (const std::string &line : pending) std::printf("%s\n", line.c_str());
  pending.clear();
}

// a scene of the model's accuracy test, its samples kept once computed
struct Scene : AccuracyScene {
  std::unordered_map<uint64_t, int> cache;
  SampleSource source;
};

void draw_scene(std::mt19937 &generator, int trial, Scene &scene) {
  draw_accuracy_scene(generator, trial, scene);
  Scene *self = &scene;
  scene.source = [self](uint64_t clock, int lane) {
    uint64_t key = clock * 16 + static_cast<uint64_t>(lane);
    auto found = self->cache.find(key);
    if (found != self->cache.end()) return found->second;
    int value = self->optics.sample(clock, lane);
    self->cache[key] = value;
    return value;
  };
}

// rounding helpers for values that arrive with fraction bits

int64_t round_away(double value) {
  double magnitude = std::floor(std::fabs(value) + 0.5);
  return static_cast<int64_t>(value < 0 ? -magnitude : magnitude);
}

Cplx whole(CplxD value) { return Cplx(round_away(value.real()), round_away(value.imag())); }

// A value with fraction bits into a unit that first normalizes to 14 bits
// is rounded on that grid here, so the unit's own normalization then
// rounds nothing and the result is what the unit gives for a wider input.
Cplx on_norm_grid(CplxD value) {
  uint64_t re = static_cast<uint64_t>(std::floor(std::fabs(value.real())));
  uint64_t im = static_cast<uint64_t>(std::floor(std::fabs(value.imag())));
  int shift = std::max(0, bit_count(re | im) - NORM_BITS);
  double step = std::ldexp(1.0, shift);
  return Cplx(round_away(value.real() / step) * (int64_t{1} << shift),
              round_away(value.imag() / step) * (int64_t{1} << shift));
}

// chain of the model's own stage functions, each stage bit-true or double

// A column of the table names the stages made exact. The pair stage can
// also be replaced by a prototype of other arithmetic.
enum PairRule { PAIR_MODEL, PAIR_A_STORE_ONLY, PAIR_B_UNROUNDED, PAIR_MANTISSA_11,
                PAIR_MANTISSA_12 };

struct Column {
  const char *name;
  unsigned mask;
  PairRule pair;
};

constexpr unsigned EVERY_STAGE = (1u << STAGE_UNWRAP) - 1;

const std::vector<Column> budget_columns = {
    {"bit-true", 0, PAIR_MODEL},
    {"ddc", 1u << STAGE_DDC, PAIR_MODEL},
    {"derot", 1u << STAGE_DEROT, PAIR_MODEL},
    {"golay", 1u << STAGE_GOLAY, PAIR_MODEL},
    {"pair", 1u << STAGE_PAIR, PAIR_MODEL},
    {"phase", 1u << STAGE_PHASE, PAIR_MODEL},
    {"exact", EVERY_STAGE, PAIR_MODEL},
};

const std::vector<Column> pair_columns = {
    {"pair only", EVERY_STAGE & ~(1u << STAGE_PAIR), PAIR_MODEL},
    {"A store only", EVERY_STAGE & ~(1u << STAGE_PAIR), PAIR_A_STORE_ONLY},
    {"B unrounded", EVERY_STAGE & ~(1u << STAGE_PAIR), PAIR_B_UNROUNDED},
    {"11-bit store", EVERY_STAGE & ~(1u << STAGE_PAIR), PAIR_MANTISSA_11},
    {"12-bit store", EVERY_STAGE & ~(1u << STAGE_PAIR), PAIR_MANTISSA_12},
};

const std::vector<Column> pair_chain_columns = {
    {"bit-true", 0, PAIR_MODEL},
    {"B unrounded", 0, PAIR_B_UNROUNDED},
    {"11-bit store", 0, PAIR_MANTISSA_11},
    {"12-bit store", 0, PAIR_MANTISSA_12},
    {"ddc, derot", (1u << STAGE_DDC) | (1u << STAGE_DEROT), PAIR_MODEL},
};

// Prototype of the pair quantizer with mantissas of the given width. At 10
// bits it follows the pair page step by step; with rotate_only the rotated
// B is handed to the sum unrounded.
CplxD quantize_prototype(Cplx value, int phasor_re, int phasor_im, int mantissa_bits,
                         bool rotate_only) {
  int shift = 0;
  Cplx n = normalize(value, &shift);
  Cplx product(n.real() * phasor_re - n.imag() * phasor_im,
               n.real() * phasor_im + n.imag() * phasor_re);
  if (rotate_only)
    return CplxD(std::ldexp(static_cast<double>(product.real()), shift - NORM_BITS),
                 std::ldexp(static_cast<double>(product.imag()), shift - NORM_BITS));
  uint64_t re = static_cast<uint64_t>(std::llabs(product.real()));
  uint64_t im = static_cast<uint64_t>(std::llabs(product.imag()));
  int k = std::max(NORM_BITS - shift, bit_count(re | im) - (mantissa_bits - 1));
  int exponent = k + shift - NORM_BITS;
  if (exponent > 15) {
    exponent = 15;
    k = 2 * NORM_BITS + 1 - shift;
  }
  int64_t limit = (int64_t{1} << (mantissa_bits - 1)) - 1;
  auto mantissa = [&](int64_t component) {
    return std::max(-limit, std::min(limit, shift_round_half_away(component, k)));
  };
  return CplxD(std::ldexp(static_cast<double>(mantissa(product.real())), exponent),
               std::ldexp(static_cast<double>(mantissa(product.imag())), exponent));
}

bool is_exact(unsigned mask, Stage stage) { return (mask >> stage) & 1; }

// bins of one shot; fractional is set when they carry fraction bits
Lanes shot_bins(const Scene &scene, const ShotControl &shot, unsigned mask, bool &fractional) {
  const Config &config = scene.config;
  int lanes = sense_lanes(Variant::D);
  unsigned count = shot_chips(config);
  Lanes bins(lanes);
  fractional = false;
  for (int lane = 0; lane < lanes; lane++) {
    std::vector<CplxD> derot(count);
    if (is_exact(mask, STAGE_DDC)) {
      std::vector<CplxD> chips = ddc_chips_double(scene.source, lane + 1, shot.launch_clock,
                                                  shot.held_delay, count);
      if (is_exact(mask, STAGE_DEROT)) {
        derot = derotate_double(chips, shot.held_freq);
      } else {
        // the rotator takes the chip with its own fraction bits filled
        for (unsigned chip = 0; chip < count; chip++) {
          Cplx scaled = whole(chips[chip] * static_cast<double>(1 << ROTATOR_FRACTION));
          Cplx out = rotate(scaled, derot_angle(chip, shot.held_freq), nullptr, ROTATOR_FRACTION);
          derot[chip] = CplxD(out.real(), out.imag());
        }
      }
    } else {
      std::vector<Cplx> chips =
          ddc_chips(scene.source, lane + 1, shot.launch_clock, shot.held_delay, count);
      if (is_exact(mask, STAGE_DEROT)) {
        std::vector<CplxD> real_chips(count);
        for (unsigned chip = 0; chip < count; chip++)
          real_chips[chip] = CplxD(chips[chip].real(), chips[chip].imag());
        derot = derotate_double(real_chips, shot.held_freq);
      } else {
        std::vector<Cplx> rotated = derotate(chips, shot.held_freq);
        for (unsigned chip = 0; chip < count; chip++)
          derot[chip] = CplxD(rotated[chip].real(), rotated[chip].imag());
      }
    }
    bool real_input = is_exact(mask, STAGE_DEROT);
    fractional = fractional || real_input;

    // the lattice is exact, in integers when its input is whole
    std::vector<CplxD> corr_a;
    std::vector<CplxD> corr_b;
    if (real_input || is_exact(mask, STAGE_GOLAY)) {
      golay_lattice(derot, config.code_log2, corr_a, corr_b);
    } else {
      std::vector<Cplx> input(count);
      for (unsigned chip = 0; chip < count; chip++) input[chip] = whole(derot[chip]);
      std::vector<Cplx> whole_a;
      std::vector<Cplx> whole_b;
      golay_lattice(input, config.code_log2, whole_a, whole_b);
      corr_a.resize(count);
      corr_b.resize(count);
      for (unsigned chip = 0; chip < count; chip++) {
        corr_a[chip] = CplxD(whole_a[chip].real(), whole_a[chip].imag());
        corr_b[chip] = CplxD(whole_b[chip].real(), whole_b[chip].imag());
      }
    }
    const std::vector<CplxD> &own = shot.code_b ? corr_b : corr_a;
    bins[lane].assign(own.begin() + config.bin_offset,
                      own.begin() + config.bin_offset + config.bins);
  }
  return bins;
}

Lanes pair_sums(const Scene &scene, const Lanes &a, const Lanes &b, unsigned mask,
                PairRule rule, bool fractional) {
  const PairControl &control = scene.control;
  Lanes sums(a.size(), std::vector<CplxD>(scene.config.bins));
  for (size_t lane = 0; lane < a.size(); lane++) {
    for (unsigned bin = 0; bin < scene.config.bins; bin++) {
      if (is_exact(mask, STAGE_PAIR)) {
        sums[lane][bin] =
            pair_add_double(a[lane][bin], b[lane][bin], control.phasor_re, control.phasor_im);
        continue;
      }
      Cplx first = fractional ? on_norm_grid(a[lane][bin]) : whole(a[lane][bin]);
      Cplx second = fractional ? on_norm_grid(b[lane][bin]) : whole(b[lane][bin]);
      const int unit = 1 << PHASOR_FRAC;
      switch (rule) {
        case PAIR_A_STORE_ONLY:
          sums[lane][bin] = quantize_prototype(first, unit, 0, MANT_W, false) +
                            pair_add_double(0.0, b[lane][bin], control.phasor_re,
                                            control.phasor_im);
          continue;
        case PAIR_B_UNROUNDED:
          sums[lane][bin] =
              quantize_prototype(first, unit, 0, MANT_W, false) +
              quantize_prototype(second, control.phasor_re, control.phasor_im, MANT_W, true);
          continue;
        case PAIR_MANTISSA_11:
        case PAIR_MANTISSA_12: {
          int bits = rule == PAIR_MANTISSA_11 ? 11 : 12;
          sums[lane][bin] =
              quantize_prototype(first, unit, 0, bits, false) +
              quantize_prototype(second, control.phasor_re, control.phasor_im, bits, false);
          continue;
        }
        default: break;
      }
      Cplx sum = pair_add(first, second, control.phasor_re, control.phasor_im);
      sums[lane][bin] = CplxD(sum.real(), sum.imag());
      CplxD prototype =
          quantize_prototype(first, unit, 0, MANT_W, false) +
          quantize_prototype(second, control.phasor_re, control.phasor_im, MANT_W, false);
      if (prototype != sums[lane][bin]) prototype_mismatches++;
    }
  }
  return sums;
}

// phases in radians, D output order
std::vector<double> phases(const Scene &scene, const Lanes &sums, unsigned mask,
                           bool fractional) {
  const Config &config = scene.config;
  std::vector<double> out;
  int per_fiber = lanes_per_fiber(Variant::D);
  for (unsigned bin = 0; bin + config.gauge < config.bins; bin++) {
    for (int fiber = 0; fiber < fiber_count(Variant::D); fiber++) {
      if (!((config.fiber_enable >> fiber) & 1)) continue;
      if (is_exact(mask, STAGE_PHASE)) {
        CplxD product = 0.0;
        for (int pol = 0; pol < per_fiber; pol++) {
          int lane = fiber * per_fiber + pol;
          product += std::conj(sums[lane][bin]) * sums[lane][bin + config.gauge];
        }
        out.push_back(std::arg(product));
        continue;
      }
      std::vector<Cplx> first;
      std::vector<Cplx> second;
      for (int pol = 0; pol < per_fiber; pol++) {
        int lane = fiber * per_fiber + pol;
        const CplxD &x = sums[lane][bin];
        const CplxD &y = sums[lane][bin + config.gauge];
        first.push_back(fractional ? on_norm_grid(x) : whole(x));
        second.push_back(fractional ? on_norm_grid(y) : whole(y));
      }
      PhaseOut result = phase_vector(first, second, config.fade);
      out.push_back(static_cast<double>(sign_extend(result.phase, PHASE_W)) * 2.0 * M_PI /
                    (1 << PHASE_W));
    }
  }
  return out;
}

// the selection that 2 mrad is checked on, and the other one, reported
Selection selection = Selection::BINS;
Selection other_selection = Selection::OUTPUTS;

struct Prepared {
  std::unique_ptr<Scene> scene;
  Lanes sums;
  std::vector<DoubleOut> reference;
  std::vector<std::vector<double>> amplitudes;
  std::vector<bool> selected;
  std::vector<bool> other;
  std::string label;
};

struct Run {
  Accuracy error;
  Accuracy other;
  Accuracy bins;
  std::vector<double> measured;
};

// phase error of the pair sums themselves, over bins above a tenth of
// their fiber's mean amplitude; no gauge product amplifies it
Accuracy bin_error(const Scene &scene, const Lanes &sums, const Lanes &reference,
                   const std::vector<std::vector<double>> &amplitudes) {
  const Config &config = scene.config;
  int per_fiber = lanes_per_fiber(Variant::D);
  Accuracy error;
  double square = 0.0;
  for (int fiber = 0; fiber < fiber_count(Variant::D); fiber++) {
    double mean = 0.0;
    for (unsigned bin = 0; bin < config.bins; bin++) mean += amplitudes[fiber][bin];
    mean /= config.bins;
    for (int pol = 0; pol < per_fiber; pol++) {
      int lane = fiber * per_fiber + pol;
      for (unsigned bin = 0; bin < config.bins; bin++) {
        if (amplitudes[fiber][bin] <= 0.1 * mean) continue;
        // a polarization near zero is weighted by its share of the bin
        double weight = std::abs(reference[lane][bin]) / amplitudes[fiber][bin];
        double difference = std::arg(sums[lane][bin] / reference[lane][bin]) * weight;
        square += difference * difference;
        error.max_rad = std::max(error.max_rad, std::fabs(difference));
        error.used++;
      }
    }
  }
  if (error.used) error.rms_rad = std::sqrt(square / error.used);
  return error;
}

Run run_chain(const Prepared &prepared, const Column &column) {
  const Scene &scene = *prepared.scene;
  unsigned mask = column.mask;
  bool fractional_a = false;
  bool fractional_b = false;
  Lanes a = shot_bins(scene, scene.control.a, mask, fractional_a);
  Lanes b = shot_bins(scene, scene.control.b, mask, fractional_b);
  bool fractional = fractional_a || fractional_b;
  Lanes sums = pair_sums(scene, a, b, mask, column.pair, fractional);
  fractional = fractional || is_exact(mask, STAGE_PAIR) || column.pair == PAIR_A_STORE_ONLY ||
               column.pair == PAIR_B_UNROUNDED;
  Run run;
  run.bins = bin_error(scene, sums, prepared.sums, prepared.amplitudes);
  run.measured = phases(scene, sums, mask, fractional);
  run.error = phase_accuracy(run.measured, prepared.reference, prepared.selected);
  run.other = phase_accuracy(run.measured, prepared.reference, prepared.other);
  return run;
}

// Error of the bit-true chain by conditioning of the gauge product, the
// magnitude of the X plus Y product over the sum of the products' magnitudes,
// under both selections
void conditioning(const std::vector<Prepared> &scenes) {
  const double edges[] = {0.5, 0.2, 0.05, 0.0};
  const int groups = 4;
  std::vector<std::vector<double>> square(2, std::vector<double>(groups, 0.0));
  std::vector<std::vector<unsigned>> used(2, std::vector<unsigned>(groups, 0));
  std::vector<std::vector<double>> worst(2, std::vector<double>(groups, 0.0));
  int per_fiber = lanes_per_fiber(Variant::D);
  for (const Prepared &prepared : scenes) {
    const Config &config = prepared.scene->config;
    Run run = run_chain(prepared, budget_columns[0]);
    size_t index = 0;
    for (unsigned bin = 0; bin + config.gauge < config.bins; bin++) {
      for (int fiber = 0; fiber < fiber_count(Variant::D); fiber++) {
        if (!((config.fiber_enable >> fiber) & 1)) continue;
        size_t output = index++;
        double spread = 0.0;
        for (int pol = 0; pol < per_fiber; pol++) {
          int lane = fiber * per_fiber + pol;
          spread += std::abs(prepared.sums[lane][bin]) *
                    std::abs(prepared.sums[lane][bin + config.gauge]);
        }
        double ratio = prepared.reference[output].magnitude / spread;
        int group = 0;
        while (ratio < edges[group]) group++;
        double difference = std::remainder(
            run.measured[output] - prepared.reference[output].phase, 2.0 * M_PI);
        for (int kind = 0; kind < 2; kind++) {
          if (!(kind == 0 ? prepared.selected : prepared.other)[output]) continue;
          square[kind][group] += difference * difference;
          worst[kind][group] = std::max(worst[kind][group], std::fabs(difference));
          used[kind][group]++;
        }
      }
    }
  }
  const char *names[] = {"0.5 to 1", "0.2 to 0.5", "0.05 to 0.2", "below 0.05"};
  for (int kind = 0; kind < 2; kind++) {
    std::printf("\nbit-true error by conditioning of the gauge product, by %s\n",
                selection_name(kind == 0 ? selection : other_selection));
    unsigned total = 0;
    double sum = 0.0;
    for (int group = 0; group < groups; group++) {
      total += used[kind][group];
      sum += square[kind][group];
    }
    for (int group = 0; group < groups; group++)
      std::printf("%-12s %6u outputs (%5.2f %%), %6.3f mrad rms, %7.3f worst, share of the "
                  "square sum %5.1f %%\n",
                  names[group], used[kind][group], 100.0 * used[kind][group] / total,
                  used[kind][group]
                      ? std::sqrt(square[kind][group] / used[kind][group]) * 1e3
                      : 0.0,
                  worst[kind][group] * 1e3, 100.0 * square[kind][group] / sum);
  }
}

void print_summary(const std::vector<AccuracyTally> &tallies, unsigned scenes) {
  std::printf("%-28s", "all scenes, rms");
  for (const AccuracyTally &tally : tallies) std::printf("   %5.3f         ", tally.rms() * 1e3);
  std::printf("\n%-28s", "largest scene rms / worst");
  for (const AccuracyTally &tally : tallies)
    std::printf("   %5.3f / %6.3f", tally.largest() * 1e3, tally.max_rad * 1e3);
  std::printf("\n%-28s", "median scene rms");
  for (const AccuracyTally &tally : tallies) std::printf("   %5.3f         ", tally.median() * 1e3);
  std::printf("\n%-28s", "scenes at 2 mrad or above");
  for (const AccuracyTally &tally : tallies)
    std::printf("   %3u of %-3u     ", tally.at_or_above(2e-3), scenes);
  std::printf("\n");
}

// one table: scene by scene, each column's rms and worst error in mrad,
// and the summary of the other selection below it
void table(const char *title, const std::vector<Prepared> &scenes,
           const std::vector<Column> &columns, bool budget) {
  std::printf("\n%s, by %s, mrad rms / worst\n%-28s", title, selection_name(selection), "scene");
  for (const Column &column : columns) std::printf(" %15s", column.name);
  std::printf("\n");
  std::vector<AccuracyTally> checked(columns.size());
  std::vector<AccuracyTally> other(columns.size());
  std::vector<double> bin_square(columns.size(), 0.0);
  unsigned bin_count = 0;
  for (const Prepared &prepared : scenes) {
    const Scene &scene = *prepared.scene;
    std::printf("%-28s", prepared.label.c_str());
    for (size_t index = 0; index < columns.size(); index++) {
      const Column &column = columns[index];
      Run run = run_chain(prepared, column);
      bin_square[index] += run.bins.rms_rad * run.bins.rms_rad * run.bins.used;
      if (index == 0) bin_count += run.bins.used;
      std::printf("   %5.3f / %6.3f", run.error.rms_rad * 1e3, run.error.max_rad * 1e3);
      checked[index].add(run.error);
      other[index].add(run.other);
      if (!budget) continue;
      if (column.mask == 0) {
        // the selection here and the model's own accuracy function agree
        std::vector<PhaseOut> outputs;
        for (double phase : run.measured) {
          PhaseOut out;
          long turns = std::lround(phase * (1 << PHASE_W) / (2.0 * M_PI));
          out.phase = static_cast<unsigned>(turns) & ((1u << PHASE_W) - 1);
          outputs.push_back(out);
        }
        Accuracy model = phase_accuracy(outputs, prepared.reference, prepared.amplitudes,
                                        scene.config, Variant::D, selection);
        check(model.used == run.error.used &&
                  std::fabs(model.rms_rad - run.error.rms_rad) < 1e-12,
              "selection agrees with the model's accuracy function");
        check(run.error.used > prepared.reference.size() / 2, "most outputs selected");
        check(run.error.rms_rad < 2e-3,
              prepared.label + ": bit-true phase within 2 mrad rms of the double model");
      }
      if (column.mask == EVERY_STAGE)
        check(run.error.max_rad < 1e-9, "the chain with every stage exact is the double model");
    }
    std::printf("\n");
    flush_failures();
  }
  unsigned count = static_cast<unsigned>(scenes.size());
  print_summary(checked, count);
  std::printf("%-28s", "pair sums, bin phase rms");
  for (size_t index = 0; index < columns.size(); index++)
    std::printf("   %5.3f         ", std::sqrt(bin_square[index] / bin_count) * 1e3);
  std::printf("\nby %s, not checked\n", selection_name(other_selection));
  print_summary(other, count);
}

}  // namespace

int main(int argc, char **argv) {
  unsigned seed = 1;
  int count = 6;
  bool prototypes = false;
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], "+seed=", 6) == 0) seed = std::atoi(argv[index] + 6);
    if (std::strncmp(argv[index], "+scenes=", 8) == 0) count = std::atoi(argv[index] + 8);
    if (std::strcmp(argv[index], "+prototypes") == 0) prototypes = true;
    if (std::strncmp(argv[index], "+selection=", 11) == 0) {
      std::string name = argv[index] + 11;
      if (name != "output" && name != "bins") {
        std::printf("FAIL: unknown selection %s\n", name.c_str());
        return 1;
      }
      selection = name == "output" ? Selection::OUTPUTS : Selection::BINS;
    }
  }
  other_selection = selection == Selection::BINS ? Selection::OUTPUTS : Selection::BINS;
  std::mt19937 generator(seed);

  std::vector<Prepared> scenes(count);
  for (int trial = 0; trial < count; trial++) {
    Prepared &prepared = scenes[trial];
    prepared.scene = std::make_unique<Scene>();
    Scene &scene = *prepared.scene;
    draw_scene(generator, trial, scene);
    DoubleModel reference(Variant::D);
    prepared.sums = reference.pair_bins(scene.source, scene.control, scene.config);
    prepared.reference = reference.phase(prepared.sums, scene.config);
    prepared.amplitudes = reference.amplitudes(prepared.sums, scene.config);
    prepared.selected = select_outputs(prepared.reference, prepared.amplitudes, scene.config,
                                       Variant::D, selection);
    prepared.other = select_outputs(prepared.reference, prepared.amplitudes, scene.config,
                                    Variant::D, other_selection);
    check(prepared.selected.size() == prepared.reference.size() &&
              prepared.other.size() == prepared.reference.size(),
          "a selection for every output");
    char label[64];
    std::snprintf(label, sizeof label, "%u chips, g %2u, %+6.1f kHz", scene.config.code_length(),
                  scene.config.gauge, scene.optics.if_offset * 480e3);
    prepared.label = label;
  }
  flush_failures();
  if (failures) {
    std::printf("%d failed checks\n", failures);
    return 1;
  }

  table("phase error against the double model, the stage of each column exact", scenes,
        budget_columns, true);
  check(prototype_mismatches == 0, "the 10-bit prototype quantizer is the model's");
  flush_failures();
  if (prototypes) {
    table("pair arithmetic alone, every other stage exact", scenes, pair_columns, false);
    table("pair prototypes and exact ddc and derot, other stages bit-true", scenes,
          pair_chain_columns, false);
    conditioning(scenes);
  }
  std::printf("%d failed checks\n", failures);
  return failures ? 1 : 0;
}
