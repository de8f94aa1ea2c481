#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

#include "mth_model.h"
#include "mth_model_laser.h"
#include "mth_model_scene.h"
#include "mth_model_stage.h"

using namespace mth;

namespace {

int failures = 0;
int checks = 0;
// failures of the accuracy scenes are kept apart, so that +part=core and
// +part=accuracy can pass or fail on their own
int accuracy_failures = 0;
bool in_accuracy = false;

void check(bool condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    if (in_accuracy) accuracy_failures++;
    std::printf("FAIL: %s\n", what);
  }
}

void test_golay() {
  for (unsigned log2 = CODE_LOG2_MIN; log2 <= CODE_LOG2_MAX; log2++) {
    std::vector<int> a = golay_code(false, log2);
    std::vector<int> b = golay_code(true, log2);
    unsigned length = 1u << log2;
    bool same = a.size() == length && b.size() == length;
    for (unsigned index = 0; index < length && same; index++)
      same = a[index] == golay_chip(false, log2, index) &&
             b[index] == golay_chip(true, log2, index);
    check(same, "golay recursion and chip function agree");

    bool complementary = true;
    for (unsigned shift = 0; shift < length; shift++) {
      long sum = 0;
      for (unsigned index = 0; index + shift < length; index++)
        sum += a[index] * a[index + shift] + b[index] * b[index + shift];
      complementary = complementary && sum == (shift == 0 ? 2L * length : 0L);
    }
    check(complementary, "A and B autocorrelations sum to 2N at lag 0 only");
  }
  std::vector<int> a = golay_code(false, 2);
  std::vector<int> b = golay_code(true, 2);
  check(a == std::vector<int>({1, 1, 1, -1}) && b == std::vector<int>({1, 1, -1, 1}),
        "four-chip A and B from the recursion text");
  std::printf("golay: codes of 64 to 512 chips complementary\n");
}

void test_lattice(std::mt19937 &generator) {
  std::uniform_int_distribution<int> value(-30000, 30000);
  for (unsigned log2 = CODE_LOG2_MIN; log2 <= 7; log2++) {
    std::vector<Cplx> x(300);
    for (Cplx &sample : x) sample = Cplx(value(generator), value(generator));
    std::vector<Cplx> corr_a;
    std::vector<Cplx> corr_b;
    golay_lattice(x, log2, corr_a, corr_b);
    check(corr_a == correlate(x, golay_code(false, log2)), "lattice A matches direct correlation");
    check(corr_b == correlate(x, golay_code(true, log2)), "lattice B matches direct correlation");
  }
  std::printf("lattice: matches direct chip correlation for 64 and 128 chips\n");
}

void test_bfp(std::mt19937 &generator) {
  std::uniform_int_distribution<int> exponent(0, CORR_W - 2);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  double worst = 0.0;
  bool symmetric = true;
  bool packed = true;
  for (int trial = 0; trial < 100000; trial++) {
    double scale = std::ldexp(1.0, exponent(generator));
    Cplx value(std::llround(unit(generator) * scale), std::llround(unit(generator) * scale));
    Bfp code = bfp_encode(value);
    Bfp negative = bfp_encode(-value);
    symmetric = symmetric && negative.mant_re == -code.mant_re &&
                negative.mant_im == -code.mant_im && negative.exp == code.exp;
    Bfp back = bfp_unpack(bfp_pack(code));
    packed = packed && back.mant_re == code.mant_re && back.mant_im == code.mant_im &&
             back.exp == code.exp;
    Cplx decoded = bfp_decode(code);
    double step = std::ldexp(1.0, static_cast<int>(code.exp));
    double error = std::max(std::fabs(static_cast<double>(decoded.real() - value.real())),
                            std::fabs(static_cast<double>(decoded.imag() - value.imag())));
    worst = std::max(worst, error / step);
  }
  check(symmetric, "block floating point is odd-symmetric");
  check(packed, "block floating point packs into 24 bits and back");
  // the clamp at 511 after a rounding carry can add half a step
  check(worst <= 1.0, "block floating point error within one step");
  std::printf("bfp: worst error %.3f of a mantissa step over 100000 values\n", worst);
}

void test_unwrap() {
  check(unwrap_increment(0, 1 << (PHASE_W - 1)) == -(1 << (PHASE_W - 1)),
        "a step of exactly pi reads as -pi");
  check(unwrap_increment(100, 99) == -1, "small negative step");
  check(unwrap_increment((1 << PHASE_W) - 1, 0) == 1, "step across the wrap");
  check(accumulate((1u << ACC_W) - 1, 1) == 0, "accumulator wraps at 24 bits");
  check(accumulate(0, -1) == (1u << ACC_W) - 1, "accumulator wraps below zero");
  unsigned acc = 0;
  for (int step = 0; step < 2000; step++) acc = highpass(acc, 100, 4);
  check(sign_extend(acc, ACC_W) >= 1600 && sign_extend(acc, ACC_W) < 1616,
        "high-pass settles at increment times 2^K");
  check(body_word(0x00abcd, true, 0x0d00) == (0x00abcdu | (1u << 24) | (5u << 25) | (11u << 28)),
        "body word fields");
  check(body_word(0xffffff, false, 0) == 0x00ffffffu && body_word(0, false, 1) == 0,
        "magnitude 0 and 1 give position 0");
  check(body_word(0, false, 3) == ((4u << 25) | (1u << 28)), "magnitude 3 gives e 1 and m 4");
  check(highpass_dither(1, 3) == 4 && highpass_dither(6, 3) == 3 && highpass_dither(5, 0) == 0,
        "dither is the bit-reversed frame count");
  bool decays = true;
  for (int start : {1000, -1000, 7, -7, 1, -1}) {
    unsigned value = static_cast<unsigned>(start) & ((1u << ACC_W) - 1);
    for (unsigned frame = 1; frame < 4000; frame++)
      value = highpass(value, 0, 4, highpass_dither(frame, 4));
    decays = decays && value == 0;
  }
  check(decays, "high-pass with zero input decays to exactly zero for either sign");
  std::printf("unwrap: increment, accumulator, high-pass and body word fields checked, "
              "high-pass settles at %lld\n",
              static_cast<long long>(sign_extend(acc, ACC_W)));
}

void test_derot(std::mt19937 &generator) {
  std::uniform_int_distribution<int> value(-32767, 32767);
  std::uniform_int_distribution<unsigned> angle(0, (1u << 18) - 1);
  bool odd = true;
  bool exact = true;
  double worst = 0.0;
  for (int trial = 0; trial < 200000; trial++) {
    Cplx sample(value(generator), value(generator));
    if (std::abs(CplxD(sample.real(), sample.imag())) > 32700.0) continue;
    unsigned turn = angle(generator);
    bool in_range = true;
    Cplx out = rotate(sample, turn, &in_range);
    Cplx negated = rotate(-sample, turn, nullptr);
    odd = odd && negated == -out;
    exact = exact && in_range;
    CplxD ideal = CplxD(sample.real(), sample.imag()) * 1.000278 *
                  std::polar(1.0, 2.0 * M_PI * turn / (1 << 18));
    worst = std::max(worst, std::abs(CplxD(out.real(), out.imag()) - ideal));
  }
  check(odd, "rotator is odd-symmetric");
  check(exact, "rotator adds stay within 22 bits");
  // 16 arctangents rounded to 2^-18 turn can add up to 1.9e-4 rad
  check(worst < 6.5, "rotator within its angle-table error of an exact rotation");
  check(derot_angle(0, 12345) == 0 && derot_angle(1, 1 << 6) == (1u << 18) - 1 + 1 - 1 &&
            derot_angle(1, 96) == ((1u << 24) - 64) >> 6,
        "NCO angle rounds to nearest");
  check(atan_turns(0) == (int64_t{1} << 29), "arctangent of 1 is an eighth of a turn");
  std::printf("derot: worst %.3f LSB against an exact rotation, odd-symmetric\n", worst);
}

