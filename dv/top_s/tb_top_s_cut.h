#pragma once

#include "top_cut.h"

// included by tb_top_s.cpp after the event cases, for the host, the tables
// and the model set-up of that file

const std::vector<CutSpot> CUT_SPOTS = {
    {"B middle", true, 240, 272}, {"A early", false, 20, 28},  {"B late", true, 480, 504},
    {"A middle", false, 240, 272}, {"B early", true, 20, 28}, {"A late", false, 480, 504},
};

// Resyncs whose first launch restarts the generator inside an A or a B code,
// early, in the middle and late, with timing locked. Every published frame is
// compared with the model word for word, and every counter with the pairing
// rules of the model.
void test_cut(Env &env) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.fibers = 0xFF;
  GridSetting first{WALK_CLOCKS, setup.offset, setup.launch_delay};
  CutPlan plan(CLOCKS_PER_SECOND, std::max(bank.spacing(), WALK_CLOCKS), first, CUT_SPOTS);
  check(plan.found, "no grid places every cut");
  if (!plan.found) return;
  setup.period = plan.grids[0].period;
  env.optics.config.noise(35, 3.0);
  env.optics.config.if_offset_hz = -40e3;
  env.record_samples = true;
  host.bring_up(setup);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 0, std::polar(1500.0, 0.7 * fiber), bank);
    host.load_fiber(fiber, bitmap, {{0, 0}});
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 10);
  check(env.read(MTH_STATUS) & MTH_STATUS_TIMING_LOCKED, "timing not locked after 10 pairs");

  mth::BitModel model(mth::Variant::S);
  mth::SampleSource source = [&env](uint64_t clock, int lane) -> int {
    uint64_t index = clock + env.release_cycle;
    return index < env.samples.size() ? env.samples[index][lane] : 0;
  };
  unsigned compared = 0, wrong_words = 0;
  auto segment = [&](const std::set<uint32_t> &pairs, uint32_t first_pair) {
    std::set<uint32_t> published;
    for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++) {
      const Frame &frame = env.frames[index];
      published.insert(frame.pair);
      check(pairs.count(frame.pair) || frame.pair < first_pair,
            "pair %u published, the model drops it", frame.pair);
      const Snapshot *snapshot = snapshot_of(host, frame);
      mth::PairControl control;
      if (!snapshot || !pair_control(env, frame, control)) {
        check(false, "pair %u: no bank or launches for the model", frame.pair);
        model.lose_unwrap_state();
        continue;
      }
      mth::Config config = model_config(*snapshot, frame.epoch, frame.layout_epoch);
      mth::Frame predicted = model.sensor_frame(source, control, config, model_tables(snapshot->tables));
      unsigned wrong = 0;
      for (size_t word = 0; word < frame.body.size(); word++) {
        uint32_t expected = word < predicted.body.size() ? predicted.body[word] : 0;
        if (frame.body[word] == expected) continue;
        if (wrong_words + wrong < 5)
          note("pair %u output %zu: 0x%08x, model 0x%08x", frame.pair, word, frame.body[word],
               expected);
        wrong++;
      }
      check(predicted.body_known, "pair %u: the model lost the unwrap state", frame.pair);
      check(predicted.body.size() == frame.body.size(), "pair %u: %zu words, model %zu",
            frame.pair, frame.body.size(), predicted.body.size());
      check(predicted.header.flags == frame.flags, "pair %u: flags 0x%x, model 0x%x", frame.pair,
            frame.flags, predicted.header.flags);
      wrong_words += wrong;
      compared++;
    }
    for (uint32_t pair : pairs) check(published.count(pair), "pair %u gave no frame", pair);
    note("origin at %" PRIu64 ": %zu pairs to publish, %zu frames published", env.origin,
         pairs.size(), published.size());
    model.origin();
  };

  CutRun<Env> run(env, plan, bank.code);
  run.mark_base();
  for (size_t index = 0; index < plan.steps.size(); index++) run.cut(index, segment);
  env.run_polling(10 * 2 * env.grid_period);
  run.finish(6 * env.grid_period + WALK_CLOCKS, segment);
  note("frames compared with the bit-true model %u, wrong words %u", compared, wrong_words);
  check(compared >= 80, "only %u frames compared", compared);
  check(wrong_words == 0, "%u body words differ from the model", wrong_words);
  host.summary();
}
