#pragma once

#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "golay.h"
#include "mth_model.h"

// included by tb_top_s.cpp after the event cases, for the host, the tables
// and the model set-up of that file

// grid registers of one origin, and the write of the request that stopped it
struct OriginGrid {
  uint64_t edge = 0;
  uint32_t period = 0;
  uint32_t offset = 0;
  uint32_t delay = 0;
  uint64_t stop_start = UINT64_MAX;
  uint64_t stop_end = UINT64_MAX;
};

struct GridPoint {
  uint64_t clock = 0;  // launch clock, fired or not
  uint64_t grid = 0;
  size_t origin = 0;
  uint64_t point = 0;

  bool code_b() const { return point & 1; }
  uint32_t pair() const { return uint32_t(point / 2); }
};

struct GridPlan {
  std::vector<GridPoint> fired;
  std::vector<GridPoint> skipped;
  unsigned straddling = 0;  // points across a request, which the plan must avoid
};

// Launch grid of "Launch grid" across origins. A point is skipped when its
// launch would fire fewer than the spacing after the previous launch that
// fired, of the same origin or an earlier one. Within an origin this is the
// distance of the grid points, because the launch delay is the same. No
// launch fires after a request, and a point cut off by one is not counted.
inline GridPlan plan_grid(const std::vector<OriginGrid> &origins, uint64_t spacing,
                          uint64_t horizon) {
  GridPlan plan;
  bool have_last = false;
  uint64_t last = 0;
  for (size_t index = 0; index < origins.size(); index++) {
    const OriginGrid &grid = origins[index];
    uint64_t end = std::min(grid.stop_start, horizon);
    for (uint64_t point = 0;; point++) {
      GridPoint spot;
      spot.grid = grid.edge + grid.offset + point * grid.period;
      spot.clock = spot.grid + grid.delay;
      spot.origin = index;
      spot.point = point;
      if (grid.stop_end != UINT64_MAX && spot.grid <= grid.stop_end + 2 &&
          spot.clock + 2 >= grid.stop_start)
        plan.straddling++;
      if (spot.clock + 2 >= end) break;
      if (have_last && spot.clock < last + spacing) {
        plan.skipped.push_back(spot);
        continue;
      }
      plan.fired.push_back(spot);
      last = spot.clock;
      have_last = true;
    }
  }
  return plan;
}

// Pairing of "Events": a B pairs with the launch right before it only when
// that was the A of its pair in the same origin. An A that the next launch
// does not pair with is counted as event 9 at that launch, and an A that
// no launch follows is not counted.
struct PairingResult {
  uint64_t b_without_a = 0;
  uint64_t a_without_b = 0;
  std::vector<std::pair<GridPoint, GridPoint>> complete;
};

inline PairingResult pair_launches(const std::vector<GridPoint> &fired, uint64_t from) {
  PairingResult result;
  bool held = false;
  GridPoint a;
  for (const GridPoint &launch : fired) {
    if (launch.clock < from) continue;
    if (!launch.code_b()) {
      result.a_without_b += held;
      held = true;
      a = launch;
      continue;
    }
    if (held && a.origin == launch.origin && a.pair() == launch.pair()) {
      result.complete.push_back({a, launch});
    } else {
      result.a_without_b += held;
      result.b_without_a++;
    }
    held = false;
  }
  return result;
}

// One stop of the grid after a launch of the current origin: a resync or a
// cleared and set ENABLE, then the first points of the new origins at the
// given clocks after that launch. With two or more, each further origin is
// asked for by a resync once the origin before it has been taken.
struct OriginRound {
  const char *name;
  bool enable;
  bool code_b;
  std::vector<uint32_t> distances;
};

// grid registers for each new origin, in turn
struct GridChoice {
  uint32_t period;
  uint32_t offset;
  uint32_t delay;
};

class OriginRun {
 public:
  static constexpr uint64_t REQUEST_AFTER = 30;

  OriginRun(Env &env, Host &host, const Bank &bank, const std::vector<GridChoice> &grids)
      : env(env), host(host), bank(bank), grids_(grids), model_(mth::Variant::S) {
    golay_pair(int(bank.code), code_a_, code_b_);
    OriginGrid first;
    first.edge = env.origin;
    first.period = uint32_t(env.grid_period);
    first.offset = uint32_t(env.grid_offset);
    first.delay = uint32_t(env.launch_delay);
    origins.push_back(first);
    settle_ = 8ull * (bank.bin_offset + bank.bins + (1u << bank.code)) + WALK_CLOCKS + 1500;
  }

