#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <iterator>
#include <random>
#include <string>

#include "port_run.h"

namespace {

constexpr uint32_t S_PERIOD = 4400;

// a bank in force from a pair on, with the tables it was committed with
struct Epoch {
  uint32_t first_pair = 0;
  uint32_t number = 0;
  uint32_t layout = 0;
  Bank bank;
  mth::STables tables;
};

struct RunS {
  Run run;
  std::vector<Epoch> epochs;
  mth::STables tables;  // as the host left them
  unsigned bitmap_words[S_FIBERS] = {};
  std::vector<int> lags[S_FIBERS];
  std::set<uint32_t> init_pairs;
  uint32_t cause = 0;  // of the latest refused commit, kept in COMMIT

  uint32_t commit_done() const { return cause << MTH_COMMIT_CAUSE_SHIFT; }

  const Epoch &epoch_of(uint32_t pair) const {
    const Epoch *found = &epochs.front();
    for (const Epoch &epoch : epochs)
      if (epoch.first_pair <= pair) found = &epoch;
    return *found;
  }
};

Bank s_bank() {
  Bank bank;
  bank.variant = mth::Variant::S;
  bank.code = 6;
  bank.bins = 100;
  bank.bin_offset = 0;
  bank.round_trip = 112;
  bank.guard = 16;
  bank.gauge = 1;
  bank.fibers = 0xFF;
  bank.unwrap = MTH_UNWRAP_ACCUMULATE;
  bank.mod_delay = 64;
  return bank;
}

// table writes, copied into the model tables only when accepted
void write_bitmap(Bench &bench, RunS &s, unsigned fiber, unsigned word, uint32_t value,
                  bool accepted = true) {
  uint32_t resp = bench.host.write(MTH_BITMAP(fiber, word), value);
  check(resp == (accepted ? AXI_OKAY : AXI_SLVERR), "BITMAP[%u][%u] write answered %u", fiber,
        word, resp);
  if (accepted) s.tables.write_bitmap(fiber, word, value);
}

void write_sensor(Bench &bench, RunS &s, unsigned fiber, unsigned index, uint32_t value,
                  bool accepted = true) {
  uint32_t resp = bench.host.write(MTH_SENSOR(fiber, index), value);
  check(resp == (accepted ? AXI_OKAY : AXI_SLVERR), "SENSOR[%u][%u] write answered %u", fiber,
        index, resp);
  if (accepted) s.tables.write_sensor(fiber, index, value);
}

void write_count(Bench &bench, RunS &s, unsigned fiber, uint32_t value, bool accepted = true) {
  uint32_t resp = bench.host.write(MTH_SENSORS(fiber), value);
  check(resp == (accepted ? AXI_OKAY : AXI_SLVERR), "SENSORS[%u] = 0x%x answered %u", fiber,
        value, resp);
  if (accepted) s.tables.write_sensors(fiber, value);
}

// every table word of a fiber read back against the host's copy
void check_tables(Bench &bench, const RunS &s, unsigned fiber) {
  unsigned wrong = 0;
  for (unsigned word = 0; word < s.bitmap_words[fiber]; word++) {
    uint32_t value = bench.read(MTH_BITMAP(fiber, word));
    if (value != s.tables.bitmap[fiber][word] && wrong++ < 4)
      check(false, "BITMAP[%u][%u] reads 0x%08x, written 0x%08x", fiber, word, value,
            s.tables.bitmap[fiber][word]);
  }
  for (unsigned index = 0; index < s.tables.sensors[fiber]; index++) {
    uint32_t value = bench.read(MTH_SENSOR(fiber, index));
    uint32_t expected = s.tables.sensor_word(fiber, index);
    if (value != expected && wrong++ < 4)
      check(false, "SENSOR[%u][%u] reads 0x%08x, expected 0x%08x", fiber, index, value,
            expected);
  }
  uint32_t count = bench.read(MTH_SENSORS(fiber));
  check(count == s.tables.sensors[fiber], "SENSORS[%u] reads %u, written %u", fiber, count,
        s.tables.sensors[fiber]);
  check(wrong == 0, "fiber %u: %u table words differ from the writes", fiber, wrong);
}

// Reflectors of one fiber, its marks and its sensor table. Most marked bins
// hold a reflector. Some fibers also get a mark on bare backscatter, a
// reflector left unmarked, or adjacent marks. Marks beyond the window sit
// in the last window word and in the word after it.
void load_fiber(Bench &bench, RunS &s, std::mt19937_64 &random, unsigned fiber,
                unsigned sensors) {
  const Bank &bank = s.run.bank;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  unsigned marks = 3 + random() % 5;
  std::set<unsigned> bins;
  if (fiber == 1) {
    bins.insert(40);
    bins.insert(41);
  }
  while (bins.size() < marks) bins.insert(1 + random() % (bank.bins - 2));

  for (int lag : s.lags[fiber]) bench.optics.set(int(fiber), lag, Complex(0, 0));
  s.lags[fiber].clear();
  auto place = [&](int lag, Complex value) {
    bench.optics.set(int(fiber), lag, value);
    s.lags[fiber].push_back(lag);
  };

  unsigned bare = fiber % 3 == 0 ? *std::next(bins.begin(), random() % bins.size()) : ~0u;
  for (unsigned bin : bins) {
    if (bin == bare) continue;
    double magnitude = 500 + 400 * uniform(random);
    place(int(bank.bin_offset + bin), std::polar(magnitude, 2 * M_PI * uniform(random)));
  }
  if (fiber % 2 == 1) {
    unsigned bin = 1 + random() % (bank.bins - 2);
    if (!bins.count(bin)) place(int(bank.bin_offset + bin), std::polar(700.0, 1.0));
  }

  unsigned window_words = (bank.bins + 31) / 32;
  std::vector<uint32_t> words(window_words + 1, 0);
  for (unsigned bin : bins) words[bin / 32] |= 1u << (bin % 32);
  unsigned last = bank.bins - 1;
  for (unsigned bit = last % 32 + 1; bit < 32; bit += 3) words[last / 32] |= 1u << bit;
  words[window_words] = 0xA5A5A5A5u;
  for (unsigned word = 0; word < words.size(); word++)
    write_bitmap(bench, s, fiber, word, words[word]);
  s.bitmap_words[fiber] = unsigned(words.size());

  // sensor 0 reversed, then random pairs, some with junk in the unused bits
  unsigned count = unsigned(bins.size());
  for (unsigned index = 0; index < sensors; index++) {
    unsigned first = random() % count, second = random() % count;
    if (index == 0) {
      first = count - 1;
      second = random() % (count - 1);
    }
    if (fiber == 4 && index == 1) second = first;
    if (fiber == 2 && index == 1) first = count;
    if (fiber == 6 && index == sensors - 1) second = mth::REFLECTOR_MAX - 1;
    uint32_t junk = index % 3 == 2 ? 0xFE00FE00u : 0;
    write_sensor(bench, s, fiber, index, MTH_SENSOR_ENTRY(first, second) | junk);
  }
  write_count(bench, s, fiber, sensors);
}

void setup_optics(Bench &bench, const Bank &bank) {
  bench.optics.config.noise(30, 3.0);
  bench.optics.config.if_offset_hz = -60e3;
  bench.optics.config.modulator_delay = bank.mod_delay;
  bench.optics.rayleigh(0, int(bank.round_trip - 1), 12);
}

// reset values of S, the tables of every fiber, and the first commit
void bring_up_s(Bench &bench, RunS &s, std::mt19937_64 &random, const unsigned sensors[S_FIBERS]) {
  bench.reset(16);
  bench.run_until(bench.cycle + 4);
  check_identity(bench, mth::Variant::S);
  uint32_t fibers = bench.read(MTH_ACTIVE + MTH_BANK_FIBERS);
  uint32_t staged = bench.read(MTH_STAGING + MTH_BANK_FIBERS);
  check(fibers == 0 && staged == 0, "FIBERS reads 0x%02x active and 0x%02x staging after reset",
        fibers, staged);
  for (unsigned fiber = 0; fiber < S_FIBERS; fiber++) {
    uint32_t count = bench.read(MTH_SENSORS(fiber));
    check(count == 0, "SENSORS[%u] reads %u after reset", fiber, count);
  }
  setup_host(bench, s.run);

  for (unsigned fiber = 0; fiber < S_FIBERS; fiber++)
    load_fiber(bench, s, random, fiber, sensors[fiber]);
  for (unsigned fiber = 0; fiber < S_FIBERS; fiber++) check_tables(bench, s, fiber);
}

// stopped, so the commit applies at once
void commit_stopped(Bench &bench, RunS &s, uint32_t expected_epoch) {
  write_staging(bench, s.run.bank);
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = wait_commit(bench, bench.cycle + 400);
  check(commit == s.commit_done(), "COMMIT 0x%08x after the commit of the test bank", commit);
  check_active(bench, s.run.bank);
  uint32_t epoch = bench.read(MTH_EPOCH);
  check(epoch == expected_epoch, "EPOCH 0x%04x after the first commit, expected 0x%04x", epoch,
        expected_epoch);
  bench.write_ok(MTH_TIME_SECONDS_SET, SECONDS_AT_ORIGIN);
  bench.write_ok(MTH_RING_CONSUMER, 0);
}

void start(Bench &bench, RunS &s) {
  enable(bench, s.run);
  uint32_t expected = s.epochs.back().number | (s.epochs.back().layout + 1) << 8;
  check(s.run.epoch == expected, "EPOCH 0x%04x after ENABLE rose, expected 0x%04x", s.run.epoch,
        expected);
  s.epochs.back().layout++;
}

// a commit while running, written between the B launch of pair and the
// next boundary, so it applies at pair + 1
void commit_running(Bench &bench, RunS &s, const Bank &bank, uint32_t pair) {
  uint64_t boundary = s.run.grid_point(2ull * pair + 2);
  check(bench.cycle > s.run.launch(2ull * pair + 1) && bench.cycle + 400 < boundary,
        "commit of pair %u outside its B period", pair);
  write_staging(bench, bank);
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = bench.read(MTH_COMMIT);
  check(commit == (s.commit_done() | MTH_COMMIT_PENDING),
        "COMMIT 0x%08x after a commit while running", commit);

  const Epoch &previous = s.epochs.back();
  bool layout = bank.fibers != previous.bank.fibers || bank.bins != previous.bank.bins ||
                bank.bin_offset != previous.bank.bin_offset || bank.gauge != previous.bank.gauge;
  Epoch next;
  next.first_pair = pair + 1;
  next.number = (previous.number + 1) & 0xFF;
  next.layout = (previous.layout + (layout ? 1 : 0)) & 0xFF;
  next.bank = bank;
  next.tables = s.tables;
  s.epochs.push_back(next);
}

// the latest commit has completed by now, and EPOCH shows it
void check_applied(Bench &bench, RunS &s) {
  uint32_t commit = bench.read(MTH_COMMIT);
  check(commit == s.commit_done(), "COMMIT 0x%08x one pair after a commit", commit);
  const Epoch &epoch = s.epochs.back();
  uint32_t value = bench.read(MTH_EPOCH);
  check(value == (epoch.number | epoch.layout << 8), "EPOCH 0x%04x, expected 0x%04x", value,
        epoch.number | epoch.layout << 8);
  check_active(bench, epoch.bank);
}

void check_header_s(const RunS &s, const BusFrame &frame) {
  const Run &run = s.run;
  const mth::Header &header = frame.header;
  uint32_t pair = header.pair;
  const Epoch &epoch = s.epoch_of(pair);
  unsigned outputs = epoch.tables.outputs(epoch.bank.model());
  check(header.outputs == outputs, "pair %u: %u outputs, tables give %u", pair, header.outputs,
        outputs);
  uint64_t ticks = (run.launch(2ull * pair) - run.origin) % CLOCKS_PER_SECOND;
  check(header.ticks == ticks, "pair %u: ticks %u, A launch at tick %" PRIu64, pair, header.ticks,
        ticks);
  check(header.seconds == SECONDS_AT_ORIGIN, "pair %u: seconds %u, set to %u", pair,
        header.seconds, SECONDS_AT_ORIGIN);
  check(header.epoch == epoch.number && header.layout_epoch == epoch.layout,
        "pair %u: epochs %u and %u, expected %u and %u", pair, header.epoch, header.layout_epoch,
        epoch.number, epoch.layout);

  check_held(run, header);

  uint32_t unwrap = epoch.bank.unwrap;
  uint32_t flags = (s.init_pairs.count(pair) ? mth::FLAG_INIT : 0) |
                   (unwrap & MTH_UNWRAP_ACCUMULATE ? mth::FLAG_ACCUMULATE : 0) |
                   (unwrap & MTH_UNWRAP_HIGHPASS ? mth::FLAG_HIGHPASS : 0);
  check(header.flags == flags, "pair %u: flags 0x%04x, expected 0x%04x", pair, header.flags,
        flags);
}

struct Tally {
  unsigned matched = 0;
  unsigned sensors = 0;
  unsigned invalid = 0;
  unsigned lit = 0;
  unsigned header_only = 0;
  unsigned aux_dark = 0;
};

// every frame on the bus against the bit-true model of its epoch
Tally compare_with_model(Bench &bench, const RunS &s) {
  mth::BitModel model(mth::Variant::S);
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + bench.release_cycle;
    return index < bench.samples.size() ? bench.samples[index][lane] : 0;
  };
  Tally tally;
  unsigned wrong_words = 0;
  for (const BusFrame &frame : bench.bus_frames) {
    const mth::Header &header = frame.header;
    const Epoch &epoch = s.epoch_of(header.pair);
    mth::Config config = epoch.bank.model();
    mth::PairControl control = mth::PairControl::from_header(header);
    control.a.launch_clock = s.run.launch(2ull * header.pair) - bench.release_cycle;
    control.b.launch_clock = s.run.launch(2ull * header.pair + 1) - bench.release_cycle;
    control.a.code_b = false;
    control.b.code_b = true;
    mth::SensorTrace trace;
    mth::Frame predicted = model.sensor_frame(source, control, config, epoch.tables, &trace);
    check(predicted.body_known, "pair %u: the model lost the unwrap state", header.pair);
    check(predicted.header.flags == header.flags, "pair %u: flags 0x%04x, model 0x%04x",
          header.pair, header.flags, predicted.header.flags);
    check(predicted.header.outputs == header.outputs, "pair %u: %u outputs, model %u",
          header.pair, header.outputs, predicted.header.outputs);

    // converter lane 8 is fiber 7's lane and the aux lane of S
    tally.aux_dark += check_trailer(bench, epoch.bank, frame, 8);
    std::vector<uint64_t> beats = expected_beats(predicted, {frame.trailer()});
    auto report = [&](size_t word, uint32_t seen, uint32_t model_word) {
      if (wrong_words++ >= 12) return;
      if (word >= trace.sensors.size()) {
        note("pair %u padding word %zu: 0x%08x", header.pair, word, seen);
        return;
      }
      const mth::SensorOut &out = trace.sensors[word];
      note("pair %u word %zu (fiber %u sensor %u, %u-%u%s): 0x%08x, model 0x%08x", header.pair,
           word, out.fiber, out.sensor, out.first, out.second, out.invalid ? ", invalid" : "",
           seen, model_word);
    };
    unsigned wrong = words_differing(frame, beats, 0xFFFFFFFFu, report);

    unsigned invalid = 0, lit = 0;
    for (const mth::SensorOut &out : trace.sensors) {
      invalid += out.invalid;
      lit += !out.invalid && out.out.magnitude > 0;
    }
    tally.sensors += unsigned(trace.sensors.size());
    tally.invalid += invalid;
    tally.lit += lit;
    tally.header_only += trace.sensors.empty();
    note("pair %u: %s, epoch %u, %u outputs (%u invalid), %zu reflector sums, held delay %u, "
         "frequency %d, %u words differ",
         header.pair, frame.published ? "published" : "not published", header.epoch,
         header.outputs, invalid, trace.sums.size(), header.held_delay, header.freq, wrong);
    if (wrong == 0 && frame.published && predicted.body_known && beats.size() == frame.beats.size())
      tally.matched++;
  }
  note("frames on the bus %zu, published and equal to the model %u, wrong words %u, trailers "
       "of a dark aux lane %u",
       bench.bus_frames.size(), tally.matched, wrong_words, tally.aux_dark);
  return tally;
}