void test_ddc(std::mt19937 &generator) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  double worst = 0.0;
  for (int trial = 0; trial < 200; trial++) {
    double amplitude = 8000.0 * fraction(generator);
    double phase = 2.0 * M_PI * fraction(generator);
    SampleSource tone = [&](uint64_t clock, int) {
      return static_cast<int>(
          std::lround(amplitude * std::cos(M_PI * static_cast<double>(clock % 6) / 3.0 + phase)));
    };
    Cplx out = ddc_window(tone, 1, 1000 + trial, nullptr);
    CplxD expected = std::polar(3.0 * amplitude, phase);
    // input rounding reaches the output as up to 3 LSB per rail
    worst = std::max(worst, std::abs(CplxD(out.real(), out.imag()) - expected) /
                                (4.5 + 3e-4 * amplitude));
  }
  check(worst <= 1.0, "tone at fs/6 comes out as 3A exp(j phi)");

  bool same = true;
  bool odd = true;
  for (int trial = 0; trial < 100; trial++) {
    double amplitude = 9000.0 * fraction(generator);
    double phase = 2.0 * M_PI * fraction(generator);
    int sign = trial % 2 ? -1 : 1;
    Cplx first;
    for (uint64_t start = 600; start < 606; start++) {
      SampleSource chip = [&](uint64_t clock, int) {
        if (clock < start || clock >= start + CHIP_SAMPLES) return 0;
        double value =
            sign * amplitude * std::cos(M_PI * static_cast<double>(clock % 6) / 3.0 + phase);
        long rounded = std::lround(value);
        return static_cast<int>(std::max(-8192L, std::min(8191L, rounded)));
      };
      SampleSource negated = [&](uint64_t clock, int lane) { return -chip(clock, lane); };
      Cplx out = ddc_window(chip, 1, start, nullptr);
      if (start == 600) first = out;
      same = same && out == first;
      if (amplitude < 8191.0) odd = odd && ddc_window(negated, 1, start, nullptr) == -out;
    }
  }
  check(same, "a quantized chip gives the same dump at every LO phase");

  // square waves on the signs of the kernel and LO give the largest outputs
  static const int kernel[CHIP_SAMPLES] = {1, 3, 4, 4, 4, 4, 3, 1};
  static const int lo_i[IF_PERIOD] = {2, 1, -1, -2, -1, 1};
  static const int lo_q[IF_PERIOD] = {0, -1, -1, 0, 1, 1};
  int64_t largest_i = 0;
  int64_t largest_q = 0;
  for (uint64_t start = 600; start < 606; start++) {
    for (int rail = 0; rail < 2; rail++) {
      SampleSource square = [&](uint64_t clock, int) {
        int weight = kernel[(clock - start) % CHIP_SAMPLES] *
                     (rail ? lo_q[clock % IF_PERIOD] : lo_i[clock % IF_PERIOD]);
        return weight > 0 ? 8191 : (weight < 0 ? -8192 : 0);
      };
      Cplx out = ddc_window(square, 1, start, nullptr);
      largest_i = std::max<int64_t>(largest_i, std::abs(out.real()));
      largest_q = std::max<int64_t>(largest_q, std::abs(out.imag()));
    }
  }
  check(largest_i == 32766 && largest_q == 28382, "largest outputs as specified");
  check(odd, "ddc is odd-symmetric");
  std::printf("ddc: worst tone error %.2f of its bound, dump independent of the LO phase, "
              "largest outputs %lld and %lld\n",
              worst, static_cast<long long>(largest_i), static_cast<long long>(largest_q));
}

void test_ddc_aux(std::mt19937 &generator) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  auto quarter = [](uint64_t clock) { return M_PI * static_cast<double>(clock % 4) / 2.0; };
  double worst = 0.0;
  bool same = true;
  bool odd = true;
  for (int trial = 0; trial < 200; trial++) {
    double amplitude = 8000.0 * fraction(generator);
    double phase = 2.0 * M_PI * fraction(generator);
    SampleSource tone = [&](uint64_t clock, int) {
      return static_cast<int>(std::lround(amplitude * std::cos(quarter(clock) + phase)));
    };
    SampleSource negated = [&](uint64_t clock, int lane) { return -tone(clock, lane); };
    Cplx first = ddc_window(tone, 5, 1000, nullptr, Mixer::FS4);
    for (uint64_t start = 1000; start < 1004; start++) {
      Cplx out = ddc_window(tone, 5, start, nullptr, Mixer::FS4);
      CplxD expected = std::polar(3.0 * amplitude, phase);
      // a rounded fs/4 tone is still an exact tone, so only its own rounding shows
      worst = std::max(worst, std::abs(CplxD(out.real(), out.imag()) - expected) / 3.0);
      same = same && out == first;
      odd = odd && ddc_window(negated, 5, start, nullptr, Mixer::FS4) == -out;
    }
  }
  check(worst <= 1.0, "tone at fs/4 comes out as 3A exp(j phi) on both rails");
  check(same, "an fs/4 tone gives the same dump at every LO alignment");
  check(odd, "fs/4 ddc is odd-symmetric");

  // a constant input leaks as 0.707 d at every alignment
  bool offset = true;
  for (uint64_t start = 1000; start < 1004; start++) {
    SampleSource constant = [](uint64_t, int) { return 1000; };
    Cplx out = ddc_window(constant, 5, start, nullptr, Mixer::FS4);
    offset = offset && std::abs(std::abs(CplxD(out.real(), out.imag())) - 707.1) < 1.0;
  }
  check(offset, "constant input at fs/4 gives 0.707 of its value");

  int64_t largest = 0;
  static const int kernel[CHIP_SAMPLES] = {1, 3, 4, 4, 4, 4, 3, 1};
  static const int lo_i[4] = {2, 0, -2, 0};
  static const int lo_q[4] = {0, -2, 0, 2};
  for (uint64_t start = 600; start < 604; start++) {
    for (int rail = 0; rail < 2; rail++) {
      SampleSource square = [&](uint64_t clock, int) {
        int weight = kernel[(clock - start) % CHIP_SAMPLES] * (rail ? lo_q[clock % 4] : lo_i[clock % 4]);
        return weight > 0 ? 8191 : (weight < 0 ? -8192 : 0);
      };
      Cplx out = ddc_window(square, 5, start, nullptr, Mixer::FS4);
      largest = std::max<int64_t>(largest, std::abs(rail ? out.imag() : out.real()));
    }
  }
  check(largest == 24575, "largest fs/4 output as specified");

  // white converter noise reaches a chip with 84 / 16 of its variance, which
  // sets the aux noise of the optics model for an SNR per chip
  std::normal_distribution<double> gauss(0.0, 100.0);
  std::vector<int> noise(8 * 20000);
  for (int &sample : noise) sample = static_cast<int>(std::lround(gauss(generator)));
  SampleSource white = [&](uint64_t clock, int) { return noise[clock % noise.size()]; };
  double power = 0.0;
  for (uint64_t chip = 0; chip < 20000; chip++) {
    Cplx out = ddc_window(white, 5, 8 * chip, nullptr, Mixer::FS4);
    power += std::norm(CplxD(out.real(), out.imag())) / 20000.0;
  }
  double gain = power / (100.0 * 100.0);
  check(std::fabs(gain - 84.0 / 16.0) < 0.03 * 84.0 / 16.0,
        "white noise reaches an fs/4 chip with 84/16 of its variance");

  // the aux schedule mixes at fs/4 by default
  SampleSource tone = [&](uint64_t clock, int) {
    return static_cast<int>(std::lround(4000.0 * std::cos(quarter(clock) + 1.0)));
  };
  std::vector<AuxChip> chips = aux_chips(tone, 5, 203, 203 + 8 * 10);
  bool aux_gain = chips.size() == 10;
  for (const AuxChip &chip : chips)
    aux_gain = aux_gain && std::abs(std::abs(CplxD(chip.value.real(), chip.value.imag())) -
                                    12000.0) < 3.0;
  check(aux_gain, "aux chips of an fs/4 tone carry 3A");
  std::printf("ddc fs/4: worst tone error %.2f of its bound, same dump at every alignment, "
              "largest output %lld, noise gain %.3f (84/16 = 5.25)\n",
              worst, static_cast<long long>(largest), gain);
}

