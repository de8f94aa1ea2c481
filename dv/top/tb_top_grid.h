#pragma once

struct GridResult {
  PairCounts expected;
  StartLog starts;
  std::map<uint32_t, bool> locked_seen;  // TIMING_LOCKED before each A, by pair
  double phase_worst = 0.0;
  unsigned frames = 0;
};

// One run from reset. STATUS is read 200 clocks before every A launch,
// after the burst of the B before it, and compared with the lock state of
// the loop rules at that launch.
GridResult grid_run(Env &env, const Setup &setup, const std::vector<DelayStep> &steps,
                    uint32_t last_pair, bool outside, const char *run) {
  const Bank &bank = setup.bank;
  GridResult result;
  StartLog &starts = result.starts;
  start_scene(env, setup, int(bank.bin_offset + bank.bins) - 1, starts);

  std::map<uint32_t, bool> &locked_seen = result.locked_seen;
  for (uint32_t pair = 0; pair <= last_pair; pair++) {
    uint64_t a_launch = env.grid_point(2 * pair) + env.launch_delay;
    env.run_polling_until(a_launch - 200);
    locked_seen[pair] = env.read(reg::STATUS) & reg::STATUS_TIMING_LOCKED;
    env.run_until(a_launch - 1);
    for (const DelayStep &step : steps)
      if (step.pair == pair) env.optics.config.modulator_delay = step.delay;
  }
  env.run_polling_until(env.grid_point(2 * last_pair + 2) + env.launch_delay);
  account_pairs(env);

  result.expected = expected_counts(env, bank, starts);
  std::set<uint32_t> published;
  for (const Frame &frame : env.frames) published.insert(frame.pair);
  compare_counts(env, result.expected, published, run, outside);

  check_lock_states(result.expected, locked_seen, run);
  result.phase_worst = check_pair_phases(env.frames, run);
  result.frames = unsigned(env.frames.size());
  ModelResult model = compare_with_model(env, bank);
  check(model.compared == result.expected.kept.size(), "%s: %u frames compared, %zu kept", run,
        model.compared, result.expected.kept.size());
  note("%s: %u frames, B minus A launch phase at most %.4f turn", run, result.frames,
       result.phase_worst);
  env.optics.on_launch = nullptr;
  return result;
}

// Reset tolerance and thresholds, MOD_DELAY 64, N 64, BINS 32, ROUND_TRIP 40
// and a locked window of 5 chips. The start moves 40 samples earlier at the
// A of pair 6, which is a jump, and R becomes 24, so
// W' = min(W, N - 56, floor(R / 8)) = 3. At the A of pair 10 it returns to
// 64 samples, 5 chips after the prediction and outside the window, and at
// the A of pair 18 it moves to 24 samples again.
void test_grid_outside(Env &env) {
  Setup setup;
  setup.bank.window(6, 32, 0, 40);
  setup.bank.search = 0x04020510;
  const uint32_t back = 10, again = 18, last = 24;
  GridResult result =
      grid_run(env, setup, {{6, 24.0}, {back, 64.0}, {again, 24.0}}, last, true, "outside");
  const PairCounts &expected = result.expected;

  // the bursts outside the window, as the loop rules give them
  unsigned missing = 0;
  int64_t unlocked = -1;
  for (const auto &entry : expected.verdicts) {
    if (entry.first < 2 * int64_t(back) || entry.first >= 2 * int64_t(again)) continue;
    missing += entry.second.missing;
    if (unlocked < 0 && !entry.second.locked_at_launch) unlocked = entry.first;
  }
  unsigned limit = setup.bank.search >> 24 & 0xF;
  check(missing == 2 * (again - back), "the model finds %u of %u bursts missing", missing,
        2 * (again - back));
  check(unlocked == 2 * int64_t(back) + limit, "the model unlocks before launch %" PRId64
        ", expected %" PRId64, unlocked, 2 * int64_t(back) + limit);
  check(expected.counts[EV_MISSING] == again - back, "the model counts %u pairs under event 4",
        expected.counts[EV_MISSING]);
  check(expected.counts[EV_JUMP] == 1, "the model counts %u pairs under event 6",
        expected.counts[EV_JUMP]);
  check(result.frames >= 10, "only %u frames", result.frames);
}

// Steps inside the jump tolerance at the A of pair 4: 16 samples later with
// a tolerance of 52 samples, and 8 samples earlier with a tolerance of 9.
// Each A is found off its predicted chip while locked, so its pair goes
// under event 6 and timing stays locked.
void test_grid_tolerance(Env &env) {
  const struct {
    uint32_t search;
    double step;
  } runs[] = {{0x04340810, 16.0}, {0x04090810, -8.0}};
  for (const auto &entry : runs) {
    Setup setup;
    setup.bank.search = entry.search;
    char run[60];
    std::snprintf(run, sizeof run, "step %+.0f, tolerance %u", entry.step,
                  entry.search >> 16 & 0xFF);
    const uint32_t step_pair = 4, last = 12;
    GridResult result =
        grid_run(env, setup, {{step_pair, 64.0 + entry.step}}, last, false, run);
    const PairCounts &expected = result.expected;
    check(expected.moved == 1 && expected.counts[EV_JUMP] == 1 &&
              expected.discarded.count(step_pair) && expected.discarded.at(step_pair) == EV_JUMP,
          "%s: the model moves %u bursts and counts %u pairs under event 6", run, expected.moved,
          expected.counts[EV_JUMP]);
    for (const auto &verdict : expected.verdicts)
      check(verdict.first == 0 || verdict.second.locked_at_launch,
            "%s: the model unlocks before launch %" PRId64, run, verdict.first);
    check(result.frames >= last - 2, "%s: only %u frames", run, result.frames);
  }
}
