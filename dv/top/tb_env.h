#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <random>
#include <vector>

#include "Vmth_top___024root.h"
#include "golay.h"
#include "shot_fields.h"
#include "top_env.h"

// register map from the register header
namespace reg {
constexpr uint32_t ID = MTH_ID;
constexpr uint32_t CAPS = MTH_CAPS;
constexpr uint32_t CONTROL = MTH_CONTROL;
constexpr uint32_t COMMIT = MTH_COMMIT;
constexpr uint32_t STATUS = MTH_STATUS;
constexpr uint32_t IRQ_STATUS = MTH_IRQ_STATUS;
constexpr uint32_t IRQ_ENABLE = MTH_IRQ_ENABLE;
constexpr uint32_t TIME_SECONDS_SET = MTH_TIME_SECONDS_SET;
constexpr uint32_t TIME_TICKS = MTH_TIME_TICKS;
constexpr uint32_t TIME_SECONDS = MTH_TIME_SECONDS;
constexpr uint32_t LOOP_FREQ = MTH_LOOP_FREQ;
constexpr uint32_t LOOP_DELAY = MTH_LOOP_DELAY;
constexpr uint32_t GRID_PERIOD = MTH_GRID_PERIOD;
constexpr uint32_t GRID_OFFSET = MTH_GRID_OFFSET;
constexpr uint32_t GRID_LAUNCH_DELAY = MTH_GRID_LAUNCH_DELAY;
constexpr uint32_t RING_BASE_LO = MTH_RING_BASE_LO;
constexpr uint32_t RING_BASE_HI = MTH_RING_BASE_HI;
constexpr uint32_t RING_SLOTS = MTH_RING_SLOTS;
constexpr uint32_t RING_SLOT_PAGES = MTH_RING_SLOT_PAGES;
constexpr uint32_t RING_PRODUCER = MTH_RING_PRODUCER;
constexpr uint32_t RING_CONSUMER = MTH_RING_CONSUMER;
constexpr uint32_t STAGING = MTH_STAGING;
constexpr uint32_t ACTIVE = MTH_ACTIVE;
constexpr uint32_t EPOCH = MTH_EPOCH;
constexpr uint32_t COUNT = MTH_COUNT(0);
constexpr uint32_t EVENT_BASE_LO = MTH_EVENT_BASE_LO;
constexpr uint32_t EVENT_BASE_HI = MTH_EVENT_BASE_HI;
constexpr uint32_t EVENT_RECORDS = MTH_EVENT_RECORDS;
constexpr uint32_t EVENT_PRODUCER = MTH_EVENT_PRODUCER;
constexpr uint32_t EVENT_CONSUMER = MTH_EVENT_CONSUMER;

// bank offsets
constexpr uint32_t CODE = MTH_BANK_CODE;
constexpr uint32_t BINS = MTH_BANK_BINS;
constexpr uint32_t BIN_OFFSET = MTH_BANK_BIN_OFFSET;
constexpr uint32_t ROUND_TRIP = MTH_BANK_ROUND_TRIP;
constexpr uint32_t GUARD = MTH_BANK_GUARD;
constexpr uint32_t GAUGE = MTH_BANK_GAUGE;
constexpr uint32_t FIBERS = MTH_BANK_FIBERS;
constexpr uint32_t FADE = MTH_BANK_FADE;
constexpr uint32_t UNWRAP = MTH_BANK_UNWRAP;
constexpr uint32_t MOD_DELAY = MTH_BANK_MOD_DELAY;
constexpr uint32_t SEARCH = MTH_BANK_SEARCH;
constexpr uint32_t BURST_ENERGY = MTH_BANK_BURST_ENERGY;
constexpr uint32_t BURST_PEAK = MTH_BANK_BURST_PEAK;
constexpr uint32_t CLIP = MTH_BANK_CLIP;
constexpr uint32_t LOOP = MTH_BANK_LOOP;
constexpr uint32_t LASER = MTH_BANK_LASER;
constexpr uint32_t LASER_AVERAGE = MTH_BANK_LASER_AVERAGE;
constexpr uint32_t BANK_WORDS = 16;
constexpr uint32_t LASER_STATUS = MTH_LASER_STATUS;
constexpr uint32_t LASER_FREQ = MTH_LASER_FREQ;
constexpr uint32_t LASER_STATUS_LOCKED = 1u << 0;
constexpr uint32_t LASER_STATUS_SETTLED = 1u << 3;

constexpr uint32_t STATUS_RUNNING = MTH_STATUS_RUNNING;
constexpr uint32_t STATUS_LOST_LOCK = MTH_STATUS_LOST_LOCK;
constexpr uint32_t STATUS_REF_FAULT = MTH_STATUS_REF_FAULT;
constexpr uint32_t STATUS_TIMING_LOCKED = MTH_STATUS_TIMING_LOCKED;
constexpr uint32_t STATUS_DMA_IDLE = MTH_STATUS_DMA_IDLE;
}  // namespace reg

