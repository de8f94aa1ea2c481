#pragma once

#include <array>
#include <cinttypes>
#include <cmath>
#include <map>
#include <set>
#include <vector>

#include "env_s.h"

// what the host has written into the S tables
struct Tables {
  std::array<std::vector<uint32_t>, FIBERS> bitmap;
  std::array<std::vector<uint32_t>, FIBERS> sensor;
  std::array<uint32_t, FIBERS> count{};
  // words written since reset; the others read back undefined data
  std::array<std::vector<bool>, FIBERS> bitmap_written;
  std::array<std::vector<bool>, FIBERS> sensor_written;

  Tables() {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      bitmap[fiber].assign(BITMAP_WORDS, 0);
      sensor[fiber].assign(SENSOR_MAX, 0);
      bitmap_written[fiber].assign(BITMAP_WORDS, false);
      sensor_written[fiber].assign(SENSOR_MAX, false);
    }
  }

  // reset: counts return to 0 and the RAM keeps nothing defined
  void reset() {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      count[fiber] = 0;
      bitmap_written[fiber].assign(BITMAP_WORDS, false);
      sensor_written[fiber].assign(SENSOR_MAX, false);
    }
  }

  bool marked(int fiber, uint32_t bin) const {
    return bitmap[fiber][bin / 32] >> (bin % 32) & 1;
  }

  // window bins of the marks, in reflector order, all of them
  std::vector<uint32_t> mark_bins(int fiber, uint32_t bins) const {
    std::vector<uint32_t> result;
    for (uint32_t bin = 0; bin < bins; bin++)
      if (marked(fiber, bin)) result.push_back(bin);
    return result;
  }
};

struct Snapshot {
  Bank bank;
  Tables tables;
  uint32_t laser = aux::LASER_RESET;
  uint32_t average = LASER_AVERAGE_RESET;
  uint32_t decimate_pairs = 1;
  uint32_t decimate_bins = 1;

  bool enabled(int fiber) const { return bank.fibers >> fiber & 1; }

  uint32_t marks(int fiber) const {
    if (!enabled(fiber)) return 0;
    return std::min<uint32_t>(REFLECTOR_MAX, tables.mark_bins(fiber, bank.bins).size());
  }

  bool over(int fiber) const {
    return enabled(fiber) && tables.mark_bins(fiber, bank.bins).size() > REFLECTOR_MAX;
  }

  uint32_t outputs() const {
    uint32_t total = 0;
    for (int fiber = 0; fiber < FIBERS; fiber++)
      if (enabled(fiber)) total += tables.count[fiber];
    return total;
  }

  // one entry per body word, in frame order
  struct Output {
    int fiber;
    uint32_t sensor;
    uint32_t first;
    uint32_t second;
    bool valid;
  };
  std::vector<Output> layout() const {
    std::vector<Output> result;
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!enabled(fiber)) continue;
      uint32_t marks_seen = marks(fiber);
      for (uint32_t sensor = 0; sensor < tables.count[fiber]; sensor++) {
        uint32_t entry = tables.sensor[fiber][sensor];
        uint32_t first = entry & 0x1FF, second = entry >> 16 & 0x1FF;
        result.push_back({fiber, sensor, first, second, first < marks_seen && second < marks_seen});
      }
    }
    return result;
  }
};

// magnitude from the leading-one code of a body word, middle of its step
inline double word_magnitude(uint32_t word) {
  uint32_t position = word >> 28;
  uint32_t below = word >> 25 & 7;
  if (position == 0) return below ? 1.0 : 0.0;
  return std::ldexp(1.0 + (below + 0.5) / 8.0, int(position));
}

inline double word_phase(uint32_t word) {
  return double(sign_extend(word & 0xFFFFFF, 24)) * 2 * M_PI / 16384;
}

enum class Expect { OKAY, SLVERR, EITHER };

struct Setup {
  uint32_t period = 1500;
  uint32_t offset = 517;
  uint32_t launch_delay = 40;
  uint32_t slots = 8;
  uint32_t pages = 1;
  Bank bank;
};

constexpr uint64_t RING_BASE = 0x2345600000ull;

// Host view of the block: the table shadow, the bank of every epoch and the
// frame checks that follow from the specification alone
class Host {
 public:
  explicit Host(Env &env) : env(env) {}