void test_average(std::mt19937 &generator) {
  std::uniform_int_distribution<int32_t> frequency(-(1 << 23), (1 << 23) - 1);
  std::uniform_int_distribution<int32_t> small(-5000, 5000);

  // a constant burst frequency is held exactly from the first update on
  FreqAverage constant;
  bool exact = true;
  for (int update = 0; update < 300; update++) {
    constant.update(-123457, 6);
    exact = exact && constant.value() == -123457LL * 32768 && constant.held() == -123457;
  }
  check(exact, "constant frequency held exactly");

  // ties of the held value away from zero, and the cumulative start
  FreqAverage up;
  FreqAverage down;
  up.update(1, 15);
  up.update(2, 15);
  down.update(-1, 15);
  down.update(-2, 15);
  check(up.value() == 49152 && up.held() == 2 && down.held() == -2,
        "average of 1 and 2 is 1.5, held as 2 and -2");

  // settled exactly at 2^k updates, count saturating
  FreqAverage count;
  count.launch(15);
  bool settled = true;
  for (unsigned update = 1; update <= 70000; update++) {
    count.update(small(generator), 15);
    unsigned n = std::min(update, 65535u);
    settled = settled && count.count() == n && count.settled(15) == (n >= 32768) &&
              count.settled(4) == (n >= 16) && count.settled(0);
  }
  check(settled, "count saturates at 65535 and settles at 2^k");

  // odd symmetry and the distance to an exact recursion
  double worst = 0.0;
  bool odd = true;
  for (int trial = 0; trial < 20; trial++) {
    unsigned shift = static_cast<unsigned>(trial % 16);
    FreqAverage plus;
    FreqAverage minus;
    double exact_value = 0.0;
    for (unsigned update = 1; update <= 3000; update++) {
      int32_t f = trial % 2 ? frequency(generator) : small(generator);
      plus.update(f, shift);
      minus.update(-f, shift);
      unsigned log2 = 0;
      while ((2u << log2) <= update) log2++;
      double step = std::ldexp(1.0, -static_cast<int>(std::min(shift, log2)));
      exact_value += (static_cast<double>(f) * 32768.0 - exact_value) * step;
      odd = odd && minus.value() == -plus.value();
      worst = std::max(worst, std::fabs(static_cast<double>(plus.value()) - exact_value) /
                                  std::ldexp(1.0, static_cast<int>(shift)));
    }
  }
  check(odd, "average is odd-symmetric");
  check(worst <= 0.5, "average within half an LSB per unit of 2^k of the exact recursion");

  // the choice of an A launch
  FreqAverage few;
  few.launch(2);
  few.update(700, 2);
  few.update(900, 2);
  few.update(800, 2);
  HeldChoice early = held_choice(true, true, few, 2, 1234);
  few.update(600, 2);
  HeldChoice late = held_choice(true, true, few, 2, 1234);
  HeldChoice unlocked = held_choice(true, false, few, 2, 1234);
  HeldChoice disabled = held_choice(false, true, few, 2, 1234);
  check(!early.apply && early.freq == 1234, "unsettled average leaves the estimate");
  check(late.apply && late.freq == few.held(), "settled, locked and enabled holds the average");
  check(!unlocked.apply && unlocked.freq == 1234 && !disabled.apply && disabled.freq == 1234,
        "unlocked or disabled holds the estimate");
  HeldChoice changed = held_choice(true, true, few, 2, 1234, true);
  check(!changed.apply && changed.freq == 1234, "an A that changes LASER holds the estimate");

  // a change of shift at a launch restarts the count at 2^min(old, new), never higher
  FreqAverage shifted;
  shifted.launch(4);
  for (int update = 0; update < 40; update++) shifted.update(small(generator), 4);
  bool restart = shifted.count() == 40 && shifted.settled(4) && !shifted.settled(10);
  int64_t kept = shifted.value();
  shifted.launch(10);
  restart = restart && shifted.count() == 16 && shifted.value() == kept && !shifted.settled(10);
  for (int update = 0; update < 1008; update++) shifted.update(small(generator), 10);
  restart = restart && shifted.count() == 1024 && shifted.settled(10);
  shifted.launch(3);
  restart = restart && shifted.count() == 8 && shifted.settled(3);
  shifted.launch(3);
  restart = restart && shifted.count() == 8;
  FreqAverage raised;
  raised.launch(6);
  for (int update = 0; update < 64; update++) raised.update(small(generator), 6);
  // a bank that raises k before its launch restarts the count is not yet settled
  restart = restart && raised.settled(6) && !raised.settled(8) && !raised.settled(7);
  raised.launch(2);
  restart = restart && raised.count() == 4 && raised.settled(2);
  check(restart, "a changed shift restarts the count at 2^min(old, new) and keeps the average");

  // a change of LASER at a launch: BANDWIDTH differs or ENABLE rises, from 0 and 0 at reset
  LaserChange change;
  bool changes = change.launch(8, false) && !change.launch(8, false) && change.launch(8, true) &&
                 !change.launch(8, true) && !change.launch(8, false) && change.launch(9, false) &&
                 change.launch(2, false) && change.launch(2, true) && !change.launch(2, true);
  check(changes, "a change of LASER at a launch");
  std::printf("frequency average: exact for a constant, ties away from zero, worst %.3f of "
              "the recursion bound\n",
              worst);
}

void test_vector(std::mt19937 &generator) {
  std::uniform_int_distribution<int> value(-16384, 16384);
  double worst_phase = 0.0;
  double worst_gain = 0.0;
  bool exact = true;
  for (int trial = 0; trial < 100000; trial++) {
    Cplx z(value(generator), value(generator));
    bool in_range = true;
    vectoring(z, 26, &in_range);
    exact = exact && in_range;
    if (std::abs(CplxD(z.real(), z.imag())) < 4096.0) continue;
    PhaseOut out = vectoring(z, 26, nullptr);
    double turns = static_cast<double>(sign_extend(out.phase, PHASE_W)) / (1 << PHASE_W);
    double error = std::remainder(2.0 * M_PI * turns - std::arg(CplxD(z.real(), z.imag())),
                                  2.0 * M_PI);
    worst_phase = std::max(worst_phase, std::fabs(error));
    double gain = out.magnitude / (1.6467603 * std::abs(CplxD(z.real(), z.imag())));
    worst_gain = std::max(worst_gain, std::fabs(gain - 1.0));
  }
  for (int corner = 0; corner < 4; corner++) {
    bool in_range = true;
    vectoring(Cplx(corner & 1 ? 16384 : -16384, corner & 2 ? 16384 : -16384), 26, &in_range);
    exact = exact && in_range;
  }
  check(exact, "vectoring stays within 18 bits");
  PhaseOut negative_axis = vectoring(Cplx(-10000, 0), 27, nullptr);
  check(negative_axis.phase == (1u << (PHASE_W - 1)), "negative real axis gives -8192");
  check(worst_phase < 1.5 * 2.0 * M_PI / (1 << PHASE_W), "vectoring phase within 1.5 LSB");
  check(worst_gain < 1e-3, "vectoring magnitude carries the CORDIC gain");
  std::printf("vector: worst phase error %.3f mrad, worst gain error %.2e\n", worst_phase * 1e3,
              worst_gain);
}

