#pragma once

// included by tb_top_s.cpp ahead of its case table, because these cases share
// the host, the model comparison and the scene of the reset case

// a table write and a counter read in the first clock after the release
// clock, then every register at its reset value
void access_after_one_clock_reset(Env &env, Host &host) {
  env.host.start_write(sensor_addr(2, 3), sensor_entry(4, 5));
  env.host.start_read(MTH_COUNT(EV_FRAME));
  env.run(1);
  uint64_t waited = 0;
  while ((env.host.write_busy() || env.host.read_busy()) && waited++ < 100) env.run(1);
  check(!env.host.write_busy() && !env.host.read_busy(), "first accesses after reset hang");
  check(env.host.write_resp() == AXI_OKAY, "table write right after reset answered %u",
        env.host.write_resp());
  check(env.host.read_result().data == 0, "frame counter %u right after reset",
        env.host.read_result().data);
  note("first accesses after reset: AW taken %" PRId64 ", W %" PRId64
       " clocks after the release clock",
       int64_t(env.host.aw_cycle - env.release_cycle),
       int64_t(env.host.w_cycle - env.release_cycle));
  check(env.read(sensor_addr(2, 3)) == sensor_entry(4, 5), "first write after reset lost");
  host.shadow.reset();

  struct Expected {
    uint32_t addr;
    uint32_t value;
    const char *name;
  };
  const uint32_t caps = 1u | (MAX_CODE_LOG2 << 4) | (MAX_BINS << 16);
  const Expected resets[] = {
      {MTH_ID, 0x4D544844, "ID"},
      {MTH_CAPS, caps, "CAPS"},
      {MTH_VERSION, RELEASE_VERSION, "VERSION"},
      {REG_LASER_STATUS, 0, "LASER_STATUS"},
      {REG_LASER_FREQ, 0, "LASER_FREQ"},
      {MTH_CONTROL, 0, "CONTROL"},
      {MTH_COMMIT, 0, "COMMIT"},
      {MTH_STATUS, MTH_STATUS_DMA_IDLE, "STATUS"},
      {MTH_IRQ_STATUS, 0, "IRQ_STATUS"},
      {MTH_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {MTH_TIME_SECONDS_SET, 0, "TIME_SECONDS_SET"},
      {MTH_TIME_SECONDS, 0, "TIME_SECONDS"},
      {MTH_LOOP_FREQ, 0, "LOOP_FREQ"},
      {MTH_GRID_PERIOD, 0, "GRID_PERIOD"},
      {MTH_GRID_OFFSET, 0, "GRID_OFFSET"},
      {MTH_GRID_LAUNCH_DELAY, 8, "GRID_LAUNCH_DELAY"},
      {MTH_RING_BASE_LO, 0, "RING_BASE_LO"},
      {MTH_RING_BASE_HI, 0, "RING_BASE_HI"},
      {MTH_RING_SLOTS, 1, "RING_SLOTS"},
      {MTH_RING_SLOT_PAGES, 1, "RING_SLOT_PAGES"},
      {MTH_RING_PRODUCER, 0, "RING_PRODUCER"},
      {MTH_RING_CONSUMER, 0, "RING_CONSUMER"},
      {MTH_EPOCH, 0, "EPOCH"},
      {EVENT_BASE_LO, 0, "EVENT_BASE_LO"},
      {EVENT_BASE_HI, 0, "EVENT_BASE_HI"},
      {EVENT_RECORDS, 8, "EVENT_RECORDS"},
      {EVENT_PRODUCER, 0, "EVENT_PRODUCER"},
      {EVENT_CONSUMER, 0, "EVENT_CONSUMER"},
      {MTH_STAGING + MTH_BANK_FIBERS, 0, "staging FIBERS"},
      {MTH_ACTIVE + MTH_BANK_FIBERS, 0, "active FIBERS"},
      {MTH_STAGING + BANK_LASER, aux::LASER_RESET, "staging LASER"},
      {MTH_ACTIVE + BANK_LASER, aux::LASER_RESET, "active LASER"},
      {MTH_STAGING + BANK_LASER_AVERAGE, LASER_AVERAGE_RESET, "staging LASER_AVERAGE"},
      {MTH_ACTIVE + BANK_LASER_AVERAGE, LASER_AVERAGE_RESET, "active LASER_AVERAGE"},
      {MTH_STAGING + BANK_DECIMATE_PAIRS, 1, "staging DECIMATE_PAIRS"},
      {MTH_ACTIVE + BANK_DECIMATE_PAIRS, 1, "active DECIMATE_PAIRS"},
      {MTH_STAGING + BANK_DECIMATE_BINS, 1, "staging DECIMATE_BINS"},
      {MTH_ACTIVE + BANK_DECIMATE_BINS, 1, "active DECIMATE_BINS"},
      {MTH_STAGING + BANK_EVENT, EVENT_RESET, "staging EVENT"},
      {MTH_ACTIVE + BANK_EVENT, EVENT_RESET, "active EVENT"},
  };
  unsigned wrong = 0;
  for (const Expected &entry : resets) {
    uint32_t value = env.read(entry.addr);
    if (value != entry.value) wrong++;
    check(value == entry.value, "%s = 0x%08x after a one-clock reset, expected 0x%08x",
          entry.name, value, entry.value);
  }
  for (int event = 0; event < EVENTS; event++) {
    uint32_t value = env.count(event);
    if (value) wrong++;
    check(value == 0, "COUNT[%d] = %u after a one-clock reset", event, value);
  }
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    uint32_t value = env.read(sensors_addr(fiber));
    if (value) wrong++;
    check(value == 0, "SENSORS[%d] = %u after a one-clock reset", fiber, value);
  }
  note("registers after the one-clock reset: %u differ from their reset values", wrong);
}