  uint32_t table_write(uint32_t addr, uint32_t value, Expect expect) {
    uint32_t resp = env.write(addr, value);
    if (expect == Expect::OKAY)
      check(resp == AXI_OKAY, "table write 0x%04x = 0x%08x answered %u", addr, value, resp);
    if (expect == Expect::SLVERR)
      check(resp == AXI_SLVERR, "table write 0x%04x = 0x%08x answered %u, expected SLVERR",
            addr, value, resp);
    if (resp != AXI_OKAY) return resp;
    if (addr >= 0x8000) {
      uint32_t fiber = (addr - 0x8000) / 1024, sensor = (addr - 0x8000) % 1024 / 4;
      shadow.sensor[fiber][sensor] = value & 0x01FF01FF;
      shadow.sensor_written[fiber][sensor] = true;
    } else if (addr >= 0x4000) {
      uint32_t fiber = (addr - 0x4000) / 512, word = (addr - 0x4000) % 512 / 4;
      if (word < BITMAP_WORDS) {
        shadow.bitmap[fiber][word] = value;
        shadow.bitmap_written[fiber][word] = true;
      }
    } else {
      shadow.count[(addr - 0x0300) / 4] = value & 0x1FF;
    }
    return resp;
  }

  // every bitmap word and every sensor below the count, then the count
  void load_fiber(int fiber, const std::vector<uint32_t> &bitmap,
                  const std::vector<std::pair<uint32_t, uint32_t>> &sensors,
                  Expect expect = Expect::OKAY) {
    for (uint32_t word = 0; word < BITMAP_WORDS; word++)
      table_write(bitmap_addr(fiber, word), word < bitmap.size() ? bitmap[word] : 0, expect);
    for (uint32_t sensor = 0; sensor < sensors.size(); sensor++)
      table_write(sensor_addr(fiber, sensor),
                  sensor_entry(sensors[sensor].first, sensors[sensor].second), expect);
    table_write(sensors_addr(fiber), uint32_t(sensors.size()), expect);
  }

  // read back every table word of a fiber against the shadow
  unsigned verify_fiber(int fiber) {
    unsigned wrong = 0;
    auto compare = [&](uint32_t addr, uint32_t expected) {
      uint32_t value = env.read(addr);
      if (value != expected && wrong++ < 3)
        note("fiber %d: 0x%04x reads 0x%08x, written 0x%08x", fiber, addr, value, expected);
    };
    for (uint32_t word = 0; word < BITMAP_WORDS; word++)
      if (shadow.bitmap_written[fiber][word])
        compare(bitmap_addr(fiber, word), shadow.bitmap[fiber][word]);
    for (uint32_t sensor = 0; sensor < SENSOR_MAX; sensor++)
      if (shadow.sensor_written[fiber][sensor])
        compare(sensor_addr(fiber, sensor), shadow.sensor[fiber][sensor]);
    compare(sensors_addr(fiber), shadow.count[fiber]);
    check(wrong == 0, "fiber %d: %u table words differ from what the host wrote", fiber, wrong);
    return wrong;
  }

  void program(const Bank &bank) {
    Bank with_laser = bank;
    with_laser.laser = laser;
    with_laser.decimate_pairs = decimate_pairs;
    with_laser.decimate_bins = decimate_bins;
    env.stage_bank(with_laser);
    env.stage(BANK_LASER_AVERAGE, average);
    staged = with_laser;
  }

  // the epoch the next apply will carry, with the tables as they stand
  void remember(const Bank &bank, uint32_t epoch) {
    Bank kept = bank;
    kept.decimate_pairs = decimate_pairs;
    kept.decimate_bins = decimate_bins;
    epochs[epoch & 0xFF] = {kept, shadow, laser, average, decimate_pairs, decimate_bins};
  }

  // the snapshot of the active bank
  const Snapshot *active_snapshot() {
    auto found = epochs.find(env.read(MTH_EPOCH) & 0xFF);
    return found == epochs.end() ? nullptr : &found->second;
  }

  // program, commit and wait; the snapshot is kept under the new epoch
  bool commit_bank(const Bank &bank, uint64_t limit = 400000) {
    program(bank);
    uint32_t before = env.read(MTH_EPOCH) & 0xFF;
    remember(bank, before + 1);
    bool applied = env.commit(limit);
    if (!applied) {
      note("commit of FIBERS 0x%02x not applied, COMMIT 0x%08x", bank.fibers, env.commit_value);
      return false;
    }
    uint32_t after = env.read(MTH_EPOCH) & 0xFF;
    check(after == ((before + 1) & 0xFF), "EPOCH %u after a commit from %u", after, before);
    active = bank;
    LaserField field = LaserField::from(laser);
    shift_min = std::min(shift_min, field.shift());
    aux_min_min = std::min(aux_min_min, field.aux_min);
    return true;
  }

