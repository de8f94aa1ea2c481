#pragma once

#include "mth_model.h"

namespace mth {

// per-stage arithmetic shared by the bit-true and double models

// golay lattice, both correlations of one lane sequence, lags 0 to
// x.size() - 1 (lags whose code extends past the end read zeros)
void golay_lattice(const std::vector<Cplx> &x, unsigned code_log2, std::vector<Cplx> &corr_a,
                   std::vector<Cplx> &corr_b);
void golay_lattice(const std::vector<CplxD> &x, unsigned code_log2,
                   std::vector<CplxD> &corr_a, std::vector<CplxD> &corr_b);

// ddc of one lane, chips 0 to count - 1 of the shot; ddc_window gives the
// dump of the window starting in clock start, and its unscaled rail sums
Cplx ddc_window(const SampleSource &source, int lane, uint64_t start, Cplx *sums,
                Mixer mixer = Mixer::FS6);
std::vector<Cplx> ddc_chips(const SampleSource &source, int lane, uint64_t launch_clock,
                            unsigned held_delay, unsigned count);
std::vector<CplxD> ddc_chips_double(const SampleSource &source, int lane,
                                    uint64_t launch_clock, unsigned held_delay,
                                    unsigned count);

// derotation of one lane's chips by the held frequency
int64_t atan_turns(int stage);
unsigned derot_angle(unsigned chip, int32_t held_freq, uint32_t correction = 0);
// input_fraction: fraction bits the sample already carries (error budget)
Cplx rotate(Cplx sample, unsigned angle, bool *exact, int input_fraction = 0);
std::vector<Cplx> derotate(const std::vector<Cplx> &chips, int32_t held_freq,
                           const std::vector<uint32_t> &correction = {});
std::vector<CplxD> derotate_double(const std::vector<CplxD> &chips, int32_t held_freq);

// pair: B rotated and requantized, then added to the stored A
int bit_count(uint64_t value);
Cplx normalize(Cplx value, int *shift);
Bfp pair_quantize(Cplx value, int phasor_re, int phasor_im);
Cplx pair_add(Cplx a, Cplx b, int phasor_re, int phasor_im);
CplxD pair_add_double(CplxD a, CplxD b, int phasor_re, int phasor_im);

// gauge product of one output and its vectoring
int64_t vector_atan(int stage);
PhaseOut vectoring(Cplx value, int exponent, bool *exact);
PhaseOut phase_vector(const std::vector<Cplx> &first, const std::vector<Cplx> &second,
                      unsigned fade);

// the steps of phase_vector: the X and Y products of one bin added at the
// larger exponent (z and E0), a z added to the running sum of its output at
// the larger exponent, and the normalization and vectoring of a sum
Cplx gauge_sum(const std::vector<Cplx> &first, const std::vector<Cplx> &second, int *exponent);
void bin_sum_add(Cplx &sum, int &exponent, Cplx value, int value_exponent);
PhaseOut vector_sum(Cplx sum, int exponent, unsigned fade);

// w of the spatial sum, 36 bits
constexpr int BIN_SUM_W = 36;

// chips a shot needs for its bin window
unsigned shot_chips(const Config &config);

// frame header of a pair, flags 1 and 2 from the B record
Header frame_header(const PairControl &control, const Config &config, bool init,
                    unsigned outputs);

}  // namespace mth
