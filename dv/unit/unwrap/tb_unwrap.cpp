#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vmth_unwrap.h"
#include "model/mth_model_events.h"
#include "shot_fields.h"
#include "verilated.h"

namespace {

uint64_t error_count = 0;
uint64_t error_cycle = 0;

void check(bool condition, const char *format, ...) {
  if (condition) return;
  if (error_count++ >= 40) return;
  std::printf("ERROR @%llu: ", (unsigned long long)error_cycle);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

constexpr int PHASE_BITS = 14;
constexpr uint32_t PHASE_MASK = (1u << PHASE_BITS) - 1;
constexpr uint32_t ACC_MASK = (1u << 24) - 1;
constexpr uint64_t WATCHDOG_CYCLES = 20'000'000;
constexpr uint32_t INVALID_SENSOR_WORD = 0x01000000;
constexpr unsigned SENSORS_PER_FIBER = 256;

struct Context {
  bool accumulate = false;
  bool highpass = false;
  unsigned shift = 1;
  unsigned layout = 0;
  unsigned epoch = 0;
  unsigned bins = 64;
  unsigned gauge = 1;
  unsigned fibers = 3;
  uint32_t shot = 0;
  // period end of the pair, and M above 1
  bool emit = true;
  bool decimate = false;
  uint32_t pair = 0;
  bool event_enable = false;
  unsigned event_zone = 0;
  unsigned event_limit = 64;
};

// index is the sensor index fiber * 256 + sensor in S; in D the position in the frame is the index
struct Output {
  uint32_t phase = 0;
  uint32_t mag = 0;
  bool fade = false;
  uint32_t index = 0;
  bool invalid = false;
};

int32_t sign_extend(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1);
  return int32_t(value ^ sign) - int32_t(sign);
}

// bit-true model of the unit page
class UnwrapModel {
 public:
  UnwrapModel(size_t indexes, bool variant_s) : phase_(indexes), acc_(indexes), variant_s_(variant_s) {}

  std::vector<uint32_t> frame(const Context &ctx, const std::vector<Output> &outputs, bool *init_out) {
    bool init = !primed_ || ctx.layout != layout_;
    primed_ = true;
    layout_ = ctx.layout;
    count_ = init ? 0 : (count_ + 1) & 0x7FFF;
    uint32_t dither = 0;
    for (unsigned bit = 0; bit < ctx.shift; bit++) {
      if (count_ >> bit & 1) dither |= 1u << (ctx.shift - 1 - bit);
    }
    std::vector<uint32_t> words;
    for (size_t position = 0; position < outputs.size(); position++) {
      const Output &out = outputs[position];
      size_t n = variant_s_ ? out.index : position;
      if (variant_s_ && out.invalid) {
        words.push_back(INVALID_SENSOR_WORD);
        continue;
      }
      int32_t delta = sign_extend(out.phase - phase_[n], PHASE_BITS);
      int32_t acc = sign_extend(acc_[n], 24);
      uint32_t next;
      uint32_t field;
      if (ctx.decimate && !ctx.accumulate) {
        // boxcar of the period: no leak, cleared when the period ends
        uint32_t sum = uint32_t(int64_t(acc) + delta) & ACC_MASK;
        field = sum;
        next = ctx.emit ? 0 : sum;
      } else {
        int64_t leak = 0;
        if (ctx.highpass) {
          int64_t biased = int64_t(acc) + dither;
          leak = biased >= 0 ? biased >> ctx.shift : -((-biased + (1LL << ctx.shift) - 1) >> ctx.shift);
        }
        next = uint32_t(int64_t(acc) + delta - leak) & ACC_MASK;
        field = ctx.accumulate ? next : uint32_t(delta) & ACC_MASK;
      }
      if (init) {
        next = 0;
        field = 0;
      }
      phase_[n] = out.phase;
      acc_[n] = next;
      words.push_back(field | uint32_t(out.fade) << 24 | mag_code(out.mag) << 25);
    }
    *init_out = init;
    return words;
  }

  int32_t acc(size_t n) const { return sign_extend(acc_[n], 24); }
  uint32_t phase(size_t n) const { return phase_[n]; }

  // undo the count of the latest frame
  void hold_counter() { count_ = (count_ + 0x7FFF) & 0x7FFF; }

  static uint32_t mag_code(uint32_t mag) {
    unsigned position = 0;
    for (unsigned bit = 1; bit < 16; bit++) {
      if (mag >> bit & 1) position = bit;
    }
    uint32_t mantissa = ((mag << 3) >> position) & 7;
    return position << 3 | mantissa;
  }

 private:
  std::vector<uint32_t> phase_;
  std::vector<uint32_t> acc_;
  bool variant_s_ = false;
  bool primed_ = false;
  unsigned layout_ = 0;
  uint32_t count_ = 0;
};

struct Expected {
  uint32_t word;
  bool first;
  bool last;
  uint64_t edge;
};

// the trigger ports exist only in units of release 1.4 and later; the
// cases of the words build without them
template <class Top, class = void>
struct HasTriggers : std::false_type {};
template <class Top>
struct HasTriggers<Top, std::void_t<decltype(std::declval<Top &>().o_threshold_read)>> : std::true_type {};

constexpr unsigned ROOM_MAX = 64;
constexpr unsigned THRESHOLD_MASK = (1u << mth_events::THRESHOLD_W) - 1;
constexpr uint64_t GROUP_WAIT_CYCLES = 400;

struct GroupSeen {
  std::vector<uint32_t> events;
  unsigned limited = 0;
  bool more = false;
  uint32_t pair = 0;
  uint64_t end_edge = 0;
};

struct TriggerTally {
  uint64_t groups = 0;
  uint64_t records = 0;
  uint64_t limited = 0;
  uint64_t more = 0;
  uint64_t ambiguous = 0;
  uint64_t read_new = 0;
  uint64_t read_old = 0;
  uint64_t group_delay_max = 0;
};

class Bench {
 public:
  Bench(int argc, char **argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    top_.reset(new Vmth_unwrap(context_.get()));
    variant_s_ = std::string(context_->commandArgsPlusMatch("variant_s")).size() > 0;
    const char *seed = context_->commandArgsPlusMatch("seed=");
    if (seed[0]) random_.seed(std::strtoul(seed + 6, nullptr, 10));
    noise_.seed(random_() ^ 0x5A5A);
    indexes_ = variant_s_ ? 2048 : 2 * 64;
  }

  bool variant_s() const { return variant_s_; }
  size_t indexes() const { return indexes_; }
  std::mt19937_64 &random() { return random_; }
  static constexpr bool has_triggers() { return HasTriggers<Vmth_unwrap>::value; }

  void reset() {
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    top_->i_first = 0;
    top_->i_last = 0;
    for (int cycle = 0; cycle < 8; cycle++) step();
    top_->i_rst_n = 1;
    responses_.clear();
    groups_seen_.clear();
    open_ = GroupSeen();
    step();
  }

