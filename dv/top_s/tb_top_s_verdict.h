#pragma once

// One run from reset with the modulator delay of the optics at MOD_DELAY,
// two fibers with three sensors each. Once timing has locked, the delay
// steps by the given samples at the A launch of pair 6 and stays there. A
// step of 0 leaves only the first pair after reset, whose A is predicted
// with the reset MOD_DELAY of 64.
// the scene of both runs below: fibers 2 and 5 with reflectors at lags 12
// and `second_lag` and three sensors each, committed and enabled at the next
// PPS, the starts of every shot logged
void start_scene(Env &env, Host &host, const Setup &setup, int second_lag, StartLog &starts) {
  const Bank &bank = setup.bank;
  env.optics.clear();
  env.optics.config.noise(40, 1.0);
  env.optics.config.modulator_delay = bank.mod_delay;
  env.record_samples = true;
  forget_history(env, host);
  log_starts(env, starts);
  host.bring_up(setup);
  for (int fiber : {2, 5}) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 12, Complex(300, 0), bank);
    place(env, bitmap, fiber, second_lag, Complex(0, 250), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 0}, {1, 1}});
  }
  check(host.commit_bank(bank), "commit refused");
  host.mark_base();
  env.enable_at_next_pps();
}

void verdict_run(Env &env, Host &host, uint32_t mod_delay, int step) {
  Setup setup;
  setup.period = 4300;
  Bank &bank = setup.bank;
  bank.fibers = 0x24;
  bank.mod_delay = mod_delay;
  StartLog starts;
  start_scene(env, host, setup, 37, starts);

  const uint32_t step_pair = 6, last_pair = 12;
  uint64_t a_launch = env.grid_point(2 * step_pair) + env.launch_delay;
  env.run_polling_until(a_launch - 200);
  bool locked = env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED;
  env.run_until(a_launch - 1);
  env.optics.config.modulator_delay = double(int(mod_delay) + step);
  env.run_polling_until(env.grid_point(2 * last_pair) + env.launch_delay);
  host.account_pairs();

  char run[80];
  std::snprintf(run, sizeof run, "MOD_DELAY %u, step %+d", mod_delay, step);
  check(locked, "%s: timing not locked before the step", run);
  PairCounts expected = expected_counts(env, bank, starts);
  std::set<uint32_t> published;
  for (const Frame &frame : env.frames) published.insert(frame.pair);
  compare_counts(env, expected, published, run);
  check(expected.counts[EV_JUMP] == (step != 0), "%s: the model counts %u jumps", run,
        expected.counts[EV_JUMP]);
  ModelResult result = compare_with_model(env, host, false, false);
  check(result.compared == expected.kept.size(), "%s: %u frames compared, %zu kept", run,
        result.compared, expected.kept.size());
  env.optics.on_launch = nullptr;
}

// MOD_DELAY and the modulator delay of 12 to 16 chips from reset
void test_verdict_start(Env &env) {
  Host host(env);
  for (uint32_t mod_delay = 96; mod_delay <= 128; mod_delay += 8) verdict_run(env, host, mod_delay, 0);
}

// steps of 1 to W' = 8 chips later at 64 chips
void test_verdict_later(Env &env) {
  Host host(env);
  for (int chips = 1; chips <= 8; chips++) verdict_run(env, host, 64, 8 * chips);
}

// no frame from a shot whose start lay outside its search window
void check_frames_inside(const std::vector<Frame> &frames, const PairCounts &expected,
                         const char *run) {
  unsigned outside = 0;
  for (const Frame &frame : frames) {
    for (int64_t k = 2 * int64_t(frame.pair); k <= 2 * int64_t(frame.pair) + 1; k++) {
      auto found = expected.verdicts.find(k);
      bool inside = found != expected.verdicts.end() &&
                    std::llabs(found->second.offset) <= found->second.window;
      if (!inside && outside++ < 4)
        note("%s: pair %u published, its %s start %" PRId64 " chips from R, W' %" PRId64, run,
             frame.pair, k & 1 ? "B" : "A",
             found == expected.verdicts.end() ? 0 : found->second.offset,
             found == expected.verdicts.end() ? 0 : found->second.window);
    }
  }
  check(outside == 0, "%s: %u shots of published frames started outside their window", run,
        outside);
}

