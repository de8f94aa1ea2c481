#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <ctime>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmth_laser.h"
#include "bits.h"
#include "mth_model_laser.h"
#include "shot_fields.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

namespace {

constexpr double RATE = 480e6;
constexpr int CHIP_CLOCKS = 8;
constexpr unsigned LATENCY = 15;
constexpr unsigned VERDICT_LATENCY = 12;
constexpr uint64_t WATCHDOG = 4'000'000;
constexpr int AID_CHIPS = 1 << 14;
constexpr int LOCK_WINDOW = 1 << 10;
// wide stage and lock dwell, 2^(s+1) + 3 * 2^(s+1) chips, at BANDWIDTH 2 and 3
constexpr int WIDE_AND_DWELL_B2 = 1 << 13;
constexpr int WIDE_AND_DWELL_B3 = 1 << 14;

const int CFG_BITS = total_width(CFG_FIELDS);
const int SHOT_BITS = total_width(SHOT_FIELDS) + CFG_BITS;

template <class Words>
void put_cfg(Words &words, int base, const char *name, uint64_t value) {
  int width = 0;
  for (const Field &field : CFG_FIELDS)
    if (std::string(field.name) == name) width = field.width;
  put_bits(words, field_lsb(CFG_FIELDS, base, name), width, value);
}

template <class Words>
void put_shot(Words &words, const char *name, uint64_t value) {
  int width = 0;
  for (const Field &field : SHOT_FIELDS)
    if (std::string(field.name) == name) width = field.width;
  put_bits(words, field_lsb(SHOT_FIELDS, CFG_BITS, name), width, value);
}

template <class Port>
bool port_fits(const Port &port, int bits, const char *name) {
  size_t size = sizeof(port) * 8;
  if (size >= size_t(bits) && size < size_t(bits) + 32) return true;
  std::printf("FAIL: %s is %zu bits wide in words, the testbench expects %d bits\n", name, size, bits);
  return false;
}

// stimulus

struct ChipEvent {
  uint64_t clock = 0;
  mth::LaserChip chip;
  bool weak = false;  // built below the skip level
};

// APPLIED of a launch record. LOCK forms it as the timebase does, from
// LASER.ENABLE and o_locked in the A launch clock with the average settled,
// and repeats it for a B with its A. ONE and ZERO set it whatever the lock.
enum class Apply { LOCK, ONE, ZERO };

struct LaunchEvent {
  uint64_t clock = 0;
  mth::LaserShot shot;
  Apply apply = Apply::LOCK;
};

struct BankEvent {
  uint64_t clock = 0;
  mth::LaserBank bank;
};

struct ResetEvent {
  uint64_t clock = 0;
  unsigned length = 4;
};

// aux beat as the aux mth_ddc gives it: offset, bias, laser phase change per
// chip and noise, at an amplitude of 3 * 4000 LSB
struct Beat {
  double offset_hz = 100e3;
  double bias = 1.0;
  double drift = 0.0;        // rad per chip
  double laser_sigma = 0.0;  // rad rms per chip
  double amplitude = 12000.0;
  double snr_db = 60.0;
};

class Scenario {
 public:
  Scenario(uint64_t seed, const Beat &beat) : random_(seed), beat_(beat) {}

  std::vector<ChipEvent> chips;
  std::vector<LaunchEvent> launches;
  std::vector<BankEvent> banks;
  std::vector<ResetEvent> resets;
  uint64_t clock = 40;   // next free clock
  uint64_t last = 0;     // clock of the latest chip
  bool started = false;
  uint32_t shot_number = 0;

  // modifiers of the chips to come
  double amplitude_scale = 1.0;
  bool clip = false;

  std::mt19937_64 &random() { return random_; }
  Beat &beat() { return beat_; }

  void chip_at(uint64_t at, bool first) {
    // the laser phase change over one chip is white from chip to chip
    double laser = std::normal_distribution<double>(0.0, beat_.laser_sigma)(random_);
    double phase = 2.0 * M_PI * std::fmod(beat_.offset_hz * double(at) / RATE, 1.0) + beat_.bias +
                   drift_ + laser;
    drift_ += beat_.drift;
    double noise = beat_.amplitude * std::pow(10.0, -beat_.snr_db / 20.0) / std::sqrt(2.0);
    std::normal_distribution<double> gauss(0.0, noise);
    double size = beat_.amplitude * amplitude_scale;
    ChipEvent event;
    event.clock = at;
    event.chip.i = limit(std::lround(size * std::cos(phase) + gauss(random_)));
    event.chip.q = limit(std::lround(size * std::sin(phase) + gauss(random_)));
    event.chip.clip = clip;
    event.chip.first = first;
    event.weak = amplitude_scale < 0.5;
    chips.push_back(event);
    last = at;
    started = true;
    clock = at + 1;
  }

  // regular chips up to and including the clock given
  void chips_until(uint64_t end) {
    uint64_t next = started ? last + CHIP_CLOCKS : clock;
    for (; next <= end; next += CHIP_CLOCKS) chip_at(next, false);
    if (clock <= end) clock = end + 1;
  }

  void chip_count(unsigned count) {
    uint64_t next = started ? last + CHIP_CLOCKS : clock;
    chips_until(next + uint64_t(CHIP_CLOCKS) * (count - 1));
  }

  // realigned chip 0: the old schedule runs while it fits before it
  void chip0_at(uint64_t at) {
    if (started) {
      at = std::max(at, last + CHIP_CLOCKS);
      chips_until(at - CHIP_CLOCKS);
    }
    chip_at(at, true);
  }

  void launch_at(uint64_t at, const mth::LaserShot &shot, Apply apply = Apply::LOCK) {
    if (started) chips_until(at);
    mth::LaserShot record = shot;
    record.shot = shot_number++;
    launches.push_back({at, record, apply});
    if (clock <= at) clock = at + 1;
  }

  void bank_at(uint64_t at, const mth::LaserBank &bank) { banks.push_back({at, bank}); }

  void reset_at(uint64_t at, unsigned length = 4) {
    resets.push_back({at, length});
    // the chips after reset restart the count of clocks between chips
  }

  // one shot: launch, then chip 0 hold clocks later
  void shot(const mth::LaserShot &fields, unsigned hold) {
    uint64_t at = clock + 3;
    launch_at(at, fields);
    chip0_at(at + hold);
  }

  // A and B on a grid of the given period in clocks, from the next free clock
  void pairs(unsigned count, uint32_t first_pair, const mth::LaserShot &fields, unsigned period,
             unsigned hold) {
    uint64_t start = clock + 3;
    for (unsigned shot = 0; shot < 2 * count; shot++) {
      mth::LaserShot record = fields;
      record.code_b = shot & 1;
      record.pair = first_pair + shot / 2;
      uint64_t at = start + uint64_t(shot) * period;
      launch_at(at, record);
      chip0_at(at + hold);
    }
    chips_until(start + uint64_t(2 * count) * period - 1);
  }

 private:
  static int limit(long value) {
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int(value);
  }

  std::mt19937_64 random_;
  Beat beat_;
  double drift_ = 0.0;
};

// bench

struct Expected {
  uint64_t chip_clock = 0;
  mth::LaserOut out;
};

struct PendingVerdict {
  uint64_t chip_clock = 0;
  mth::LaserVerdict verdict;
};

struct Seen {
  uint64_t chip_clock = 0;
  uint64_t clock = 0;
  uint32_t angle = 0;
  bool first = false;
  mth::LaserStatus status;
  mth::LaserOut model;
};

struct LaunchSeen {
  uint64_t clock = 0;
  mth::LaserShot shot;
  bool record_apply = false;
  bool locked = false;  // o_locked in the launch clock
};

// stage or lock indicator of a chip differing from the chip before
struct StatusChange {
  uint64_t chip = 0;
  uint64_t chip_clock = 0;
  mth::LaserStatus status;
};

struct Result {
  std::vector<Seen> outputs;
  std::vector<mth::LaserVerdict> verdicts;
  std::vector<uint64_t> locked_changes;  // clocks in which o_locked toggled
  std::vector<LaunchSeen> launches;
  std::vector<StatusChange> changes;
  uint64_t output_count = 0;
  mth::LaserStatus last_status;
};

// The unit decides a pair from the APPLIED bit of the A record, where the
// model decides from its own lock indicator. This layer takes the model's
// residuals and skips, keeps the sum of the current shot and gives the angle
// and the verdict word of the record's decision.
class Decision {
 public:
  void reset() {
    last_ = Record();
    current_ = Record();
    sum_ = 0;
    change_ = mth::LaserChange();
  }

