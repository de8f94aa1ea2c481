#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <memory>
#include <string>

#include "mth_model_events.h"
#include "port_run.h"

namespace {

void bring_up(Bench &bench, const Run &run, const std::function<void()> &extra = nullptr) {
  bench.reset(16);
  bench.run_until(bench.cycle + 4);
  check_identity(bench, mth::Variant::D);
  setup_host(bench, run);
  write_staging(bench, run.bank);
  if (extra) extra();

  // stopped, so the commit applies at once
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = MTH_COMMIT_PENDING;
  for (int poll = 0; poll < 50 && (commit & MTH_COMMIT_PENDING); poll++)
    commit = bench.read(MTH_COMMIT);
  check(commit == 0, "COMMIT 0x%08x after the commit of the test bank", commit);
  check_active(bench, run.bank);

  bench.write_ok(MTH_TIME_SECONDS_SET, SECONDS_AT_ORIGIN);
  bench.write_ok(MTH_RING_CONSUMER, 0);
}

// header fields against the registers and the launches
void check_header(const Run &run, const BusFrame &frame, bool first) {
  const mth::Header &header = frame.header;
  uint32_t pair = header.pair;
  check(header.outputs == run.bank.outputs(), "pair %u: %u outputs, expected %u", pair,
        header.outputs, run.bank.outputs());
  uint64_t launch_a = run.launch(2ull * pair);
  uint64_t ticks = (launch_a - run.origin) % CLOCKS_PER_SECOND;
  check(header.ticks == ticks, "pair %u: ticks %u, A launch at tick %" PRIu64, pair, header.ticks,
        ticks);
  check(header.seconds == SECONDS_AT_ORIGIN, "pair %u: seconds %u, set to %u", pair,
        header.seconds, SECONDS_AT_ORIGIN);
  uint32_t epoch = run.epoch_of(pair);
  check(header.epoch == (epoch & 0xFF) && header.layout_epoch == (epoch >> 8 & 0xFF),
        "pair %u: epochs %u and %u, EPOCH 0x%04x", pair, header.epoch, header.layout_epoch,
        epoch);

  check_held(run, header);

  uint64_t from = run.grid_point(2ull * pair);
  uint64_t to = run.launch(2ull * pair + 1);
  uint32_t flags = (first ? mth::FLAG_INIT : 0) |
                   (in_span(run.pps_events, from, to) ? mth::FLAG_LOST_LOCK : 0) |
                   (in_span(run.ref_events, from, to) ? mth::FLAG_REF_FAULT : 0) |
                   (run.bank.unwrap & MTH_UNWRAP_ACCUMULATE ? mth::FLAG_ACCUMULATE : 0) |
                   (run.bank.unwrap & MTH_UNWRAP_HIGHPASS ? mth::FLAG_HIGHPASS : 0);
  check(header.flags == flags, "pair %u: flags 0x%04x, expected 0x%04x", pair, header.flags,
        flags);
}

// every frame on the bus, published or not, against the bit-true model
unsigned compare_with_model(Bench &bench, const Run &run,
                            const std::set<uint32_t> &unseen = std::set<uint32_t>()) {
  mth::BitModel model(mth::Variant::D);
  mth::Config config = run.bank.model();
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + bench.release_cycle;
    return index < bench.samples.size() ? bench.samples[index][lane] : 0;
  };
  unsigned matched_published = 0, wrong_words = 0;
  uint32_t next_pair = 0;
  for (const BusFrame &frame : bench.bus_frames) {
    const mth::Header &header = frame.header;
    for (uint32_t pair = next_pair; pair < header.pair; pair++)
      if (unseen.count(pair)) model.lose_unwrap_state();
    next_pair = header.pair + 1;
    mth::PairControl control = mth::PairControl::from_header(header);
    control.a.launch_clock = run.launch(2ull * header.pair) - bench.release_cycle;
    control.b.launch_clock = run.launch(2ull * header.pair + 1) - bench.release_cycle;
    control.a.code_b = false;
    control.b.code_b = true;
    mth::Frame predicted = model.frame(source, control, config);
    check(predicted.body_known || !unseen.empty(), "pair %u: the model lost the unwrap state",
          header.pair);
    // without the unwrap state only the fade and magnitude bits are known
    uint32_t mask = predicted.body_known ? 0xFFFFFFFFu : 0xFF000000u;
    check(predicted.header.flags == header.flags, "pair %u: flags 0x%04x, model 0x%04x",
          header.pair, header.flags, predicted.header.flags);

    // aux lane of D is converter lane 5, which the optics leave dark here
    check(check_trailer(bench, run.bank, frame, 5), "pair %u: aux lane not dark", header.pair);
    std::vector<uint64_t> beats = expected_beats(predicted, {frame.trailer()});
    unsigned wrong =
        words_differing(frame, beats, mask, [&](size_t word, uint32_t seen, uint32_t model_word) {
          if (wrong_words++ < 8)
            note("pair %u word %zu: 0x%08x, model 0x%08x", header.pair, word, seen, model_word);
        });
    unsigned lit = 0;
    for (uint32_t word : predicted.body) lit += (word >> 25) != 0;
    check(2 * lit > predicted.body.size(), "pair %u: only %u of %zu outputs with a magnitude",
          header.pair, lit, predicted.body.size());
    note("pair %u: %s, %u outputs, held delay %u, frequency %d, %u words differ%s", header.pair,
         frame.published ? "published" : "not published", header.outputs, header.held_delay,
         header.freq, wrong, predicted.body_known ? "" : " in bits 31:24");
    if (wrong == 0 && frame.published && predicted.body_known && beats.size() == frame.beats.size())
      matched_published++;
  }
  note("frames on the bus %zu, published and equal to the model %u, wrong words %u",
       bench.bus_frames.size(), matched_published, wrong_words);
  return matched_published;
}