void test_pair_quantize(std::mt19937 &generator) {
  std::uniform_int_distribution<int> exponent(0, CORR_W - 2);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  bool odd = true;
  bool in_range = true;
  double worst = 0.0;
  for (int trial = 0; trial < 100000; trial++) {
    double scale = std::ldexp(1.0, exponent(generator));
    Cplx value(std::llround(unit(generator) * scale), std::llround(unit(generator) * scale));
    double angle = M_PI * unit(generator);
    int c = static_cast<int>(std::lround(std::cos(angle) * 16384));
    int d = static_cast<int>(std::lround(std::sin(angle) * 16384));
    Bfp code = pair_quantize(value, c, d);
    Bfp negated = pair_quantize(-value, c, d);
    odd = odd && negated.mant_re == -code.mant_re && negated.mant_im == -code.mant_im &&
          negated.exp == code.exp;
    in_range = in_range && std::abs(code.mant_re) <= 511 && std::abs(code.mant_im) <= 511 &&
               code.exp <= 15;
    CplxD exact = CplxD(value.real(), value.imag()) * CplxD(c, d) / 16384.0;
    Cplx decoded = bfp_decode(code);
    double error = std::abs(CplxD(decoded.real(), decoded.imag()) - exact);
    // one mantissa step of 2^-9 of full scale per component, or 1 at E = 0
    worst = std::max(worst, error / std::max(1.0, std::ldexp(std::abs(exact), -8)));
  }
  check(odd, "rotated quantization is odd-symmetric");
  check(in_range, "mantissas within 511 and exponent within 15");
  check(worst <= 1.0, "rotated quantization within 2^-8 of the exact product");
  std::printf("pair quantize: worst error %.2f of its bound\n", worst);
}

void test_header() {
  Header header;
  header.pair = 0x89abcdef;
  header.outputs = 126;
  header.flags = FLAG_INIT | FLAG_HIGHPASS;
  header.ticks = 123456789;
  header.seconds = 42;
  header.freq = -12345;
  header.held_delay = 0x1234;
  header.epoch = 7;
  header.layout_epoch = 3;
  header.phase_a = 0xfedc;
  header.phase_b = 0x0123;
  header.phasor_re = 16384;
  header.phasor_im = -16384;
  Header back = Header::unpack(header.pack());
  check(back.pair == header.pair && back.outputs == header.outputs &&
            back.flags == header.flags && back.ticks == header.ticks &&
            back.seconds == header.seconds && back.freq == header.freq &&
            back.held_delay == header.held_delay && back.epoch == header.epoch &&
            back.layout_epoch == header.layout_epoch && back.phase_a == header.phase_a &&
            back.phase_b == header.phase_b && back.phasor_re == header.phasor_re &&
            back.phasor_im == header.phasor_im,
        "header packs and unpacks");
  check(header.pack()[2] >> 32 == 0x0307'1234ull && static_cast<uint32_t>(header.pack()[2]) ==
                                                         static_cast<uint32_t>(-12345),
        "beat 2 layout");
  Frame frame;
  frame.header = header;
  frame.body.assign(56, 0x11111111);
  check(frame.beats().size() == 32, "32 + 4 * 56 bytes pad to one burst");
  frame.body.assign(57, 0x11111111);
  std::vector<uint64_t> beats = frame.beats();
  check(beats.size() == 64 && beats[32] == 0x0000000011111111ull && beats[33] == 0,
        "57 words pad to two bursts, odd word in the lower half");
  std::printf("header: fields and padding checked\n");
}

void test_pairing() {
  PairTracker tracker;
  uint32_t shot = 0;
  auto launch = [&](uint32_t pair, bool code_b, unsigned epoch = 0, bool missing = false,
                    bool clipped = false, bool unlocked = false, uint32_t skip = 0) {
    LaunchInfo info;
    shot += 1 + skip;
    info.shot = shot;
    info.pair = pair;
    info.code_b = code_b;
    info.epoch = epoch;
    info.missing = missing;
    info.clipped = clipped;
    info.unlocked = unlocked;
    return tracker.launch(info);
  };
  using Events = std::vector<int>;
  check(launch(0, true).events == Events{EV_B_WITHOUT_A}, "B first after reset");
  check(launch(1, false).events.empty(), "A is held");
  check(launch(1, true).complete, "A then B completes");
  launch(2, false);
  check(launch(3, false).events == Events{EV_A_WITHOUT_B}, "A followed by A");
  check(launch(4, true).events == Events({EV_A_WITHOUT_B, EV_B_WITHOUT_A}),
        "B of another pair: A and B counted apart");
  launch(5, false, 0, false, true, true);
  check(launch(5, true, 0, true).events == Events{EV_MISSING}, "lowest cause counted once");
  launch(6, false, 0, false, false, true);
  check(launch(6, true).events == Events{EV_UNLOCKED}, "A launched unlocked");
  launch(7, false, 1, false, true);
  check(launch(8, false, 1).events == Events{EV_CLIPPED}, "clipped A followed by A");
  check(launch(8, true, 2).events == Events{EV_B_WITHOUT_A}, "epoch differs within a pair");
  launch(9, false, 2, false, false, true);
  check(launch(9, true, 3, false, true).events == Events{EV_CLIPPED},
        "epoch differs, lowest cause of both shots");
  launch(10, false, 3);
  check(launch(10, true, 3, false, false, false, 1).events == Events{EV_B_WITHOUT_A},
        "shot number not consecutive");
  check(launch(11, true, 3, false, false, true).events == Events{EV_B_WITHOUT_A},
        "unlocked is not a cause of a lone B");
  launch(12, false, 3);
  tracker.flush();
  check(launch(12, true, 3).events == Events{EV_B_WITHOUT_A}, "flushed A is not counted");
  const std::array<uint64_t, EV_COUNT> &counts = tracker.counts();
  check(counts[EV_B_WITHOUT_A] == 6 && counts[EV_A_WITHOUT_B] == 2 && counts[EV_MISSING] == 1 &&
            counts[EV_CLIPPED] == 2 && counts[EV_UNLOCKED] == 1,
        "pairing counters");
  std::printf("pairing: %llu B without A, %llu A without B, %llu clipped\n",
              static_cast<unsigned long long>(counts[EV_B_WITHOUT_A]),
              static_cast<unsigned long long>(counts[EV_A_WITHOUT_B]),
              static_cast<unsigned long long>(counts[EV_CLIPPED]));

  // launches after an origin, whose first launch may be an A or a B
  PairTracker origins;
  uint32_t number = 0;
  auto shot_of = [&](uint32_t pair, bool code_b, bool first, bool missing = false,
                     bool unlocked = false) {
    LaunchInfo info;
    info.shot = number++;
    info.pair = pair;
    info.code_b = code_b;
    info.first = first;
    info.missing = missing;
    info.unlocked = unlocked;
    return origins.launch(info);
  };
  shot_of(3, false, false);
  check(shot_of(3, true, false).complete, "pair before the origins completes");
  check(shot_of(0, false, true).events.empty(), "first A of an origin is held");
  check(shot_of(0, true, false).complete, "its B completes the pair");
  shot_of(0, false, true);
  check(shot_of(0, true, true).events == Events({EV_A_WITHOUT_B, EV_B_WITHOUT_A}),
        "first B after an A of the same pair number of an earlier origin");
  shot_of(4, false, false, false, true);
  check(shot_of(0, true, true).events == Events({EV_UNLOCKED, EV_B_WITHOUT_A}),
        "A of an earlier origin counted under its own cause");
  shot_of(5, false, false);
  check(shot_of(0, false, true).events == Events{EV_A_WITHOUT_B}, "A then the A of an origin");
  check(shot_of(1, true, false, true).events == Events({EV_A_WITHOUT_B, EV_MISSING}),
        "B of the next pair after a skipped point");
  check(shot_of(0, true, true).events == Events{EV_B_WITHOUT_A}, "first B with no A held");
  shot_of(1, false, false);
  check(shot_of(1, true, false).complete, "pair after the origins completes");
  const std::array<uint64_t, EV_COUNT> &origin_counts = origins.counts();
  check(origin_counts[EV_A_WITHOUT_B] == 3 && origin_counts[EV_UNLOCKED] == 1 &&
            origin_counts[EV_MISSING] == 1 && origin_counts[EV_B_WITHOUT_A] == 3,
        "counters of the launches after origins");
}

