#pragma once

// A start step at the A of one pair that takes every start outside its
// search window, and the return of the start at the A of a later pair. The
// step is in samples from MOD_DELAY, later when positive.
struct OutsideScene {
  Setup setup;
  uint32_t step_pair = 4;
  uint32_t back_pair = 8;
  uint32_t last_pair = 12;
  uint32_t first_locked = 1;  // first pair launched with timing locked
  double step = 0.0;
  uint64_t step_launch = 0;  // A launch of the step pair, clocks after the origin
};

// the scene of the 64-chip sidelobe cases
OutsideScene sidelobe_scene(int chips) {
  OutsideScene scene;
  scene.setup.period = 1554;
  scene.setup.offset = 88;
  scene.setup.launch_delay = 58;
  Bank &bank = scene.setup.bank;
  bank.window(6, 33, 0, 89);
  bank.guard = 16;
  bank.gauge = 4;
  bank.fibers = 0x1;
  bank.mod_delay = 64;
  scene.step = 8.0 * chips;
  scene.step_launch = 12578;
  return scene;
}

// Checks of the RTL against the timing page, which the loop-rules model
// must meet as well: bursts outside their window are missing with energy,
// timing unlocks at the miss limit and locks again at the A that the start
// returns for, and no pair with such a burst is published.
void check_outside(Env &env, const OutsideScene &scene, const GridResult &result,
                   const char *run) {
  const Bank &bank = scene.setup.bank;
  const uint64_t period = scene.setup.period;
  const PairCounts &expected = result.expected;

  // launch clocks and starts of the step
  std::map<uint64_t, int64_t> launches;  // grid index by launch clock
  for (const Launch &launch : env.launches)
    if (launch.cycle >= env.origin) launches[launch.cycle] = env.grid_index(launch.cycle);
  uint64_t step_a = env.origin + scene.step_launch;
  uint64_t back_a = step_a + 2 * period * (scene.back_pair - scene.step_pair);
  for (uint64_t clock : {step_a, step_a + period, back_a}) {
    auto launch = launches.find(clock);
    check(launch != launches.end(), "%s: no launch %" PRIu64 " clocks after the origin", run,
          clock - env.origin);
  }
  auto start_at = [&](uint64_t clock) {
    auto start = result.starts.find(clock);
    return start == result.starts.end() ? INT64_MIN : start->second;
  };
  int64_t moved = std::llround(bank.mod_delay + scene.step);
  check(start_at(step_a - period) == int64_t(bank.mod_delay) && start_at(step_a) == moved &&
            start_at(back_a - period) == moved && start_at(back_a) == int64_t(bank.mod_delay),
        "%s: starts %" PRId64 ", %" PRId64 " around the step and %" PRId64 ", %" PRId64
        " around the return", run, start_at(step_a - period), start_at(step_a),
        start_at(back_a - period), start_at(back_a));

  // shots outside their window, from the prediction and window of each
  std::set<uint32_t> outside;
  std::string failed;
  for (const auto &entry : launches) {
    auto verdict = expected.verdicts.find(entry.second);
    if (entry.second < 0 || verdict == expected.verdicts.end()) continue;
    int64_t distance = start_at(entry.first) - verdict->second.predicted;
    if (std::llabs(distance) <= 8 * verdict->second.window) continue;
    uint32_t pair = uint32_t(entry.second / 2);
    outside.insert(pair);
    bool energy = pair >= scene.step_pair && pair < scene.back_pair;
    check(verdict->second.missing && (!energy || !verdict->second.energy_low),
          "%s: launch %" PRId64 " %" PRId64 " chips from its prediction, W' %" PRId64
          ", the model finds it %s", run, entry.second, distance / 8, verdict->second.window,
          verdict->second.missing ? "without energy" : "good");
    const char *names[] = {"none", "energy", "peak", "spread", "half", "segment"};
    failed += " " + std::to_string(entry.second) + ":" + names[int(verdict->second.failed)];
  }
  note("%s: model checks failed outside the window (launch:check)%s", run, failed.c_str());
  std::set<uint32_t> stepped;
  for (uint32_t pair = scene.step_pair; pair < scene.back_pair; pair++) stepped.insert(pair);
  std::set<uint32_t> outside_after_first(outside.upper_bound(0), outside.end());
  check(outside_after_first == stepped, "%s: %zu pairs after pair 0 outside their window, %zu "
        "stepped", run, outside_after_first.size(), stepped.size());

  // frames
  std::set<uint32_t> published;
  for (const Frame &frame : env.frames) published.insert(frame.pair);
  for (uint32_t pair : outside)
    check(!published.count(pair), "%s: pair %u published with a start outside its window", run,
          pair);
  for (uint32_t pair = scene.back_pair + 1; pair <= scene.last_pair; pair++)
    check(published.count(pair), "%s: pair %u after the return not published", run, pair);

  // lock state before each A
  int64_t unlocking = 2 * int64_t(scene.step_pair) + (bank.search >> 24 & 0xF) - 1;
  check(unlocking < 2 * int64_t(scene.back_pair), "%s: the return comes before the miss limit",
        run);
  unsigned unlocked_pairs = 0;
  for (const auto &entry : result.locked_seen) {
    uint32_t pair = entry.first;
    bool locked = pair >= scene.first_locked &&
                  (2 * int64_t(pair) <= unlocking || pair > scene.back_pair);
    check(entry.second == locked, "%s: pair %u launched with timing locked %d, expected %d", run,
          pair, entry.second, locked);
    unlocked_pairs += !locked && !outside.count(pair);
  }

  // counters, every pair with a burst outside under event 4
  std::vector<uint32_t> seen = env.counts();
  unsigned kept = scene.last_pair + 1 - unsigned(outside.size()) - unlocked_pairs;
  check(seen[EV_MISSING] == outside.size() && seen[EV_JUMP] == 0 &&
            seen[EV_UNLOCKED] == unlocked_pairs && seen[EV_FRAME] == kept,
        "%s: COUNT[4] %u, [6] %u, [7] %u, [0] %u, expected %zu, 0, %u, %u", run, seen[EV_MISSING],
        seen[EV_JUMP], seen[EV_UNLOCKED], seen[EV_FRAME], outside.size(), unlocked_pairs, kept);
}