// stop after the last B, then the frames, headers, host copies and counters
void finish(Bench &bench, RunS &s, unsigned min_matched) {
  Run &run = s.run;
  stop_and_drain(bench, run, 2);

  uint32_t first_kept = bench.bus_frames.empty() ? run.pairs : bench.bus_frames[0].header.pair;
  std::vector<uint32_t> expected_pairs, seen_pairs;
  for (uint32_t pair = first_kept; pair < run.pairs; pair++) expected_pairs.push_back(pair);
  for (const BusFrame &frame : bench.bus_frames) {
    seen_pairs.push_back(frame.header.pair);
    check(frame.closed && frame.published, "frame of pair %u closed %d, published %d",
          frame.header.pair, frame.closed, frame.published);
  }
  check(seen_pairs == expected_pairs, "pairs on the bus from %u: %zu frames, expected %zu",
        first_kept, seen_pairs.size(), expected_pairs.size());
  check(first_kept <= 1, "first kept pair %u, the plan needs pair 1", first_kept);

  // the first frame and the first of each new layout initialize
  s.init_pairs.insert(first_kept);
  for (const Epoch &epoch : s.epochs)
    if (&epoch != &s.epochs.front() && epoch.layout != s.epoch_of(epoch.first_pair - 1).layout)
      s.init_pairs.insert(std::max(epoch.first_pair, first_kept));
  for (const BusFrame &frame : bench.bus_frames) check_header_s(s, frame);

  check_host_copies(bench);

  Tally tally = compare_with_model(bench, s);
  check(tally.matched >= min_matched, "only %u published frames equal to the model, %u needed",
        tally.matched, min_matched);
  check(2 * tally.lit > tally.sensors - tally.invalid,
        "only %u of %u valid sensor outputs with a magnitude", tally.lit,
        tally.sensors - tally.invalid);

  uint32_t expected_counts[EVENTS] = {};
  expected_counts[MTH_EV_FRAME] = uint32_t(bench.bus_frames.size());
  expected_counts[MTH_EV_UNLOCKED] = first_kept;
  uint32_t counts[EVENTS];
  std::string line = check_counts(bench, expected_counts, counts);
  uint32_t producer = bench.read(MTH_RING_PRODUCER);
  check(producer == bench.bus_frames.size() % (2 * RING_SLOTS), "RING_PRODUCER %u after %zu frames",
        producer, bench.bus_frames.size());
  check(bench.irq_rises.size() >= 1 && bench.irq_late == 0, "o_irq rose %zu times, %u late",
        bench.irq_rises.size(), bench.irq_late);
  note("counters%s; pairs %u, first kept %u, sensor outputs %u, invalid %u, with a magnitude %u, "
       "header-only frames %u, loop values moving %u",
       line.c_str(), run.pairs, first_kept, tally.sensors, tally.invalid, tally.lit,
       tally.header_only, run.loops_unsettled);
}

}  // namespace