// Lock, kept pairs against the model, and one of each fault the ports can
// cause: an extra PPS edge, a missing 10 MHz edge, a reference burst without
// light, a write error response.
void test_frames(Bench &bench) {
  Run run;
  run.pairs = 9;
  const uint32_t pps_pair = 2, ref_pair = 3, dark_pair = 5, error_pair = 6, time_pair = 4;

  bench.optics.rayleigh(0, run.bank.round_trip - 1, 300);
  bench.optics.config.noise(30, 4.0);
  bench.optics.config.if_offset_hz = -60e3;
  bench.optics.config.linewidth_hz = 2000;
  bench.optics.config.modulator_delay = run.bank.mod_delay;
  bench.optics.on_launch = [&](uint64_t shot, ShotOptics &optics) {
    if (shot == 2 * dark_pair) optics.reference_gain = 0.0;
  };
  bench.mem.config.aw_ready_percent = 70;
  bench.mem.config.w_ready_percent = 80;
  bench.mem.config.b_delay_max = 24;
  bench.mem.response_for = [&](const MemBurst &burst) -> uint32_t {
    bool header = (burst.addr - RING_BASE) % 4096 == 0;
    return header && uint32_t(burst.data[0]) == error_pair ? AXI_SLVERR : AXI_OKAY;
  };

  bring_up(bench, run);
  enable(bench, run);

  for (uint32_t pair = 0; pair < run.pairs; pair++) {
    sample_loops(bench, run, pair);
    uint64_t middle = run.grid_point(2ull * pair) + run.period / 2;

    if (pair == pps_pair) {
      bench.sources.pps_scheduled.push_back(middle);
      run.pps_events.push_back(middle);
      run_serviced(bench, middle + 8);
      uint32_t status = bench.read(MTH_STATUS);
      check(status & MTH_STATUS_LOST_LOCK, "STATUS 0x%02x after a PPS at tick %" PRIu64, status,
            middle - run.origin);
    }

    if (pair == ref_pair) {
      // a missing edge fails 49 clocks after the edge before it
      uint64_t index = (middle - bench.sources.tick_phase) / REFERENCE_PERIOD;
      bench.sources.tick_missing.insert(index);
      uint64_t event = bench.sources.tick_edge(index) + 1;
      run.ref_events.push_back(event);
      run_serviced(bench, event + 8);
      uint32_t status = bench.read(MTH_STATUS);
      check(status & MTH_STATUS_REF_FAULT, "STATUS 0x%02x after a missing 10 MHz edge", status);
      run_serviced(bench, event + 3 * REFERENCE_PERIOD);
      status = bench.read(MTH_STATUS);
      check(!(status & MTH_STATUS_REF_FAULT), "STATUS 0x%02x two good edges after the fault",
            status);
    }

    if (pair == time_pair) {
      run_serviced(bench, middle);
      uint64_t start = bench.cycle;
      uint32_t ticks = bench.read(MTH_TIME_TICKS);
      uint64_t end = bench.cycle;
      uint32_t seconds = bench.read(MTH_TIME_SECONDS);
      check(ticks >= start - run.origin && ticks <= end - run.origin,
            "TIME_TICKS %u read between ticks %" PRIu64 " and %" PRIu64, ticks,
            start - run.origin, end - run.origin);
      check(seconds == SECONDS_AT_ORIGIN, "TIME_SECONDS %u, set to %u", seconds,
            SECONDS_AT_ORIGIN);
      uint32_t status = bench.read(MTH_STATUS);
      check(status & MTH_STATUS_TIMING_LOCKED, "STATUS 0x%02x, timing not locked", status);
    }
  }

  stop_and_drain(bench, run, 3);

  // frames on the bus, in pair order, every kept pair once
  uint32_t first_kept = bench.bus_frames.empty() ? run.pairs : bench.bus_frames[0].header.pair;
  std::vector<uint32_t> expected_pairs;
  for (uint32_t pair = first_kept; pair < run.pairs; pair++)
    if (pair != dark_pair) expected_pairs.push_back(pair);
  std::vector<uint32_t> seen_pairs;
  for (const BusFrame &frame : bench.bus_frames) seen_pairs.push_back(frame.header.pair);
  check(seen_pairs == expected_pairs, "pairs on the bus from %u: %zu frames, expected %zu",
        first_kept, seen_pairs.size(), expected_pairs.size());
  for (size_t index = 0; index < bench.bus_frames.size(); index++) {
    const BusFrame &frame = bench.bus_frames[index];
    check(frame.closed, "frame of pair %u never closed", frame.header.pair);
    check(frame.published == (frame.header.pair != error_pair),
          "frame of pair %u published %d", frame.header.pair, frame.published);
    check_header(run, frame, index == 0);
  }

  check_host_copies(bench);
  unsigned published = 0;
  for (const BusFrame &frame : bench.bus_frames) published += frame.published;

  unsigned matched = compare_with_model(bench, run);
  check(matched >= 3, "only %u published frames equal to the model", matched);

  // counters of every event, and the pair accounting
  uint32_t expected_counts[EVENTS] = {};
  expected_counts[MTH_EV_FRAME] = published;
  expected_counts[MTH_EV_REF_FAULT] = 1;
  expected_counts[MTH_EV_LOST_LOCK] = 1;
  expected_counts[MTH_EV_MISSING] = 1;
  expected_counts[MTH_EV_UNLOCKED] = first_kept;
  expected_counts[MTH_EV_WRITE_ERROR] = 1;
  uint32_t counts[EVENTS];
  note("counters%s", check_counts(bench, expected_counts, counts).c_str());
  check(first_kept >= 1, "pair 0 kept although its A launched before timing could lock");
  uint32_t accounted = counts[MTH_EV_FRAME];
  for (int event = MTH_EV_MISSING; event <= MTH_EV_WRITE_ERROR; event++)
    if (event != MTH_EV_B_WITHOUT_A && event != MTH_EV_A_WITHOUT_B) accounted += counts[event];
  check(accounted == run.pairs, "%u pairs accounted for, %u launched", accounted, run.pairs);
  uint32_t producer = bench.read(MTH_RING_PRODUCER);
  check(producer == published % (2 * RING_SLOTS), "RING_PRODUCER %u after %u frames", producer,
        published);
  check(bench.irq_rises.size() >= 1 && bench.irq_late == 0, "o_irq rose %zu times, %u late",
        bench.irq_rises.size(), bench.irq_late);

  // status bits of every event; only the frame bit is enabled and cleared
  uint32_t irq_status = bench.read(MTH_IRQ_STATUS);
  uint32_t irq_expected = 0;
  for (int event = 1; event < EVENTS; event++)
    if (expected_counts[event]) irq_expected |= 1u << event;
  check(irq_status == irq_expected, "IRQ_STATUS 0x%04x, expected 0x%04x", irq_status,
        irq_expected);
  check(!bench.top->o_irq, "o_irq high with only disabled bits set");
  bench.irq_latency = UINT64_MAX;
  bench.write_ok(MTH_IRQ_ENABLE, 1u << MTH_EV_WRITE_ERROR);
  bench.run_until(bench.cycle + 2);
  check(bench.top->o_irq, "o_irq low with IRQ_STATUS 0x%04x and bit 12 enabled", irq_status);
  bench.write_ok(MTH_IRQ_STATUS, irq_status);
  bench.run_until(bench.cycle + 2);
  check(bench.read(MTH_IRQ_STATUS) == 0 && !bench.top->o_irq, "IRQ_STATUS not cleared");
  note("pairs %u, first kept %u, frames on the bus %zu, published %u, held values read %zu "
       "(%u moving)",
       run.pairs, first_kept, bench.bus_frames.size(), published,
       run.loops_before_a.size(), run.loops_unsettled);
}

