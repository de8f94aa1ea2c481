#pragma once

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <vector>

#include "tables_s.h"

// what the host reads around one launch
struct LaunchLook {
  uint64_t launch = 0;
  uint32_t freq = 0;  // LOOP_FREQ in the last clocks before the launch
  bool freq_moving = false;
  uint32_t delay = 0;
  bool delay_moving = false;
  uint32_t status_before = 0;  // LASER_STATUS after the pair boundary
  uint32_t status_after = 0;   // LASER_STATUS just after the launch

  int32_t held_freq() const { return int32_t(sign_extend(freq, 24)); }

  // LOCKED in the launch clock, or -1 when it changed across the launch
  int locked() const {
    bool before = status_before & 1, after = status_after & 1;
    return before == after ? int(before) : -1;
  }
};

// Reads the loop and laser registers around the next launches of the grid,
// polling the ring in between. The pair boundary lies GRID_LAUNCH_DELAY
// clocks before a launch, so that must exceed 30 clocks.
inline void run_looking(Env &env, uint64_t launches, std::map<uint64_t, LaunchLook> &looks) {
  check(env.launch_delay > 30, "launch delay %" PRIu64 " too short to read after the boundary",
        env.launch_delay);
  uint64_t first = env.grid_point(0) + env.launch_delay;
  uint64_t k = looks.empty() ? 0 : looks.rbegin()->first + 1;
  if (looks.empty() && env.cycle + 320 > first)
    k = (env.cycle + 320 - first + env.grid_period - 1) / env.grid_period;
  for (uint64_t end = k + launches; k < end; k++) {
    LaunchLook look;
    look.launch = env.grid_point(k) + env.launch_delay;
    check(env.cycle + 300 <= look.launch, "launch %" PRIu64 " at %" PRIu64 " missed by the reads",
          k, look.launch);
    env.run_polling_until(look.launch - 300);
    uint32_t freq = env.read(MTH_LOOP_FREQ), delay = env.read(MTH_LOOP_DELAY);
    env.run_until(look.launch - 60);
    look.freq = env.read(MTH_LOOP_FREQ);
    look.delay = env.read(MTH_LOOP_DELAY) & 0xFFFF;
    look.freq_moving = freq != look.freq;
    look.delay_moving = (delay & 0xFFFF) != look.delay;
    env.run_until(look.launch - 20);
    look.status_before = env.read(REG_LASER_STATUS);
    check(env.cycle < look.launch, "reads ran into the launch at %" PRIu64, look.launch);
    env.run_until(look.launch + 4);
    look.status_after = env.read(REG_LASER_STATUS);
    looks[k] = look;
  }
}

// the same, launch by launch until LOCKED and SETTLED both read 1 after a
// launch; the clock of that read, or 0 at the limit
inline uint64_t run_looking_until_applicable(Env &env, uint64_t limit,
                                             std::map<uint64_t, LaunchLook> &looks) {
  uint64_t end = env.cycle + limit;
  while (env.cycle < end) {
    run_looking(env, 1, looks);
    uint32_t status = looks.rbegin()->second.status_after;
    if ((status & 1) && (status & LASER_STATUS_SETTLED)) return env.cycle;
  }
  return 0;
}

inline int64_t round_symmetric(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  int64_t half = int64_t(1) << (shift - 1);
  return value >= 0 ? (value + half) >> shift : -((-value + half) >> shift);
}

// The frequency average of corrected pairs, followed from LOOP_FREQ. The
// interval between two launches holds one burst at most, so a changed
// LOOP_FREQ is one update with the new value. An unchanged one may hide an
// update with an equal value, and both outcomes are kept.
class AverageTrack {
 public:
  struct State {
    int64_t average = 0;  // turns per chip * 2^39
    uint32_t count = 0;

    bool operator<(const State &other) const {
      return count != other.count ? count < other.count : average < other.average;
    }
    bool operator==(const State &other) const {
      return count == other.count && average == other.average;
    }
    int32_t held() const { return int32_t(round_symmetric(average, 15)); }
  };

