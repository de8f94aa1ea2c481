#pragma once

// included by tb_top.cpp ahead of its case table, because these cases share
// the scoreboard and the bring-up of that file

// every register at its reset value, with GRID_PERIOD as the first write
// after the reset left it
void check_reset_registers(Env &env, uint32_t grid_period) {
  unsigned wrong = 0;
  for (const RegReset &entry : reset_table(grid_period, true, true)) {
    uint32_t value = env.read(entry.addr);
    if (value != entry.value) wrong++;
    check(value == entry.value, "%s = 0x%08x after a one-clock reset, expected 0x%08x",
          entry.name, value, entry.value);
  }

  // the held delay takes MOD_DELAY in the clock after its reset value
  uint32_t loop_delay = env.read(reg::LOOP_DELAY);
  check(loop_delay == 0 || loop_delay == 64, "LOOP_DELAY = 0x%08x after a one-clock reset",
        loop_delay);
  for (int event = 0; event < EV_COUNT; event++) {
    uint32_t value = env.count(event);
    if (value) wrong++;
    check(value == 0, "COUNT[%d] = %u after a one-clock reset", event, value);
  }

  for (uint32_t word = 0; word < reg::BANK_WORDS; word++) {
    uint32_t staging = env.read(reg::STAGING + 4 * word);
    uint32_t active = env.read(reg::ACTIVE + 4 * word);
    if (staging != BANK_RESET[word] || active != BANK_RESET[word]) wrong++;
    check(staging == BANK_RESET[word] && active == BANK_RESET[word],
          "bank +0x%02x after a one-clock reset: staging 0x%08x, active 0x%08x, expected 0x%08x",
          4 * word, staging, active, BANK_RESET[word]);
  }
  note("registers after the one-clock reset: %u differ from their reset values", wrong);
}

// the interval of a B launch that the scoreboard must see whole, from the
// launch to its last laser window chip and the verdict after it
bool in_b_window(const Env &env, const Bank &bank) {
  if (env.launches.empty()) return false;
  const Launch &launch = env.launches.back();
  int64_t k = env.grid_index(launch.cycle);
  if (k < 0 || !(k & 1)) return false;
  uint64_t end = launch.cycle + bank.mod_delay + 8ull * bank.window_chips(bank.code) + 100;
  return env.cycle < end;
}

enum class ResetPoint { CODE, BURSTS, W_DATA };

const char *point_name(ResetPoint point) {
  switch (point) {
    case ResetPoint::CODE: return "in an A code";
    case ResetPoint::BURSTS: return "with bursts awaiting their responses";
    default: return "with a W beat held";
  }
}

void run_to_point(Env &env, const Bank &bank, ResetPoint point, uint64_t code_clocks) {
  run_to_reset_point(env, point_name(point), [&] {
    if (in_b_window(env, bank)) return false;
    auto *top = env.top.get();
    switch (point) {
      case ResetPoint::CODE:
        return top->o_ao_gate && env.cycle >= env.launches.back().cycle + code_clocks;
      case ResetPoint::BURSTS:
        return env.mem.outstanding() > 0 && !top->o_mem_wvalid && !top->o_mem_awvalid;
      default:
        return top->o_mem_wvalid && !top->i_mem_wready && env.mem.outstanding() > 0;
    }
  });
}

// frames of every segment before the last reset: each frame that entered
// the DMA was read by the host unless it was still in flight at the reset
void check_cut_segments(const Env &env, const DecimationBoard &board, const BoardResult &result,
                        const std::vector<uint64_t> &releases) {
  unsigned read = 0, cut = 0;
  for (const ExpectedFrame &frame : result.frames) {
    auto next = std::upper_bound(releases.begin(), releases.end(), frame.release);
    if (next == releases.end()) continue;
    bool published = false;
    for (const Frame &seen : env.frames)
      published = published || (seen.pair == frame.pair && seen.seen_cycle > frame.release &&
                                 seen.seen_cycle < *next);
    uint64_t entered = board.dma_frames()[frame.dma].cycle;
    if (published) {
      read++;
      continue;
    }
    cut++;
    check(entered + 3 * env.grid_period > *next,
          "pair %u entered the DMA at %" PRIu64 ", %" PRIu64 " clocks before the reset, and "
          "was never read", frame.pair, entered, *next - entered);
  }
  note("frames before the last reset: %u read by the host, %u cut by a reset", read, cut);
}