// A host that stops releasing: two slots fill, the next frames are dropped
// at their start, and frames resume once the host takes the ring back.
void test_ring_full(Bench &bench) {
  Run run;
  run.pairs = 8;
  run.bank.unwrap = 0;
  const uint32_t slots = 2, release_pair = 5;

  bench.optics.rayleigh(0, run.bank.round_trip - 1, 300);
  bench.optics.config.noise(35, 3.0);
  bench.optics.config.if_offset_hz = 30e3;
  bench.optics.config.modulator_delay = run.bank.mod_delay;
  bench.mem.config.aw_ready_percent = 60;
  bench.mem.config.w_ready_percent = 60;
  bench.mem.config.b_delay_max = 40;

  bring_up(bench, run);
  bench.ring_setup(RING_BASE, slots, 1);
  enable(bench, run);

  for (uint32_t pair = 0; pair < run.pairs; pair++) {
    uint64_t launch = run.launch(2ull * pair);
    if (pair <= release_pair) {
      // nobody answers o_irq yet
      bench.run_until(launch - 300);
      uint32_t freq = bench.read(MTH_LOOP_FREQ), delay = bench.read(MTH_LOOP_DELAY);
      bench.run_until(launch - 40);
      if (freq == bench.read(MTH_LOOP_FREQ) && delay == bench.read(MTH_LOOP_DELAY))
        run.loops_before_a[pair] = {int32_t(mth::sign_extend(freq, mth::FREQ_W)), delay & 0xFFFF};
      else
        run.loops_unsettled++;
    } else {
      sample_loops(bench, run, pair);
    }
    if (pair == release_pair) {
      bench.run_until(launch + 500);
      uint32_t held = (bench.read(MTH_RING_PRODUCER) + 2 * slots - bench.consumer) % (2 * slots);
      check(held == slots, "%u frames held before the release, ring of %u", held, slots);
      check(bench.top->o_irq, "o_irq low with published frames unanswered");
      bench.service_ring();
    }
  }
  stop_and_drain(bench, run, 3);

  uint32_t first_kept = bench.bus_frames.empty() ? run.pairs : bench.bus_frames[0].header.pair;
  std::set<uint32_t> dropped;
  for (uint32_t pair = first_kept + slots; pair < release_pair; pair++) dropped.insert(pair);
  std::vector<uint32_t> expected_pairs, seen_pairs;
  for (uint32_t pair = first_kept; pair < run.pairs; pair++)
    if (!dropped.count(pair)) expected_pairs.push_back(pair);
  for (const BusFrame &frame : bench.bus_frames) {
    seen_pairs.push_back(frame.header.pair);
    check(frame.published, "frame of pair %u not published", frame.header.pair);
  }
  check(seen_pairs == expected_pairs, "pairs on the bus from %u: %zu frames, expected %zu",
        first_kept, seen_pairs.size(), expected_pairs.size());
  for (size_t index = 0; index < bench.bus_frames.size(); index++)
    check_header(run, bench.bus_frames[index], index == 0);
  check_host_copies(bench);

  unsigned matched = compare_with_model(bench, run, dropped);
  check(matched >= 3, "only %u published frames equal to the model", matched);

  uint32_t expected_counts[EVENTS] = {};
  expected_counts[MTH_EV_FRAME] = uint32_t(bench.bus_frames.size());
  expected_counts[MTH_EV_UNLOCKED] = first_kept;
  expected_counts[MTH_EV_RING_FULL] = uint32_t(dropped.size());
  uint32_t counts[EVENTS];
  std::string line = check_counts(bench, expected_counts, counts);
  note("counters%s, dropped pairs %zu", line.c_str(), dropped.size());
  check(first_kept >= 1 && !dropped.empty(), "first kept pair %u, %zu dropped", first_kept,
        dropped.size());
  uint32_t producer = bench.read(MTH_RING_PRODUCER);
  check(producer == bench.bus_frames.size() % (2 * slots), "RING_PRODUCER %u after %zu frames",
        producer, bench.bus_frames.size());
}

