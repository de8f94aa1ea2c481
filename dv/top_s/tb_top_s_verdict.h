#pragma once

// One run from reset with the modulator delay of the optics at MOD_DELAY,
// two fibers with three sensors each. Once timing has locked, the delay
// steps by the given samples at the A launch of pair 6 and stays there. A
// step of 0 leaves only the first pair after reset, whose A is predicted
// with the reset MOD_DELAY of 64.
void verdict_run(Env &env, Host &host, uint32_t mod_delay, int step) {
  Setup setup;
  setup.period = 4300;
  Bank &bank = setup.bank;
  bank.fibers = 0x24;
  bank.mod_delay = mod_delay;
  env.optics.clear();
  env.optics.config.noise(40, 1.0);
  env.optics.config.modulator_delay = mod_delay;
  env.record_samples = true;
  forget_history(env, host);
  StartLog starts;
  log_starts(env, starts);
  host.bring_up(setup);
  for (int fiber : {2, 5}) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 12, Complex(300, 0), bank);
    place(env, bitmap, fiber, 37, Complex(0, 250), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 0}, {1, 1}});
  }
  check(host.commit_bank(bank), "commit refused");
  host.mark_base();
  env.enable_at_next_pps();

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