// build parameters, as in test.mk
constexpr uint32_t CLOCKS_PER_SECOND = 200000;
constexpr uint32_t MAX_BINS = 512;
constexpr uint32_t MAX_CODE_LOG2 = 9;
constexpr int SENSE_LANES = 4;

template <size_t WORDS>
uint64_t wide_bits(const VlWide<WORDS> &wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned index = lsb + bit;
    if (index / 32 < WORDS && (wide[index / 32] >> (index % 32) & 1)) value |= 1ull << bit;
  }
  return value;
}

// one lane bin at the mth_pair output, seen on the top-level wires
struct BinSample {
  uint64_t cycle;
  uint32_t lane;
  int64_t re;
  int64_t im;
  bool first;
  bool last;
};

// D: the top-level host plus the internal wires the datapath cases read,
// the bin stream at the pair output and the frames entering mth_dma
class Env : public TopEnv {
 public:
  Env(VerilatedContext *context, uint64_t seed)
      : TopEnv(context, seed, Layout::D, CLOCKS_PER_SECOND) {}

  void print_loops(const char *label) {
    uint32_t status = read(reg::STATUS);
    uint32_t freq = read(reg::LOOP_FREQ);
    uint32_t delay = read(reg::LOOP_DELAY);
    note("%s: STATUS 0x%02x, LOOP_FREQ %d, LOOP_DELAY %u", label, status,
         int32_t(sign_extend(freq, 24)), delay);
  }

  uint64_t enable_at_next_pps() {
    uint64_t edge = TopEnv::enable_at_next_pps();
    epoch_expected = read(reg::EPOCH);
    return edge;
  }

  int64_t epoch_expected = -1;
  uint64_t seconds_set_clock = UINT64_MAX;
  uint64_t seconds_set_value = 0;

  std::vector<BinSample> bins;
  std::map<uint32_t, std::pair<int32_t, uint32_t>> loops_before_a;
  unsigned loops_compared = 0;
  unsigned loops_unsettled = 0;
  std::map<uint32_t, std::vector<uint32_t>> dma_words;
  std::map<uint32_t, Frame> dma_header_fields;
  uint64_t bodies_compared = 0;
  bool record_bins = false;

 protected:
  // internal streams carry nothing defined until reset has been applied
  void monitor(bool in_reset) override {
    if (in_reset) return;
    monitor_bins();
    monitor_dma_input();
  }

  void released() override {
    seconds_set_clock = UINT64_MAX;
    events_released();
    origin_cleared();
  }

  void origin_cleared() override {
    dma_headers_.clear();
    dma_words.clear();
    dma_header_fields.clear();
  }

