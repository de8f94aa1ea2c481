#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_ddc.h"
#include "golay.h"
#include "sim_check.h"
#include "verilated.h"

#ifndef TB_REFERENCE
#define TB_REFERENCE 0
#endif

#ifndef TB_MIXER
#define TB_MIXER 0
#endif

namespace {

constexpr bool REFERENCE = TB_REFERENCE != 0;
constexpr bool QUARTER = TB_MIXER != 0;
constexpr int CHIP = 8;
constexpr int LO_PERIOD = QUARTER ? 4 : 6;
constexpr double FS_HZ = 480e6;
constexpr int SAMPLE_MAX = 8191;
constexpr int SAMPLE_MIN = -8192;
constexpr uint64_t WATCHDOG_CYCLES = 3'000'000;

// figures of the unit page
constexpr int KERNEL[CHIP] = {1, 3, 4, 4, 4, 4, 3, 1};
constexpr int SIXTH_LO_I[6] = {2, 1, -1, -2, -1, 1};
constexpr int SIXTH_LO_Q[6] = {0, -1, -1, 0, 1, 1};
constexpr int QUARTER_LO_I[4] = {2, 0, -2, 0};
constexpr int QUARTER_LO_Q[4] = {0, -2, 0, 2};
constexpr const int *LO_I = QUARTER ? QUARTER_LO_I : SIXTH_LO_I;
constexpr const int *LO_Q = QUARTER ? QUARTER_LO_Q : SIXTH_LO_Q;
constexpr int64_t Q_SCALE = QUARTER ? 1 : 887;
constexpr int I_SHIFT = 3;
constexpr int Q_SHIFT = QUARTER ? 3 : 12;
constexpr int LATENCY = 12;
constexpr int LARGEST_I = QUARTER ? 24575 : 32766;
constexpr int LARGEST_Q = QUARTER ? 24575 : 28382;
constexpr double RESPONSE_MAIN[CHIP] = {1.0, 0.9583, 0.8333, 0.6667, 0.5, 0.3333, 0.1667, 0.0417};
constexpr double SIXTH_IMAGE[CHIP] = {0.0, 0.0417, 0.1102, 0.1102, 0.0722, 0.1102, 0.1102, 0.0417};
constexpr double QUARTER_IMAGE[CHIP] = {0.0, 0.0417, 0.0833, 0.0833, 0.0833, 0.0833, 0.0833, 0.0417};
constexpr const double *RESPONSE_IMAGE = QUARTER ? QUARTER_IMAGE : SIXTH_IMAGE;
constexpr int OFFSET_SHIFT = 14;
constexpr int OFFSET_LIMIT = 2047;

int64_t round_away(int64_t value, int shift) {
  int64_t half = int64_t{1} << (shift - 1);
  return value >= 0 ? (value + half) >> shift : -((-value + half) >> shift);
}

struct Dump {
  uint64_t clock = 0;
  uint64_t window = 0;
  bool first = false;
  bool mid = false;
  int i = 0;
  int q = 0;
  int phase = 0;
  bool clip = false;
};

// bit-true model of the unit page
class Model {
 public:
  std::deque<Dump> due;
  uint64_t cancelled = 0;
  uint64_t starts = 0;
  uint64_t launches_after_reset = 0;

  void step(uint64_t clock, bool rst_n, bool launch, unsigned delay, int sample) {
    if (samples_.size() <= clock) samples_.resize(clock + 1024);
    if (!rst_n) {
      requested_ = false;
      running_ = false;
      after_reset_ = true;
      while (!due.empty() && due.back().clock > clock) due.pop_back();
      return;
    }
    if (after_reset_) {
      origin_ = clock;
      after_reset_ = false;
      launches_after_reset += launch;
      block_sum_ = 0;
      estimate_sum_ = 0;
      sum_before_ = 0;
      estimate_ = 0;
    }

    // offset removal of the fs/4 build, once per LO period j from reset:
    // e_j is rounded from E_(j-1), the sum of x - e over periods 0 to j - 2
    int mixed = sample;
    if (QUARTER) {
      uint64_t since = clock - origin_;
      if (since % LO_PERIOD == 0 && since > 0) {
        sum_before_ = estimate_sum_;
        estimate_sum_ += block_sum_;
        block_sum_ = 0;
        estimate_ = round_away(sum_before_, OFFSET_SHIFT);
      }
      int64_t estimate = estimate_;
      block_sum_ += sample - estimate;
      mixed = sample - int(std::min<int64_t>(OFFSET_LIMIT, std::max<int64_t>(-OFFSET_LIMIT, estimate)));
      largest_estimate = std::max<int64_t>(largest_estimate, std::abs(sample - mixed));
    }
    samples_[clock] = {mixed, int((clock - origin_) % LO_PERIOD), sample};
    if (launch) {
      if (requested_) cancelled++;
      requested_ = true;
      request_ = clock + delay;
      request_phase_ = int(delay % CHIP);
    }
    if (requested_ && request_ == clock) {
      requested_ = false;
      running_ = true;
      start_ = clock;
      phase_ = request_phase_;
      starts++;
      return;
    }
    if (!running_ || clock < start_ + CHIP - 1) return;
    uint64_t window = clock - (CHIP - 1);
    uint64_t offset = window - start_;
    if (offset % CHIP == 0) emit(window, offset == 0, false);
    if (REFERENCE && offset >= CHIP / 2 && (offset - CHIP / 2) % CHIP == 0) emit(window, false, true);
  }

 private:
  struct Stored {
    int value = 0;  // into the mixer
    int lo = 0;
    int raw = 0;  // converter sample, for the full-scale flag
  };
  int64_t block_sum_ = 0;
  int64_t estimate_sum_ = 0;
  int64_t sum_before_ = 0;
  int64_t estimate_ = 0;

 public:
  int64_t largest_estimate = 0;  // of |x - x'| since the start

  // x - x', the clamped estimate subtracted in a clock
  int removed_at(uint64_t clock) const {
    return clock < samples_.size() ? samples_[clock].raw - samples_[clock].value : 0;
  }

 private:
  std::vector<Stored> samples_;
  bool after_reset_ = true;
  uint64_t origin_ = 0;
  bool requested_ = false;
  uint64_t request_ = 0;
  int request_phase_ = 0;
  bool running_ = false;
  uint64_t start_ = 0;
  int phase_ = 0;

