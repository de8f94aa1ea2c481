#pragma once

// Event trigger cases of the event ring wrap, the zones, the enable commits
// and the allowances that the interface leaves open. The file is included by
// tb_top.cpp ahead of its case table, because the cases share its boards,
// scene and trigger prediction.

// |d| of every output from one pair to the next at mth_phase, by quantile
void note_increments(const DecimationBoard &board) {
  std::vector<unsigned> sizes;
  const std::vector<PhaseFrame> &frames = board.phase_frames();
  for (size_t index = 1; index < frames.size(); index++) {
    const PhaseFrame &previous = frames[index - 1], &current = frames[index];
    if (previous.outputs.size() != current.outputs.size()) continue;
    for (size_t position = 0; position < current.outputs.size(); position++)
      sizes.push_back(unsigned(std::abs(
          mth::unwrap_increment(previous.outputs[position].phase, current.outputs[position].phase))));
  }
  std::sort(sizes.begin(), sizes.end());
  if (sizes.empty()) return;
  note("output |d|: 25%% %u, median %u, 75%% %u, 90%% %u, 99%% %u of %zu", sizes[sizes.size() / 4],
       sizes[sizes.size() / 2], sizes[sizes.size() * 3 / 4], sizes[sizes.size() * 9 / 10],
       sizes[sizes.size() * 99 / 100], sizes.size());
}

// The host reads the records as they are published and releases them in
// batches of its own size and at its own pace, so the room that each pair
// finds varies. Now and then it is busy and lets the ring fill up to a few
// records before it releases any.
struct PacedHost {
  PacedHost(Env &env, uint64_t seed, uint64_t longest_wait)
      : env(env), random(seed), longest_wait(longest_wait) {
    env.release_events = false;
  }

  uint32_t held() const {
    uint32_t wrap = 2 * env.event_records;
    return (env.event_producer_seen + wrap - env.event_consumer) % wrap;
  }

  void run(uint64_t clocks) {
    uint64_t end = env.cycle + clocks;
    while (env.cycle + 100 < end) {
      env.run_polling(std::min<uint64_t>(end - env.cycle, 300 + random() % longest_wait));
      if (busy_until > env.cycle && held() + 4 < env.event_records) continue;
      if (busy_until > env.cycle) full_spells++;
      busy_until = 0;
      if (held() && random() % 4) {
        env.release_records(1 + uint32_t(random() % held()));
        releases++;
      }
      if (random() % 3 == 0) busy_until = env.cycle + 16 * PERIOD;
    }
    env.run_polling_until(end);
  }

  Env &env;
  std::mt19937_64 random;
  uint64_t longest_wait;
  uint64_t busy_until = 0;
  unsigned releases = 0;
  unsigned full_spells = 0;  // busy spells that ended with the ring nearly full
};

// times the producer index read by the host went back past 2R - 1 to 0
unsigned producer_wraps(const Env &env) {
  unsigned wraps = 0;
  uint32_t previous = 0;
  for (const auto &read : env.producer_reads) {
    if (read.value < previous) wraps++;
    previous = read.value;
  }
  return wraps;
}

// EVENT_RECORDS of 16 or 64 with enough triggers that the producer wraps
// its index space at least three times
void event_wrap(Env &env, uint32_t records) {
  Setup setup;
  event_scene(env, setup, 64);
  setup.event_records = records;
  setup.thresholds[0] = zone_levels(120, 40, 5);
  setup.thresholds[1] = zone_levels(140, 50, 4);
  EventRun run(env, setup);
  run.board.enable();
  PacedHost host(env, env.seed * 31 + records, 250ull * records);
  const uint32_t wrap = 2 * records;
  unsigned pairs = 0;
  while (env.published.size() < 4 * wrap + records / 2 && pairs++ < 80) host.run(2 * PERIOD);
  note_increments(run.board);
  run.finish();
  unsigned wraps = producer_wraps(env);
  note("R %u: %zu records read by the host, EVENT_PRODUCER wrapped %u times, %u releases, "
       "%u times the ring nearly full, %u pairs run",
       records, env.published.size(), wraps, host.releases, host.full_spells, pairs);
  unsigned across = 0;
  for (const EventGroup &group : env.groups)
    across += group.first_index + group.records.size() > records;
  note("groups that run past the end of the ring %u", across);
  check(wraps >= 4, "EVENT_PRODUCER wrapped %u times, the case wants 4", wraps);
  check(env.published.size() >= 4 * wrap, "%zu records for 4 wraps of %u indexes",
        env.published.size(), wrap);
  check(across >= 2, "only %u groups run past the end of the ring", across);
  check(run.events.limited_pairs > 0, "no pair found less room than it had triggers");
  env.print_counts("end");
}

void test_event_wrap_16(Env &env) { event_wrap(env, 16); }
void test_event_wrap_64(Env &env) { event_wrap(env, 64); }

// thresholds of one fiber that differ from zone to zone within every run of
// 8 zones, in an order of their own for each fiber
std::vector<uint32_t> distinct_levels(uint32_t fiber, uint32_t lowest, uint32_t step) {
  std::vector<uint32_t> levels;
  for (uint32_t zone = 0; zone < 64; zone++) levels.push_back(lowest + step * ((5 * zone + 3 * fiber) % 8));
  return levels;
}