  // the frame in memory against what entered mth_dma
  void frame_read(const Frame &frame) override {
    auto words = dma_words.find(frame.pair);
    check(words != dma_words.end(), "frame pair %u never entered the DMA", frame.pair);
    if (words != dma_words.end()) {
      check(words->second == frame.body,
            "frame pair %u: body differs from the DMA input (%zu words in, %zu out)", frame.pair,
            words->second.size(), frame.body.size());
      bodies_compared++;
    }
    auto fields = dma_header_fields.find(frame.pair);
    if (fields == dma_header_fields.end()) return;
    const Frame &in = fields->second;
    check(in.outputs == frame.outputs && in.flags == frame.flags && in.ticks == frame.ticks &&
              in.seconds == frame.seconds && in.freq == frame.freq &&
              in.held_delay == frame.held_delay && in.epoch == frame.epoch &&
              in.layout_epoch == frame.layout_epoch && in.phase_a == frame.phase_a &&
              in.phase_b == frame.phase_b && in.phasor_re == frame.phasor_re &&
              in.phasor_im == frame.phasor_im,
          "frame pair %u: header differs from the one given to the DMA", frame.pair);
  }

 private:
  void monitor_bins() {
    if (!record_bins) return;
    auto *root = top->rootp;
    if (!root->mth_top__DOT__bin_valid) return;
    BinSample sample;
    sample.cycle = cycle;
    sample.lane = root->mth_top__DOT__bin_lane;
    sample.re = sign_extend(root->mth_top__DOT__bin_i, 26);
    sample.im = sign_extend(root->mth_top__DOT__bin_q, 26);
    sample.first = root->mth_top__DOT__bin_first;
    sample.last = root->mth_top__DOT__bin_last;
    bins.push_back(sample);
  }

 public:
  // header_t of the package, from the most significant end
  static const std::vector<Field> &header_fields() { return HEADER_FIELDS; }

  template <size_t WORDS>
  static uint64_t header_field(const VlWide<WORDS> &wide, const char *name) {
    const std::vector<Field> &fields = header_fields();
    for (const Field &field : fields)
      if (std::string(field.name) == name)
        return wide_bits(wide, unsigned(field_lsb(fields, 0, name)), unsigned(field.width));
    return 0;
  }

  template <size_t WORDS>
  static Frame decode_header(const VlWide<WORDS> &wide) {
    static_assert(WORDS * 32 >= 268, "header_t narrower than its fields");
    Frame header;
    header.phasor_im = int32_t(sign_extend(header_field(wide, "phasor_im"), 16));
    header.phasor_re = int32_t(sign_extend(header_field(wide, "phasor_re"), 16));
    header.phase_b = uint32_t(header_field(wide, "phase_b"));
    header.phase_a = uint32_t(header_field(wide, "phase_a"));
    header.freq = int32_t(uint32_t(header_field(wide, "freq")));
    header.held_delay = uint32_t(header_field(wide, "held_delay"));
    header.layout_epoch = uint32_t(header_field(wide, "layout_epoch"));
    header.epoch = uint32_t(header_field(wide, "epoch"));
    header.ticks = uint32_t(header_field(wide, "ticks"));
    header.seconds = uint32_t(header_field(wide, "seconds"));
    header.outputs = uint32_t(header_field(wide, "outputs"));
    header.flags = uint32_t(header_field(wide, "flags"));
    header.pair = uint32_t(header_field(wide, "pair"));
    header.span_pairs = uint32_t(header_field(wide, "span_pairs"));
    return header;
  }

 private:
  // frames entering mth_dma: header first, then the body words
  void monitor_dma_input() {
    auto *root = top->rootp;
    if (root->mth_top__DOT__header_valid) {
      Frame header = decode_header(root->mth_top__DOT__header);
      dma_headers_.push_back(header.pair);
      dma_header_fields[header.pair] = header;
    }
    if (!root->mth_top__DOT__word_valid) return;
    if (root->mth_top__DOT__word_first) {
      if (dma_headers_.empty()) {
        check(false, "body words without a header at the DMA input");
        dma_pair_ = UINT32_MAX;
      } else {
        dma_pair_ = dma_headers_.front();
        dma_headers_.pop_front();
      }
      dma_words[dma_pair_].clear();
    }
    dma_words[dma_pair_].push_back(root->mth_top__DOT__word);
  }

  std::deque<uint32_t> dma_headers_;
  uint32_t dma_pair_ = UINT32_MAX;
};