  // counters just ahead of an A, at least two grid periods from now
  void mark_base() {
    GridPlan plan = plan_grid(origins, bank.spacing(), env.cycle + 8 * env.grid_period);
    const GridPoint *a = nullptr;
    for (const GridPoint &launch : plan.fired)
      if (!launch.code_b() && launch.clock >= env.cycle + 2 * env.grid_period) {
        a = &launch;
        break;
      }
    check(a != nullptr, "no A to start from");
    if (!a) return;
    advance(a->clock - 1500);

    // counters and frames read agree, so that a frame published meanwhile
    // is not taken for a later one
    env.write_ok(MTH_IRQ_STATUS, (1u << EV_COUNT) - 1);
    for (int attempt = 0; attempt < 20; attempt++) {
      env.poll_ring();
      base = env.counts();
      env.poll_ring();
      if (base[EV_FRAME] == env.frames.size()) break;
    }
    check(base[EV_FRAME] == env.frames.size(), "COUNT[0] %u at the base, %zu frames read", base[EV_FRAME],
          env.frames.size());
    base_cycle = env.cycle;
    check(base_cycle < a->clock, "base at %" PRIu64 ", after the A at %" PRIu64, base_cycle, a->clock);
    base_pair = a->pair();
    base_frames = env.frames.size();
    note("counters at %" PRIu64 " before pair %u:%s", base_cycle, base_pair, counts_text(base).c_str());
  }

  void round(const OriginRound &round) {
    // the launch to stop after
    GridPlan plan = plan_grid(origins, bank.spacing(), env.cycle + 16 * env.grid_period);
    const GridPoint *target = nullptr;
    for (const GridPoint &launch : plan.fired) {
      if (launch.origin + 1 != origins.size() || launch.code_b() != round.code_b) continue;
      if (launch.clock >= env.cycle + 2 * env.grid_period) {
        target = &launch;
        break;
      }
    }
    check(target != nullptr, "%s: no %s launch to stop after", round.name, round.code_b ? "B" : "A");
    if (!target) return;
    uint64_t launch = target->clock;

    for (size_t hop = 0; hop < round.distances.size(); hop++) {
      const GridChoice &grid = grids_[chosen_++ % grids_.size()];
      uint64_t first = launch + round.distances[hop];
      uint64_t edge = first - grid.offset - grid.delay;
      if (hop == 0) {
        advance(std::max(launch - 200, origins.back().edge + 25));
      } else {
        // after the origin before, and after its first launch if that comes first
        uint64_t after = origins.back().edge + 25;
        GridPlan so_far = plan_grid(origins, bank.spacing(), edge);
        for (const GridPoint &spot : so_far.fired)
          if (spot.origin + 1 == origins.size() && spot.clock + 12 < edge)
            after = std::max(after, spot.clock + 2);
        advance(after);
      }
      env.write_ok(MTH_GRID_PERIOD, grid.period);
      env.write_ok(MTH_GRID_OFFSET, grid.offset);
      env.write_ok(MTH_GRID_LAUNCH_DELAY, grid.delay);
      if (hop == 0) advance(launch + REQUEST_AFTER);
      check(!env.launches.empty() && launch_seen(launch), "%s: no launch at %" PRIu64, round.name, launch);

      OriginGrid next;
      next.edge = edge;
      next.period = grid.period;
      next.offset = grid.offset;
      next.delay = grid.delay;
      if (round.enable)
        stop_by_enable(next, round);
      else
        stop_by_resync(next, round, hop);
      note("%s: %c at %" PRIu64 ", %s from %" PRIu64 " to %" PRIu64 ", PPS edge at +%" PRIu64
           ", first point at +%u, grid %u/%u/%u",
           round.name, target->code_b() ? 'B' : 'A', launch, round.enable ? "ENABLE cleared" : "resync",
           origins[origins.size() - 2].stop_start, origins[origins.size() - 2].stop_end, edge - launch,
           round.distances[hop], grid.period, grid.offset, grid.delay);
    }
  }

