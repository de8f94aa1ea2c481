#pragma once

#include "origin_plan.h"

// included by tb_top.cpp after the event cases, for the setup, the bring-up
// and the frame checks of that file

// A clean scene has the conditions of the reflector case, so that a pair
// gives exactly one nonzero bin per lane at the pair output: reflectors at
// whole chips, the modulator delay of whole chips, the IF exactly fs/6, no
// noise, and A and B launched a multiple of 6 clocks apart.
struct OriginScene {
  Setup setup;
  std::vector<OriginStep> steps;
  bool clean = false;
  uint32_t pairs_after = 8;
};

// bins at the pair output of every pair against a single reflector at bin 0
void check_single_bin(const Env &env, uint32_t bins) {
  unsigned pairs = 0, bad = 0;
  std::vector<BinSample> frame;
  for (const BinSample &sample : env.bins) {
    if (sample.first) frame.clear();
    frame.push_back(sample);
    if (!sample.last) continue;
    std::vector<unsigned> count(SENSE_LANES, 0);
    std::vector<unsigned> nonzero(SENSE_LANES, 0);
    std::vector<int> last(SENSE_LANES, -1);
    for (const BinSample &bin : frame) {
      if (bin.lane >= SENSE_LANES) continue;
      if (bin.re != 0 || bin.im != 0) {
        nonzero[bin.lane]++;
        last[bin.lane] = int(count[bin.lane]);
      }
      count[bin.lane]++;
    }
    bool good = true;
    for (int lane = 0; lane < SENSE_LANES; lane++)
      good = good && nonzero[lane] == 1 && last[lane] == 0 && count[lane] == bins;
    if (!good && bad < 5)
      note("pair output at %" PRIu64 ": nonzero bins per lane %u %u %u %u, the last at %d %d %d "
           "%d, bins %u",
           sample.cycle, nonzero[0], nonzero[1], nonzero[2], nonzero[3], last[0], last[1],
           last[2], last[3], count[0]);
    pairs++;
    bad += !good;
    frame.clear();
  }
  note("pairs at the pair output %u, with a nonzero bin other than bin 0 or no bin 0 %u", pairs,
       bad);
  check(pairs >= 20, "only %u pairs reached the pair output", pairs);
  check(bad == 0, "%u pairs with a nonzero bin other than bin 0", bad);
}

// With M above 1 the frames of an origin, which the host has read: exactly
// the pairs that end their period, and the pairs of each span in its second
// trailer word. The span of the first frame of an origin starts at pair 0,
// whether or not the A of pair 0 was launched.
void check_spans(Env &env, const std::set<uint32_t> &pairs, uint32_t first_pair,
                 unsigned *spans) {
  std::set<uint32_t> published;
  uint32_t start = 0;
  for (size_t index = env.first_frame_of_origin; index < env.frames.size(); index++) {
    const Frame &frame = env.frames[index];
    published.insert(frame.pair);
    check(pairs.count(frame.pair) || frame.pair < first_pair,
          "pair %u published, the model gives no frame", frame.pair);
    uint32_t span = frame.span & 0xFFF;
    if (frame.pair >= first_pair || first_pair == 0) {
      check(span == frame.pair + 1 - start, "pair %u: PAIRS %u, span from pair %u", frame.pair,
            span, start);
      (*spans)++;
    }
    start = frame.pair + 1;
  }
  for (uint32_t pair : pairs) check(published.count(pair), "pair %u: no frame published", pair);
  note("origin at %" PRIu64 " closed: %zu frames to publish, %zu published", env.origin,
       pairs.size(), published.size());
  env.dma_words.clear();
  env.dma_header_fields.clear();
}