void outside_run(Env &env, const OutsideScene &scene, const char *run) {
  // The PPS edge of the origin is placed shortly after the bring-up, so a
  // run does not wait for the next second. No PPS check runs before ENABLE.
  env.sources.pps_first = (env.cycle + 3000) % env.clocks_per_second();
  uint64_t errors = sim_errors().count;

  GridResult result = grid_run(env, scene.setup,
                               {{scene.step_pair, scene.setup.bank.mod_delay + scene.step},
                                {scene.back_pair, double(scene.setup.bank.mod_delay)}},
                               scene.last_pair, true, run);
  check_outside(env, scene, result, run);
  note("%s: %" PRIu64 " errors", run, sim_errors().count - errors);
}

// Locked at MOD_DELAY 64, then 45 chips later for four pairs from the A of
// pair 4. A of 64 has a sidelobe of 13 at a shift of 43 chips, which a
// window of W' = 8 reaches at L = +2.
void test_sidelobe(Env &env) { outside_run(env, sidelobe_scene(45), "step +45 chips"); }

void test_sidelobe_steps(Env &env) {
  for (int chips = 33; chips <= 48; chips++) {
    char run[40];
    std::snprintf(run, sizeof run, "step +%d chips", chips);
    outside_run(env, sidelobe_scene(chips), run);
  }
}

// the grid and bank of the 256-chip cases
Setup setup_256() {
  Setup setup;
  setup.period = 3576;
  setup.offset = 84;
  setup.launch_delay = 35;
  Bank &bank = setup.bank;
  bank.window(8, 43, 0, 150);
  bank.guard = 16;
  bank.gauge = 6;
  bank.fibers = 0x2;
  return setup;
}

// Codes of 256 chips locked at MOD_DELAY 1088, then 128 chips earlier from
// the A of pair 4 to the A of pair 10. Chips 128 to 191 of both codes are A
// of 64 again up to sign, in the window of the prediction. The first A is
// predicted with the reset MOD_DELAY of 64 and its B takes the A's delay
// and window, so timing locks at the A of pair 1.
void test_repeat(Env &env) {
  OutsideScene scene;
  scene.setup = setup_256();
  scene.setup.bank.mod_delay = 1088;
  scene.step = -1024.0;
  scene.back_pair = 10;
  scene.last_pair = 14;
  scene.first_locked = 2;
  scene.step_launch = 28727;
  outside_run(env, scene, "repeat 128 chips earlier");
}

// Codes of 256 chips at MOD_DELAY 512 with the start 50 chips after it from
// the first launch on, an unlocked window of 63 chips and BURST_ENERGY
// 0x1000. The dumps W' to W' + 63 hold 14 chips of the code, an energy of
// about 2,600 at this reference level, so timing acquires only when the
// energy is taken over the window of the start found.
void test_late_start(Env &env) {
  Setup setup = setup_256();
  Bank &bank = setup.bank;
  bank.mod_delay = 512;
  bank.search = 0x0402083F;
  bank.burst_energy = 0x1000;
  const char *run = "start 50 chips late in a window of 63";
  const uint32_t last = 8;
  const int64_t late = 50;

  env.sources.pps_first = (env.cycle + 3000) % env.clocks_per_second();
  GridResult result =
      grid_run(env, setup, {{0, double(bank.mod_delay + 8 * late)}}, last, true, run);
  const PairCounts &expected = result.expected;

  // the model must acquire at the A of pair 1, found late in its window
  auto found = expected.verdicts.find(2);
  check(found != expected.verdicts.end() && !found->second.missing &&
            found->second.window == 63 && found->second.lag == late,
        "%s: the model does not find the A of pair 1 at L %+" PRId64, run, late);
  if (found != expected.verdicts.end())
    note("%s: A of pair 1 at L %+" PRId64 ", W' %" PRId64 ", %s, energy %" PRId64 " chips", run,
         found->second.lag, found->second.window, found->second.missing ? "missing" : "found",
         found->second.energy_chips);
  for (uint32_t pair = 0; pair <= last; pair++)
    check(expected.kept.count(pair) == (pair >= 3), "%s: the model %s pair %u", run,
          pair >= 3 ? "discards" : "keeps", pair);
  for (const auto &entry : result.locked_seen)
    check(entry.second == (entry.first >= 3), "%s: pair %u launched with timing locked %d", run,
          entry.first, entry.second);
}