  // clear ENABLE, drain, and judge launches, frames and counters
  void finish() {
    advance(env.cycle + 3 * env.grid_period);
    uint64_t start = env.cycle;
    env.write_ok(MTH_CONTROL, 0);
    origins.back().stop_start = start;
    origins.back().stop_end = env.cycle;
    advance(env.cycle + settle_ + 2 * env.grid_period);
    while (segment_ + 1 < origins.size()) switch_origin();
    close_segment();

    GridPlan plan = plan_grid(origins, bank.spacing(), UINT64_MAX);
    check(plan.straddling == 0, "%u grid points lie across a request", plan.straddling);
    check_launches(plan);
    check_counters(plan);
    check(env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED, "timing unlocked at the end");
    note("frames compared with the bit-true model %u, wrong words %u", compared, wrong_words);
    check(wrong_words == 0, "%u body words differ from the model", wrong_words);
    check(env.burst_order_errors == 0, "%" PRIu64 " bursts out of frame order", env.burst_order_errors);
    host.summary();
  }

  Env &env;
  Host &host;
  Bank bank;
  std::vector<OriginGrid> origins;
  std::vector<uint32_t> base;
  uint64_t base_cycle = 0;
  uint32_t base_pair = 0;
  size_t base_frames = 0;
  unsigned compared = 0;
  unsigned wrong_words = 0;

 private:
  static std::string counts_text(const std::vector<uint32_t> &values) {
    std::string line;
    for (size_t event = 0; event < values.size(); event++)
      line += " " + std::to_string(event) + ":" + std::to_string(values[event]);
    return line;
  }

  bool launch_seen(uint64_t clock) const {
    for (const Launch &seen : env.launches)
      if (seen.cycle == clock) return true;
    return false;
  }

  // run with the ring polled, taking the bench to the next origin once the
  // frames of the origin before it are in, or once they are overdue
  void advance(uint64_t target) {
    while (env.cycle < target) {
      env.run_polling_until(std::min(target, env.cycle + 400));
      while (segment_ + 1 < origins.size() && segment_done()) switch_origin();
    }
  }

  // pairs of an origin that must give a frame, the ones ahead of the base
  // aside
  std::map<uint32_t, std::pair<GridPoint, GridPoint>> segment_pairs(bool required) const {
    GridPlan plan = plan_grid(origins, bank.spacing(), env.cycle);
    PairingResult pairing = pair_launches(plan.fired, 0);
    std::map<uint32_t, std::pair<GridPoint, GridPoint>> pairs;
    for (const auto &pair : pairing.complete) {
      if (pair.first.origin != segment_) continue;
      if (required && segment_ == 0 && pair.first.pair() < base_pair) continue;
      pairs[pair.first.pair()] = pair;
    }
    return pairs;
  }