// LASER_STATUS.SETTLED against the frequency updates that LOOP_FREQ shows,
// through commits of LASER_AVERAGE while running. The correction is enabled
// on a dark aux lane, so no pair is applied: every pair holds the latest
// estimate, is degraded and equals the model without the correction.
void test_settled(Bench &bench) {
  Run run;
  run.pairs = 40;
  run.bank.laser = aux::LASER_RESET | aux::ENABLED;
  run.bank.average = 3;
  // SETTLED rises at 8 updates, falls at pair 12 and rises once the count,
  // lowered to 8 there, reaches 32, stays at SHIFT 0, falls at pair 30 and
  // rises at pair 34
  const std::map<uint32_t, uint32_t> commits = {{12, 5}, {26, 0}, {30, 15}, {34, 1}};

  bench.optics.rayleigh(0, run.bank.round_trip - 1, 300);
  bench.optics.config.noise(30, 4.0);
  bench.optics.config.if_offset_hz = 40e3;
  bench.optics.config.linewidth_hz = 2000;
  bench.optics.config.modulator_delay = run.bank.mod_delay;

  bring_up(bench, run);
  uint32_t status = bench.read(MTH_LASER_STATUS);
  check(status == 0, "LASER_STATUS 0x%08x after reset", status);
  enable(bench, run);

  // LOOP_FREQ twice and LASER_STATUS before every launch, the status after
  // the pair boundary so that it follows the bank of the pair
  struct Look {
    uint32_t freq = 0;
    bool moving = false;
    uint32_t status = 0;
    uint32_t shift = 0;
  };
  std::vector<Look> looks;
  uint32_t shift = run.bank.average;
  for (uint64_t k = 0; k < 2ull * run.pairs; k++) {
    uint64_t launch = run.launch(k);
    uint32_t pair = uint32_t(k / 2);
    auto commit = commits.find(pair);
    if (k % 2 == 0 && commit != commits.end()) shift = commit->second;
    run_serviced(bench, launch - 300);
    Look look;
    uint32_t freq = bench.read(MTH_LOOP_FREQ), delay = bench.read(MTH_LOOP_DELAY);
    bench.run_until(launch - 60);
    look.freq = bench.read(MTH_LOOP_FREQ);
    uint32_t delay_again = bench.read(MTH_LOOP_DELAY);
    look.moving = freq != look.freq;
    bench.run_until(launch - 20);
    look.status = bench.read(MTH_LASER_STATUS);
    look.shift = shift;
    check(bench.cycle < launch, "reads ran into launch %" PRIu64, k);
    if (k % 2 == 0) {
      if (!look.moving && delay == delay_again)
        run.loops_before_a[pair] = {int32_t(mth::sign_extend(look.freq, mth::FREQ_W)),
                                    delay & 0xFFFF};
      else
        run.loops_unsettled++;
    }
    looks.push_back(look);

    // a commit of LASER_AVERAGE alone, written in the B period before its pair
    auto next = commits.find(pair + 1);
    if (k % 2 == 1 && next != commits.end()) {
      run_serviced(bench, launch + 200);
      bench.write_ok(MTH_STAGING + BANK_LASER_AVERAGE, next->second);
      bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
      uint32_t value = bench.read(MTH_COMMIT);
      check(value == MTH_COMMIT_PENDING, "COMMIT 0x%08x after a commit while running", value);
      check(bench.cycle + 100 < run.grid_point(k + 1), "commit too close to the boundary");
      uint32_t current = run.epoch_of(pair);
      run.epoch_from[pair + 1] = (current & 0xFF00) | ((current + 1) & 0xFF);
    }
    if (k % 2 == 0 && commit != commits.end()) {
      run_serviced(bench, launch + 100);
      uint32_t active = bench.read(MTH_ACTIVE + BANK_LASER_AVERAGE);
      uint32_t epoch = bench.read(MTH_EPOCH);
      check(active == shift && epoch == run.epoch_of(pair),
            "pair %u: active LASER_AVERAGE %u and EPOCH 0x%04x, expected %u and 0x%04x", pair,
            active, epoch, shift, run.epoch_of(pair));
    }
  }
  stop_and_drain(bench, run, 3);

  // An interval between two launches holds at most one burst, so a change
  // of LOOP_FREQ is exactly one update and an unchanged value at most one.
  // A launch whose shift differs from that of the launch before it (0 after
  // reset) lowers the count to 2^min(old, new) at most, and SETTLED also
  // needs a shift not above that of the latest launch.
  unsigned low = 0, high = 0, zeros = 0, ones = 0, open = 0, wrong = 0, rises = 0, falls = 0;
  unsigned moving = 0, other_bits = 0, restarts = 0, updates = 0;
  int previous = -1;
  uint32_t latest_shift = 0;
  for (size_t k = 0; k < looks.size(); k++) {
    const Look &look = looks[k];
    if (k > 0) {
      uint32_t before = k >= 2 ? looks[k - 2].shift : 0;
      latest_shift = looks[k - 1].shift;
      if (latest_shift != before) {
        unsigned limit = 1u << std::min(before, latest_shift);
        low = std::min(low, limit);
        high = std::min(high, limit);
        restarts++;
      }
      bool changed = look.freq != looks[k - 1].freq;
      low += changed;
      high++;
      updates += changed;
    }
    moving += look.moving;
    uint64_t needed = 1ull << look.shift;
    int expected = look.shift > latest_shift ? 0 : high < needed ? 0 : low >= needed ? 1 : -1;
    int seen = (look.status & LASER_STATUS_SETTLED) ? 1 : 0;
    if (expected < 0) {
      open++;
    } else {
      zeros += expected == 0;
      ones += expected == 1;
      if (seen != expected && wrong++ < 6)
        note("launch %zu: LASER_STATUS 0x%08x with %u to %u updates and SHIFT %u", k,
             look.status, low, high, look.shift);
    }
    if (previous >= 0 && seen != previous) (seen ? rises : falls)++;
    previous = seen;
    other_bits += (look.status & 0xFFFF) != (look.status & LASER_STATUS_SETTLED);
  }
  note("SETTLED read before %zu launches: %u decided 0, %u decided 1, %u open, %u wrong, rises %u, "
       "falls %u; updates seen %u, count %u to %u at the end after %u restarts, LOOP_FREQ moving in %u",
       looks.size(), zeros, ones, open, wrong, rises, falls, updates, low, high, restarts, moving);
  check(wrong == 0, "SETTLED differs from the update count before %u launches", wrong);
  check(zeros >= 20 && ones >= 20 && rises >= 3 && falls >= 2,
        "SETTLED decided 0 at %u and 1 at %u launches, rose %u and fell %u times", zeros, ones,
        rises, falls);
  check(open <= 12, "SETTLED undecided before %u launches", open);
  check(updates >= 60, "only %u frequency updates seen", updates);
  check(restarts == 5, "%u restarts of the count, expected 5", restarts);
  check(other_bits == 0, "LASER_STATUS [15:0] other than SETTLED set before %u launches",
        other_bits);

  // every pair kept, degraded and not applied
  uint32_t first_kept = bench.bus_frames.empty() ? run.pairs : bench.bus_frames[0].header.pair;
  std::vector<uint32_t> expected_pairs, seen_pairs;
  for (uint32_t pair = first_kept; pair < run.pairs; pair++) expected_pairs.push_back(pair);
  for (const BusFrame &frame : bench.bus_frames) seen_pairs.push_back(frame.header.pair);
  check(seen_pairs == expected_pairs, "pairs on the bus from %u: %zu frames, expected %zu",
        first_kept, seen_pairs.size(), expected_pairs.size());
  for (size_t index = 0; index < bench.bus_frames.size(); index++) {
    const BusFrame &frame = bench.bus_frames[index];
    check(frame.closed && frame.published, "frame of pair %u closed %d, published %d",
          frame.header.pair, frame.closed, frame.published);
    check_header(run, frame, index == 0);
  }
  check_host_copies(bench);
  unsigned matched = compare_with_model(bench, run);
  check(matched == bench.bus_frames.size() && matched >= 30,
        "%u of %zu published frames equal to the model", matched, bench.bus_frames.size());

  uint32_t expected_counts[EVENTS] = {};
  expected_counts[MTH_EV_FRAME] = uint32_t(bench.bus_frames.size());
  expected_counts[MTH_EV_UNLOCKED] = first_kept;
  expected_counts[EVENT_LASER] = run.pairs;
  uint32_t counts[EVENTS];
  std::string line = check_counts(bench, expected_counts, counts);
  note("counters%s; pairs %u, first kept %u, held values read %zu (%u moving)", line.c_str(),
       run.pairs, first_kept, run.loops_before_a.size(), run.loops_unsettled);
  check(first_kept >= 1 && first_kept <= 3, "first kept pair %u", first_kept);
}

