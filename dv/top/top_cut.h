#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdlib>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "golay.h"
#include "mth_model.h"
#include "top_env.h"

// part of a code in which the first launch of a new origin is placed,
// in clocks after the launch of the code it cuts
struct CutSpot {
  const char *name;
  bool code_b;
  uint32_t earliest;
  uint32_t latest;
};

// grid registers, taken at an origin
struct GridSetting {
  uint32_t period = 0;
  uint32_t offset = 0;
  uint32_t delay = 0;
};

// one resync: the grid point of the launch it cuts, and the clocks from that
// launch to the PPS edge and to the first launch of the new origin
struct CutStep {
  CutSpot spot{};
  uint64_t point = 0;
  uint32_t lead = 0;
  uint32_t into = 0;
};

// The origins are one second apart, so a grid whose last launch before the
// next PPS edge is of the wanted kind and lies just ahead of that edge is
// searched for, period by period. The grid of each origin then puts its
// first launch at the wanted place in that code.
class CutPlan {
 public:
  static constexpr uint32_t LEAD_MIN = 12;  // room for the resync write
  static constexpr uint32_t PERIOD_SPAN = 450;

  CutPlan(uint64_t clocks_per_second, uint32_t period_min, const GridSetting &first,
          const std::vector<CutSpot> &spots)
      : second_(clocks_per_second),
        period_min_(period_min),
        period_last_(std::max(period_min, first.period)),
        spots_(spots) {
    grids.push_back(first);
    steps.resize(spots.size());
    found = place(0, first.offset + first.delay);
  }

  std::vector<GridSetting> grids;  // one per origin, the first from bring-up
  std::vector<CutStep> steps;      // steps[j] starts origin j + 1
  bool found = false;

 private:
  bool place(size_t index, uint32_t start) {
    if (index == spots_.size()) {
      grids[index].period = period_last_;
      return true;
    }
    const CutSpot &spot = spots_[index];
    for (uint32_t period = period_min_; period < period_min_ + PERIOD_SPAN; period++) {
      uint64_t last = (second_ - start - LEAD_MIN) / period;
      for (uint64_t point = last; point + 2 >= last && point > 0; point--) {
        if ((point & 1) != spot.code_b) continue;
        int64_t lead = int64_t(second_) - int64_t(start) - int64_t(point * period);
        if (lead < LEAD_MIN || lead + MTH_LAUNCH_DELAY_MIN > spot.latest) continue;
        uint32_t middle = (spot.earliest + spot.latest) / 2;
        uint32_t into = std::max<uint32_t>(middle, uint32_t(lead) + MTH_LAUNCH_DELAY_MIN);
        if (into > spot.latest) continue;
        grids[index].period = period;
        uint32_t ahead = into - uint32_t(lead);
        GridSetting next;
        next.delay = std::min<uint32_t>(ahead, 40);
        next.offset = ahead - next.delay;
        if (grids.size() == index + 1) grids.push_back(next);
        grids[index + 1] = next;
        steps[index] = {spot, point, uint32_t(lead), into};
        if (place(index + 1, ahead)) return true;
      }
    }
    return false;
  }

  uint64_t second_;
  uint32_t period_min_;
  uint32_t period_last_;
  std::vector<CutSpot> spots_;
};

// Resyncs that cut codes, with the launches as the model of the pairing
// rules takes them. A restarted code leaves o_ao_gate high, so the monitor
// records one long launch, which is checked chip by chip and split in two.
template <class E>
class CutRun {
 public:
  // the frames of an origin against the model, before the next origin; every
  // pair of the set gives one, and so may the pairs below the first one
  using SegmentDone = std::function<void(const std::set<uint32_t> &pairs, uint32_t first)>;

  CutRun(E &env, const CutPlan &plan, uint32_t code_log2)
      : env(env), plan(plan), code_clocks(8ull << code_log2) {
    golay_pair(int(code_log2), code_a_, code_b_);
  }