  void set_ctx(const Context &ctx) {
    for (size_t word = 0; word < sizeof(top_->i_ctx) / sizeof(top_->i_ctx[0]); word++) top_->i_ctx[word] = 0;
    put("pair", ctx.pair);
    put("event_enable", ctx.event_enable);
    put("event_zone", ctx.event_zone);
    put("event_limit", ctx.event_limit);
    put("shot", ctx.shot);
    put("epoch", ctx.epoch);
    put("layout_epoch", ctx.layout);
    put("bin_count", ctx.bins);
    put("gauge", ctx.gauge);
    put("fiber_enable", ctx.fibers);
    put("fade_threshold", 0x1234);
    put("accumulate", ctx.accumulate);
    put("highpass", ctx.highpass);
    put("highpass_shift", ctx.shift);
    put("emit", ctx.emit);
    put("decimate_pairs", ctx.decimate);
    put("decimate_bins", 1);
  }

  // threshold table, room and the clock of a table change
  mth_events::Thresholds &thresholds() { return table_; }
  void set_room(unsigned room, bool exact_clock) {
    room_ = room;
    room_exact_ = exact_clock;
  }
  void change_table_at(const mth_events::Thresholds &table, uint64_t clocks_after_first) {
    pending_table_ = table;
    change_after_first_ = clocks_after_first;
    change_pending_ = true;
  }
  const TriggerTally &tally() const { return tally_; }
  const mth_events::Group &last_group() const { return last_group_; }
  mth_events::Triggers &triggers() { return triggers_; }

  // one frame through the unit with random spacing, then drain
  std::vector<uint32_t> run_frame(UnwrapModel &model, const Context &ctx, const std::vector<Output> &outputs,
                                  bool *init) {
    std::vector<mth_events::Output> trigger_outputs = trigger_view(model, ctx, outputs);
    std::vector<uint32_t> words = model.frame(ctx, outputs, init);
    results_.clear();
    frame_table_ = table_;
    int gap_min = 2;
    int gap_max = variant_s_ ? gap_max_s_ : 6;
    for (size_t n = 0; n < outputs.size(); n++) {
      set_ctx(ctx);
      top_->i_valid = 1;
      top_->i_first = n == 0;
      top_->i_last = n + 1 == outputs.size();
      top_->i_phase = outputs[n].phase;
      top_->i_mag = outputs[n].mag;
      top_->i_fade = outputs[n].fade;
      top_->i_index = variant_s_ ? outputs[n].index : uint32_t(random_() & 0x7FF);
      top_->i_invalid = variant_s_ && outputs[n].invalid;
      if (ctx.emit) expected_.push_back({words[n], n == 0, n + 1 == outputs.size(), edge_ + 1});
      last_input_clock_ = edge_ + 1;
      if (n == 0) {
        room_edge_ = edge_ + 1 + 3;
        change_edge_ = edge_ + 1 + change_after_first_;
      }
      step();
      top_->i_valid = 0;
      top_->i_invalid = random_() & 1;
      top_->i_index = random_() & 0x7FF;
      int gap = gap_min + int(random_() % unsigned(gap_max - gap_min + 1));
      // vary the ctx between outputs to show it is read at the first only
      Context noise = ctx;
      noise.accumulate = random_() & 1;
      noise.layout = ctx.layout + 1;
      noise.emit = random_() & 1;
      noise.decimate = random_() & 1;
      noise.pair = uint32_t(noise_());
      noise.event_enable = noise_() & 1;
      noise.event_zone = unsigned(noise_() % 16);
      noise.event_limit = 1 + unsigned(noise_() % ROOM_MAX);
      set_ctx(noise);
      for (int idle = 1; idle < gap; idle++) step();
    }
    for (int idle = 0; idle < 8; idle++) step();
    check(expected_.empty(), "%zu outputs missing after the frame", expected_.size());
    if (has_triggers()) check_group(ctx, *init, trigger_outputs);
    change_pending_ = false;
    frames_++;
    emitted_ += ctx.emit;
    expected_.clear();
    return results_;
  }

  uint64_t edges() const { return edge_; }
  uint64_t frames() const { return frames_; }
  uint64_t emitted() const { return emitted_; }
  void set_gap_max_s(int gap) { gap_max_s_ = gap; }
  bool failed() const { return context_->gotError(); }

  void finish() { top_->final(); }