  // APPLIED of the record, from the rule of the launch and o_locked, and,
  // as mth_timebase forms it, never at a launch that changes LASER
  bool launch(const LaunchEvent &launch, bool locked, unsigned bandwidth) {
    const mth::LaserShot &shot = launch.shot;
    bool changed = change_.launch(bandwidth, shot.enable);
    bool has_a = last_.valid && !last_.code_b && last_.pair == shot.pair;
    Record record;
    record.valid = true;
    record.code_b = shot.code_b;
    record.pair = shot.pair;
    switch (launch.apply) {
      case Apply::ONE: record.bit = true; break;
      case Apply::ZERO: record.bit = false; break;
      default:
        record.bit = shot.code_b ? has_a && last_.bit : shot.enable && locked && !changed;
        break;
    }
    if (!shot.code_b) {
      record.applied = record.bit;
      record.gain = shot.gain;
    } else if (has_a) {
      record.applied = last_.applied;
      record.gain = last_.gain;
      applied_b_[shot.shot] = record.applied;
    } else {
      record.applied = false;
      record.gain = shot.gain;
    }
    last_ = record;
    return record.bit;
  }

  // angle of a chip, with the stage that the chip found
  uint32_t chip(bool first, int stage, const mth::LaserOut &out) {
    if (first) {
      current_ = last_;
      sum_ = 0;
    }
    int used = (stage == mth::LaserModel::STAGE_AID || out.skipped) ? 0 : out.residual;
    sum_ = uint32_t(int64_t(sum_) + int64_t(current_.gain) * used) & mth::LaserModel::SUM_MASK;
    check(out.angle == 0 || out.angle == sum_ >> 2,
          "sum of the decision layer %06x differs from the model's angle %06x", sum_ >> 2, out.angle);
    return current_.valid && current_.applied ? sum_ >> 2 : 0;
  }

  // APPLIED and DEGRADED of the verdict word from the decision of its B
  void verdict(mth::LaserVerdict *verdict) const {
    auto found = applied_b_.find(verdict->shot);
    bool applied = found != applied_b_.end() && found->second;
    uint32_t word = verdict->word & ~(mth::TRAILER_APPLIED | mth::TRAILER_DEGRADED);
    bool enabled = word & mth::TRAILER_ENABLED;
    bool lost = word & mth::TRAILER_LOCK_LOST;
    bool skipped = (word >> 4) & 0xFFFFFF;
    verdict->degraded = enabled && (!applied || lost || skipped);
    if (applied) word |= mth::TRAILER_APPLIED;
    if (verdict->degraded) word |= mth::TRAILER_DEGRADED;
    verdict->word = word;
  }

 private:
  struct Record {
    bool valid = false;
    bool code_b = false;
    uint32_t pair = 0;
    bool bit = false;
    bool applied = false;
    unsigned gain = 1024;
  };

  Record last_;
  mth::LaserChange change_;
  Record current_;
  uint32_t sum_ = 0;
  std::map<uint32_t, bool> applied_b_;
};

class Bench {
 public:
  Bench(VerilatedContext *context, const mth::LaserBank &bank) : top_(new Vmth_laser(context)) {
    bank_ = bank;
  }

  bool ports_fit() {
    return port_fits(top_->i_shot, SHOT_BITS, "i_shot") && port_fits(top_->i_cfg, CFG_BITS, "i_cfg");
  }

  Result run(const Scenario &scenario) {
    Result result;
    mth::LaserModel model;
    Decision decision;
    std::deque<Expected> expected;
    std::deque<PendingVerdict> verdicts;
    size_t chip_index = 0;
    size_t launch_index = 0;
    size_t bank_index = 0;
    size_t reset_index = 0;
    uint64_t reset_end = 0;
    uint32_t held_shot = 0;
    uint32_t held_word = 0;
    std::map<uint32_t, uint32_t> pair_of_b;
    for (const LaunchEvent &launch : scenario.launches)
      if (launch.shot.code_b) pair_of_b[launch.shot.shot] = launch.shot.pair;
    bool shown_locked = false;
    std::deque<uint64_t> status_due;
    std::map<uint64_t, mth::LaserStatus> chip_status;
    std::set<uint64_t> cut_by_reset;
    uint64_t end = scenario.chips.empty() ? 100 : scenario.chips.back().clock + 200;
    uint64_t watchdog = std::max<uint64_t>(WATCHDOG, end + 1000);

    top_->i_launch = 0;
    top_->i_valid = 0;
    top_->i_first = 0;
    top_->i_clip = 0;
    top_->i_i = 0;
    top_->i_q = 0;
    top_->i_rst_n = 0;
    set_bank(bank_);
    uint64_t cycle = 0;
    auto tick = [&]() { clock_and_read(*top_, [] {}, cycle, watchdog); };
    leave_reset(*top_, tick);

    for (uint64_t clock = 0; clock < end; clock++) {
      sim_errors().cycle = clock;
      top_->i_launch = 0;
      top_->i_valid = 0;
      top_->i_first = 0;
      top_->i_clip = 0;

      // reset in mid-run
      if (reset_index < scenario.resets.size() && scenario.resets[reset_index].clock == clock) {
        reset_end = clock + scenario.resets[reset_index].length;
        reset_index++;
        for (const PendingVerdict &pending : verdicts) {
          if (pending.chip_clock + VERDICT_LATENCY <= clock)
            check(false, "verdict of pair %u (shot %u) missing before reset", pending.verdict.pair,
                  pending.verdict.shot);
        }
        note("reset at clock %llu, %zu outputs and %zu verdicts in flight dropped",
             (unsigned long long)clock, expected.size(), verdicts.size());
        expected.clear();
        verdicts.clear();
        model.reset();
        decision.reset();
        for (uint64_t chip : status_due) cut_by_reset.insert(chip);
        status_due.clear();
      }
      bool in_reset = clock < reset_end;
      top_->i_rst_n = in_reset ? 0 : 1;
      if (in_reset) {
        model.reset();
        decision.reset();
        driven_valid_ = false;
        held_shot = 0;
        held_word = 0;
      }

      while (bank_index < scenario.banks.size() && scenario.banks[bank_index].clock <= clock) {
        bank_ = scenario.banks[bank_index].bank;
        bank_index++;
        set_bank(bank_);
      }

      while (launch_index < scenario.launches.size() && scenario.launches[launch_index].clock < clock)
        launch_index++;
      if (launch_index < scenario.launches.size() &&
          scenario.launches[launch_index].clock == clock) {
        const LaunchEvent &launch = scenario.launches[launch_index++];
        if (!in_reset) {
          top_->i_launch = 1;
          bool locked = model.shown(clock).locked;
          bool record_apply = decision.launch(launch, locked, bank_.bandwidth);
          set_shot(launch, clock, record_apply);
          model.launch(clock, launch.shot);
          result.launches.push_back({clock, launch.shot, record_apply, locked});
        }
      }

      while (chip_index < scenario.chips.size() && scenario.chips[chip_index].clock < clock)
        chip_index++;
      if (chip_index < scenario.chips.size() && scenario.chips[chip_index].clock == clock) {
        const ChipEvent &event = scenario.chips[chip_index++];
        if (!in_reset) {
          top_->i_valid = 1;
          top_->i_first = event.chip.first;
          top_->i_clip = event.chip.clip;
          top_->i_i = uint16_t(event.chip.i);
          top_->i_q = uint16_t(event.chip.q);
          std::vector<mth::LaserVerdict> made;
          int stage = model.stage();
          mth::LaserOut out = model.chip(clock, event.chip, bank_, &made);
          out.angle = decision.chip(event.chip.first, stage, out);
          status_due.push_back(clock);
          expected.push_back({clock, out});
          for (mth::LaserVerdict &verdict : made) {
            decision.verdict(&verdict);
            verdicts.push_back({clock, verdict});
          }
        }
      }

      tick();

      // outputs of clock + 1
      uint64_t now = clock + 1;
      if (now < reset_end || (now == reset_end && reset_end != 0)) {
        check(!top_->o_valid && !top_->o_verdict_valid, "output valid in reset");
      }
      if (top_->o_locked != shown_locked) {
        shown_locked = top_->o_locked;
        result.locked_changes.push_back(now);
      }

      mth::LaserStatus status;
      status.locked = top_->o_locked;
      status.stage = top_->o_stage;
      status.freq = top_->o_freq;
      status.mag = top_->o_mag;
      while (!status_due.empty() && status_due.front() + LATENCY <= now) {
        if (status_due.front() + LATENCY == now && keep_outputs) chip_status[status_due.front()] = status;
        status_due.pop_front();
      }
      {
        mth::LaserStatus want = model.shown(now);
        status_compared_++;
        check(status == want,
              "status: got locked %d stage %u freq %08x mag %u, expected locked %d stage %u freq "
              "%08x mag %u",
              status.locked, status.stage, status.freq, status.mag, want.locked, want.stage,
              want.freq, want.mag);
      }
      if (top_->o_valid) {
        if (expected.empty()) {
          check(false, "o_valid without a chip");
        } else {
          Expected want = expected.front();
          expected.pop_front();
          unsigned seen_latency = unsigned(now - want.chip_clock);
          check(seen_latency == LATENCY, "chip at clock %llu: latency %u, expected %u",
                (unsigned long long)want.chip_clock, seen_latency, LATENCY);
          Seen seen;
          seen.chip_clock = want.chip_clock;
          seen.clock = now;
          seen.angle = uint32_t(top_->o_angle) & 0xFFFFFF;
          seen.first = top_->o_first;
          seen.model = want.out;
          compare(seen, want.out);
          if (keep_outputs) result.outputs.push_back(seen);
          if (result.output_count == 0 || status.stage != result.last_status.stage ||
              status.locked != result.last_status.locked)
            result.changes.push_back({result.output_count, want.chip_clock, status});
          result.last_status = status;
          result.output_count++;
        }
      } else {
        check(!top_->o_first, "o_first without o_valid");
      }
      while (!expected.empty() && expected.front().chip_clock + LATENCY <= now) {
        check(false, "no output for the chip at clock %llu", (unsigned long long)expected.front().chip_clock);
        expected.pop_front();
      }

      if (top_->o_verdict_valid) {
        mth::LaserVerdict got;
        got.shot = top_->o_verdict_shot;
        got.word = top_->o_verdict;
        got.degraded = top_->o_degraded;

        // the pair as the stimulus launched that B shot
        auto launched = pair_of_b.find(got.shot);
        check(launched != pair_of_b.end(), "verdict names shot %u, which is no B launch", got.shot);
        got.pair = launched != pair_of_b.end() ? launched->second : ~0u;

        if (verdicts.empty()) {
          check(false, "verdict of shot %u (word %08x) not expected", got.shot, got.word);
        } else {
          const mth::LaserVerdict &want = verdicts.front().verdict;
          check(got.shot == want.shot && got.word == want.word && got.degraded == want.degraded,
                "verdict: got shot %u word %08x degraded %d, expected shot %u (pair %u) word %08x "
                "degraded %d",
                got.shot, got.word, got.degraded, want.shot, want.pair, want.word, want.degraded);
          check(now == verdicts.front().chip_clock + VERDICT_LATENCY,
                "verdict of pair %u came %llu clocks after the chip that ended its window, "
                "expected %u", want.pair, (unsigned long long)(now - verdicts.front().chip_clock),
                VERDICT_LATENCY);
          verdicts.pop_front();
        }
        result.verdicts.push_back(got);
        held_shot = got.shot;
        held_word = got.word;
      } else {
        check(!top_->o_degraded, "o_degraded without o_verdict_valid");
        check(top_->o_verdict_shot == held_shot && top_->o_verdict == held_word,
              "verdict not held: shot %u word %08x, expected shot %u word %08x",
              uint32_t(top_->o_verdict_shot), uint32_t(top_->o_verdict), held_shot, held_word);
      }
      if (!verdicts.empty() && verdicts.front().chip_clock + VERDICT_LATENCY < now) {
        check(false, "verdict of pair %u (shot %u) not given", verdicts.front().verdict.pair,
              verdicts.front().verdict.shot);
        verdicts.pop_front();
      }
    }
    check(expected.empty(), "%zu outputs missing at the end", expected.size());

    // status of each chip as the ports showed it with its o_valid
    for (Seen &seen : result.outputs) {
      if (cut_by_reset.count(seen.chip_clock)) continue;
      auto found = chip_status.find(seen.chip_clock);
      check(found != chip_status.end(), "no status for the chip at clock %llu",
            (unsigned long long)seen.chip_clock);
      if (found != chip_status.end()) seen.status = found->second;
    }
    check(verdicts.empty(), "%zu verdicts missing at the end", verdicts.size());
    note("%llu outputs, %llu clocks of status and %zu verdicts compared with the model",
         (unsigned long long)outputs_compared_, (unsigned long long)status_compared_,
         result.verdicts.size());
    return result;
  }