// the last segment: counters from the reset on against the frames
void check_last_segment(const Env &env, const BoardResult &result, uint64_t release,
                        const std::vector<uint32_t> &end) {
  unsigned expected = 0, read = 0;
  for (const ExpectedFrame &frame : result.frames) expected += frame.release == release;
  for (const Frame &seen : env.frames) read += seen.seen_cycle > release;
  uint32_t dropped = end[EV_RING_FULL] + end[EV_OVERFLOW] + end[EV_WRITE_ERROR];
  note("after the last reset: model %u frames, host read %u, COUNT[0] %u, dropped %u", expected,
       read, end[EV_FRAME], dropped);
  check(end[EV_FRAME] == read, "COUNT[0] %u, host read %u frames", end[EV_FRAME], read);
  check(end[EV_FRAME] + dropped == expected, "%u frames expected, %u published and %u dropped",
        expected, end[EV_FRAME], dropped);
  check(end[EV_REF_FAULT] == 0 && end[EV_LOST_LOCK] == 0 && end[EV_B_WITHOUT_A] == 0,
        "COUNT[1] %u, COUNT[2] %u, COUNT[8] %u after the last reset", end[EV_REF_FAULT],
        end[EV_LOST_LOCK], end[EV_B_WITHOUT_A]);
  check(expected >= 8, "only %u frames after the last reset", expected);
}

// one-clock resets at the given points, each followed by a write and a
// read in the first clock after the release clock, the register check and
// traffic from a fresh setup; every frame goes through the bit-true model
void reset_one_scene(Env &env, const std::vector<ResetPoint> &points) {
  std::mt19937_64 random(env.seed * 53 + 11);
  Setup setup;
  env.optics.rayleigh(0, 63, 300);
  env.optics.config.noise(35, 2.0);
  bring_up(env, setup);
  DecimationBoard board(env);
  board.begin(setup.bank);
  std::vector<uint64_t> releases = {env.release_cycle};
  board.enable();
  env.run_polling(6 * 2 * PERIOD);

  uint64_t code_clocks = 8ull << setup.bank.code;
  for (ResetPoint point : points) {
    env.mem.config.w_ready_percent = point == ResetPoint::W_DATA ? 30 : 100;
    env.mem.config.b_delay_min = point == ResetPoint::BURSTS ? 40 : 2;
    env.mem.config.b_delay_max = point == ResetPoint::BURSTS ? 120 : 6;
    env.run_polling(2 * 2 * PERIOD);
    run_to_point(env, setup.bank, point, 1 + random() % (code_clocks - 2));
    board.reset_with_access(1);
    releases.push_back(env.release_cycle);
    check_reset_registers(env, 1234);
    env.mem.config.w_ready_percent = 100;
    env.mem.config.b_delay_min = 2;
    env.mem.config.b_delay_max = 6;
    board.setup_after_reset(setup);
    board.enable();
    env.run_polling(10 * 2 * PERIOD);
  }

  std::vector<uint32_t> end = account_pairs(env);
  BoardResult result = board.compare();
  check_cut_segments(env, board, result, releases);
  check_last_segment(env, result, releases.back(), end);
  env.print_counts("end");
}

// the block at its default configuration, reset for one clock 5 to 40
// clocks after the first reset with nothing written in between
void test_reset_one_idle(Env &env) {
  std::mt19937_64 random(env.seed * 59 + 5);
  Setup setup;
  env.optics.rayleigh(0, 63, 300);
  env.optics.config.noise(35, 2.0);
  install_frame_check(env, setup.bank);
  env.reset(16);
  uint64_t idle = 5 + random() % 36;
  env.run(idle);
  note("one-clock reset %" PRIu64 " clocks after the first reset", idle);
  env.reset(1);

  access_after_reset(env);
  check_reset_registers(env, 1234);

  // traffic from this reset on, against the model
  env.write_ok(reg::IRQ_ENABLE, setup.irq_enable);
  env.ring_setup(RING_BASE, setup.slots, setup.pages);
  env.write_ok(reg::GRID_PERIOD, setup.period);
  env.write_ok(reg::GRID_OFFSET, setup.offset);
  env.write_ok(reg::GRID_LAUNCH_DELAY, setup.launch_delay);
  env.grid_period = setup.period;
  env.grid_offset = setup.offset;
  env.launch_delay = setup.launch_delay;
  env.stage_bank(setup.bank);
  check(env.commit(), "commit after the one-clock reset refused");
  DecimationBoard board(env);
  board.begin(setup.bank);
  board.enable();
  uint64_t start = env.cycle;
  env.run_polling(16 * 2 * PERIOD);
  check_launches(env, start, env.cycle, setup.bank.code, true);
  std::vector<uint32_t> end = account_pairs(env);
  BoardResult result = board.compare();
  check_last_segment(env, result, env.release_cycle, end);
  env.print_counts("end");
}

void test_reset_one_code(Env &env) { reset_one_scene(env, {ResetPoint::CODE}); }

void test_reset_one_bursts(Env &env) { reset_one_scene(env, {ResetPoint::BURSTS}); }

void test_reset_one_w_data(Env &env) { reset_one_scene(env, {ResetPoint::W_DATA}); }

void test_reset_one_traffic(Env &env) {
  reset_one_scene(env, {ResetPoint::W_DATA, ResetPoint::CODE, ResetPoint::BURSTS,
                        ResetPoint::CODE, ResetPoint::W_DATA});
}
