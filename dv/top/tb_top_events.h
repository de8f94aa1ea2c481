#pragma once

// included by tb_top.cpp ahead of its case table, because these cases share
// the boards, the scene and the trigger prediction of that file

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

// records the host has read and not released
uint32_t records_read(const Env &env) {
  uint32_t wrap = 2 * env.event_records;
  return (env.event_producer_seen + wrap - env.event_consumer) % wrap;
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

  void run(uint64_t clocks) {
    uint64_t end = env.cycle + clocks;
    while (env.cycle + 100 < end) {
      env.run_polling(std::min<uint64_t>(end - env.cycle, 300 + random() % longest_wait));
      if (busy_until > env.cycle && records_read(env) + 4 < env.event_records) continue;
      if (busy_until > env.cycle) full_spells++;
      busy_until = 0;
      if (records_read(env) && random() % 4) {
        env.release_records(1 + uint32_t(random() % records_read(env)));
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

// Records published before the group of the latest event burst and not
// yet released by the host. The group in flight is left out, because its
// responses can all be in before its last burst is.
uint32_t records_held(const Env &env) {
  uint32_t wrap = 2 * env.event_records, producer = 0;
  for (size_t index = 0; index + 1 < env.groups.size(); index++) {
    const EventGroup &group = env.groups[index];
    if (!group.cut && !group.error && group.last_response != UINT64_MAX)
      producer = (producer + uint32_t(group.records.size())) % wrap;
  }
  return (producer + wrap - env.event_consumer) % wrap;
}

// EVENT_RECORDS of 16 or 64 with enough triggers that the producer wraps
// its index space four times. Every event burst is also checked against the
// records that the host holds when it arrives.
void event_wrap(Env &env, uint32_t records) {
  Setup setup;
  event_scene(env, setup, 64);
  setup.event_records = records;
  setup.thresholds[0] = zone_levels(120, 40, 5);
  setup.thresholds[1] = zone_levels(140, 50, 4);
  EventRun run(env, setup);
  unsigned overwrites = 0, bursts_near_full = 0;
  auto watch = env.mem.on_burst;
  env.mem.on_burst = [&env, &overwrites, &bursts_near_full, watch](const MemBurst &burst) {
    watch(burst);
    if (!burst.event || !env.event_records) return;
    uint32_t held = records_held(env), first = uint32_t((burst.addr - env.event_base) / 8);
    bursts_near_full += held + 8 >= env.event_records;
    for (uint32_t index = 0; index < held; index++) {
      uint32_t slot = (env.event_consumer + index) % env.event_records;
      bool hit = slot >= first && slot < first + burst.beats;
      if (hit && overwrites++ < 4)
        note("event burst 0x%llx of %u beats over record %u, held by the host (C %u, %u held)",
             (unsigned long long)burst.addr, burst.beats, slot, env.event_consumer, held);
    }
  };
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
  note("event bursts written with at most 8 records free %u", bursts_near_full);
  check(overwrites == 0, "%u records held by the host overwritten", overwrites);
  check(bursts_near_full > 0, "no event burst met a ring with at most 8 records free");
  check(run.events.limited_pairs > 0, "no pair had more triggers than its allowance");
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

// The outputs of every kept pair of a run as the trigger model takes them,
// with the increments of the unwrap arithmetic
struct ModelPair {
  const KeptOutputs *kept = nullptr;
  bool fresh = false;
  std::vector<mth_events::Output> outputs;
};

std::vector<ModelPair> model_pairs(const BoardResult &result) {
  std::vector<ModelPair> pairs;
  std::vector<unsigned> previous;
  for (const KeptOutputs &kept : result.kept_outputs) {
    ModelPair pair;
    pair.kept = &kept;
    pair.fresh = kept.init || previous.size() != kept.outputs.size();
    pair.outputs.resize(kept.outputs.size());
    for (size_t position = 0; position < kept.outputs.size(); position++) {
      mth_events::Output &output = pair.outputs[position];
      output.state = unsigned(position);
      mth_events::d_position(unsigned(position), kept.bank.fibers, output.fiber, output.j);
      output.fade = kept.outputs[position].fade;
      if (!pair.fresh)
        output.d = mth::unwrap_increment(previous[position], kept.outputs[position].phase);
    }
    previous.clear();
    for (const mth::PhaseOut &out : kept.outputs) previous.push_back(out.phase);
    pairs.push_back(pair);
  }
  return pairs;
}

mth_events::PairSettings model_settings(const ModelPair &pair) {
  mth_events::PairSettings settings;
  settings.pair = pair.kept->pair;
  settings.initialization = pair.fresh;
  settings.enable = pair.kept->bank.event_enable();
  settings.zone_shift = pair.kept->bank.event_zone();
  settings.limit = pair.kept->bank.event_limit();
  settings.room = settings.limit;
  return settings;
}

bool same_records(const mth_events::Group &one, const mth_events::Group &other) {
  if (one.records.size() != other.records.size()) return false;
  for (size_t index = 0; index < one.records.size(); index++)
    if (one.records[index].beat != other.records[index].beat) return false;
  return true;
}

mth_events::Thresholds model_table(const Setup &setup, bool swap_fibers) {
  mth_events::Thresholds table;
  for (uint32_t fiber = 0; fiber < 2; fiber++)
    for (uint32_t zone = 0; zone < 64; zone++)
      table.value[swap_fibers ? 1 - fiber : fiber][zone] =
          uint16_t(setup.thresholds[fiber][zone] & THRESHOLD_MAX);
  return table;
}

// Pairs of a run whose records change under another zone size or with the
// tables of the two fibers swapped, from the trigger model with the
// allowance taken as LIMIT. A scene in which they change tells the zones
// apart.
unsigned pairs_that_differ(const BoardResult &result, const Setup &setup, unsigned zone_shift,
                           bool swap_fibers) {
  mth_events::Thresholds table = model_table(setup, false), other = model_table(setup, swap_fibers);
  mth_events::Triggers own, changed;
  unsigned differ = 0;
  for (const ModelPair &pair : model_pairs(result)) {
    mth_events::PairSettings settings = model_settings(pair);
    mth_events::Group expected = own.evaluate(settings, pair.outputs, table);
    settings.zone_shift = zone_shift;
    differ += !same_records(expected, changed.evaluate(settings, pair.outputs, other));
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

// EVENT.ENABLE committed on, off and on again while pairs run. A commit of
// EVENT alone keeps the layout epoch and takes effect at the next pair
// boundary, so the last pair before each boundary follows the old bank and
// the first pair after it the new one. Under ENABLE 0 no burst is written
// and counters 14 to 16 stay, while the armed bits follow the hysteresis.
void test_event_enable_commit(Env &env) {
  Setup setup;
  event_scene(env, setup, 64);
  setup.bank.event = event_field(false, 2, 64);
  setup.thresholds[0] = zone_levels(200, 60, 5);
  setup.thresholds[1] = zone_levels(220, 70, 4);
  EventRun run(env, setup);
  run.board.enable();
  env.run_polling(4 * 2 * PERIOD);
  uint64_t delay = run.output_delay();
  check(delay > 0, "no pair reached mth_phase");

  const int events[] = {EV_EVENT_GROUP, EV_EVENT_ERROR, EV_EVENT_LIMIT};
  auto counts = [&] {
    std::vector<uint64_t> values;
    for (int event : events) values.push_back(env.count(event));
    values.push_back(env.event_bursts);
    return values;
  };
  std::vector<uint64_t> quiet_from;
  for (bool enable : {true, false, true}) {
    if (enable && !quiet_from.empty())
      check(counts() == quiet_from, "counters 14 to 16 or event bursts moved with ENABLE 0");
    Bank bank = setup.bank;
    bank.event = event_field(enable, 2, 64);
    check(run.board.commit(bank), "commit of EVENT.ENABLE %d refused", enable);
    uint32_t first = run.board.pair_at(env.cycle);
    while (first > 0 && run.board.bank_of_pair(first - 1).event_enable() == enable) first--;
    note("EVENT.ENABLE %d from pair %u", enable, first);

    // the first pair under ENABLE 0 has been evaluated and the group of
    // the pair before it has been answered
    uint64_t first_output = env.grid_point(2ull * first + 1) + env.launch_delay + delay;
    env.run_polling_until(first_output + 800);
    if (!enable) quiet_from = counts();
    env.run_polling(4 * 2 * PERIOD);
  }
  run.finish();

  // around each boundary the pair before and the pair after follow their
  // own banks, with records where the bank enables them
  std::set<uint32_t> with_group;
  for (const EventGroup &group : env.groups) with_group.insert(group.pair);
  uint32_t last = run.board_result.kept_outputs.empty() ? 0 : run.board_result.kept_outputs.back().pair;
  unsigned boundaries = 0;
  for (uint32_t pair = 1; pair <= last; pair++) {
    bool before = run.board.bank_of_pair(pair - 1).event_enable();
    bool after = run.board.bank_of_pair(pair).event_enable();
    if (!after)
      check(!with_group.count(pair), "pair %u has a group under EVENT.ENABLE 0", pair);
    if (before == after) continue;
    boundaries++;
    note("boundary at pair %u, ENABLE %d to %d: group of pair %u %s, of pair %u %s", pair, before,
         after, pair - 1, with_group.count(pair - 1) ? "written" : "none", pair,
         with_group.count(pair) ? "written" : "none");
    check(with_group.count(before ? pair - 1 : pair), "no group at the ENABLE 1 side of the "
          "boundary at pair %u, the scene must show it", pair);
  }
  check(boundaries == 3, "%u boundaries of EVENT.ENABLE, 3 committed", boundaries);

  // the scene tells the hysteresis under ENABLE 0 apart from armed bits
  // that stand still while disabled, or that are all set when enabled
  mth_events::Thresholds table = model_table(setup, false);
  mth_events::Triggers own, frozen, rearmed;
  unsigned differ_frozen = 0, differ_rearmed = 0;
  bool enabled_before = false;
  for (const ModelPair &pair : model_pairs(run.board_result)) {
    mth_events::PairSettings settings = model_settings(pair);
    mth_events::Group expected = own.evaluate(settings, pair.outputs, table);
    mth_events::Group still;
    if (settings.enable || settings.initialization)
      still = frozen.evaluate(settings, pair.outputs, table);
    if (settings.enable && !enabled_before)
      for (const mth_events::Output &output : pair.outputs) rearmed.set_armed(output.state, true);
    differ_frozen += !same_records(expected, still);
    differ_rearmed += !same_records(expected, rearmed.evaluate(settings, pair.outputs, table));
    enabled_before = settings.enable;
  }
  note("pairs whose records change with armed bits that stand still under ENABLE 0 %u, that are "
       "all set at ENABLE 1 %u", differ_frozen, differ_rearmed);
  check(differ_frozen > 0 && differ_rearmed > 0, "the scene does not tell the hysteresis under "
        "ENABLE 0 apart");
  check(run.events.records >= 20, "only %u records", run.events.records);
  env.print_counts("end");
}

// One held group of a pair and the next pair's first output, the
// response released at a chosen offset from it
struct HeldGroup {
  uint32_t held_pair = 0;
  uint32_t next_pair = 0;
  int offset = 0;
};

// A consumer write that empties a full ring at a chosen offset from the
// first output of a pair, and the clocks in which it was under way
struct ConsumerWrite {
  uint32_t pair = 0;
  int offset = 0;
  uint64_t start = 0;
  uint64_t end = 0;
};

// The allowances that the interface leaves open. First the last response
// of a group is held until a chosen clock around the first output of the
// next pair, then the host lets the ring of 16 records fill and empties it
// with one consumer write at a chosen clock around a first output. Within 8
// clocks of the first output the allowance may take the response or the
// write or not, so the trigger prediction tries both, and the case counts
// how often it did. Further out the allowance is fixed: a response more
// than 8 clocks after the first output, or a write begun that late into a
// full ring, leaves the pair without a group.
void test_event_open_allowance(Env &env) {
  Setup setup;
  event_scene(env, setup, 64);
  setup.event_records = 16;
  setup.thresholds[0] = zone_levels(160, 40, 5);
  setup.thresholds[1] = zone_levels(180, 50, 4);
  EventRun run(env, setup);
  run.board.enable();
  env.run_polling(4 * 2 * PERIOD);
  uint64_t delay = run.output_delay();
  check(delay > 0, "no pair reached mth_phase");
  note("first output %" PRIu64 " clocks after the B launch", delay);
  auto first_output = [&](uint32_t pair) {
    return env.grid_point(2ull * pair + 1) + env.launch_delay + delay;
  };
  auto next_pair = [&](uint64_t after) {
    uint32_t pair = run.board.pair_at(env.cycle);
    while (pair > 0 && first_output(pair - 1) > after) pair--;
    while (first_output(pair) < after) pair++;
    return pair;
  };

  uint64_t hold_from = UINT64_MAX, release_at = 0;
  env.mem.hold_responses = [&](const MemBurst &burst) {
    return burst.event && burst.aw_cycle >= hold_from && env.cycle < release_at;
  };
  const int offsets[] = {-14, -11, -9, -7, -5, -4, -3, -2, -1, 0, 1,
                         2,   3,   4,  5,  6,  7,  9,  11, 14, 18};
  std::vector<HeldGroup> held;
  for (int offset : offsets) {
    uint32_t pair = next_pair(env.cycle + 100);
    hold_from = env.cycle;
    release_at = first_output(pair + 1) + offset;
    held.push_back({pair, pair + 1, offset});
    env.run_polling_until(first_output(pair + 1) + 600);
  }
  env.mem.hold_responses = nullptr;

  const int write_offsets[] = {-16, -12, -9, -7, -5, -3, -2, -1, 0, 1, 2, 4, 6, 9, 12, 16};
  std::vector<ConsumerWrite> writes;
  env.release_events = false;
  for (int offset : write_offsets) {
    uint64_t limit = env.cycle + 12 * 2 * PERIOD;
    while (records_read(env) < env.event_records && env.cycle < limit) env.run_polling(200);
    check(records_read(env) == env.event_records, "ring not filled by the pairs (%u of %u records)",
          records_read(env), env.event_records);
    uint32_t pair = next_pair(env.cycle + 200);
    env.run_polling_until(first_output(pair) + offset);
    env.release_records(records_read(env));
    writes.push_back({pair, offset, env.consumer_writes.back().start, env.consumer_writes.back().end});
    env.run_polling_until(first_output(pair) + 600);
  }
  env.release_events = true;
  run.finish();

  std::map<uint32_t, const EventGroup *> group_of;
  for (const EventGroup &group : env.groups)
    if (!group.cut) group_of[group.pair] = &group;
  std::map<uint32_t, uint64_t> first_of;
  for (const KeptOutputs &kept : run.board_result.kept_outputs) first_of[kept.pair] = kept.first_clock;

  // each held group against the first output of the next pair
  unsigned open = 0, open_without = 0, late = 0, used = 0;
  for (const HeldGroup &sample : held) {
    auto group = group_of.find(sample.held_pair);
    auto first = first_of.find(sample.next_pair);
    if (group == group_of.end() || first == first_of.end()) {
      note("pair %u without a group or pair %u not kept", sample.held_pair, sample.next_pair);
      continue;
    }
    used++;
    int64_t offset = int64_t(group->second->last_response) - int64_t(first->second);
    bool has_group = group_of.count(sample.next_pair) != 0;
    note("group of pair %u answered %+" PRId64 " clocks from the first output of pair %u "
         "(aimed at %+d): pair %u %s", sample.held_pair, offset, sample.next_pair, sample.offset,
         sample.next_pair, has_group ? "has a group" : "has none");
    if (offset > 8) {
      late++;
      check(!has_group, "pair %u has a group, the group of pair %u was answered %" PRId64
            " clocks after its first output", sample.next_pair, sample.held_pair, offset);
    } else if (offset >= -8) {
      open++;
      open_without += !has_group;
    }
  }
  note("held groups %u, answered within 8 clocks of the next first output %u (%u of them "
       "taken as held), more than 8 clocks after it %u", used, open, open_without, late);

  // each consumer write against the first output of its pair
  unsigned writes_open = 0, writes_without = 0, writes_late = 0;
  for (const ConsumerWrite &write : writes) {
    auto first = first_of.find(write.pair);
    if (first == first_of.end()) {
      note("pair %u not kept", write.pair);
      continue;
    }
    int64_t start = int64_t(write.start) - int64_t(first->second);
    int64_t end = int64_t(write.end) - int64_t(first->second);
    bool has_group = group_of.count(write.pair) != 0;
    note("consumer write %+" PRId64 " to %+" PRId64 " clocks from the first output of pair %u "
         "(aimed at %+d): pair %u %s", start, end, write.pair, write.offset, write.pair,
         has_group ? "has a group" : "has none");
    if (start > 8) {
      writes_late++;
      check(!has_group, "pair %u has a group, the ring was full until a write begun %" PRId64
            " clocks after its first output", write.pair, start);
    } else if (end >= -8) {
      writes_open++;
      writes_without += !has_group;
    }
  }
  note("consumer writes %zu, within 8 clocks of the first output %u (%u of them taken as not "
       "made), begun more than 8 clocks after it %u", writes.size(), writes_open, writes_without,
       writes_late);
  note("allowances left open in the prediction %u, told apart by the records %u",
       run.events.choices, run.events.choices_shown);
  check(open >= 8, "only %u groups answered within 8 clocks of the next first output", open);
  check(late >= 2, "only %u groups answered more than 8 clocks after the next first output", late);
  check(writes_open >= 6, "only %u consumer writes within 8 clocks of the first output",
        writes_open);
  check(writes_late >= 2, "only %u consumer writes begun more than 8 clocks after the first "
        "output", writes_late);
  check(run.events.choices > 0, "the prediction never took an allowance left open");
  check(run.events.choices_shown > 0, "no allowance left open was told apart by the records");
  env.print_counts("end");
}