  bool segment_done() const {
    if (env.cycle >= origins[segment_].stop_end + settle_) return true;
    std::set<uint32_t> read;
    for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++)
      read.insert(env.frames[index].pair);
    for (const auto &pair : segment_pairs(true))
      if (!read.count(pair.first)) return false;
    return true;
  }

  // the next PPS edge at a chosen clock; the nominal pulses follow it a
  // second apart, so no later edge fails the check
  void next_pps_at(uint64_t edge) {
    uint64_t second = env.clocks_per_second();
    check(edge > env.cycle + 10 && edge + 100 < env.cycle + second, "PPS edge at %" PRIu64 " from %" PRIu64,
          edge, env.cycle);
    env.sources.pps_first = edge % second;
    uint64_t index = env.sources.next_pps_index(env.cycle);
    check(env.sources.pps_edge(index) == edge, "PPS edge %" PRIu64 " scheduled at %" PRIu64, edge,
          env.sources.pps_edge(index));
  }

  void stop_by_resync(const OriginGrid &next, const OriginRound &round, size_t hop) {
    next_pps_at(next.edge);
    uint64_t start = env.cycle;
    env.write_ok(MTH_CONTROL, MTH_CONTROL_ENABLE | MTH_CONTROL_RESYNC);
    check(env.cycle + 10 < next.edge, "%s: resync %zu written at %" PRIu64 ", PPS edge at %" PRIu64,
          round.name, hop, env.cycle, next.edge);
    origins.back().stop_start = start;
    origins.back().stop_end = env.cycle;
    origins.push_back(next);
  }

  // The host waits for the frames of the stopped origin and for an idle DMA
  // before it sets ENABLE again, because the ring restarts at slot 0.
  void stop_by_enable(const OriginGrid &next, const OriginRound &round) {
    uint64_t start = env.cycle;
    env.write_ok(MTH_CONTROL, 0);
    origins.back().stop_start = start;
    origins.back().stop_end = env.cycle;
    advance(env.cycle + settle_);
    uint64_t limit = env.cycle + 4000;
    while (!(env.read(MTH_STATUS) & MTH_STATUS_DMA_IDLE) && env.cycle < limit) env.run(20);
    check(env.cycle < limit, "%s: DMA busy after ENABLE was cleared", round.name);
    env.poll_ring();
    while (segment_ + 1 < origins.size()) switch_origin();
    close_segment();
    next_pps_at(next.edge);
    uint64_t edge = env.enable_at_next_pps();
    check(edge == next.edge, "%s: origin at %" PRIu64 ", planned at %" PRIu64, round.name, edge, next.edge);
    origins.push_back(next);
    take_origin(origins.size() - 1);
  }

  void take_origin(size_t index) {
    const OriginGrid &grid = origins[index];
    env.origin = grid.edge;
    env.grid_period = grid.period;
    env.grid_offset = grid.offset;
    env.launch_delay = grid.delay;
    env.first_frame_of_origin = env.frames.size();
    segment_ = index;
    host.forget_previous();
  }

  void switch_origin() {
    close_segment();
    take_origin(segment_ + 1);
  }

  // Every frame read under one origin, from its first, goes through the
  // model in order. Pairs ahead of the base may have been discarded before
  // timing locked, so only later pairs must give a frame.
  void close_segment() {
    std::map<uint32_t, std::pair<GridPoint, GridPoint>> pairs = segment_pairs(false);
    std::set<uint32_t> published;
    for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++) {
      const Frame &frame = env.frames[index];
      published.insert(frame.pair);
      if (index >= base_frames && segment_ == 0 && frame.pair < base_pair) untracked++;
      auto found = pairs.find(frame.pair);
      check(found != pairs.end(), "origin %zu: pair %u published, the model drops it", segment_, frame.pair);
      if (found != pairs.end()) compare(frame, found->second.first.clock, found->second.second.clock);
    }
    std::map<uint32_t, std::pair<GridPoint, GridPoint>> required = segment_pairs(true);
    for (const auto &pair : required)
      check(published.count(pair.first), "origin %zu: pair %u gave no frame", segment_, pair.first);
    note("origin %zu at %" PRIu64 ": %zu pairs to publish, %zu frames read", segment_, origins[segment_].edge,
         required.size(), env.frames.size() - env.first_frame_of_origin);
    model_.origin();
  }

  void compare(const Frame &frame, uint64_t launch_a, uint64_t launch_b) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (!snapshot) {
      check(false, "pair %u: epoch %u unknown", frame.pair, frame.epoch);
      model_.lose_unwrap_state();
      return;
    }
    mth::PairControl control =
        header_pair_control(frame, launch_a - env.release_cycle, launch_b - env.release_cycle);
    mth::SampleSource source = [this](uint64_t clock, int lane) -> int {
      uint64_t index = clock + env.release_cycle;
      return index < env.samples.size() ? env.samples[index][lane] : 0;
    };
    mth::Config config = model_config(*snapshot, frame.epoch, frame.layout_epoch);
    mth::Frame predicted = model_.sensor_frame(source, control, config, model_tables(snapshot->tables));
    unsigned wrong = 0;
    for (size_t word = 0; word < frame.body.size(); word++) {
      uint32_t expected = word < predicted.body.size() ? predicted.body[word] : 0;
      if (frame.body[word] == expected) continue;
      if (wrong_words + wrong < 5)
        note("pair %u output %zu: 0x%08x, model 0x%08x", frame.pair, word, frame.body[word], expected);
      wrong++;
    }
    check(predicted.body_known, "pair %u: the model lost the unwrap state", frame.pair);
    check(predicted.body.size() == frame.body.size(), "pair %u: %zu words, model %zu", frame.pair,
          frame.body.size(), predicted.body.size());
    check(predicted.header.flags == frame.flags, "pair %u: flags 0x%x, model 0x%x", frame.pair, frame.flags,
          predicted.header.flags);
    wrong_words += wrong;
    compared++;
  }

  int code_bit(bool code_b, uint64_t clock) const {
    return (code_b ? code_b_ : code_a_)[clock / 8] < 0 ? 1 : 0;
  }

  // o_ao_gate and o_code_bit in every clock from the base: the gate is high
  // exactly over the planned codes, each with its own chips
  void check_launches(const GridPlan &plan) {
    uint64_t clocks = 8ull << bank.code;
    std::set<uint64_t> planned;
    for (const GridPoint &launch : plan.fired)
      if (launch.clock >= base_cycle) planned.insert(launch.clock);
    unsigned extra = 0, wrong = 0, seen = 0;
    std::set<uint64_t> found;
    for (const Launch &launch : env.launches) {
      if (launch.cycle < base_cycle) continue;
      seen++;
      if (!planned.count(launch.cycle)) {
        if (extra++ < 5)
          note("launch at %" PRIu64 " (%" PRIu64 " clocks) not in the plan", launch.cycle,
               launch.clocks);
        continue;
      }
      found.insert(launch.cycle);
      auto point = std::find_if(plan.fired.begin(), plan.fired.end(),
                                [&launch](const GridPoint &spot) { return spot.clock == launch.cycle; });
      unsigned bad = launch.clocks != clocks || !launch.finished;
      for (uint64_t clock = 0; clock < launch.bits.size() && clock < clocks; clock++)
        bad += launch.bits[clock] != code_bit(point->code_b(), clock);
      if (bad && wrong < 5)
        note("launch at %" PRIu64 ": gate %" PRIu64 " clocks, %u wrong clocks", launch.cycle,
             launch.clocks, bad);
      wrong += bad != 0;
    }
    unsigned missing = 0;
    for (uint64_t clock : planned)
      if (!found.count(clock) && missing++ < 5) note("planned launch at %" PRIu64 " missing", clock);
    for (const GridPoint &spot : plan.skipped)
      if (spot.clock >= base_cycle)
        note("skipped: origin %zu point %" PRIu64 " at %" PRIu64, spot.origin, spot.point, spot.clock);
    note("launches seen %u, planned %zu, not planned %u, missing %u, wrong %u", seen, planned.size(), extra,
         missing, wrong);
    check(extra == 0 && missing == 0 && wrong == 0, "launch waveform differs from the plan");
  }

  void check_counters(const GridPlan &plan) {
    PairingResult pairing = pair_launches(plan.fired, base_cycle);
    std::vector<uint64_t> expected(base.begin(), base.end());
    expected[EV_FRAME] += pairing.complete.size() + untracked;
    for (const GridPoint &spot : plan.skipped) expected[EV_LAUNCH_SKIP] += spot.clock >= base_cycle;
    expected[EV_B_WITHOUT_A] += pairing.b_without_a;
    expected[EV_A_WITHOUT_B] += pairing.a_without_b;
    std::vector<uint32_t> end = env.counts();
    note("end counters%s", counts_text(end).c_str());
    unsigned wrong = 0;
    for (int event = 0; event < EV_COUNT; event++) {
      if (end[event] == expected[event]) continue;
      note("COUNT[%d] %u, model %" PRIu64, event, end[event], expected[event]);
      wrong++;
    }
    note("complete pairs %zu, frames of earlier pairs %zu, B without A %" PRIu64 ", A without B %" PRIu64,
         pairing.complete.size(), untracked, pairing.b_without_a, pairing.a_without_b);
    check(wrong == 0, "%u counters differ from the model", wrong);

    // an event since the base sets its status bit
    uint32_t status = env.read(MTH_IRQ_STATUS);
    uint32_t raised = 0;
    for (int event = 0; event < EV_COUNT; event++) raised |= uint32_t(end[event] != base[event]) << event;
    check(status == raised, "IRQ_STATUS 0x%05x, events since the base 0x%05x", status, raised);
    check(env.frames.size() == end[EV_FRAME], "host read %zu frames, COUNT[0] %u", env.frames.size(),
          end[EV_FRAME]);
  }

  std::vector<GridChoice> grids_;
  size_t chosen_ = 0;
  mth::BitModel model_;
  std::vector<int> code_a_, code_b_;
  uint64_t settle_ = 0;
  size_t segment_ = 0;
  size_t untracked = 0;
};

