#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_pair.h"
#include "bits.h"
#include "golay.h"
#include "shot_fields.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

#ifndef TB_MAX_BINS
#define TB_MAX_BINS 128
#endif

namespace {

#ifdef TB_VARIANT_S
constexpr bool VARIANT_S = true;
#else
constexpr bool VARIANT_S = false;
#endif

// in S lane position p carries fiber p
constexpr int LANES = VARIANT_S ? 8 : 4;
constexpr int FIBERS = VARIANT_S ? 8 : 2;
constexpr int MAX_BINS = TB_MAX_BINS;
constexpr int LATENCY = 13;
constexpr int REFLECTOR_MAX = 512;
constexpr int BITMAP_WORDS = 128;
constexpr int TABLE_READ_LATENCY = 3;
constexpr int CORR_BITS = 25;
constexpr uint64_t WATCHDOG_CYCLES = 20'000'000;
constexpr int HEADER_FLAGS_LSB = 220;

enum Event { EV_MISSING = 4, EV_CLIPPED = 5, EV_JUMP = 6, EV_UNLOCKED = 7, EV_B_WITHOUT_A = 8,
             EV_A_WITHOUT_B = 9 };

// packed structs, fields listed from the most significant
struct Packer {
  std::vector<std::pair<int, uint64_t>> fields;
  void add(int width, uint64_t value) { fields.push_back({width, value}); }
  int width() const {
    int total = 0;
    for (auto &field : fields) total += field.first;
    return total;
  }
  template <typename W>
  void write(W &wide, int words) const {
    for (int word = 0; word < words; word++) wide[word] = 0;
    int position = width();
    for (auto &field : fields) {
      position -= field.first;
      put_bits(wide, position, field.first, field.second);
    }
  }
};

struct Config {
  uint8_t epoch = 1;
  uint8_t layout = 1;
  uint16_t bins = 16;
  uint16_t offset = 0;
  uint8_t gauge = 1;
  uint8_t fibers = VARIANT_S ? 0xff : 3;
  uint16_t fade = 0;
  bool accumulate = false;
  bool highpass = false;
  uint8_t highpass_shift = 0;
  uint16_t decimate_pairs = 1;
  uint8_t decimate_bins = 1;
};

struct Burst {
  bool send = true;
  uint32_t tag = 0;
  bool missing = false;
  bool clipped = false;
  bool jump = false;
  uint16_t phase = 0;
  int32_t freq = 0;
  int16_t phasor_re = 16384;
  int16_t phasor_im = 0;
};

struct Shot {
  uint32_t shot = 0;
  uint32_t pair = 0;
  bool code_b = false;
  uint64_t time = 0;
  uint16_t held_delay = 0;
  uint32_t held_freq = 0;
  bool unlocked = false;
  bool first = false;
  bool after_a = false;
  bool pps_failed = false;
  bool ref_failed = false;
  uint8_t period_index = 0;
  bool period_end = false;
  Config cfg;
  Burst burst;
  int lags = 0;
  bool reset_before = false;
  // correlations per lag and lane: A, then B
  std::vector<int64_t> a_re, a_im, b_re, b_im;
};

int field_width(const std::vector<Field> &fields, const char *name) {
  for (const Field &field : fields) {
    if (std::string(field.name) == name) return field.width;
  }
  std::printf("FAIL: no field %s\n", name);
  std::exit(1);
}

// shot_t with its cfg_t in the low bits, each field placed by the shared
// field lists; fields the bench does not name stay 0
struct Record {
  const int cfg_width = total_width(CFG_FIELDS);
  const int width = total_width(SHOT_FIELDS) + cfg_width;
  std::vector<std::pair<int, int>> places;
  std::vector<uint64_t> values;

  void shot(const char *name, uint64_t value) {
    places.push_back({field_lsb(SHOT_FIELDS, cfg_width, name), field_width(SHOT_FIELDS, name)});
    values.push_back(value);
  }
  void cfg(const char *name, uint64_t value) {
    places.push_back({field_lsb(CFG_FIELDS, 0, name), field_width(CFG_FIELDS, name)});
    values.push_back(value);
  }
  template <typename W>
  void write(W &wide, int words) const {
    for (int word = 0; word < words; word++) wide[word] = 0;
    for (size_t index = 0; index < places.size(); index++) {
      put_bits(wide, places[index].first, places[index].second, values[index]);
    }
  }
};

Record pack_shot(const Shot &shot) {
  Record record;
  record.shot("first", shot.first);
  record.shot("after_a", shot.after_a);
  record.shot("pps_failed", shot.pps_failed);
  record.shot("ref_failed", shot.ref_failed);
  record.shot("shot", shot.shot);
  record.shot("pair", shot.pair);
  record.shot("code_b", shot.code_b);
  record.shot("launch_time", shot.time);
  record.shot("held_delay", shot.held_delay);
  record.shot("held_freq", shot.held_freq & 0xffffff);
  record.shot("unlocked", shot.unlocked);
  record.shot("laser_apply", 0);
  record.shot("period_index", shot.period_index);
  record.shot("period_end", shot.period_end);
  const Config &cfg = shot.cfg;
  record.cfg("epoch", cfg.epoch);
  record.cfg("layout_epoch", cfg.layout);
  record.cfg("code_log2", 6);
  record.cfg("bin_count", cfg.bins);
  record.cfg("bin_offset", cfg.offset);
  record.cfg("round_trip", cfg.offset + cfg.bins + 4);
  record.cfg("guard", 16);
  record.cfg("gauge", cfg.gauge);
  record.cfg("fiber_enable", cfg.fibers);
  record.cfg("fade_threshold", cfg.fade);
  record.cfg("accumulate", cfg.accumulate);
  record.cfg("highpass", cfg.highpass);
  record.cfg("highpass_shift", cfg.highpass_shift);
  record.cfg("mod_delay", 64);
  record.cfg("search_window", 0x10);
  record.cfg("lock_window", 0x08);
  record.cfg("jump_tolerance", 0x02);
  record.cfg("miss_limit", 4);
  record.cfg("energy_min", 0x100);
  record.cfg("peak_min", 0x100);
  record.cfg("clip_max", 16);
  record.cfg("carrier_kp", 4);
  record.cfg("carrier_ki", 4);
  record.cfg("timing_gain", 6);
  record.cfg("timing_hysteresis", 2);
  record.cfg("laser_enable", 0);
  record.cfg("laser_bandwidth", 8);
  record.cfg("laser_gain", 1024);
  record.cfg("aux_min", 64);
  record.cfg("laser_average", 6);
  record.cfg("decimate_pairs", cfg.decimate_pairs);
  record.cfg("decimate_bins", cfg.decimate_bins);
  record.cfg("event_enable", 0);
  record.cfg("event_zone", 0);
  record.cfg("event_limit", 64);
  return record;
}

void pack_burst(const Burst &burst, Packer &packer) {
  packer.add(32, burst.tag);
  packer.add(1, burst.missing);
  packer.add(1, burst.clipped);
  packer.add(1, burst.jump);
  packer.add(16, burst.phase);
  packer.add(24, uint32_t(burst.freq) & 0xffffff);
  packer.add(16, uint16_t(burst.phasor_re));
  packer.add(16, uint16_t(burst.phasor_im));
}

// model of the unit page: quantization
int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

int64_t round_shift(int64_t magnitude, int shift) { return ((2 * magnitude >> shift) + 1) >> 1; }

struct Bfp {
  int re = 0;
  int im = 0;
  int exponent = 0;
  int64_t value_re() const { return int64_t(re) * (int64_t(1) << exponent); }
  int64_t value_im() const { return int64_t(im) * (int64_t(1) << exponent); }
};

Bfp quantize(int64_t re, int64_t im, int phasor_re, int phasor_im) {
  auto sign = [](int64_t v) { return v < 0 ? -1 : 1; };
  int shift = std::max(0, bit_length(std::llabs(re) | std::llabs(im)) - 14);
  int64_t norm_re = sign(re) * round_shift(std::llabs(re), shift);
  int64_t norm_im = sign(im) * round_shift(std::llabs(im), shift);
  check(std::llabs(norm_re) <= 16384 && std::llabs(norm_im) <= 16384, "model normalize range");
  int64_t rot_re = norm_re * phasor_re - norm_im * phasor_im;
  int64_t rot_im = norm_re * phasor_im + norm_im * phasor_re;
  int k = std::max(14 - shift, bit_length(std::llabs(rot_re) | std::llabs(rot_im)) - 9);
  int exponent = k + shift - 14;
  if (exponent > 15) {
    exponent = 15;
    k = 29 - shift;
  }
  Bfp out;
  out.re = int(sign(rot_re) * std::min<int64_t>(511, round_shift(std::llabs(rot_re), k)));
  out.im = int(sign(rot_im) * std::min<int64_t>(511, round_shift(std::llabs(rot_im), k)));
  out.exponent = exponent;
  return out;
}

struct ExpectedBin {
  int lane;
  int64_t re, im;
  int index = 0;
  size_t sample = 0;
};

// S tables as mth_regs holds them
struct Tables {
  uint32_t bitmap[8][BITMAP_WORDS] = {};
  uint16_t sensors[8] = {};
};

// marked samples of a shot in stream order, with the mark counts
struct Reflector {
  int fiber;
  int index;
  size_t sample;
  Bfp value;
};

struct Reflectors {
  std::vector<Reflector> list;
  int marks[8] = {};
  bool overflow = false;
};

Reflectors reflectors(const Shot &shot, const Tables &tables, int phasor_re, int phasor_im) {
  Reflectors out;
  int seen[8] = {};
  for (int bin = 0; bin < shot.cfg.bins; bin++) {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!((shot.cfg.fibers >> fiber) & 1)) continue;
      if (!((tables.bitmap[fiber][bin / 32] >> (bin % 32)) & 1)) continue;
      if (seen[fiber] == REFLECTOR_MAX) {
        out.overflow = true;
        continue;
      }
      size_t sample = size_t(shot.cfg.offset + bin) * LANES + fiber;
      int64_t re = shot.code_b ? shot.b_re[sample] : shot.a_re[sample];
      int64_t im = shot.code_b ? shot.b_im[sample] : shot.a_im[sample];
      out.list.push_back({fiber, seen[fiber], sample, quantize(re, im, phasor_re, phasor_im)});
      seen[fiber]++;
    }
  }
  for (int fiber = 0; fiber < FIBERS; fiber++) out.marks[fiber] = seen[fiber];
  return out;
}