void test_single_bin(std::mt19937 &generator) {
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  unsigned worst_nonzero = 0;
  unsigned cases = 0;
  long sidelobes = 0;
  for (unsigned code_log2 = CODE_LOG2_MIN; code_log2 <= CODE_LOG2_MIN + 1; code_log2++) {
    for (unsigned offset = 0; offset < IF_PERIOD; offset++) {
      Config config = Config::reset_value(Variant::D);
      config.code_log2 = code_log2;
      config.bins = 96;
      config.round_trip = 256;
      Optics optics;
      optics.lanes.resize(sense_lanes(Variant::D));
      unsigned held_delay = 61 + offset;
      unsigned lag = 5 + 13 * offset;
      for (auto &lane : optics.lanes)
        lane.push_back({static_cast<double>(held_delay + CHIP_SAMPLES * lag),
                        std::polar(500.0 + 7000.0 * fraction(generator),
                                   2.0 * M_PI * fraction(generator))});
      PairControl control = make_pair(600 + offset, 6 * 500 + offset, held_delay);
      optics.launches.push_back({control.a.launch_clock, false, code_log2, 0.0});
      optics.launches.push_back({control.b.launch_clock, true, code_log2, 0.0});
      SampleSource source = [&](uint64_t clock, int lane) { return optics.sample(clock, lane); };

      BitModel model(Variant::D);
      ShotTrace a = model.shot(source, control.a, config);
      ShotTrace b = model.shot(source, control.b, config);
      std::vector<std::vector<Cplx>> bins = model.pair_bins(a, b, control, config);
      unsigned nonzero = 0;
      bool at_lag = true;
      for (size_t lane = 0; lane < bins.size(); lane++) {
        for (unsigned bin = 0; bin < config.bins; bin++) {
          if (bins[lane][bin] != Cplx(0, 0)) {
            nonzero++;
            at_lag = at_lag && bin == lag;
          }
          if (bin != lag && a.bins[lane][bin] != Cplx(0, 0)) sidelobes++;
        }
      }
      check(nonzero == bins.size() && at_lag, "isolated reflector gives one nonzero bin per lane");
      worst_nonzero = std::max(worst_nonzero, nonzero);
      cases++;
    }
  }
  check(sidelobes > 0, "A alone has sidelobes");
  std::printf("single bin: at most %u nonzero lane bins over 4 lanes after A plus B in %u cases, "
              "%ld nonzero sidelobe bins in A alone\n",
              worst_nonzero, cases, sidelobes);
}

void test_accuracy(std::mt19937 &generator, int trial, Selection selection,
                   AccuracyTally &checked, AccuracyTally &reported) {
  AccuracyScene scene;
  draw_accuracy_scene(generator, trial, scene);
  const Config &config = scene.config;
  const PairControl &control = scene.control;
  const Optics &optics = scene.optics;
  SampleSource source = [&](uint64_t clock, int lane) { return optics.sample(clock, lane); };

  BitModel model(Variant::D);
  DoubleModel reference(Variant::D);
  ShotTrace a = model.shot(source, control.a, config);
  ShotTrace b = model.shot(source, control.b, config);
  std::vector<PhaseOut> bit_true = model.phase(model.pair_bins(a, b, control, config), config);
  std::vector<std::vector<CplxD>> sums = reference.pair_bins(source, control, config);
  std::vector<DoubleOut> exact = reference.phase(sums, config);
  std::vector<std::vector<double>> amplitudes = reference.amplitudes(sums, config);
  Selection other = selection == Selection::BINS ? Selection::OUTPUTS : Selection::BINS;
  Accuracy accuracy = phase_accuracy(bit_true, exact, amplitudes, config, Variant::D, selection);
  Accuracy second = phase_accuracy(bit_true, exact, amplitudes, config, Variant::D, other);
  checked.add(accuracy);
  reported.add(second);
  check(accuracy.used > accuracy.total / 2,
        selection == Selection::BINS
            ? "most outputs with both bins above a tenth of the fiber mean"
            : "most outputs above a tenth of the fiber's mean output magnitude");
  check(accuracy.rms_rad < 2e-3, "bit-true phase within 2 mrad rms of the double model");
  std::printf("accuracy: %u chips, gauge %2u, offset %+6.1f kHz: %.3f mrad rms, %.3f mrad max "
              "over %u of %u outputs by %s (by %s %.3f mrad rms, %.3f max over %u)\n",
              config.code_length(), config.gauge, optics.if_offset * 480e3,
              accuracy.rms_rad * 1e3, accuracy.max_rad * 1e3, accuracy.used, accuracy.total,
              selection_name(selection), selection_name(other), second.rms_rad * 1e3,
              second.max_rad * 1e3, second.used);
}

void test_frame_flow() {
  Config config = Config::reset_value(Variant::D);
  config.bins = 40;
  config.gauge = 2;
  config.layout_epoch = 1;
  Optics optics;
  optics.lanes.resize(sense_lanes(Variant::D));
  for (auto &lane : optics.lanes) lane.push_back({64.0 + 8 * 10, std::polar(2000.0, 0.3)});
  BitModel model(Variant::D);
  std::vector<Frame> frames;
  for (unsigned pair = 0; pair < 3; pair++) {
    PairControl control = make_pair(1200 + 6000 * pair, 3000, 64);
    control.pair = pair;
    control.layout_epoch = config.layout_epoch;
    control.b.ref_failed = pair == 2;
    optics.launches.push_back({control.a.launch_clock, false, config.code_log2, 0.0});
    optics.launches.push_back({control.b.launch_clock, true, config.code_log2, 0.0});
    SampleSource source = [&](uint64_t clock, int lane) { return optics.sample(clock, lane); };
    frames.push_back(model.frame(source, control, config));
  }
  unsigned outputs = 2 * (config.bins - config.gauge);
  check(frames[0].body.size() == outputs && frames[0].header.outputs == outputs,
        "D output count is fibers times bins minus gauge");
  check((frames[0].header.flags & FLAG_INIT) && !(frames[1].header.flags & FLAG_INIT),
        "first pair of a layout initializes");
  Header back = Header::unpack(frames[2].header.pack());
  check(back.outputs == outputs && back.pair == 2 && back.layout_epoch == 1 &&
            back.phasor_re == (1 << PHASOR_FRAC) && (back.flags & FLAG_REF_FAULT) &&
            !(back.flags & FLAG_LOST_LOCK),
        "frame header from the pair control");
  bool zero = true;
  for (const Frame &frame : frames)
    for (uint32_t word : frame.body) zero = zero && (word & 0xffffff) == 0;
  check(zero, "static scene gives zero increments");
  std::printf("frames: %zu frames of %u words, first marked as initialization\n", frames.size(),
              outputs);

  // a frame lost after unwrap: increments unknown once, accumulators until
  // the next initialization
  std::vector<PhaseOut> phases(4);
  PairControl control;
  control.layout_epoch = 9;
  Config increments = config;
  Config accumulated = config;
  accumulated.accumulate = true;
  BitModel lost(Variant::D);
  bool first_init = lost.pack(phases, control, increments).body_known;
  lost.lose_unwrap_state();
  bool after_loss = lost.pack(phases, control, increments).body_known;
  bool recovered = lost.pack(phases, control, increments).body_known;
  lost.lose_unwrap_state();
  lost.pack(phases, control, accumulated);
  bool accumulator_lost = lost.pack(phases, control, accumulated).body_known;
  control.layout_epoch = 10;
  bool reinitialized = lost.pack(phases, control, accumulated).body_known;
  check(first_init && !after_loss && recovered && !accumulator_lost && reinitialized,
        "lost frames mark exactly the words that depend on them");
}

// pairs a multiple of 6 clocks apart, strained scatterers from one lag on
struct StrainRun {
  double rms = 0.0;         // accumulated phase against the strain
  double double_rms = 0.0;  // same for the double model
  double worst = 0.0;
  unsigned used = 0;
  bool exact_step = true;
};