  void emit(uint64_t window, bool first, bool mid) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    bool clip = false;
    for (int t = 0; t < CHIP; t++) {
      const Stored &s = samples_[window + t];
      sum_i += int64_t{KERNEL[t]} * LO_I[s.lo] * s.value;
      sum_q += int64_t{KERNEL[t]} * LO_Q[s.lo] * s.value;
      clip |= s.raw == SAMPLE_MAX || s.raw == SAMPLE_MIN;
    }
    Dump dump;
    dump.clock = window + LATENCY;
    dump.window = window;
    dump.first = first;
    dump.mid = mid;
    dump.i = int(round_away(sum_i, I_SHIFT));
    dump.q = int(round_away(sum_q * Q_SCALE, Q_SHIFT));
    dump.phase = phase_;
    dump.clip = clip;
    due.push_back(dump);
  }
};

struct Inputs {
  bool rst_n = true;
  bool launch = false;
  unsigned delay = 0;
  int sample = 0;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_ddc> dut;
  Model model;
  std::vector<Dump> seen;
  uint64_t clock = 0;
  uint64_t compared = 0;
  uint64_t phase_dumps[CHIP] = {};
  uint64_t mid_dumps = 0;
  uint64_t first_dumps = 0;
  uint64_t resets = 0;
  uint64_t clip_compared = 0;
  uint64_t clip_set = 0;
  int largest_i = 0;
  int largest_q = 0;

  Bench(int argc, char **argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vmth_ddc(context.get()));
    dut->i_clk = 0;
    dut->eval();
  }

  ~Bench() {
    dut->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }

  void cycle(const Inputs &in) {
    sim_errors().cycle = clock;
    dut->i_rst_n = in.rst_n;
    dut->i_launch = in.launch;
    dut->i_delay = in.delay & 0xFFFF;
    dut->i_sample = uint32_t(in.sample) & 0x3FFF;
    dut->eval();
    // outputs hold their random initial state until the first reset clock
    if (out_of_reset_) observe();
    if (!in.rst_n) {
      resets++;
      out_of_reset_ = true;
    }
    model.step(clock, in.rst_n, in.launch, in.delay & 0xFFFF, in.sample);
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
    clock++;
    if (context->gotError()) {
      std::printf("ERROR: assertion failed at clock %llu\n", (unsigned long long)clock);
      std::exit(1);
    }
    if (clock > WATCHDOG_CYCLES) {
      std::printf("ERROR: watchdog at clock %llu\n", (unsigned long long)clock);
      std::exit(1);
    }
  }

  void idle(int clocks, int sample = 0) {
    Inputs in;
    in.sample = sample;
    for (int n = 0; n < clocks; n++) cycle(in);
  }

  void reset(int clocks) {
    Inputs in;
    in.rst_n = false;
    for (int n = 0; n < clocks; n++) cycle(in);
  }

 private:
  bool out_of_reset_ = false;

  void observe() {
    bool valid = dut->o_valid;
    bool expected = !model.due.empty() && model.due.front().clock == clock;
    check(model.due.empty() || model.due.front().clock >= clock, "model dump left behind");
    check(valid == expected, "o_valid %d, model %d", valid, expected);
    if (!REFERENCE) check(!dut->o_mid, "o_mid on a sensing lane");
    if (!valid) {
      check(!dut->o_first && !dut->o_mid && !dut->o_clip, "flag without o_valid");
    }
    if (!valid || !expected) {
      if (expected) model.due.pop_front();
      return;
    }
    Dump want = model.due.front();
    model.due.pop_front();
    Dump got = want;
    got.first = dut->o_first;
    got.mid = dut->o_mid;
    got.i = int16_t(dut->o_i);
    got.q = int16_t(dut->o_q);
    got.clip = dut->o_clip;
    check(got.first == want.first && got.mid == want.mid, "flags first %d mid %d, model %d %d", got.first,
          got.mid, want.first, want.mid);
    check(got.i == want.i && got.q == want.q, "window %llu: (%d, %d), model (%d, %d)",
          (unsigned long long)want.window, got.i, got.q, want.i, want.q);
    // mid-chip dumps never carry the clip flag
    if (want.mid) check(!got.clip, "window %llu: o_clip on a mid-chip dump", (unsigned long long)want.window);
    if (!want.mid) {
      check(got.clip == want.clip, "window %llu: o_clip %d, model %d", (unsigned long long)want.window, got.clip,
            want.clip);
      clip_compared++;
      clip_set += want.clip;
    }
    compared++;
    if (want.mid) {
      mid_dumps++;
    } else {
      phase_dumps[want.phase]++;
    }
    if (want.first) first_dumps++;
    largest_i = std::max(largest_i, std::abs(got.i));
    largest_q = std::max(largest_q, std::abs(got.q));
    seen.push_back(got);
  }
};

std::mt19937_64 rng;

int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

double uniform_real(double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); }

int clip(double value) {
  long rounded = std::lround(value);
  return int(std::min<long>(SAMPLE_MAX, std::max<long>(SAMPLE_MIN, rounded)));
}

// LO index as the unit page counts it
int lo_index(uint64_t origin, uint64_t clock) {
  return int((clock - origin) % LO_PERIOD);
}

// angle of the IF at LO index lo, written so that fs/6 gives pi lo/3 to the bit
double if_angle(int64_t lo) { return M_PI * double(lo) * 2 / LO_PERIOD; }

int tone(double amplitude, double phase, int lo) {
  return int(std::lround(amplitude * std::cos(if_angle(lo) + phase)));
}

void summary(const Bench &bench) {
  std::printf("dumps compared %llu, mid-chip %llu, chip 0 %llu, starts %llu, cancelled requests %llu, "
              "reset clocks %llu, launches in the first clock after reset %llu\n",
              (unsigned long long)bench.compared, (unsigned long long)bench.mid_dumps,
              (unsigned long long)bench.first_dumps, (unsigned long long)bench.model.starts,
              (unsigned long long)bench.model.cancelled, (unsigned long long)bench.resets,
              (unsigned long long)bench.model.launches_after_reset);
  std::printf("on-time dumps by phase:");
  for (int p = 0; p < CHIP; p++) std::printf(" %llu", (unsigned long long)bench.phase_dumps[p]);
  std::printf("\nlargest |o_i| %d, |o_q| %d\n", bench.largest_i, bench.largest_q);
  std::printf("o_clip compared on %llu on-time dumps, %llu of them set\n", (unsigned long long)bench.clip_compared,
              (unsigned long long)bench.clip_set);
}