 private:
  void put(const char *name, uint64_t value) {
    int lsb = field_lsb(FRAME_CTX_FIELDS, 0, name);
    int width = 0;
    for (const Field &field : FRAME_CTX_FIELDS)
      if (std::strcmp(field.name, name) == 0) width = field.width;
    for (int bit = 0; bit < width; bit++) {
      if (value >> bit & 1) top_->i_ctx[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
    }
  }

  // fiber, j and increment of every output, from the state before the frame
  std::vector<mth_events::Output> trigger_view(const UnwrapModel &model, const Context &ctx,
                                               const std::vector<Output> &outputs) const {
    std::vector<mth_events::Output> view(outputs.size());
    for (size_t position = 0; position < outputs.size(); position++) {
      const Output &out = outputs[position];
      mth_events::Output &entry = view[position];
      if (variant_s_) {
        entry.state = out.index;
        mth_events::s_position(out.index, entry.fiber, entry.j);
        entry.invalid = out.invalid;
      } else {
        entry.state = unsigned(position);
        mth_events::d_position(unsigned(position), ctx.fibers, entry.fiber, entry.j);
      }
      entry.d = sign_extend(out.phase - model.phase(entry.state), PHASE_BITS);
      entry.fade = out.fade;
    }
    return view;
  }

  // a threshold changed in mid-frame may be read old or new by each output;
  // the records seen tell which, because every output is armed and the
  // allowance covers all of them in the cases that change it
  void check_group(const Context &ctx, bool init, const std::vector<mth_events::Output> &outputs) {
    while (groups_seen_.empty() && edge_ < last_input_clock_ + GROUP_WAIT_CYCLES) step();
    if (groups_seen_.empty()) {
      check(false, "pair %u: no group end within %llu clocks", ctx.pair, (unsigned long long)GROUP_WAIT_CYCLES);
      return;
    }
    GroupSeen seen = groups_seen_.front();
    groups_seen_.pop_front();
    check(groups_seen_.empty(), "pair %u: %zu more group ends", ctx.pair, groups_seen_.size());
    groups_seen_.clear();
    check(seen.end_edge >= last_input_clock_, "pair %u: group end in clock %llu, before the last output in %llu",
          ctx.pair, (unsigned long long)seen.end_edge, (unsigned long long)last_input_clock_);
    if (seen.end_edge >= last_input_clock_)
      tally_.group_delay_max = std::max(tally_.group_delay_max, seen.end_edge - last_input_clock_);

    mth_events::PairSettings settings;
    settings.pair = ctx.pair;
    settings.initialization = init;
    settings.enable = ctx.event_enable;
    settings.zone_shift = ctx.event_zone;
    settings.limit = ctx.event_limit;
    settings.room = room_;
    auto threshold_of = [&](unsigned, const mth_events::Output &output) -> unsigned {
      unsigned before = frame_table_.of(output.fiber, output.j, ctx.event_zone);
      unsigned after = table_.of(output.fiber, output.j, ctx.event_zone);
      if (before == after) return before;
      tally_.ambiguous++;
      bool recorded = false;
      for (uint32_t event : seen.events)
        recorded |= (event >> 17) == output.j && ((event >> 14) & 7) == output.fiber;
      unsigned size = mth_events::magnitude(output.d);
      unsigned chosen = recorded ? std::min(before, after) : std::max(before, after);
      if ((size >= before) != (size >= after)) (chosen == after ? tally_.read_new : tally_.read_old)++;
      return chosen;
    };
    mth_events::Group group = triggers_.evaluate(settings, outputs, threshold_of);
    last_group_ = group;

    tally_.groups += !group.records.empty();
    tally_.records += group.records.size();
    tally_.limited += group.limited;
    tally_.more += group.more;
    check(seen.pair == ctx.pair, "group end of pair %08x, expected %08x", seen.pair, ctx.pair);
    check(seen.more == group.more, "pair %u: more %d, expected %d", ctx.pair, seen.more, group.more);
    check(seen.limited == group.limited, "pair %u: %u triggers beyond the allowance, expected %u", ctx.pair,
          seen.limited, group.limited);
    check(seen.events.size() == group.records.size(), "pair %u: %zu records, expected %zu (allowance %u)", ctx.pair,
          seen.events.size(), group.records.size(), group.allowance);
    for (size_t index = 0; index < std::min(seen.events.size(), group.records.size()); index++) {
      uint32_t want = mth_events::event_word(group.records[index]);
      check(seen.events[index] == want, "pair %u record %zu: %08x, expected %08x (fiber %u j %u d %d)", ctx.pair,
            index, seen.events[index], want, group.records[index].fiber, group.records[index].j,
            group.records[index].d);
    }
  }

  // table answers and room of the clock about to end
  template <class Top>
  void drive_events(Top &top) {
    if constexpr (HasTriggers<Top>::value) {
      uint64_t clock = edge_ + 1;
      if (change_pending_ && clock == change_edge_) table_ = pending_table_;
      auto found = responses_.find(clock);
      if (found != responses_.end()) {
        top.i_threshold = found->second;
        responses_.erase(found);
      } else {
        top.i_threshold = uint32_t(noise_()) & THRESHOLD_MASK;
      }
      top.i_event_room = (room_exact_ && clock != room_edge_) ? unsigned(noise_() % (ROOM_MAX + 1)) : room_;
    }
  }

  // the trigger outputs are taken before the edge, as the next unit takes
  // them, because the threshold read may follow i_valid in the same clock
  template <class Top>
  void sample_events(Top &top) {
    if constexpr (HasTriggers<Top>::value) {
      uint64_t clock = edge_ + 1;
      if (top.o_threshold_read) {
        unsigned address = top.o_threshold_addr;
        responses_[clock + 3] = table_.value[(address >> 6) & 7][address & 63];
      }
      if (top.o_event_valid) open_.events.push_back(top.o_event);
      if (top.o_event_limited) open_.limited++;
      if (top.o_group_end) {
        open_.more = top.o_group_more;
        open_.pair = top.o_group_pair;
        open_.end_edge = clock;
        groups_seen_.push_back(open_);
        open_ = GroupSeen();
      }
    }
  }

  // inputs settle with the clock low, so that the assertions sample them
  void step() {
    drive_events(*top_);
    top_->i_clk = 0;
    top_->eval();
    if (top_->i_rst_n) sample_events(*top_);
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    edge_++;
    error_cycle = edge_;
    if (edge_ > WATCHDOG_CYCLES) {
      std::printf("ERROR: watchdog after %llu cycles\n", (unsigned long long)edge_);
      std::exit(2);
    }
    if (top_->i_rst_n) sample();
  }

  void sample() {
    if (!top_->o_valid) return;
    if (expected_.empty()) {
      check(false, "unexpected output %08x", top_->o_word);
      return;
    }
    Expected want = expected_.front();
    expected_.pop_front();
    check(top_->o_word == want.word, "word %08x, expected %08x", top_->o_word, want.word);
    check(top_->o_first == want.first && top_->o_last == want.last, "flags %d %d, expected %d %d",
          top_->o_first, top_->o_last, want.first, want.last);
    check(edge_ - want.edge == 4, "latency %llu clocks, expected 5",
          (unsigned long long)(edge_ - want.edge + 1));
    results_.push_back(top_->o_word);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_unwrap> top_;
  std::mt19937_64 random_{1};
  // inputs outside their sampling clocks draw from a generator of their own,
  // so the stimulus of the word cases stays as it was
  std::mt19937_64 noise_{2};
  bool variant_s_ = false;
  int gap_max_s_ = 4;
  size_t indexes_ = 0;
  uint64_t edge_ = 0;
  uint64_t frames_ = 0;
  uint64_t emitted_ = 0;
  std::deque<Expected> expected_;
  std::vector<uint32_t> results_;

  mth_events::Triggers triggers_;
  mth_events::Thresholds table_;
  mth_events::Thresholds frame_table_;
  mth_events::Thresholds pending_table_;
  bool change_pending_ = false;
  uint64_t change_after_first_ = 0;
  uint64_t change_edge_ = 0;
  unsigned room_ = ROOM_MAX;
  bool room_exact_ = false;
  uint64_t room_edge_ = 0;
  uint64_t last_input_clock_ = 0;
  std::map<uint64_t, uint32_t> responses_;
  std::deque<GroupSeen> groups_seen_;
  GroupSeen open_;
  mth_events::Group last_group_;
  TriggerTally tally_;
};

std::vector<Output> random_outputs(std::mt19937_64 &random, const std::vector<uint32_t> &previous, size_t count) {
  std::vector<Output> outputs(count);
  for (size_t n = 0; n < count; n++) {
    uint32_t roll = random() % 16;
    uint32_t base = n < previous.size() ? previous[n] : 0;
    if (roll == 0) {
      outputs[n].phase = random() & PHASE_MASK;
    } else if (roll == 1) {
      outputs[n].phase = (base + 8192) & PHASE_MASK;
    } else if (roll == 2) {
      outputs[n].phase = (base + 8191) & PHASE_MASK;
    } else {
      outputs[n].phase = (base + uint32_t(int32_t(random() % 2001) - 1000)) & PHASE_MASK;
    }
    uint32_t mag_roll = random() % 8;
    outputs[n].mag = mag_roll == 0 ? uint32_t(random() % 9) : uint32_t(random() & 0xFFFF) >> (random() % 16);
    outputs[n].fade = random() % 5 == 0;
  }
  return outputs;
}

// S outputs of a frame: enabled fibers ascending, sensors 0 to the fiber's count - 1,
// some of them invalid; both stay the same for as long as the layout does
struct Layout {
  std::vector<uint32_t> indexes;
  std::vector<bool> invalid;
};

Layout position_layout(size_t count) {
  Layout layout;
  for (size_t n = 0; n < count; n++) {
    layout.indexes.push_back(uint32_t(n));
    layout.invalid.push_back(false);
  }
  return layout;
}

Layout random_layout(std::mt19937_64 &random, size_t most, int invalid_percent) {
  Layout layout;
  while (layout.indexes.empty()) {
    unsigned fibers = unsigned(random() % 255) + 1;
    for (unsigned fiber = 0; fiber < 8; fiber++) {
      if (!(fibers >> fiber & 1)) continue;
      unsigned roll = unsigned(random() % 8);
      unsigned count = roll == 0 ? 0 : roll == 1 ? SENSORS_PER_FIBER : unsigned(random() % SENSORS_PER_FIBER);
      for (unsigned sensor = 0; sensor < count && layout.indexes.size() < most; sensor++) {
        layout.indexes.push_back(fiber * SENSORS_PER_FIBER + sensor);
        layout.invalid.push_back(int(random() % 100) < invalid_percent);
      }
    }
  }
  return layout;
}

void apply_layout(std::vector<Output> &outputs, const Layout &layout) {
  for (size_t n = 0; n < outputs.size(); n++) {
    outputs[n].index = layout.indexes[n];
    outputs[n].invalid = layout.invalid[n];
  }
}

std::vector<uint32_t> phases_of(const std::vector<Output> &outputs) {
  std::vector<uint32_t> phases;
  for (const Output &out : outputs) phases.push_back(out.phase);
  return phases;
}

// eight sensors on four fibers with gaps between them
Layout sparse_layout() {
  Layout layout;
  layout.indexes = {3, 260, 261, 700, 1030, 1535, 1800, 2047};
  layout.invalid.assign(layout.indexes.size(), false);
  return layout;
}

// many pairs with random modes, steps of exactly pi, and layout changes
void test_random(Bench &bench, int frames) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  std::vector<uint32_t> phases;
  Context ctx;
  Layout layout = bench.variant_s() ? random_layout(bench.random(), 2048, 12) : position_layout(100);
  int inits = 0;
  uint64_t invalid = 0, valid = 0;
  int accumulated = 0;
  int highpass = 0;
  for (int frame = 0; frame < frames; frame++) {
    auto &random = bench.random();
    ctx.accumulate = random() & 1;
    ctx.highpass = random() % 3 == 0;
    ctx.shift = 1 + unsigned(random() % 15);
    ctx.shot = 2 * frame;
    if (random() % 40 == 0) {
      ctx.layout = (ctx.layout + 1) & 0xFF;
      layout = bench.variant_s() ? random_layout(random, 2048, int(random() % 30))
                                 : position_layout(1 + random() % bench.indexes());
    }
    std::vector<Output> outputs = random_outputs(random, phases, layout.indexes.size());
    apply_layout(outputs, layout);
    bool init = false;
    std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
    for (size_t n = 0; n < words.size(); n++) {
      if (outputs[n].invalid) {
        check(words[n] == INVALID_SENSOR_WORD, "invalid sensor %u: word %08x", outputs[n].index, words[n]);
        invalid++;
      } else {
        valid++;
      }
    }
    phases = phases_of(outputs);
    inits += init;
    accumulated += ctx.accumulate;
    highpass += ctx.highpass;
  }
  check(inits >= 2, "only %d initialization frames", inits);
  std::printf("random: %d frames, %d initialization, %d accumulated, %d high-pass, %llu outputs, %llu invalid\n",
              frames, inits, accumulated, highpass, (unsigned long long)valid, (unsigned long long)invalid);
  if (bench.variant_s()) check(invalid > 1000, "only %llu invalid outputs", (unsigned long long)invalid);
}

// a step of exactly half a turn reads as -8192 in both modes
void test_pi(Bench &bench) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  Context ctx;
  std::vector<Output> outputs(8);
  for (size_t n = 0; n < outputs.size(); n++) outputs[n] = {uint32_t(n * 1000), 1000, false};
  apply_layout(outputs, bench.variant_s() ? sparse_layout() : position_layout(8));
  bool init = false;
  std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
  check(init, "first frame after reset is not an initialization frame");
  for (uint32_t word : words) check((word & ACC_MASK) == 0, "initialization word %08x", word);
  int steps = 0;
  for (int frame = 1; frame <= 6; frame++) {
    ctx.accumulate = frame > 3;
    for (auto &out : outputs) out.phase = (out.phase + 8192) & PHASE_MASK;
    words = bench.run_frame(model, ctx, outputs, &init);
    for (uint32_t word : words) {
      uint32_t want = ctx.accumulate ? uint32_t(-8192 * frame) & ACC_MASK : 0xFFE000;
      check((word & ACC_MASK) == want, "pi step frame %d: %06x, expected %06x", frame, word & ACC_MASK, want);
      steps++;
    }
  }
  std::printf("pi: %d steps of exactly half a turn checked\n", steps);
}

// build +A and -A accumulators, then let the high-pass take them to zero
void test_highpass(Bench &bench, unsigned shift, int amplitude, int frames) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  Context ctx;
  ctx.accumulate = true;
  const int sizes[] = {amplitude, -amplitude, 1, -1, 3, -3, (1 << shift) - 1, -(1 << shift)};
  const size_t count = sizeof(sizes) / sizeof(sizes[0]);
  std::vector<Output> outputs(count);
  for (size_t n = 0; n < count; n++) outputs[n] = {uint32_t(n * 2000) & PHASE_MASK, 300, false};
  apply_layout(outputs, bench.variant_s() ? sparse_layout() : position_layout(count));
  bool init = false;
  bench.run_frame(model, ctx, outputs, &init);
  for (int step = 0; step < 4; step++) {
    for (size_t n = 0; n < count; n++) outputs[n].phase = (outputs[n].phase + uint32_t(sizes[n] / 4)) & PHASE_MASK;
    bench.run_frame(model, ctx, outputs, &init);
  }
  for (size_t n = 0; n < count; n++) {
    outputs[n].phase = (outputs[n].phase + uint32_t(sizes[n] - 4 * (sizes[n] / 4))) & PHASE_MASK;
  }
  std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
  for (size_t n = 0; n < count; n++) {
    check(sign_extend(words[n], 24) == sizes[n], "build-up %zu: %d, expected %d", n, sign_extend(words[n], 24),
          sizes[n]);
  }

