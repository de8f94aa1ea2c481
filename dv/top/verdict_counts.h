#pragma once

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "mth_model.h"
#include "mth_model_timing.h"
#include "top_env.h"

// code start at the reference tap of every launch, samples, by launch clock
using StartLog = std::map<uint64_t, int64_t>;

inline void log_starts(TopEnv &env, StartLog &log) {
  env.optics.on_launch = [&env, &log](uint64_t, ShotOptics &) {
    log[env.cycle] = std::llround(env.optics.delay_at(env.cycle));
  };
}

// COUNT registers, kept pairs and discarded pairs that the loop rules and
// the pairing rules give for the launches of the current origin
struct PairCounts {
  std::vector<uint32_t> counts = std::vector<uint32_t>(EV_COUNT, 0);
  std::set<uint32_t> kept;
  std::map<uint32_t, int> discarded;
  std::map<int64_t, mth::TimingVerdict> verdicts;  // by grid index
  unsigned launches = 0;
  unsigned missing = 0;
  unsigned moved = 0;     // locked bursts found off their predicted chip within the tolerance
  unsigned off_chip = 0;  // starts the loop rules do not cover
  unsigned marginal = 0;  // bursts whose checks lie too close to a threshold to predict
};

// nominal magnitude of an on-time dump of the reference lane, which gives
// a chip of 3 A for a tone of amplitude A
inline double reference_chip_level(const TopEnv &env) {
  return 3.0 * env.optics.config.reference_amplitude;
}

inline PairCounts expected_counts(const TopEnv &env, const Bank &bank, const StartLog &starts) {
  mth::TimingBank timing;
  timing.mod_delay = bank.mod_delay;
  timing.code_log2 = bank.code;
  timing.search = bank.search;
  timing.burst_energy = bank.burst_energy;
  timing.burst_peak = bank.burst_peak;
  mth::TimingRules rules(reference_chip_level(env));
  mth::PairTracker tracker;
  PairCounts result;
  uint32_t shot = 0;
  for (const Launch &launch : env.launches) {
    if (launch.cycle < env.release_cycle || launch.cycle < env.origin) continue;
    int64_t k = env.grid_index(launch.cycle);
    auto start = starts.find(launch.cycle);
    check(k >= 0 && start != starts.end(), "launch at %" PRIu64 " off the grid or without a start",
          launch.cycle);
    if (k < 0 || start == starts.end()) continue;
    mth::TimingVerdict verdict = rules.launch(timing, k & 1, uint32_t(k / 2), start->second);
    result.launches++;
    result.verdicts[k] = verdict;
    result.missing += verdict.missing;
    result.moved += verdict.moved;
    result.off_chip += !verdict.whole_chips;
    result.marginal += verdict.marginal;

    mth::LaunchInfo info;
    info.shot = shot++;
    info.pair = uint32_t(k / 2);
    info.code_b = k & 1;
    info.unlocked = !info.code_b && !verdict.locked_at_launch;
    info.missing = verdict.missing;
    info.jump = verdict.jump;
    mth::PairTracker::Outcome outcome = tracker.launch(info);
    for (int event : outcome.events) {
      result.counts[event]++;
      result.discarded[outcome.pair] = event;
    }
    if (outcome.complete) {
      result.counts[EV_FRAME]++;
      result.kept.insert(outcome.pair);
    }
  }
  return result;
}

// every counter against the model, and every kept pair published; starts
// outside the search window only where the case places them
inline unsigned compare_counts(TopEnv &env, const PairCounts &expected,
                               const std::set<uint32_t> &published, const char *run,
                               bool outside = false) {
  std::vector<uint32_t> seen = env.counts();
  unsigned wrong = 0;
  std::string line;
  for (int event = 0; event < EV_COUNT; event++) {
    line += " " + std::to_string(event) + ":" + std::to_string(seen[event]);
    if (seen[event] == expected.counts[event]) continue;
    wrong++;
    check(false, "%s: COUNT[%d] = %u, model %u", run, event, seen[event], expected.counts[event]);
  }
  std::string discarded;
  for (const auto &entry : expected.discarded)
    discarded += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  note("%s: counters%s, model discards (pair:event)%s", run, line.c_str(),
       discarded.empty() ? " none" : discarded.c_str());
  check(published == expected.kept, "%s: %zu pairs published, the model keeps %zu", run,
        published.size(), expected.kept.size());
  check((outside || expected.missing == 0) && expected.off_chip == 0 && expected.marginal == 0,
        "%s: %u starts outside the search window, %u off whole chips, %u bursts near a "
        "threshold", run, expected.missing, expected.off_chip, expected.marginal);
  return wrong;
}

// Every published frame must carry A and B launch phases of their own codes.
// With no IF offset and no laser noise B minus A is 0 up to the noise of the
// reference tap at 40 dB. The launch-phase target of the mth_carrier page is
// 10 mrad rms per burst, 14 mrad rms for B minus A, and 0.01 turn (63 mrad)
// lies above four times that, while a code grid off by a chip gives errors
// of a tenth of a turn and more.
constexpr double GRID_PHASE_BOUND = 0.01;

// modulator delay from the A launch of a pair on
struct DelayStep {
  uint32_t pair;
  double delay;
};

// B minus A launch phase of every frame against 0; the largest, in turns
inline double check_pair_phases(const std::vector<Frame> &frames, const char *run) {
  double worst = 0.0;
  for (const Frame &frame : frames) {
    double turns = double(int16_t(uint16_t(frame.phase_b - frame.phase_a))) / 65536.0;
    worst = std::max(worst, std::fabs(turns));
    check(std::fabs(turns) <= GRID_PHASE_BOUND,
          "%s: pair %u B minus A launch phase %.4f turn, bound %.2f", run, frame.pair, turns,
          GRID_PHASE_BOUND);
  }
  return worst;
}

// TIMING_LOCKED read before the A launch of every pair against the loop rules
inline void check_lock_states(const PairCounts &expected, const std::map<uint32_t, bool> &seen,
                              const char *run) {
  std::string line;
  for (const auto &entry : seen) {
    auto verdict = expected.verdicts.find(2 * int64_t(entry.first));
    if (verdict == expected.verdicts.end()) continue;
    line += entry.second ? "L" : "u";
    check(entry.second == verdict->second.locked_at_launch,
          "%s: pair %u launched with timing locked %d, model %d", run, entry.first, entry.second,
          verdict->second.locked_at_launch);
  }
  note("%s: lock state at the A launches %s", run, line.c_str());
}