// random input, launches, realignments and resets against the model
void case_random(Bench &bench, int clocks, bool many_resets) {
  bench.reset(3);
  int mode = 0;
  int next_launch = uniform(0, 40);
  int next_reset = many_resets ? uniform(200, 2000) : uniform(5000, 40000);
  double phase = 0;
  int chip_sign = 1;
  for (int n = 0; n < clocks; n++) {
    if (n % 997 == 0) {
      mode = uniform(0, 3);
      phase = uniform_real(0, 2 * M_PI);
    }
    if (n % CHIP == 0) chip_sign = uniform(0, 1) ? 1 : -1;
    Inputs in;
    switch (mode) {
      case 0:
        in.sample = uniform(SAMPLE_MIN, SAMPLE_MAX);
        break;
      case 1:
        in.sample = uniform(-40, 40);
        break;
      case 2:
        in.sample = clip(chip_sign * 9000.0 * std::cos(if_angle(n) + phase) + uniform(-300, 300));
        break;
      default:
        in.sample = uniform(0, 1) ? SAMPLE_MAX : SAMPLE_MIN;
        break;
    }
    if (--next_launch <= 0) {
      in.launch = true;
      int kind = uniform(0, 9);
      in.delay = kind < 6 ? uniform(0, 63) : kind < 9 ? uniform(64, 400) : uniform(0, 3000);
      next_launch = uniform(0, 4) == 0 ? uniform(1, 40) : uniform(60, 700);
    }
    if (--next_reset <= 0) {
      in.rst_n = false;
      next_reset = many_resets ? uniform(30, 3000) : uniform(5000, 40000);
      if (uniform(0, 2) == 0) next_launch = 1;
    }
    bench.cycle(in);
  }
  bench.idle(64);
  summary(bench);
  for (int p = 0; p < CHIP; p++) check(bench.phase_dumps[p] >= 20, "phase %d only %llu dumps", p,
                                       (unsigned long long)bench.phase_dumps[p]);
  check(bench.model.cancelled > 0, "no request was cancelled");
  check(bench.resets > 0, "no reset was applied");
  if (many_resets) check(bench.model.launches_after_reset > 0, "no launch in the first clock after a reset");
  if (REFERENCE) check(bench.mid_dumps > 0, "no mid-chip dump");
}

// launches in mid-shot at every offset from the running schedule
void case_realign(Bench &bench) {
  bench.reset(2);
  uint64_t offsets[CHIP] = {};
  int sample_sign = 1;
  for (int trial = 0; trial < 400; trial++) {
    Inputs first;
    first.launch = true;
    first.delay = uniform(0, 30);
    first.sample = uniform(SAMPLE_MIN, SAMPLE_MAX);
    bench.cycle(first);
    int wait = uniform(first.delay + 1, first.delay + 60);
    for (int n = 0; n < wait; n++) bench.idle(1, uniform(SAMPLE_MIN, SAMPLE_MAX));
    Inputs second;
    second.launch = true;
    second.delay = uniform(0, 24);
    second.sample = sample_sign * uniform(0, SAMPLE_MAX);
    sample_sign = -sample_sign;
    offsets[(wait + second.delay - first.delay) % CHIP]++;
    bench.cycle(second);
    if (trial % 5 == 0) {
      // a third launch before the second start cancels it
      int gap = uniform(1, second.delay + 1);
      for (int n = 1; n < gap; n++) bench.idle(1, uniform(SAMPLE_MIN, SAMPLE_MAX));
      Inputs third;
      third.launch = true;
      third.delay = uniform(0, 20);
      bench.cycle(third);
    }
    for (int n = uniform(30, 90); n > 0; n--) bench.idle(1, uniform(SAMPLE_MIN, SAMPLE_MAX));
  }
  bench.idle(64);
  summary(bench);
  std::printf("realignments by new start minus old start, modulo 8:");
  for (int p = 0; p < CHIP; p++) std::printf(" %llu", (unsigned long long)offsets[p]);
  std::printf("\n");
  for (int p = 0; p < CHIP; p++) check(offsets[p] > 0, "no realignment at offset %d", p);
  check(bench.model.cancelled > 50, "too few cancelled requests");

  uint64_t closest = ~uint64_t{0};
  for (size_t n = 1; n < bench.seen.size(); n++) {
    closest = std::min<uint64_t>(closest, bench.seen[n].clock - bench.seen[n - 1].clock);
  }
  std::printf("closest dumps %llu clocks apart\n", (unsigned long long)closest);
  check(closest >= uint64_t(REFERENCE ? CHIP / 2 : CHIP), "dumps closer than the page allows");
}