  ctx.highpass = true;
  ctx.shift = shift;
  std::vector<int> zero_at(count, -1);
  for (int frame = 0; frame < frames; frame++) {
    words = bench.run_frame(model, ctx, outputs, &init);
    check(!init, "high-pass frame taken as initialization");
    for (size_t n = 0; n < count; n++) {
      int32_t value = sign_extend(words[n], 24);
      check(sizes[n] >= 0 ? (value >= 0 && value <= sizes[n]) : (value <= 0 && value >= sizes[n]),
            "index %zu left its range: %d", n, value);
      if (value == 0 && zero_at[n] < 0) zero_at[n] = frame;
      if (value != 0) zero_at[n] = -1;
    }
  }
  for (size_t n = 0; n < count; n++) {
    check(zero_at[n] >= 0, "K=%u start %d did not decay to zero, ends at %d", shift, sizes[n],
          sign_extend(words[n], 24));
    std::printf("highpass: K=%u start %6d zero from frame %d\n", shift, sizes[n], zero_at[n]);
  }
}

// a new layout epoch alone (as from BIN_OFFSET) re-initializes every index
void test_layout(Bench &bench) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  Context ctx;
  ctx.accumulate = true;
  std::vector<uint32_t> phases;
  std::vector<Output> outputs;
  bool init = false;
  int checked = 0;
  Layout layout = position_layout(40);
  for (int round = 0; round < 4; round++) {
    // in S every round has other fibers and sensors
    if (bench.variant_s()) layout = random_layout(bench.random(), 40, 15);
    for (int frame = 0; frame < 5; frame++) {
      outputs = random_outputs(bench.random(), phases, layout.indexes.size());
      apply_layout(outputs, layout);
      std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
      phases = phases_of(outputs);
      check(init == (frame == 0), "round %d frame %d: initialization %d", round, frame, init);
      if (frame == 0) {
        for (uint32_t word : words) check((word & ACC_MASK) == 0, "initialization word %08x", word);
        checked++;
      }
    }
    // bins, gauge and fibers unchanged, only the epoch moves
    ctx.layout = (ctx.layout + 1) & 0xFF;
    ctx.epoch = (ctx.epoch + 1) & 0xFF;
  }
  check(checked == 4, "%d initialization frames checked", checked);
  std::printf("layout: %d re-initializations on a layout epoch change alone\n", checked);
}