enum class ResetPoint { WALK, CODE, BURSTS, W_DATA };

const char *point_name(ResetPoint point) {
  switch (point) {
    case ResetPoint::WALK: return "in a sensor walk";
    case ResetPoint::CODE: return "in an A code";
    case ResetPoint::BURSTS: return "with bursts awaiting their responses";
    default: return "with a W beat held";
  }
}

void run_to_point(Env &env, const Bank &bank, ResetPoint point, std::mt19937_64 &random) {
  if (point == ResetPoint::WALK) {
    // the walk follows the end of a B window, as in the reset case
    uint64_t k = (env.cycle - env.origin - env.grid_offset) / env.grid_period + 2;
    if (k % 2 == 0) k++;
    uint64_t b_launch = env.grid_point(k) + env.launch_delay;
    uint64_t into = 1000 + random() % 1000;
    env.run_polling_until(b_launch + 8 * (bank.round_trip + 256) + into);
    note("one-clock reset at %" PRIu64 " %s, %" PRIu64 " clocks after a B launch", env.cycle,
         point_name(point), env.cycle - b_launch);
    return;
  }

  uint64_t code_clocks = 8ull << bank.code;
  uint64_t into = 1 + random() % (code_clocks - 2);
  run_to_reset_point(env, point_name(point), [&] {
    auto *top = env.top.get();
    switch (point) {
      case ResetPoint::CODE:
        return top->o_ao_gate && !env.launches.empty() &&
               !(env.grid_index(env.launches.back().cycle) & 1) &&
               env.cycle >= env.launches.back().cycle + into;
      case ResetPoint::BURSTS:
        return env.mem.outstanding() > 0 && !top->o_mem_wvalid && !top->o_mem_awvalid;
      default:
        return top->o_mem_wvalid && !top->i_mem_wready && env.mem.outstanding() > 0;
    }
  });
}

// Rounds of traffic, each ended by a one-clock reset at its point, and a
// last round that is drained and accounted. Every frame of a round goes
// through the bit-true model before its reset. With idle set, the first
// reset is followed by 5 to 40 idle clocks and a one-clock reset.
void reset_one_scene(Env &env, const std::vector<ResetPoint> &points, bool idle) {
  Host host(env);
  Setup setup = reset_setup();
  Bank &bank = setup.bank;
  std::mt19937_64 random(env.seed * 61 + 13);
  add_reset_reflectors(env, bank, random);
  env.optics.config.noise(35, 2.0);
  env.record_samples = true;

  if (idle) {
    env.reset(16);
    uint64_t clocks = 5 + random() % 36;
    env.run(clocks);
    note("one-clock reset %" PRIu64 " clocks after the first reset", clocks);
    env.reset(1);
    access_after_one_clock_reset(env, host);
  }

  unsigned compared = 0;
  for (size_t round = 0; round <= points.size(); round++) {
    host.bring_up(setup, round == 0 && !idle);
    forget_history(env, host);
    load_reset_tables(host, bank, random, 120 + uint32_t(random() % 137));
    check(host.commit_bank(bank), "commit refused in round %zu", round);
    start(host, 6);
    env.run_polling(6 * 2 * setup.period);
    if (round == points.size()) break;

    ResetPoint point = points[round];
    env.mem.config.w_ready_percent = point == ResetPoint::W_DATA ? 30 : 100;
    env.mem.config.b_delay_min = point == ResetPoint::BURSTS ? 40 : 2;
    env.mem.config.b_delay_max = point == ResetPoint::BURSTS ? 120 : 6;
    run_to_point(env, bank, point, random);
    check(env.frames.size() >= 3, "round %zu: only %zu frames", round, env.frames.size());
    compared += compare_with_model(env, host, true, false).compared;
    env.reset(1);
    env.mem.config.w_ready_percent = 100;
    env.mem.config.b_delay_min = 2;
    env.mem.config.b_delay_max = 6;
    access_after_one_clock_reset(env, host);
  }

  std::vector<uint32_t> end = host.account_pairs();
  check(env.frames.size() == end[EV_FRAME], "host read %zu frames, counter %u",
        env.frames.size(), end[EV_FRAME]);
  check(end[EV_B_WITHOUT_A] == 0 && end[EV_A_WITHOUT_B] == 0 && end[EV_REF_FAULT] == 0 &&
            end[EV_LOST_LOCK] == 0,
        "after the last reset: COUNT[1] %u, COUNT[2] %u, COUNT[8] %u, COUNT[9] %u",
        end[EV_REF_FAULT], end[EV_LOST_LOCK], end[EV_B_WITHOUT_A], end[EV_A_WITHOUT_B]);
  ModelResult last = compare_with_model(env, host, true, false);
  compared += last.compared;
  check(last.compared >= 8, "only %u frames after the last reset", last.compared);
  note("frames against the model over %zu rounds: %u", points.size() + 1, compared);
  host.summary();
  env.print_counts("end");
}

void test_reset_one_idle(Env &env) { reset_one_scene(env, {}, true); }

void test_reset_one_walk(Env &env) { reset_one_scene(env, {ResetPoint::WALK}, false); }

void test_reset_one_traffic(Env &env) {
  reset_one_scene(env, {ResetPoint::CODE, ResetPoint::BURSTS, ResetPoint::WALK, ResetPoint::W_DATA},
                  false);
}
