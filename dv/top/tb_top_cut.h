#pragma once

#include "top_cut.h"

// included by tb_top.cpp after the event cases, for the setup, the bring-up
// and the frame checks of that file

const std::vector<CutSpot> CUT_SPOTS = {
    {"A early", false, 20, 28},  {"B late", true, 480, 504},  {"A middle", false, 240, 272},
    {"B early", true, 20, 28},   {"A late", false, 480, 504}, {"B middle", true, 240, 272},
};

// Resyncs whose first launch restarts the generator inside an A or a B code,
// early, in the middle and late, with timing locked. Each frame that reaches
// the DMA is compared with the model word for word, and every counter with
// the pairing rules of the model.
void run_cut(Env &env, uint32_t bins) {
  Setup setup;
  setup.bank.bins = bins;
  GridSetting first{PERIOD, OFFSET, LAUNCH_DELAY};
  CutPlan plan(CLOCKS_PER_SECOND, setup.bank.spacing(), first, CUT_SPOTS);
  check(plan.found, "no grid places every cut");
  if (!plan.found) return;
  setup.period = plan.grids[0].period;
  env.optics.reflector(0, Complex(2000, 0));
  env.optics.config.noise(30, 4.0);
  env.optics.config.if_offset_hz = -40e3;
  env.record_samples = true;
  bring_up(env, setup);
  env.enable_at_next_pps();
  env.run_polling(20 * 2 * setup.period);
  check(env.read(reg::STATUS) & reg::STATUS_TIMING_LOCKED, "timing not locked after 20 pairs");

  mth::BitModel model(mth::Variant::D);
  mth::Config config = model_config(setup.bank);
  mth::SampleSource source = [&env](uint64_t clock, int lane) -> int {
    uint64_t index = clock + env.release_cycle;
    return index < env.samples.size() ? env.samples[index][lane] : 0;
  };
  unsigned compared = 0, wrong_words = 0;
  auto segment = [&](const std::set<uint32_t> &pairs, uint32_t first_pair) {
    for (const auto &entry : env.dma_words) {
      uint32_t pair = entry.first;
      check(pairs.count(pair) || pair < first_pair, "pair %u reached the DMA, the model drops it",
            pair);
      auto header = env.dma_header_fields.find(pair);
      mth::PairControl control;
      if (header == env.dma_header_fields.end() || !pair_control(env, header->second, control)) {
        check(false, "pair %u: no header or launches for the model", pair);
        model.lose_unwrap_state();
        continue;
      }
      mth::Frame predicted = model.frame(source, control, config);
      unsigned wrong = 0;
      for (size_t index = 0; index < entry.second.size(); index++) {
        uint32_t expected = index < predicted.body.size() ? predicted.body[index] : 0;
        if (entry.second[index] == expected) continue;
        if (wrong_words + wrong < 5)
          note("pair %u output %zu: 0x%08x, model 0x%08x", pair, index, entry.second[index],
               expected);
        wrong++;
      }
      check(predicted.body_known, "pair %u: the model lost the unwrap state", pair);
      check(predicted.body.size() == entry.second.size(), "pair %u: %zu words, model %zu", pair,
            entry.second.size(), predicted.body.size());
      check(predicted.header.flags == header->second.flags, "pair %u: flags 0x%x, model 0x%x",
            pair, header->second.flags, predicted.header.flags);
      wrong_words += wrong;
      compared++;
    }
    for (uint32_t pair : pairs) {
      check(env.dma_words.count(pair), "pair %u gave no frame", pair);
      bool read = false;
      for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++)
        read = read || env.frames[index].pair == pair;
      check(read, "pair %u: frame not published", pair);
    }
    note("origin at %" PRIu64 ": %zu pairs to publish, %zu frames at the DMA", env.origin,
         pairs.size(), env.dma_words.size());
    env.dma_words.clear();
    env.dma_header_fields.clear();
    model.origin();
  };

  CutRun<Env> run(env, plan, setup.bank.code);
  run.mark_base();
  for (size_t index = 0; index < plan.steps.size(); index++) run.cut(index, segment);
  env.run_polling(20 * 2 * env.grid_period);
  run.finish(6 * env.grid_period, segment);
  note("frames compared with the bit-true model %u, wrong words %u", compared, wrong_words);
  check(compared >= 200, "only %u frames compared", compared);
  check(wrong_words == 0, "%u body words differ from the model", wrong_words);
}

void test_cut(Env &env) { run_cut(env, 64); }

// the smallest window from lag 0, whose shot ends would come too close
// after the cut shot's end if they were not held
void test_cut_small(Env &env) { run_cut(env, 2); }