// One run from reset with the modulator delay moved at the A launches of
// the given pairs. STATUS is read 200 clocks before every A launch and
// compared with the lock state of the loop rules at that launch.
PairCounts grid_run(Env &env, Host &host, const Bank &bank, const std::vector<DelayStep> &steps,
                    uint32_t last_pair, bool outside, const char *run) {
  Setup setup;
  setup.period = 4300;
  setup.bank = bank;
  StartLog starts;
  start_scene(env, host, setup, 25, starts);

  std::map<uint32_t, bool> locked_seen;
  for (uint32_t pair = 0; pair <= last_pair; pair++) {
    uint64_t a_launch = env.grid_point(2 * pair) + env.launch_delay;
    env.run_polling_until(a_launch - 200);
    locked_seen[pair] = env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED;
    env.run_until(a_launch - 1);
    for (const DelayStep &step : steps)
      if (step.pair == pair) env.optics.config.modulator_delay = step.delay;
  }
  env.run_polling_until(env.grid_point(2 * last_pair + 2) + env.launch_delay);
  host.account_pairs();

  PairCounts expected = expected_counts(env, bank, starts);
  std::set<uint32_t> published;
  for (const Frame &frame : env.frames) published.insert(frame.pair);
  compare_counts(env, expected, published, run, outside);
  check_lock_states(expected, locked_seen, run);
  check_frames_inside(env.frames, expected, run);
  double worst = check_pair_phases(env.frames, run);
  ModelResult result = compare_with_model(env, host, false, false);
  check(result.compared == expected.kept.size(), "%s: %u frames compared, %zu kept", run,
        result.compared, expected.kept.size());
  note("%s: %zu frames, B minus A launch phase at most %.4f turn", run, env.frames.size(), worst);
  env.optics.on_launch = nullptr;
  return expected;
}

// N 64, BINS 32, ROUND_TRIP 40 and a locked window of 5 chips. The start
// moves 40 samples earlier at the A of pair 6 (a jump, and W' = 3 from then
// on), returns to 64 samples, 5 chips outside the window, at the A of pair
// 10, and moves to 24 samples again at the A of pair 18.
void test_grid_outside(Env &env) {
  Host host(env);
  Bank bank;
  bank.fibers = 0x24;
  bank.window(6, 32, 0, 40);
  bank.search = 0x04020510;
  const uint32_t back = 10, again = 18;
  PairCounts expected =
      grid_run(env, host, bank, {{6, 24.0}, {back, 64.0}, {again, 24.0}}, 24, true, "outside");
  check(expected.counts[EV_MISSING] == again - back && expected.counts[EV_JUMP] == 1,
        "the model counts %u pairs under event 4 and %u under event 6",
        expected.counts[EV_MISSING], expected.counts[EV_JUMP]);
}

// steps inside the jump tolerance at the A of pair 4: 16 samples later with a
// tolerance of 52 samples, 8 samples earlier with a tolerance of 9
void test_grid_tolerance(Env &env) {
  Host host(env);
  const struct {
    uint32_t search;
    double step;
  } runs[] = {{0x04340810, 16.0}, {0x04090810, -8.0}};
  for (const auto &entry : runs) {
    Bank bank;
    bank.fibers = 0x24;
    bank.search = entry.search;
    char run[60];
    std::snprintf(run, sizeof run, "step %+.0f, tolerance %u", entry.step,
                  entry.search >> 16 & 0xFF);
    PairCounts expected = grid_run(env, host, bank, {{4, 64.0 + entry.step}}, 12, false, run);
    check(expected.moved == 1 && expected.counts[EV_JUMP] == 1,
          "%s: the model moves %u bursts and counts %u pairs under event 6", run, expected.moved,
          expected.counts[EV_JUMP]);
  }
}