  static constexpr size_t STATES_MAX = 512;

  // LOOP_FREQ read before two consecutive launches, and the shift of the
  // bank of the first one's burst
  void interval(uint32_t before, uint32_t after, unsigned shift) {
    int32_t freq = int32_t(sign_extend(after, 24));
    std::vector<State> next;
    for (const State &state : states_) {
      if (before == after) next.push_back(state);
      next.push_back(updated(state, freq, shift));
    }
    std::sort(next.begin(), next.end());
    next.erase(std::unique(next.begin(), next.end()), next.end());
    if (before == after) unchanged++;
    if (next.size() > STATES_MAX) {
      overflowed = true;
      next.resize(STATES_MAX);
    }
    states_ = next;
  }

  // a launch with its bank's shift restarts the count at 2^min(old, new)
  void launch(unsigned shift) {
    if (shift != launch_shift_) {
      for (State &state : states_)
        state.count = std::min(state.count, 1u << std::min(shift, launch_shift_));
      std::sort(states_.begin(), states_.end());
      states_.erase(std::unique(states_.begin(), states_.end()), states_.end());
    }
    launch_shift_ = shift;
  }

  // 1 or 0 when every state agrees, -1 otherwise; the shift must not be
  // above that of the latest launch
  int settled(unsigned shift) const {
    if (shift > launch_shift_) return 0;
    bool any = false, all = true;
    for (const State &state : states_) {
      bool done = state.count >= (1u << shift);
      any = any || done;
      all = all && done;
    }
    return all ? 1 : any ? -1 : 0;
  }

  // a pair held this average: keep the states that give it
  bool held_by_settled(int32_t held, unsigned shift) {
    std::vector<State> kept;
    for (const State &state : states_)
      if (state.count >= (1u << shift) && state.held() == held) kept.push_back(state);
    if (kept.empty()) return false;
    states_ = kept;
    return true;
  }

  // a pair was not applied while the tracker was locked: keep the unsettled
  void not_settled(unsigned shift) {
    std::vector<State> kept;
    for (const State &state : states_)
      if (state.count < (1u << shift)) kept.push_back(state);
    if (!kept.empty()) states_ = kept;
  }

  size_t states() const { return states_.size(); }
  uint32_t count_low() const { return states_.front().count; }
  uint32_t count_high() const { return states_.back().count; }

  unsigned unchanged = 0;
  bool overflowed = false;

 private:
  static State updated(State state, int32_t freq, unsigned shift) {
    state.count = std::min<uint32_t>(state.count + 1, 65535);
    unsigned log2 = 31 - unsigned(__builtin_clz(state.count));
    unsigned step = std::min(shift, log2);
    state.average += round_symmetric(int64_t(freq) * 32768 - state.average, step);
    return state;
  }

  std::vector<State> states_ = {State()};
  unsigned launch_shift_ = 0;
};

// Held frequency and APPLIED of every frame against the registers read
// around its launches. A pair is applied when its bank enables the
// correction and LOCKED and the settled average hold in its A launch clock,
// and then holds the average, otherwise the LOOP_FREQ of its A launch.
// SETTLED is checked against the update count before every launch.
struct HeldCheck {
  unsigned frames = 0;
  unsigned applied = 0;
  unsigned applied_undecided = 0;
  unsigned freq_wrong = 0;
  unsigned applied_wrong = 0;
  unsigned settled_read = 0;
  unsigned settled_undecided = 0;
  unsigned settled_wrong = 0;
  unsigned looks_moving = 0;
  uint64_t first_settled_launch = 0;  // 0 when never
  std::map<uint64_t, int> settled;  // by launch, -1 when undecided