  // the final blocks write the coverage data of this model before it is deleted
  ~Bench() { top_->final(); }

  Vmth_laser &top() { return *top_; }

 private:
  void compare(const Seen &seen, const mth::LaserOut &want) {
    outputs_compared_++;
    check(seen.angle == want.angle && seen.first == want.first,
          "chip at clock %llu: got angle %06x first %d, expected angle %06x first %d",
          (unsigned long long)seen.chip_clock, seen.angle, seen.first, want.angle, want.first);
  }

  void set_bank(const mth::LaserBank &bank) {
    for (size_t word = 0; word < sizeof(top_->i_cfg) / 4; word++) top_->i_cfg[word] = 0;
    put_cfg(top_->i_cfg, 0, "laser_bandwidth", bank.bandwidth);
    put_cfg(top_->i_cfg, 0, "aux_min", bank.aux_min);
    put_cfg(top_->i_cfg, 0, "laser_enable", bank.enable);
    put_cfg(top_->i_cfg, 0, "code_log2", 6);
    put_cfg(top_->i_cfg, 0, "bin_count", 64);
    put_cfg(top_->i_cfg, 0, "laser_gain", 1024);
  }

  void set_shot(const LaunchEvent &launch, uint64_t clock, bool record_apply) {
    for (size_t word = 0; word < sizeof(top_->i_shot) / 4; word++) top_->i_shot[word] = 0;
    const mth::LaserShot &shot = launch.shot;
    put_shot(top_->i_shot, "shot", shot.shot);
    put_shot(top_->i_shot, "pair", shot.pair);
    put_shot(top_->i_shot, "code_b", shot.code_b);
    // a B right after the A of its pair, as mth_timebase marks it
    put_shot(top_->i_shot, "after_a",
             shot.code_b && driven_valid_ && !driven_code_b_ && driven_pair_ == shot.pair);
    driven_valid_ = true;
    driven_code_b_ = shot.code_b;
    driven_pair_ = shot.pair;
    put_shot(top_->i_shot, "launch_time", clock);
    put_shot(top_->i_shot, "held_delay", 64);
    put_shot(top_->i_shot, "laser_apply", record_apply);
    put_cfg(top_->i_shot, 0, "code_log2", shot.code_log2);
    put_cfg(top_->i_shot, 0, "bin_count", shot.bins);
    put_cfg(top_->i_shot, 0, "bin_offset", shot.bin_offset);
    put_cfg(top_->i_shot, 0, "round_trip", shot.bins);
    put_cfg(top_->i_shot, 0, "laser_enable", shot.enable);
    put_cfg(top_->i_shot, 0, "laser_gain", shot.gain);
    put_cfg(top_->i_shot, 0, "laser_bandwidth", bank_.bandwidth);
    put_cfg(top_->i_shot, 0, "aux_min", bank_.aux_min);
  }

 public:
  bool keep_outputs = true;
  uint64_t outputs_compared_ = 0;
  uint64_t status_compared_ = 0;

 private:
  std::unique_ptr<Vmth_laser> top_;
  mth::LaserBank bank_;
  bool driven_valid_ = false;
  bool driven_code_b_ = false;
  uint32_t driven_pair_ = 0;
};

// checks of the cases, from the stimulus and the ports

// residual of chip m from two angles of an applied shot at G = 1024
int residual_from_angles(uint32_t before, uint32_t after) {
  int64_t step = int64_t((after - before) & 0xFFFFFF);
  if (step >= (1 << 23)) step -= (1 << 24);
  return int(step / 256);
}

double freq_hz(uint32_t freq) {
  return double(int32_t(freq)) / 4294967296.0 * RATE / CHIP_CLOCKS;
}

// chips of every window, counted from the stimulus alone: skip counts per shot
struct WindowCount {
  uint32_t pair = 0;
  bool code_b = false;
  unsigned skipped = 0;
};

std::vector<WindowCount> window_counts(const Scenario &scenario) {
  std::vector<WindowCount> counts;
  size_t launch = 0;
  const LaunchEvent *latest = nullptr;
  unsigned left = 0;
  for (const ChipEvent &event : scenario.chips) {
    while (launch < scenario.launches.size() && scenario.launches[launch].clock <= event.clock)
      latest = &scenario.launches[launch++];
    if (event.chip.first && latest) {
      counts.push_back({latest->shot.pair, latest->shot.code_b, 0});
      left = latest->shot.window_chips();
    } else if (event.chip.first) {
      left = 0;
    }
    if (left > 0) {
      if ((event.weak || event.chip.clip) && counts.back().skipped < 4095) counts.back().skipped++;
      left--;
    }
  }
  return counts;
}

mth::LaserShot enabled_shot() {
  mth::LaserShot shot;
  shot.enable = true;
  shot.gain = 1024;
  shot.bin_offset = 0;
  shot.bins = 64;
  shot.code_log2 = 6;
  return shot;
}

struct Case {
  VerilatedContext *context;
  uint64_t seed;
  unsigned bandwidth;
  double offset_hz;
};

// locked tracker on a +100 kHz beat, with commits of the bandwidth and the
// skip level while it tracks
void case_track(Case &test) {
  Beat beat;
  beat.offset_hz = 100e3;
  beat.bias = 0.4;
  beat.drift = 2e-5;
  beat.laser_sigma = 0.03;
  Scenario scenario(test.seed, beat);
  mth::LaserBank bank{3, 200};
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B3 + 3 * LOCK_WINDOW);
  scenario.pairs(12, 100, enabled_shot(), 8 * 180 + 4, 70);
  // each commit of BANDWIDTH restarts the lock dwell, 3 * 2^(s+1) chips
  scenario.bank_at(scenario.clock, {2, 200});
  scenario.chip_count(3 * (1u << 11) + 2 * LOCK_WINDOW);
  scenario.pairs(12, 112, enabled_shot(), 8 * 180, 66);
  scenario.bank_at(scenario.clock, {4, 100});
  scenario.chip_count(3 * (1u << 13) + 2 * LOCK_WINDOW);
  scenario.pairs(12, 124, enabled_shot(), 8 * 176 + 3, 61);
  scenario.chip_count(100);