  // reset, grid and ring; ENABLE stays 0
  void bring_up(const Setup &setup, bool reset = true) {
    if (reset) {
      env.reset(16);
      env.run(4);
    }
    env.write_ok(MTH_IRQ_ENABLE, (1u << EVENTS) - 1);
    env.ring_setup(RING_BASE, setup.slots, setup.pages);
    env.write_ok(MTH_GRID_PERIOD, setup.period);
    env.write_ok(MTH_GRID_OFFSET, setup.offset);
    env.write_ok(MTH_GRID_LAUNCH_DELAY, setup.launch_delay);
    env.grid_period = setup.period;
    env.grid_offset = setup.offset;
    env.launch_delay = setup.launch_delay;
    env.on_frame = [this](const Frame &frame) { check_frame(frame); };
  }

  // everything about a frame that follows from its bank and tables
  void check_frame(const Frame &frame) {
    frames_checked++;
    auto found = epochs.find(frame.epoch);
    check(found != epochs.end(), "pair %u: epoch %u was never committed", frame.pair,
          frame.epoch);
    if (found == epochs.end()) return;
    const Snapshot &snapshot = found->second;
    check(frame.outputs == snapshot.outputs(), "pair %u: %u outputs, expected %u", frame.pair,
          frame.outputs, snapshot.outputs());
    check(frame.body.size() == frame.outputs, "pair %u: body of %zu words", frame.pair,
          frame.body.size());
    check_trailer(frame, snapshot);

    uint32_t flags = 0;
    bool decimated = snapshot.decimate_pairs > 1;
    if (snapshot.bank.unwrap & 1) flags |= 1u << 3;
    if (snapshot.bank.unwrap & 2) flags |= 1u << 4;
    if (decimated) flags |= FLAG_TWO_TRAILERS;
    for (int fiber = 0; fiber < FIBERS; fiber++)
      if (snapshot.over(fiber)) flags |= FLAG_OVER_MARKS;
    uint32_t mask = 0x78 | (fault_flags_free ? 0 : 0x6);
    check((frame.flags & ~0x7Fu) == 0, "pair %u: reserved flags 0x%04x", frame.pair, frame.flags);
    check((frame.flags & mask) == flags, "pair %u: flags 0x%04x, expected 0x%02x under mask 0x%02x",
          frame.pair, frame.flags, flags, mask);

    // initialization flag against the previous frame where nothing lies between
    bool init = frame.flags & 1;
    if (have_previous_ && frame.pair == previous_.pair + 1 && env.origin == previous_origin_) {
      bool expected = frame.layout_epoch != previous_.layout_epoch;
      check(init == expected, "pair %u: initialization flag %d, layout %u after %u", frame.pair,
            init, frame.layout_epoch, previous_.layout_epoch);
    }

    // launch time and phasor
    uint64_t launch = env.grid_point(2ull * frame.pair) + env.launch_delay;
    uint64_t since = launch - env.origin;
    check(frame.ticks == since % CLOCKS_PER_SECOND, "pair %u: A launch ticks %u, expected %llu",
          frame.pair, frame.ticks, (unsigned long long)(since % CLOCKS_PER_SECOND));
    double turn = 2 * M_PI * double(uint16_t(frame.phase_a - frame.phase_b)) / 65536.0;
    check(std::fabs(frame.phasor_re - 16384 * std::cos(turn)) <= 4 &&
              std::fabs(frame.phasor_im - 16384 * std::sin(turn)) <= 4,
          "pair %u: phasor (%d, %d) for phases %u and %u", frame.pair, frame.phasor_re,
          frame.phasor_im, frame.phase_a, frame.phase_b);

    // invalid words exactly where an index reaches the mark count
    std::vector<Snapshot::Output> layout = snapshot.layout();
    unsigned wrong = 0;
    for (size_t index = 0; index < layout.size() && index < frame.body.size(); index++) {
      uint32_t word = frame.body[index];
      const Snapshot::Output &out = layout[index];
      bool good;
      if (!out.valid) {
        good = word == INVALID_WORD;
        invalid_words++;
      } else {
        bool faded = snapshot.bank.fade && (word >> 24 & 1);
        good = faded || (word >> 24 & 1) == 0;
        // with M above 1 the span may hold later pairs than the initializing one
        if (init && !decimated) good = good && (word & 0xFFFFFF) == 0;
        valid_words++;
      }
      if (!good && wrong < 6)
        note("pair %u fiber %d sensor %u (%u, %u of %u marks): word 0x%08x", frame.pair,
             out.fiber, out.sensor, out.first, out.second, snapshot.marks(out.fiber), word);
      wrong += !good;
    }
    check(wrong == 0, "pair %u: %u body words break the invalid-word rule", frame.pair, wrong);
    previous_ = frame;
    previous_origin_ = env.origin;
    have_previous_ = true;
  }