// D frames at M = 2 and K = 2 in increment mode. The reference tap carries
// no noise, no IF offset and no laser phase noise, and the grid period is a
// multiple of the IF period, so every pair holds the launch phases that the
// published headers show. A pair without a frame takes the held values read
// from LOOP_FREQ and LOOP_DELAY before its A. Every kept pair goes through
// the bit-true model, and every frame on the bus is compared with it, both
// trailer words included.
void test_decimate(Bench &bench) {
  Run run;
  run.pairs = 15;
  run.period = 1032;
  run.bank.unwrap = 0;
  run.bank.decimate_pairs = 2;
  run.bank.decimate_bins = 2;
  check(run.period % 24 == 0 && 8 * (run.bank.round_trip + (1u << run.bank.code) + run.bank.guard) <= run.period,
        "grid period %u", run.period);

  bench.optics.rayleigh(0, run.bank.round_trip - 1, 300);
  bench.optics.config.reference_noise = false;
  bench.optics.config.sense_noise_rms = 4.0;
  bench.optics.config.modulator_delay = run.bank.mod_delay;
  bench.optics.config.strain_amplitude = 0.5;
  bench.optics.config.strain_hz = 20e3;
  bench.optics.config.strain_lag = 20;
  bench.mem.config.aw_ready_percent = 70;
  bench.mem.config.w_ready_percent = 60;
  bench.mem.config.b_delay_max = 24;

  bring_up(bench, run);
  enable(bench, run);
  for (uint32_t pair = 0; pair < run.pairs; pair++) sample_loops(bench, run, pair);
  stop_and_drain(bench, run, 3);
  check_host_copies(bench);

  // kept pairs from the first one with timing locked; the odd ones close
  uint32_t counts[EVENTS];
  uint32_t expected_counts[EVENTS] = {};
  uint32_t unlocked = bench.count(MTH_EV_UNLOCKED);
  check(unlocked >= 1 && unlocked + 4 <= run.pairs, "%u pairs before timing locked", unlocked);
  std::vector<uint32_t> closing;
  for (uint32_t pair = unlocked; pair < run.pairs; pair++)
    if (pair % run.bank.decimate_pairs == run.bank.decimate_pairs - 1) closing.push_back(pair);
  std::vector<uint32_t> seen;
  for (const BusFrame &frame : bench.bus_frames) seen.push_back(frame.header.pair);
  check(seen == closing, "%zu frames on the bus, %zu closing pairs from pair %u", seen.size(), closing.size(),
        unlocked);
  expected_counts[MTH_EV_FRAME] = uint32_t(closing.size());
  expected_counts[MTH_EV_UNLOCKED] = unlocked;
  note("counters%s", check_counts(bench, expected_counts, counts).c_str());

  const BusFrame *first = bench.bus_frames.empty() ? nullptr : &bench.bus_frames.front();
  check(first != nullptr, "no frame on the bus");
  if (!first) return;
  mth::BitModel model(mth::Variant::D);
  mth::Config config = run.bank.model();
  config.decimate_pairs = run.bank.decimate_pairs;
  config.decimate_bins = run.bank.decimate_bins;
  config.epoch = run.epoch & 0xFF;
  config.layout_epoch = run.epoch >> 8 & 0xFF;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + bench.release_cycle;
    return index < bench.samples.size() ? bench.samples[index][lane] : 0;
  };
  uint32_t window = window_chips(run.bank.bin_offset, run.bank.bins, run.bank.code);
  uint32_t span_start = 0;
  unsigned compared = 0, matched = 0, wrong_words = 0;
  size_t next_frame = 0;
  for (uint32_t pair = unlocked; pair < run.pairs; pair++) {
    mth::Header header = first->header;
    header.pair = pair;
    header.flags = 0;
    auto loops = run.loops_before_a.find(pair);
    check(loops != run.loops_before_a.end(), "pair %u: loop registers moving before its A", pair);
    if (loops != run.loops_before_a.end()) {
      header.freq = loops->second.first;
      header.held_delay = loops->second.second;
    }
    mth::PairControl control = mth::PairControl::from_header(header);
    control.a.launch_clock = run.launch(2ull * pair) - bench.release_cycle;
    control.b.launch_clock = run.launch(2ull * pair + 1) - bench.release_cycle;
    control.a.code_b = false;
    control.b.code_b = true;
    mth::Frame predicted = model.frame(source, control, config);
    bool closes = pair % run.bank.decimate_pairs == run.bank.decimate_pairs - 1;
    check(predicted.emitted == closes, "pair %u: model emits %d", pair, predicted.emitted);
    if (!closes) continue;
    if (next_frame >= bench.bus_frames.size()) break;
    const BusFrame &frame = bench.bus_frames[next_frame++];
    check(frame.header.pair == pair && frame.published, "frame of pair %u (published %d) where pair %u closes",
          frame.header.pair, frame.published, pair);
    check(frame.header.phase_a == first->header.phase_a && frame.header.phase_b == first->header.phase_b &&
              frame.header.phasor_re == first->header.phasor_re &&
              frame.header.phasor_im == first->header.phasor_im,
          "pair %u: launch phases or phasor differ from pair %u", pair, first->header.pair);
    check(frame.header.freq == header.freq && frame.header.held_delay == header.held_delay,
          "pair %u: held values %d and %u, loop registers %d and %u", pair, frame.header.freq,
          frame.header.held_delay, header.freq, header.held_delay);
    check(frame.header.outputs == run.bank.outputs() && run.bank.outputs() == 38, "pair %u: %u outputs, expected %u",
          pair, frame.header.outputs, run.bank.outputs());
    uint32_t flags = FLAG_TWO_TRAILERS | (pair == closing.front() ? mth::FLAG_INIT : 0);
    check(frame.header.flags == flags && predicted.header.flags == flags, "pair %u: flags 0x%04x, model 0x%04x, expected 0x%04x",
          pair, frame.header.flags, predicted.header.flags, flags);

    // a dark aux lane: every chip of every window skipped, the correction off
    uint32_t verdicts = pair + 1 - span_start;
    uint32_t skips = std::min<uint32_t>(aux::SKIP_MAX, verdicts * window);
    std::vector<uint32_t> trailers = {aux::LOCK_LOST | skips << 4 | skips << 16, pair + 1 - span_start};
    span_start = pair + 1;
    check(frame.trailer(0) == trailers[0] && frame.trailer(1) == trailers[1],
          "pair %u: trailer words 0x%08x 0x%08x, expected 0x%08x 0x%08x", pair, frame.trailer(0), frame.trailer(1),
          trailers[0], trailers[1]);
    check(predicted.body_known, "pair %u: the model lost the unwrap state", pair);
    std::vector<uint64_t> beats = expected_beats(predicted, trailers);
    unsigned wrong = words_differing(frame, beats, 0xFFFFFFFFu, [&](size_t word, uint32_t value, uint32_t model_word) {
      if (wrong_words++ < 8) note("pair %u word %zu: 0x%08x, model 0x%08x", pair, word, value, model_word);
    });
    unsigned moved = 0;
    for (uint32_t word : predicted.body) moved += (word & 0xFFFFFF) != 0;
    note("pair %u: %u outputs, %u with a nonzero boxcar, %u words differ", pair, frame.header.outputs, moved, wrong);
    compared++;
    matched += wrong == 0;
  }
  check(aux_always_skipped(aux_largest(bench, 5, bench.cycle), LaserField::from(run.bank.laser).aux_min),
        "aux lane not dark");
  note("frames compared %u, equal to the model %u, wrong words %u", compared, matched, wrong_words);
  check(compared == closing.size() && matched == compared && compared >= 5, "%u of %zu frames equal to the model",
        matched, closing.size());
}

