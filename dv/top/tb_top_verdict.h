#pragma once

// grid of the 512-chip runs, the same margin over the least spacing as PERIOD
constexpr uint32_t PERIOD_512 = 8 * (64 + 512 + 16) + 51;

// One run from reset with the modulator delay of the optics at MOD_DELAY.
// Once timing has locked, the delay steps by the given samples at the A
// launch of pair 6 and stays there. A step of 0 leaves only the first pair
// after reset, whose A is predicted with the reset MOD_DELAY of 64.
// the scene of the runs below: Rayleigh scatter over bins 0 to `last_bin`,
// the modulator delay at MOD_DELAY, the starts of every shot logged, and
// ENABLE set at the next PPS
void start_scene(Env &env, const Setup &setup, int last_bin, StartLog &starts) {
  env.optics.rayleigh(0, last_bin, 300);
  env.optics.config.noise(40, 1.0);
  env.optics.config.modulator_delay = setup.bank.mod_delay;
  env.record_samples = true;
  env.launches.clear();
  env.frames.clear();
  log_starts(env, starts);
  bring_up(env, setup);
  env.enable_at_next_pps();
}

void verdict_run(Env &env, uint32_t code_log2, uint32_t period, uint32_t mod_delay, int step) {
  Setup setup;
  setup.period = period;
  setup.bank.code = code_log2;
  setup.bank.mod_delay = mod_delay;
  StartLog starts;
  start_scene(env, setup, 63, starts);

  const uint32_t step_pair = 6, last_pair = 12;
  uint64_t a_launch = env.grid_point(2 * step_pair) + env.launch_delay;
  env.run_polling_until(a_launch - 200);
  bool locked = env.read(reg::STATUS) & reg::STATUS_TIMING_LOCKED;
  env.run_until(a_launch - 1);
  env.optics.config.modulator_delay = double(int(mod_delay) + step);
  env.run_polling_until(env.grid_point(2 * last_pair) + env.launch_delay);
  account_pairs(env);

  char run[80];
  std::snprintf(run, sizeof run, "N %u, MOD_DELAY %u, step %+d", 1u << code_log2, mod_delay, step);
  check(locked, "%s: timing not locked before the step", run);
  PairCounts expected = expected_counts(env, setup.bank, starts);
  std::set<uint32_t> published;
  for (const Frame &frame : env.frames) published.insert(frame.pair);
  compare_counts(env, expected, published, run);
  check(expected.counts[EV_JUMP] == (step != 0), "%s: the model counts %u jumps", run,
        expected.counts[EV_JUMP]);
  ModelResult result = compare_with_model(env, setup.bank);
  check(result.compared == expected.kept.size(), "%s: %u frames compared, %zu kept", run,
        result.compared, expected.kept.size());
  env.optics.on_launch = nullptr;
}

// steps of 1 to W' chips, W' = min(SEARCH[15:8], N - 56, MOD_DELAY / 8) = 8
void verdict_steps(Env &env, uint32_t code_log2, uint32_t period, uint32_t mod_delay,
                   int direction) {
  for (int chips = 1; chips <= 8; chips++)
    verdict_run(env, code_log2, period, mod_delay, direction * 8 * chips);
}

void test_verdict_later(Env &env) { verdict_steps(env, 6, PERIOD, 64, +1); }

void test_verdict_later_512(Env &env) { verdict_steps(env, 9, PERIOD_512, 64, +1); }

// MOD_DELAY 72 keeps the start of the 8-chip step on a sample after the launch
void test_verdict_earlier(Env &env) { verdict_steps(env, 6, PERIOD, 72, -1); }

void test_verdict_earlier_512(Env &env) { verdict_steps(env, 9, PERIOD_512, 72, -1); }

// MOD_DELAY and the modulator delay of 12 to 16 chips from reset
void test_verdict_start(Env &env) {
  for (uint32_t mod_delay = 96; mod_delay <= 128; mod_delay += 8)
    verdict_run(env, 6, PERIOD, mod_delay, 0);
}