// Eight fibers with a few sensors each, among them an index past the mark
// count, a pair in reversed order and one reflector used twice, in frames of
// two bursts. Then fiber 7 alone with no sensors gives header-only frames.
void test_s_frames(VerilatedContext *context, uint64_t seed) {
  Bench bench(context, seed, Layout::S);
  bench.watchdog = 150000;
  std::mt19937_64 random(seed * 101 + 7);
  RunS s;
  s.run.bank = s_bank();
  s.run.period = S_PERIOD;
  s.run.pairs = 7;
  const uint32_t narrow_pair = 3, empty_pair = 4;
  const unsigned sensors[S_FIBERS] = {4, 3, 5, 4, 3, 40, 5, 3};

  setup_optics(bench, s.run.bank);
  bring_up_s(bench, s, random, sensors);
  commit_stopped(bench, s, 0x0101);
  s.epochs.push_back({0, 1, 1, s.run.bank, s.tables});
  start(bench, s);

  Bank narrow = s.run.bank;
  narrow.fibers = 0x7F;
  Bank empty = s.run.bank;
  empty.fibers = 0x80;
  for (uint32_t pair = 0; pair < s.run.pairs; pair++) {
    sample_loops(bench, s.run, pair);
    run_serviced(bench, s.run.launch(2ull * pair + 1) + 200);
    if (pair == narrow_pair) {
      commit_running(bench, s, narrow, pair);
    } else if (pair == empty_pair) {
      check_applied(bench, s);
      write_count(bench, s, 7, 0);
      check_tables(bench, s, 7);
      commit_running(bench, s, empty, pair);
    } else if (pair == empty_pair + 1) {
      check_applied(bench, s);
    }
  }
  finish(bench, s, 4);
  std::printf("clocks %" PRIu64 "\n", bench.cycle);
}