// New origins whose first point falls at chosen places after the last launch
// of the origin before, with timing locked. The launches are compared with
// the launch model clock by clock, each frame that reaches the DMA with the
// bit-true model word for word, and every counter with the models.
void run_origin(Env &env, const OriginScene &scene) {
  const Setup &setup = scene.setup;
  if (scene.clean) {
    env.optics.config.reference_amplitude = 4000;
    env.optics.config.modulator_delay = 64;
    env.optics.config.initial_phase = 0;
    env.record_bins = true;
  } else {
    env.optics.config.noise(30, 4.0);
    env.optics.config.if_offset_hz = -40e3;
  }
  env.optics.reflector(0, Complex(2000, 0));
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
  unsigned compared = 0, wrong_words = 0, spans = 0;
  uint32_t period = setup.bank.decimate_pairs;
  auto segment = [&](const std::vector<LaunchedPair> &expected,
                     const std::map<uint32_t, LaunchedPair> &known, uint32_t first_pair) {
    std::set<uint32_t> pairs;
    for (const LaunchedPair &pair : expected)
      if (pair.pair % period == period - 1) pairs.insert(pair.pair);
    if (period > 1) {
      check_spans(env, pairs, first_pair, &spans);
      return;
    }
    for (const auto &entry : env.dma_words) {
      uint32_t pair = entry.first;
      check(pairs.count(pair) || pair < first_pair, "pair %u reached the DMA, the model drops it",
            pair);
      auto header = env.dma_header_fields.find(pair);
      auto launches = known.find(pair);
      if (header == env.dma_header_fields.end() || launches == known.end()) {
        check(false, "pair %u: no header or no launches of the model", pair);
        model.lose_unwrap_state();
        continue;
      }
      mth::PairControl control =
          model_pair_control(header->second, launches->second, env.release_cycle);
      mth::Frame predicted = model.frame(source, control, config);
      unsigned wrong = 0;
      for (size_t index = 0; index < entry.second.size(); index++) {
        uint32_t word = index < predicted.body.size() ? predicted.body[index] : 0;
        if (entry.second[index] == word) continue;
        if (wrong_words + wrong < 5)
          note("pair %u output %zu: 0x%08x, model 0x%08x", pair, index, entry.second[index], word);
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
    note("origin at %" PRIu64 " closed: %zu pairs to publish, %zu frames at the DMA", env.origin,
         pairs.size(), env.dma_words.size());
    env.dma_words.clear();
    env.dma_header_fields.clear();
    model.origin();
  };

  OriginRun<Env> run(env, setup.bank.code, setup.bank.spacing(), segment);
  run.on_enable = [&env] { env.epoch_expected = env.read(reg::EPOCH); };
  run.pairs_per_period = period;
  run.mark_base();
  for (const OriginStep &step : scene.steps) run.step(step);
  run.finish(scene.pairs_after);
  if (period > 1) {
    note("frames whose span was checked %u", spans);
    check(spans >= 12, "only %u spans checked", spans);
    return;
  }
  note("frames compared with the bit-true model %u, wrong words %u", compared, wrong_words);
  check(compared >= 30, "only %u frames compared", compared);
  check(wrong_words == 0, "%u body words differ from the model", wrong_words);
  if (scene.clean) check_single_bin(env, setup.bank.bins);
}

// Steps are {name, anchor B, chained, settle, stop, stop at, edge at, point
// 0 at, delay}, in clocks after the anchor. With N of 64 and the reset
// window the spacing is 1,152 clocks and a code lasts 512.
OriginScene default_scene() {
  OriginScene scene;
  scene.setup.bank.bins = 64;
  return scene;
}

// inside A codes, early, in the middle and late, and two launch delays that
// put the grid points and the launches on opposite sides of the spacing
void test_origin_in_a(Env &env) {
  OriginScene scene = default_scene();
  scene.steps = {
      {"A early", false, false, 8, Stop::RESYNC, 1, 16, 24, 8},
      {"A middle", false, false, 8, Stop::RESYNC, 1, 200, 256, 40},
      {"after an A, farther with a longer delay", false, false, 8, Stop::RESYNC, 1, 800, 1252, 400},
      {"after an A, closer with a shorter delay", false, false, 8, Stop::RESYNC, 1, 900, 1052, 40},
      {"A late", false, false, 8, Stop::RESYNC, 1, 440, 496, 40},
  };
  run_origin(env, scene);
}

// inside B codes, and after a B within its window: N of 64, 121 bins, a
// round trip of 129 chips and a guard of 16 (spacing 1,672 clocks), a grid
// period of 2,034 with no offset and a delay of 8, the resync handled 36
// clocks after the B and point 0 of the new origin 920 clocks after it
void test_origin_in_b(Env &env) {
  OriginScene scene;
  Bank &bank = scene.setup.bank;
  bank.window(6, 121, 0, 129);
  bank.guard = 16;
  scene.setup.period = 2034;
  scene.setup.offset = 0;
  scene.setup.launch_delay = 8;
  scene.steps = {
      {"B early", true, false, 8, Stop::RESYNC, 1, 16, 24, 8},
      {"B middle", true, false, 8, Stop::RESYNC, 1, 248, 256, 8},
      {"B late", true, false, 8, Stop::RESYNC, 1, 488, 496, 8},
      {"after a B within its window", true, false, 8, Stop::RESYNC, 33, 912, 920, 8},
  };
  run_origin(env, scene);
}

// after a code within its window: N of 128, 25 bins from lag 0, a round trip
// of 33 chips and a guard of 16 (spacing 1,416 clocks), a grid period of
// 1,506, point 0 of the new origin 1,172 clocks after a B and after an A
// whose pairs have one reflector per lane at bin 0
void test_origin_in_window(Env &env) {
  OriginScene scene;
  Bank &bank = scene.setup.bank;
  bank.window(7, 25, 0, 33);
  bank.guard = 16;
  scene.setup.period = 1506;
  scene.clean = true;
  scene.steps = {
      {"after a B within its window", true, false, 8, Stop::RESYNC, 22, 1109, 1172, 8},
      {"after an A within its window", false, false, 8, Stop::RESYNC, 22, 1109, 1172, 8},
  };
  run_origin(env, scene);
}

// N of 64, point 0 of the new origin 88 clocks after the end of an A and of
// a B, inside their reference burst windows
void test_origin_in_window_64(Env &env) {
  OriginScene scene = default_scene();
  scene.steps = {
      {"88 clocks after an A", false, false, 8, Stop::RESYNC, 1, 540, 600, 40},
      {"88 clocks after a B", true, false, 8, Stop::RESYNC, 1, 540, 600, 40},
  };
  run_origin(env, scene);
}

// ENABLE cleared between a grid point and its launch, whose cancelled launch
// must not hold back the next origin, then cleared after a B and set again
// within the spacing: a round trip of 160 chips (spacing 1,920 clocks) and a
// grid period of 2,000
void test_origin_enable(Env &env) {
  OriginScene scene;
  Bank &bank = scene.setup.bank;
  bank.round_trip = 160;
  scene.setup.period = 2000;
  scene.setup.launch_delay = 600;
  scene.steps = {
      {"ENABLE cleared before a launch", true, false, 8, Stop::ENABLE, 1402, 1500, 2100, 40},
      {"ENABLE set again within the spacing", true, false, 8, Stop::ENABLE, 2, 1700, 1760, 40},
  };
  run_origin(env, scene);
}

// two origins inside one A code, then an origin that launches the A of pair
// 0 alone, followed by one whose point 0 is too close, so that its B of pair
// 0 comes after the A of pair 0 of the origin before
void test_origin_two(Env &env) {
  OriginScene scene = default_scene();
  scene.steps = {
      {"first origin inside an A", false, false, 8, Stop::RESYNC, 2, 70, 110, 40},
      {"second origin inside the same A", false, true, 0, Stop::RESYNC, 10, 60, 100, 40},
      {"A of pair 0 alone", true, false, 8, Stop::RESYNC, 2, 1100, 1202, 40},
      {"B of pair 0 after the A of pair 0 before", false, true, 0, Stop::RESYNC, 5, 60, 100, 40},
  };
  run_origin(env, scene);
}

// the smallest window from lag 0 with origins inside A and B codes
void test_origin_small(Env &env) {
  OriginScene scene = default_scene();
  scene.setup.bank.bins = 2;
  scene.steps = {
      {"A early", false, false, 8, Stop::RESYNC, 1, 16, 24, 8},
      {"B late", true, false, 8, Stop::RESYNC, 1, 440, 496, 40},
      {"B early", true, false, 8, Stop::RESYNC, 1, 16, 24, 8},
      {"A late", false, false, 8, Stop::RESYNC, 1, 440, 496, 40},
  };
  run_origin(env, scene);
}

// output periods of 2 pairs, whose spans restart at pair 0 of every origin
// also where the first launch of the origin is the B of pair 0
void test_origin_span(Env &env) {
  OriginScene scene = default_scene();
  scene.setup.bank.decimate_pairs = 2;
  scene.pairs_after = 16;
  scene.steps = {
      {"A early", false, false, 8, Stop::RESYNC, 1, 16, 24, 8},
      {"B late", true, false, 8, Stop::RESYNC, 1, 440, 496, 40},
      {"A of pair 0 alone", true, false, 8, Stop::RESYNC, 2, 1100, 1202, 40},
      {"B of pair 0 after the A of pair 0 before", false, true, 0, Stop::RESYNC, 5, 60, 100, 40},
  };
  run_origin(env, scene);
}