// the scene of every origin case: timing locked, two reflectors and two
// sensors on each fiber
void origin_case(Env &env, const Bank &chosen, uint32_t period, const std::vector<GridChoice> &grids,
                 const std::vector<OriginRound> &rounds) {
  Host host(env);
  Setup setup;
  setup.bank = chosen;
  setup.period = period;
  setup.offset = 300;
  setup.launch_delay = 16;
  const Bank &bank = setup.bank;
  check(bank.spacing() <= period && WALK_CLOCKS <= period, "period %u below the spacing %u", period,
        bank.spacing());
  env.optics.config.noise(35, 3.0);
  env.optics.config.if_offset_hz = -40e3;
  env.record_samples = true;
  host.bring_up(setup);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 3, std::polar(1500.0, 0.7 * fiber), bank);
    place(env, bitmap, fiber, 40 + 9 * fiber, std::polar(900.0, -0.4 * fiber), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 1}});
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 10);
  check(env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED, "timing not locked after 10 pairs");

  OriginRun run(env, host, bank, grids);
  run.mark_base();
  for (const OriginRound &round : rounds) run.round(round);
  run.finish();
  check(run.compared >= 8, "only %u frames compared", run.compared);
}

Bank origin_bank(uint32_t round_trip) {
  Bank bank;
  bank.fibers = 0xFF;
  bank.window(6, 121, 0, round_trip);
  bank.guard = 16;
  return bank;
}