struct ExpectedFrame {
  uint32_t b_shot = 0;
  uint32_t pair = 0;
  uint16_t flags = 0;
  uint16_t outputs = 0;
  uint64_t time = 0;
  uint8_t epoch = 0, layout = 0;
  uint16_t held_delay = 0;
  uint32_t freq = 0;
  uint16_t phase_a = 0, phase_b = 0;
  int16_t phasor_re = 0, phasor_im = 0;
  Config cfg;
  std::vector<ExpectedBin> bins;
  int marks[8] = {};
  // a closing pair gives a header; the others only stream their bins
  bool header = true;
  bool emit = true;
  uint16_t span_pairs = 0;
};

struct Checks {
  bool missing = true, clipped = false, jump = false;
};

int first_cause(const Checks &checks, bool unlocked, bool other, int other_event) {
  if (checks.missing) return EV_MISSING;
  if (checks.clipped) return EV_CLIPPED;
  if (checks.jump) return EV_JUMP;
  if (unlocked) return EV_UNLOCKED;
  if (other) return other_event;
  return -1;
}

// model of the unit page: pairing rules
struct PairModel {
  bool burst_seen = false;
  Burst burst;
  bool held = false;
  bool record_seen = false;
  uint32_t held_next = 0, held_pair = 0;
  uint8_t held_epoch = 0;
  bool held_unlocked = false;
  Checks held_checks;
  uint64_t held_time = 0;
  uint16_t held_phase = 0;
  std::vector<Bfp> held_store;
  Reflectors held_reflectors;
  const Tables *tables = nullptr;
  bool layout_seen = false;
  uint8_t layout = 0;
  uint64_t counts[16] = {};
  std::deque<ExpectedFrame> frames;
  // span of the next closing pair: its first pair number and the flags of
  // its kept pairs that did not close
  uint32_t span_start = 0;
  uint16_t span_flags = 0;
  uint64_t closing = 0, not_closing = 0, flags_from_span = 0, span_saturated = 0, origins = 0;

  void reset() {
    burst_seen = false;
    held = false;
    record_seen = false;
    layout_seen = false;
    span_start = 0;
    span_flags = 0;
  }

  void on_burst(const Burst &value) {
    burst_seen = true;
    burst = value;
  }

  std::vector<Bfp> window(const Shot &shot, int phasor_re, int phasor_im) {
    std::vector<Bfp> out;
    for (int lag = shot.cfg.offset; lag < shot.cfg.offset + shot.cfg.bins; lag++) {
      for (int lane = 0; lane < LANES; lane++) {
        int index = lag * LANES + lane;
        int64_t re = shot.code_b ? shot.b_re[index] : shot.a_re[index];
        int64_t im = shot.code_b ? shot.b_im[index] : shot.a_im[index];
        out.push_back(quantize(re, im, phasor_re, phasor_im));
      }
    }
    return out;
  }

  void count(int event) {
    if (event >= 0) counts[event]++;
  }

  void on_shot(const Shot &shot) {
    // a B with its A: the launch before it was the A of its pair, and no
    // origin came between them
    bool with_a = shot.code_b && held && held_pair == shot.pair && held_next == shot.shot && !shot.first;
    check(!record_seen || shot.after_a == with_a, "shot %u: record says %s its A", shot.shot,
          shot.after_a ? "a B with" : "no B with");
    record_seen = true;
    if (shot.first) {
      span_start = 0;
      span_flags = 0;
      origins++;
    }
    bool own_burst = burst_seen && burst.tag == shot.shot;
    Checks own;
    own.missing = !own_burst || burst.missing;
    own.clipped = own_burst && burst.clipped;
    own.jump = own_burst && burst.jump;
    if (!shot.code_b) {
      if (held) count(first_cause(held_checks, held_unlocked, true, EV_A_WITHOUT_B));
      held = true;
      held_next = shot.shot + 1;
      held_pair = shot.pair;
      held_epoch = shot.cfg.epoch;
      held_unlocked = shot.unlocked;
      held_checks = own;
      held_time = shot.time;
      held_phase = burst.phase;
      if (VARIANT_S) {
        held_reflectors = reflectors(shot, *tables, 16384, 0);
      } else {
        held_store = window(shot, 16384, 0);
      }
      return;
    }
    bool formed = with_a && held_epoch == shot.cfg.epoch;
    Checks both;
    both.missing = held_checks.missing || own.missing;
    both.clipped = held_checks.clipped || own.clipped;
    both.jump = held_checks.jump || own.jump;
    if (with_a) {
      int cause = first_cause(both, held_unlocked, !formed, EV_B_WITHOUT_A);
      count(cause);
      if (formed && cause < 0) keep(shot);
    } else {
      if (held) count(first_cause(held_checks, held_unlocked, true, EV_A_WITHOUT_B));
      count(first_cause(own, false, true, EV_B_WITHOUT_A));
    }
    held = false;
  }