// Records of the kept pairs of a run under other zones or tables, from the
// trigger model with the allowance taken as LIMIT. Pairs whose records
// differ from those of the bank's own zones show that the scene tells the
// zones apart.
unsigned pairs_that_differ(const BoardResult &result, const Setup &setup, unsigned zone_shift,
                           bool swap_fibers) {
  mth_events::Thresholds table, other;
  for (uint32_t fiber = 0; fiber < 2; fiber++)
    for (uint32_t zone = 0; zone < 64; zone++) {
      table.value[fiber][zone] = uint16_t(setup.thresholds[fiber][zone] & THRESHOLD_MAX);
      other.value[swap_fibers ? 1 - fiber : fiber][zone] = table.value[fiber][zone];
    }
  mth_events::Triggers own, changed;
  std::vector<unsigned> previous;
  unsigned differ = 0;
  for (const KeptOutputs &kept : result.kept_outputs) {
    std::vector<mth_events::Output> outputs(kept.outputs.size());
    bool fresh = kept.init || previous.size() != outputs.size();
    for (size_t position = 0; position < outputs.size(); position++) {
      mth_events::Output &output = outputs[position];
      output.state = unsigned(position);
      mth_events::d_position(unsigned(position), kept.bank.fibers, output.fiber, output.j);
      output.fade = kept.outputs[position].fade;
      if (!fresh) output.d = mth::unwrap_increment(previous[position], kept.outputs[position].phase);
    }
    previous.clear();
    for (const mth::PhaseOut &out : kept.outputs) previous.push_back(out.phase);
    mth_events::PairSettings settings;
    settings.pair = kept.pair;
    settings.initialization = fresh;
    settings.enable = kept.bank.event_enable();
    settings.zone_shift = kept.bank.event_zone();
    settings.limit = kept.bank.event_limit();
    settings.room = kept.bank.event_limit();
    mth_events::Group expected = own.evaluate(settings, outputs, table);
    settings.zone_shift = zone_shift;
    mth_events::Group wrong = changed.evaluate(settings, outputs, other);
    bool same = expected.records.size() == wrong.records.size();
    for (size_t index = 0; same && index < expected.records.size(); index++)
      same = expected.records[index].beat == wrong.records[index].beat;
    differ += !same;
  }
  return differ;
}

// EVENT.ZONE of 5 or 15 over 253 outputs a fiber, with a threshold of its
// own in each zone, so that any other zone size or a swap of the fibers'
// tables changes the records
void event_zone(Env &env, uint32_t zone_shift) {
  Setup setup;
  event_scene(env, setup, 64);
  setup.bank.bins = 256;
  setup.bank.round_trip = 256;
  setup.period = 8 * (256 + 64 + 16) + 5;
  setup.bank.event = event_field(true, zone_shift, 64);
  setup.thresholds[0] = distinct_levels(0, 110, 130);
  setup.thresholds[1] = distinct_levels(1, 130, 110);
  env.optics.rayleigh(0, 258, 300);
  env.optics.config.strain_lag = 120;
  EventRun run(env, setup);
  run.board.enable();
  env.run_polling(14 * 2 * setup.period);
  note_increments(run.board);
  run.finish();

  uint32_t outputs = (setup.bank.bins - setup.bank.gauge);
  std::set<uint32_t> zones_seen;
  for (const EventGroup &group : env.groups)
    for (const EventRecord &record : group.records)
      zones_seen.insert(record.fiber * 64 + mth_events::zone_of(record.output, zone_shift));
  uint32_t zones = std::min<uint32_t>(((outputs - 1) >> zone_shift) + 1, 64);
  note("Z %u: %u zones a fiber, %zu zones of the two fibers with records", zone_shift, zones,
       zones_seen.size());
  check(zones_seen.size() == 2 * zones, "records in %zu of the %u zones", zones_seen.size(),
        2 * zones);

  // every other zone size that groups the outputs differently, and the
  // tables of the two fibers swapped
  std::string figures;
  for (uint32_t other = 0; other < 16; other++) {
    if (other == zone_shift || (outputs - 1) >> std::min(other, zone_shift) == 0) continue;
    if (std::min(other, zone_shift) >= 8) continue;
    unsigned differ = pairs_that_differ(run.board_result, setup, other, false);
    figures += " " + std::to_string(other) + ":" + std::to_string(differ);
    check(differ > 0, "Z %u gives the records of Z %u", other, zone_shift);
  }
  unsigned swapped = pairs_that_differ(run.board_result, setup, zone_shift, true);
  note("pairs whose records change under another Z:%s, with the fiber tables swapped %u",
       figures.c_str(), swapped);
  check(swapped > 0, "the fiber tables swapped give the same records");
  check(run.events.records >= 100, "only %u records", run.events.records);
  env.print_counts("end");
}

void test_event_zone_5(Env &env) { event_zone(env, 5); }
void test_event_zone_15(Env &env) { event_zone(env, 15); }