// an invalid output leaves its state alone: valid in the initialization frame, then
// invalid in random frames, the next valid output continues from the last valid one
void test_invalid(Bench &bench) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  Layout layout = random_layout(bench.random(), 300, 0);
  std::vector<uint32_t> phases;
  Context ctx;
  uint64_t invalid = 0, resumed = 0;
  std::vector<bool> skipped(layout.indexes.size(), false);
  for (int frame = 0; frame < 60; frame++) {
    ctx.accumulate = frame % 3 != 0;
    ctx.highpass = frame % 5 == 4;
    ctx.shift = 6;
    std::vector<Output> outputs = random_outputs(bench.random(), phases, layout.indexes.size());
    apply_layout(outputs, layout);
    for (size_t n = 0; n < outputs.size() && frame > 0; n++) {
      outputs[n].invalid = bench.random()() % 3 == 0;
      if (outputs[n].invalid) invalid++;
      if (!outputs[n].invalid && skipped[n]) resumed++;
      skipped[n] = outputs[n].invalid;
    }
    bool init = false;
    bench.run_frame(model, ctx, outputs, &init);
    check(init == (frame == 0), "frame %d: initialization %d", frame, init);
    phases = phases_of(outputs);
  }
  std::printf("invalid: %llu invalid outputs, %llu valid outputs right after invalid ones\n",
              (unsigned long long)invalid, (unsigned long long)resumed);
}

// S at the highest rate: every sensor of all eight fibers, one output every two clocks
void test_rate(Bench &bench) {
  UnwrapModel model(bench.indexes(), bench.variant_s());
  bench.set_gap_max_s(2);
  Layout layout = position_layout(2048);
  for (size_t n = 0; n < layout.invalid.size(); n++) layout.invalid[n] = bench.random()() % 10 == 0;
  std::vector<uint32_t> phases;
  Context ctx;
  ctx.accumulate = true;
  uint64_t start = bench.edges();
  for (int frame = 0; frame < 12; frame++) {
    ctx.highpass = frame >= 6;
    ctx.shift = 4;
    std::vector<Output> outputs = random_outputs(bench.random(), phases, layout.indexes.size());
    apply_layout(outputs, layout);
    bool init = false;
    bench.run_frame(model, ctx, outputs, &init);
    phases = phases_of(outputs);
  }
  std::printf("rate: 12 frames of 2048 outputs in %llu clocks\n", (unsigned long long)(bench.edges() - start));
}

// sums of the increments since the latest emitting frame, per output, from the
// phases alone: the boxcar that an emitting frame must carry
class SpanSums {
 public:
  explicit SpanSums(size_t indexes) : phase_(indexes), sum_(indexes) {}

  // expected bits [23:0] of every output of an emitting frame
  std::vector<uint32_t> frame(const std::vector<Output> &outputs, bool init, bool emit, bool variant_s) {
    std::vector<uint32_t> fields;
    for (size_t position = 0; position < outputs.size(); position++) {
      const Output &out = outputs[position];
      size_t n = variant_s ? out.index : position;
      if (out.invalid) {
        fields.push_back(INVALID_SENSOR_WORD & ACC_MASK);
        continue;
      }
      if (init) sum_[n] = 0;
      else sum_[n] += sign_extend(out.phase - phase_[n], PHASE_BITS);
      phase_[n] = out.phase;
      fields.push_back(uint32_t(sum_[n]) & ACC_MASK);
      peak_ = std::max(peak_, sum_[n] < 0 ? -sum_[n] : sum_[n]);
      if (emit) sum_[n] = 0;
    }
    return fields;
  }

  int64_t peak() const { return peak_; }

 private:
  std::vector<uint32_t> phase_;
  std::vector<int64_t> sum_;
  int64_t peak_ = 0;
};

// pair p of period M ends its period when p mod M is M - 1
void set_period(Context &ctx, uint32_t pair, unsigned pairs) {
  ctx.decimate = pairs > 1;
  ctx.emit = pair % pairs == pairs - 1;
}

// words of an emitting frame against the boxcar sums, fade and magnitude
// bits left to the model
int check_boxcar(const std::vector<uint32_t> &words, const std::vector<uint32_t> &fields, uint32_t pair) {
  check(words.size() == fields.size(), "pair %u: %zu words, expected %zu", pair, words.size(), fields.size());
  int checked = 0;
  for (size_t n = 0; n < std::min(words.size(), fields.size()); n++) {
    check((words[n] & ACC_MASK) == fields[n], "pair %u output %zu: boxcar %06x, expected %06x", pair, n,
          words[n] & ACC_MASK, fields[n]);
    checked++;
  }
  return checked;
}