// Triggers of both D fibers in a short scene, seen at the write channels:
// thresholds per zone of four outputs, LIMIT 4, and an event ring that the
// case never releases, large enough to leave room for every pair
void test_event(Bench &bench) {
  Run run;
  run.pairs = 14;
  run.period = 1032;
  run.bank.unwrap = 0;
  run.bank.fade = 40;
  const uint32_t limit = 4, zone_shift = 2, records = 128;
  const uint64_t event_base = 0x3456780000ull;
  check(run.period % 24 == 0 && 8 * (run.bank.round_trip + (1u << run.bank.code) + run.bank.guard) <= run.period,
        "grid period %u", run.period);

  bench.optics.rayleigh(0, run.bank.round_trip - 1, 300);
  bench.optics.config.reference_noise = false;
  bench.optics.config.sense_noise_rms = 6.0;
  bench.optics.config.modulator_delay = run.bank.mod_delay;
  bench.optics.config.strain_amplitude = 1.5;
  bench.optics.config.strain_hz = 20e3;
  bench.optics.config.strain_lag = 20;
  bench.mem.config.aw_ready_percent = 70;
  bench.mem.config.w_ready_percent = 60;
  bench.mem.config.b_delay_max = 24;

  std::mt19937_64 random(bench.seed * 13 + 3);
  mth_events::Thresholds thresholds;
  const uint16_t levels[] = {0, 6, 30, 200, 1200, 16383};
  for (unsigned fiber = 0; fiber < 2; fiber++)
    for (unsigned zone = 0; zone < mth_events::ZONES; zone++) thresholds.value[fiber][zone] = levels[random() % 6];
  bring_up(bench, run, [&]() {
    bench.event_setup(event_base, records);
    for (unsigned fiber = 0; fiber < 2; fiber++)
      for (unsigned zone = 0; zone < mth_events::ZONES; zone++)
        bench.write_ok(0x0400 + 256 * fiber + 4 * zone, thresholds.value[fiber][zone]);
    bench.write_ok(MTH_STAGING + BANK_EVENT, 1u | zone_shift << 4 | limit << 8);
  });
  check(bench.read(MTH_ACTIVE + BANK_EVENT) == (1u | zone_shift << 4 | limit << 8), "active EVENT 0x%08x",
        bench.read(MTH_ACTIVE + BANK_EVENT));
  enable(bench, run);
  for (uint32_t pair = 0; pair < run.pairs; pair++) sample_loops(bench, run, pair);
  stop_and_drain(bench, run, 3);
  check_host_copies(bench);

  // frames of the kept pairs against the model, and the model's increments
  // and fades into the trigger model
  uint32_t unlocked = bench.count(MTH_EV_UNLOCKED);
  check(unlocked >= 1 && unlocked + 4 <= run.pairs, "%u pairs before timing locked", unlocked);
  check(bench.bus_frames.size() == run.pairs - unlocked, "%zu frames for %u kept pairs", bench.bus_frames.size(),
        run.pairs - unlocked);
  mth::BitModel model(mth::Variant::D);
  mth::Config config = run.bank.model();
  config.epoch = run.epoch & 0xFF;
  config.layout_epoch = run.epoch >> 8 & 0xFF;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + bench.release_cycle;
    return index < bench.samples.size() ? bench.samples[index][lane] : 0;
  };
  mth_events::Triggers triggers;
  mth_events::EventRing ring(event_base, records);
  std::vector<mth_events::Burst> bursts;
  std::vector<uint64_t> expected;
  unsigned groups = 0, limited = 0, wrong_words = 0, more = 0;
  for (size_t index = 0; index < bench.bus_frames.size(); index++) {
    const BusFrame &frame = bench.bus_frames[index];
    uint32_t pair = unlocked + uint32_t(index);
    check(frame.header.pair == pair && frame.published, "frame of pair %u where pair %u was kept", frame.header.pair,
          pair);
    mth::PairControl control = mth::PairControl::from_header(frame.header);
    control.a.launch_clock = run.launch(2ull * pair) - bench.release_cycle;
    control.b.launch_clock = run.launch(2ull * pair + 1) - bench.release_cycle;
    control.a.code_b = false;
    control.b.code_b = true;
    mth::Frame predicted = model.frame(source, control, config);
    std::vector<uint32_t> trailers = {frame.trailer(0)};
    unsigned wrong = words_differing(frame, expected_beats(predicted, trailers), 0xFFFFFFFFu,
                                     [&](size_t word, uint32_t value, uint32_t model_word) {
                                       if (wrong_words++ < 8)
                                         note("pair %u word %zu: 0x%08x, model 0x%08x", pair, word, value, model_word);
                                     });
    check(wrong == 0 && predicted.body_known, "pair %u: %u words differ from the model", pair, wrong);

    std::vector<mth_events::Output> outputs;
    for (unsigned position = 0; position < predicted.body.size(); position++) {
      uint32_t word = predicted.body[position];
      mth_events::Output output;
      output.state = position;
      mth_events::d_position(position, run.bank.fibers, output.fiber, output.j);
      output.d = int(sign_extend(word & 0xFFFFFF, 24));
      output.fade = word >> 24 & 1;
      outputs.push_back(output);
    }
    mth_events::PairSettings settings;
    settings.pair = pair;
    settings.initialization = predicted.initialized;
    settings.enable = true;
    settings.zone_shift = zone_shift;
    settings.limit = limit;
    settings.room = std::min(ring.room_port(), unsigned(mth_events::LIMIT_MAX));
    mth_events::Group group = triggers.evaluate(settings, outputs, thresholds);
    limited += group.limited;
    if (group.records.empty()) continue;
    groups++;
    more += group.more;
    for (const mth_events::Burst &burst : ring.bursts(unsigned(group.records.size()))) bursts.push_back(burst);
    for (const mth_events::Record &record : group.records) expected.push_back(record.beat);
    ring.publish(unsigned(group.records.size()));
  }

  // bursts on the bus and records in memory
  std::vector<uint64_t> bus;
  unsigned burst_wrong = 0;
  for (size_t index = 0; index < std::max(bursts.size(), bench.event_bursts.size()); index++) {
    bool good = index < bursts.size() && index < bench.event_bursts.size() &&
                bursts[index].address == bench.event_bursts[index].addr &&
                bursts[index].beats == bench.event_bursts[index].beats;
    if (!good && burst_wrong++ < 4) note("event burst %zu differs from the model's", index);
    if (index < bench.event_bursts.size())
      bus.insert(bus.end(), bench.event_bursts[index].data.begin(), bench.event_bursts[index].data.end());
  }
  check(burst_wrong == 0, "%u of %zu event bursts differ from the model's %zu", burst_wrong,
        bench.event_bursts.size(), bursts.size());
  check(bus == expected, "records on the bus differ from the model (%zu, model %zu)", bus.size(), expected.size());
  uint32_t producer = bench.read(0x0074);
  check(producer == ring.producer(), "EVENT_PRODUCER %u, model %u", producer, ring.producer());
  unsigned memory_wrong = 0;
  for (uint32_t index = 0; index < producer && index < expected.size(); index++)
    memory_wrong += bench.mem.read64(event_base + 8ull * index) != expected[index];
  check(memory_wrong == 0, "%u records in memory differ from the model", memory_wrong);
  check(bench.event_responses == bench.event_bursts.size() && bench.event_error_responses == 0,
        "%u responses to %zu event bursts", bench.event_responses, bench.event_bursts.size());

  uint32_t counts[EVENTS];
  uint32_t expected_counts[EVENTS] = {};
  expected_counts[MTH_EV_FRAME] = uint32_t(bench.bus_frames.size());
  expected_counts[MTH_EV_UNLOCKED] = unlocked;
  expected_counts[14] = groups;
  expected_counts[16] = limited;
  note("counters%s", check_counts(bench, expected_counts, counts).c_str());
  note("records %zu in %u groups, %u of them with MORE, %u triggers beyond the allowance", expected.size(), groups,
       more, limited);
  check(expected.size() >= 8 && limited >= 1, "scene with %zu records and %u counted triggers", expected.size(),
        limited);
}

