#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "mth_model.h"

namespace mth {

int sense_lanes(Variant variant) { return variant == Variant::D ? 4 : 8; }

int aux_lane(Variant variant) { return variant == Variant::D ? 5 : 8; }

int fiber_count(Variant variant) { return variant == Variant::D ? 2 : 8; }

int lanes_per_fiber(Variant variant) { return variant == Variant::D ? 2 : 1; }

// configuration bank

Config Config::reset_value(Variant variant) {
  Config config;
  config.fiber_enable = variant == Variant::D ? 0x3 : 0x0;
  return config;
}

uint32_t Config::read(unsigned offset) const {
  switch (offset) {
    case 0x00: return code_log2 & 0xf;
    case 0x04: return bins & 0xffff;
    case 0x08: return bin_offset & 0xffff;
    case 0x0c: return round_trip & 0xffff;
    case 0x10: return guard & 0xff;
    case 0x14: return gauge & 0x1f;
    case 0x18: return fiber_enable & 0xff;
    case 0x1c: return fade & 0xffff;
    case 0x20:
      return (accumulate ? 1u : 0u) | (highpass ? 2u : 0u) | ((highpass_shift & 0xf) << 4);
    case 0x24: return mod_delay & 0xffff;
    case 0x28: return search & 0x0fffffff;
    case 0x2c: return burst_energy & 0xffff;
    case 0x30: return burst_peak & 0xffff;
    case 0x34: return clip & 0x3ff;
    case 0x38: return loop & 0x7fff;
    case 0x84: return decimate_pairs & 0x1ff;
    case 0x88: return decimate_bins & 0x1f;
    default: return 0;
  }
}

void Config::write(unsigned offset, uint32_t value) {
  switch (offset) {
    case 0x00: code_log2 = value & 0xf; break;
    case 0x04: bins = value & 0xffff; break;
    case 0x08: bin_offset = value & 0xffff; break;
    case 0x0c: round_trip = value & 0xffff; break;
    case 0x10: guard = value & 0xff; break;
    case 0x14: gauge = value & 0x1f; break;
    case 0x18: fiber_enable = value & 0xff; break;
    case 0x1c: fade = value & 0xffff; break;
    case 0x20:
      accumulate = value & 1;
      highpass = (value >> 1) & 1;
      highpass_shift = (value >> 4) & 0xf;
      break;
    case 0x24: mod_delay = value & 0xffff; break;
    case 0x28: search = value & 0x0fffffff; break;
    case 0x2c: burst_energy = value & 0xffff; break;
    case 0x30: burst_peak = value & 0xffff; break;
    case 0x34: clip = value & 0x3ff; break;
    case 0x38: loop = value & 0x7fff; break;
    case 0x84: decimate_pairs = value & 0x1ff; break;
    case 0x88: decimate_bins = value & 0x1f; break;
    default: break;
  }
}

// output decimation

static unsigned enabled_fibers(const Config &config, Variant variant) {
  unsigned mask = (1u << fiber_count(variant)) - 1;
  return static_cast<unsigned>(__builtin_popcount(config.fiber_enable & mask));
}

unsigned frame_outputs(const Config &config, Variant variant, unsigned s_outputs) {
  if (variant == Variant::S) return s_outputs;
  if (config.bins <= config.gauge || config.decimate_bins == 0) return 0;
  return enabled_fibers(config, variant) * ((config.bins - config.gauge) / config.decimate_bins);
}

unsigned trailer_words(const Config &config) { return config.decimated() ? 2 : 1; }

unsigned period_index(uint32_t pair, const Config &config) {
  return config.decimate_pairs ? pair % config.decimate_pairs : 0;
}

bool period_end(uint32_t pair, const Config &config) {
  return config.decimate_pairs <= 1 || period_index(pair, config) == config.decimate_pairs - 1;
}

bool frame_fits(const Config &config, Variant variant, unsigned slot_pages, unsigned s_outputs) {
  uint64_t bytes = 32 + 4ull * frame_outputs(config, variant, s_outputs) +
                   4ull * trailer_words(config);
  return bytes <= 4096ull * slot_pages;
}

bool decimate_pairs_valid(const Config &config) {
  return config.decimate_pairs >= 1 && config.decimate_pairs <= DECIMATE_PAIRS_MAX;
}

bool decimate_bins_valid(const Config &config, Variant variant) {
  unsigned k = config.decimate_bins;
  if (variant == Variant::S) return k == 1;
  bool power = k == 1 || k == 2 || k == 4 || k == 8 || k == 16;
  return power && config.bins >= config.gauge + k;
}

bool layout_changes(const Config &previous, const Config &next) {
  return previous.bins != next.bins || previous.bin_offset != next.bin_offset ||
         previous.gauge != next.gauge || previous.fiber_enable != next.fiber_enable ||
         previous.decimate_pairs != next.decimate_pairs ||
         previous.decimate_bins != next.decimate_bins ||
         (previous.accumulate != next.accumulate && next.decimated());
}

// trailer words

VerdictWord VerdictWord::unpack(uint32_t word) {
  VerdictWord verdict;
  verdict.enabled = word & 1;
  verdict.applied = (word >> 1) & 1;
  verdict.degraded = (word >> 2) & 1;
  verdict.lock_lost = (word >> 3) & 1;
  verdict.skipped_a = (word >> 4) & 0xfff;
  verdict.skipped_b = (word >> 16) & 0xfff;
  return verdict;
}

uint32_t VerdictWord::pack() const {
  return (enabled ? 1u : 0u) | (applied ? 2u : 0u) | (degraded ? 4u : 0u) |
         (lock_lost ? 8u : 0u) | (std::min(skipped_a, TRAILER_SKIP_MAX) << 4) |
         (std::min(skipped_b, TRAILER_SKIP_MAX) << 16);
}

void SpanTrailer::verdict(uint32_t word) {
  own_ = VerdictWord::unpack(word);
  degraded_ = degraded_ || own_.degraded;
  lock_lost_ = lock_lost_ || own_.lock_lost;
  skipped_a_ = std::min(skipped_a_ + own_.skipped_a, TRAILER_SKIP_MAX);
  skipped_b_ = std::min(skipped_b_ + own_.skipped_b, TRAILER_SKIP_MAX);
  applied_count_ = std::min(applied_count_ + (own_.applied ? 1u : 0u), SPAN_COUNT_MAX);
  degraded_count_ = std::min(degraded_count_ + (own_.degraded ? 1u : 0u), SPAN_COUNT_MAX);
  count_++;
}

std::vector<uint32_t> SpanTrailer::close(bool two_words, unsigned span_pairs) {
  std::vector<uint32_t> words;
  if (!two_words) {
    words.push_back(own_.pack());
  } else {
    VerdictWord first = own_;
    first.degraded = degraded_;
    first.lock_lost = lock_lost_;
    first.skipped_a = skipped_a_;
    first.skipped_b = skipped_b_;
    words.push_back(first.pack());
    words.push_back(std::min(span_pairs, SPAN_PAIRS_MAX) | (applied_count_ << 12) |
                    (degraded_count_ << 22));
  }
  reset();
  return words;
}

// golay codes

int golay_chip(bool code_b, unsigned code_log2, unsigned index) {
  if (code_log2 == 0) return 1;
  unsigned half = 1u << (code_log2 - 1);
  if (index < half) return golay_chip(false, code_log2 - 1, index);
  int second = golay_chip(true, code_log2 - 1, index - half);
  return code_b ? -second : second;
}

std::vector<int> golay_code(bool code_b, unsigned code_log2) {
  std::vector<int> a{1};
  std::vector<int> b{1};
  for (unsigned level = 0; level < code_log2; level++) {
    std::vector<int> next_a(a);
    std::vector<int> next_b(a);
    next_a.insert(next_a.end(), b.begin(), b.end());
    for (int chip : b) next_b.push_back(-chip);
    a.swap(next_a);
    b.swap(next_b);
  }
  return code_b ? b : a;
}

template <typename T>
static std::vector<T> correlate_any(const std::vector<T> &x, const std::vector<int> &code) {
  std::vector<T> out(x.size());
  for (size_t lag = 0; lag < x.size(); lag++) {
    T sum{};
    for (size_t i = 0; i < code.size() && lag + i < x.size(); i++) {
      if (code[i] > 0)
        sum += x[lag + i];
      else
        sum -= x[lag + i];
    }
    out[lag] = sum;
  }
  return out;
}

std::vector<Cplx> correlate(const std::vector<Cplx> &x, const std::vector<int> &code) {
  return correlate_any(x, code);
}

std::vector<CplxD> correlate(const std::vector<CplxD> &x, const std::vector<int> &code) {
  return correlate_any(x, code);
}

// rounding

int64_t shift_round_half_away(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t{1} << -shift);
  int64_t half = int64_t{1} << (shift - 1);
  if (value >= 0) return (value + half) >> shift;
  return -((-value + half) >> shift);
}