// isolated chips at fs/6: on time, then at every phase
void case_response(Bench &bench) {
  // At fs/4 the partial sums of an isolated chip stay below 2^13 up to an
  // amplitude of about 5,790, so the offset estimate stays 0 and the chip
  // reaches the mixer as it is.
  const double amplitude = QUARTER ? 5000.0 : 8000.0;
  struct Result {
    int main_i, main_q, previous_i, previous_q;
  };
  // results[phase][alignment of the chip start]
  std::vector<std::vector<Result>> results(CHIP, std::vector<Result>(LO_PERIOD));
  double phase = uniform_real(0, 2 * M_PI);

  // on-time chip from the page's sums, at every LO index of the chip start
  int exact_i = 0;
  int exact_q = 0;
  for (int start = 0; start < LO_PERIOD; start++) {
    int64_t sum_i = 0, sum_q = 0;
    for (int t = 0; t < CHIP; t++) {
      int lo = (start + t) % LO_PERIOD;
      sum_i += KERNEL[t] * LO_I[lo] * tone(amplitude, phase, lo);
      sum_q += KERNEL[t] * LO_Q[lo] * tone(amplitude, phase, lo);
    }
    int chip_i = int(round_away(sum_i, I_SHIFT));
    int chip_q = int(round_away(sum_q * Q_SCALE, Q_SHIFT));
    if (start == 0) {
      exact_i = chip_i;
      exact_q = chip_q;
    }
    check(chip_i == exact_i && chip_q == exact_q, "page sums differ between LO %d and 0", start);
  }
  if (QUARTER) {
    // a quantized tone at fs/4 keeps x(c+2) = -x(c), so the chip is 3 x(0) + j 3 x(3)
    check(exact_i == 3 * tone(amplitude, phase, 0) && exact_q == 3 * tone(amplitude, phase, 3),
          "page sums (%d, %d) against 3 x(0), 3 x(3)", exact_i, exact_q);
  }

  uint64_t extra_nonzero = 0;
  for (int shift = 0; shift < CHIP; shift++) {
    for (int align = 0; align < LO_PERIOD; align++) {
      bench.reset(2);
      uint64_t origin = bench.clock;
      // chip start at LO index (20 + align) mod LO_PERIOD, window shift samples later
      int lead = 20 + align;
      uint64_t chip_start = origin + lead;
      uint64_t window = chip_start + shift;
      Inputs launch;
      launch.launch = true;
      // start two chips early so that the window before the chip is dumped too
      launch.delay = unsigned(window - 2 * CHIP - bench.clock);
      size_t before = bench.seen.size();
      bench.cycle(launch);
      while (bench.clock < chip_start + 60) {
        int sample = 0;
        if (bench.clock >= chip_start && bench.clock < chip_start + CHIP) {
          sample = tone(amplitude, phase, lo_index(origin, bench.clock));
        }
        bench.idle(1, sample);
      }
      Result result = {};
      for (size_t n = before; n < bench.seen.size(); n++) {
        const Dump &dump = bench.seen[n];
        if (dump.mid) continue;
        if (dump.window == window) {
          result.main_i = dump.i;
          result.main_q = dump.q;
        } else if (dump.window + CHIP == window) {
          result.previous_i = dump.i;
          result.previous_q = dump.q;
        } else if (dump.i != 0 || dump.q != 0) {
          extra_nonzero++;
        }
      }
      results[shift][align] = result;
      if (shift == 0) {
        check(result.main_i == exact_i && result.main_q == exact_q,
              "on-time chip at LO %d: (%d, %d), page formula (%d, %d)", align, result.main_i, result.main_q,
              exact_i, exact_q);
        check(result.previous_i == 0 && result.previous_q == 0, "on-time chip leaks into the previous window");
        check(result.main_i != 0 || result.main_q != 0, "on-time chip gave no output");
      }
    }
  }
  check(extra_nonzero == 0, "%llu nonzero dumps away from the chip", (unsigned long long)extra_nonzero);
  std::printf("on-time chip at LO alignments 0 to %d: (%d, %d) from the page's sums; the windows before and "
              "after it: 0\n", LO_PERIOD - 1, exact_i, exact_q);

  double reference = std::hypot(exact_i, exact_q);
  double ideal = 3.0 * amplitude;
  std::printf("on-time chip: (%d, %d), |o| %.1f against 3A = %.1f, phase error %.2f mrad\n", exact_i,
              exact_q, reference, ideal,
              1e3 * std::remainder(std::atan2(double(exact_q), double(exact_i)) - phase, 2 * M_PI));
  std::printf("phase  main    previous  image main  image previous   (fractions of the on-time output)\n");
  // The fs/6 image turns by 2 pi/3 per 2 samples of alignment, so the mean
  // over alignments 0, 2 and 4 is the image-free part. The fs/4 image turns
  // by pi per sample, so the mean over all four is.
  const int mean_step = QUARTER ? 1 : 2;
  const double mean_count = LO_PERIOD / mean_step;
  for (int shift = 0; shift < CHIP; shift++) {
    double mean_i = 0, mean_q = 0, mean_pi = 0, mean_pq = 0;
    for (int align = 0; align < LO_PERIOD; align += mean_step) {
      mean_i += results[shift][align].main_i / mean_count;
      mean_q += results[shift][align].main_q / mean_count;
      mean_pi += results[shift][align].previous_i / mean_count;
      mean_pq += results[shift][align].previous_q / mean_count;
    }
    double image_main = 0, image_previous = 0;
    for (int align = 0; align < LO_PERIOD; align++) {
      const Result &r = results[shift][align];
      image_main = std::max(image_main, std::hypot(r.main_i - mean_i, r.main_q - mean_q));
      image_previous = std::max(image_previous, std::hypot(r.previous_i - mean_pi, r.previous_q - mean_pq));
    }
    double main = std::hypot(mean_i, mean_q) / reference;
    double previous = std::hypot(mean_pi, mean_pq) / reference;
    std::printf("  %d    %.4f  %.4f    %.4f      %.4f\n", shift, main, previous, image_main / reference,
                image_previous / reference);
    check(std::fabs(main - RESPONSE_MAIN[shift]) < 0.002, "phase %d main %.4f, page %.4f", shift, main,
          RESPONSE_MAIN[shift]);
    check(std::fabs(previous - (1.0 - RESPONSE_MAIN[shift])) < 0.002, "phase %d previous %.4f", shift,
          previous);
    check(std::fabs(image_main / reference - RESPONSE_IMAGE[shift]) < 0.002, "phase %d image %.4f, page %.4f",
          shift, image_main / reference, RESPONSE_IMAGE[shift]);
  }
  if (REFERENCE) {
    size_t mids = 0;
    for (const Dump &dump : bench.seen) mids += dump.mid;
    check(mids > 0, "no mid-chip dump seen");
  }
  summary(bench);
}

