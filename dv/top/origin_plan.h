#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "golay.h"
#include "mth_model.h"
#include "top_env.h"

// grid registers, taken at an origin
struct GridSetting {
  uint32_t period = 0;
  uint32_t offset = 0;
  uint32_t delay = 0;
};

// one origin of the launch model: its PPS edge, the grid copied there, the
// code and launch spacing of the active bank, and the clock in which the
// write that stopped it completed
struct OriginGrid {
  uint64_t edge = 0;
  GridSetting grid;
  uint32_t code_log2 = 6;
  uint32_t spacing = 0;
  uint64_t stop = UINT64_MAX;
};

// a launch that fires
struct ModelLaunch {
  uint64_t clock = 0;
  size_t origin = 0;
  uint64_t point = 0;
  bool first = false;

  bool code_b() const { return point & 1; }
  uint32_t pair() const { return uint32_t(point / 2); }
};

struct LaunchModel {
  std::vector<ModelLaunch> launches;
  std::vector<uint64_t> skipped;    // launch clocks of the points counted under event 3
  std::vector<uint64_t> cancelled;  // launch clocks after the stop of their origin
  unsigned unclear = 0;             // cancelled points that were also too close
};

// Every point of every origin whose grid point lies up to clock until. A
// point is skipped when its launch would fire fewer than the spacing after
// the previous launch that fired, of its own origin or an earlier one. No
// launch fires after the stop of its origin, and a launch cancelled that way
// is not a previous launch. The delay must stay below the period.
inline LaunchModel model_launches(const std::vector<OriginGrid> &origins, uint64_t until) {
  LaunchModel model;
  bool fired = false;
  uint64_t previous = 0;
  for (size_t index = 0; index < origins.size(); index++) {
    const OriginGrid &origin = origins[index];
    bool first = true;
    for (uint64_t point = 0;; point++) {
      uint64_t grid_point = origin.edge + origin.grid.offset + point * origin.grid.period;
      uint64_t launch = grid_point + origin.grid.delay;
      if (grid_point > std::min(origin.stop, until)) break;
      bool close = fired && launch - previous < origin.spacing;
      if (launch > origin.stop) {
        model.cancelled.push_back(launch);
        model.unclear += close;
        continue;
      }
      if (close) {
        model.skipped.push_back(launch);
        continue;
      }
      model.launches.push_back({launch, index, point, first});
      first = false;
      fired = true;
      previous = launch;
    }
  }
  return model;
}

// the origin and grid point of a clock, for the log
inline std::string point_text(const std::vector<OriginGrid> &origins, uint64_t clock) {
  for (size_t index = origins.size(); index-- > 0;) {
    const OriginGrid &origin = origins[index];
    uint64_t start = origin.edge + origin.grid.offset + origin.grid.delay;
    if (clock < origin.edge) continue;
    if (clock < start) return "origin " + std::to_string(index) + " before its point 0";
    uint64_t point = (clock - start) / origin.grid.period;
    uint64_t after = (clock - start) % origin.grid.period;
    return "origin " + std::to_string(index) + " point " + std::to_string(point) +
           (after ? " + " + std::to_string(after) : "");
  }
  return "before the first origin";
}