  Bench bench(test.context, bank);
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);

  // residual from the port angles of applied shots
  double sum = 0.0;
  double model_sum = 0.0;
  unsigned count = 0;
  for (size_t index = 1; index < result.outputs.size(); index++) {
    const Seen &seen = result.outputs[index];
    if (seen.first || !seen.status.locked) continue;
    if (result.outputs[index - 1].angle == 0 && seen.angle == 0) continue;
    sum += residual_from_angles(result.outputs[index - 1].angle, seen.angle);
    model_sum += seen.model.residual;
    count++;
  }
  double mean = count ? sum / count : 1e9;
  note("%u residuals from applied angles, mean %.2f (turns * 2^16), %.2f in the model", count, mean,
       count ? model_sum / count : 0.0);
  check(count > 4000, "only %u residuals from applied angles", count);
  check(std::fabs(mean) < 256.0, "mean residual %.2f, not near zero", mean);
  uint32_t freq = result.outputs.empty() ? 0 : result.outputs.back().status.freq;
  note("tracker frequency %.0f Hz", freq_hz(freq));
  check(std::fabs(freq_hz(freq) - 100e3) < 2e3, "tracker frequency %.0f Hz for a 100 kHz beat",
        freq_hz(freq));
  // the first A after reset and after a commit of BANDWIDTH changes LASER and
  // is not applied
  unsigned with_applied = 0, first_after = 0;
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    bool applied = (verdict.word & mth::TRAILER_APPLIED) != 0;
    with_applied += applied;
    if ((verdict.pair == 100 || verdict.pair == 112 || verdict.pair == 124) && !applied)
      first_after++;
  }
  check(result.verdicts.size() == 36 && with_applied == 33 && first_after == 3,
        "%zu verdicts, %u applied, expected 33 with pairs 100, 112 and 124 not applied (%u)",
        result.verdicts.size(), with_applied, first_after);
}

// acquisition from reset at three offsets: the stage sequence and the chip of lock
void case_aid(Case &test) {
  const unsigned bandwidth = 2;
  const int s = 8 + int(bandwidth);
  // an A launched near the clock in which o_locked rises, at a different
  // distance in every run, with its chip 0 on the regular schedule
  const unsigned launch_after[3] = {14, 15, 16};
  int run = 0;
  for (double offset : {-100e3, 0.0, 100e3}) {
    Beat beat;
    beat.offset_hz = offset;
    beat.bias = -2.0;
    beat.laser_sigma = 0.02;
    Scenario scenario(test.seed + uint64_t(offset + 1e6), beat);
    // a lone B early in the aid, so that the A near the lock is not the
    // first launch after reset, which always changes LASER
    scenario.chip_count(1000);
    mth::LaserShot lone = enabled_shot();
    lone.code_b = true;
    lone.pair = 4;
    scenario.launch_at(scenario.last + 3, lone);
    scenario.chip0_at(scenario.last + CHIP_CLOCKS);
    unsigned aid_end = AID_CHIPS;
    // the wide stage and a dwell of three narrow time constants, which ends a window
    unsigned lock_chip = aid_end + (1u << (s + 3));
    scenario.chip_count(lock_chip + 1 - unsigned(scenario.chips.size()));
    mth::LaserShot shot = enabled_shot();
    shot.pair = 5;
    scenario.launch_at(scenario.last + launch_after[run++], shot);
    scenario.chip0_at(scenario.last + CHIP_CLOCKS);
    scenario.chip_count(150);
    shot.code_b = true;
    scenario.launch_at(scenario.last + 3, shot);
    scenario.chip0_at(scenario.last + CHIP_CLOCKS);
    scenario.chip_count(2 * LOCK_WINDOW);
    Bench bench(test.context, {bandwidth, 100});
    if (!bench.ports_fit()) std::exit(1);
    Result result = bench.run(scenario);

    std::vector<unsigned> stages;
    int wide_at = -1;
    int narrow_at = -1;
    int locked_at = -1;
    for (size_t index = 0; index < result.outputs.size(); index++) {
      const Seen &seen = result.outputs[index];
      if (stages.empty() || stages.back() != seen.status.stage) stages.push_back(seen.status.stage);
      if (seen.status.stage == 1 && wide_at < 0) wide_at = int(index);
      if (seen.status.stage == 2 && narrow_at < 0) narrow_at = int(index);
      if (seen.status.locked && locked_at < 0) locked_at = int(index);
    }
    std::string sequence;
    for (unsigned stage : stages) sequence += char('0' + stage);
    note("offset %+.0f kHz: stages %s, wide at chip %d, narrow at %d, locked at %d, %.0f Hz",
         offset / 1e3, sequence.c_str(), wide_at, narrow_at, locked_at,
         freq_hz(result.outputs.back().status.freq));
    check(sequence == "012", "stage sequence %s, expected 012", sequence.c_str());
    check(wide_at == int(aid_end), "wide stage from chip %d, expected %u", wide_at, aid_end);
    check(narrow_at == int(aid_end + (1u << (s + 1))), "narrow stage from chip %d, expected %u",
          narrow_at, aid_end + (1u << (s + 1)));
    check(locked_at == int(lock_chip), "locked from chip %d, expected %u", locked_at, lock_chip);
    check(result.verdicts.size() == 1, "%zu verdicts, expected 1", result.verdicts.size());
    if (!result.verdicts.empty()) {
      note("pair launched %u clocks after the lock chip: word %08x", launch_after[run - 1],
           result.verdicts[0].word);
      bool applied = result.verdicts[0].word & mth::TRAILER_APPLIED;
      check(applied == (launch_after[run - 1] >= LATENCY),
            "pair launched %u clocks after the lock chip: APPLIED %d", launch_after[run - 1], applied);
    }
    uint64_t lock_clock = scenario.chips[lock_chip].clock;
    if (!result.locked_changes.empty())
      note("o_locked rose %llu clocks after the lock chip",
           (unsigned long long)(result.locked_changes[0] - lock_clock));
    check(std::fabs(freq_hz(result.outputs.back().status.freq) - offset) < 2e3,
          "tracker frequency %.0f Hz for an offset of %.0f Hz",
          freq_hz(result.outputs.back().status.freq), offset);
  }
}