// Golay codes at fs/6: every chip is the code times one constant
void case_golay(Bench &bench) {
  std::vector<int> code_a, code_b;
  golay_pair(7, code_a, code_b);
  double worst_phase = 0;
  double gain_low = 1e9, gain_high = 0;
  for (int trial = 0; trial < 16; trial++) {
    const std::vector<int> &code = (trial & 1) ? code_b : code_a;
    double amplitude = uniform_real(500, 8191);
    double phase = uniform_real(0, 2 * M_PI);
    bench.reset(uniform(1, 3));
    uint64_t origin = bench.clock;
    bench.idle(uniform(0, 20));
    Inputs launch;
    launch.launch = true;
    launch.delay = unsigned(uniform(0, 12) * CHIP + trial % CHIP);
    uint64_t start = bench.clock + launch.delay;
    size_t before = bench.seen.size();
    if (launch.delay == 0) launch.sample = code[0] * tone(amplitude, phase, lo_index(origin, bench.clock));
    bench.cycle(launch);
    uint64_t end = start + CHIP * code.size();
    while (bench.clock < end + 80) {
      int sample = 0;
      if (bench.clock >= start && bench.clock < end) {
        int chip = code[(bench.clock - start) / CHIP];
        sample = chip * tone(amplitude, phase, lo_index(origin, bench.clock));
      }
      bench.idle(1, sample);
    }
    std::vector<Dump> on_time;
    for (size_t n = before; n < bench.seen.size(); n++) {
      if (!bench.seen[n].mid && bench.seen[n].window >= start) on_time.push_back(bench.seen[n]);
    }
    check(on_time.size() >= code.size() + 4, "trial %d: %zu chips out", trial, on_time.size());
    if (on_time.size() < code.size() + 4) continue;
    check(on_time[0].first && on_time[0].window == start, "trial %d: chip 0 not marked", trial);
    int k_i = on_time[0].i * code[0];
    int k_q = on_time[0].q * code[0];
    check(k_i != 0 || k_q != 0, "trial %d: zero constant", trial);
    for (size_t m = 0; m < on_time.size(); m++) {
      int want_i = m < code.size() ? code[m] * k_i : 0;
      int want_q = m < code.size() ? code[m] * k_q : 0;
      check(on_time[m].i == want_i && on_time[m].q == want_q, "trial %d chip %zu: (%d, %d), code times K (%d, %d)",
            trial, m, on_time[m].i, on_time[m].q, want_i, want_q);
      check(on_time[m].first == (m == 0), "trial %d chip %zu: o_first %d", trial, m, on_time[m].first);
    }
    double error = std::remainder(std::atan2(double(k_q), double(k_i)) - phase, 2 * M_PI);
    worst_phase = std::max(worst_phase, std::fabs(error));
    gain_low = std::min(gain_low, std::hypot(k_i, k_q) / amplitude);
    gain_high = std::max(gain_high, std::hypot(k_i, k_q) / amplitude);
    if (trial < 4) {
      std::printf("trial %d: A %.0f, phase %.4f, K (%d, %d), |K|/A %.5f, phase error %.3f mrad\n", trial,
                  amplitude, phase, k_i, k_q, std::hypot(k_i, k_q) / amplitude, 1e3 * error);
    }
  }
  std::printf("16 codes of 128 chips: every chip equals the code times K; |K|/A %.5f to %.5f, "
              "largest phase error of K %.3f mrad\n",
              gain_low, gain_high, 1e3 * worst_phase);
  summary(bench);
}