  void keep(const Shot &shot) {
    ExpectedFrame frame;
    frame.b_shot = shot.shot;
    frame.pair = shot.pair;
    bool initial = !layout_seen || layout != shot.cfg.layout;
    layout_seen = true;
    layout = shot.cfg.layout;
    int fibers = (shot.cfg.fibers & 1) + ((shot.cfg.fibers >> 1) & 1);
    frame.flags = (initial ? 1 : 0) | (shot.pps_failed ? 2 : 0) | (shot.ref_failed ? 4 : 0) |
                  (shot.cfg.accumulate ? 8 : 0) | (shot.cfg.highpass ? 16 : 0);
    int group_log2 = 0;
    while ((1 << (group_log2 + 1)) <= shot.cfg.decimate_bins) group_log2++;
    frame.outputs = uint16_t(fibers * ((shot.cfg.bins - shot.cfg.gauge) >> group_log2));
    if (VARIANT_S) {
      int outputs = 0;
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        if ((shot.cfg.fibers >> fiber) & 1) outputs += tables->sensors[fiber];
      }
      frame.outputs = uint16_t(outputs);
      if (held_reflectors.overflow) frame.flags |= 32;
    }
    close_span(shot, frame);
    frame.time = held_time;
    frame.epoch = shot.cfg.epoch;
    frame.layout = shot.cfg.layout;
    frame.held_delay = shot.held_delay;
    frame.freq = shot.held_freq;
    frame.phase_a = held_phase;
    frame.phase_b = burst.phase;
    frame.phasor_re = burst.phasor_re;
    frame.phasor_im = burst.phasor_im;
    frame.cfg = shot.cfg;
    if (VARIANT_S) {
      keep_reflectors(shot, frame);
      return;
    }
    std::vector<Bfp> b = window(shot, burst.phasor_re, burst.phasor_im);
    check(b.size() == held_store.size(), "model window sizes differ");
    for (size_t index = 0; index < b.size(); index++) {
      ExpectedBin bin;
      bin.lane = int(index % LANES);
      bin.re = held_store[index].value_re() + b[index].value_re();
      bin.im = held_store[index].value_im() + b[index].value_im();
      frame.bins.push_back(bin);
    }
    frames.push_back(frame);
  }

  // a kept pair closes its span when its B record ends the period
  void close_span(const Shot &shot, ExpectedFrame &frame) {
    constexpr uint16_t SPAN_FLAGS = 1 | 2 | 4 | 32;
    frame.emit = shot.period_end;
    frame.header = shot.period_end;
    uint32_t length = shot.pair + 1 - span_start;
    frame.span_pairs = uint16_t(std::min<uint32_t>(length, 4095));
    if (shot.cfg.decimate_pairs > 1) frame.flags |= 64;
    if (!frame.header) {
      span_flags |= frame.flags & SPAN_FLAGS;
      not_closing++;
      return;
    }
    if (shot.cfg.decimate_pairs > 1) {
      if (span_flags & ~frame.flags) flags_from_span++;
      frame.flags |= span_flags;
    }
    span_saturated += length >= 4095;
    span_start = shot.pair + 1;
    span_flags = 0;
    closing++;
  }

  // each B reflector is summed with the A reflector of the same fiber and index
  void keep_reflectors(const Shot &shot, ExpectedFrame &frame) {
    std::map<std::pair<int, int>, Bfp> held;
    for (const Reflector &a : held_reflectors.list) held[{a.fiber, a.index}] = a.value;
    Reflectors b = reflectors(shot, *tables, burst.phasor_re, burst.phasor_im);
    check(b.list.size() == held_reflectors.list.size(), "model: B has %zu reflectors, A %zu",
          b.list.size(), held_reflectors.list.size());
    for (const Reflector &reflector : b.list) {
      auto found = held.find({reflector.fiber, reflector.index});
      if (found == held.end()) {
        check(false, "model: B reflector %d of fiber %d not in A", reflector.index, reflector.fiber);
        continue;
      }
      ExpectedBin bin;
      bin.lane = reflector.fiber;
      bin.index = reflector.index;
      bin.sample = reflector.sample;
      bin.re = found->second.value_re() + reflector.value.value_re();
      bin.im = found->second.value_im() + reflector.value.value_im();
      frame.bins.push_back(bin);
    }
    for (int fiber = 0; fiber < FIBERS; fiber++) frame.marks[fiber] = held_reflectors.marks[fiber];
    frames.push_back(frame);
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_pair> top;
  std::mt19937_64 random;
  PairModel model;
  uint64_t cycle = 0;
  uint64_t dut_counts[16] = {};
  std::vector<uint32_t> shot_ends;
  int shots_open = 0;
  bool in_frame = false;
  bool header_pending = false;
  uint64_t header_cycle = 0;
  ExpectedFrame *current = nullptr;
  size_t frame_index = 0;
  size_t frames_seen = 0;
  size_t bins_checked = 0;
  size_t nonzero_bins = 0;
  std::vector<int> nonzero_lags;
  std::deque<ExpectedFrame> pending;
  std::deque<uint64_t> input_cycles;
  uint16_t window_offset = 0;
  // shot number of the record on i_ctx
  uint32_t shot_driven = 0;
  bool code_b_driven = false;
  // S: tables, bitmap requests in flight, and the sum stream's runs
  Tables tables;
  Config current_cfg;
  std::deque<std::pair<uint64_t, uint16_t>> bitmap_requests;
  uint64_t bitmap_reads = 0;
  std::vector<std::pair<int, int>> nonzero_reflectors;
  uint64_t last_sum_period = 0;
  size_t sum_run = 0;
  size_t longest_run = 0;
  size_t flagged_headers = 0;
  size_t headers_seen = 0;
  std::vector<uint16_t> header_spans;
  std::vector<uint16_t> header_flags;

  explicit Bench(int argc, char **argv, uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vmth_pair>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_valid = 0;
    top->i_first = 0;
    top->i_burst_valid = 0;
    top->i_bitmap_data = 0;
    model.tables = &tables;
    drive_sensor_counts();
    leave_reset(*top, [this] { tick(); });
  }

  void tick() {
    clock_and_read(*top, [this] { monitor(); }, cycle, WATCHDOG_CYCLES);
  }

  void monitor() {
    for (int event = 0; event < 13; event++) {
      if ((top->o_events >> event) & 1) dut_counts[event]++;
    }
    check((top->o_events & ~0x3f0u) == 0, "event outside bits 4 to 9");
    if (VARIANT_S) serve_bitmap();
    if (top->o_shot_end) {
      check(shots_open > 0, "shot end %u without a shot", top->o_shot_end_num);
      if (shots_open > 0) shots_open--;
      shot_ends.push_back(top->o_shot_end_num);
    }
    if (VARIANT_S) {
      monitor_s();
      return;
    }
    if (top->o_header_valid) {
      check(!header_pending, "second header before the frame");
      check(!model.frames.empty(), "header without an expected frame");
      header_pending = true;
      header_cycle = cycle;
      if (!model.frames.empty()) {
        check(model.frames.front().header, "header of pair %u, which does not close its span",
              model.frames.front().pair);
        check_header(model.frames.front());
      }
    }
    if (top->o_valid) {
      if (top->o_first) {
        check(!in_frame, "first inside a frame");
        bool header = !model.frames.empty() && model.frames.front().header;
        if (header) {
          check(header_pending && header_cycle < cycle, "first bin without an earlier header");
        } else {
          check(!header_pending, "first bin of a pair that does not close, after a header");
        }
        header_pending = false;
        in_frame = true;
        bins_checked = 0;
        if (model.frames.empty()) {
          check(false, "frame that the model does not keep");
          in_frame = false;
          return;
        }
        pending.push_back(model.frames.front());
        model.frames.pop_front();
        check_ctx(pending.back());
      }
      ExpectedFrame *open = open_frame("bin");
      if (!open) return;
      const ExpectedFrame &frame = *open;
      const ExpectedBin &bin = frame.bins[bins_checked];
      int64_t re = sign_extend(top->o_i, 26);
      int64_t im = sign_extend(top->o_q, 26);
      check(re == bin.re && im == bin.im && int(top->o_lane) == bin.lane,
            "pair %u bin %zu: got (%lld, %lld) lane %d, expected (%lld, %lld) lane %d", frame.pair,
            bins_checked, (long long)re, (long long)im, int(top->o_lane), (long long)bin.re,
            (long long)bin.im, bin.lane);
      if (re != 0 || im != 0) {
        nonzero_bins++;
        nonzero_lags.push_back(int(bins_checked / LANES) + window_offset);
      }
      bool last = bins_checked + 1 == frame.bins.size();
      check(bool(top->o_last) == last, "last flag at bin %zu", bins_checked);
      check(!top->o_first || bins_checked == 0, "first flag inside a frame");
      bins_checked++;
      if (top->o_last) {
        in_frame = false;
        frames_seen++;
      }
    }
  }

  // the frame that a bin or sum belongs to, its latency from the input checked;
  // null outside a frame and past its last bin
  ExpectedFrame *open_frame(const char *what) {
    if (!in_frame || pending.empty()) {
      check(false, "%s outside a frame", what);
      return nullptr;
    }
    ExpectedFrame &frame = pending.back();
    if (bins_checked >= frame.bins.size()) {
      check(false, "%s past the last of the frame", what);
      return nullptr;
    }
    // outputs seen after an edge belong to the next clock
    uint64_t period = cycle + 1;
    if (input_cycles.empty()) {
      check(false, "%s without an input", what);
    } else {
      check(period - input_cycles.front() == LATENCY, "latency %llu, expected %d",
            (unsigned long long)(period - input_cycles.front()), LATENCY);
      input_cycles.pop_front();
    }
    return &frame;
  }

  void drive_sensor_counts() {
    Packer packer;
    for (int fiber = 7; fiber >= 0; fiber--) packer.add(9, tables.sensors[fiber]);
    packer.write(top->i_sensor_count, 3);
  }

  // the bitmap RAM of mth_regs: a word exactly three clocks after its request,
  // junk in every other clock
  void serve_bitmap() {
    uint64_t period = cycle + 1;
    if (top->o_bitmap_read) {
      int address = top->o_bitmap_addr;
      int fiber = address >> 7;
      int word = address & (BITMAP_WORDS - 1);
      bitmap_reads++;
      check((current_cfg.fibers >> fiber) & 1, "bitmap read of disabled fiber %d", fiber);
      check(word * 32 < current_cfg.bins, "bitmap word %d beyond a window of %d bins", word,
            current_cfg.bins);
      check(word < (MAX_BINS + 31) / 32, "bitmap word %d beyond MAX_BINS", word);
      bitmap_requests.push_back({period + TABLE_READ_LATENCY, uint16_t(address)});
    }
    if (!bitmap_requests.empty() && bitmap_requests.front().first == period) {
      int address = bitmap_requests.front().second;
      top->i_bitmap_data = tables.bitmap[address >> 7][address & (BITMAP_WORDS - 1)];
      bitmap_requests.pop_front();
    } else {
      top->i_bitmap_data = uint32_t(random());
    }
  }

  void monitor_s() {
    uint64_t period = cycle + 1;
    check(!top->o_first && !top->o_last, "first or last flag in S");
    if (top->o_header_valid) {
      check(!in_frame, "header inside a frame");
      if (model.frames.empty()) {
        check(false, "header without an expected frame");
      } else {
        check(model.frames.front().header, "header of pair %u, which does not close its span",
              model.frames.front().pair);
        pending.push_back(model.frames.front());
        model.frames.pop_front();
        check_header(pending.back());
        flagged_headers += get_bits(top->o_header, HEADER_FLAGS_LSB + 5, 1);
        in_frame = true;
        bins_checked = 0;
      }
    }
    // a kept pair that does not close streams its sums and walk without a header
    if ((top->o_valid || top->o_walk) && !in_frame && !model.frames.empty() && !model.frames.front().header) {
      pending.push_back(model.frames.front());
      model.frames.pop_front();
      in_frame = true;
      bins_checked = 0;
    }
    if (top->o_valid) {
      ExpectedFrame *open = open_frame("sum");
      if (!open) return;
      const ExpectedFrame &frame = *open;
      const ExpectedBin &bin = frame.bins[bins_checked];
      int64_t re = sign_extend(top->o_i, 26);
      int64_t im = sign_extend(top->o_q, 26);
      check(re == bin.re && im == bin.im && int(top->o_lane) == bin.lane &&
                int(top->o_index) == bin.index,
            "pair %u sum %zu: got (%lld, %lld) fiber %d index %d, expected (%lld, %lld) fiber %d "
            "index %d",
            frame.pair, bins_checked, (long long)re, (long long)im, int(top->o_lane),
            int(top->o_index), (long long)bin.re, (long long)bin.im, bin.lane, bin.index);
      if (re != 0 || im != 0) {
        nonzero_bins++;
        nonzero_reflectors.push_back({int(top->o_lane), int(top->o_index)});
      }
      sum_run = (sum_run > 0 && last_sum_period + 1 == period) ? sum_run + 1 : 1;
      longest_run = std::max(longest_run, sum_run);
      last_sum_period = period;
      bins_checked++;
    }
    if (top->o_walk) {
      check(top->o_shot_end, "walk without a shot end");
      if (!in_frame || pending.empty()) {
        check(false, "walk outside a kept B");
      } else {
        const ExpectedFrame &frame = pending.back();
        check(bins_checked == frame.bins.size(), "walk after %zu of %zu sums", bins_checked,
              frame.bins.size());
        check(top->o_shot_end_num == frame.b_shot, "walk of shot %u, expected %u",
              top->o_shot_end_num, frame.b_shot);
        for (int fiber = 0; fiber < FIBERS; fiber++) {
          int marks = int(get_bits(top->o_marks, 10 * fiber, 10));
          check(marks == frame.marks[fiber], "pair %u fiber %d: %d marks, expected %d", frame.pair,
                fiber, marks, frame.marks[fiber]);
        }
        check_ctx(frame);
        in_frame = false;
        frames_seen++;
      }
    } else if (top->o_shot_end && in_frame) {
      check(false, "kept B ended without a walk");
      in_frame = false;
    }
  }

  void check_header(const ExpectedFrame &frame) {
    headers_seen++;
    header_spans.push_back(uint16_t(get_bits(top->o_header, 0, 12)));
    header_flags.push_back(uint16_t(get_bits(top->o_header, HEADER_FLAGS_LSB, 16)));
    check(code_b_driven && top->o_header_shot == shot_driven,
          "header shot %u, the shot started is %u (%s)", uint32_t(top->o_header_shot), shot_driven,
          code_b_driven ? "B" : "A");
    check(frame.b_shot == shot_driven, "model: header of shot %u, the shot started is %u", frame.b_shot,
          shot_driven);
    const auto &h = top->o_header;
    // header_t from bit 267 down
    check(get_bits(h, 236, 32) == frame.pair, "header pair %llu, expected %u",
          (unsigned long long)get_bits(h, 236, 32), frame.pair);
    check(get_bits(h, HEADER_FLAGS_LSB, 16) == frame.flags, "pair %u: header flags %llx, expected %x", frame.pair,
          (unsigned long long)get_bits(h, HEADER_FLAGS_LSB, 16), frame.flags);
    check(get_bits(h, 204, 16) == frame.outputs, "header outputs %llu, expected %u",
          (unsigned long long)get_bits(h, 204, 16), frame.outputs);
    check(get_bits(h, 172, 32) == (frame.time >> 32) && get_bits(h, 140, 32) == (frame.time & 0xffffffffu),
          "header launch time");
    check(get_bits(h, 132, 8) == frame.epoch && get_bits(h, 124, 8) == frame.layout, "header epochs");
    check(get_bits(h, 108, 16) == frame.held_delay, "header held delay");
    check(get_bits(h, 76, 32) == uint32_t(sign_extend(frame.freq & 0xffffff, 24)), "header frequency");
    check(get_bits(h, 60, 16) == frame.phase_a && get_bits(h, 44, 16) == frame.phase_b,
          "header launch phases");
    check(get_bits(h, 28, 16) == uint16_t(frame.phasor_re) &&
              get_bits(h, 12, 16) == uint16_t(frame.phasor_im),
          "header phasor");
    check(get_bits(h, 0, 12) == frame.span_pairs, "pair %u: span of %llu pairs, expected %u", frame.pair,
          (unsigned long long)get_bits(h, 0, 12), frame.span_pairs);
  }

  void check_ctx(const ExpectedFrame &frame) {
    const auto &c = top->o_ctx;
    // frame_ctx_t, 106 bits
    check(get_bits(c, 74, 32) == frame.b_shot, "ctx shot");
    check(get_bits(c, 66, 8) == frame.cfg.epoch && get_bits(c, 58, 8) == frame.cfg.layout, "ctx epochs");
    check(get_bits(c, 42, 16) == frame.cfg.bins, "ctx bins");
    check(get_bits(c, 37, 5) == frame.cfg.gauge, "ctx gauge");
    check(get_bits(c, 29, 8) == (frame.cfg.fibers & (VARIANT_S ? 0xffu : 3u)), "ctx fibers");
    check(get_bits(c, 13, 16) == frame.cfg.fade, "ctx fade");
    check(get_bits(c, 12, 1) == frame.cfg.accumulate && get_bits(c, 11, 1) == frame.cfg.highpass &&
              get_bits(c, 7, 4) == frame.cfg.highpass_shift,
          "ctx unwrap fields");
    check(get_bits(c, 6, 1) == frame.emit, "pair %u: ctx emit %d, expected %d", frame.pair,
          int(get_bits(c, 6, 1)), int(frame.emit));
    check(get_bits(c, 5, 1) == (frame.cfg.decimate_pairs > 1) && get_bits(c, 0, 5) == frame.cfg.decimate_bins,
          "pair %u: ctx decimation fields", frame.pair);
  }

  void idle(int clocks) {
    top->i_valid = 0;
    top->i_first = 0;
    for (int step = 0; step < clocks; step++) tick();
  }

  void reset() {
    top->i_rst_n = 0;
    idle(4);
    top->i_rst_n = 1;
    idle(1);
    model.reset();
    bitmap_requests.clear();
    header_pending = false;
    in_frame = false;
    shots_open = 0;
  }

  void run_shot(const Shot &shot) {
    if (shot.reset_before) reset();
    if (shot.burst.send) {
      Packer packer;
      pack_burst(shot.burst, packer);
      packer.write(top->i_burst, 4);
      top->i_burst_valid = 1;
      tick();
      top->i_burst_valid = 0;
      model.on_burst(shot.burst);
    }
    idle(1 + int(random() % 8));
    Record record = pack_shot(shot);
    int words = int(sizeof(top->i_ctx) / 4);
    if (words != (record.width + 31) / 32) check(false, "shot_t of %d words, field lists of %d bits", words, record.width);
    window_offset = shot.cfg.offset;
    current_cfg = shot.cfg;
    drive_sensor_counts();
    model.on_shot(shot);
    bool kept = !model.frames.empty();
    // S: only the reflectors of a kept B reach the output
    std::vector<size_t> output_samples;
    size_t next_output = 0;
    if (VARIANT_S && kept) {
      for (const ExpectedBin &bin : model.frames.back().bins) output_samples.push_back(bin.sample);
    }
    size_t shot_ends_before = shot_ends.size();
    for (int lag = 0; lag < shot.lags; lag++) {
      for (int lane = 0; lane < LANES; lane++) {
        int index = lag * LANES + lane;
        if (lag == 0 && lane == 0) {
          record.write(top->i_ctx, words);
          shot_driven = shot.shot;
          code_b_driven = shot.code_b;
          shots_open++;
        }
        top->i_valid = 1;
        top->i_first = lag == 0;
        top->i_lane = lane;
        top->i_a_i = uint32_t(shot.a_re[index]) & 0x1ffffff;
        top->i_a_q = uint32_t(shot.a_im[index]) & 0x1ffffff;
        top->i_b_i = uint32_t(shot.b_re[index]) & 0x1ffffff;
        top->i_b_q = uint32_t(shot.b_im[index]) & 0x1ffffff;
        if (VARIANT_S) {
          if (next_output < output_samples.size() && output_samples[next_output] == size_t(index)) {
            input_cycles.push_back(cycle);
            next_output++;
          }
        } else if (kept && lag >= shot.cfg.offset && lag < shot.cfg.offset + shot.cfg.bins) {
          input_cycles.push_back(cycle);
        }
        tick();
        // a lane sample every clock in S, at most every second clock in D
        if (!VARIANT_S) idle((random() % 8 == 0) ? 2 : 1);
      }
    }
    idle(LATENCY + 8);
    check(shot_ends.size() == shot_ends_before + 1, "shot %u: %zu shot ends", shot.shot,
          shot_ends.size() - shot_ends_before);
    if (shot_ends.size() == shot_ends_before + 1) {
      check(shot_ends.back() == shot.shot, "shot end number %u, expected %u", shot_ends.back(),
            shot.shot);
    }
    for (int event = 4; event <= 9; event++) {
      check(dut_counts[event] == model.counts[event], "after shot %u: event %d counted %llu, expected %llu",
            shot.shot, event, (unsigned long long)dut_counts[event],
            (unsigned long long)model.counts[event]);
    }
    check(model.frames.empty(), "after shot %u: %zu expected frames not seen", shot.shot,
          model.frames.size());
    model.frames.clear();
    check(input_cycles.empty(), "after shot %u: %zu window samples not output", shot.shot,
          input_cycles.size());
    input_cycles.clear();
    if (VARIANT_S) {
      check(!in_frame, "after shot %u: no walk", shot.shot);
      in_frame = false;
      check(bitmap_requests.empty(), "after shot %u: bitmap requests unanswered", shot.shot);
    }
  }
};