// increment mode with M above 1: the boxcar over the period, written and
// cleared at the emitting frame, nothing for the other frames, the high-pass
// without effect; then accumulate mode with the high-pass, whose dither
// counter counts every frame. Each layout starts at a frame that does not emit.
void test_boxcar(Bench &bench) {
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  // the same arithmetic with a dither counter that counts emitting frames only
  UnwrapModel emitting_only(bench.indexes(), bench.variant_s());
  SpanSums sums(bench.indexes());
  Layout layout = bench.variant_s() ? random_layout(random, 300, 10) : position_layout(40);
  std::vector<uint32_t> phases;
  Context ctx;
  int boxcar_words = 0, dither_differs = 0, inits_not_emitting = 0;
  uint64_t frames_before = bench.frames(), emitted_before = bench.emitted();

  struct Phase {
    unsigned pairs;
    bool accumulate;
    uint32_t first_pair;
    int frames;
  };
  const Phase phases_run[] = {{4, false, 1, 40}, {3, true, 4, 90}, {7, false, 9, 60},
                              {16, true, 2, 70}, {2, false, 0, 30}, {1, false, 5, 6}};
  for (const Phase &run : phases_run) {
    ctx.layout = (ctx.layout + 1) & 0xFF;
    ctx.accumulate = run.accumulate;
    if (bench.variant_s()) layout = random_layout(random, 300, 10);
    uint32_t pair = run.first_pair;
    for (int frame = 0; frame < run.frames; frame++, pair++) {
      set_period(ctx, pair, run.pairs);
      ctx.highpass = run.accumulate ? true : (random() & 1);
      ctx.shift = run.accumulate ? 3 + unsigned(random() % 4) : 1 + unsigned(random() % 15);
      ctx.shot = 2 * pair + 1;
      std::vector<Output> outputs = random_outputs(random, phases, layout.indexes.size());
      apply_layout(outputs, layout);
      bool init = false;
      bool other_init = false;
      std::vector<uint32_t> other = emitting_only.frame(ctx, outputs, &other_init);
      std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
      std::vector<uint32_t> fields = sums.frame(outputs, init, ctx.emit, bench.variant_s());
      check(init == (frame == 0), "layout %u frame %d: initialization %d", ctx.layout, frame, init);
      if (init && !ctx.emit) inits_not_emitting++;
      if (ctx.emit && ctx.decimate && !ctx.accumulate) boxcar_words += check_boxcar(words, fields, pair);
      if (!ctx.emit) check(words.empty(), "pair %u: %zu words of a frame that does not emit", pair, words.size());
      if (ctx.emit && words.size() == other.size()) {
        for (size_t n = 0; n < words.size(); n++) dither_differs += words[n] != other[n];
      }
      phases = phases_of(outputs);
      // the alternative model's counter stands still on frames that do not emit
      if (!ctx.emit) emitting_only.hold_counter();
    }
  }
  uint64_t frames = bench.frames() - frames_before, emitted = bench.emitted() - emitted_before;
  std::printf("boxcar: %llu frames, %llu emitting, %d boxcar words checked against the span sums, "
              "%d initializations at frames that do not emit, %d words that a counter of emitting frames "
              "would change\n",
              (unsigned long long)frames, (unsigned long long)emitted, boxcar_words, inits_not_emitting,
              dither_differs);
  check(inits_not_emitting >= 5, "only %d initializations at frames that do not emit", inits_not_emitting);
  check(dither_differs > 0, "the dither counter of every frame is not distinguished from one of emitting frames");
  check(boxcar_words > 100, "only %d boxcar words", boxcar_words);
}

// M = 256 in increment mode with emitting frames missing, as when the emitting
// pair is discarded, and some other frames missing: the sums carry into the
// next emitting frame, which then covers two or three periods
void test_carry(Bench &bench) {
  auto &random = bench.random();
  constexpr unsigned PAIRS = 256;
  UnwrapModel model(bench.indexes(), bench.variant_s());
  SpanSums sums(bench.indexes());
  Layout layout = bench.variant_s() ? sparse_layout() : position_layout(12);
  size_t count = layout.indexes.size();
  // steady steps near the largest increments of either sign, then random ones
  const int32_t steps[] = {8000, -8192, 8191, -7000, 100, -100};
  std::vector<uint32_t> phase(count, 0);
  for (size_t n = 0; n < count; n++) phase[n] = uint32_t(random()) & PHASE_MASK;
  Context ctx;
  ctx.layout = 5;
  ctx.accumulate = false;
  int boxcar_words = 0, carried = 0, missing = 0;
  uint64_t emitted_before = bench.emitted();
  for (uint32_t pair = 0; pair < 4 * PAIRS; pair++) {
    for (size_t n = 0; n < count; n++) {
      int32_t step = n < 6 ? steps[n] : int32_t(random() % 2001) - 1000;
      phase[n] = (phase[n] + uint32_t(step)) & PHASE_MASK;
    }
    // emitting frames of the first two periods and a run of others missing
    bool discarded = pair == PAIRS - 1 || pair == 2 * PAIRS - 1 || (pair >= 300 && pair < 305);
    if (discarded) {
      missing++;
      continue;
    }
    set_period(ctx, pair, PAIRS);
    ctx.highpass = random() & 1;
    ctx.shift = 1 + unsigned(random() % 15);
    ctx.shot = 2 * pair + 1;
    std::vector<Output> outputs(count);
    for (size_t n = 0; n < count; n++) {
      outputs[n].phase = phase[n];
      outputs[n].mag = uint32_t(random() & 0xFFFF);
      outputs[n].fade = random() % 7 == 0;
    }
    apply_layout(outputs, layout);
    bool init = false;
    std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
    std::vector<uint32_t> fields = sums.frame(outputs, init, ctx.emit, bench.variant_s());
    check(init == (pair == 0), "pair %u: initialization %d", pair, init);
    if (ctx.emit) {
      boxcar_words += check_boxcar(words, fields, pair);
      if (pair == 3 * PAIRS - 1) {
        carried++;
        // three periods of +8000 and of -8192, less the frames missing in them
        std::printf("carry: pair %u, boxcar of output 0 %d, of output 1 %d\n", pair, sign_extend(words[0], 24),
                    sign_extend(words[1], 24));
      }
    } else {
      check(words.empty(), "pair %u: %zu words of a frame that does not emit", pair, words.size());
    }
  }
  std::printf("carry: %llu emitting frames, %d frames missing, %d boxcar words, largest boxcar %lld\n",
              (unsigned long long)(bench.emitted() - emitted_before), missing, boxcar_words,
              (long long)sums.peak());
  check(carried == 1, "the frame that carries three periods was not run");
  check(sums.peak() > (1 << 21), "largest boxcar %lld, expected above 2^21", (long long)sums.peak());
}


// thresholds of every zone of every fiber: mostly in the range of the steps,
// some at the ends of the 14 bits and around |d| of 8192
void fill_thresholds(std::mt19937_64 &random, mth_events::Thresholds &table) {
  const uint16_t edges[] = {0, 1, 8191, 8192, 8193, 16383};
  for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++) {
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) {
      unsigned roll = unsigned(random() % 16);
      table.value[fiber][zone] = roll == 0 ? edges[random() % 6] : uint16_t(50 + random() % 1500);
    }
  }
}

void print_tally(const char *name, const TriggerTally &tally) {
  std::printf("%s: %llu groups, %llu records, %llu beyond the allowance, %llu with MORE, %llu outputs "
              "with a changed threshold (%llu decided by the new value, %llu by the old), group end at most %llu clocks "
              "after the last output\n",
              name, (unsigned long long)tally.groups, (unsigned long long)tally.records,
              (unsigned long long)tally.limited, (unsigned long long)tally.more,
              (unsigned long long)tally.ambiguous, (unsigned long long)tally.read_new, (unsigned long long)tally.read_old,
              (unsigned long long)tally.group_delay_max);
}

bool require_triggers(Bench &bench) {
  if (Bench::has_triggers()) return true;
  check(false, "the unit has no trigger ports");
  return false;
}