  // counters and shots from here on, between a B and the next A
  void mark_base() {
    int64_t point = int64_t((env.cycle - env.origin - env.grid_offset) / env.grid_period) + 1;
    if (point % 2) point++;
    base_pair = uint32_t(point / 2);
    env.run_polling_until(env.grid_point(uint64_t(point)) + env.launch_delay - 400);
    for (int event = 0; event < EVENTS; event++) base.push_back(env.count(event));
    base_cycle = env.cycle;
    note("counters at the base%s", counts_text(base).c_str());
  }

  void cut(size_t index, const SegmentDone &segment_done) {
    const CutStep &step = plan.steps[index];
    const GridSetting &grid = plan.grids[index + 1];
    uint64_t launch = env.grid_point(step.point) + env.launch_delay;
    uint64_t edge = launch + step.lead;
    uint64_t first = launch + step.into;
    check(edge == env.origin + env.clocks_per_second(), "cut %zu: PPS edge at %" PRIu64
          ", the origin was %" PRIu64, index, edge, env.origin);

    // grid of the next origin, timing locked
    env.run_polling_until(launch - 2000);
    env.write_ok(MTH_GRID_PERIOD, grid.period);
    env.write_ok(MTH_GRID_OFFSET, grid.offset);
    env.write_ok(MTH_GRID_LAUNCH_DELAY, grid.delay);
    check(env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED, "cut %zu: timing unlocked before it",
          index);

    // resync once the code to cut has started
    env.run_polling_until(launch - 100);
    env.run_until(launch + 1);
    check(!env.launches.empty() && env.launches.back().cycle == launch,
          "cut %zu: no launch at %" PRIu64, index, launch);
    uint64_t asked = env.cycle;
    env.write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE | MTH_CONTROL_RESYNC);
    check(env.cycle + 2 < edge, "cut %zu: resync written at %" PRIu64 ", PPS edge at %" PRIu64,
          index, env.cycle, edge);
    note("cut %zu (%s): %c launched at %" PRIu64 ", resync from %" PRIu64 " to %" PRIu64
         ", PPS edge at +%u, new launch at +%u, grid %u/%u/%u",
         index, step.spot.name, step.spot.code_b ? 'B' : 'A', launch, asked, env.cycle, step.lead,
         step.into, grid.period, grid.offset, grid.delay);
    env.run_polling_until(first + grid.period - 100);