// shot sequences
struct Sequence {
  std::mt19937_64 &random;
  uint32_t next_shot = 0;
  uint32_t next_pair = 0;
  // the launch made last, for the record bits that the timebase sets
  bool origin_pending = true;
  bool made = false;
  bool last_b = false;
  uint32_t last_shot = 0, last_pair = 0;
  uint32_t held_freq = 0;
  uint64_t time = 1000;
  Config cfg;

  int64_t random_corr() {
    int bits = int(random() % (CORR_BITS + 1));
    if (bits == 0) return 0;
    int64_t limit = (int64_t(1) << (bits - 1));
    int64_t value = int64_t(random() % uint64_t(2 * limit)) - limit;
    if (value < -(int64_t(1) << 24)) value = -(int64_t(1) << 24);
    return value;
  }

  // a new origin: grid point 0 next, and the next launch is its first
  void origin() {
    next_pair = 0;
    origin_pending = true;
  }

  Shot make(bool code_b) {
    Shot shot;
    shot.shot = next_shot++;
    shot.code_b = code_b;
    shot.pair = next_pair;
    if (code_b) next_pair++;
    shot.first = origin_pending;
    shot.after_a = code_b && !shot.first && made && !last_b && last_pair == shot.pair &&
                   last_shot + 1 == shot.shot;
    origin_pending = false;
    made = true;
    last_b = code_b;
    last_shot = shot.shot;
    last_pair = shot.pair;
    // the period fields ride in the B record only
    uint32_t pairs = std::max<uint32_t>(1, cfg.decimate_pairs);
    shot.period_index = code_b ? uint8_t(shot.pair % pairs) : 0;
    shot.period_end = code_b && shot.pair % pairs == pairs - 1;
    shot.time = time;
    time += 7777;
    shot.held_delay = 321;
    if (!code_b) held_freq = uint32_t(random()) & 0xffffff;
    shot.held_freq = held_freq;
    shot.pps_failed = (random() % 4) == 0;
    shot.ref_failed = (random() % 4) == 0;
    shot.cfg = cfg;
    shot.burst.tag = shot.shot;
    shot.burst.phase = uint16_t(random());
    shot.burst.freq = int32_t(random() % 0x1000000) - 0x800000;
    if (code_b) {
      double angle = double(random() % 100000) / 100000.0 * 2.0 * M_PI;
      shot.burst.phasor_re = int16_t(std::lround(16384.0 * std::cos(angle)));
      shot.burst.phasor_im = int16_t(std::lround(16384.0 * std::sin(angle)));
    }
    shot.lags = cfg.offset + cfg.bins + 2 + int(random() % 4);
    size_t samples = size_t(shot.lags) * LANES;
    shot.a_re.resize(samples);
    shot.a_im.resize(samples);
    shot.b_re.resize(samples);
    shot.b_im.resize(samples);
    for (size_t index = 0; index < samples; index++) {
      shot.a_re[index] = random_corr();
      shot.a_im[index] = random_corr();
      shot.b_re[index] = random_corr();
      shot.b_im[index] = random_corr();
    }
    return shot;
  }
};