  void report(const char *what) const {
    note("%s: %u frames, %u applied (%u undecided), held frequency wrong %u, APPLIED wrong %u; "
         "SETTLED read %u times, %u undecided, %u wrong; loop reads moving %u",
         what, frames, applied, applied_undecided, freq_wrong, applied_wrong, settled_read,
         settled_undecided, settled_wrong, looks_moving);
    check(freq_wrong == 0 && applied_wrong == 0 && settled_wrong == 0,
          "%s: held frequency wrong in %u frames, APPLIED in %u, SETTLED in %u reads", what,
          freq_wrong, applied_wrong, settled_wrong);
  }
};

inline HeldCheck check_held_values(const Env &env, const std::map<uint64_t, LaunchLook> &looks,
                                   std::function<const Snapshot *(uint32_t pair)> bank_of) {
  HeldCheck result;
  AverageTrack track;
  mth::LaserChange change;
  std::map<uint32_t, const Frame *> frames;
  for (const Frame &frame : env.frames) frames[frame.pair] = &frame;
  const LaunchLook *previous = nullptr;
  unsigned previous_shift = LASER_AVERAGE_RESET;
  for (const auto &entry : looks) {
    uint64_t k = entry.first;
    const LaunchLook &look = entry.second;
    const Snapshot *snapshot = bank_of(uint32_t(k / 2));
    unsigned shift = snapshot ? snapshot->average : LASER_AVERAGE_RESET;
    if (previous) track.interval(previous->freq, look.freq, previous_shift);
    else check(look.freq == 0, "LOOP_FREQ 0x%08x before the first launch", look.freq);
    result.looks_moving += look.freq_moving;
    previous = &look;
    previous_shift = shift;

    int settled = track.settled(shift);
    result.settled[k] = settled;
    result.settled_read++;
    if (settled < 0) {
      result.settled_undecided++;
    } else if (settled != int(look.status_before >> 3 & 1)) {
      if (result.settled_wrong++ < 4)
        note("launch %" PRIu64 ": LASER_STATUS 0x%08x, %u to %u updates, SHIFT %u", k,
             look.status_before, track.count_low(), track.count_high(), shift);
    }
    if (settled == 1 && !result.first_settled_launch) result.first_settled_launch = look.launch;

    bool enabled = snapshot && LaserField::from(snapshot->laser).enable;
    unsigned bandwidth = snapshot ? LaserField::from(snapshot->laser).bandwidth : 0;
    bool changed = change.launch(bandwidth, enabled);
    track.launch(shift);
    if (k % 2) continue;
    auto found = frames.find(uint32_t(k / 2));
    if (found == frames.end()) continue;
    const Frame &frame = *found->second;
    result.frames++;
    bool applied = frame.trailer & aux::APPLIED;
    int expected = !enabled || changed ? 0 : look.locked() == 0 ? 0 : settled == 0 ? 0
                   : look.locked() == 1 && settled == 1 ? 1 : -1;
    if (expected < 0) {
      result.applied_undecided++;
    } else if (expected != int(applied)) {
      if (result.applied_wrong++ < 4)
        note("pair %u: trailer 0x%08x, enabled %d, LASER_STATUS 0x%08x and 0x%08x, settled %d",
             frame.pair, frame.trailer, enabled, look.status_before, look.status_after, settled);
    }
    if (applied) {
      result.applied++;
      bool held = track.held_by_settled(frame.freq, shift);
      if (!held && result.freq_wrong++ < 4)
        note("pair %u: applied with frequency %d, not an average of %u to %u updates", frame.pair,
             frame.freq, track.count_low(), track.count_high());
    } else {
      if (enabled && !changed && look.locked() == 1) track.not_settled(shift);
      if (frame.freq != look.held_freq()) {
        if (result.freq_wrong++ < 4)
          note("pair %u: not applied, frequency %d, LOOP_FREQ %d before its A%s", frame.pair,
               frame.freq, look.held_freq(), look.freq_moving ? " (moving)" : "");
      }
    }
  }
  check(!track.overflowed, "the update counts that LOOP_FREQ allows outgrew %zu states",
        AverageTrack::STATES_MAX);
  note("frequency average followed over %zu launches: %u intervals without a change, %zu "
       "states left",
       looks.size(), track.unchanged, track.states());
  return result;
}