// weak and clipped chips: coasting, skip counts, DEGRADED, and a dropout long
// enough to restart the aid, then relock
void case_skip(Case &test) {
  Beat beat;
  beat.offset_hz = 60e3;
  beat.laser_sigma = 0.02;
  Scenario scenario(test.seed, beat);
  mth::LaserBank bank{2, 400};
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  std::mt19937_64 &random = scenario.random();
  uint32_t pair = 0;
  for (int round = 0; round < 10; round++) {
    mth::LaserShot shot = enabled_shot();
    for (int half = 0; half < 2; half++) {
      shot.code_b = half;
      shot.pair = pair;
      scenario.shot(shot, 30 + unsigned(random() % 40));
      for (unsigned chip = 0; chip < 150; chip++) {
        unsigned kind = unsigned(random() % 16);
        scenario.amplitude_scale = kind == 0 ? 0.05 : 1.0;
        scenario.clip = kind == 1 && round > 0;
        scenario.chip_count(1);
      }
      scenario.amplitude_scale = 1.0;
      scenario.clip = false;
    }
    pair++;
  }

  // a dropout of 4,500 chips in the A window of a long pair saturates its
  // count and restarts the aid, then the tracker locks again
  uint64_t dropout = scenario.last + 1;
  mth::LaserShot longer = enabled_shot();
  longer.bins = 4400;
  longer.pair = pair++;
  scenario.shot(longer, 40);
  scenario.amplitude_scale = 0.02;
  scenario.chip_count(4500);
  scenario.amplitude_scale = 1.0;
  longer.code_b = true;
  scenario.shot(longer, 40);
  scenario.chip_count(4500);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  scenario.pairs(4, pair, enabled_shot(), 8 * 170 + 4, 40);

  Bench bench(test.context, bank);
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);

  std::vector<WindowCount> counts = window_counts(scenario);
  size_t verdict = 0;
  unsigned degraded = 0;
  for (size_t index = 0; index + 1 < counts.size(); index++) {
    if (counts[index].code_b || !counts[index + 1].code_b || counts[index].pair != counts[index + 1].pair)
      continue;
    if (verdict >= result.verdicts.size()) break;
    const mth::LaserVerdict &got = result.verdicts[verdict++];
    unsigned skipped_a = (got.word >> 4) & 0xFFF;
    unsigned skipped_b = (got.word >> 16) & 0xFFF;
    check(got.pair == counts[index].pair && skipped_a == counts[index].skipped &&
              skipped_b == counts[index + 1].skipped,
          "pair %u: skip counts %u and %u, the stimulus has %u and %u", got.pair, skipped_a,
          skipped_b, counts[index].skipped, counts[index + 1].skipped);
    bool any = counts[index].skipped || counts[index + 1].skipped;
    check(!any || (got.word & mth::TRAILER_DEGRADED), "pair %u with skipped chips not DEGRADED",
          got.pair);
    degraded += got.degraded;
  }
  check(verdict == 15, "%zu verdicts checked against the stimulus, expected 15", verdict);
  for (const mth::LaserVerdict &got : result.verdicts) {
    if (got.pair != longer.pair) continue;
    check(((got.word >> 4) & 0xFFF) == 4095 && (got.word & mth::TRAILER_LOCK_LOST),
          "pair %u with a dropout in its A window: word %08x, expected 4095 skipped chips in A "
          "and LOCK_LOST", got.pair, got.word);
  }
  note("%u degraded pairs", degraded);
  check(degraded >= 8, "only %u pairs degraded", degraded);

  // restart after the dropout, and a new lock
  bool locked_before = false;
  bool restarted = false;
  bool relocked = false;
  for (const Seen &seen : result.outputs) {
    if (seen.chip_clock < dropout) {
      locked_before = seen.status.locked;
      continue;
    }
    if (seen.status.stage == 0) restarted = true;
    if (restarted && seen.status.locked) relocked = true;
  }
  check(locked_before, "not locked before the dropout");
  check(restarted && relocked, "dropout: restart %d, relock %d", restarted, relocked);
}

// chip 0 realigned 8 to 15 clocks after the previous chip
void case_realign(Case &test) {
  Beat beat;
  beat.offset_hz = -40e3;
  beat.laser_sigma = 0.03;
  Scenario scenario(test.seed, beat);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  scenario.pairs(10, 7, enabled_shot(), 8 * 170 + 4, 45);
  std::mt19937_64 &random = scenario.random();
  std::vector<unsigned> intervals(16, 0);
  uint32_t pair = 17;
  for (int round = 0; round < 24; round++) {
    mth::LaserShot shot = enabled_shot();
    for (int half = 0; half < 2; half++) {
      shot.code_b = half;
      shot.pair = pair;
      uint64_t at = scenario.last + 100 + random() % 8;
      scenario.launch_at(at, shot);
      scenario.chip0_at(scenario.last + 8 + random() % 8);
      scenario.chip_count(140);
    }
    pair++;
  }
  for (size_t index = 1; index < scenario.chips.size(); index++) {
    if (!scenario.chips[index].chip.first) continue;
    intervals[scenario.chips[index].clock - scenario.chips[index - 1].clock]++;
  }
  for (unsigned interval = 8; interval < 16; interval++)
    check(intervals[interval] > 0, "no chip 0 at an interval of %u clocks", interval);

  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);
  // the first pair after reset changes LASER against the reset values
  unsigned applied = 0;
  bool first_applied = true;
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    bool bit = (verdict.word & mth::TRAILER_APPLIED) != 0;
    applied += bit;
    if (verdict.pair == 7) first_applied = bit;
  }
  check(result.verdicts.size() == 34 && applied == 33 && !first_applied,
        "%zu verdicts, %u applied, expected 33 with pair 7 not applied", result.verdicts.size(),
        applied);
}

// pairs and their verdicts: disabled pairs, B without its A, an A before lock,
// windows cut by the next chip 0
void case_verdict(Case &test) {
  Beat beat;
  beat.offset_hz = 20e3;
  beat.laser_sigma = 0.02;
  Scenario scenario(test.seed, beat);
  mth::LaserShot shot = enabled_shot();

  // a pair launched before lock: not applied, DEGRADED
  scenario.chip_count(2000);
  scenario.pairs(1, 1, shot, 8 * 170, 40);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B3 + 3 * LOCK_WINDOW);

  // enabled and disabled pairs
  scenario.pairs(3, 2, shot, 8 * 170 + 4, 40);
  mth::LaserShot disabled = shot;
  disabled.enable = false;
  scenario.pairs(3, 5, disabled, 8 * 170 + 4, 40);

  // B without its A, and a B after the A of another pair
  mth::LaserShot b_alone = shot;
  b_alone.code_b = true;
  b_alone.pair = 8;
  scenario.shot(b_alone, 40);
  scenario.chip_count(150);
  mth::LaserShot a_shot = shot;
  a_shot.pair = 9;
  scenario.shot(a_shot, 40);
  scenario.chip_count(150);
  b_alone.pair = 10;
  scenario.shot(b_alone, 40);
  scenario.chip_count(150);

  // windows longer than the shot spacing
  mth::LaserShot wide = shot;
  wide.bins = 200;
  scenario.pairs(3, 11, wide, 8 * 150 + 4, 40);
  wide.bin_offset = 30;
  wide.bins = 40;
  wide.code_log2 = 7;
  scenario.pairs(2, 14, wide, 8 * 230, 40);
  scenario.chip_count(300);

  Bench bench(test.context, {3, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);

  std::vector<uint32_t> pairs;
  for (const mth::LaserVerdict &verdict : result.verdicts) pairs.push_back(verdict.pair);
  std::vector<uint32_t> want = {1, 2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15};
  check(pairs == want, "verdicts of %zu pairs, expected 12 in order 1 to 7 and 11 to 15",
        pairs.size());
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    bool enabled = verdict.word & mth::TRAILER_ENABLED;
    bool applied = verdict.word & mth::TRAILER_APPLIED;
    bool degraded = verdict.word & mth::TRAILER_DEGRADED;
    bool should_enable = verdict.pair < 5 || verdict.pair > 7;
    check(enabled == should_enable, "pair %u: ENABLED %d", verdict.pair, enabled);
    if (verdict.pair == 1) check(!applied && degraded && verdict.degraded, "pair 1 before lock: word %08x", verdict.word);
    if (verdict.pair >= 5 && verdict.pair <= 7) check(!applied && !degraded, "disabled pair %u: word %08x", verdict.pair, verdict.word);
    if (verdict.pair >= 2 && verdict.pair <= 4) check(applied && !degraded, "pair %u: word %08x", verdict.pair, verdict.word);
    check((verdict.word >> 28) == 0, "pair %u: bits 31:28 set", verdict.pair);
  }

  // a B without its A is not corrected
  std::vector<uint64_t> alone;
  for (size_t index = 0; index < scenario.launches.size(); index++) {
    const LaunchEvent &launch = scenario.launches[index];
    if (launch.shot.code_b && (launch.shot.pair == 8 || launch.shot.pair == 10)) alone.push_back(launch.clock);
  }
  unsigned zero = 0;
  bool inside = false;
  size_t next = 0;
  for (const Seen &seen : result.outputs) {
    if (seen.first) {
      inside = next < alone.size() && seen.chip_clock > alone[next] &&
               (next + 1 >= alone.size() || seen.chip_clock < alone[next + 1]);
      if (inside) next++;
    }
    if (!inside) continue;
    check(seen.angle == 0, "B without its A: angle %06x at clock %llu", seen.angle,
          (unsigned long long)seen.chip_clock);
    zero++;
  }
  check(zero >= 2 * 150, "only %u chips of the two B shots without their A", zero);
}