// an isolated reflector on each lane, correlated with a Golay pair
void reflector(Shot &a, Shot &b, int log2_length, int lag, const std::vector<std::pair<int, int>> &amplitude) {
  std::vector<int> code_a, code_b;
  golay_pair(log2_length, code_a, code_b);
  int length = int(code_a.size());
  auto autocorrelation = [&](const std::vector<int> &code, int shift) {
    int sum = 0;
    for (int chip = 0; chip < length; chip++) {
      int other = chip + shift;
      if (other >= 0 && other < length) sum += code[chip] * code[other];
    }
    return sum;
  };
  for (int index = 0; index < a.lags; index++) {
    for (int lane = 0; lane < LANES; lane++) {
      int shift = index - lag;
      int sample = index * LANES + lane;
      int ra = (std::abs(shift) < length) ? autocorrelation(code_a, shift) : 0;
      int rb = (std::abs(shift) < length) ? autocorrelation(code_b, shift) : 0;
      a.a_re[sample] = int64_t(amplitude[lane].first) * ra;
      a.a_im[sample] = int64_t(amplitude[lane].second) * ra;
      b.b_re[sample] = int64_t(amplitude[lane].first) * rb;
      b.b_im[sample] = int64_t(amplitude[lane].second) * rb;
    }
  }
}

// S tables: each bit of an enabled fiber set with the given probability, a
// disabled fiber's words left as junk
void fill_bitmap(Bench &bench, int fiber, double density) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (int word = 0; word < BITMAP_WORDS; word++) {
    uint32_t value = 0;
    for (int bit = 0; bit < 32; bit++) {
      if (uniform(bench.random) < density) value |= 1u << bit;
    }
    bench.tables.bitmap[fiber][word] = value;
  }
}

void random_tables(Bench &bench, uint8_t fibers) {
  static const double densities[] = {0.0, 0.02, 0.1, 0.5, 0.9, 1.0};
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    if ((fibers >> fiber) & 1) {
      fill_bitmap(bench, fiber, densities[bench.random() % 6]);
    } else {
      for (int word = 0; word < BITMAP_WORDS; word++) bench.tables.bitmap[fiber][word] = uint32_t(bench.random());
    }
    bench.tables.sensors[fiber] = uint16_t(bench.random() % 257);
  }
}

int finish(Bench &bench, const char *name) {
  std::printf("%s: %zu frames checked, events 4..9 = %llu %llu %llu %llu %llu %llu, %zu shot ends\n",
              name, bench.frames_seen, (unsigned long long)bench.dut_counts[4],
              (unsigned long long)bench.dut_counts[5], (unsigned long long)bench.dut_counts[6],
              (unsigned long long)bench.dut_counts[7], (unsigned long long)bench.dut_counts[8],
              (unsigned long long)bench.dut_counts[9], bench.shot_ends.size());
  if (VARIANT_S) {
    std::printf("%s: %llu bitmap reads, longest run of sums %zu clocks\n", name,
                (unsigned long long)bench.bitmap_reads, bench.longest_run);
  }
  return end_case(*bench.top);
}

// an A and a B with a reflector of 64-chip codes on every lane at a random lag
// of the window, amplitudes scaled by the trial; equal launch phases, so the
// phasor is exactly one. Gives the lag.
int reflector_pair(Bench &bench, Sequence &sequence, int trial, Shot &a, Shot &b) {
  a = sequence.make(false);
  b = sequence.make(true);
  b.lags = a.lags;
  for (auto *values : {&b.a_re, &b.a_im, &b.b_re, &b.b_im}) values->resize(size_t(a.lags) * LANES, 0);
  b.burst.phasor_re = 16384;
  b.burst.phasor_im = 0;
  int lag = sequence.cfg.offset + 5 + int(bench.random() % (sequence.cfg.bins - 10));
  std::vector<std::pair<int, int>> amplitude;
  for (int lane = 0; lane < LANES; lane++) {
    int scale = 1 << (2 + (trial * 3 + lane) % 15);
    amplitude.push_back({int(bench.random() % (2 * scale)) - scale, int(bench.random() % (2 * scale)) - scale});
    if (amplitude.back().first == 0 && amplitude.back().second == 0) amplitude.back().first = 1;
  }
  reflector(a, b, 6, lag, amplitude);
  return lag;
}