void settle_pair(Context &ctx, std::mt19937_64 &random) {
  ctx.event_enable = random() % 8 != 0;
  ctx.event_zone = random() % 4 == 0 ? unsigned(random() % 16) : unsigned(random() % 4);
  ctx.event_limit = random() % 3 == 0 ? 1 + unsigned(random() % 8) : 1 + unsigned(random() % 64);
}

// random increments, fades, thresholds, zones and limits over many pairs, in
// D with either fiber and both, in S on random layouts with invalid sensors
void test_trigger(Bench &bench, int frames) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  fill_thresholds(random, bench.thresholds());
  Context ctx;
  const unsigned fiber_masks[] = {1, 2, 3};
  ctx.fibers = 3;
  Layout layout = bench.variant_s() ? random_layout(random, 2048, 12) : position_layout(100);
  std::vector<uint32_t> phases;
  uint64_t clamped = 0;
  for (int frame = 0; frame < frames; frame++) {
    ctx.pair = uint32_t(frame) + (frame > frames / 2 ? 0xFFFFFE00u : 0);
    ctx.shot = 2 * ctx.pair + 1;
    ctx.accumulate = random() & 1;
    settle_pair(ctx, random);
    if (random() % 30 == 0) {
      ctx.layout = (ctx.layout + 1) & 0xFF;
      ctx.fibers = fiber_masks[random() % 3];
      // a D fiber has at most MAX_BINS - 1 outputs (BINS above GAUGE)
      size_t most = (ctx.fibers == 3 ? 2 : 1) * (bench.indexes() / 2 - 1);
      layout = bench.variant_s() ? random_layout(random, 2048, int(random() % 30)) : position_layout(1 + random() % most);
    }
    if (random() % 10 == 0) fill_thresholds(random, bench.thresholds());
    unsigned room = random() % 4 == 0 ? unsigned(random() % 65) : ROOM_MAX;
    bench.set_room(room, false);
    std::vector<Output> outputs = random_outputs(random, phases, layout.indexes.size());
    apply_layout(outputs, layout);
    bool init = false;
    bench.run_frame(model, ctx, outputs, &init);
    for (const mth_events::Record &record : bench.last_group().records)
      clamped += (record.j >> ctx.event_zone) > 63;
    phases = phases_of(outputs);
  }
  const TriggerTally &tally = bench.tally();
  print_tally("trigger", tally);
  std::printf("trigger: %llu records in the clamped zone 63\n", (unsigned long long)clamped);
  check(tally.records > 500, "only %llu records", (unsigned long long)tally.records);
  check(tally.limited > 50, "only %llu triggers beyond the allowance", (unsigned long long)tally.limited);
  // D with MAX_BINS of 64 has j of 62 at most, below the clamp
  if (bench.variant_s()) check(clamped > 0, "no record in the clamped zone");
}

// E3: five times more triggers than the allowance, then quiet pairs in which
// the outputs left armed report their triggers
void test_trigger_limit(Bench &bench) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++)
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) bench.thresholds().value[fiber][zone] = 400;
  Layout layout = bench.variant_s() ? random_layout(random, 120, 0) : position_layout(120);
  size_t count = layout.indexes.size();
  Context ctx;
  ctx.event_enable = true;
  std::vector<Output> outputs(count);
  for (size_t n = 0; n < count; n++) outputs[n] = {uint32_t(random()) & PHASE_MASK, 1000, false};
  apply_layout(outputs, layout);
  bool init = false;
  bench.run_frame(model, ctx, outputs, &init);

  uint64_t reported_later = 0, more_seen = 0;
  std::vector<bool> left_armed(count, false);
  for (uint32_t pair = 1; pair < 40; pair++) {
    ctx.pair = pair;
    ctx.event_limit = 1 + unsigned(random() % 12);
    // every output keeps stepping by 450, so a trigger left armed holds
    for (size_t n = 0; n < count; n++) outputs[n].phase = (outputs[n].phase + 450) & PHASE_MASK;
    // the disarmed outputs re-arm in a quiet pair now and then
    if (pair % 5 == 0)
      for (size_t n = 0; n < count; n++) outputs[n].phase = (outputs[n].phase - 450) & PHASE_MASK;
    if (pair % 5 == 1)
      for (size_t n = 0; n < count; n++) outputs[n].phase = (outputs[n].phase + 8192) & PHASE_MASK;
    bench.run_frame(model, ctx, outputs, &init);
    const mth_events::Group &group = bench.last_group();
    more_seen += group.more;
    for (const mth_events::Record &record : group.records) {
      if (left_armed[record.position]) reported_later++;
      left_armed[record.position] = false;
    }
    for (unsigned position : group.limited_positions) left_armed[position] = true;
  }
  print_tally("trigger_limit", bench.tally());
  std::printf("trigger_limit: %llu records of triggers counted beyond the allowance in an earlier pair\n",
              (unsigned long long)reported_later);
  check(more_seen > 10, "only %llu groups with MORE", (unsigned long long)more_seen);
  check(reported_later > 20, "only %llu later reports", (unsigned long long)reported_later);
}

// E4: a fade disarms without a record, the clear pair after it cannot
// trigger, and only a pair with 2|d| < T re-arms
void test_trigger_fade(Bench &bench) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++)
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) bench.thresholds().value[fiber][zone] = 1000;
  Layout layout = bench.variant_s() ? sparse_layout() : position_layout(16);
  size_t count = layout.indexes.size();
  Context ctx;
  ctx.event_enable = true;
  std::vector<Output> outputs(count);
  for (size_t n = 0; n < count; n++) outputs[n] = {uint32_t(n * 900), 1000, false};
  apply_layout(outputs, layout);
  bool init = false;
  bench.run_frame(model, ctx, outputs, &init);

  // per pair: step of every output, fade of the odd ones, and the records expected
  struct Row {
    int step;
    bool fade_odd;
    size_t records;
  };
  const Row rows[] = {
      {3000, true, count / 2},  // even outputs trigger, odd ones fade
      {3000, false, 0},         // odd ones after the fade, even ones disarmed: nothing
      {-500, false, 0},         // 2|d| = T: nothing re-arms
      {3000, false, 0},
      {499, false, 0},          // 2|d| < T: all re-arm
      {1000, false, count},     // |d| = T: all trigger
      {-8192, true, 0},         // the even ones stay disarmed, the odd ones fade
      {100, false, 0},          // all re-arm
      {-8192, false, count},
  };
  uint32_t pair = 1;
  for (const Row &row : rows) {
    ctx.pair = pair++;
    for (size_t n = 0; n < count; n++) {
      outputs[n].phase = (outputs[n].phase + uint32_t(row.step)) & PHASE_MASK;
      outputs[n].fade = row.fade_odd && (n & 1);
    }
    bench.run_frame(model, ctx, outputs, &init);
    check(bench.last_group().records.size() == row.records, "fade pair %u: model gives %zu records, table %zu",
          ctx.pair, bench.last_group().records.size(), row.records);
  }
  (void)random;
  print_tally("trigger_fade", bench.tally());
}