// random traffic on a fixed seed
void case_random(Case &test) {
  Beat beat;
  beat.offset_hz = 75e3;
  beat.laser_sigma = 0.04;
  beat.drift = 1e-4;
  beat.snr_db = 45.0;
  Scenario scenario(test.seed, beat);
  std::mt19937_64 &random = scenario.random();
  scenario.shot_number = 0xFFFFFF00u;

  // the wide stage shortened by a commit of a narrower bandwidth
  scenario.chip_count(AID_CHIPS + 500);
  scenario.bank_at(scenario.last + 3, {4, 100});
  scenario.chip_count(2500);
  scenario.bank_at(scenario.last + 3, {2, 100});
  scenario.chip_count(2 * LOCK_WINDOW);

  // a beat beyond the frequency range clamps f
  scenario.beat().offset_hz = 300e3;
  scenario.chip_count(AID_CHIPS + 4 * LOCK_WINDOW);
  scenario.beat().offset_hz = 75e3;
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 2 * LOCK_WINDOW);

  // the narrow loop at the widest shifts, s = 22
  scenario.bank_at(scenario.last + 3, {14, 100});
  scenario.chip_count(3000);
  scenario.bank_at(scenario.last + 3, {9, 100});
  scenario.chip_count(1000);
  scenario.bank_at(scenario.last + 3, {2, 100});

  uint32_t pair = 0;
  while (scenario.chips.size() < 110000) {
    unsigned action = unsigned(random() % 10);
    if (action < 6) {
      mth::LaserShot shot;
      shot.enable = random() % 4 != 0;
      shot.gain = random() % 3 == 0 ? unsigned(random() % 4096) : 1024;
      shot.code_log2 = 6 + unsigned(random() % 2);
      shot.bins = 8 + unsigned(random() % 120);
      shot.bin_offset = unsigned(random() % 20);
      shot.code_b = random() % 6 == 0;
      shot.pair = shot.code_b ? pair - 1 : pair++;
      scenario.shot(shot, 1 + unsigned(random() % 100));
      if (!shot.code_b && random() % 5 != 0) {
        scenario.chip_count(20 + unsigned(random() % 200));
        shot.code_b = true;
        scenario.shot(shot, 1 + unsigned(random() % 100));
      }
      scenario.chip_count(20 + unsigned(random() % 200));
    } else if (action < 8) {
      scenario.amplitude_scale = random() % 2 ? 0.01 : 1.0;
      scenario.clip = random() % 3 == 0;
      scenario.chip_count(1 + unsigned(random() % 30));
      scenario.amplitude_scale = 1.0;
      scenario.clip = false;
    } else if (action == 8) {
      unsigned bandwidth = random() % 4 ? 2 + unsigned(random() % 3) : 5 + unsigned(random() % 10);
      scenario.bank_at(scenario.last + 1 + random() % 8, {bandwidth, 50 + unsigned(random() % 300)});
      scenario.chip_count(1 + unsigned(random() % 50));
    } else if (random() % 4) {
      scenario.chip_at(scenario.last + 8 + random() % 8, false);
    } else {
      scenario.chip_at(scenario.last + 16 + random() % 40, false);
    }
  }
  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);
  note("%zu outputs, %zu verdicts", result.outputs.size(), result.verdicts.size());

  uint64_t narrower = scenario.banks[1].clock;
  unsigned widest = 0;
  for (const Seen &seen : result.outputs)
    widest += seen.chip_clock > scenario.banks[2].clock && seen.chip_clock < scenario.banks[3].clock &&
              seen.status.stage == 2;
  note("%u chips in the narrow stage at s = 22", widest);
  check(widest > 2000, "only %u chips in the narrow stage at s = 22", widest);
  unsigned clamped = 0;
  bool shortened = false;
  for (size_t index = 1; index < result.outputs.size(); index++) {
    const Seen &seen = result.outputs[index];
    const Seen &before = result.outputs[index - 1];
    if (before.chip_clock < narrower && seen.chip_clock >= narrower)
      shortened = before.status.stage == 1 && seen.status.stage == 2;
    clamped += seen.status.freq == 0x00FFFFFFu;
  }
  note("%u chips with the frequency at its limit", clamped);
  check(shortened, "the wide stage did not end at the commit of a narrower bandwidth");
  check(clamped > 0, "the frequency never reached its limit");
  check(result.verdicts.size() > 40, "only %zu verdicts", result.verdicts.size());

  // shot numbers run past 2^32 - 1
  size_t wrapped = 0;
  for (const mth::LaserVerdict &verdict : result.verdicts) wrapped += verdict.shot < 0x80000000u;
  note("%zu verdicts after the shot number wrapped", wrapped);
  check(wrapped > 0 && wrapped < result.verdicts.size(),
        "shot numbers of the verdicts do not cross the wrap: %zu of %zu after it", wrapped,
        result.verdicts.size());
}

// reset in mid-shot and in mid-acquisition
void case_reset(Case &test) {
  Beat beat;
  beat.offset_hz = 100e3;
  beat.laser_sigma = 0.02;
  Scenario scenario(test.seed, beat);
  scenario.chip_count(9000);
  scenario.reset_at(scenario.last + 5, 6);
  scenario.chip_at(scenario.last + 11, false);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  scenario.pairs(3, 1, enabled_shot(), 8 * 170 + 4, 40);
  mth::LaserShot shot = enabled_shot();
  shot.pair = 4;
  scenario.shot(shot, 40);
  scenario.chip_count(60);
  scenario.reset_at(scenario.last + 3, 4);
  scenario.chip_at(scenario.last + 7, false);
  scenario.chip_count(40);
  shot.code_b = true;
  scenario.shot(shot, 40);
  scenario.chip_count(200);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  scenario.pairs(3, 5, enabled_shot(), 8 * 170 + 4, 40);

  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);
  std::vector<uint32_t> pairs;
  for (const mth::LaserVerdict &verdict : result.verdicts) pairs.push_back(verdict.pair);
  std::vector<uint32_t> want = {1, 2, 3, 5, 6, 7};
  check(pairs == want, "%zu verdicts, expected pairs 1 to 3 and 5 to 7", pairs.size());

  // after each reset the stage restarts at 0 and the angles read 0 until an applied chip 0
  uint64_t second_reset = scenario.resets[1].clock;
  bool zero_until_first = true;
  bool seen_first = false;
  for (const Seen &seen : result.outputs) {
    if (seen.chip_clock < second_reset) continue;
    if (seen.first) seen_first = true;
    if (!seen_first && seen.angle != 0) zero_until_first = false;
  }
  check(zero_until_first, "angle not 0 after reset before the next chip 0");
  for (const ResetEvent &reset : scenario.resets) {
    bool answered = false;
    for (const Seen &seen : result.outputs) answered = answered || seen.chip_clock == reset.clock + reset.length;
    check(answered, "no output for the chip in the first clock after the reset at %llu",
          (unsigned long long)reset.clock);
  }
}


// a pair launched 100 clocks after the latest chip, with the record bits given
void pair_with(Scenario &scenario, uint32_t pair, mth::LaserShot shot, Apply a, Apply b,
               unsigned chips = 160) {
  shot.pair = pair;
  shot.code_b = false;
  scenario.launch_at(scenario.last + 100, shot, a);
  scenario.chip0_at(scenario.last + CHIP_CLOCKS);
  scenario.chip_count(chips);
  shot.code_b = true;
  scenario.launch_at(scenario.last + 100, shot, b);
  scenario.chip0_at(scenario.last + CHIP_CLOCKS);
  scenario.chip_count(chips);
}

// chips and nonzero angles of each shot, from its chip 0 to the next
struct ShotAngles {
  uint32_t pair = 0;
  bool code_b = false;
  unsigned chips = 0;
  unsigned nonzero = 0;
};

std::vector<ShotAngles> shot_angles(const Result &result) {
  std::vector<ShotAngles> shots;
  size_t next = 0;
  const LaunchSeen *latest = nullptr;
  for (const Seen &seen : result.outputs) {
    while (next < result.launches.size() && result.launches[next].clock <= seen.chip_clock)
      latest = &result.launches[next++];
    if (seen.first) {
      ShotAngles shot;
      if (latest) {
        shot.pair = latest->shot.pair;
        shot.code_b = latest->shot.code_b;
      }
      shots.push_back(shot);
    }
    if (shots.empty()) continue;
    shots.back().chips++;
    shots.back().nonzero += seen.angle != 0;
  }
  return shots;
}

// APPLIED of each verdict against the record bit of the launch before its B
unsigned check_applied_from_records(const Result &result) {
  unsigned checked = 0;
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    const LaunchSeen *a = nullptr;
    for (size_t index = 1; index < result.launches.size(); index++) {
      if (result.launches[index].shot.shot == verdict.shot) a = &result.launches[index - 1];
    }
    check(a && !a->shot.code_b && a->shot.pair == verdict.pair,
          "verdict of shot %u: the launch before it is not the A of pair %u", verdict.shot, verdict.pair);
    if (!a) continue;
    bool applied = verdict.word & mth::TRAILER_APPLIED;
    check(applied == a->record_apply, "pair %u: APPLIED %d, the A record has %d", verdict.pair, applied,
          a->record_apply);
    checked++;
  }
  return checked;
}