// S: every fiber carries a reflector, and its bin is marked among random others;
// the sums of the other marks cancel
int case_cancel_s(Bench &bench, Sequence &sequence) {
  int kept = 0;
  for (int trial = 0; trial < 8; trial++) {
    sequence.cfg.bins = uint16_t(std::min(MAX_BINS, 40 + 8 * trial));
    sequence.cfg.offset = uint16_t(trial * 3);
    sequence.cfg.fibers = 0xff;
    Shot a, b;
    int lag = reflector_pair(bench, sequence, trial, a, b);
    int bin = lag - sequence.cfg.offset;
    // even trials mark every bin, odd ones a random half
    int expected_index[8];
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      fill_bitmap(bench, fiber, (trial % 2 == 0) ? 1.0 : 0.5);
      bench.tables.bitmap[fiber][bin / 32] |= 1u << (bin % 32);
      expected_index[fiber] = 0;
      for (int earlier = 0; earlier < bin; earlier++) {
        expected_index[fiber] += (bench.tables.bitmap[fiber][earlier / 32] >> (earlier % 32)) & 1;
      }
    }
    size_t nonzero_before = bench.nonzero_bins;
    bench.nonzero_reflectors.clear();
    bench.run_shot(a);
    bench.run_shot(b);
    size_t nonzero = bench.nonzero_bins - nonzero_before;
    bool at_reflector = true;
    for (auto &seen : bench.nonzero_reflectors) {
      at_reflector = at_reflector && seen.second == expected_index[seen.first];
    }
    check(nonzero == FIBERS && at_reflector, "reflector at lag %d: %zu nonzero sums", lag, nonzero);
    std::printf("reflector at lag %d, %s bins marked: %zu nonzero sums\n", lag,
                (trial % 2 == 0) ? "all" : "half the", nonzero);
    kept++;
  }
  check(bench.frames_seen == size_t(kept), "%zu frames, expected %d", bench.frames_seen, kept);
  return finish(bench, "cancel");
}

int case_cancel(Bench &bench, Sequence &sequence) {
  if (VARIANT_S) return case_cancel_s(bench, sequence);
  int kept = 0;
  for (int trial = 0; trial < 6; trial++) {
    sequence.cfg.bins = uint16_t(std::min(MAX_BINS, 40 + 8 * trial));
    sequence.cfg.offset = uint16_t(trial * 3);
    Shot a, b;
    int lag = reflector_pair(bench, sequence, trial, a, b);
    size_t nonzero_before = bench.nonzero_bins;
    bench.nonzero_lags.clear();
    bench.run_shot(a);
    bench.run_shot(b);
    size_t nonzero = bench.nonzero_bins - nonzero_before;
    bool one_lag = true;
    for (int seen : bench.nonzero_lags) one_lag = one_lag && seen == lag;
    check(nonzero == LANES && one_lag, "reflector at lag %d: %zu nonzero bins", lag, nonzero);
    std::printf("reflector at lag %d, amplitude scale 2^%d: %zu nonzero bins\n", lag,
                2 + (trial * 3) % 15, nonzero);
    kept++;
  }
  check(bench.frames_seen == size_t(kept), "%zu frames, expected %d", bench.frames_seen, kept);
  return finish(bench, "cancel");
}

int case_random(Bench &bench, Sequence &sequence, int pairs) {
  // shot numbers with a nonzero upper half, which the other cases leave at 0
  sequence.next_shot = 0xA5C30000u;
  for (int pair = 0; pair < pairs; pair++) {
    sequence.cfg.bins = uint16_t(1 + bench.random() % MAX_BINS);
    sequence.cfg.offset = uint16_t(bench.random() % 20);
    sequence.cfg.gauge = uint8_t(1 + bench.random() % 16);
    if (sequence.cfg.bins <= sequence.cfg.gauge) sequence.cfg.gauge = 1;
    sequence.cfg.fibers = uint8_t(1 + bench.random() % (VARIANT_S ? 255 : 3));
    sequence.cfg.fade = uint16_t(bench.random());
    sequence.cfg.accumulate = bench.random() & 1;
    sequence.cfg.highpass = bench.random() & 1;
    sequence.cfg.highpass_shift = uint8_t(bench.random() % 16);
    if (pair % 5 == 4) {
      sequence.cfg.epoch++;
      if (bench.random() & 1) sequence.cfg.layout++;
    }
    if (VARIANT_S) random_tables(bench, sequence.cfg.fibers);
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    // a reset between pairs, after the last bin has left the pipeline
    a.reset_before = pair % 50 == 49;
    int kind = pair % 6;
    // extreme phasors, including non-unit ones that saturate
    if (kind == 1) { b.burst.phasor_re = -16384; b.burst.phasor_im = 0; }
    if (kind == 2) { b.burst.phasor_re = 0; b.burst.phasor_im = 16384; }
    if (kind == 3) { b.burst.phasor_re = 32767; b.burst.phasor_im = -32768; }
    if (kind == 4) {
      int64_t big = (int64_t(1) << 24) - 1;
      for (size_t index = 0; index < b.b_re.size(); index++) {
        b.b_re[index] = (index % 3 == 0) ? big : -(int64_t(1) << 24);
      }
      for (size_t index = 0; index < a.a_im.size(); index++) {
        a.a_im[index] = (index % 2 == 0) ? big : -(int64_t(1) << 24);
      }
    }
    bench.run_shot(a);
    bench.run_shot(b);
  }
  check(bench.frames_seen == size_t(pairs), "%zu frames, expected %d", bench.frames_seen, pairs);
  return finish(bench, "random");
}

// counts written out by hand for each case, so the model is checked as well
void check_counts(Bench &bench, const std::vector<int> &expected, const char *where) {
  for (int event = EV_MISSING; event <= EV_A_WITHOUT_B; event++) {
    check(bench.dut_counts[event] == uint64_t(expected[event]) &&
              bench.model.counts[event] == uint64_t(expected[event]),
          "%s: event %d counted %llu, model %llu, expected %d", where, event,
          (unsigned long long)bench.dut_counts[event], (unsigned long long)bench.model.counts[event],
          expected[event]);
  }
}

int case_rules(Bench &bench, Sequence &sequence) {
  sequence.cfg.bins = uint16_t(std::min(12, MAX_BINS));
  sequence.cfg.offset = 3;
  if (VARIANT_S) {
    sequence.cfg.fibers = 0xa7;
    random_tables(bench, sequence.cfg.fibers);
  }
  std::vector<int> expected_counts(16, 0);
  size_t expected_frames = 0;

  auto pair = [&](auto change_a, auto change_b) {
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    change_a(a);
    change_b(b);
    bench.run_shot(a);
    bench.run_shot(b);
  };
  auto none = [](Shot &) {};

  // a B after reset
  {
    Shot b = sequence.make(true);
    bench.run_shot(b);
    expected_counts[EV_B_WITHOUT_A]++;
  }
  pair(none, none);
  expected_frames++;
  pair([](Shot &a) { a.burst.missing = true; }, none);
  expected_counts[EV_MISSING]++;
  pair(none, [](Shot &b) { b.burst.missing = true; });
  expected_counts[EV_MISSING]++;
  pair([](Shot &a) { a.burst.clipped = true; }, none);
  expected_counts[EV_CLIPPED]++;
  pair(none, [](Shot &b) { b.burst.clipped = true; });
  expected_counts[EV_CLIPPED]++;
  pair([](Shot &a) { a.burst.jump = true; }, none);
  expected_counts[EV_JUMP]++;
  pair(none, [](Shot &b) { b.burst.jump = true; });
  expected_counts[EV_JUMP]++;
  pair([](Shot &a) { a.unlocked = true; }, none);
  expected_counts[EV_UNLOCKED]++;
  // the lowest cause wins, once
  pair([](Shot &a) { a.burst.clipped = true; a.unlocked = true; }, [](Shot &b) { b.burst.missing = true; });
  expected_counts[EV_MISSING]++;
  pair([](Shot &a) { a.burst.jump = true; }, [](Shot &b) { b.burst.clipped = true; });
  expected_counts[EV_CLIPPED]++;
  // a burst that never arrives, and one with another shot's tag
  pair([](Shot &a) { a.burst.send = false; }, none);
  expected_counts[EV_MISSING]++;
  pair(none, [](Shot &b) { b.burst.tag = b.shot + 5; });
  expected_counts[EV_MISSING]++;
  pair(none, none);
  expected_frames++;
  // A followed by A
  {
    Shot a = sequence.make(false);
    sequence.next_pair++;
    bench.run_shot(a);
    pair(none, none);
    expected_counts[EV_A_WITHOUT_B]++;
    expected_frames++;
  }
  // A whose B point was skipped, then a B of a later pair whose A was skipped
  {
    Shot a = sequence.make(false);
    sequence.next_pair++;
    sequence.next_shot++;
    Shot b = sequence.make(true);
    bench.run_shot(a);
    bench.run_shot(b);
    expected_counts[EV_A_WITHOUT_B]++;
    expected_counts[EV_B_WITHOUT_A]++;
  }
  // same, with a clipped A and a B whose burst is missing: two counts
  {
    Shot a = sequence.make(false);
    a.burst.clipped = true;
    sequence.next_pair++;
    Shot b = sequence.make(true);
    b.burst.missing = true;
    bench.run_shot(a);
    bench.run_shot(b);
    expected_counts[EV_CLIPPED]++;
    expected_counts[EV_MISSING]++;
  }
  // an A shot running past 2^17 lags: the lag count holds at its end, so no
  // later sample falls into the window again
  pair(
      [&](Shot &a) {
        a.lags = (1 << 17) + 300;
        size_t samples = size_t(a.lags) * LANES;
        for (auto *lane : {&a.a_re, &a.a_im, &a.b_re, &a.b_im}) {
          size_t filled = lane->size();
          lane->resize(samples);
          for (size_t index = filled; index < samples; index++) (*lane)[index] = sequence.random_corr();
        }
      },
      none);
  expected_frames++;
  // a commit between A and B
  pair(none, [](Shot &b) { b.cfg.epoch++; });
  expected_counts[EV_B_WITHOUT_A]++;
  sequence.cfg.epoch += 1;
  pair(none, none);
  expected_frames++;
  // a new layout marks the next frame as initial
  sequence.cfg.epoch++;
  sequence.cfg.layout++;
  sequence.cfg.bins = uint16_t(std::min(20, MAX_BINS));
  sequence.cfg.offset = 0;
  pair(none, none);
  expected_frames++;
  pair(none, none);
  expected_frames++;
  check_counts(bench, expected_counts, "before the reset");
  // reset between A and B
  {
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    b.reset_before = true;
    bench.run_shot(a);
    bench.run_shot(b);
    expected_counts[EV_B_WITHOUT_A]++;
    pair(none, none);
    expected_frames++;
  }
  check_counts(bench, expected_counts, "at the end");
  check(bench.frames_seen == expected_frames, "%zu frames, expected %zu", bench.frames_seen,
        expected_frames);
  std::printf("rules: expected counts 4..9 = %d %d %d %d %d %d\n",
              expected_counts[4], expected_counts[5], expected_counts[6], expected_counts[7],
              expected_counts[8], expected_counts[9]);
  return finish(bench, "rules");
}