StrainRun run_strain(std::mt19937 &generator, int scene) {
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  Config config = Config::reset_value(Variant::D);
  config.bins = 160;
  config.round_trip = 256;
  config.gauge = scene == 0 ? 10 : 8;
  config.accumulate = true;
  config.layout_epoch = 5;
  Optics optics;
  optics.lanes.resize(sense_lanes(Variant::D));
  unsigned held_delay = 64;
  unsigned strain_lag = 80;
  optics.strain_delay = held_delay + CHIP_SAMPLES * strain_lag;
  if (scene == 0) {
    for (auto &lane : optics.lanes) {
      for (double lag : {70.0, 80.0})
        lane.push_back({held_delay + CHIP_SAMPLES * lag,
                        CplxD(normal(generator), normal(generator)) * 900.0});
    }
  } else {
    optics.noise = 3.0;
    optics.noise_seed = static_cast<uint32_t>(generator());
    for (auto &lane : optics.lanes)
      for (unsigned lag = 0; lag < config.bins + 10; lag++)
        lane.push_back({held_delay + CHIP_SAMPLES * (lag + (scene == 2 ? fraction(generator) : 0)),
                        CplxD(normal(generator), normal(generator)) * 80.0});
  }
  BitModel model(Variant::D);
  DoubleModel reference(Variant::D);
  StrainRun run;
  double square = 0.0;
  double double_square = 0.0;
  std::vector<double> double_start;
  const unsigned pairs = 12;
  for (unsigned pair = 0; pair < pairs; pair++) {
    double strain = scene == 0 ? (pair >= 6 ? M_PI : 0.0) : 1.5 * std::sin(2.0 * M_PI * pair / 7.0);
    PairControl control = make_pair(1200 + 6 * 2000 * pair, 6 * 1000, held_delay);
    control.pair = pair;
    control.layout_epoch = config.layout_epoch;
    optics.launches.push_back({control.a.launch_clock, false, config.code_log2, 0.0, strain});
    optics.launches.push_back({control.b.launch_clock, true, config.code_log2, 0.0, strain});
    SampleSource source = [&](uint64_t clock, int lane) { return optics.sample(clock, lane); };
    Frame frame = model.frame(source, control, config);
    std::vector<DoubleOut> exact = reference.outputs(source, control, config);
    if (pair == 0)
      for (const DoubleOut &out : exact) double_start.push_back(out.phase);
    double mean = 0.0;
    for (const DoubleOut &out : exact) mean += out.magnitude / exact.size();
    for (size_t index = 0; index < frame.body.size(); index++) {
      unsigned bin = static_cast<unsigned>(index / 2);
      int64_t value = sign_extend(frame.body[index] & 0xffffff, ACC_W);
      if (scene == 0) {
        bool across = bin == 70;
        int64_t expected = (across && pair >= 6) ? -(1 << (PHASE_W - 1)) : 0;
        if (across) run.exact_step = run.exact_step && value == expected;
        continue;
      }
      // with scatterers between chips bin strain_lag is partly strained
      bool across = bin < strain_lag && bin + config.gauge > strain_lag;
      if (!across || exact[index].magnitude < 0.1 * mean) continue;
      double measured = value * 2.0 * M_PI / (1 << PHASE_W);
      double error = std::remainder(measured - strain, 2.0 * M_PI);
      double double_error =
          std::remainder(exact[index].phase - double_start[index] - strain, 2.0 * M_PI);
      run.worst = std::max(run.worst, std::fabs(error));
      square += error * error;
      double_square += double_error * double_error;
      run.used++;
    }
  }
  if (run.used) {
    run.rms = std::sqrt(square / run.used);
    run.double_rms = std::sqrt(double_square / run.used);
  }
  return run;
}

void test_strain(std::mt19937 &generator) {
  StrainRun step = run_strain(generator, 0);
  check(step.exact_step, "a pi step reads exactly -8192 and accumulates to -8192");
  std::printf("strain: pi step between two isolated reflectors exact over 12 pairs\n");

  StrainRun aligned = run_strain(generator, 1);
  check(aligned.used > 50, "strained outputs above a tenth of the mean");
  check(aligned.rms < 10e-3, "accumulated phase tracks the strain within 10 mrad rms");
  std::printf("strain: scatterers on chip boundaries, 1.5 rad strain over %u outputs, "
              "%.3f mrad rms (double model %.3f), %.3f mrad worst\n",
              aligned.used, aligned.rms * 1e3, aligned.double_rms * 1e3, aligned.worst * 1e3);

  // Scatterers between chip boundaries leave an fs/3 image term in every
  // bin. No bound is specified for them, so only the two models are compared.
  StrainRun rayleigh = run_strain(generator, 2);
  check(std::fabs(rayleigh.rms - rayleigh.double_rms) < 2e-3,
        "bit-true and double strain errors agree within 2 mrad rms");
  std::printf("strain: scatterers between chip boundaries, 1.5 rad strain over %u outputs, "
              "%.3f mrad rms (double model %.3f), %.3f mrad worst\n",
              rayleigh.used, rayleigh.rms * 1e3, rayleigh.double_rms * 1e3, rayleigh.worst * 1e3);
}

// bank words, commit checks 8, 13 and 14, the layout rule and the period
// fields of output decimation
void test_decimation_bank() {
  Config config = Config::reset_value(Variant::D);
  check(config.decimate_pairs == 1 && config.decimate_bins == 1, "M and K reset to 1");
  config.write(0x84, 0xfffffe00 | 256);
  config.write(0x88, 0xffffffe0 | 16);
  check(config.read(0x84) == 256 && config.read(0x88) == 16, "bank words 0x84 and 0x88");
  config.write(0x84, 0x3ff);
  check(config.read(0x84) == 0x1ff, "DECIMATE_PAIRS holds 9 bits");

  check(period_index(517, config) == 517 % 511 && period_end(0, Config()) && period_end(77, Config()),
        "p mod M, and every pair ends its period at M of 1");
  Config four = Config();
  four.decimate_pairs = 4;
  check(!period_end(0, four) && !period_end(2, four) && period_end(3, four) && period_end(7, four) &&
            period_index(6, four) == 2,
        "pair 3 mod 4 ends its period");

  Config bank = Config::reset_value(Variant::D);
  bool pairs_ok = true;
  for (unsigned m : {1u, 2u, 255u, 256u}) {
    bank.decimate_pairs = m;
    pairs_ok = pairs_ok && decimate_pairs_valid(bank);
  }
  for (unsigned m : {0u, 257u, 511u}) {
    bank.decimate_pairs = m;
    pairs_ok = pairs_ok && !decimate_pairs_valid(bank);
  }
  check(pairs_ok, "check 13 takes M of 1 to 256");
  bank = Config::reset_value(Variant::D);
  bool bins_ok = true;
  for (unsigned k = 0; k < 32; k++) {
    bank.decimate_bins = k;
    bool power = k == 1 || k == 2 || k == 4 || k == 8 || k == 16;
    bins_ok = bins_ok && decimate_bins_valid(bank, Variant::D) == power &&
              decimate_bins_valid(bank, Variant::S) == (k == 1);
  }
  bank.bins = 20;
  bank.gauge = 4;
  bank.decimate_bins = 16;
  bins_ok = bins_ok && decimate_bins_valid(bank, Variant::D);
  bank.gauge = 5;
  bins_ok = bins_ok && !decimate_bins_valid(bank, Variant::D);
  check(bins_ok, "check 14 takes K of 1, 2, 4, 8 or 16 with BINS - GAUGE at least K, S 1 only");

  // one fiber of 1,015 outputs fills a page with one trailer word
  bank = Config::reset_value(Variant::D);
  bank.fiber_enable = 1;
  bank.bins = 1016;
  bank.gauge = 1;
  bool fits_one = frame_fits(bank, Variant::D, 1);
  bank.decimate_pairs = 2;
  bool fits_two = frame_fits(bank, Variant::D, 1);
  bank.decimate_bins = 2;
  bool fits_summed = frame_fits(bank, Variant::D, 1) && frame_outputs(bank, Variant::D) == 507;
  bank.fiber_enable = 3;
  bank.decimate_bins = 1;
  bool fits_two_pages = frame_fits(bank, Variant::D, 2) && !frame_fits(bank, Variant::D, 1);
  Config s_bank = Config::reset_value(Variant::S);
  s_bank.decimate_pairs = 3;
  bool s_fits = frame_fits(s_bank, Variant::S, 1, 1014) && !frame_fits(s_bank, Variant::S, 1, 1015);
  check(fits_one && !fits_two && fits_summed && fits_two_pages && s_fits,
        "check 8 counts floor((BINS - GAUGE) / K) outputs per fiber and T trailer words");

  Config before = Config::reset_value(Variant::D);
  Config after = before;
  bool layout_ok = !layout_changes(before, after);
  after.decimate_pairs = 2;
  layout_ok = layout_ok && layout_changes(before, after);
  after = before;
  after.decimate_bins = 2;
  layout_ok = layout_ok && layout_changes(before, after);
  after = before;
  after.accumulate = true;
  layout_ok = layout_ok && !layout_changes(before, after);
  before.decimate_pairs = after.decimate_pairs = 8;
  layout_ok = layout_ok && layout_changes(before, after);
  after.accumulate = false;
  after.highpass = true;
  after.fade = 9;
  layout_ok = layout_ok && !layout_changes(before, after);
  after = before;
  after.bin_offset = 3;
  layout_ok = layout_ok && layout_changes(before, after);
  check(layout_ok, "layout epoch: M, K, and ACCUMULATE while the new M is above 1");
  std::printf("decimation: bank words, checks 8, 13 and 14, layout rule and periods checked\n");
}