// Launches seen on o_ao_gate and o_code_bit from clock from up to clock until
// against the model: the same launch clocks, each holding the gate for the
// whole code of its point and the code bits of that code, clock by clock.
// Between launches the monitor of the environment holds both outputs at 0.
inline unsigned compare_launches(const std::vector<Launch> &seen, const LaunchModel &model,
                                 const std::vector<OriginGrid> &origins, uint64_t from,
                                 uint64_t until, unsigned *compared) {
  auto in_range = [from, until](uint64_t clock) { return clock >= from && clock < until; };
  std::vector<const Launch *> observed;
  for (const Launch &launch : seen)
    if (in_range(launch.cycle)) observed.push_back(&launch);
  std::vector<const ModelLaunch *> expected;
  for (const ModelLaunch &launch : model.launches)
    if (in_range(launch.clock)) expected.push_back(&launch);

  unsigned wrong = 0;
  size_t next_seen = 0, next_expected = 0;
  while (next_seen < observed.size() || next_expected < expected.size()) {
    const Launch *launch = next_seen < observed.size() ? observed[next_seen] : nullptr;
    const ModelLaunch *planned = next_expected < expected.size() ? expected[next_expected] : nullptr;
    if (launch && (!planned || launch->cycle < planned->clock)) {
      check(false, "launch at %" PRIu64 " (%s), the model fires none there", launch->cycle,
            point_text(origins, launch->cycle).c_str());
      wrong++;
      next_seen++;
      continue;
    }
    if (!launch || planned->clock < launch->cycle) {
      check(false, "no launch at %" PRIu64 " (origin %zu point %" PRIu64 ")", planned->clock,
            planned->origin, planned->point);
      wrong++;
      next_expected++;
      continue;
    }
    const OriginGrid &origin = origins[planned->origin];
    std::vector<int> code_a, code_b;
    golay_pair(int(origin.code_log2), code_a, code_b);
    const std::vector<int> &code = planned->code_b() ? code_b : code_a;
    uint64_t clocks = 8ull << origin.code_log2;
    unsigned bad = 0;
    for (uint64_t clock = 0; clock < launch->bits.size() && clock < clocks; clock++)
      bad += launch->bits[clock] != (code[clock / 8] < 0 ? 1 : 0);
    bool whole = launch->finished && launch->clocks == clocks;
    check(whole && bad == 0,
          "launch at %" PRIu64 " (origin %zu point %" PRIu64 "): gate high %" PRIu64
          " clocks of %" PRIu64 ", %u clocks with a wrong code bit",
          launch->cycle, planned->origin, planned->point, launch->clocks, clocks, bad);
    wrong += !(whole && bad == 0);
    (*compared)++;
    next_seen++;
    next_expected++;
  }
  return wrong;
}

enum class Stop { RESYNC, ENABLE };

// A new origin, placed against a launch of the current origin (the anchor),
// or against the launch clock of point 0 of the origin before when chained.
// The stop write starts, the PPS edge comes and point 0 of the new origin
// launches at the given clocks after the anchor. ENABLE, once cleared, is set
// again when the frame of the anchor's pair has been read and the DMA is idle.
struct OriginStep {
  const char *name = "";
  bool anchor_b = false;
  bool chained = false;
  uint64_t settle = 8;  // least grid point of the anchor in its origin
  Stop stop = Stop::RESYNC;
  uint64_t stop_at = 1;
  uint64_t edge_at = 0;
  uint64_t first_at = 0;
  uint32_t delay = 40;  // GRID_LAUNCH_DELAY of the new origin
};

// a pair whose A and B fired one after the other in one origin
struct LaunchedPair {
  uint32_t pair = 0;
  uint64_t a_clock = 0;
  uint64_t b_clock = 0;
};

// control values of a pair from its frame header and the launch clocks of
// the model
inline mth::PairControl model_pair_control(const Frame &header, const LaunchedPair &pair,
                                           uint64_t release_cycle) {
  return header_pair_control(header, pair.a_clock - release_cycle, pair.b_clock - release_cycle);
}

// Origins taken by resyncs and by ENABLE cleared and set again, each at a PPS
// edge of its own, with the launches of every origin against the launch
// model and the launches after a base through the pairing rules of the model.
// Origins follow one another by less than half a second, so the regular PPS
// pulses after the first origin are left out and every edge is an origin.
template <class E>
class OriginRun {
 public:
  // The frames of finished origins: expected holds the complete pairs, and
  // known the launch clocks of every pair of those origins. Pairs below
  // first, ahead of the base, may give frames too.
  using SegmentDone = std::function<void(const std::vector<LaunchedPair> &expected,
                                         const std::map<uint32_t, LaunchedPair> &known,
                                         uint32_t first)>;

  OriginRun(E &env, uint32_t code_log2, uint32_t spacing, const SegmentDone &segment_done)
      : env(env), segment_done_(segment_done) {
    OriginGrid origin;
    origin.edge = env.origin;
    origin.grid = {uint32_t(env.grid_period), uint32_t(env.grid_offset),
                   uint32_t(env.launch_delay)};
    origin.code_log2 = code_log2;
    origin.spacing = spacing;
    origins.push_back(origin);
    uint64_t next = env.sources.next_pps_index(env.cycle + 1);
    for (uint64_t index = next; index < next + 8; index++) env.sources.pps_missing.insert(index);
    checked_from_ = origin.edge;
  }