// S corner cases, each a kept pair
int case_edges(Bench &bench, Sequence &sequence) {
  size_t expected_frames = 0;
  auto pair = [&](const char *what) {
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    size_t frames_before = bench.frames_seen;
    bench.longest_run = 0;
    bench.run_shot(a);
    bench.run_shot(b);
    expected_frames++;
    std::printf("%s: %zu frames, longest run of sums %zu clocks\n", what,
                bench.frames_seen - frames_before, bench.longest_run);
  };

  // adjacent marks on all eight fibers: one sum in every clock of the window
  sequence.cfg.bins = uint16_t(MAX_BINS);
  sequence.cfg.offset = 7;
  sequence.cfg.fibers = 0xff;
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 1.0);
  pair("every bin marked");
  check(bench.longest_run == size_t(FIBERS) * MAX_BINS, "longest run of sums %zu, expected %d",
        bench.longest_run, FIBERS * MAX_BINS);

  // no marks: the walk still comes, with no sums and M = 0
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 0.0);
  pair("no bin marked");

  // disabled fibers hold junk, here every bit set
  sequence.cfg.fibers = 0x5a;
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    fill_bitmap(bench, fiber, ((sequence.cfg.fibers >> fiber) & 1) ? 0.3 : 1.0);
  }
  pair("disabled fibers with junk");

  // mark counts of 1, 2, 3, 5, ... leave the last row part filled, one mark
  // on the last bin of the window
  sequence.cfg.fibers = 0xff;
  sequence.cfg.bins = uint16_t(std::min(MAX_BINS, 37));
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    fill_bitmap(bench, fiber, 0.0);
    for (int mark = 0; mark < fiber + 1; mark++) {
      int bin = sequence.cfg.bins - 1 - 3 * mark;
      if (bin >= 0) bench.tables.bitmap[fiber][bin / 32] |= 1u << (bin % 32);
    }
  }
  pair("marks at the window end");

  // window from lag 0, marks from bin 0, and a window of one bin
  sequence.cfg.offset = 0;
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 0.6);
  for (int fiber = 0; fiber < FIBERS; fiber++) bench.tables.bitmap[fiber][0] |= 1;
  pair("window from lag 0");
  sequence.cfg.bins = 1;
  pair("one bin");

  // one fiber alone, the last one
  sequence.cfg.bins = uint16_t(MAX_BINS);
  sequence.cfg.offset = 2;
  sequence.cfg.fibers = 0x80;
  random_tables(bench, sequence.cfg.fibers);
  pair("fiber 7 alone");

  check(bench.frames_seen == expected_frames, "%zu frames, expected %zu", bench.frames_seen,
        expected_frames);
  return finish(bench, "edges");
}

// more than 512 marks on a fiber, at MAX_BINS of 1,024 or more
int case_overflow(Bench &bench, Sequence &sequence) {
  if (MAX_BINS < 1024) {
    check(false, "the overflow case needs MAX_BINS of 1,024 or more, not %d", MAX_BINS);
    return finish(bench, "overflow");
  }
  size_t expected_frames = 0;
  int expected_flags = 0;
  auto pair = [&](const char *what, bool flag) {
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    bench.longest_run = 0;
    bench.run_shot(a);
    bench.run_shot(b);
    expected_frames++;
    expected_flags += flag;
    std::printf("%s: longest run of sums %zu clocks\n", what, bench.longest_run);
  };
  auto first_marks = [&](int fiber, int marks) {
    fill_bitmap(bench, fiber, 0.0);
    for (int bin = 0; bin < marks; bin++) bench.tables.bitmap[fiber][bin / 32] |= 1u << (bin % 32);
  };

  // the whole store: 512 reflectors on each of the eight fibers, later marks dropped
  sequence.cfg.bins = uint16_t(MAX_BINS);
  sequence.cfg.offset = 1;
  sequence.cfg.fibers = 0xff;
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 1.0);
  pair("every bin marked", true);
  check(bench.longest_run == size_t(FIBERS) * REFLECTOR_MAX, "longest run %zu, expected %d",
        bench.longest_run, FIBERS * REFLECTOR_MAX);

  // exactly 512 marks sets no flag, 513 does
  sequence.cfg.bins = 700;
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 0.2);
  first_marks(2, 512);
  pair("512 marks", false);
  first_marks(5, 513);
  pair("513 marks", true);

  // a dense fiber past 512 beside sparse ones, random phasor
  sequence.cfg.bins = uint16_t(MAX_BINS);
  sequence.cfg.fibers = 0x3c;
  random_tables(bench, sequence.cfg.fibers);
  fill_bitmap(bench, 3, 0.4);
  pair("one dense fiber", true);

  // the flag is the A's: a following pair without overflow is clear
  for (int fiber = 0; fiber < FIBERS; fiber++) fill_bitmap(bench, fiber, 0.05);
  pair("sparse again", false);

  check(bench.frames_seen == expected_frames, "%zu frames, expected %zu", bench.frames_seen,
        expected_frames);
  check(bench.flagged_headers == size_t(expected_flags), "%zu headers with flag bit 5, expected %d",
        bench.flagged_headers, expected_flags);
  std::printf("overflow: %zu headers with flag bit 5, expected %d\n", bench.flagged_headers,
              expected_flags);
  return finish(bench, "overflow");
}