// Golay codes at the IF plus an offset within +-100 kHz: every chip within
// the quantization bound of the double-precision chip
void case_golay_offset(Bench &bench) {
  std::vector<int> code_a, code_b;
  golay_pair(7, code_a, code_b);
  const int trials = 16;
  // each sample is within 1/2 of the tone, which moves a rail sum by at most
  // sum |g(t) a(k)| / 2 before the output shift, and the output adds 1/2
  double rail_weight_i = 0, rail_weight_q = 0;
  for (int start = 0; start < LO_PERIOD; start++) {
    int sum_i = 0, sum_q = 0;
    for (int t = 0; t < CHIP; t++) {
      sum_i += std::abs(KERNEL[t] * LO_I[(start + t) % LO_PERIOD]);
      sum_q += std::abs(KERNEL[t] * LO_Q[(start + t) % LO_PERIOD]);
    }
    rail_weight_i = std::max<double>(rail_weight_i, sum_i);
    rail_weight_q = std::max<double>(rail_weight_q, sum_q * Q_SCALE / double(int64_t{1} << (Q_SHIFT - I_SHIFT)));
  }
  const double bound_i = rail_weight_i / 2 / (1 << I_SHIFT) + 0.5;
  const double bound_q = rail_weight_q / 2 / (1 << I_SHIFT) + 0.5;
  double worst_i = 0, worst_q = 0, square_sum = 0;
  double gain_low = 1e9, gain_high = 0;
  uint64_t chips_checked = 0;
  for (int trial = 0; trial < trials; trial++) {
    const std::vector<int> &code = (trial & 1) ? code_b : code_a;
    double amplitude = uniform_real(500, 8191);
    double phase = uniform_real(0, 2 * M_PI);
    double offset_hz = trial == 0 ? 0.0 : trial == 1 ? 100e3 : trial == 2 ? -100e3 : uniform_real(-100e3, 100e3);
    double step = 2 * M_PI / LO_PERIOD + 2 * M_PI * offset_hz / FS_HZ;
    bench.reset(uniform(1, 3));
    uint64_t origin = bench.clock;
    bench.idle(uniform(0, 20));
    Inputs launch;
    launch.launch = true;
    launch.delay = unsigned(uniform(0, 12) * CHIP + trial % CHIP);
    uint64_t start = bench.clock + launch.delay;
    uint64_t end = start + CHIP * code.size();
    auto sample_at = [&](uint64_t clock) {
      if (clock < start || clock >= end) return 0;
      int chip = code[(clock - start) / CHIP];
      return int(std::lround(chip * amplitude * std::cos(step * double(clock - origin) + phase)));
    };
    size_t before = bench.seen.size();
    launch.sample = sample_at(bench.clock);
    bench.cycle(launch);
    while (bench.clock < end + 80) bench.idle(1, sample_at(bench.clock));

    std::vector<Dump> on_time;
    for (size_t n = before; n < bench.seen.size(); n++) {
      if (!bench.seen[n].mid && bench.seen[n].window >= start) on_time.push_back(bench.seen[n]);
    }
    check(on_time.size() >= code.size() + 4, "trial %d: %zu chips out", trial, on_time.size());
    if (on_time.size() < code.size() + 4) continue;
    check(on_time[0].first && on_time[0].window == start, "trial %d: chip 0 not marked", trial);

    // the wanted term of chip m: b A exp(j (delta (s + 8m - c0) + phi)) sum g(t) exp(j delta t) / 8
    double delta = 2 * M_PI * offset_hz / FS_HZ;
    double kernel_re = 0, kernel_im = 0;
    for (int t = 0; t < CHIP; t++) {
      kernel_re += KERNEL[t] * std::cos(delta * t);
      kernel_im += KERNEL[t] * std::sin(delta * t);
    }
    double trial_worst = 0;
    for (size_t m = 0; m < on_time.size(); m++) {
      double want_i = 0, want_q = 0;
      if (m < code.size()) {
        double angle = delta * double(start + CHIP * m - origin) + phase;
        double scale = code[m] * amplitude / (1 << I_SHIFT);
        want_i = scale * (std::cos(angle) * kernel_re - std::sin(angle) * kernel_im);
        want_q = scale * (std::cos(angle) * kernel_im + std::sin(angle) * kernel_re);
        double gain = std::hypot(on_time[m].i, on_time[m].q) / amplitude;
        gain_low = std::min(gain_low, gain);
        gain_high = std::max(gain_high, gain);
      }
      // the offset estimate that the unit removes, through the mixer and kernel
      for (int t = 0; t < CHIP && QUARTER; t++) {
        uint64_t clock = on_time[m].window + t;
        int lo = lo_index(origin, clock);
        double removed = bench.model.removed_at(clock);
        want_i -= KERNEL[t] * LO_I[lo] * removed / (1 << I_SHIFT);
        want_q -= KERNEL[t] * LO_Q[lo] * removed / (1 << I_SHIFT);
      }
      double error_i = on_time[m].i - want_i;
      double error_q = on_time[m].q - want_q;
      check(std::fabs(error_i) <= bound_i && std::fabs(error_q) <= bound_q,
            "trial %d chip %zu: (%d, %d), double-precision chip (%.2f, %.2f)", trial, m, on_time[m].i, on_time[m].q,
            want_i, want_q);
      check(on_time[m].first == (m == 0), "trial %d chip %zu: o_first %d", trial, m, on_time[m].first);
      worst_i = std::max(worst_i, std::fabs(error_i));
      worst_q = std::max(worst_q, std::fabs(error_q));
      trial_worst = std::max(trial_worst, std::hypot(error_i, error_q));
      square_sum += error_i * error_i + error_q * error_q;
      chips_checked++;
    }
    if (offset_hz == 0.0) {
      // on the IF exactly, every chip is the code times chip 0
      for (size_t m = 0; m < code.size(); m++) {
        check(on_time[m].i == code[m] * code[0] * on_time[0].i && on_time[m].q == code[m] * code[0] * on_time[0].q,
              "trial %d chip %zu: (%d, %d), not the code times chip 0", trial, m, on_time[m].i, on_time[m].q);
      }
    }
    if (trial < 4) {
      std::printf("trial %d: A %.0f, offset %+.1f kHz, largest error %.3f LSB\n", trial, amplitude,
                  offset_hz / 1e3, trial_worst);
    }
  }
  std::printf("%d codes of %zu chips, offsets within 100 kHz: largest error against the double-precision chip "
              "%.3f (I) and %.3f (Q) LSB, bound %.3f and %.3f, rms %.3f LSB per rail\n",
              trials, code_a.size(), worst_i, worst_q, bound_i, bound_q,
              std::sqrt(square_sum / (2.0 * double(chips_checked))));
  std::printf("|o|/A over the code chips %.5f to %.5f\n", gain_low, gain_high);
  summary(bench);
}

// full scale, clipping and odd symmetry
void case_fullscale(Bench &bench) {
  // patterns that follow the signs of the kernel times the LO
  bench.reset(2);
  uint64_t origin = bench.clock;
  Inputs launch;
  launch.launch = true;
  launch.delay = 5;
  uint64_t start = bench.clock + launch.delay;
  bench.cycle(launch);
  int chips = 4 * LO_PERIOD * 4;
  while (bench.clock < start + uint64_t(CHIP * chips)) {
    uint64_t offset = bench.clock - start;
    int chip = int(offset / CHIP);
    int t = int(offset % CHIP);
    int lo = lo_index(origin, bench.clock);
    int weight = KERNEL[t] * ((chip / 2) % 2 == 0 ? LO_I[lo] : LO_Q[lo]);
    bool negative = chip % 2 == 1;
    int sample = 0;
    if (bench.clock < start) {
      sample = 0;
    } else if (weight == 0) {
      sample = uniform(SAMPLE_MIN, SAMPLE_MAX);
    } else {
      sample = ((weight > 0) != negative) ? SAMPLE_MAX : SAMPLE_MIN;
    }
    bench.idle(1, sample);
  }
  bench.idle(40);
  std::printf("worst-case square wave: largest |o_i| %d (page %d), |o_q| %d (page %d)\n", bench.largest_i,
              LARGEST_I, bench.largest_q, LARGEST_Q);
  if (QUARTER) {
    // the removed estimate adds up to 3 per LSB on a rail, within the page's bound for any input
    int spread = int(3 * bench.model.largest_estimate);
    std::printf("largest removed offset estimate %lld LSB\n", (long long)bench.model.largest_estimate);
    check(bench.largest_i >= LARGEST_I && bench.largest_i <= std::min(LARGEST_I + spread, 30716),
          "largest I output %d", bench.largest_i);
    check(bench.largest_q >= LARGEST_Q && bench.largest_q <= std::min(LARGEST_Q + spread, 30716),
          "largest Q output %d", bench.largest_q);
  } else {
    check(bench.largest_i == LARGEST_I, "largest I output %d", bench.largest_i);
    check(bench.largest_q == LARGEST_Q, "largest Q output %d", bench.largest_q);
  }

  // clipped sine with chips, three times full scale
  launch.delay = 3;
  bench.cycle(launch);
  double phase = uniform_real(0, 2 * M_PI);
  for (int n = 0; n < 4000; n++) {
    int sign = ((bench.clock / CHIP) % 3 == 0) ? -1 : 1;
    bench.idle(1, clip(sign * 3.0 * SAMPLE_MAX * std::cos(if_angle(lo_index(origin, bench.clock)) + phase)));
  }

  // odd symmetry: one stream, then its negation from the same reset
  std::vector<Inputs> stream;
  for (int n = 0; n < 20000; n++) {
    Inputs in;
    in.sample = uniform(-SAMPLE_MAX, SAMPLE_MAX);
    if (n % 700 == 10) {
      in.launch = true;
      in.delay = unsigned(uniform(0, 50));
    }
    stream.push_back(in);
  }
  std::vector<Dump> passes[2];
  for (int pass = 0; pass < 2; pass++) {
    bench.reset(2);
    uint64_t base = bench.clock;
    size_t before = bench.seen.size();
    for (Inputs in : stream) {
      if (pass) in.sample = -in.sample;
      bench.cycle(in);
    }
    bench.idle(40);
    for (size_t n = before; n < bench.seen.size(); n++) {
      Dump dump = bench.seen[n];
      dump.clock -= base;
      passes[pass].push_back(dump);
    }
  }
  check(passes[0].size() == passes[1].size() && !passes[0].empty(), "odd symmetry: %zu and %zu dumps",
        passes[0].size(), passes[1].size());
  size_t equal_opposite = 0;
  for (size_t n = 0; n < std::min(passes[0].size(), passes[1].size()); n++) {
    const Dump &a = passes[0][n];
    const Dump &b = passes[1][n];
    bool ok = a.clock == b.clock && a.first == b.first && a.mid == b.mid && a.i == -b.i && a.q == -b.q;
    check(ok, "odd symmetry dump %zu: (%d, %d) and (%d, %d)", n, a.i, a.q, b.i, b.q);
    equal_opposite += ok;
  }
  std::printf("negated input: %zu of %zu dumps exactly negated\n", equal_opposite, passes[0].size());
  summary(bench);
}

