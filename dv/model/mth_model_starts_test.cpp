#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "mth_model.h"
#include "mth_model_timing.h"

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const char *what, unsigned log2, bool code_b, int window,
            int offset_halves) {
  checks++;
  if (condition) return;
  if (++failures <= 20)
    std::printf("FAIL: %s, N %u code %c W' %d start %+.1f chips\n", what, 1u << log2,
                code_b ? 'B' : 'A', window, offset_halves / 2.0);
}

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
};

Complex operator+(Complex first, Complex second) {
  return {first.re + second.re, first.im + second.im};
}

Complex operator-(Complex first, Complex second) {
  return {first.re - second.re, first.im - second.im};
}

int64_t magnitude(Complex value) {
  int64_t large = std::max(std::llabs(value.re), std::llabs(value.im));
  int64_t small = std::min(std::llabs(value.re), std::llabs(value.im));
  return large + (small >> 1);
}

// carrier phase off the axes
constexpr double CARRIER_PHASE = 0.7;

struct Search {
  bool found = false;
  bool energy_passed = false;
  int lag = 0;
  int64_t peak = 0;     // C
  int64_t spread = 0;   // S
  int64_t energy = 0;
  bool whole_code = false;  // half and segment tests passed
};

// the coarse correlator of the timing page on the reference dumps of one
// burst, with the search half-width window
Search search_burst(const std::vector<Complex> &dumps, unsigned log2, bool code_b, int window,
                    int64_t burst_energy, int64_t burst_peak) {
  int count = int(dumps.size());
  std::vector<Complex> x(dumps.size());
  for (int j = 0; j < count; j++) x[j] = {dumps[j].re >> 4, dumps[j].im >> 4};

  // six-stage lattice
  std::vector<std::vector<Complex>> a(7), b(7);
  a[0] = x;
  b[0] = x;
  for (int stage = 0; stage < 6; stage++) {
    int delay = 1 << stage;
    a[stage + 1].resize(dumps.size());
    b[stage + 1].resize(dumps.size());
    for (int j = 0; j < count; j++) {
      Complex delayed = j >= delay ? a[stage][j - delay] : Complex();
      a[stage + 1][j] = delayed + b[stage][j];
      b[stage + 1][j] = delayed - b[stage][j];
    }
  }
  const std::vector<Complex> &output = log2 == 6 && code_b ? b[6] : a[6];

  // search, earliest of equal maxima
  Search result;
  int first = 0;
  for (int start = 0; start <= 2 * window; start++) {
    int64_t size = magnitude(output[start + 63]);
    if (size > result.peak || start == 0) {
      result.peak = size;
      first = start;
    }
  }
  result.lag = first - window;

  // S and the energy, no dumps before dump 0
  int from = first > 0 ? (first - 1) / 8 * 8 : 0;
  for (int j = from; j <= first + 63; j++) result.spread += magnitude(x[j]);
  result.energy = result.spread >> 2;

  // halves and segments
  int64_t size = result.peak;
  bool halves = 4 * magnitude(a[5][first + 31]) >= size && 4 * magnitude(b[5][first + 63]) >= size;
  bool segments = true;
  Complex before = output[first + 63];
  for (int segment = 1; segment < (1 << log2) / 128 && segment < 3; segment++) {
    Complex now = segment == 1 ? b[6][first + 127] : a[6][first + 191];
    segments = segments && 2 * magnitude(now) >= size &&
               magnitude(before + now) > magnitude(before - now);
    before = now;
  }
  result.whole_code = halves && segments;
  result.energy_passed = result.energy >= burst_energy;
  result.found = result.energy_passed && (size >> 2) >= burst_peak &&
                 8 * size > 5 * result.spread && result.whole_code;
  return result;
}