// K-sum of mth_phase: groups of identical products keep the phase of one
// product and scale the magnitude by K, in both models
void test_bin_sum(std::mt19937 &generator) {
  // every component below 2^21 and the larger one of each bin at least
  // 2^20, so that every lane bin normalizes by the same shift and every
  // product has the same exponent
  std::uniform_int_distribution<int> large(1 << 20, (1 << 21) - 1);
  std::uniform_int_distribution<int> small(-(1 << 20) + 1, (1 << 20) - 1);
  std::uniform_int_distribution<int> sign(0, 1);
  Config config = Config::reset_value(Variant::D);
  config.bins = 40;
  config.gauge = 4;
  // lanes of period 4, so that every group of 4 and more bins holds the
  // same products
  std::vector<std::vector<Cplx>> bins(sense_lanes(Variant::D), std::vector<Cplx>(config.bins));
  std::vector<std::vector<CplxD>> double_bins(bins.size(), std::vector<CplxD>(config.bins));
  for (size_t lane = 0; lane < bins.size(); lane++) {
    std::vector<Cplx> period;
    for (int bin = 0; bin < 4; bin++) {
      int64_t re = large(generator) * (sign(generator) ? -1 : 1);
      int64_t im = small(generator);
      period.push_back(sign(generator) ? Cplx(re, im) : Cplx(im, re));
    }
    for (unsigned bin = 0; bin < config.bins; bin++) {
      bins[lane][bin] = period[bin % 4];
      double_bins[lane][bin] = CplxD(period[bin % 4].real(), period[bin % 4].imag());
    }
  }
  BitModel model(Variant::D);
  DoubleModel reference(Variant::D);
  std::vector<DoubleOut> exact_single = reference.phase(double_bins, config);
  bool same_phase = true;
  bool scaled = true;
  bool double_scaled = true;
  bool counts = true;
  Config four = config;
  four.decimate_bins = 4;
  std::vector<PhaseOut> quads = model.phase(bins, four);
  for (unsigned k : {2u, 4u, 8u, 16u}) {
    Config summed = config;
    summed.decimate_bins = k;
    std::vector<PhaseOut> outputs = model.phase(bins, summed);
    std::vector<DoubleOut> exact = reference.phase(double_bins, summed);
    counts = counts && outputs.size() == 2 * ((config.bins - config.gauge) / k) &&
             exact.size() == outputs.size() && frame_outputs(summed, Variant::D) == outputs.size();
    for (size_t index = 0; index < outputs.size(); index++) {
      size_t fiber = index % 2;
      size_t group = index / 2;
      CplxD sum = 0.0;
      for (unsigned bin = 0; bin < k; bin++) {
        const DoubleOut &one = exact_single[2 * (group * k + bin) + fiber];
        sum += std::polar(one.magnitude, one.phase);
      }
      double_scaled = double_scaled &&
                      std::fabs(std::remainder(std::arg(sum) - exact[index].phase, 2 * M_PI)) < 1e-9 &&
                      std::fabs(std::abs(sum) - exact[index].magnitude) <= 1e-9 * std::abs(sum);
      if (k < 4) continue;
      // a sum of k/4 equal groups of exactly added products: the phase
      // holds and the magnitude scales within the rounding of the last shift
      const PhaseOut &quad = quads[fiber];
      same_phase = same_phase && outputs[index].phase == quad.phase;
      double expected = quad.magnitude * (k / 4.0);
      scaled = scaled && (outputs[index].magnitude == 65535 ||
                          std::fabs(outputs[index].magnitude - expected) <= k / 4.0);
    }
  }
  Config one = config;
  one.decimate_bins = 1;
  bool unchanged = true;
  std::vector<PhaseOut> again = model.phase(bins, one);
  for (size_t index = 0; index < again.size(); index++) {
    unsigned bin = static_cast<unsigned>(index / 2);
    unsigned fiber = static_cast<unsigned>(index % 2);
    PhaseOut direct = phase_vector({bins[2 * fiber][bin], bins[2 * fiber + 1][bin]},
                                   {bins[2 * fiber][bin + config.gauge],
                                    bins[2 * fiber + 1][bin + config.gauge]},
                                   config.fade);
    unchanged = unchanged && again[index].phase == direct.phase &&
                again[index].magnitude == direct.magnitude;
  }
  check(counts, "floor((BINS - GAUGE) / K) outputs per fiber, output-major");
  check(unchanged, "K of 1 gives the gauge product of each bin");
  check(same_phase && scaled, "equal groups keep their phase exactly and scale the magnitude");
  check(double_scaled, "double model sums the K gauge products");

  // exponents: a small z added to a large w is rounded to w's exponent, and
  // a large z turns w to its own
  Cplx w(1000, -1000);
  int exponent = 3;
  bin_sum_add(w, exponent, Cplx(5, -6), 1);
  bool aligned = w == Cplx(1001, -1002) && exponent == 3;
  bin_sum_add(w, exponent, Cplx(100, 100), 5);
  aligned = aligned && w == Cplx(250 + 100, -251 + 100) && exponent == 5;
  check(aligned, "running sum adds at the larger exponent, rounding half away from zero");
  std::printf("decimation: K-sum of 2 to 16 products in both models checked\n");
}

