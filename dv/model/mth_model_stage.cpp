#include <algorithm>
#include <cmath>

#include "mth_model.h"
#include "mth_model_stage.h"

namespace mth {

// golay lattice
// a(k+1)(l) = a(k)(l) + b(k)(l + 2^k) and b(k+1)(l) = a(k)(l) - b(k)(l + 2^k)

template <typename T>
static void lattice(const std::vector<T> &x, unsigned code_log2, std::vector<T> &corr_a,
                    std::vector<T> &corr_b) {
  corr_a = x;
  corr_b = x;
  for (unsigned stage = 0; stage < code_log2; stage++) {
    size_t delay = size_t{1} << stage;
    std::vector<T> next_a(x.size());
    std::vector<T> next_b(x.size());
    for (size_t lag = 0; lag < x.size(); lag++) {
      T later = lag + delay < x.size() ? corr_b[lag + delay] : T{};
      next_a[lag] = corr_a[lag] + later;
      next_b[lag] = corr_a[lag] - later;
    }
    corr_a.swap(next_a);
    corr_b.swap(next_b);
  }
}

void golay_lattice(const std::vector<Cplx> &x, unsigned code_log2, std::vector<Cplx> &corr_a,
                   std::vector<Cplx> &corr_b) {
  lattice(x, code_log2, corr_a, corr_b);
}

void golay_lattice(const std::vector<CplxD> &x, unsigned code_log2,
                   std::vector<CplxD> &corr_a, std::vector<CplxD> &corr_b) {
  lattice(x, code_log2, corr_a, corr_b);
}

// ddc

static const int lo_in_phase[IF_PERIOD] = {2, 1, -1, -2, -1, 1};
static const int lo_quadrature[IF_PERIOD] = {0, -1, -1, 0, 1, 1};
static const int aux_in_phase[AUX_IF_PERIOD] = {2, 0, -2, 0};
static const int aux_quadrature[AUX_IF_PERIOD] = {0, -2, 0, 2};
static const int dump_kernel[CHIP_SAMPLES] = {1, 3, 4, 4, 4, 4, 3, 1};
static const int RESTORE_NUMERATOR = 887;
static const int RESTORE_SHIFT = 12;
static const int IN_PHASE_SHIFT = 3;

Cplx ddc_window(const SampleSource &source, int lane, uint64_t start, Cplx *sums, Mixer mixer) {
  bool fs4 = mixer == Mixer::FS4;
  int64_t in_phase = 0;
  int64_t quadrature = 0;
  for (int t = 0; t < CHIP_SAMPLES; t++) {
    uint64_t clock = start + t;
    int64_t sample = source(clock, lane);
    int weight_i = fs4 ? aux_in_phase[clock % AUX_IF_PERIOD] : lo_in_phase[clock % IF_PERIOD];
    int weight_q = fs4 ? aux_quadrature[clock % AUX_IF_PERIOD] : lo_quadrature[clock % IF_PERIOD];
    in_phase += dump_kernel[t] * weight_i * sample;
    quadrature += dump_kernel[t] * weight_q * sample;
  }
  if (sums) *sums = Cplx(in_phase, quadrature);

  // both fs/4 rails have the gain of the fs/6 I rail, so Q needs no restore
  int64_t out_q = fs4 ? shift_round_half_away(quadrature, IN_PHASE_SHIFT)
                      : shift_round_half_away(RESTORE_NUMERATOR * quadrature, RESTORE_SHIFT);
  return Cplx(shift_round_half_away(in_phase, IN_PHASE_SHIFT), out_q);
}

std::vector<Cplx> ddc_chips(const SampleSource &source, int lane, uint64_t launch_clock,
                            unsigned held_delay, unsigned count) {
  std::vector<Cplx> chips(count);
  for (unsigned chip = 0; chip < count; chip++)
    chips[chip] = ddc_window(
        source, lane, launch_clock + held_delay + uint64_t{CHIP_SAMPLES} * chip, nullptr);
  return chips;
}

std::vector<CplxD> ddc_chips_double(const SampleSource &source, int lane,
                                    uint64_t launch_clock, unsigned held_delay,
                                    unsigned count) {
  std::vector<CplxD> chips(count);
  for (unsigned chip = 0; chip < count; chip++) {
    Cplx sums;
    ddc_window(source, lane, launch_clock + held_delay + uint64_t{CHIP_SAMPLES} * chip, &sums);
    chips[chip] = CplxD(static_cast<double>(sums.real()) / (1 << IN_PHASE_SHIFT),
                        static_cast<double>(sums.imag()) * std::sqrt(3.0) / (1 << IN_PHASE_SHIFT));
  }
  return chips;
}

// derotation

static const int ROTATOR_FRACTION = 4;
static const int ROTATOR_XY_W = 22;
static const int ROTATOR_Z_W = 18;
static const int ROTATOR_STAGES = 16;
static const int GAIN_NUMERATOR = 311;
static const int GAIN_SHIFT = 13;
static const int NCO_ROUNDING = 32;

// arctangent of 2^-k in turns * 2^32, rounded to nearest
int64_t atan_turns(int stage) {
  const long double pi = 3.14159265358979323846264338327950288L;
  long double turns = std::atan(std::ldexp(1.0L, -stage)) / (2.0L * pi);
  return std::llround(std::ldexp(turns, 32));
}

static int64_t rotator_atan(int stage) { return (atan_turns(stage) + (1 << 13)) >> 14; }

static bool fits(int64_t value, int width) { return saturate(value, width) == value; }

unsigned derot_angle(unsigned chip, int32_t held_freq, uint32_t correction) {
  uint32_t acc = (NCO_ROUNDING - static_cast<uint32_t>(chip) * static_cast<uint32_t>(held_freq) +
                  correction) &
                 ((1u << NCO_W) - 1);
  return acc >> (NCO_W - ROTATOR_Z_W);
}

Cplx rotate(Cplx sample, unsigned angle, bool *exact, int input_fraction) {
  int64_t x = sample.real() * (1 << (ROTATOR_FRACTION - input_fraction));
  int64_t y = sample.imag() * (1 << (ROTATOR_FRACTION - input_fraction));
  unsigned quadrant = (((angle >> 16) & 3) + ((angle >> 15) & 1)) & 3;
  int64_t z = sign_extend(angle & 0xffff, 16);
  int64_t x0 = x;
  int64_t y0 = y;
  switch (quadrant) {
    case 1: x0 = -y; y0 = x; break;
    case 2: x0 = -x; y0 = -y; break;
    case 3: x0 = y; y0 = -x; break;
    default: break;
  }
  bool in_range = fits(x0, ROTATOR_XY_W) && fits(y0, ROTATOR_XY_W);
  for (int stage = 0; stage < ROTATOR_STAGES; stage++) {
    int64_t shifted_x = shift_round_half_away(x0, stage);
    int64_t shifted_y = shift_round_half_away(y0, stage);
    if (z >= 0) {
      x0 -= shifted_y;
      y0 += shifted_x;
      z -= rotator_atan(stage);
    } else {
      x0 += shifted_y;
      y0 -= shifted_x;
      z += rotator_atan(stage);
    }
    in_range = in_range && fits(x0, ROTATOR_XY_W) && fits(y0, ROTATOR_XY_W) &&
               fits(z, ROTATOR_Z_W);
  }
  if (exact) *exact = in_range;
  int64_t out_x = shift_round_half_away(x0 * GAIN_NUMERATOR, GAIN_SHIFT);
  int64_t out_y = shift_round_half_away(y0 * GAIN_NUMERATOR, GAIN_SHIFT);
  int64_t limit = (int64_t{1} << (CHIP_W - 1)) - 1;
  return Cplx(std::max(-limit, std::min(limit, out_x)), std::max(-limit, std::min(limit, out_y)));
}

static double nco_turns(unsigned chip, int32_t held_freq) {
  uint32_t phase = (static_cast<uint32_t>(chip) * static_cast<uint32_t>(held_freq)) &
                   ((1u << NCO_W) - 1);
  return static_cast<double>(phase) / (1 << NCO_W);
}

std::vector<CplxD> derotate_double(const std::vector<CplxD> &chips, int32_t held_freq) {
  std::vector<CplxD> out(chips.size());
  for (size_t chip = 0; chip < chips.size(); chip++)
    out[chip] = chips[chip] * std::polar(1.0, -2.0 * M_PI * nco_turns(chip, held_freq));
  return out;
}

std::vector<Cplx> derotate(const std::vector<Cplx> &chips, int32_t held_freq,
                           const std::vector<uint32_t> &correction) {
  std::vector<Cplx> out(chips.size());
  for (size_t chip = 0; chip < chips.size(); chip++) {
    uint32_t added = chip < correction.size() ? correction[chip] : 0;
    out[chip] =
        rotate(chips[chip], derot_angle(static_cast<unsigned>(chip), held_freq, added), nullptr);
  }
  return out;
}

// pair block floating point

static const int NORM_BITS = 14;
static const int UNIT_PHASOR = 1 << PHASOR_FRAC;
static const int MANT_MAX = (1 << (MANT_W - 1)) - 1;
static const int EXP_MAX = (1 << EXP_W) - 1;

int bit_count(uint64_t value) {
  int count = 0;
  while (value) {
    count++;
    value >>= 1;
  }
  return count;
}

static int64_t magnitude_bits(Cplx value) {
  uint64_t re = static_cast<uint64_t>(value.real() < 0 ? -value.real() : value.real());
  uint64_t im = static_cast<uint64_t>(value.imag() < 0 ? -value.imag() : value.imag());
  return bit_count(re | im);
}

Cplx normalize(Cplx value, int *shift) {
  int s = std::max<int64_t>(0, magnitude_bits(value) - NORM_BITS);
  if (shift) *shift = s;
  return Cplx(shift_round_half_away(value.real(), s), shift_round_half_away(value.imag(), s));
}

Bfp pair_quantize(Cplx value, int phasor_re, int phasor_im) {
  int s = 0;
  Cplx n = normalize(value, &s);
  Cplx product(n.real() * phasor_re - n.imag() * phasor_im,
               n.real() * phasor_im + n.imag() * phasor_re);
  int k = std::max<int64_t>(NORM_BITS - s, magnitude_bits(product) - (MANT_W - 1));
  int exponent = k + s - NORM_BITS;
  if (exponent > EXP_MAX) {
    exponent = EXP_MAX;
    k = 2 * NORM_BITS + 1 - s;
  }
  auto mantissa = [&](int64_t component) {
    int64_t rounded = shift_round_half_away(component, k);
    return static_cast<int>(std::max<int64_t>(-MANT_MAX, std::min<int64_t>(MANT_MAX, rounded)));
  };
  Bfp out;
  out.mant_re = mantissa(product.real());
  out.mant_im = mantissa(product.imag());
  out.exp = static_cast<unsigned>(exponent);
  return out;
}

Bfp bfp_encode(Cplx value) { return pair_quantize(value, UNIT_PHASOR, 0); }

Cplx bfp_decode(const Bfp &value) {
  return Cplx(int64_t{value.mant_re} * (int64_t{1} << value.exp),
              int64_t{value.mant_im} * (int64_t{1} << value.exp));
}

uint32_t bfp_pack(const Bfp &value) {
  uint32_t mask = (1u << MANT_W) - 1;
  return (static_cast<uint32_t>(value.mant_re) & mask) |
         ((static_cast<uint32_t>(value.mant_im) & mask) << MANT_W) |
         ((value.exp & ((1u << EXP_W) - 1)) << (2 * MANT_W));
}

Bfp bfp_unpack(uint32_t word) {
  Bfp value;
  value.mant_re = static_cast<int>(sign_extend(word, MANT_W));
  value.mant_im = static_cast<int>(sign_extend(word >> MANT_W, MANT_W));
  value.exp = (word >> (2 * MANT_W)) & ((1u << EXP_W) - 1);
  return value;
}

Cplx pair_add(Cplx a, Cplx b, int phasor_re, int phasor_im) {
  return bfp_decode(bfp_encode(a)) + bfp_decode(pair_quantize(b, phasor_re, phasor_im));
}

CplxD pair_add_double(CplxD a, CplxD b, int phasor_re, int phasor_im) {
  CplxD phasor(phasor_re, phasor_im);
  return a + b * phasor / static_cast<double>(UNIT_PHASOR);
}

// gauge products and vectoring

static const int VECTOR_STAGES = 14;
static const int VECTOR_XY_W = 18;
static const int MAG_OFFSET = 27;

int64_t vector_atan(int stage) { return (atan_turns(stage) + (1 << 15)) >> 16; }

PhaseOut vectoring(Cplx value, int exponent, bool *exact) {
  int64_t x = 2 * value.real();
  int64_t y = 2 * value.imag();
  int64_t w = 0;
  if (value.real() < 0) {
    x = -x;
    y = -y;
    w = -32768;
  }
  bool in_range = true;
  for (int stage = 0; stage < VECTOR_STAGES; stage++) {
    in_range = in_range && fits(x, VECTOR_XY_W) && fits(y, VECTOR_XY_W);
    int64_t shifted_x = shift_round_half_away(x, stage);
    int64_t shifted_y = shift_round_half_away(y, stage);
    if (y < 0) {
      x -= shifted_y;
      y += shifted_x;
      w -= vector_atan(stage);
    } else {
      x += shifted_y;
      y -= shifted_x;
      w += vector_atan(stage);
    }
    w = sign_extend(static_cast<uint64_t>(w), ANGLE_W);
  }
  in_range = in_range && fits(x, VECTOR_XY_W) && fits(y, VECTOR_XY_W);
  if (exact) *exact = in_range;
  PhaseOut out;
  out.phase = static_cast<unsigned>((w + 2 - (w < 0 ? 1 : 0)) >> 2) & ((1u << PHASE_W) - 1);
  int shift = exponent - MAG_OFFSET;
  int64_t magnitude;
  if (shift >= 0)
    magnitude = (shift > 20 && x != 0) ? int64_t{1} << 40 : x << std::min(shift, 20);
  else
    magnitude = shift < -40 ? 0 : shift_round_half_away(x, -shift);
  out.magnitude = static_cast<unsigned>(std::min<int64_t>((1 << MAG_W) - 1, magnitude));
  return out;
}

Cplx gauge_sum(const std::vector<Cplx> &first, const std::vector<Cplx> &second, int *exponent) {
  std::vector<Cplx> products;
  std::vector<int> exponents;
  for (size_t pol = 0; pol < first.size(); pol++) {
    int shift_first = 0;
    int shift_second = 0;
    Cplx a = normalize(first[pol], &shift_first);
    Cplx n = normalize(second[pol], &shift_second);
    products.push_back(Cplx(a.real() * n.real() + a.imag() * n.imag(),
                            a.real() * n.imag() - a.imag() * n.real()));
    exponents.push_back(shift_first + shift_second);
  }
  int top = *std::max_element(exponents.begin(), exponents.end());
  Cplx sum(0, 0);
  for (size_t pol = 0; pol < products.size(); pol++) {
    int d = top - exponents[pol];
    sum += Cplx(shift_round_half_away(products[pol].real(), d),
                shift_round_half_away(products[pol].imag(), d));
  }
  *exponent = top;
  return sum;
}

static Cplx round_to(Cplx value, int shift) {
  return Cplx(shift_round_half_away(value.real(), shift),
              shift_round_half_away(value.imag(), shift));
}

void bin_sum_add(Cplx &sum, int &exponent, Cplx value, int value_exponent) {
  if (exponent >= value_exponent) {
    sum += round_to(value, exponent - value_exponent);
  } else {
    sum = round_to(sum, value_exponent - exponent) + value;
    exponent = value_exponent;
  }
}

PhaseOut vector_sum(Cplx sum, int exponent, unsigned fade) {
  int sum_shift = 0;
  Cplx normalized = normalize(sum, &sum_shift);
  int bits = static_cast<int>(magnitude_bits(normalized));
  int up = (bits > 0 && bits < NORM_BITS) ? NORM_BITS - bits : 0;
  normalized *= int64_t{1} << up;
  PhaseOut out = vectoring(normalized, exponent + sum_shift - up, nullptr);
  out.fade = out.magnitude < fade;
  return out;
}

PhaseOut phase_vector(const std::vector<Cplx> &first, const std::vector<Cplx> &second,
                      unsigned fade) {
  int exponent = 0;
  Cplx sum = gauge_sum(first, second, &exponent);
  return vector_sum(sum, exponent, fade);
}

}  // namespace mth