    split(index, launch, first, step.spot.code_b);
    close_segment(edge, segment_done);
    env.origin = edge;
    env.grid_period = grid.period;
    env.grid_offset = grid.offset;
    env.launch_delay = grid.delay;
    env.first_frame_of_origin = env.frames.size();
    check(env.grid_index(first) == 0, "cut %zu: first launch off the new grid", index);
    note("after cut %zu: COUNT[9] %u, model %" PRIu64, index, env.count(EV_A_WITHOUT_B),
         base[EV_A_WITHOUT_B] + tracker.counts()[EV_A_WITHOUT_B]);
  }

  // stop, drain, and every counter against the base and the model
  void finish(uint64_t drain, const SegmentDone &segment_done) {
    env.write_ok(MTH_CONTROL, 0);
    env.run_polling(drain);
    close_segment(UINT64_MAX, segment_done);
    tracker.flush();

    std::vector<uint32_t> end;
    for (int event = 0; event < EVENTS; event++) end.push_back(env.count(event));
    std::vector<uint64_t> expected(base.begin(), base.end());
    for (int event = EV_MISSING; event <= EV_A_WITHOUT_B; event++)
      expected[event] += tracker.counts()[event];
    expected[EV_FRAME] = untracked_frames + complete;
    note("end counters%s", counts_text(end).c_str());
    unsigned wrong = 0;
    for (int event = 0; event < EVENTS; event++) {
      if (end[event] == expected[event]) continue;
      note("COUNT[%d] %u, model %" PRIu64, event, end[event], expected[event]);
      wrong++;
    }
    note("shots since the base %u, cut %zu, complete pairs %" PRIu64 ", frames before them %zu",
         shots, cut_launches.size(), complete, untracked_frames);
    check(wrong == 0, "%u counters differ from the model", wrong);
    check(env.frames.size() == end[EV_FRAME], "host read %zu frames, COUNT[0] %u",
          env.frames.size(), end[EV_FRAME]);
  }

  E &env;
  const CutPlan &plan;
  uint64_t code_clocks;
  std::vector<uint32_t> base;
  uint64_t base_cycle = 0;
  uint32_t base_pair = 0;
  size_t untracked_frames = 0;
  bool first_segment = true;
  std::set<uint64_t> cut_launches;
  mth::PairTracker tracker;
  unsigned shots = 0;
  uint64_t complete = 0;

 private:
  static std::string counts_text(const std::vector<uint32_t> &values) {
    std::string line;
    for (size_t event = 0; event < values.size(); event++)
      line += " " + std::to_string(event) + ":" + std::to_string(values[event]);
    return line;
  }

  int code_chip(bool code_b, uint64_t clock) const {
    return (code_b ? code_b_ : code_a_)[clock / 8] < 0 ? 1 : 0;
  }

  // the cut code up to the new launch, then a whole A from chip 0
  void split(size_t index, uint64_t launch, uint64_t first, bool code_b) {
    auto found = std::find_if(env.launches.begin(), env.launches.end(),
                              [launch](const Launch &seen) { return seen.cycle == launch; });
    check(found != env.launches.end(), "cut %zu: launch at %" PRIu64 " not recorded", index,
          launch);
    if (found == env.launches.end()) return;
    uint64_t into = first - launch;
    check(found->finished && found->clocks == into + code_clocks,
          "cut %zu: gate high %" PRIu64 " clocks from %" PRIu64 ", expected %" PRIu64, index,
          found->clocks, launch, into + code_clocks);
    unsigned wrong = 0;
    for (uint64_t clock = 0; clock < found->bits.size() && clock < into + code_clocks; clock++) {
      int expected = clock < into ? code_chip(code_b, clock) : code_chip(false, clock - into);
      wrong += found->bits[clock] != expected;
    }
    check(wrong == 0, "cut %zu: %u clocks with a wrong code bit across the restart", index, wrong);
    if (found->clocks < into) return;

    Launch restarted;
    restarted.cycle = first;
    restarted.clocks = found->clocks - into;
    restarted.bits.assign(found->bits.begin() + into, found->bits.end());
    restarted.finished = found->finished;
    found->clocks = into;
    found->bits.resize(into);
    found->finished = true;
    env.launches.insert(found + 1, restarted);
    cut_launches.insert(launch);
  }

  // the shots of the current origin in launch order through the model, and
  // the pairs that must give a frame
  void close_segment(uint64_t until, const SegmentDone &segment_done) {
    std::set<uint32_t> pairs;
    for (const Launch &launch : env.launches) {
      if (launch.cycle < std::max(env.origin, base_cycle) || launch.cycle >= until) continue;
      int64_t point = env.grid_index(launch.cycle);
      check(point >= 0, "launch at %" PRIu64 " off the grid", launch.cycle);
      if (point < 0) continue;
      mth::LaunchInfo info;
      info.shot = shots++;
      info.pair = uint32_t(point / 2);
      info.code_b = point & 1;
      info.cut = cut_launches.count(launch.cycle) != 0;
      mth::PairTracker::Outcome outcome = tracker.launch(info);
      if (outcome.complete) pairs.insert(outcome.pair);
    }
    complete += pairs.size();
    uint32_t first = 0;
    if (first_segment) {
      first = base_pair;
      for (const Frame &frame : env.frames) untracked_frames += frame.pair < base_pair;
    }
    first_segment = false;
    segment_done(pairs, first);
  }

  std::vector<int> code_a_, code_b_;
};
