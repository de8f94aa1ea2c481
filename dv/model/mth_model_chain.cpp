#include <algorithm>
#include <cmath>
#include <memory>
#include <stdexcept>

#include "mth_model.h"
#include "mth_model_stage.h"

namespace mth {

namespace {

struct StageStatus {
  const char *name;
  bool bit_true;
  const char *note;
};

const StageStatus stage_status[STAGE_COUNT] = {
    {"ddc", true, "unit page"},
    {"derot", true,
     "unit page, with the laser correction angle added to the NCO angle; arctangent table "
     "taken as round(2^32 atan(2^-k) / 2pi)"},
    {"golay", true, "unit page, exact integer correlation"},
    {"pair", true, "unit page; in S reflector selection by the bitmaps"},
    {"phase", true, "unit page; in S the sensor walk over the reflector store"},
    {"unwrap", true, "unit page"},
    {"frame", true, "interface frame format; flags 1 and 2 from the B record given by the caller"},
};

const uint64_t DDC_PRESENT_CLOCKS = 12;
const int SAMPLE_HIGH = (1 << (SAMPLE_W - 1)) - 1;
const int SAMPLE_LOW = -(1 << (SAMPLE_W - 1));

}  // namespace

bool stage_bit_true(Stage stage) { return stage_status[stage].bit_true; }

bool stage_bit_true(Stage stage, Variant) { return stage_bit_true(stage); }

PairControl PairControl::from_header(const Header &header) {
  PairControl control;
  control.pair = header.pair;
  control.a.held_delay = header.held_delay;
  control.b.held_delay = header.held_delay;
  control.a.held_freq = header.freq;
  control.b.held_freq = header.freq;
  control.a.launch_phase = header.phase_a;
  control.b.launch_phase = header.phase_b;
  control.b.code_b = true;
  control.phasor_re = header.phasor_re;
  control.phasor_im = header.phasor_im;
  control.flags = header.flags;
  control.b.pps_failed = header.flags & FLAG_LOST_LOCK;
  control.b.ref_failed = header.flags & FLAG_REF_FAULT;
  control.launch_ticks = header.ticks;
  control.launch_seconds = header.seconds;
  control.freq = header.freq;
  control.epoch = header.epoch;
  control.layout_epoch = header.layout_epoch;
  return control;
}

const char *stage_name(Stage stage) { return stage_status[stage].name; }

std::string stage_note(Stage stage) { return stage_status[stage].note; }

std::vector<AuxChip> aux_chips(const SampleSource &source, int lane, uint64_t start,
                               uint64_t next_start, Mixer mixer, const SampleSource *mixed) {
  std::vector<AuxChip> chips;
  for (uint64_t window = start; window + CHIP_SAMPLES - 1 < next_start; window += CHIP_SAMPLES) {
    AuxChip chip;
    chip.clock = window + DDC_PRESENT_CLOCKS;
    chip.value = ddc_window(mixed ? *mixed : source, lane, window, nullptr, mixer);
    chip.first = window == start;
    for (int t = 0; t < CHIP_SAMPLES; t++) {
      int sample = source(window + t, lane);
      if (sample == SAMPLE_HIGH || sample == SAMPLE_LOW) chip.clip = true;
    }
    chips.push_back(chip);
  }
  return chips;
}

SampleSource aux_offset_removed(const SampleSource &source, int lane) {
  struct State {
    SampleSource source;
    int lane = 0;
    std::vector<int> mixed;
    int64_t block_sum = 0;  // S of the LO period in progress
    int64_t sum = 0;        // E of the periods before it
    int64_t sum_before = 0;  // E one period earlier, which e is rounded from
    int64_t estimate = 0;
  };
  auto state = std::make_shared<State>();
  state->source = source;
  state->lane = lane;
  return [state](uint64_t clock, int lane) -> int {
    if (lane != state->lane) return state->source(clock, lane);
    while (state->mixed.size() <= clock) {
      uint64_t now = state->mixed.size();
      if (now % AUX_IF_PERIOD == 0 && now > 0) {
        state->sum_before = state->sum;
        state->sum += state->block_sum;
        state->block_sum = 0;
        state->estimate = shift_round_half_away(state->sum_before, 14);
      }
      int64_t sample = state->source(now, lane);
      state->block_sum += sample - state->estimate;
      int64_t limited = std::min<int64_t>(2047, std::max<int64_t>(-2047, state->estimate));
      state->mixed.push_back(int(sample - limited));
    }
    return state->mixed[clock];
  };
}

unsigned shot_chips(const Config &config) {
  return config.bin_offset + config.bins + config.code_length() - 1;
}

Header frame_header(const PairControl &control, const Config &config, bool init,
                    unsigned outputs) {
  Header header;
  header.pair = control.pair;
  header.outputs = outputs;
  header.flags = control.flags & (FLAG_LOST_LOCK | FLAG_REF_FAULT);
  if (control.b.pps_failed) header.flags |= FLAG_LOST_LOCK;
  if (control.b.ref_failed) header.flags |= FLAG_REF_FAULT;
  if (init) header.flags |= FLAG_INIT;
  if (config.accumulate) header.flags |= FLAG_ACCUMULATE;
  if (config.highpass) header.flags |= FLAG_HIGHPASS;
  header.ticks = control.launch_ticks;
  header.seconds = control.launch_seconds;
  header.freq = control.freq;
  header.held_delay = control.b.held_delay;
  header.epoch = control.epoch;
  header.layout_epoch = control.layout_epoch;
  header.phase_a = control.a.launch_phase;
  header.phase_b = control.b.launch_phase;
  header.phasor_re = control.phasor_re;
  header.phasor_im = control.phasor_im;
  return header;
}

// bit-true model

BitModel::BitModel(Variant variant) : variant_(variant) {}

void BitModel::reset() {
  span_flags_ = 0;
  span_start_ = 0;
  unwrap_valid_ = false;
  phase_known_ = true;
  accumulator_known_ = true;
  frame_count_ = 0;
  previous_phase_.clear();
  accumulator_.clear();
}

void BitModel::lose_unwrap_state() {
  phase_known_ = false;
  accumulator_known_ = false;
  frame_count_ = (frame_count_ + 1) & 0x7fff;
}

ShotTrace BitModel::shot(const SampleSource &source, const ShotControl &control,
                         const Config &config) const {
  ShotTrace trace;
  int lanes = sense_lanes(variant_);
  unsigned chips = shot_chips(config);
  trace.chips.resize(lanes);
  trace.derot.resize(lanes);
  trace.corr_a.resize(lanes);
  trace.corr_b.resize(lanes);
  trace.bins.resize(lanes);
  for (int lane = 0; lane < lanes; lane++) {
    trace.chips[lane] =
        ddc_chips(source, lane + 1, control.launch_clock, control.held_delay, chips);
    trace.derot[lane] = derotate(trace.chips[lane], control.held_freq, control.laser_angle);
    golay_lattice(trace.derot[lane], config.code_log2, trace.corr_a[lane], trace.corr_b[lane]);
    const std::vector<Cplx> &own = control.code_b ? trace.corr_b[lane] : trace.corr_a[lane];
    trace.bins[lane].assign(own.begin() + config.bin_offset,
                            own.begin() + config.bin_offset + config.bins);
  }
  return trace;
}

std::vector<std::vector<Cplx>> BitModel::pair_bins(const ShotTrace &a, const ShotTrace &b,
                                                   const PairControl &control,
                                                   const Config &config) const {
  std::vector<std::vector<Cplx>> sum(a.bins.size());
  for (size_t lane = 0; lane < a.bins.size(); lane++) {
    sum[lane].resize(config.bins);
    for (unsigned bin = 0; bin < config.bins; bin++)
      sum[lane][bin] =
          pair_add(a.bins[lane][bin], b.bins[lane][bin], control.phasor_re, control.phasor_im);
  }
  return sum;
}

std::vector<PhaseOut> BitModel::phase(const std::vector<std::vector<Cplx>> &bins,
                                      const Config &config) const {
  if (variant_ != Variant::D) throw std::runtime_error("S sensor outputs are not modelled");
  std::vector<PhaseOut> outputs;
  int fibers = fiber_count(variant_);
  int per_fiber = lanes_per_fiber(variant_);
  unsigned group = config.decimate_bins ? config.decimate_bins : 1;
  unsigned count = config.bins > config.gauge ? (config.bins - config.gauge) / group : 0;
  for (unsigned output = 0; output < count; output++) {
    for (int fiber = 0; fiber < fibers; fiber++) {
      if (!((config.fiber_enable >> fiber) & 1)) continue;
      Cplx sum;
      int exponent = 0;
      for (unsigned bin = output * group; bin < (output + 1) * group; bin++) {
        std::vector<Cplx> first;
        std::vector<Cplx> second;
        for (int pol = 0; pol < per_fiber; pol++) {
          first.push_back(bins[fiber * per_fiber + pol][bin]);
          second.push_back(bins[fiber * per_fiber + pol][bin + config.gauge]);
        }
        int z_exponent = 0;
        Cplx z = gauge_sum(first, second, &z_exponent);
        if (bin == output * group) {
          sum = z;
          exponent = z_exponent;
        } else {
          bin_sum_add(sum, exponent, z, z_exponent);
        }
      }
      if (saturate(sum.real(), BIN_SUM_W) != sum.real() ||
          saturate(sum.imag(), BIN_SUM_W) != sum.imag())
        throw std::runtime_error("spatial sum beyond 36 bits");
      outputs.push_back(vector_sum(sum, exponent, config.fade));
    }
  }
  return outputs;
}

Frame BitModel::pack(const std::vector<PhaseOut> &outputs, const PairControl &control,
                     const Config &config) {
  std::vector<UnwrapIn> inputs;
  for (size_t index = 0; index < outputs.size(); index++)
    inputs.push_back({static_cast<unsigned>(index), &outputs[index], false});
  return unwrap(inputs, static_cast<unsigned>(outputs.size()), true, control, config, 0);
}

// Unwrap of one kept pair. With M above 1 in increment mode the accumulator
// is the boxcar of the period, written into the word and cleared at the
// emitting pair. Only an emitting pair gives body words, and its header
// carries the flags of the whole span.
Frame BitModel::unwrap(const std::vector<UnwrapIn> &outputs, unsigned state_size, bool counted,
                       const PairControl &control, const Config &config, uint16_t pair_flags) {
  Frame frame;
  bool init = !unwrap_valid_ || control.layout_epoch != unwrap_layout_;
  if (init) {
    previous_phase_.assign(state_size, 0);
    accumulator_.assign(state_size, 0);
    phase_known_ = true;
    accumulator_known_ = true;
    frame_count_ = 0;
  } else if (counted) {
    frame_count_ = (frame_count_ + 1) & 0x7fff;
  }
  previous_phase_.resize(state_size, 0);
  accumulator_.resize(state_size, 0);
  bool emit = period_end(control.pair, config);
  bool boxcar = config.decimated() && !config.accumulate;
  unsigned dither = highpass_dither(frame_count_, config.highpass_shift);
  frame.body_known = phase_known_ && (accumulator_known_ || (!config.accumulate && !boxcar));
  frame.emitted = emit;
  frame.initialized = init;

  // an invalid sensor leaves its state alone; its mark count cannot change
  // within a layout epoch, so that state is never read before the next
  // initialization
  for (const UnwrapIn &input : outputs) {
    if (input.invalid) {
      if (emit) frame.body.push_back(INVALID_SENSOR_WORD);
      continue;
    }
    unsigned index = input.index;
    const PhaseOut &out = *input.out;
    int increment = init ? 0 : unwrap_increment(previous_phase_[index], out.phase);
    unsigned &accumulator = accumulator_[index];
    if (init)
      accumulator = 0;
    else if (boxcar)
      accumulator = accumulate(accumulator, increment);
    else if (config.highpass)
      accumulator = highpass(accumulator, increment, config.highpass_shift, dither);
    else
      accumulator = accumulate(accumulator, increment);
    unsigned value = static_cast<unsigned>(increment) & ((1u << ACC_W) - 1);
    if (config.accumulate || boxcar) value = accumulator;
    if (boxcar && emit) accumulator = 0;
    previous_phase_[index] = out.phase;
    if (emit) frame.body.push_back(body_word(value, out.fade, out.magnitude));
  }
  unwrap_valid_ = true;
  unwrap_layout_ = control.layout_epoch;
  phase_known_ = true;
  if (boxcar && emit) accumulator_known_ = true;

  frame.header = frame_header(control, config, init, static_cast<unsigned>(outputs.size()));
  frame.header.flags |= pair_flags;
  span_flags_ |= frame.header.flags & SPAN_FLAGS;
  if (emit) {
    uint32_t pairs = control.pair + 1 - span_start_;
    frame.span_pairs = std::min<uint32_t>(pairs, SPAN_PAIRS_MAX);
    span_start_ = control.pair + 1;
    if (config.decimated())
      frame.header.flags = (frame.header.flags & ~SPAN_FLAGS) | span_flags_ | FLAG_TWO_TRAILERS;
    span_flags_ = 0;
  }
  return frame;
}

Frame BitModel::frame(const SampleSource &source, const PairControl &control,
                      const Config &config) {
  ShotTrace a = shot(source, control.a, config);
  ShotTrace b = shot(source, control.b, config);
  return pack(phase(pair_bins(a, b, control, config), config), control, config);
}

// double model

DoubleModel::DoubleModel(Variant variant) : variant_(variant) {}

std::vector<std::vector<CplxD>> DoubleModel::shot_bins(const SampleSource &source,
                                                       const ShotControl &control,
                                                       const Config &config) const {
  int lanes = sense_lanes(variant_);
  unsigned chips = shot_chips(config);
  std::vector<std::vector<CplxD>> bins(lanes);
  for (int lane = 0; lane < lanes; lane++) {
    std::vector<CplxD> derot = derotate_double(
        ddc_chips_double(source, lane + 1, control.launch_clock, control.held_delay, chips),
        control.held_freq);
    std::vector<CplxD> corr_a;
    std::vector<CplxD> corr_b;
    golay_lattice(derot, config.code_log2, corr_a, corr_b);
    const std::vector<CplxD> &own = control.code_b ? corr_b : corr_a;
    bins[lane].assign(own.begin() + config.bin_offset,
                      own.begin() + config.bin_offset + config.bins);
  }
  return bins;
}

std::vector<std::vector<CplxD>> DoubleModel::pair_bins(const SampleSource &source,
                                                       const PairControl &control,
                                                       const Config &config) const {
  std::vector<std::vector<CplxD>> a = shot_bins(source, control.a, config);
  std::vector<std::vector<CplxD>> b = shot_bins(source, control.b, config);
  for (size_t lane = 0; lane < a.size(); lane++)
    for (unsigned bin = 0; bin < config.bins; bin++)
      a[lane][bin] =
          pair_add_double(a[lane][bin], b[lane][bin], control.phasor_re, control.phasor_im);
  return a;
}

std::vector<DoubleOut> DoubleModel::phase(const std::vector<std::vector<CplxD>> &bins,
                                          const Config &config) const {
  if (variant_ != Variant::D) throw std::runtime_error("S sensor outputs are not modelled");
  std::vector<DoubleOut> outputs;
  int fibers = fiber_count(variant_);
  int per_fiber = lanes_per_fiber(variant_);
  unsigned group = config.decimate_bins ? config.decimate_bins : 1;
  unsigned count = config.bins > config.gauge ? (config.bins - config.gauge) / group : 0;
  for (unsigned output = 0; output < count; output++) {
    for (int fiber = 0; fiber < fibers; fiber++) {
      if (!((config.fiber_enable >> fiber) & 1)) continue;
      CplxD product = 0.0;
      for (unsigned bin = output * group; bin < (output + 1) * group; bin++) {
        for (int pol = 0; pol < per_fiber; pol++) {
          int lane = fiber * per_fiber + pol;
          product += std::conj(bins[lane][bin]) * bins[lane][bin + config.gauge];
        }
      }
      outputs.push_back({std::arg(product), std::abs(product)});
    }
  }
  return outputs;
}

std::vector<std::vector<double>> DoubleModel::amplitudes(
    const std::vector<std::vector<CplxD>> &bins, const Config &config) const {
  int fibers = fiber_count(variant_);
  int per_fiber = lanes_per_fiber(variant_);
  std::vector<std::vector<double>> result(fibers, std::vector<double>(config.bins, 0.0));
  for (int fiber = 0; fiber < fibers; fiber++) {
    for (unsigned bin = 0; bin < config.bins; bin++) {
      double power = 0.0;
      for (int pol = 0; pol < per_fiber; pol++)
        power += std::norm(bins[fiber * per_fiber + pol][bin]);
      result[fiber][bin] = std::sqrt(power);
    }
  }
  return result;
}

std::vector<DoubleOut> DoubleModel::outputs(const SampleSource &source,
                                            const PairControl &control,
                                            const Config &config) const {
  return phase(pair_bins(source, control, config), config);
}

}  // namespace mth