// One run from reset, the start moved to `away` samples at the A of pair 4
// and back to MOD_DELAY at the A of pair 8. Timing is locked at pair 4.
// Every burst in between must be missing with its energy, timing must
// unlock at the miss limit, never lock on the moved start and lock again
// once the start is back, and every later pair must be kept.
void away_run(Env &env, const Bank &bank, double away, const char *run) {
  Host host(env);
  const uint32_t step = 4, back = 8, last = 14;
  PairCounts expected = grid_run(env, host, bank, {{step, away}, {back, double(bank.mod_delay)}},
                                 last, true, run);

  const char *check_names[] = {"no", "energy", "peak", "C against S", "half", "segment"};
  unsigned missing = 0, energy_low = 0, found = 0;
  int64_t unlocked = -1;
  for (const auto &entry : expected.verdicts) {
    const mth::TimingVerdict &verdict = entry.second;
    bool outside = std::llabs(verdict.offset) > verdict.window;
    check(!outside || verdict.missing, "%s: the model finds launch %" PRId64 " at L %+" PRId64
          " with its start %" PRId64 " chips from R", run, entry.first, verdict.lag,
          verdict.offset);
    if (entry.first < 2 * int64_t(step) || entry.first >= 2 * int64_t(back)) continue;
    missing += verdict.missing && outside;
    energy_low += verdict.energy_low;
    if (unlocked < 0 && !verdict.locked_at_launch) unlocked = entry.first;
    if (verdict.missing && found < 2) {
      found++;
      note("%s: launch %" PRId64 " missing on the %s check, C %" PRId64 " S %" PRId64
           " H %" PRId64 " %" PRId64 " G %" PRId64 " %" PRId64 ", energy %" PRId64 " chips",
           run, entry.first, check_names[int(verdict.failed)], verdict.peak_chips,
           verdict.spread_chips, verdict.halves[0], verdict.halves[1], verdict.segments[0],
           verdict.segments[1], verdict.energy_chips);
    }
  }
  unsigned limit = bank.search >> 24 & 0xF;
  check(missing == 2 * (back - step) && energy_low == 0,
        "%s: the model finds %u of %u bursts outside the window missing, %u on the energy", run,
        missing, 2 * (back - step), energy_low);
  check(unlocked == 2 * int64_t(step) + limit,
        "%s: the model unlocks before launch %" PRId64 ", expected %" PRId64, run, unlocked,
        2 * int64_t(step) + limit);
  auto relock = expected.verdicts.find(2 * int64_t(back));
  check(relock != expected.verdicts.end() && relock->second.update,
        "%s: the model does not lock at the A of pair %u", run, back);
  check(expected.counts[EV_JUMP] == 0, "%s: the model counts %u pairs under event 6", run,
        expected.counts[EV_JUMP]);
  for (uint32_t pair = step; pair <= last; pair++)
    check(expected.kept.count(pair) == (pair > back), "%s: the model %s pair %u", run,
          pair > back ? "discards" : "keeps", pair);
}

// N 64 at MOD_DELAY 64, the start 45 chips later, where A of 64 has a
// sidelobe of 13 at a shift of 43 chips
void test_sidelobe(Env &env) {
  Bank bank;
  bank.fibers = 0x24;
  bank.window(6, 33, 0, 89);
  away_run(env, bank, 64.0 + 8 * 45, "sidelobe");
}

// N 256 at MOD_DELAY 1088, the start 128 chips earlier, where the first 64
// chips of the code recur up to sign
void test_repeat(Env &env) {
  Bank bank;
  bank.fibers = 0x24;
  bank.window(8, 43, 0, 150);
  bank.mod_delay = 1088;
  away_run(env, bank, 1088.0 - 8 * 128, "repeat");
}