  // The trailer against what the aux lane fixes. Cases of the correction
  // judge the rest themselves.
  void check_trailer(const Frame &frame, const Snapshot &snapshot) {
    if (snapshot.decimate_pairs > 1) return;
    uint32_t word = frame.trailer;
    LaserField field = LaserField::from(snapshot.laser);
    bool dark = aux_always_skipped(env.aux_largest, aux_min_min);
    bool early = frame.seen_cycle < lock_earliest(env.release_cycle, shift_min);
    const Bank &bank = snapshot.bank;
    TrailerExpect expect = expect_trailer(
        field.enable, window_chips(bank.bin_offset, bank.bins, bank.code), dark, early);
    check(expect.matches(word),
          "pair %u: trailer 0x%08x, expected 0x%08x under mask 0x%08x, skips at most %u (aux "
          "lane %s, largest sample %d)",
          frame.pair, word, expect.value, expect.mask, expect.skip_limit, dark ? "dark" : "lit",
          env.aux_largest);
    trailers_dark += dark;
    trailers_lit += !dark;
  }

  void forget_previous() { have_previous_ = false; }

  // stop launching, drain, and account every complete pair once
  std::vector<uint32_t> account_pairs() {
    env.write_ok(MTH_CONTROL, 0);
    env.run_polling(6 * env.grid_period + WALK_CLOCKS);
    std::vector<uint32_t> end = env.counts();
    std::map<int64_t, unsigned> points;
    for (const Launch &launch : env.launches) {
      if (launch.cycle < env.origin) continue;
      int64_t k = env.grid_index(launch.cycle);
      if (k >= 0) points[k / 2] |= 1u << (k & 1);
    }
    uint64_t complete = 0;
    for (const auto &entry : points) complete += entry.second == 3;
    uint64_t discarded = uint64_t(end[EV_MISSING] - base[EV_MISSING]) +
                         (end[EV_CLIPPED] - base[EV_CLIPPED]) + (end[EV_JUMP] - base[EV_JUMP]) +
                         (end[EV_UNLOCKED] - base[EV_UNLOCKED]);
    uint64_t dropped = uint64_t(end[EV_RING_FULL] - base[EV_RING_FULL]) +
                       (end[EV_OVERFLOW] - base[EV_OVERFLOW]) +
                       (end[EV_WRITE_ERROR] - base[EV_WRITE_ERROR]);
    uint64_t published = end[EV_FRAME] - base[EV_FRAME];
    note("complete pairs %" PRIu64 ": published %" PRIu64 ", dropped %" PRIu64
         ", discarded %" PRIu64,
         complete, published, dropped, discarded);
    check(published + dropped + discarded == complete,
          "%" PRIu64 " complete pairs, %" PRIu64 " accounted for", complete,
          published + dropped + discarded);
    check(env.burst_order_errors == 0, "%" PRIu64 " bursts out of frame order",
          env.burst_order_errors);
    return end;
  }

  // counters at the origin of the pairs that account_pairs looks at
  void mark_base() { base = env.counts(); }

  void summary() {
    note("frames checked %u: valid words %" PRIu64 ", invalid words %" PRIu64
         ", trailers with the aux lane dark %u, lit %u",
         frames_checked, valid_words, invalid_words, trailers_dark, trailers_lit);
  }

  Env &env;
  Tables shadow;
  Bank staged;
  Bank active;
  std::map<uint32_t, Snapshot> epochs;
  bool fault_flags_free = false;
  uint32_t laser = aux::LASER_RESET;  // staged with every bank
  uint32_t average = LASER_AVERAGE_RESET;
  uint32_t decimate_pairs = 1;  // staged with every bank, like the laser words
  uint32_t decimate_bins = 1;
  uint32_t shift_min = LaserField::from(aux::LASER_RESET).shift();
  uint32_t aux_min_min = LaserField::from(aux::LASER_RESET).aux_min;
  unsigned trailers_dark = 0, trailers_lit = 0;
  unsigned frames_checked = 0;
  uint64_t valid_words = 0, invalid_words = 0;
  std::vector<uint32_t> base = std::vector<uint32_t>(EV_COUNT, 0);

 private:
  Frame previous_;
  uint64_t previous_origin_ = 0;
  bool have_previous_ = false;
};