// one full-scale sample at a chosen place, flagged by exactly the on-time dump
// whose window holds it
struct ClipTally {
  uint64_t flagged[CHIP][2] = {};
  uint64_t between = 0;
  uint64_t inside_rail = 0;
  uint64_t dropped = 0;
};

void check_clip_dumps(const Bench &bench, size_t from, uint64_t hit, bool full_scale, int rail, ClipTally &tally) {
  bool covered = false;
  for (size_t n = from; n < bench.seen.size(); n++) {
    const Dump &dump = bench.seen[n];
    if (dump.mid) continue;
    bool inside = hit >= dump.window && hit < dump.window + CHIP;
    covered |= inside;
    check(dump.clip == (full_scale && inside), "sample %llu at %d: window %llu o_clip %d", (unsigned long long)hit,
          full_scale ? (rail ? SAMPLE_MIN : SAMPLE_MAX) : (rail ? SAMPLE_MIN + 1 : SAMPLE_MAX - 1),
          (unsigned long long)dump.window, dump.clip);
    if (inside && full_scale && dump.clip) tally.flagged[hit - dump.window][rail]++;
    if (inside && !full_scale) tally.inside_rail++;
  }
  if (!covered) tally.dropped++;
}

int quiet_sample() { return uniform(SAMPLE_MIN + 1, SAMPLE_MAX - 1); }

// full scale at each window position and next to it, both rails, and around realignments
void case_clip(Bench &bench) {
  bench.reset(2);
  ClipTally tally;
  for (int trial = 0; trial < 240; trial++) {
    int position = -1 + trial % 10;
    int rail = (trial / 10) % 2;
    bool full_scale = (trial / 20) % 4 != 3;
    Inputs launch;
    launch.launch = true;
    launch.delay = unsigned(uniform(0, 20));
    launch.sample = quiet_sample();
    uint64_t start = bench.clock + launch.delay;
    size_t from = bench.seen.size();
    bench.cycle(launch);
    uint64_t window = start + uint64_t(CHIP * uniform(1, 6));
    uint64_t hit = window + position;
    int value = rail ? SAMPLE_MIN : SAMPLE_MAX;
    if (!full_scale) value += rail ? 1 : -1;
    while (bench.clock < window + 4 * CHIP) bench.idle(1, bench.clock == hit ? value : quiet_sample());
    bench.idle(LATENCY + 1, quiet_sample());
    check_clip_dumps(bench, from, hit, full_scale, rail, tally);
    if (position < 0 || position >= CHIP) tally.between++;
  }

  // a new start in mid-window drops the window that straddles it, so a full-scale
  // sample between the last old dump and the new start flags nothing
  for (int trial = 0; trial < 200; trial++) {
    Inputs first;
    first.launch = true;
    first.delay = unsigned(uniform(0, 10));
    first.sample = quiet_sample();
    uint64_t old_start = bench.clock + first.delay;
    size_t from = bench.seen.size();
    bench.cycle(first);
    while (bench.clock < old_start + 3 * CHIP + uint64_t(uniform(0, 7))) bench.idle(1, quiet_sample());
    Inputs second;
    second.launch = true;
    second.delay = unsigned(uniform(0, 12));
    second.sample = quiet_sample();
    uint64_t new_start = bench.clock + second.delay;
    int place = uniform(-int(second.delay), 9);
    uint64_t hit = new_start + place;
    int rail = trial % 2;
    int value = rail ? SAMPLE_MIN : SAMPLE_MAX;
    if (bench.clock == hit) second.sample = value;
    bench.cycle(second);
    while (bench.clock < new_start + 4 * CHIP) bench.idle(1, bench.clock == hit ? value : quiet_sample());
    bench.idle(LATENCY + 1, quiet_sample());
    check_clip_dumps(bench, from, hit, true, rail, tally);
  }
  bench.idle(64);
  summary(bench);
  std::printf("flagged at window positions 0 to 7, +8191 and -8192:");
  for (int p = 0; p < CHIP; p++) {
    std::printf(" %llu/%llu", (unsigned long long)tally.flagged[p][0], (unsigned long long)tally.flagged[p][1]);
  }
  std::printf("\nsamples next to the window %llu, one step inside the rails %llu, in dropped windows %llu\n",
              (unsigned long long)tally.between, (unsigned long long)tally.inside_rail,
              (unsigned long long)tally.dropped);
  for (int p = 0; p < CHIP; p++) {
    check(tally.flagged[p][0] >= 2 && tally.flagged[p][1] >= 2, "position %d: %llu and %llu flagged dumps", p,
          (unsigned long long)tally.flagged[p][0], (unsigned long long)tally.flagged[p][1]);
  }
  check(tally.inside_rail >= 20 && tally.dropped >= 10, "too few samples inside the rails or in dropped windows");
}

}  // namespace