// Table writes against the fiber enables of both banks, the commit check of
// the walk time, and a fiber taken out, rewritten and put back while
// running, with its initialization pair.
void test_s_tables(VerilatedContext *context, uint64_t seed) {
  Bench bench(context, seed, Layout::S);
  bench.watchdog = 150000;
  std::mt19937_64 random(seed * 211 + 3);
  RunS s;
  s.run.bank = s_bank();
  s.run.bank.fibers = 0x7F;
  s.run.bank.unwrap = MTH_UNWRAP_ACCUMULATE | MTH_UNWRAP_HIGHPASS | 4u << MTH_UNWRAP_SHIFT_SHIFT;
  s.run.period = S_PERIOD;
  s.run.pairs = 7;
  const uint32_t out_pair = 2, back_pair = 3;
  const unsigned sensors[S_FIBERS] = {3, 4, 3, 5, 4, 3, 4, 2};

  setup_optics(bench, s.run.bank);
  bring_up_s(bench, s, random, sensors);

  // check 10 at its limit, then the grid period back
  write_staging(bench, s.run.bank);
  bench.write_ok(MTH_GRID_PERIOD, MTH_WALK_CLOCKS - 1);
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = wait_commit(bench, bench.cycle + 400);
  uint32_t refused = MTH_COMMIT_ERROR | MTH_CAUSE_WALK << MTH_COMMIT_CAUSE_SHIFT;
  check(commit == refused, "COMMIT 0x%08x with GRID_PERIOD %u, expected 0x%08x", commit,
        MTH_WALK_CLOCKS - 1, refused);
  check(bench.read(MTH_EPOCH) == 0, "EPOCH moved by a refused commit");
  s.cause = MTH_CAUSE_WALK;
  bench.write_ok(MTH_GRID_PERIOD, s.run.period);
  commit_stopped(bench, s, 0x0101);
  s.epochs.push_back({0, 1, 1, s.run.bank, s.tables});

  // enabled fibers refuse every table write and keep their words
  for (unsigned fiber : {0u, 2u, 6u}) {
    write_bitmap(bench, s, fiber, 1, 0x12345678u, false);
    write_sensor(bench, s, fiber, 0, MTH_SENSOR_ENTRY(7, 9), false);
    write_count(bench, s, fiber, 1, false);
    check_tables(bench, s, fiber);
  }
  // fiber 7 is off, so only a count above 256 is refused
  write_count(bench, s, 7, MTH_SENSORS_MAX + 1, false);
  write_count(bench, s, 7, MTH_SENSORS_MAX);
  write_count(bench, s, 7, 0x10000u | 2u);
  write_bitmap(bench, s, 7, 0, 0x00F0000Fu);
  check_tables(bench, s, 7);
  start(bench, s);

  Bank out = s.run.bank;
  out.fibers = 0x77;
  Bank back = s.run.bank;
  for (uint32_t pair = 0; pair < s.run.pairs; pair++) {
    sample_loops(bench, s.run, pair);
    run_serviced(bench, s.run.launch(2ull * pair + 1) + 200);
    if (pair == out_pair) {
      commit_running(bench, s, out, pair);
      // fiber 3 is still enabled in the active bank
      write_bitmap(bench, s, 3, 0, 0xFFFFFFFFu, false);
      write_count(bench, s, 3, 1, false);
      write_sensor(bench, s, 7, 1, MTH_SENSOR_ENTRY(3, 4));
      check(bench.read(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit done before the boundary");
      check_tables(bench, s, 3);
    } else if (pair == back_pair) {
      check_applied(bench, s);
      load_fiber(bench, s, random, 3, 6);
      check_tables(bench, s, 3);
      commit_running(bench, s, back, pair);
      // fiber 3 is enabled in the staging bank of a pending commit
      write_sensor(bench, s, 3, 0, MTH_SENSOR_ENTRY(1, 2), false);
      write_count(bench, s, 3, 2, false);
      write_bitmap(bench, s, 7, 2, 0x0000F000u);
      check(bench.read(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit done before the boundary");
      check_tables(bench, s, 3);
    } else if (pair == back_pair + 1) {
      check_applied(bench, s);
    }
  }
  finish(bench, s, 4);
  std::printf("clocks %" PRIu64 "\n", bench.cycle);
}