// APPLIED follows the record of the A, not the lock indicator: a record bit
// of 1 in the wide stage and of 0 after lock, B records that differ from
// their A, a B without its A whose record bit is 1, and a disabled pair
void case_apply(Case &test) {
  Beat beat;
  beat.offset_hz = 100e3;
  beat.laser_sigma = 0.023;
  Scenario scenario(test.seed, beat);
  mth::LaserShot shot = enabled_shot();

  // the wide stage at BANDWIDTH 2 runs from chip 16,384 to 18,432, the dwell to 24,576
  scenario.chip_count(AID_CHIPS + 500);
  pair_with(scenario, 1, shot, Apply::ONE, Apply::LOCK);
  scenario.chip_count(WIDE_AND_DWELL_B2 + 2 * LOCK_WINDOW);

  pair_with(scenario, 2, shot, Apply::ZERO, Apply::LOCK);
  pair_with(scenario, 3, shot, Apply::LOCK, Apply::LOCK);
  pair_with(scenario, 4, shot, Apply::ZERO, Apply::ONE);
  pair_with(scenario, 5, shot, Apply::ONE, Apply::ZERO);
  mth::LaserShot alone = shot;
  alone.code_b = true;
  alone.pair = 6;
  scenario.launch_at(scenario.last + 100, alone, Apply::ONE);
  scenario.chip0_at(scenario.last + CHIP_CLOCKS);
  scenario.chip_count(160);
  mth::LaserShot disabled = shot;
  disabled.enable = false;
  pair_with(scenario, 7, disabled, Apply::LOCK, Apply::LOCK);
  scenario.chip_count(100);

  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);

  // the lock indicator at the A launches goes against the record bits
  std::map<uint32_t, const LaunchSeen *> a_of;
  for (const LaunchSeen &launch : result.launches)
    if (!launch.shot.code_b) a_of[launch.shot.pair] = &launch;
  const uint32_t against[] = {1, 2, 4};
  for (uint32_t pair : against) {
    check(a_of.count(pair) && a_of[pair]->record_apply != a_of[pair]->locked,
          "pair %u: record bit and o_locked agree at the A launch", pair);
  }

  std::vector<uint32_t> pairs;
  for (const mth::LaserVerdict &verdict : result.verdicts) pairs.push_back(verdict.pair);
  std::vector<uint32_t> want = {1, 2, 3, 4, 5, 7};
  check(pairs == want, "verdicts of %zu pairs, expected pairs 1 to 5 and 7", pairs.size());
  const std::map<uint32_t, uint32_t> words = {
      {1, mth::TRAILER_ENABLED | mth::TRAILER_APPLIED | mth::TRAILER_DEGRADED | mth::TRAILER_LOCK_LOST},
      {2, mth::TRAILER_ENABLED | mth::TRAILER_DEGRADED},
      {3, mth::TRAILER_ENABLED | mth::TRAILER_APPLIED},
      {4, mth::TRAILER_ENABLED | mth::TRAILER_DEGRADED},
      {5, mth::TRAILER_ENABLED | mth::TRAILER_APPLIED},
      {7, 0}};
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    auto found = words.find(verdict.pair);
    if (found == words.end()) continue;
    uint32_t flags = verdict.word & 0xF;
    note("pair %u: word %08x", verdict.pair, verdict.word);
    check(flags == found->second && verdict.degraded == bool(flags & mth::TRAILER_DEGRADED),
          "pair %u: flags %x degraded %d, expected flags %x", verdict.pair, flags, verdict.degraded,
          found->second);
  }
  check(check_applied_from_records(result) == want.size(), "not every verdict traced to its A record");

  // angles of every chip of a shot, until the next chip 0
  for (const ShotAngles &angles : shot_angles(result)) {
    if (angles.pair == 0) continue;
    bool applied = angles.pair == 1 || angles.pair == 3 || angles.pair == 5;
    note("pair %u %c: %u of %u angles nonzero", angles.pair, angles.code_b ? 'B' : 'A', angles.nonzero,
         angles.chips);
    if (applied) {
      check(angles.chips > 150 && angles.nonzero > angles.chips / 2, "pair %u %c applied, %u of %u angles nonzero",
            angles.pair, angles.code_b ? 'B' : 'A', angles.nonzero, angles.chips);
    } else {
      check(angles.chips > 150 && angles.nonzero == 0, "pair %u %c not applied, %u of %u angles nonzero",
            angles.pair, angles.code_b ? 'B' : 'A', angles.nonzero, angles.chips);
    }
  }
}

// random record bits on random traffic through acquisition, lock and a
// restart, with the unit's assertion on the trailer's APPLIED active
void case_apply_random(Case &test) {
  Beat beat;
  beat.offset_hz = -60e3;
  beat.laser_sigma = 0.023;
  beat.drift = 1e-5;
  Scenario scenario(test.seed, beat);
  std::mt19937_64 &random = scenario.random();
  const Apply rules[] = {Apply::LOCK, Apply::ONE, Apply::ZERO};
  uint32_t pair = 0;
  auto traffic = [&](size_t until) {
    while (scenario.chips.size() < until) {
      mth::LaserShot shot = enabled_shot();
      shot.enable = random() % 5 != 0;
      shot.gain = random() % 3 == 0 ? unsigned(random() % 4096) : 1024;
      shot.bins = 8 + unsigned(random() % 120);
      shot.bin_offset = unsigned(random() % 20);
      shot.pair = pair++;
      Apply a = rules[random() % 3];
      Apply b = random() % 4 == 0 ? rules[random() % 3] : Apply::LOCK;
      if (random() % 8 == 0) {
        shot.code_b = true;
        scenario.launch_at(scenario.last + 30 + random() % 90, shot, b);
        scenario.chip0_at(scenario.last + CHIP_CLOCKS + random() % 8);
        scenario.chip_count(20 + unsigned(random() % 200));
        continue;
      }
      pair_with(scenario, shot.pair, shot, a, b, 20 + unsigned(random() % 200));
    }
  };

  scenario.chip_count(AID_CHIPS / 2);
  traffic(AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);
  traffic(scenario.chips.size() + 20000);

  // a dark aux lane restarts the tracker from the aid
  scenario.amplitude_scale = 0.01;
  scenario.chip_count(2 * LOCK_WINDOW);
  scenario.amplitude_scale = 1.0;
  traffic(scenario.chips.size() + AID_CHIPS + WIDE_AND_DWELL_B2 + 3 * LOCK_WINDOW);

  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  Result result = bench.run(scenario);

  unsigned kinds[2][2] = {};
  std::map<uint32_t, const LaunchSeen *> a_of;
  for (const LaunchSeen &launch : result.launches)
    if (!launch.shot.code_b) a_of[launch.shot.pair] = &launch;
  for (const mth::LaserVerdict &verdict : result.verdicts) {
    auto found = a_of.find(verdict.pair);
    if (found == a_of.end()) continue;
    kinds[bool(verdict.word & mth::TRAILER_APPLIED)][found->second->locked]++;
  }
  unsigned checked = check_applied_from_records(result);
  note("%u verdicts traced to their A records: applied while unlocked %u, not applied while locked %u, "
       "applied while locked %u, neither %u",
       checked, kinds[1][0], kinds[0][1], kinds[1][1], kinds[0][0]);
  check(checked == result.verdicts.size() && checked > 100, "%u of %zu verdicts traced", checked,
        result.verdicts.size());
  check(kinds[1][0] > 10 && kinds[0][1] > 10 && kinds[1][1] > 10 && kinds[0][0] > 10,
        "a combination of APPLIED and lock at the A launch seen fewer than 11 times");
  bool restarted = false;
  for (const StatusChange &change : result.changes) restarted = restarted || (change.chip > AID_CHIPS && change.status.stage == 0);
  check(restarted, "the dark aux lane did not restart the tracker");
}