int64_t saturate(int64_t value, int width) {
  int64_t high = (int64_t{1} << (width - 1)) - 1;
  int64_t low = -(int64_t{1} << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

int64_t sign_extend(uint64_t value, int width) {
  uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  value &= mask;
  if (width < 64 && (value >> (width - 1)) & 1) value |= ~mask;
  return static_cast<int64_t>(value);
}

// unwrap arithmetic

int unwrap_increment(unsigned previous, unsigned current) {
  unsigned difference = (current - previous) & ((1u << PHASE_W) - 1);
  return static_cast<int>(sign_extend(difference, PHASE_W));
}

unsigned accumulate(unsigned accumulator, int increment) {
  return (accumulator + static_cast<unsigned>(increment)) & ((1u << ACC_W) - 1);
}

unsigned highpass(unsigned accumulator, int increment, unsigned shift, unsigned dither) {
  int64_t value = sign_extend(accumulator, ACC_W);
  int64_t leak = (value + dither) >> shift;
  int64_t next = value + increment - leak;
  return static_cast<unsigned>(next) & ((1u << ACC_W) - 1);
}

unsigned highpass_dither(unsigned frame_count, unsigned shift) {
  unsigned dither = 0;
  for (unsigned bit = 0; bit < shift; bit++)
    if ((frame_count >> bit) & 1) dither |= 1u << (shift - 1 - bit);
  return dither;
}

unsigned leading_one(unsigned magnitude) {
  unsigned position = 0;
  for (unsigned bit = 0; bit < MAG_W; bit++)
    if ((magnitude >> bit) & 1) position = bit;
  return position;
}

uint32_t body_word(unsigned value24, bool fade, unsigned magnitude) {
  magnitude &= (1u << MAG_W) - 1;
  unsigned position = leading_one(magnitude);
  unsigned below = ((magnitude << 3) >> position) & 7;
  return (value24 & ((1u << ACC_W) - 1)) | (fade ? 1u << 24 : 0u) | (below << 25) |
         (position << 28);
}

// header and frame

std::array<uint64_t, HEADER_BEATS> Header::pack() const {
  std::array<uint64_t, HEADER_BEATS> beats{};
  beats[0] = uint64_t{pair} | (uint64_t{outputs & 0xffffu} << 32) | (uint64_t{flags} << 48);
  beats[1] = uint64_t{ticks} | (uint64_t{seconds} << 32);
  beats[2] = uint64_t{static_cast<uint32_t>(freq)} | (uint64_t{held_delay & 0xffffu} << 32) |
             (uint64_t{epoch & 0xffu} << 48) | (uint64_t{layout_epoch & 0xffu} << 56);
  beats[3] = uint64_t{phase_a & 0xffffu} | (uint64_t{phase_b & 0xffffu} << 16) |
             (uint64_t{static_cast<uint16_t>(phasor_re)} << 32) |
             (uint64_t{static_cast<uint16_t>(phasor_im)} << 48);
  return beats;
}

Header Header::unpack(const std::array<uint64_t, HEADER_BEATS> &beats) {
  Header header;
  header.pair = static_cast<uint32_t>(beats[0]);
  header.outputs = (beats[0] >> 32) & 0xffff;
  header.flags = static_cast<uint16_t>(beats[0] >> 48);
  header.ticks = static_cast<uint32_t>(beats[1]);
  header.seconds = static_cast<uint32_t>(beats[1] >> 32);
  header.freq = static_cast<int32_t>(static_cast<uint32_t>(beats[2]));
  header.held_delay = (beats[2] >> 32) & 0xffff;
  header.epoch = (beats[2] >> 48) & 0xff;
  header.layout_epoch = (beats[2] >> 56) & 0xff;
  header.phase_a = beats[3] & 0xffff;
  header.phase_b = (beats[3] >> 16) & 0xffff;
  header.phasor_re = static_cast<int16_t>(beats[3] >> 32);
  header.phasor_im = static_cast<int16_t>(beats[3] >> 48);
  return header;
}

std::vector<uint64_t> Frame::beats() const {
  std::array<uint64_t, HEADER_BEATS> head = header.pack();
  std::vector<uint64_t> out(head.begin(), head.end());
  std::vector<uint32_t> words(body);
  words.insert(words.end(), trailer.begin(), trailer.end());
  size_t bytes = 32 + 4 * words.size();
  size_t padded = (bytes + BURST_BYTES - 1) / BURST_BYTES * BURST_BYTES;
  words.resize((padded - 32) / 4, 0);
  for (size_t index = 0; index < words.size(); index += 2)
    out.push_back(uint64_t{words[index]} | (uint64_t{words[index + 1]} << 32));
  return out;
}

// pairing rules

static int burst_cause(const LaunchInfo &shot) {
  if (shot.missing) return EV_MISSING;
  if (shot.clipped) return EV_CLIPPED;
  if (shot.jump) return EV_JUMP;
  return -1;
}

static int lowest(int first, int second) {
  if (first < 0) return second;
  if (second < 0) return first;
  return first < second ? first : second;
}

static int a_cause(const LaunchInfo &a) {
  int cause = burst_cause(a);
  return a.unlocked ? lowest(cause, EV_UNLOCKED) : cause;
}

PairTracker::Outcome PairTracker::launch(const LaunchInfo &info) {
  Outcome outcome;
  outcome.pair = info.pair;
  if (!info.code_b) {
    if (waiting_) outcome.events.push_back(lowest(a_cause(a_), EV_A_WITHOUT_B));
    waiting_ = true;
    a_ = info;
  } else if (!waiting_) {
    outcome.events.push_back(lowest(burst_cause(info), EV_B_WITHOUT_A));
  } else if (a_.pair != info.pair || info.first) {
    outcome.events.push_back(lowest(a_cause(a_), EV_A_WITHOUT_B));
    outcome.events.push_back(lowest(burst_cause(info), EV_B_WITHOUT_A));
    waiting_ = false;
  } else if (a_.shot + 1 != info.shot || a_.epoch != info.epoch) {
    outcome.events.push_back(lowest(lowest(a_cause(a_), burst_cause(info)), EV_B_WITHOUT_A));
    waiting_ = false;
  } else {
    int cause = lowest(a_cause(a_), burst_cause(info));
    if (cause >= 0)
      outcome.events.push_back(cause);
    else
      outcome.complete = true;
    waiting_ = false;
  }
  for (int event : outcome.events) counts_[event]++;
  return outcome;
}

void PairTracker::flush() { waiting_ = false; }

}  // namespace mth