// A new origin whose first point falls in a B code or after it, within the
// spacing of 1,672 clocks, and at the spacing itself. The last two rounds
// change the launch delay so that the distance of the grid points and that
// of the launches fall on either side of the spacing.
void test_origin_in_b(Env &env) {
  Bank bank = origin_bank(129);
  uint32_t spacing = bank.spacing();
  origin_case(env, bank, 4300,
              {{4300, 0, 8}, {4321, 100, 40}, {4288, 500, 23}, {4300, 1200, 8}, {4300, 0, 120},
               {4300, 300, 8}},
              {{"B, 240 clocks in", false, true, {240}},
               {"920 after a B", false, true, {920}},
               {"one clock short of the spacing after a B", false, true, {spacing - 1}},
               {"at the spacing after a B", false, true, {spacing}},
               {"launch past the spacing, grid point within it", false, true, {spacing + 20}},
               {"launch within the spacing, grid point past it", false, true, {spacing - 10}}});
}

// a new origin 86 clocks into an A code, and its B of pair 0 after an A of
// pair 0 of the origin before
void test_origin_in_a(Env &env) {
  Bank bank = origin_bank(129);
  uint32_t spacing = bank.spacing();
  origin_case(env, bank, 4300, {{4300, 0, 8}, {4310, 200, 37}, {4300, 0, 12}, {4290, 64, 9}, {4300, 0, 40}},
              {{"A, 86 clocks in", false, false, {86}},
               {"A of pair 0, then 86 clocks into it", false, false, {spacing + 100, spacing + 186}},
               {"resync that cancels the B", false, false, {4300 + 100}},
               {"A, 500 clocks in", false, false, {500}}});
}

// ENABLE cleared after a launch and set again before the next PPS edge, with
// a round trip long enough that the ring drains within the spacing
void test_origin_enable(Env &env) {
  Bank bank = origin_bank(1100);
  uint32_t period = 9500;
  origin_case(env, bank, period, {{9500, 0, 48}, {9530, 20, 28}, {9500, 100, 8}},
              {{"ENABLE again after a B", true, true, {8400}},
               {"ENABLE again after an A", true, false, {8400}},
               {"ENABLE again past the cancelled A", true, true, {period + 200}}});
}

// two origins within one code
void test_origin_two(Env &env) {
  Bank bank = origin_bank(129);
  uint32_t spacing = bank.spacing();
  origin_case(env, bank, 4300,
              {{4300, 0, 8}, {4300, 0, 16}, {4300, 0, 8}, {4333, 20, 12}, {4300, 0, 8}, {4300, 0, 8}},
              {{"both in a B code", false, true, {150, 400}},
               {"a second origin 86 clocks into the A of the first", false, true,
                {spacing + 24, spacing + 110}},
               {"the second measured from the launch that fired", false, false, {300, spacing + 60}}});
}