// room 0 and small rooms, each held for its own sampling clock only
void test_trigger_room(Bench &bench) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++)
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) bench.thresholds().value[fiber][zone] = 300;
  Layout layout = bench.variant_s() ? random_layout(random, 200, 5) : position_layout(100);
  Context ctx;
  std::vector<uint32_t> phases;
  uint64_t room_zero = 0;
  for (uint32_t pair = 0; pair < 200; pair++) {
    ctx.pair = pair;
    ctx.event_enable = true;
    ctx.event_limit = random() % 4 == 0 ? 1 + unsigned(random() % 64) : 64;
    unsigned roll = unsigned(random() % 4);
    unsigned room = roll == 0 ? 0 : roll == 1 ? 1 + unsigned(random() % 3) : unsigned(random() % 65);
    room_zero += room == 0;
    bench.set_room(room, true);
    std::vector<Output> outputs = random_outputs(random, phases, layout.indexes.size());
    apply_layout(outputs, layout);
    bool init = false;
    bench.run_frame(model, ctx, outputs, &init);
    phases = phases_of(outputs);
  }
  print_tally("trigger_room", bench.tally());
  std::printf("trigger_room: %llu pairs with room 0\n", (unsigned long long)room_zero);
  check(bench.tally().limited > 100, "only %llu triggers beyond the allowance",
        (unsigned long long)bench.tally().limited);
}

// E5: the table changes at a random clock of a pair; every output is armed
// and the allowance covers every trigger, so the records show which value
// each output read. No pair initializes, which the words show.
void test_trigger_threshold_write(Bench &bench) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  fill_thresholds(random, bench.thresholds());
  for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++)
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) bench.thresholds().value[fiber][zone] |= 64;
  Layout layout = bench.variant_s() ? random_layout(random, 60, 10) : position_layout(60);
  size_t count = layout.indexes.size();
  Context ctx;
  ctx.event_enable = true;
  ctx.accumulate = true;
  ctx.event_zone = bench.variant_s() ? 2 : 0;
  std::vector<Output> outputs(count);
  for (size_t n = 0; n < count; n++) outputs[n] = {uint32_t(random()) & PHASE_MASK, 500, false};
  apply_layout(outputs, layout);
  bool init = false;
  bench.run_frame(model, ctx, outputs, &init);
  uint32_t pair = 1;
  for (int round = 0; round < 60; round++) {
    // quiet pair: every output re-arms (T is at least 64)
    ctx.pair = pair++;
    bench.run_frame(model, ctx, outputs, &init);
    check(!init, "quiet pair %u initialized", ctx.pair);

    // the changing pair: steps between the old and the new threshold
    mth_events::Thresholds changed = bench.thresholds();
    for (unsigned fiber = 0; fiber < mth_events::FIBERS; fiber++)
      for (unsigned zone = 0; zone < mth_events::ZONES; zone++)
        changed.value[fiber][zone] = uint16_t(64 + random() % 1500);
    ctx.pair = pair++;
    for (size_t n = 0; n < count; n++)
      outputs[n].phase = (outputs[n].phase + uint32_t(int32_t(random() % 3001) - 1500)) & PHASE_MASK;
    bench.change_table_at(changed, 1 + random() % (4 * count));
    bench.run_frame(model, ctx, outputs, &init);
    check(!init, "pair %u with a threshold write initialized", ctx.pair);
    check(bench.last_group().limited == 0, "pair %u: allowance exceeded, the case cannot tell", ctx.pair);
  }
  print_tally("trigger_threshold_write", bench.tally());
  const TriggerTally &tally = bench.tally();
  check(tally.read_new + tally.read_old > 10, "only %llu outputs whose decision the change could alter",
        (unsigned long long)(tally.read_new + tally.read_old));
}

// M above 1: every kept pair triggers, emitting or not, and the words are those
// of the boxcar
void test_trigger_decimate(Bench &bench) {
  if (!require_triggers(bench)) return;
  auto &random = bench.random();
  UnwrapModel model(bench.indexes(), bench.variant_s());
  SpanSums sums(bench.indexes());
  fill_thresholds(random, bench.thresholds());
  Layout layout = bench.variant_s() ? random_layout(random, 300, 10) : position_layout(64);
  std::vector<uint32_t> phases;
  Context ctx;
  ctx.layout = 3;
  uint64_t silent_records = 0, boxcar_words = 0;
  const unsigned periods[] = {4, 3, 16};
  uint32_t pair = 0;
  for (unsigned pairs : periods) {
    ctx.layout++;
    for (int frame = 0; frame < 50; frame++, pair++) {
      ctx.pair = pair;
      set_period(ctx, pair, pairs);
      settle_pair(ctx, random);
      ctx.event_enable = true;
      std::vector<Output> outputs = random_outputs(random, phases, layout.indexes.size());
      apply_layout(outputs, layout);
      bool init = false;
      std::vector<uint32_t> words = bench.run_frame(model, ctx, outputs, &init);
      std::vector<uint32_t> fields = sums.frame(outputs, init, ctx.emit, bench.variant_s());
      if (ctx.emit) boxcar_words += check_boxcar(words, fields, pair);
      else check(words.empty(), "pair %u: words of a pair that does not emit", pair);
      if (!ctx.emit) silent_records += bench.last_group().records.size();
      phases = phases_of(outputs);
    }
  }
  print_tally("trigger_decimate", bench.tally());
  std::printf("trigger_decimate: %llu records of pairs that do not emit, %llu boxcar words\n",
              (unsigned long long)silent_records, (unsigned long long)boxcar_words);
  check(silent_records > 100, "only %llu records of pairs that do not emit", (unsigned long long)silent_records);
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::string test = "random";
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], "+test=", 6) == 0) test = argv[index] + 6;
  }
  bench.reset();
  if (test == "random") {
    test_random(bench, 400);
  } else if (test == "pi") {
    test_pi(bench);
  } else if (test == "highpass") {
    test_highpass(bench, 10, 1000, 12000);
    bench.reset();
    test_highpass(bench, 3, 5000, 300);
  } else if (test == "boxcar") {
    test_boxcar(bench);
  } else if (test == "carry") {
    test_carry(bench);
  } else if (test == "trigger") {
    test_trigger(bench, bench.variant_s() ? 150 : 400);
  } else if (test == "trigger_limit") {
    test_trigger_limit(bench);
  } else if (test == "trigger_fade") {
    test_trigger_fade(bench);
  } else if (test == "trigger_room") {
    test_trigger_room(bench);
  } else if (test == "trigger_threshold_write") {
    test_trigger_threshold_write(bench);
  } else if (test == "trigger_decimate") {
    test_trigger_decimate(bench);
  } else if (test == "layout") {
    test_layout(bench);
  } else if (test == "invalid" && bench.variant_s()) {
    test_invalid(bench);
  } else if (test == "rate" && bench.variant_s()) {
    test_rate(bench);
  } else {
    check(false, "unknown test %s", test.c_str());
  }
  bench.finish();
  uint64_t errors = error_count;
  std::printf("%s: %llu cycles, %llu errors\n", test.c_str(), (unsigned long long)bench.edges(),
              (unsigned long long)errors);
  return (errors == 0 && !bench.failed()) ? 0 : 1;
}