// reference dumps 0 to count - 1 for a code that starts offset_halves / 2
// chips after dump window; a dump between two chips holds their mean
std::vector<Complex> burst_dumps(const std::vector<int> &code, int window, int offset_halves,
                                 int count, double level) {
  auto chip = [&code](int index) {
    return index >= 0 && index < int(code.size()) ? code[size_t(index)] : 0;
  };
  std::vector<Complex> dumps(static_cast<size_t>(count));
  for (int j = 0; j < count; j++) {
    int twice;
    if (offset_halves % 2 == 0) {
      twice = 2 * chip(j - window - offset_halves / 2);
    } else {
      int later = j - window - (offset_halves + 1) / 2;
      twice = chip(later) + chip(later + 1);
    }
    dumps[size_t(j)] = {std::llround(level * twice / 2.0 * std::cos(CARRIER_PHASE)),
                        std::llround(level * twice / 2.0 * std::sin(CARRIER_PHASE))};
  }
  return dumps;
}

// thresholds and chip level of one pass over the starts
struct Pass {
  const char *name;
  double level;  // magnitude of a chip dump
  int64_t burst_energy;
  int64_t burst_peak;
};

// the loop rules model with the prediction R of 1024 samples and W' of
// window, its first launch missing on the energy check
mth::TimingVerdict rules_verdict(const Pass &pass, unsigned log2, bool code_b, uint32_t search,
                                 int offset) {
  mth::TimingRules rules(pass.level);
  mth::TimingBank bank;
  bank.mod_delay = 1024;
  bank.code_log2 = log2;
  bank.search = search;
  bank.burst_energy = 0x7FFF;
  rules.launch(bank, false, 0, -100000);
  bank.burst_energy = pass.burst_energy;
  bank.burst_peak = pass.burst_peak;
  return rules.launch(bank, code_b, 1, 1024 + 8 * int64_t(offset));
}

uint32_t search_register(int window) {
  return 0x04020000 | uint32_t(window) << 8 | uint32_t(window);
}

// every whole and half-chip start of every code and W' against the window,
// and the loop rules model on the whole-chip ones
void sweep_starts(const Pass &pass) {
  double outside_worst = 0.0;
  double inside_worst = 1e9;
  int outside_worst_case[4] = {};
  int inside_worst_case[4] = {};
  unsigned inside = 0, outside = 0, whole_outside = 0, compared = 0, marginal = 0;
  unsigned marginal_differ = 0, missing = 0, energy_low = 0;

  for (unsigned log2 = 6; log2 <= 9; log2++) {
    int length = 1 << log2;
    int window_max = std::min(63, length - 56);
    int used = length >= 512 ? 192 : length >= 256 ? 128 : 64;
    for (int code_b = 0; code_b <= 1; code_b++) {
      std::vector<int> code = mth::golay_code(code_b, log2);

      // the search half-width at its limits
      mth::TimingVerdict widest = rules_verdict(pass, log2, code_b, 0x040200FF, 0);
      expect(widest.window == window_max, "loop rules model: W' beyond min(63, N - 56)", log2,
             code_b, int(widest.window), 0);

      for (int window = 0; window <= window_max; window++) {
        int count = 2 * window + used;
        for (int halves = -2 * (window + length + 2); halves <= 2 * (count - window + 2);
             halves++) {
          std::vector<Complex> dumps = burst_dumps(code, window, halves, count, pass.level);
          Search result =
              search_burst(dumps, log2, code_b, window, pass.burst_energy, pass.burst_peak);
          double ratio = result.spread ? double(result.peak) / double(result.spread) : 0.0;
          int distance = std::abs(halves);
          int tag[4] = {length, code_b, window, halves};

          if (distance <= 2 * window) {
            inside++;
            bool at_lag = halves % 2 == 0 ? result.lag == halves / 2
                                           : result.lag == (halves - 1) / 2 ||
                                                 result.lag == (halves + 1) / 2;
            expect(result.found, "start inside the window missing", log2, code_b, window, halves);
            expect(at_lag, "start inside the window found off its lag", log2, code_b, window,
                   halves);
            if (ratio < inside_worst) {
              inside_worst = ratio;
              std::copy(tag, tag + 4, inside_worst_case);
            }
          } else if (distance >= 2 * window + 2) {
            outside++;
            expect(!result.found, "start outside the window found", log2, code_b, window, halves);
            if (result.whole_code && ratio > outside_worst) {
              outside_worst = ratio;
              std::copy(tag, tag + 4, outside_worst_case);
            }
          }

          // loop rules model on whole chips
          if (halves % 2) continue;
          whole_outside += distance >= 2 * window + 2;
          mth::TimingVerdict verdict =
              rules_verdict(pass, log2, code_b, search_register(window), halves / 2);
          compared++;
          marginal += verdict.marginal;
          missing += !result.found;
          energy_low += !result.energy_passed;
          bool same = verdict.window == window && verdict.missing == !result.found &&
                      verdict.energy_low == !result.energy_passed &&
                      (verdict.missing || verdict.lag == result.lag);
          if (verdict.marginal) {
            marginal_differ += !same;
            continue;
          }
          expect(same, "loop rules model differs", log2, code_b, window, halves);
        }
      }
    }
  }

  std::printf("%s: %u starts inside the window, %u at least a chip outside (%u on whole chips)\n",
              pass.name, inside, outside, whole_outside);
  std::printf("%s: C / S inside the window at least %.4f (N %d %c W' %d start %+.1f chips)\n",
              pass.name, inside_worst, inside_worst_case[0], inside_worst_case[1] ? 'B' : 'A',
              inside_worst_case[2], inside_worst_case[3] / 2.0);
  std::printf("%s: C / S outside with the half and segment tests passed at most %.4f (N %d %c "
              "W' %d start %+.1f chips)\n",
              pass.name, outside_worst, outside_worst_case[0], outside_worst_case[1] ? 'B' : 'A',
              outside_worst_case[2], outside_worst_case[3] / 2.0);
  std::printf("%s: loop rules model on %u whole-chip starts: %u missing, %u on the energy check, "
              "%u marginal, %u of them differ\n",
              pass.name, compared, missing, energy_low, marginal, marginal_differ);
}