// Reset from many power-up states: each instance starts from its own random
// register values, is held in reset for 16 clocks and must then keep every
// control output quiet, answer ID, CAPS and VERSION, and stay quiet for 64
// clocks.
void test_reset_states(VerilatedContext *context, uint64_t seed) {
  const int states = 32;
  unsigned failed = 0;
  std::set<std::string> signatures;
  // control outputs over the clocks after reset, which must not depend on the
  // power-up state: a 2-state stand-in for "every control output known"
  std::set<std::string> settled;
  context->randReset(2);
  for (int state = 0; state < states; state++) {
    uint64_t errors = sim_errors().count;
    context->randSeed(int(seed * 1000 + state));
    context->gotError(false);
    {
      Bench bench(context, seed + state);
      bench.stop_on_error = false;

      // outputs before the first edge tell whether the states differ
      bench.top->eval();
      char signature[96];
      std::snprintf(signature, sizeof signature, "%08x %010llx %016llx", bench.top->o_csr_rdata,
                    (unsigned long long)bench.top->o_mem_awaddr,
                    (unsigned long long)bench.top->o_mem_wdata);
      signatures.insert(signature);

      bench.reset(16);
      uint32_t id = bench.read(MTH_ID);
      check(id == MTH_ID_VALUE, "state %d: ID 0x%08x", state, id);
      uint32_t caps = bench.read(MTH_CAPS);
      check((caps >> MTH_CAPS_CODE_LOG2_SHIFT & 0xF) == MAX_CODE_LOG2, "state %d: CAPS 0x%08x",
            state, caps);
      uint32_t version = bench.read(MTH_VERSION);
      check(version == RELEASE_VERSION, "state %d: VERSION 0x%08x, expected 0x%08x", state,
            version, RELEASE_VERSION);
      uint32_t status = bench.read(MTH_STATUS);
      check(status == MTH_STATUS_DMA_IDLE, "state %d: STATUS 0x%02x after reset", state, status);
      std::string controls;
      for (int clock = 0; clock < 64; clock++) {
        check(!bench.top->o_ao_gate && !bench.top->o_code_bit && !bench.top->o_irq &&
                  !bench.top->o_mem_awvalid && !bench.top->o_mem_wvalid,
              "state %d: control output high after reset", state);
        const auto *top = bench.top.get();
        char clock_controls[16];
        std::snprintf(clock_controls, sizeof clock_controls, "%d%d%d%d%d%d%d%d%d%d%d%d ",
                      top->o_ao_gate, top->o_code_bit, top->o_irq, top->o_mem_awvalid,
                      top->o_mem_wvalid, top->o_mem_wlast, top->o_mem_bready, top->o_csr_awready,
                      top->o_csr_wready, top->o_csr_arready, top->o_csr_bvalid, top->o_csr_rvalid);
        controls += clock_controls;
        bench.tick();
      }
      settled.insert(controls);
    }
    if (sim_errors().count != errors) {
      failed++;
      note("power-up state %d (seed %llu) failed", state, (unsigned long long)(seed * 1000 + state));
    }
  }
  note("power-up states %d, failed %u, distinct outputs before reset %zu", states, failed,
       signatures.size());
  check(signatures.size() > 1, "every power-up state showed the same outputs");
  check(settled.size() == 1, "control outputs after reset differ between %zu power-up states",
        settled.size());
}

// the frames of test_frames with the memory taking each address first, after
// the burst's first beat or after its last, at random per burst
void test_frames_order(Bench &bench) {
  bench.mem.order.set_order(SlaveOrder::MIXED);
  test_frames(bench);
}

const TestCase<Bench> tests[] = {{"frames", test_frames, nullptr},
                                  {"frames_order", test_frames_order, nullptr},
                                  {"ring_full", test_ring_full, nullptr},
                                  {"reset_states", nullptr, test_reset_states},
                                  {"settled", test_settled, nullptr},
                                  {"decimate", test_decimate, nullptr},
                                  {"event", test_event, nullptr},
                                  {"registers", nullptr, test_registers},
                                  {"s_registers", nullptr, test_s_registers},
                                  {"s_frames", nullptr, test_s_frames},
                                  {"s_tables", nullptr, test_s_tables}};

}  // namespace

int main(int argc, char **argv) {
  char build[64];
  std::snprintf(build, sizeof build, ", %u bins, %u-chip codes", MAX_BINS, 1u << MAX_CODE_LOG2);
  return run_case(argc, argv, tests, build);
}