// origins that come between an A and its B, and origins whose first launch
// is not the A of pair 0. Counts and header spans are written out as well.
int case_origin(Bench &bench, Sequence &sequence) {
  sequence.cfg.bins = uint16_t(std::min(12, MAX_BINS));
  sequence.cfg.offset = 2;
  if (VARIANT_S) {
    sequence.cfg.fibers = 0x3c;
    random_tables(bench, sequence.cfg.fibers);
  }
  std::vector<int> expected_counts(16, 0);
  std::vector<uint16_t> expected_spans;
  size_t expected_frames = 0;

  auto run = [&](bool code_b, auto change) {
    Shot shot = sequence.make(code_b);
    change(shot);
    bench.run_shot(shot);
  };
  auto none = [](Shot &) {};
  auto pair = [&](auto change_a, auto change_b) {
    run(false, change_a);
    run(true, change_b);
  };
  auto kept = [&](int span) {
    pair(none, none);
    expected_frames++;
    expected_spans.push_back(uint16_t(span));
  };

  sequence.origin();
  kept(1);
  kept(1);

  // the first launch of an origin is the B of pair 0, right after the A of
  // pair 0 of the origin before: two counts and no frame
  sequence.origin();
  run(false, none);
  sequence.origin();
  run(true, none);
  expected_counts[EV_A_WITHOUT_B]++;
  expected_counts[EV_B_WITHOUT_A]++;
  kept(2);

  // the same with causes of their own on both shots
  sequence.origin();
  run(false, [](Shot &a) { a.burst.clipped = true; });
  sequence.origin();
  run(true, [](Shot &b) { b.burst.jump = true; });
  expected_counts[EV_CLIPPED]++;
  expected_counts[EV_JUMP]++;
  kept(2);

  // an A of pair 2, then an origin whose first launch is the B of pair 1
  run(false, none);
  sequence.origin();
  sequence.next_pair = 1;
  run(true, none);
  expected_counts[EV_A_WITHOUT_B]++;
  expected_counts[EV_B_WITHOUT_A]++;
  kept(3);

  // an origin whose first launch is the B of pair 0, with no A held
  sequence.origin();
  run(true, none);
  expected_counts[EV_B_WITHOUT_A]++;
  kept(2);
  kept(1);

  // an origin whose first launch is the A of pair 1
  sequence.origin();
  sequence.next_pair = 1;
  kept(2);
  kept(1);

  // the A of pair 0 of a new origin after the A of pair 0 of the one before
  sequence.origin();
  run(false, none);
  sequence.origin();
  expected_counts[EV_A_WITHOUT_B]++;
  kept(1);

  // two pairs a period: the span flags of pair 2 are dropped at an origin
  // whose first launch is the A of pair 1, which closes a span of two pairs
  sequence.cfg.epoch++;
  sequence.cfg.decimate_pairs = 2;
  auto clean = [](Shot &shot) {
    shot.pps_failed = false;
    shot.ref_failed = false;
  };
  auto failed = [](Shot &shot) {
    shot.pps_failed = true;
    shot.ref_failed = true;
  };
  sequence.origin();
  pair(none, clean);
  pair(none, clean);
  expected_spans.push_back(2);
  pair(none, failed);
  sequence.origin();
  sequence.next_pair = 1;
  pair(none, clean);
  expected_spans.push_back(2);
  expected_frames += 4;
  size_t last_header = bench.header_flags.size();
  check(last_header > 0 && (bench.header_flags[last_header - 1] & 6) == 0,
        "flags of a pair before the origin in the header after it");
  sequence.cfg.epoch++;
  sequence.cfg.decimate_pairs = 1;
  kept(1);

  check_counts(bench, expected_counts, "origin");
  check(bench.frames_seen == expected_frames, "%zu frames, expected %zu", bench.frames_seen,
        expected_frames);
  check(bench.header_spans == expected_spans, "%zu headers, spans differ from those written out",
        bench.header_spans.size());
  for (size_t index = 0; index < std::min(bench.header_spans.size(), expected_spans.size()); index++) {
    check(bench.header_spans[index] == expected_spans[index], "header %zu: span %u, expected %u", index,
          bench.header_spans[index], expected_spans[index]);
  }
  std::printf("origin: expected counts 4..9 = %d %d %d %d %d %d, %zu headers\n", expected_counts[4],
              expected_counts[5], expected_counts[6], expected_counts[7], expected_counts[8],
              expected_counts[9], expected_spans.size());
  return finish(bench, "origin");
}

// temporal decimation in the rules: a header only for a kept pair whose B ends
// its period, flags ORed over the kept pairs of the span, the span length with
// its restart at the first launch of an origin and its saturation, and the
// output count with K
int case_decimate(Bench &bench, Sequence &sequence) {
  if (MAX_BINS < 40) {
    check(false, "the decimate case needs MAX_BINS of 40 or more, not %d", MAX_BINS);
    return finish(bench, "decimate");
  }
  size_t kept = 0;
  int discarded_closing = 0, skipped_closing = 0, alone_closing = 0;
  auto pair = [&](bool discard) {
    Shot a = sequence.make(false);
    Shot b = sequence.make(true);
    if (discard) b.burst.missing = true;
    bench.run_shot(a);
    bench.run_shot(b);
    kept += !discard;
    return b.period_end;
  };
  auto commit = [&](uint16_t pairs, uint8_t bins, int gauge, uint8_t fibers) {
    sequence.cfg.epoch++;
    sequence.cfg.layout++;
    sequence.cfg.decimate_pairs = pairs;
    // S takes K of 1 only
    sequence.cfg.decimate_bins = VARIANT_S ? 1 : bins;
    sequence.cfg.gauge = uint8_t(gauge);
    sequence.cfg.fibers = VARIANT_S ? 0xff : fibers;
    sequence.cfg.bins = uint16_t(gauge + bins + int(bench.random() % (MAX_BINS - gauge - bins < 24 ? 1 : 24)));
    if (VARIANT_S) random_tables(bench, sequence.cfg.fibers);
  };
  sequence.cfg.offset = 2;

  // M = 4, K = 2: emitting pairs discarded, skipped and reached by a B alone,
  // so their spans carry into the next period
  commit(4, 2, 3, 3);
  int emitting_count = 0;
  for (int round = 0; round < 48; round++) {
    uint32_t next = sequence.next_pair;
    bool emitting = next % 4 == 3;
    int roll = emitting ? emitting_count++ % 5 : 4;
    if (emitting && roll == 0) {
      pair(true);
      discarded_closing++;
    } else if (emitting && roll == 1) {
      sequence.next_pair++;
      sequence.next_shot += 2;
      skipped_closing++;
    } else if (emitting && roll == 2) {
      sequence.next_shot++;
      bench.run_shot(sequence.make(true));
      alone_closing++;
    } else {
      pair(bench.random() % 6 == 0);
    }
  }

  // an origin in mid-span: its first launch restarts the span and its flags
  while (sequence.next_pair % 4 != 1) pair(false);
  sequence.origin();
  for (int round = 0; round < 12; round++) pair(false);

  // M = 256, K = 16: pair numbers jump by thousands inside a span, which
  // saturates at 4,095, then a span of the period alone
  commit(256, 16, 1, 1);
  sequence.next_pair = 256 + 10;
  pair(false);
  sequence.next_pair += 2000;
  pair(false);
  sequence.next_pair += 2000;
  pair(false);
  while (sequence.next_pair % 256 != 255) sequence.next_pair++;
  pair(false);
  sequence.next_pair += 200;
  pair(false);
  while (sequence.next_pair % 256 != 254) sequence.next_pair++;
  pair(false);
  pair(false);

  // M = 3 with K of 4, 8 and 16 and one fiber or two, a new layout on a pair
  // that does not close, and M = 1 after it
  for (int step = 0; step < 9; step++) {
    const uint8_t groups[] = {4, 8, 16};
    const uint8_t selections[] = {1, 2, 3};
    commit(3, groups[step % 3], 1 + int(bench.random() % 16), selections[step / 3]);
    while (sequence.next_pair % 3 != 0) sequence.next_pair++;
    for (int round = 0; round < 7; round++) pair(bench.random() % 7 == 0);
  }
  commit(1, 1, 2, 3);
  for (int round = 0; round < 5; round++) pair(false);

  const PairModel &model = bench.model;
  std::printf("decimate: %zu kept pairs, %llu closing and %llu not, %llu headers with flags from earlier pairs "
              "of the span, %llu saturated spans, %llu origins, emitting pairs %d discarded, %d skipped and %d "
              "reached by a B alone\n",
              kept, (unsigned long long)model.closing, (unsigned long long)model.not_closing,
              (unsigned long long)model.flags_from_span, (unsigned long long)model.span_saturated,
              (unsigned long long)model.origins, discarded_closing, skipped_closing, alone_closing);
  check(bench.frames_seen == kept, "%zu frames, expected %zu", bench.frames_seen, kept);
  check(bench.headers_seen == model.closing, "%zu headers, expected %llu", bench.headers_seen,
        (unsigned long long)model.closing);
  check(model.closing > 20 && model.not_closing > 60, "too few closing or other pairs");
  check(model.flags_from_span > 3, "flags of earlier pairs in only %llu headers",
        (unsigned long long)model.flags_from_span);
  check(model.span_saturated >= 1 && model.origins >= 2, "no saturated span or no origin in mid-span");
  check(discarded_closing >= 2 && skipped_closing >= 2 && alone_closing >= 2,
        "emitting pairs without a frame: %d discarded, %d skipped, %d by a B alone", discarded_closing,
        skipped_closing, alone_closing);
  return finish(bench, "decimate");
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = plusarg_text(argc, argv, "case", "random");
  uint64_t seed = plusarg_number(argc, argv, "seed", 1);
  int pairs = int(plusarg_number(argc, argv, "pairs", 40));
  Bench bench(argc, argv, seed);
  Sequence sequence{bench.random};
  std::printf("case %s, seed %llu, MAX_BINS %d\n", name.c_str(), (unsigned long long)seed, MAX_BINS);
  if (name == "cancel") return case_cancel(bench, sequence);
  if (name == "random") return case_random(bench, sequence, pairs);
  if (name == "rules") return case_rules(bench, sequence);
  if (name == "origin") return case_origin(bench, sequence);
  if (name == "decimate") return case_decimate(bench, sequence);
  if (VARIANT_S && name == "edges") return case_edges(bench, sequence);
  if (VARIANT_S && name == "overflow") return case_overflow(bench, sequence);
  std::printf("unknown case %s\nFAIL\n", name.c_str());
  return 1;
}