// acquisition from reset at one BANDWIDTH and beat offset, at the aux
// assumptions of the interface: 60 dB per chip, a 5 kHz Lorentzian linewidth
// over tau_a of one chip, and a slowly drifting bias
void case_acquire(Case &test) {
  const unsigned bandwidth = test.bandwidth;
  const int s = 8 + int(bandwidth);
  // aid, wide stage and a dwell of three narrow time constants, chips 8 clocks apart
  const uint64_t bound = (uint64_t(1) << (s + 3)) + 16384;
  Beat beat;
  beat.offset_hz = test.offset_hz;
  beat.bias = 2.5;
  beat.drift = 1e-7;
  beat.laser_sigma = std::sqrt(2.0 * M_PI * 5e3 * CHIP_CLOCKS / RATE);
  Scenario scenario(test.seed, beat);
  scenario.chip_count(unsigned(bound + 2 * LOCK_WINDOW));

  std::clock_t start = std::clock();
  Bench bench(test.context, {bandwidth, 100});
  if (!bench.ports_fit()) std::exit(1);
  bench.keep_outputs = false;
  Result result = bench.run(scenario);
  double seconds = double(std::clock() - start) / CLOCKS_PER_SEC;

  std::string sequence;
  int64_t wide_at = -1;
  int64_t narrow_at = -1;
  int64_t locked_at = -1;
  for (const StatusChange &change : result.changes) {
    if (sequence.empty() || sequence.back() != char('0' + change.status.stage))
      sequence += char('0' + change.status.stage);
    if (change.status.stage == 1 && wide_at < 0) wide_at = int64_t(change.chip);
    if (change.status.stage == 2 && narrow_at < 0) narrow_at = int64_t(change.chip);
    if (change.status.locked && locked_at < 0) locked_at = int64_t(change.chip);
  }
  double freq = freq_hz(result.last_status.freq);
  note("BANDWIDTH %u (s = %d), offset %+.0f kHz: stages %s, wide at chip %lld, narrow at %lld, locked at "
       "%lld (bound %llu), %.1f Hz at the end, %llu chips in %.1f s of CPU",
       bandwidth, s, test.offset_hz / 1e3, sequence.c_str(), (long long)wide_at, (long long)narrow_at,
       (long long)locked_at, (unsigned long long)bound, freq, (unsigned long long)result.output_count,
       seconds);
  check(bandwidth >= 2 && bandwidth <= 14, "BANDWIDTH %u out of range", bandwidth);
  check(sequence == "012", "stage sequence %s, expected 012", sequence.c_str());
  check(locked_at >= 0 && uint64_t(locked_at) == bound, "locked at chip %lld, expected at chip %llu",
        (long long)locked_at, (unsigned long long)bound);
  check(result.last_status.locked, "unlocked at the end of the run");
  check(std::fabs(freq - test.offset_hz) < 1e3, "tracker frequency %.1f Hz for an offset of %.0f Hz", freq,
        test.offset_hz);
}

// The lock dwell after a change in the narrow stage: a wider and a narrower
// BANDWIDTH, ENABLE set and cleared, and a window above the lock limit. Each
// change that restarts the dwell drops o_locked with its own chip, and the
// lock returns at the first window end R chips or more later.
void case_dwell(Case &test) {
  Beat beat;
  beat.offset_hz = 60e3;
  beat.laser_sigma = 0.02;
  Scenario scenario(test.seed, beat);
  scenario.chip_count(AID_CHIPS + WIDE_AND_DWELL_B2 + 2 * LOCK_WINDOW);

  // bank changes, each with its chip index and whether it restarts the dwell
  struct Change {
    size_t chip;
    mth::LaserBank bank;
    bool restarts;
  };
  std::vector<Change> changes;
  auto change_at = [&](const mth::LaserBank &bank, bool restarts, unsigned chips_after) {
    scenario.bank_at(scenario.last + 3, bank);
    changes.push_back({scenario.chips.size(), bank, restarts});
    scenario.chip_count(chips_after);
  };
  change_at({3, 100, false}, true, 3 * (1u << 12) + 2 * LOCK_WINDOW + 300);
  change_at({3, 100, true}, true, 3 * (1u << 12) + 2 * LOCK_WINDOW + 500);
  change_at({3, 100, false}, false, 3000);
  change_at({3, 120, false}, false, 2000);
  change_at({2, 100, false}, true, 3 * (1u << 11) + 2 * LOCK_WINDOW + 700);
  // a change back within the dwell restarts it again
  change_at({3, 100, false}, true, 5000);
  change_at({2, 100, false}, true, 3 * (1u << 11) + 2 * LOCK_WINDOW);

  // a stretch of noisy chips whose mean residual lies between 1/16 and 1/8 turn
  scenario.beat().laser_sigma = 0.7;
  size_t noisy = scenario.chips.size();
  scenario.chip_count(2 * LOCK_WINDOW);
  scenario.beat().laser_sigma = 0.02;
  scenario.chip_count(3 * (1u << 11) + 3 * LOCK_WINDOW);

  Bench bench(test.context, {2, 100});
  if (!bench.ports_fit()) std::exit(1);
  bench.keep_outputs = false;
  Result result = bench.run(scenario);

  // o_locked of every chip from the ports, by chip index
  std::vector<std::pair<uint64_t, bool>> edges;
  for (const StatusChange &change : result.changes)
    if (edges.empty() || edges.back().second != change.status.locked)
      edges.push_back({change.chip, change.status.locked});
  auto locked_at = [&](size_t chip) {
    bool locked = false;
    for (const auto &edge : edges)
      if (edge.first <= chip) locked = edge.second;
    return locked;
  };
  auto next_rise = [&](size_t chip) -> int64_t {
    for (const auto &edge : edges)
      if (edge.first >= chip && edge.second) return int64_t(edge.first);
    return -1;
  };
  for (size_t index = 0; index < changes.size(); index++) {
    const Change &change = changes[index];
    size_t chip = change.chip;
    // a later change that restarts the dwell before it ends takes over
    size_t superseded = SIZE_MAX;
    for (size_t later = index + 1; later < changes.size(); later++)
      if (changes[later].restarts) {
        superseded = changes[later].chip;
        break;
      }
    bool before = locked_at(chip - 1), after = locked_at(chip);
    int s = 8 + int(change.bank.bandwidth);
    int64_t dwell = 3 * (int64_t(1) << (s + 1));
    int64_t rise = next_rise(chip);
    note("BANDWIDTH %u ENABLE %d AUX_MIN %u at chip %zu: locked %d before, %d with it, next rise at "
         "chip %lld (%lld after)",
         change.bank.bandwidth, change.bank.enable, change.bank.aux_min, chip, before, after,
         (long long)rise, (long long)(rise - int64_t(chip)));
    check(change.restarts ? !after : after == before, "chip %zu: locked %d with the change", chip,
          after);
    if (change.restarts && rise >= 0 && uint64_t(rise) > superseded)
      check(int64_t(superseded) - int64_t(chip) < dwell,
            "chip %zu: no lock within the dwell, next change at chip %zu", chip, superseded);
    else if (change.restarts && rise >= 0)
      check(rise - int64_t(chip) >= dwell && rise - int64_t(chip) < dwell + LOCK_WINDOW,
            "chip %zu: locked again %lld chips later, dwell %lld", chip,
            (long long)(rise - int64_t(chip)), (long long)dwell);
  }
  int64_t last_rise = -1, fall = -1;
  for (const auto &edge : edges) {
    if (edge.first >= noisy && !edge.second && fall < 0) fall = int64_t(edge.first);
    if (edge.second) last_rise = int64_t(edge.first);
  }
  note("noisy chips from chip %zu: lock fell at chip %lld, rose at %lld", noisy, (long long)fall,
       (long long)last_rise);
  // the noise covers one or two whole windows and a part of a third
  int64_t after_fall = last_rise - fall;
  check(fall >= 0 && last_rise > fall && after_fall % LOCK_WINDOW == 0 &&
            after_fall >= 3 * (1 << 11) && after_fall <= 3 * (1 << 11) + 2 * LOCK_WINDOW,
        "after a window above the limit the lock returns R chips after the last such window "
        "(%lld to %lld)",
        (long long)fall, (long long)last_rise);
  check(result.last_status.locked && result.last_status.stage == 2,
        "unlocked at the end of the run, stage %u", result.last_status.stage);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Case test{context.get(), plusarg_number(argc, argv, "seed", 1),
            unsigned(plusarg_number(argc, argv, "bandwidth", 8)),
            std::stod(plusarg_text(argc, argv, "offset", "100000"))};
  std::string name = plusarg_text(argc, argv, "test", "track");
  std::map<std::string, void (*)(Case &)> tests = {
      {"track", case_track},   {"aid", case_aid},       {"skip", case_skip},
      {"realign", case_realign}, {"verdict", case_verdict}, {"random", case_random},
      {"reset", case_reset},   {"apply", case_apply},   {"apply_random", case_apply_random},
      {"acquire", case_acquire}, {"dwell", case_dwell}};
  run_test(tests, name, test);
  if (context->gotError()) check(false, "assertion failed in the unit");
  if (sim_errors().count) {
    std::printf("FAIL: %llu errors\n", (unsigned long long)sim_errors().count);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