  // counters from here on, between a B and the next A
  void mark_base() {
    LaunchModel model = model_launches(origins, horizon());
    const ModelLaunch *next_a = nullptr;
    for (const ModelLaunch &launch : model.launches)
      if (!launch.code_b() && launch.clock > env.cycle + 1000) {
        next_a = &launch;
        break;
      }
    check(next_a != nullptr, "no A to put the base ahead of");
    if (!next_a) return;
    base_pair = next_a->pair();
    env.run_polling_until(next_a->clock - 400);
    for (int event = 0; event < EVENTS; event++) base.push_back(env.count(event));
    base_cycle = env.cycle;
    note("counters at the base%s", counts_text(base).c_str());
  }

  void step(const OriginStep &step) {
    if (!step.chained) take_newest();
    if (env.cycle <= last_edge_) env.run_until(last_edge_ + 1);

    // anchor and the grid of the new origin
    const OriginGrid &current = origins.back();
    uint64_t anchor = last_first_;
    if (!step.chained) {
      LaunchModel model = model_launches(origins, horizon());
      anchor = 0;
      for (const ModelLaunch &launch : model.launches)
        if (launch.origin + 1 == origins.size() && launch.point >= step.settle &&
            launch.code_b() == step.anchor_b && launch.clock > env.cycle + 600) {
          anchor = launch.clock;
          break;
        }
      check(anchor != 0, "%s: no anchor launch", step.name);
      if (!anchor) return;
    }
    OriginGrid next = current;
    next.edge = anchor + step.edge_at;
    next.stop = UINT64_MAX;
    next.grid.delay = step.delay;
    uint64_t first = anchor + step.first_at;
    check(first >= next.edge + step.delay && step.delay < next.grid.period &&
              step.delay >= MTH_LAUNCH_DELAY_MIN,
          "%s: point 0 at %" PRIu64 " cannot follow the edge at %" PRIu64 " with a delay of %u",
          step.name, first, next.edge, step.delay);
    next.grid.offset = uint32_t(first - next.edge - step.delay);
    uint64_t stop_start = anchor + step.stop_at;
    check(stop_start > env.cycle + 20 && next.edge > stop_start,
          "%s: stop at %" PRIu64 " and edge at %" PRIu64 " from clock %" PRIu64, step.name,
          stop_start, next.edge, env.cycle);
    check(env.sources.pps_scheduled.empty() ||
              next.edge > env.sources.pps_scheduled.back() + env.sources.pps_width + 1,
          "%s: PPS pulses overlap", step.name);
    env.sources.pps_scheduled.push_back(next.edge);

    // grid of the next origin, taken at its edge
    env.write_ok(MTH_GRID_PERIOD, next.grid.period);
    env.write_ok(MTH_GRID_OFFSET, next.grid.offset);
    env.write_ok(MTH_GRID_LAUNCH_DELAY, next.grid.delay);
    check(env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED, "%s: timing unlocked", step.name);

    env.run_polling_until(stop_start);
    check(env.cycle == stop_start, "%s: stop write at %" PRIu64 ", planned at %" PRIu64,
          step.name, env.cycle, stop_start);
    uint64_t stop_end = stop_start;
    if (step.stop == Stop::RESYNC) {
      env.write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE | MTH_CONTROL_RESYNC);
      stop_end = env.cycle;
    } else {
      env.write_ok(MTH_CONTROL, 0);
      stop_end = env.cycle;
      enable_again(step, anchor, next.edge);
    }
    check(stop_end + 4 <= next.edge, "%s: stop write ended at %" PRIu64 ", PPS edge at %" PRIu64,
          step.name, stop_end, next.edge);
    check_stop_clear(step, stop_start, stop_end);
    origins.back().stop = stop_end;
    origins.push_back(next);
    note("%s: %c at %" PRIu64 ", stop from %" PRIu64 " to %" PRIu64 ", PPS edge at +%" PRIu64
         ", point 0 at +%" PRIu64 ", grid %u/%u/%u",
         step.name, step.chained ? '0' : (step.anchor_b ? 'B' : 'A'), anchor, stop_start,
         stop_end, step.edge_at, step.first_at, next.grid.period, next.grid.offset,
         next.grid.delay);
    last_edge_ = next.edge;
    last_first_ = first;
  }

  // ENABLE cleared, drain, the last origins closed, and every counter against
  // the base and the models
  void finish(uint64_t pairs_after) {
    take_newest();
    env.run_polling(pairs_after * 2 * origins.back().grid.period);
    env.write_ok(MTH_CONTROL, 0);
    origins.back().stop = env.cycle;
    env.run_polling(4 * origins.back().grid.period);
    wait_idle(20000);
    close_segments(origins.size());
    tracker.flush();
    LaunchModel model = model_launches(origins, env.cycle);
    check_launches(model, env.cycle);
    check(model.unclear == 0, "%u cancelled points were also too close", model.unclear);

    std::vector<uint32_t> end;
    for (int event = 0; event < EVENTS; event++) end.push_back(env.count(event));
    std::vector<uint64_t> expected(base.begin(), base.end());
    for (int event = mth::EV_MISSING; event <= mth::EV_A_WITHOUT_B; event++)
      expected[event] += tracker.counts()[event];
    expected[EV_FRAME] = untracked_frames + complete;
    expected[EV_LAUNCH_SKIP] = model.skipped.size();
    std::string skips;
    for (uint64_t clock : model.skipped) skips += " " + point_text(origins, clock) + ",";
    note("model: %zu launches, %zu points skipped:%s %zu cancelled", model.launches.size(),
         model.skipped.size(), skips.c_str(), model.cancelled.size());
    note("end counters%s", counts_text(end).c_str());
    unsigned wrong = 0;
    for (int event = 0; event < EVENTS; event++) {
      if (end[event] == expected[event]) continue;
      check(false, "COUNT[%d] %u, model %" PRIu64, event, end[event], expected[event]);
      wrong++;
    }
    note("origins %zu, launches compared %u, shots since the base %u, complete pairs %" PRIu64
         ", frames before them %zu, counters that differ %u",
         origins.size(), launches_compared, shots, complete, untracked_frames, wrong);
    check(launches_compared >= 40, "only %u launches compared", launches_compared);
    check(env.frames.size() == end[EV_FRAME], "host read %zu frames, COUNT[0] %u",
          env.frames.size(), end[EV_FRAME]);
  }

  E &env;
  std::vector<OriginGrid> origins;
  std::vector<uint32_t> base;
  uint64_t base_cycle = 0;
  uint32_t base_pair = 0;
  size_t untracked_frames = 0;
  mth::PairTracker tracker;
  unsigned shots = 0;
  uint64_t complete = 0;  // pairs that end their output period
  uint32_t pairs_per_period = 1;
  unsigned launches_compared = 0;
  std::function<void()> on_enable;  // after ENABLE is set again

 private:
  static std::string counts_text(const std::vector<uint32_t> &values) {
    std::string line;
    for (size_t event = 0; event < values.size(); event++)
      line += " " + std::to_string(event) + ":" + std::to_string(values[event]);
    return line;
  }

  uint64_t horizon() const { return env.cycle + 64ull * origins.back().grid.period; }

  bool wait_idle(uint64_t limit) {
    uint64_t start = env.cycle;
    bool idle = false;
    while (!(idle = env.read(MTH_STATUS) & MTH_STATUS_DMA_IDLE) && env.cycle < start + limit)
      env.poll_ring();
    env.poll_ring();
    check(idle, "DMA busy for %" PRIu64 " clocks", env.cycle - start);
    return idle;
  }

  // no launch and no grid point of the stopped origin during the stop
  // write, where the clock of the request would decide
  void check_stop_clear(const OriginStep &step, uint64_t start, uint64_t end) {
    const OriginGrid &origin = origins.back();
    for (uint64_t point = 0;; point++) {
      uint64_t grid_point = origin.edge + origin.grid.offset + point * origin.grid.period;
      if (grid_point > end) break;
      uint64_t launch = grid_point + origin.grid.delay;
      check((grid_point < start || grid_point > end) && (launch < start || launch > end),
            "%s: point %" PRIu64 " during the stop write", step.name, point);
    }
  }

  // the host reads the anchor's frame and waits for the DMA, clears the ring
  // position, and sets ENABLE ahead of the edge
  void enable_again(const OriginStep &step, uint64_t anchor, uint64_t edge) {
    LaunchModel model = model_launches(origins, horizon());
    uint32_t pair = UINT32_MAX;
    for (const ModelLaunch &launch : model.launches)
      if (launch.clock == anchor) pair = launch.pair();
    uint64_t start = env.cycle;
    auto frame_read = [&] {
      for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++)
        if (env.frames[index].pair == pair) return true;
      return false;
    };
    while (!frame_read() && env.cycle < edge - 100) env.poll_ring();
    check(frame_read(), "%s: frame of pair %u not read by %" PRIu64, step.name, pair, env.cycle);
    wait_idle(edge > env.cycle + 60 ? edge - 60 - env.cycle : 0);
    env.consumer = 0;
    env.producer_seen = 0;
    env.write_ok(MTH_RING_CONSUMER, 0);
    env.expect_first_slot = env.ring_slots != 0;
    env.write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE);
    env.enable_rises.push_back(env.cycle);
    uint32_t producer = env.read(MTH_RING_PRODUCER);
    check(producer == 0, "%s: RING_PRODUCER %u after ENABLE rose", step.name, producer);
    check(env.cycle + 10 < edge, "%s: ENABLE set at %" PRIu64 ", %" PRIu64 " clocks after the "
          "stop, PPS edge at %" PRIu64, step.name, env.cycle, env.cycle - start, edge);
    note("%s: ENABLE set again at %" PRIu64 ", anchor at %" PRIu64, step.name, env.cycle, anchor);
    if (on_enable) on_enable();
  }

  // Once the frames of the older origins are out and before a B of the newest
  // could complete a pair, the older origins are closed and the environment
  // follows the newest.
  void take_newest() {
    if (closed_ + 1 >= origins.size()) return;
    const OriginGrid &newest = origins.back();
    uint64_t point0 = newest.edge + newest.grid.offset + newest.grid.delay;
    env.run_polling_until(std::max(env.cycle, point0 + newest.grid.period - 100));
    wait_idle(4000);
    check(env.cycle + 20 < point0 + newest.grid.period, "older frames out only at %" PRIu64,
          env.cycle);
    uint32_t code_log2 = 0;
    for (const OriginGrid &origin : origins) code_log2 = std::max(code_log2, origin.code_log2);
    check_launches(model_launches(origins, horizon()), env.cycle - (8ull << code_log2) - 16);
    close_segments(origins.size() - 1);
    env.origin = newest.edge;
    env.grid_period = newest.grid.period;
    env.grid_offset = newest.grid.offset;
    env.launch_delay = newest.grid.delay;
    env.first_frame_of_origin = env.frames.size();
  }

  void check_launches(const LaunchModel &model, uint64_t until) {
    if (until <= checked_from_) return;
    compare_launches(env.launches, model, origins, checked_from_, until, &launches_compared);
    checked_from_ = until;
  }

  // the launches of origins closed_ up to end through the pairing rules,
  // and the pairs that must give a frame
  void close_segments(size_t end) {
    LaunchModel model = model_launches(origins, env.cycle);
    std::vector<LaunchedPair> expected;
    std::map<uint32_t, LaunchedPair> known;
    const ModelLaunch *previous = nullptr;
    for (const ModelLaunch &launch : model.launches) {
      if (launch.origin >= closed_ && launch.origin < end) {
        if (launch.code_b() && previous && !previous->code_b() && !launch.first &&
            previous->pair() == launch.pair())
          known[launch.pair()] = {launch.pair(), previous->clock, launch.clock};
        if (launch.clock > base_cycle) {
          mth::LaunchInfo info;
          info.shot = shots++;
          info.pair = launch.pair();
          info.code_b = launch.code_b();
          info.first = launch.first;
          mth::PairTracker::Outcome outcome = tracker.launch(info);
          if (outcome.complete) expected.push_back(known[outcome.pair]);
          complete += outcome.complete && outcome.pair % pairs_per_period == pairs_per_period - 1;
        }
      }
      previous = &launch;
    }
    uint32_t first = 0;
    if (closed_ == 0) {
      first = base_pair;
      for (const Frame &frame : env.frames) untracked_frames += frame.pair < base_pair;
    }
    closed_ = end;
    segment_done_(expected, known, first);
  }

  SegmentDone segment_done_;
  size_t closed_ = 0;
  uint64_t checked_from_ = 0;
  uint64_t last_edge_ = 0;
  uint64_t last_first_ = 0;
};