// a start anywhere in a window of 63 chips against the energy of a start at
// the prediction, or half a chip after it, taken as BURST_ENERGY
void sweep_energy(const Pass &pass) {
  constexpr int window = 63;
  double worst[2] = {1e9, 1e9};
  unsigned starts = 0;
  for (unsigned log2 = 8; log2 <= 9; log2++) {
    int length = 1 << log2;
    int count = 2 * window + (length >= 512 ? 192 : 128);
    for (int code_b = 0; code_b <= 1; code_b++) {
      std::vector<int> code = mth::golay_code(code_b, log2);
      for (int fraction = 0; fraction <= 1; fraction++) {
        Search base = search_burst(burst_dumps(code, window, fraction, count, pass.level), log2,
                                   code_b, window, 0, 0);
        mth::TimingVerdict base_rules =
            rules_verdict(pass, log2, code_b, search_register(window), 0);
        int64_t rules_energy = std::llround(pass.level * double(base_rules.energy_chips) / 64.0);
        for (int halves = fraction - 2 * window; halves <= 2 * window; halves += 2) {
          starts++;
          Search result = search_burst(burst_dumps(code, window, halves, count, pass.level), log2,
                                       code_b, window, base.energy, 0);
          worst[fraction] = std::min(worst[fraction], double(result.energy) / double(base.energy));
          expect(result.energy_passed, "start in the window fails the energy of the prediction",
                 log2, code_b, window, halves);
          if (fraction) continue;
          Pass threshold = {pass.name, pass.level, rules_energy, 0};
          mth::TimingVerdict verdict =
              rules_verdict(threshold, log2, code_b, search_register(window), halves / 2);
          expect(!verdict.energy_low, "loop rules model: start in the window fails the energy "
                 "of the prediction", log2, code_b, window, halves);
        }
      }
    }
  }
  std::printf("%s: %u starts in a window of 63 chips at N 256 and 512 against the energy at the "
              "prediction: at least %.4f of it on whole chips, %.4f on half chips\n",
              pass.name, starts, worst[0], worst[1]);
}

}  // namespace

int timing_start_tests() {
  const Pass open = {"thresholds at 0", 4096.0, 0, 0};
  const Pass reset = {"thresholds at reset", 9000.0, 0x100, 0x100};
  sweep_starts(open);
  sweep_starts(reset);
  sweep_energy(reset);
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