// temporal decimation of the unwrap: the boxcar of increments, accumulate
// as with M of 1, flags and PAIRS over the span
void test_boxcar(std::mt19937 &generator) {
  std::uniform_int_distribution<int> step(-8192, 8191);
  const unsigned outputs = 6;
  bool boxcar_ok = true;
  bool accumulate_ok = true;
  bool flags_ok = true;
  bool quiet = true;
  for (int mode = 0; mode < 3; mode++) {
    Config decimated = Config::reset_value(Variant::D);
    decimated.decimate_pairs = 5;
    decimated.accumulate = mode > 0;
    decimated.highpass = mode == 2;
    decimated.highpass_shift = 3;
    Config single = decimated;
    single.decimate_pairs = 1;
    BitModel model(Variant::D);
    BitModel every(Variant::D);
    std::vector<unsigned> phase(outputs, 0);
    std::vector<int64_t> span(outputs, 0);
    uint32_t span_start = 0;
    bool init_in_span = true;
    bool ref_in_span = false;
    for (uint32_t pair = 0; pair < 40; pair++) {
      // pairs 7, 8 and 14 are discarded; 14 ends its period, so the span
      // of the frame of pair 19 runs from 10
      if (pair == 7 || pair == 8 || pair == 14) continue;
      std::vector<PhaseOut> out(outputs);
      for (unsigned index = 0; index < outputs; index++) {
        phase[index] = (phase[index] + step(generator)) & ((1u << PHASE_W) - 1);
        out[index].phase = phase[index];
        out[index].magnitude = 100 + index;
      }
      PairControl control;
      control.pair = pair;
      control.layout_epoch = 1;
      control.b.ref_failed = pair == 11;
      Frame frame = model.pack(out, control, decimated);
      Frame plain = every.pack(out, control, single);
      ref_in_span = ref_in_span || pair == 11;
      for (unsigned index = 0; index < outputs; index++) {
        int64_t increment = sign_extend(plain.body[index], ACC_W);
        span[index] += (plain.header.flags & FLAG_INIT) ? 0 : increment;
      }
      bool ends = pair % 5 == 4;
      if (frame.emitted != ends || (!ends && !frame.body.empty())) quiet = false;
      if (!ends) continue;
      uint16_t expected = (init_in_span ? FLAG_INIT : 0) | (ref_in_span ? FLAG_REF_FAULT : 0) |
                          FLAG_TWO_TRAILERS | (mode ? FLAG_ACCUMULATE : 0) |
                          (mode == 2 ? FLAG_HIGHPASS : 0);
      flags_ok = flags_ok && frame.header.flags == expected &&
                 frame.span_pairs == pair + 1 - span_start && frame.body.size() == outputs;
      for (unsigned index = 0; index < outputs; index++) {
        if (mode == 0)
          boxcar_ok = boxcar_ok && (frame.body[index] & 0xffffff) ==
                                       (static_cast<uint64_t>(span[index]) & 0xffffff);
        else
          accumulate_ok = accumulate_ok && frame.body[index] == plain.body[index];
        boxcar_ok = boxcar_ok && (frame.body[index] >> 24) == (plain.body[index] >> 24);
        span[index] = 0;
      }
      span_start = pair + 1;
      init_in_span = false;
      ref_in_span = false;
    }
  }
  check(quiet, "only pairs that end their period give words");
  check(boxcar_ok, "increment mode emits the sum of the span's increments");
  check(accumulate_ok, "accumulate mode emits the accumulator of M of 1, dither over kept pairs");
  check(flags_ok, "flags 0 and 2 ORed over the span, flag 6, PAIRS from the span start");

  // an origin restarts the span at pair 0 with its flags, and the boxcar
  // carries; reset clears everything
  BitModel model(Variant::D);
  Config config = Config::reset_value(Variant::D);
  config.decimate_pairs = 4;
  std::vector<PhaseOut> out(2);
  PairControl control;
  control.layout_epoch = 2;
  control.pair = 4;
  model.pack(out, control, config);
  control.pair = 5;
  control.b.ref_failed = true;
  out[0].phase = 100;
  model.pack(out, control, config);
  model.origin();
  control.pair = 3;
  control.b.ref_failed = false;
  out[0].phase = 150;
  Frame after_origin = model.pack(out, control, config);
  control.pair = 6;
  model.pack(out, control, config);
  model.reset();
  control.pair = 7;
  Frame after_reset = model.pack(out, control, config);
  check(after_origin.span_pairs == 4 && !(after_origin.header.flags & (FLAG_INIT | FLAG_REF_FAULT)) &&
            (after_origin.body[0] & 0xffffff) == 150 && after_reset.span_pairs == 8 &&
            (after_reset.header.flags & FLAG_INIT),
        "span and its flags start at pair 0 after an origin, the boxcar carries, reset clears all");
  std::printf("decimation: boxcar, accumulate, span flags and PAIRS over 40 pairs checked\n");
}

void test_span_trailer() {
  SpanTrailer span;
  VerdictWord verdict;
  verdict.enabled = true;
  verdict.lock_lost = true;
  verdict.skipped_a = 1000;
  verdict.skipped_b = 7;
  for (int pair = 0; pair < 5; pair++) span.verdict(verdict.pack());
  VerdictWord own;
  own.enabled = true;
  own.applied = true;
  own.skipped_b = 2;
  span.verdict(own.pack());
  std::vector<uint32_t> words = span.close(true, 6);
  uint32_t first = 1u | 2u | 8u | (4095u << 4) | (37u << 16);
  uint32_t second = 6u | (1u << 12) | (0u << 22);
  bool two = words.size() == 2 && words[0] == first && words[1] == second;
  span.verdict(verdict.pack());
  std::vector<uint32_t> one = span.close(false, 1);
  bool single = one.size() == 1 && one[0] == verdict.pack();
  VerdictWord degraded;
  degraded.enabled = true;
  degraded.degraded = true;
  for (int pair = 0; pair < 1100; pair++) span.verdict(degraded.pack());
  std::vector<uint32_t> full = span.close(true, 5000);
  bool saturated = full.size() == 2 && full[1] == (4095u | (0u << 12) | (1023u << 22)) &&
                   full[0] == (1u | 4u);
  check(two && single && saturated,
        "trailer words: own ENABLED and APPLIED, span ORs, sums and counts saturating");
  std::printf("decimation: trailer words of a span checked\n");
}

}  // namespace

int sensor_tests(unsigned seed, const std::string &part, Selection selection);
int event_tests(unsigned seed);
int timing_start_tests();

int main(int argc, char **argv) {
  unsigned seed = 1;
  std::string part = "all";
  std::string selection_arg = "bins";
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], "+seed=", 6) == 0) seed = std::atoi(argv[index] + 6);
    if (std::strncmp(argv[index], "+part=", 6) == 0) part = argv[index] + 6;
    if (std::strncmp(argv[index], "+selection=", 11) == 0) selection_arg = argv[index] + 11;
  }
  if (selection_arg != "bins" && selection_arg != "output") {
    std::printf("FAIL: unknown selection %s\n", selection_arg.c_str());
    return 1;
  }
  Selection selection = selection_arg == "output" ? Selection::OUTPUTS : Selection::BINS;
  if (part.compare(0, 2, "s_") == 0) return sensor_tests(seed, part, selection);
  if (part == "events") return event_tests(seed);
  if (part == "timing_starts") return timing_start_tests();
  std::mt19937 generator(seed);

  for (int stage = 0; stage < STAGE_COUNT; stage++)
    std::printf("stage %-7s %s (%s)\n", stage_name(static_cast<Stage>(stage)),
                stage_bit_true(static_cast<Stage>(stage)) ? "bit-true" : "approximate",
                stage_note(static_cast<Stage>(stage)).c_str());

  test_golay();
  test_lattice(generator);
  test_bfp(generator);
  test_unwrap();
  test_ddc(generator);
  // the release 1.2 parts draw from a generator of their own, which keeps
  // the scenes of the accuracy figures
  std::mt19937 aux_generator(seed * 7 + 3);
  test_ddc_aux(aux_generator);
  test_average(aux_generator);
  test_derot(generator);
  test_pair_quantize(generator);
  test_vector(generator);
  test_header();
  test_pairing();
  test_single_bin(generator);
  AccuracyTally checked;
  AccuracyTally reported;
  in_accuracy = true;
  for (int trial = 0; trial < 6; trial++)
    test_accuracy(generator, trial, selection, checked, reported);
  in_accuracy = false;
  test_frame_flow();
  test_strain(generator);
  std::mt19937 decimation_generator(seed * 11 + 5);
  test_decimation_bank();
  test_bin_sum(decimation_generator);
  test_boxcar(decimation_generator);
  test_span_trailer();

  Selection other = selection == Selection::BINS ? Selection::OUTPUTS : Selection::BINS;
  std::printf("by %s: worst scene %.3f mrad rms, all scenes %.3f mrad rms (checked)\n",
              selection_name(selection), checked.largest() * 1e3, checked.rms() * 1e3);
  std::printf("by %s: worst scene %.3f mrad rms, all scenes %.3f mrad rms\n",
              selection_name(other), reported.largest() * 1e3, reported.rms() * 1e3);
  std::printf("%d checks, %d failed, %d of them in the accuracy scenes\n", checks, failures,
              accuracy_failures);
  if (part == "core") return (failures - accuracy_failures) ? 1 : 0;
  if (part == "accuracy") return accuracy_failures ? 1 : 0;
  return failures ? 1 : 0;
}