// fs/4: a constant converter offset under a tone, removed ahead of the mixer
// with a time constant of 2^14 samples. The chips are compared with those of
// the tone alone, dumped by the formula of the unit page, and the residual
// with its exponential decay. Offsets of +-2047, inside that and beyond it,
// and the negated input from the same reset.
void case_offset(Bench &bench) {
  constexpr double TAU = 16384.0;
  const int offsets[] = {2047, -2047, 1000, -64, 3000, -3000};
  const double amplitude = 5000.0;
  for (int offset : offsets) {
    std::vector<std::vector<Dump>> runs;
    for (int sign : {1, -1}) {
      bench.reset(2);
      uint64_t origin = bench.clock;
      double phase = 0.7;
      auto tone = [&](uint64_t clock) {
        return int(std::lround(amplitude * std::cos(M_PI / 2 * double(clock - origin) + phase)));
      };
      size_t before = bench.seen.size();
      Inputs launch;
      launch.launch = true;
      launch.delay = 3;
      launch.sample = sign * (tone(bench.clock) + offset);
      bench.cycle(launch);
      while (bench.clock < origin + uint64_t(9 * TAU))
        bench.idle(1, sign * (tone(bench.clock) + offset));
      std::vector<Dump> on_time;
      for (size_t n = before; n < bench.seen.size(); n++)
        if (!bench.seen[n].mid) on_time.push_back(bench.seen[n]);
      runs.push_back(on_time);

      if (sign < 0) continue;
      // residual against the tone alone: 0.707 r on the rails, r = d e^(-t / tau)
      int kept = std::abs(offset) > OFFSET_LIMIT ? offset - (offset > 0 ? OFFSET_LIMIT : -OFFSET_LIMIT) : 0;
      double worst_late = 0, ratio_low = 1e9, ratio_high = 0;
      for (const Dump &dump : on_time) {
        int64_t sum_i = 0, sum_q = 0;
        for (int t = 0; t < CHIP; t++) {
          uint64_t clock = dump.window + t;
          int lo = int((clock - origin) % LO_PERIOD);
          int value = tone(clock);
          sum_i += int64_t{KERNEL[t]} * LO_I[lo] * value;
          sum_q += int64_t{KERNEL[t]} * LO_Q[lo] * value;
        }
        double error = std::hypot(dump.i - double(round_away(sum_i, I_SHIFT)),
                                  dump.q - double(round_away(sum_q, Q_SHIFT)));
        double t = double(dump.window - origin);
        // e follows d, and the clamp keeps what lies beyond 2047
        double residual = std::max<double>(std::abs(kept), std::abs(offset) * std::exp(-t / TAU));
        if (t >= 8 * TAU) worst_late = std::max(worst_late, std::fabs(error - 0.7071 * std::fabs(kept)));
        if (t >= 0.5 * TAU && t <= 3 * TAU && 0.7071 * residual >= 20) {
          double ratio = error / (0.7071 * residual);
          ratio_low = std::min(ratio_low, ratio);
          ratio_high = std::max(ratio_high, ratio);
        }
      }
      std::printf("offset %+5d: %zu chips, residual against 0.707 d e^(-t / 2^14) from 0.5 to 3 time "
                  "constants %.3f to %.3f, after 8 time constants within %.2f LSB of %.1f\n",
                  offset, on_time.size(), ratio_low, ratio_high, worst_late, 0.7071 * std::fabs(kept));
      check(on_time.size() > 9 * TAU / CHIP - 4, "offset %d: %zu chips", offset, on_time.size());
      check(ratio_low > 0.9 && ratio_high < 1.1,
            "offset %d: residual %.3f to %.3f of its exponential decay", offset, ratio_low, ratio_high);
      // at 8 time constants one LSB of the sample can be left (0.71 LSB out), and both rails round
      check(worst_late <= 2.5, "offset %d: %.2f LSB off the kept part after 8 time constants", offset,
            worst_late);
    }
    bool negated = runs[0].size() == runs[1].size();
    for (size_t n = 0; negated && n < runs[0].size(); n++)
      negated = runs[1][n].i == -runs[0][n].i && runs[1][n].q == -runs[0][n].q;
    check(negated, "offset %d: the negated input does not give the negated chips", offset);
  }
  summary(bench);
}

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::string name = "random";
  uint64_t seed = 1;
  int clocks = 200000;
  if (const char *arg = bench.context->commandArgsPlusMatch("case=")) {
    if (*arg) name = std::string(arg).substr(6);
  }
  if (const char *arg = bench.context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char *arg = bench.context->commandArgsPlusMatch("clocks=")) {
    if (*arg) clocks = std::atoi(arg + 8);
  }
  rng.seed(seed);
  std::printf("mth_ddc REFERENCE=%d case %s seed %llu\n", int(REFERENCE), name.c_str(), (unsigned long long)seed);

  if (name == "random") {
    case_random(bench, clocks, false);
  } else if (name == "reset") {
    case_random(bench, clocks, true);
  } else if (name == "realign") {
    case_realign(bench);
  } else if (name == "response") {
    case_response(bench);
  } else if (name == "golay") {
    case_golay(bench);
  } else if (name == "golay_offset") {
    case_golay_offset(bench);
  } else if (name == "fullscale") {
    case_fullscale(bench);
  } else if (name == "clip") {
    case_clip(bench);
  } else if (name == "offset" && QUARTER) {
    case_offset(bench);
  } else {
    check(false, "unknown case %s", name.c_str());
  }

  check(bench.compared > 0, "no dump was compared");
  uint64_t errors = sim_errors().count;
  std::printf("%s: %llu errors after %llu clocks\n", errors ? "FAIL" : "PASS", (unsigned long long)errors,
              (unsigned long long)bench.clock);
  return errors ? 1 : 0;
}
