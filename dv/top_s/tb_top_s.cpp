#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <set>
#include <string>

#include "golay.h"
#include "mth_model.h"
#include "mth_model_laser.h"
#include "laser_s.h"
#include "mth_laser_drive.h"
#include "verdict_counts.h"

namespace {

std::vector<uint32_t> empty_bitmap() { return std::vector<uint32_t>(BITMAP_WORDS, 0); }

void mark(std::vector<uint32_t> &bitmap, uint32_t bin) { bitmap[bin / 32] |= 1u << (bin % 32); }

// a reflector at a window bin, marked unless told otherwise
void place(Env &env, std::vector<uint32_t> &bitmap, int fiber, uint32_t bin, Complex value,
           const Bank &bank, double fraction = 0.0, bool marked = true) {
  env.optics.add(fiber, double(bin + bank.bin_offset) + fraction, value);
  if (marked) mark(bitmap, bin);
}

Complex random_reflector(std::mt19937_64 &random, double low, double high) {
  std::uniform_real_distribution<double> size(low, high), angle(-M_PI, M_PI);
  return std::polar(size(random), angle(random));
}

// amplitude of reflector r of a fiber: its value at a whole-chip lag, 0 when
// nothing lies within two chips, -1 when a reflector between chips is near
double reflector_amplitude(const Env &env, const Snapshot &snapshot, int fiber, uint32_t bin) {
  double lag = double(bin + snapshot.bank.bin_offset);
  double result = 0.0;
  for (const Reflector &reflector : env.optics.reflectors(fiber)) {
    double distance = std::fabs(reflector.lag - lag);
    if (distance == 0.0) result = std::abs(reflector.value);
    else if (distance < 2.0 && reflector.lag != std::floor(reflector.lag)) return -1.0;
  }
  return result;
}

struct MagnitudeStats {
  unsigned frames = 0;
  unsigned compared = 0;
  unsigned empty = 0;
  unsigned bad = 0;
  double worst = 0.0;
};

// Sensor magnitudes against the product of the two reflectivities, with one
// scale per frame taken as the median ratio. A sensor on a marked bin
// without a reflector must read close to nothing.
void check_magnitudes(const Env &env, const Frame &frame, const Snapshot &snapshot,
                      MagnitudeStats &stats, double tolerance = 0.2) {
  std::vector<Snapshot::Output> layout = snapshot.layout();
  if (layout.size() != frame.body.size()) return;
  std::array<std::vector<uint32_t>, FIBERS> bins;
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    bins[fiber] = snapshot.tables.mark_bins(fiber, snapshot.bank.bins);
    if (bins[fiber].size() > REFLECTOR_MAX) bins[fiber].resize(REFLECTOR_MAX);
  }
  std::vector<double> product(layout.size(), -1.0), ratios;
  double largest = 0.0;
  for (size_t index = 0; index < layout.size(); index++) {
    const Snapshot::Output &out = layout[index];
    if (!out.valid) continue;
    double first = reflector_amplitude(env, snapshot, out.fiber, bins[out.fiber][out.first]);
    double second = reflector_amplitude(env, snapshot, out.fiber, bins[out.fiber][out.second]);
    if (first < 0 || second < 0) continue;
    product[index] = first * second;
    largest = std::max(largest, product[index]);
    if (product[index] > 0) ratios.push_back(word_magnitude(frame.body[index]) / product[index]);
  }
  if (ratios.empty()) return;
  std::nth_element(ratios.begin(), ratios.begin() + ratios.size() / 2, ratios.end());
  double scale = ratios[ratios.size() / 2];
  stats.frames++;
  for (size_t index = 0; index < layout.size(); index++) {
    if (product[index] < 0) continue;
    double measured = word_magnitude(frame.body[index]);
    bool good;
    if (product[index] == 0) {
      good = measured <= 0.02 * scale * largest + 2;
      stats.empty++;
    } else {
      double error = std::fabs(measured / (scale * product[index]) - 1.0);
      stats.worst = std::max(stats.worst, error);
      good = error < tolerance;
      stats.compared++;
    }
    if (!good && stats.bad < 8)
      note("pair %u fiber %d sensor %u (%u, %u): magnitude %.1f, expected %.1f", frame.pair,
           layout[index].fiber, layout[index].sensor, layout[index].first, layout[index].second,
           measured, scale * product[index]);
    stats.bad += !good;
  }
}

void report_magnitudes(const MagnitudeStats &stats, unsigned least_frames) {
  note("magnitudes in %u frames: %u sensors compared (worst relative error %.3f), %u on empty "
       "marks, %u off",
       stats.frames, stats.compared, stats.worst, stats.empty, stats.bad);
  check(stats.frames >= least_frames, "magnitudes compared in only %u frames", stats.frames);
  check(stats.bad == 0, "%u sensor magnitudes off the reflectivity product", stats.bad);
}

// every launch on the grid, with its code chip by chip
void check_launches(Env &env, uint64_t from, uint64_t until, uint32_t code_log2) {
  uint64_t clocks = 8ull << code_log2;
  std::vector<int> code_a, code_b;
  golay_pair(int(code_log2), code_a, code_b);
  unsigned checked = 0, bad = 0;
  for (const Launch &launch : env.launches) {
    if (launch.cycle < from || launch.cycle + clocks >= until) continue;
    int64_t k = env.grid_index(launch.cycle);
    if ((k < 0 || launch.clocks != clocks) && bad < 3)
      note("launch at %" PRIu64 " (grid point 0 at %" PRIu64 "), gate %" PRIu64 " clocks",
           launch.cycle, env.grid_point(0), launch.clocks);
    if (k < 0) {
      bad++;
      continue;
    }
    const std::vector<int> &code = (k & 1) ? code_b : code_a;
    unsigned wrong = launch.clocks != clocks;
    for (uint64_t clock = 0; clock < launch.bits.size() && clock < clocks; clock++)
      if (launch.bits[clock] != (code[clock / 8] < 0)) wrong++;
    bad += wrong != 0;
    checked++;
  }
  note("launches checked %u, off the grid or with a wrong code %u", checked, bad);
  check(checked > 0 && bad == 0, "%u of %u launches off the grid or with a wrong code", bad,
        checked);
}

// start running and wait for the loops to settle
void start(Host &host, unsigned settle_pairs = 6) {
  host.mark_base();
  host.env.enable_at_next_pps();
  host.env.run_polling(settle_pairs * 2 * host.env.grid_period);
}

const Snapshot *snapshot_of(const Host &host, const Frame &frame) {
  auto found = host.epochs.find(frame.epoch);
  return found == host.epochs.end() ? nullptr : &found->second;
}

// ---------------------------------------------------------------- model

mth::Config model_config(const Snapshot &snapshot, uint32_t epoch, uint32_t layout_epoch) {
  mth::Config config = bank_config(snapshot.bank, mth::Variant::S);
  config.epoch = epoch;
  config.layout_epoch = layout_epoch;
  return config;
}

mth::STables model_tables(const Tables &tables) {
  mth::STables result;
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    for (uint32_t word = 0; word < BITMAP_WORDS; word++)
      result.write_bitmap(fiber, word, tables.bitmap[fiber][word]);
    for (uint32_t sensor = 0; sensor < SENSOR_MAX; sensor++)
      result.write_sensor(fiber, sensor, tables.sensor[fiber][sensor]);
    result.write_sensors(fiber, tables.count[fiber]);
  }
  return result;
}

struct ModelResult {
  unsigned compared = 0;
  unsigned matched = 0;
  uint64_t words = 0;
  uint64_t wrong = 0;
  // accumulated phase against the double model, per-sensor mean removed,
  // sensors selected by bin amplitudes and by output magnitude
  double phase_rms = 0.0;
  unsigned phase_used = 0;
  double model_rms = 0.0;
  double output_rms = 0.0;
  unsigned output_used = 0;
  double model_output_rms = 0.0;
};

// Every published frame against the bit-true model, in pair order. Where a
// pair may have reached the unwrap stage and then been dropped, the model's
// unwrap state is given up until the next initialization.
//
// With the correction, angles holds the correction angles of every shot by
// its launch clock from the release, and a shot not in it has none.
using FrameVisit = std::function<void(const Frame &, const mth::Frame &, const mth::SensorTrace &)>;

ModelResult compare_with_model(
    Env &env, const Host &host, bool drops, bool phase_error,
    const std::map<uint64_t, std::vector<uint32_t>> *angles = nullptr, const FrameVisit &visit = nullptr) {
  mth::BitModel model(mth::Variant::S);
  mth::DoubleModel reference(mth::Variant::S);
  uint64_t clock_zero = env.release_cycle;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + clock_zero;
    if (index >= env.samples.size()) return 0;
    return env.samples[index][lane];
  };
  ModelResult result;
  const mth::Selection selections[2] = {mth::Selection::BINS, mth::Selection::OUTPUTS};
  std::map<unsigned, std::vector<double>> errors[2];
  std::map<unsigned, double> init_error[2];
  double model_square[2] = {0, 0};
  unsigned model_used[2] = {0, 0};
  const Frame *previous = nullptr;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    mth::PairControl control;
    if (!snapshot || !pair_control(env, frame, control)) {
      check(false, "pair %u: no bank or launches for the model", frame.pair);
      model.lose_unwrap_state();
      continue;
    }
    if (drops && previous && frame.pair != previous->pair + 1) model.lose_unwrap_state();
    previous = &frame;
    if (angles) {
      for (mth::ShotControl *shot : {&control.a, &control.b}) {
        auto found = angles->find(shot->launch_clock);
        if (found != angles->end()) shot->laser_angle = found->second;
      }
    }
    mth::Config config = model_config(*snapshot, frame.epoch, frame.layout_epoch);
    mth::STables tables = model_tables(snapshot->tables);
    mth::SensorTrace trace;
    mth::Frame predicted = model.sensor_frame(source, control, config, tables, &trace);
    result.compared++;
    unsigned wrong = 0;
    for (size_t index = 0; index < frame.body.size(); index++) {
      uint32_t expected = index < predicted.body.size() ? predicted.body[index] : 0;
      uint32_t mask = predicted.body_known ? 0xFFFFFFFF : 0xFF000000;
      if ((frame.body[index] ^ expected) & mask) {
        if (result.wrong + wrong < 6)
          note("pair %u output %zu: 0x%08x, model 0x%08x", frame.pair, index, frame.body[index],
               expected);
        wrong++;
      }
    }
    check(predicted.body.size() == frame.body.size(), "pair %u: %zu words, model %zu",
          frame.pair, frame.body.size(), predicted.body.size());
    check(predicted.header.flags == frame.flags, "pair %u: flags 0x%x, model 0x%x", frame.pair,
          frame.flags, predicted.header.flags);
    check(predicted.header.outputs == frame.outputs, "pair %u: outputs %u, model %u", frame.pair,
          frame.outputs, predicted.header.outputs);
    result.words += frame.body.size();
    result.wrong += wrong;
    result.matched += wrong == 0;
    if (visit) visit(frame, predicted, trace);

    if (!phase_error) continue;
    mth::SensorReference exact = reference.sensors(source, control, config, tables);
    for (int kind = 0; kind < 2; kind++) {
      mth::Accuracy own = mth::sensor_accuracy(trace.sensors, exact, selections[kind]);
      model_square[kind] += own.rms_rad * own.rms_rad * own.used;
      model_used[kind] += own.used;
      if (exact.sensors.size() != frame.body.size()) continue;
      std::vector<bool> selected = mth::select_sensors(exact, selections[kind]);
      for (size_t index = 0; index < exact.sensors.size(); index++) {
        const mth::SensorDouble &sensor = exact.sensors[index];
        if (!selected[index]) continue;
        unsigned key = sensor.fiber * SENSOR_MAX + sensor.sensor;
        if (frame.flags & 1) {
          init_error[kind][key] = sensor.out.phase;
          errors[kind][key].clear();
          continue;
        }
        auto init = init_error[kind].find(key);
        if (init == init_error[kind].end()) continue;
        double error = std::remainder(word_phase(frame.body[index]) -
                                          (sensor.out.phase - init->second), 2 * M_PI);
        errors[kind][key].push_back(error);
      }
    }
  }
  double rms[2] = {0, 0};
  unsigned used[2] = {0, 0};
  for (int kind = 0; kind < 2; kind++) {
    double square = 0;
    for (const auto &entry : errors[kind]) {
      if (entry.second.size() < 4) continue;
      double mean = 0;
      for (double error : entry.second) mean += error;
      mean /= entry.second.size();
      for (double error : entry.second) square += (error - mean) * (error - mean);
      used[kind] += entry.second.size();
    }
    rms[kind] = used[kind] ? std::sqrt(square / used[kind]) : 0.0;
  }
  result.phase_rms = rms[0];
  result.phase_used = used[0];
  result.output_rms = rms[1];
  result.output_used = used[1];
  result.model_rms = model_used[0] ? std::sqrt(model_square[0] / model_used[0]) : 0.0;
  result.model_output_rms = model_used[1] ? std::sqrt(model_square[1] / model_used[1]) : 0.0;
  note("frames against the bit-true model %u, matching %u, words %" PRIu64 ", wrong %" PRIu64,
       result.compared, result.matched, result.words, result.wrong);
  check(result.wrong == 0, "%" PRIu64 " body words differ from the model", result.wrong);
  return result;
}

// Host table traffic while the datapath reads the same RAM: reads of any
// written word must return it, and writes to a fiber that no bank in use
// enables must land, whatever the walk or the bitmap lookups are doing
void run_with_table_traffic(Host &host, uint64_t clocks, int write_fiber,
                            std::mt19937_64 &random) {
  Env &env = host.env;
  uint64_t end = env.cycle + clocks;
  uint64_t next_poll = env.cycle;
  unsigned reads = 0, writes = 0, wrong = 0;
  while (env.cycle + 40 < end) {
    if (env.cycle >= next_poll) {
      env.poll_ring();
      next_poll = env.cycle + 300;
    }
    int fiber = int(random() % FIBERS);
    uint32_t addr, expected;
    if (random() % 2) {
      uint32_t word = uint32_t(random() % BITMAP_WORDS);
      if (!host.shadow.bitmap_written[fiber][word]) continue;
      addr = bitmap_addr(fiber, word);
      expected = host.shadow.bitmap[fiber][word];
    } else {
      uint32_t sensor = uint32_t(random() % SENSOR_MAX);
      if (!host.shadow.sensor_written[fiber][sensor]) continue;
      addr = sensor_addr(fiber, sensor);
      expected = host.shadow.sensor[fiber][sensor];
    }
    uint32_t value = env.read(addr);
    reads++;
    if (value != expected && wrong++ < 4)
      note("table read 0x%04x: 0x%08x, written 0x%08x", addr, value, expected);
    if (write_fiber >= 0 && random() % 3 == 0) {
      uint32_t sensor = uint32_t(random() % SENSOR_MAX);
      uint32_t entry = sensor_entry(uint32_t(random() % 512), uint32_t(random() % 512));
      host.table_write(sensor_addr(write_fiber, sensor), entry, Expect::OKAY);
      uint32_t word = uint32_t(random() % BITMAP_WORDS);
      host.table_write(bitmap_addr(write_fiber, word), uint32_t(random()), Expect::OKAY);
      writes += 2;
    }
  }
  env.run_until(end);
  note("table traffic: %u reads, %u writes, %u reads wrong", reads, writes, wrong);
  check(reads > 100 && wrong == 0, "%u of %u table reads wrong during traffic", wrong, reads);
}

// ---------------------------------------------------------------- tables

void test_tables(Env &env) {
  Host host(env);
  env.reset(16);
  env.run(2);

  uint32_t caps = env.read(MTH_CAPS);
  uint32_t expected_caps = 1u | (MAX_CODE_LOG2 << 4) | (MAX_BINS << 16);
  check(caps == expected_caps, "CAPS 0x%08x, expected 0x%08x", caps, expected_caps);
  uint32_t version = env.read(MTH_VERSION);
  check(version == RELEASE_VERSION, "VERSION 0x%08x, expected 0x%08x for release 1.5", version,
        RELEASE_VERSION);
  check(env.read(REG_LASER_STATUS) == 0 && env.read(REG_LASER_FREQ) == 0,
        "LASER_STATUS 0x%08x, LASER_FREQ 0x%08x after reset", env.read(REG_LASER_STATUS),
        env.read(REG_LASER_FREQ));
  check(env.read(MTH_STAGING + BANK_LASER) == aux::LASER_RESET &&
            env.read(MTH_ACTIVE + BANK_LASER) == aux::LASER_RESET,
        "LASER reads 0x%08x staged, 0x%08x active after reset", env.read(MTH_STAGING + BANK_LASER),
        env.read(MTH_ACTIVE + BANK_LASER));
  check(env.read(MTH_STAGING + BANK_LASER_AVERAGE) == LASER_AVERAGE_RESET &&
            env.read(MTH_ACTIVE + BANK_LASER_AVERAGE) == LASER_AVERAGE_RESET,
        "LASER_AVERAGE reads 0x%08x staged, 0x%08x active after reset",
        env.read(MTH_STAGING + BANK_LASER_AVERAGE), env.read(MTH_ACTIVE + BANK_LASER_AVERAGE));
  check(env.read(MTH_STAGING + MTH_BANK_FIBERS) == 0, "staging FIBERS not 0 after reset in S");
  check(env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == 0, "active FIBERS not 0 after reset in S");
  for (int fiber = 0; fiber < FIBERS; fiber++)
    check(env.read(sensors_addr(fiber)) == 0, "SENSORS[%d] not 0 after reset", fiber);

  // never-written words are readable
  CsrResult unwritten = env.host.read_full(bitmap_addr(5, 3));
  check(unwritten.resp == AXI_OKAY, "read of a never-written bitmap word answered %u",
        unwritten.resp);
  unwritten = env.host.read_full(sensor_addr(6, 200));
  check(unwritten.resp == AXI_OKAY, "read of a never-written sensor answered %u", unwritten.resp);

  // range and reserved bits
  host.table_write(sensors_addr(2), 256, Expect::OKAY);
  host.table_write(sensors_addr(2), 257, Expect::SLVERR);
  host.table_write(sensors_addr(2), 0x1FF, Expect::SLVERR);
  check(env.read(sensors_addr(2)) == 256, "SENSORS[2] changed by a refused write");
  host.table_write(sensors_addr(2), 0xFFFF0005, Expect::OKAY);
  uint32_t count = env.read(sensors_addr(2));
  check(count == 5, "SENSORS[2] reads 0x%08x after writing 0xFFFF0005", count);
  host.table_write(sensors_addr(2), 0x00000301, Expect::SLVERR);
  check(env.read(sensors_addr(2)) == 5, "SENSORS[2] changed by a refused write");
  host.table_write(sensor_addr(1, 7), 0xFFFFFFFF, Expect::OKAY);
  uint32_t entry = env.read(sensor_addr(1, 7));
  check(entry == 0x01FF01FF, "SENSOR[1][7] reads 0x%08x after writing all ones", entry);
  host.table_write(bitmap_addr(7, BITMAP_WORDS - 1), 0xA5A5F00F, Expect::OKAY);
  check(env.read(bitmap_addr(7, BITMAP_WORDS - 1)) == 0xA5A5F00F, "last bitmap word of fiber 7");

  // random contents of every fiber, read back
  std::mt19937_64 random(env.seed);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap(BITMAP_WORDS);
    for (auto &word : bitmap) word = uint32_t(random());
    std::vector<std::pair<uint32_t, uint32_t>> sensors(fiber == 0 ? 256 : 1 + random() % 256);
    for (auto &sensor : sensors) sensor = {uint32_t(random() % 512), uint32_t(random() % 512)};
    host.load_fiber(fiber, bitmap, sensors);
  }
  for (int fiber = 0; fiber < FIBERS; fiber++) host.verify_fiber(fiber);

  // check 8 counts the sensors of the enabled fibers and the trailer: 1,015
  // outputs fill a page
  env.write_ok(MTH_GRID_PERIOD, WALK_CLOCKS);
  for (int fiber = 0; fiber < FIBERS; fiber++) host.table_write(sensors_addr(fiber), 0, Expect::OKAY);
  host.table_write(sensors_addr(0), 256, Expect::OKAY);
  host.table_write(sensors_addr(1), 256, Expect::OKAY);
  host.table_write(sensors_addr(2), 256, Expect::OKAY);
  host.table_write(sensors_addr(3), 248, Expect::OKAY);
  host.table_write(sensors_addr(4), 256, Expect::OKAY);
  Bank bank;
  bank.fibers = 0x0F;
  host.program(bank);
  env.write_ok(MTH_COMMIT, 1);
  uint32_t commit = env.read(MTH_COMMIT);
  check(commit == (MTH_COMMIT_ERROR | CAUSE_SLOT << 8),
        "COMMIT 0x%08x for 1,016 outputs, expected cause 8", commit);
  host.table_write(sensors_addr(3), 247, Expect::OKAY);
  check(host.commit_bank(bank), "commit of 1,015 outputs refused");
  check(env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == 0x0F, "active FIBERS not taken");

  // enabled fibers refuse table writes, others take them, reads always work
  Tables before = host.shadow;
  host.table_write(sensors_addr(0), 3, Expect::SLVERR);
  host.table_write(bitmap_addr(1, 0), 0x1234, Expect::SLVERR);
  host.table_write(sensor_addr(2, 5), sensor_entry(1, 2), Expect::SLVERR);
  host.table_write(sensor_addr(3, 255), sensor_entry(3, 4), Expect::SLVERR);
  host.table_write(bitmap_addr(4, 2), 0x00FF00FF, Expect::OKAY);
  host.table_write(sensor_addr(7, 0), sensor_entry(9, 10), Expect::OKAY);
  for (int fiber = 0; fiber < FIBERS; fiber++) host.verify_fiber(fiber);
  check(host.shadow.count[0] == before.count[0], "SENSORS[0] taken while enabled");

  // check 10: the walk needs WALK_CLOCKS between grid points
  env.write_ok(MTH_GRID_PERIOD, WALK_CLOCKS - 1);
  bank.fibers = 0x03;
  host.program(bank);
  env.write_ok(MTH_COMMIT, 1);
  commit = env.read(MTH_COMMIT);
  check(commit == (MTH_COMMIT_ERROR | CAUSE_WALK << 8),
        "COMMIT 0x%08x with GRID_PERIOD %u, expected cause 10", commit, WALK_CLOCKS - 1);
  check(env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == 0x0F, "refused commit changed the active bank");
  env.write_ok(MTH_GRID_PERIOD, WALK_CLOCKS);
  check(host.commit_bank(bank), "commit at GRID_PERIOD %u refused", WALK_CLOCKS);
  host.table_write(sensors_addr(3), 17, Expect::OKAY);
  host.table_write(sensors_addr(1), 17, Expect::SLVERR);

  // reset with the tables loaded: counts and banks return, the RAM is
  // rewritten by the host, and the first clock after reset takes an access
  env.run(3);
  env.top->i_rst_n = 0;
  env.reset(5);
  env.host.start_write(sensor_addr(0, 0), sensor_entry(11, 12));
  env.host.start_read(sensors_addr(1));
  env.run(1);
  uint64_t waited = 0;
  while ((env.host.write_busy() || env.host.read_busy()) && waited++ < 100) env.run(1);
  check(!env.host.write_busy() && !env.host.read_busy(), "first accesses after reset hang");
  check(env.host.write_resp() == AXI_OKAY, "first table write after reset answered %u",
        env.host.write_resp());
  check(env.host.read_result().data == 0, "SENSORS[1] reads %u right after reset",
        env.host.read_result().data);
  note("first accesses after reset: AW taken %" PRId64 " clocks after the release clock",
       int64_t(env.host.aw_cycle - env.release_cycle));
  check(env.read(sensor_addr(0, 0)) == sensor_entry(11, 12), "first write after reset lost");
  host.shadow.reset();
  for (int fiber = 0; fiber < FIBERS; fiber++)
    check(env.read(sensors_addr(fiber)) == 0, "SENSORS[%d] not 0 after reset", fiber);
  host.shadow.sensor[0][0] = sensor_entry(11, 12);
  host.shadow.sensor_written[0][0] = true;
  check(env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == 0, "active FIBERS survived reset");
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap(BITMAP_WORDS);
    for (auto &word : bitmap) word = uint32_t(random());
    std::vector<std::pair<uint32_t, uint32_t>> sensors(1 + random() % 256);
    for (auto &sensor : sensors) sensor = {uint32_t(random() % 512), uint32_t(random() % 512)};
    host.load_fiber(fiber, bitmap, sensors);
  }
  for (int fiber = 0; fiber < FIBERS; fiber++) host.verify_fiber(fiber);
}

// ---------------------------------------------------------------- sensors

// Directed sensor tables on six fibers: shared reflectors, reversed order,
// FIRST equal to SECOND, indices at and past the mark count, marks past the
// window, a fiber with no marks, one with no sensors and one with 256.
void test_sensors(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  setup.pages = 1;
  Bank &bank = setup.bank;
  bank.window(7, 200, 10, 220);
  bank.guard = 16;
  bank.unwrap = 0;
  bank.fibers = 0xEF;
  env.optics.config.noise(40, 2.0);
  env.optics.config.if_offset_hz = 30e3;
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 3 + 1);

  // fiber 0: seven marks, one reflector between chips, marks past the window
  std::vector<uint32_t> bitmap = empty_bitmap();
  const uint32_t bins0[] = {5, 20, 21, 77, 150, 199};
  for (uint32_t bin : bins0) place(env, bitmap, 0, bin, random_reflector(random, 60, 200), bank);
  place(env, bitmap, 0, 40, Complex(120, 50), bank, 0.5);
  for (uint32_t bin = 200; bin < 300; bin += 3) mark(bitmap, bin);
  bitmap[BITMAP_WORDS - 1] = 0xFFFFFFFF;
  host.load_fiber(0, bitmap,
                  {{0, 1}, {1, 0}, {2, 2}, {0, 3}, {0, 4}, {4, 0}, {5, 6}, {6, 7}, {300, 1},
                   {1, 511}, {6, 6}, {1, 2}, {2, 1}, {7, 7}});

  // fiber 1: no marks, so every sensor is invalid
  host.load_fiber(1, empty_bitmap(), {{0, 0}, {0, 1}, {1, 0}});

  // fiber 2: 60 random reflectors, 100 random sensors reaching past the marks
  bitmap = empty_bitmap();
  std::set<uint32_t> used;
  while (used.size() < 60) used.insert(uint32_t(random() % bank.bins));
  for (uint32_t bin : used) place(env, bitmap, 2, bin, random_reflector(random, 40, 120), bank);
  std::vector<std::pair<uint32_t, uint32_t>> sensors;
  for (int index = 0; index < 100; index++)
    sensors.push_back({uint32_t(random() % 66), uint32_t(random() % 66)});
  host.load_fiber(2, bitmap, sensors);

  // fiber 3: marks on bins without a reflector between real ones
  bitmap = empty_bitmap();
  place(env, bitmap, 3, 30, Complex(150, 0), bank);
  mark(bitmap, 60);
  place(env, bitmap, 3, 90, Complex(0, 150), bank);
  mark(bitmap, 120);
  host.load_fiber(3, bitmap, {{0, 2}, {0, 1}, {1, 2}, {3, 0}, {1, 3}, {2, 0}});

  // fiber 4: loaded but not enabled
  bitmap = empty_bitmap();
  place(env, bitmap, 4, 50, Complex(150, 0), bank);
  host.load_fiber(4, bitmap, {{0, 0}});

  // fiber 5: 32 adjacent reflectors, neighbours as sensors
  bitmap = empty_bitmap();
  for (uint32_t bin = 100; bin < 132; bin++)
    place(env, bitmap, 5, bin, random_reflector(random, 40, 120), bank);
  sensors.clear();
  for (uint32_t index = 0; index + 1 < 32; index++) sensors.push_back({index, index + 1});
  host.load_fiber(5, bitmap, sensors);

  // fiber 6: reflectors, no sensors
  bitmap = empty_bitmap();
  place(env, bitmap, 6, 70, Complex(150, 0), bank);
  host.load_fiber(6, bitmap, {});

  // fiber 7: 256 sensors over 20 reflectors
  bitmap = empty_bitmap();
  for (uint32_t index = 0; index < 20; index++)
    place(env, bitmap, 7, 3 + 9 * index, random_reflector(random, 40, 120), bank);
  sensors.clear();
  for (uint32_t index = 0; index < 256; index++) sensors.push_back({index % 20, (index / 20) % 21});
  host.load_fiber(7, bitmap, sensors);

  for (int fiber = 0; fiber < FIBERS; fiber++) host.verify_fiber(fiber);
  check(host.commit_bank(bank), "commit refused");
  start(host);
  run_with_table_traffic(host, 30 * 2 * setup.period, 4, random);
  std::vector<uint32_t> end = host.account_pairs();
  check_launches(env, env.origin, env.cycle, bank.code);
  compare_with_model(env, host, false, false);

  // magnitudes, and static increments: reversed twins exactly opposite,
  // a reflector with itself exactly 0
  MagnitudeStats stats;
  unsigned twins = 0, twins_bad = 0, still_bad = 0, self_bad = 0;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (!snapshot || frame.body.size() != snapshot->outputs()) continue;
    check_magnitudes(env, frame, *snapshot, stats);
    if (frame.flags & 1) continue;
    const std::vector<uint32_t> &body = frame.body;
    // fiber 0 occupies words 0 to 13
    auto increment = [&](unsigned index) { return int32_t(sign_extend(body[index] & 0xFFFFFF, 24)); };
    const unsigned pairs[][2] = {{0, 1}, {4, 5}, {11, 12}};
    for (const auto &pair : pairs) {
      twins++;
      int32_t sum = increment(pair[0]) + increment(pair[1]);
      bool magnitude_equal = (body[pair[0]] >> 25) == (body[pair[1]] >> 25);
      if (std::abs(sum) > 1 || !magnitude_equal) {
        if (twins_bad++ < 4)
          note("pair %u: reversed sensors 0x%08x and 0x%08x", frame.pair, body[pair[0]],
               body[pair[1]]);
      }
    }
    for (unsigned index : {2u, 10u}) {
      if ((body[index] & 0xFFFFFF) != 0 && self_bad++ < 4)
        note("pair %u: sensor %u on one reflector moved by %d", frame.pair, index,
             increment(index));
    }
    for (size_t index = 0; index < body.size(); index++) {
      if (body[index] == INVALID_WORD || word_magnitude(body[index]) < 64) continue;
      if (std::fabs(word_phase(body[index])) > 0.05) still_bad++;
    }
  }
  report_magnitudes(stats, 15);
  note("reversed twins %u, off %u; sensors on one reflector moving %u; static sensors moving %u",
       twins, twins_bad, self_bad, still_bad);
  check(twins >= 30 && twins_bad == 0, "%u of %u reversed twins not exactly opposite", twins_bad,
        twins);
  check(self_bad == 0, "%u increments of a reflector with itself", self_bad);
  check(still_bad == 0, "%u increments of a still scene above 50 mrad", still_bad);
  check(env.frames.size() >= 20, "only %zu frames", env.frames.size());
  check(end[EV_B_WITHOUT_A] == 0, "B without A counted %u times", end[EV_B_WITHOUT_A]);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- frames

// Random reflector arrays on all fibers with noise, IF offset, laser phase
// noise, strain, clipping on one lane and random sensor tables: every frame
// word for word against the bit-true model, and the accumulated sensor
// phase against the double-precision model
void test_frames(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4400;
  setup.pages = 2;
  Bank &bank = setup.bank;
  bank.window(8, 96, 6, 110);
  bank.unwrap = 1;
  bank.fibers = 0xFF;
  env.optics.config.noise(35, 3.0);
  env.optics.config.if_offset_hz = -45e3;
  env.optics.config.linewidth_hz = 500;
  env.optics.config.strain_amplitude = 2.0;
  env.optics.config.strain_hz = 400;
  env.optics.config.strain_lag = 50 + bank.bin_offset;
  env.optics.config.strain_fiber = 5;
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 29 + 3);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    double strong = fiber == 6 ? 900 : 150;
    for (uint32_t bin = random() % 4; bin < bank.bins; bin += 2 + random() % 5) {
      double fraction = random() % 6 == 0 ? 0.5 : 0.0;
      place(env, bitmap, fiber, bin, random_reflector(random, 30, strong), bank, fraction);
    }
    for (int extra = 0; extra < 3; extra++) mark(bitmap, random() % bank.bins);
    uint32_t marks = 0;
    for (uint32_t word : bitmap) marks += __builtin_popcount(word);
    std::vector<std::pair<uint32_t, uint32_t>> sensors(40 + random() % 60);
    for (auto &sensor : sensors)
      sensor = {uint32_t(random() % (marks + 2)), uint32_t(random() % (marks + 2))};
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 6);
  env.run_polling(30 * 2 * setup.period);
  std::vector<uint32_t> end = host.account_pairs();
  bool drops = end[EV_RING_FULL] + end[EV_OVERFLOW] + end[EV_WRITE_ERROR] > 0;
  ModelResult result = compare_with_model(env, host, drops, true);
  note("sense samples clipped %" PRIu64 ", reference samples clipped %" PRIu64,
       env.optics.sense_clipped, env.optics.reference_clipped);
  note("accumulated sensor phase against the double model: %.3f mrad rms over %u outputs "
       "(output magnitude above a tenth of the fiber mean, per-sensor mean removed); model's "
       "own phase error %.3f mrad rms",
       result.output_rms * 1e3, result.output_used, result.model_output_rms * 1e3);
  note("by bin amplitudes (both reflector sums above a tenth of the fiber mean): %.3f mrad rms "
       "over %u outputs; model's own phase error %.3f mrad rms",
       result.phase_rms * 1e3, result.phase_used, result.model_rms * 1e3);
  check(result.compared >= 20, "only %u frames compared", result.compared);
  check(result.output_used >= 1000, "only %u outputs for the phase error by magnitude",
        result.output_used);
  check(result.output_rms < 0.002,
        "sensor phase error by output magnitude %.3f mrad rms, 2 mrad", result.output_rms * 1e3);
  check(result.phase_used >= 1000, "only %u outputs for the phase error", result.phase_used);
  check(result.phase_rms < 0.002,
        "sensor phase error by bin amplitudes %.3f mrad rms, bound 2 mrad", result.phase_rms * 1e3);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- random

// Random traffic on a fixed seed: changing back-pressure, slow and rare error
// responses, a host that releases late, rare missing or clipped bursts, the
// high-pass unwrap, and fibers taken out, rewritten and put back while running
void test_random(Env &env) {
  Host host(env);
  std::mt19937_64 random(env.seed * 31 + 7);
  Setup setup;
  setup.period = 4400;
  setup.slots = 3;
  setup.pages = 2;
  Bank &bank = setup.bank;
  bank.window(7, 100, 3, 110);
  bank.unwrap = 0x33;
  bank.fibers = 0xDB;
  env.optics.config.noise(35, 3.0);
  env.optics.config.if_offset_hz = 25e3;
  env.optics.config.linewidth_hz = 300;
  env.optics.config.strain_amplitude = 1.5;
  env.optics.config.strain_hz = 500;
  env.optics.config.strain_lag = 40;
  env.optics.config.strain_fiber = 3;
  rare_bad_bursts(env.optics, random, 50);
  rare_write_errors(env.mem, random, 30, 80);
  env.record_samples = true;
  host.bring_up(setup);
  for (int fiber = 0; fiber < FIBERS; fiber++)
    for (uint32_t bin = random() % 3; bin < bank.bins; bin += 3 + random() % 6)
      env.optics.add(fiber, bin + bank.bin_offset, random_reflector(random, 40, 200));
  auto tables_for = [&](int fiber) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (const Reflector &reflector : env.optics.reflectors(fiber))
      if (random() % 5) mark(bitmap, uint32_t(reflector.lag) - bank.bin_offset);
    for (int extra = 0; extra < 4; extra++) mark(bitmap, random() % (bank.bins + 40));
    std::vector<std::pair<uint32_t, uint32_t>> sensors(random() % 120);
    for (auto &sensor : sensors) sensor = {uint32_t(random() % 24), uint32_t(random() % 24)};
    host.load_fiber(fiber, bitmap, sensors);
  };
  for (int fiber = 0; fiber < FIBERS; fiber++) tables_for(fiber);
  check(host.commit_bank(bank), "commit refused");
  start(host, 4);

  Bank current = bank;
  for (int step = 0; step < 24; step++) {
    env.mem.config.aw_ready_percent = 20 + int(random() % 81);
    env.mem.config.w_ready_percent = 10 + int(random() % 91);
    env.mem.config.b_delay_max = 2 + int(random() % 120);
    env.release_frames = random() % 4 != 0;
    env.run_polling(3 * setup.period);
    if (step % 8 != 5) continue;

    // a fiber out, rewritten and back
    int fiber;
    do fiber = int(random() % FIBERS);
    while (!(current.fibers >> fiber & 1));
    Bank off = current;
    off.fibers &= ~(1u << fiber);
    if (off.fibers == 0) continue;
    check(host.commit_bank(off), "commit without fiber %d refused", fiber);
    tables_for(fiber);
    current = off;
    current.fibers |= 1u << fiber;
    current.unwrap = random() % 2 ? 0x33 : 0x01;
    check(host.commit_bank(current), "commit with fiber %d refused", fiber);
  }
  env.release_frames = true;
  env.mem.config.aw_ready_percent = env.mem.config.w_ready_percent = 100;
  env.run_polling(4 * setup.period);
  std::vector<uint32_t> end = host.account_pairs();
  compare_with_model(env, host, true, false);
  note("bursts %" PRIu64 ", host frames %zu", env.mem.burst_count(), env.frames.size());
  check(env.frames.size() == end[EV_FRAME], "host read %zu frames, counter %u", env.frames.size(),
        end[EV_FRAME]);
  check(end[EV_WRITE_ERROR] + end[EV_RING_FULL] > 0, "no frame dropped by the ring or a response");
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- marks

// 512 marks on one fiber, 513 on another (flag bit 5), 511 in the window with
// more beyond it on a third, where index 511 is past the count; then the
// fiber with too many marks is disabled
void test_marks(Env &env) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.window(6, 600, 0, 600);
  bank.guard = 16;
  bank.fibers = 0x07;
  setup.period = bank.spacing();
  env.optics.config.sense_noise_rms = 1.0;
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 5 + 2);

  // fiber 0: bins 0 to 511; fiber 1: bins 0 to 512; fiber 2: 511 spread
  // marks in the window and more past it
  std::vector<uint32_t> bitmap[3] = {empty_bitmap(), empty_bitmap(), empty_bitmap()};
  for (uint32_t bin = 0; bin < 512; bin++) mark(bitmap[0], bin);
  for (uint32_t bin = 0; bin < 513; bin++) mark(bitmap[1], bin);
  std::vector<uint32_t> spread;
  for (uint32_t bin = 0; bin < bank.bins && spread.size() < 511; bin++)
    if (bin % 7 != 3) spread.push_back(bin);
  for (uint32_t bin : spread) mark(bitmap[2], bin);
  for (uint32_t bin = bank.bins; bin < MAX_BINS; bin += 2) mark(bitmap[2], bin);

  // reflectors at a few of the marks, the last index included
  for (int fiber = 0; fiber < 2; fiber++)
    for (uint32_t bin : {0u, 100u, 255u, 256u, 400u, 511u})
      place(env, bitmap[fiber], fiber, bin, random_reflector(random, 300, 900), bank);
  place(env, bitmap[1], 1, 512, Complex(900, 0), bank);
  for (uint32_t index : {0u, 200u, 510u})
    place(env, bitmap[2], 2, spread[index], random_reflector(random, 300, 900), bank);

  std::vector<std::pair<uint32_t, uint32_t>> sensors = {
      {0, 511}, {511, 0}, {100, 255}, {255, 256}, {400, 511}, {511, 511}, {256, 0}, {0, 400}};
  host.load_fiber(0, bitmap[0], sensors);
  host.load_fiber(1, bitmap[1], sensors);
  host.load_fiber(2, bitmap[2], {{0, 200}, {200, 510}, {510, 510}, {0, 511}, {511, 3}});
  check(host.commit_bank(bank), "commit refused");
  start(host);
  env.run_polling(12 * 2 * setup.period);

  // without fiber 1 the flag goes
  env.write_ok(MTH_GRID_PERIOD, setup.period);
  Bank second = bank;
  second.fibers = 0x05;
  check(host.commit_bank(second), "second commit refused");
  env.run_polling(8 * 2 * setup.period);
  host.account_pairs();

  unsigned flagged = 0, clear = 0;
  compare_with_model(env, host, false, false);
  MagnitudeStats stats;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (!snapshot) continue;
    if (frame.flags & FLAG_OVER_MARKS) flagged++;
    else clear++;
    check_magnitudes(env, frame, *snapshot, stats);
  }
  note("frames with flag bit 5: %u, without: %u, invalid words %" PRIu64, flagged, clear,
       host.invalid_words);
  check(host.invalid_words >= 2 * env.frames.size(), "index 511 of fiber 2 not taken as invalid");
  check(flagged >= 5 && clear >= 4, "flag bit 5 in %u frames and clear in %u", flagged, clear);
  report_magnitudes(stats, 8);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- adjacent

// every bin of 128 marked on all eight fibers, so reflector sums come one
// per clock for the whole window
void test_adjacent(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  Bank &bank = setup.bank;
  bank.window(7, 128, 4, 140);
  bank.fibers = 0xFF;
  setup.pages = 2;
  env.optics.config.noise(40, 2.0);
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 7 + 3);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 0; bin < bank.bins; bin++)
      place(env, bitmap, fiber, bin, random_reflector(random, 60, 180), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index + 1 < 128; index++) sensors.push_back({index, index + 1});
    for (uint32_t index = 0; sensors.size() < 200; index += 3) sensors.push_back({index + 2, index});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused");
  start(host);
  run_with_table_traffic(host, 20 * 2 * setup.period, -1, random);
  host.account_pairs();
  MagnitudeStats stats;
  compare_with_model(env, host, false, false);
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (snapshot) check_magnitudes(env, frame, *snapshot, stats);
  }
  report_magnitudes(stats, 12);
  note("sense samples clipped by the optics %" PRIu64, env.optics.sense_clipped);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- strain

// aux interferometer as in the model study: a beat at fs/4, one chip,
// +73 kHz, a bias of 1 rad drifting by 2 rad/s, 60 dB per chip
void nominal_aux(Env &env) {
  env.optics.aux.enabled = true;
  env.optics.aux.if_period = 4;
  env.optics.aux.delay = 8.0;
  env.optics.aux.offset_hz = 73e3;
  env.optics.aux.bias = 1.0;
  env.optics.aux.drift = 2.0;
  env.optics.aux.snr_chip_db = 60.0;
}

uint32_t laser_word(bool enable, uint32_t bandwidth) {
  LaserField field;
  field.enable = enable;
  field.bandwidth = bandwidth;
  return field.word();
}

// Tracker state once locked. The magnitude is the DDC gain of 3 times the
// vectoring gain of 1.6468 on the aux amplitude, and the frequency gives the
// beat offset.
void check_locked_status(Env &env) {
  uint32_t status = env.read(REG_LASER_STATUS);
  int32_t freq = int32_t(env.read(REG_LASER_FREQ));
  double beat_hz = double(freq) * 60e6 / 4294967296.0;
  double magnitude = double(status >> 16);
  double nominal = 3.0 * 1.6468 * env.optics.aux.amplitude;
  note("LASER_STATUS 0x%08x (stage %u, magnitude %.0f, nominal %.0f), beat offset %.1f Hz, set "
       "%.1f Hz",
       status, status >> 1 & 3, magnitude, nominal, beat_hz, env.optics.aux.offset_hz);
  check((status & 7) == (1u | 2u << 1), "LASER_STATUS 0x%08x, expected locked in stage 2", status);
  check(std::fabs(magnitude / nominal - 1.0) < 0.03, "aux magnitude %.0f, nominal %.0f", magnitude,
        nominal);
  check(std::fabs(beat_hz - env.optics.aux.offset_hz) < 5e3, "beat offset %.1f Hz, set %.1f Hz",
        beat_hz, env.optics.aux.offset_hz);
}

// chips until LOCKED from the first launch: the aid, the wide stage and the
// dwell, 2^(s+3) + 16,400, with room for the realignments and the windows
uint64_t lock_clocks(uint32_t bandwidth) {
  return 8ull * ((8ull << (8 + bandwidth)) + 16400) * 3 / 2;
}

// Design review S6: a common reference reflector paired with 40 others, two
// sensors ending on one reflector, and a sinusoidal strain from bin 50 on.
// Accumulated sensor phase against the injected strain. With the correction
// the tracker locks first, the pairs before the lock are measured from the
// first pair after the origin and the corrected ones from the first corrected
// pair.
void strain_scene(Env &env, double linewidth_hz, bool corrected = false) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  Bank &bank = setup.bank;
  bank.window(7, 100, 4, 110);
  bank.unwrap = 1;
  bank.fibers = 0x06;
  env.optics.config.noise(40, 1.0);
  env.optics.config.linewidth_hz = linewidth_hz;
  env.optics.config.strain_amplitude = 8.0;
  env.optics.config.strain_hz = 60;
  const uint32_t strain_bin = 50;
  env.optics.config.strain_fiber = 2;
  env.optics.config.strain_lag = strain_bin + bank.bin_offset;
  env.record_samples = !corrected;
  const uint32_t bandwidth = 6;
  if (corrected) {
    nominal_aux(env);
    host.laser = laser_word(true, bandwidth);
  }
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 11 + 5);

  std::vector<uint32_t> bitmap = empty_bitmap();
  place(env, bitmap, 2, 3, Complex(150, 40), bank);
  std::vector<uint32_t> bins = {3};
  for (uint32_t bin = 10; bins.size() < 41; bin += 2) {
    place(env, bitmap, 2, bin, random_reflector(random, 80, 160), bank);
    bins.push_back(bin);
  }
  std::vector<std::pair<uint32_t, uint32_t>> sensors;
  for (uint32_t index = 1; index <= 40; index++) sensors.push_back({0, index});
  sensors.push_back({10, 30});
  sensors.push_back({20, 30});
  sensors.push_back({30, 0});
  host.load_fiber(2, bitmap, sensors);
  std::vector<uint32_t> plain = empty_bitmap();
  place(env, plain, 1, 20, Complex(150, 0), bank);
  place(env, plain, 1, 60, Complex(0, 150), bank);
  host.load_fiber(1, plain, {{0, 1}});
  check(host.commit_bank(bank), "commit refused");
  const Snapshot *snapshot = host.active_snapshot();
  uint64_t locked_at = 0;
  std::map<uint64_t, LaunchLook> looks;
  if (corrected) {
    host.mark_base();
    env.enable_at_next_pps();
    run_looking(env, 8, looks);
    locked_at = run_looking_until_applicable(env, lock_clocks(bandwidth), looks);
    check(locked_at != 0, "tracker not locked or average not settled %llu clocks after the origin",
          (unsigned long long)(env.cycle - env.origin));
    note("tracker locked and average settled %llu clocks after the origin",
         (unsigned long long)(locked_at - env.origin));
    check_locked_status(env);
    run_looking(env, 100, looks);
    check_locked_status(env);
  } else {
    start(host, 4);
    env.run_polling(50 * 2 * setup.period);
  }
  host.account_pairs();
  if (!corrected) compare_with_model(env, host, false, false);
  if (corrected) {
    HeldCheck held = check_held_values(env, looks, [&](uint32_t) { return snapshot; });
    held.report("held values");
    check(held.applied >= 40, "only %u applied frames with their held values checked",
          held.applied);
  }

  // strain seen by a reflector: the mean over A and B at the middle of its echo
  uint32_t chips = 1u << bank.code;
  auto strain_at = [&](uint32_t pair, uint32_t bin) {
    if (bin + bank.bin_offset < uint32_t(env.optics.config.strain_lag)) return 0.0;
    uint64_t a_launch = env.grid_point(2 * uint64_t(pair)) + setup.launch_delay;
    uint64_t echo = uint64_t(env.optics.config.modulator_delay) + 8 * (bin + bank.bin_offset) +
                    4 * chips;
    return 0.5 * (env.optics.strain_phase(a_launch + echo) +
                  env.optics.strain_phase(a_launch + setup.period + echo));
  };
  struct Tracking {
    double sum_square = 0, worst = 0, largest = 0;
    unsigned used = 0, still = 0, still_bad = 0;
    double rms() const { return used ? std::sqrt(sum_square / used) : 0.0; }
  };

  // frames of one kind from the first of them on, against that first one
  auto track = [&](bool applied) {
    Tracking result;
    const Frame *init = nullptr;
    for (size_t number = 0; number < env.frames.size(); number++) {
      const Frame &frame = env.frames[number];
      bool kind = env.frames[number].trailer & aux::APPLIED;
      if (kind != applied) {
        if (applied && init) init = nullptr;
        continue;
      }
      if (frame.flags & 1 || (applied && !init)) init = &frame;
      if (!init || frame.body.size() != sensors.size() + 1) continue;
      for (size_t index = 0; index < sensors.size(); index++) {
        uint32_t first = bins[sensors[index].first], second = bins[sensors[index].second];
        double truth = strain_at(frame.pair, second) - strain_at(frame.pair, first) -
                       (strain_at(init->pair, second) - strain_at(init->pair, first));
        double measured = word_phase(frame.body[1 + index]) - word_phase(init->body[1 + index]);
        if (strain_at(frame.pair, second) == strain_at(frame.pair, first)) {
          result.still++;
          if (std::fabs(measured) > 0.05) result.still_bad++;
          continue;
        }
        double error = measured - truth;
        result.sum_square += error * error;
        result.worst = std::max(result.worst, std::fabs(error));
        result.largest = std::max(result.largest, std::fabs(truth));
        result.used++;
      }
    }
    return result;
  };

  Tracking before = track(false);
  note("strain tracking at a laser linewidth of %.0f Hz%s over %u sensor outputs: rms %.2f mrad, "
       "worst %.2f mrad, largest phase %.2f rad; sensors off the strain %u, moving %u",
       env.optics.linewidth(), corrected ? ", pairs before the lock, uncorrected" : "", before.used,
       before.rms() * 1e3, before.worst * 1e3, before.largest, before.still, before.still_bad);
  Tracking result = before;
  if (corrected) {
    result = track(true);
    note("strain tracking at a laser linewidth of %.0f Hz with the correction over %u sensor "
         "outputs: rms %.2f mrad, worst %.2f mrad, largest phase %.2f rad; sensors off the "
         "strain %u, moving %u",
         env.optics.linewidth(), result.used, result.rms() * 1e3, result.worst * 1e3,
         result.largest, result.still, result.still_bad);
    unsigned after_lock = 0, applied = 0;
    for (size_t number = 0; number < env.frames.size(); number++) {
      uint64_t launch = env.grid_point(2ull * env.frames[number].pair) + setup.launch_delay;
      if (launch < locked_at) continue;
      after_lock++;
      applied += env.frames[number].trailer == (aux::ENABLED | aux::APPLIED);
    }
    check(after_lock >= 40 && applied == after_lock,
          "%u of %u frames launched after the lock and the settling corrected without a skip or "
          "a loss of lock",
          applied, after_lock);
  }
  check(result.used >= 400, "only %u tracking outputs", result.used);
  check(result.largest > 1.0, "strain phase stayed small (%.2f rad)", result.largest);
  check(result.rms() < 0.020, "tracking error %.2f mrad rms above 20 mrad", result.rms() * 1e3);
  check(result.still_bad == 0, "%u sensors off the strain moved by over 50 mrad", result.still_bad);
  host.summary();
  env.print_counts("end");
}

void test_strain(Env &env) { strain_scene(env, 0.0); }

// the same scene with a laser of 100 Hz linewidth
void test_strain_laser(Env &env) { strain_scene(env, 100.0); }

// the same with the correction, at the linewidth where the bound is first
// exceeded without it
void test_laser_strain(Env &env) { strain_scene(env, 100.0, true); }

// ---------------------------------------------------------------- commit

// Design review R6 with 512-chip codes: a commit that disables fibers 3 and
// 7, the host rewriting fiber 3 as soon as the specification lets it, then
// enabling fiber 3 again with its new tables. The host writes only while the
// next pair boundary is some way off, so each write is judged against a known
// bank: refused while fiber 3 is active, and, once EPOCH shows the new bank,
// either held back until PENDING reads 0 or, with drain_writes, written while
// the old epoch drains, where fiber 3 belongs to the replaced bank and every
// write must be refused.
void commit_flow(Env &env, uint32_t period, bool drain_writes) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.window(9, 12, 2, 14);
  bank.guard = uint32_t(period / 8 - 526);
  bank.fibers = 0xFF;
  setup.period = period;
  check(bank.spacing() <= period && bank.spacing() + 8 > period, "spacing %u", bank.spacing());
  env.record_samples = true;
  env.optics.config.noise(40, 2.0);
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 13 + 7);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin : {0u, 2u, 3u, 6u, 9u, 11u})
      place(env, bitmap, fiber, bin, random_reflector(random, 20, 50), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index < 40; index++)
      sensors.push_back({index % 6, (index / 6 + index % 6 + 1) % 7});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 8);
  env.run_polling(6 * 2 * setup.period);
  uint32_t status = env.read(MTH_STATUS);
  note("after %" PRIu64 " pairs: STATUS 0x%02x, LOOP_DELAY %u, missing bursts %u, frames %u",
       (env.cycle - env.origin) / (2 * setup.period), status, env.read(MTH_LOOP_DELAY),
       env.count(EV_MISSING), env.count(EV_FRAME));

  // no write from 60 clocks ahead of a pair boundary to 16 clocks after it
  auto clear_of_boundary = [&]() {
    uint64_t since = (env.cycle - env.grid_point(0)) % (2 * setup.period);
    return since >= 16 && since + 60 < 2 * setup.period;
  };

  // disabling commit at a random point of a pair
  env.run(random() % (2 * setup.period));
  Bank off = bank;
  off.fibers = 0x77;
  host.program(off);
  uint32_t old_epoch = env.read(MTH_EPOCH) & 0xFF;
  host.remember(off, old_epoch + 1);
  uint64_t commit_cycle = env.cycle;
  env.write_ok(MTH_COMMIT, 1);
  unsigned refused = 0, accepted_active = 0;
  while ((env.read(MTH_EPOCH) & 0xFF) == old_epoch && env.cycle < commit_cycle + 4 * setup.period) {
    if (!clear_of_boundary()) {
      env.run(8);
      continue;
    }
    uint64_t before = env.cycle;
    uint32_t resp = env.write(sensor_addr(3, 0), sensor_entry(300, 1));
    if (resp == AXI_OKAY) {
      accepted_active++;
      host.shadow.sensor[3][0] = sensor_entry(300, 1);
      uint64_t since = (before - env.grid_point(0)) % (2 * setup.period);
      note("table write from %" PRIu64 " to %" PRIu64 " accepted, %" PRIu64
           " clocks after a pair boundary, EPOCH %u",
           before, env.cycle, since, env.read(MTH_EPOCH) & 0xFF);
    } else {
      refused++;
    }
  }
  uint64_t applied_cycle = env.cycle;
  check(applied_cycle < commit_cycle + 4 * setup.period, "disabling commit never applied");
  check(refused > 0 && accepted_active == 0,
        "%u table writes accepted and %u refused while fiber 3 was active", accepted_active,
        refused);

  // the old epoch drains; the host waits for PENDING 0 or writes into it
  unsigned drain_writes_ok = 0, drain_writes_refused = 0, polls = 0;
  while (env.read(MTH_COMMIT) & MTH_COMMIT_PENDING) {
    polls++;
    if (drain_writes) {
      // sensor entries, a bitmap word and the count, in turn
      uint32_t addr = sensor_addr(3, 1 + polls % 39), value = sensor_entry(300, 2);
      if (polls % 8 == 3) addr = bitmap_addr(3, 0), value = 0x0000FFFF;
      if (polls % 8 == 7) addr = sensors_addr(3), value = 20 + polls % 16;
      // a write that meets the clock in which PENDING clears may pass, so an
      // accepted one is wrong only while PENDING still reads 1 after it
      uint32_t resp = host.table_write(addr, value, Expect::EITHER);
      if (resp != AXI_OKAY) drain_writes_refused++;
      else if (env.read(MTH_COMMIT) & MTH_COMMIT_PENDING) drain_writes_ok++;
    }
    if (env.cycle > applied_cycle + 3 * setup.period + WALK_CLOCKS) break;
  }
  uint64_t clear_cycle = env.cycle;
  uint32_t resp = env.write(sensor_addr(3, 0), sensor_entry(300, 1));
  check(resp == AXI_OKAY, "table write right after PENDING read 0 answered %u", resp);
  if (resp == AXI_OKAY) host.shadow.sensor[3][0] = sensor_entry(300, 1);
  host.active = off;
  note("disabling commit written at %" PRIu64 ", applied by %" PRIu64 ", PENDING 0 by %" PRIu64
       ": %u writes refused before the apply, %u COMMIT polls in the drain",
       commit_cycle, applied_cycle, clear_cycle, refused, polls);
  uint64_t last_boundary = applied_cycle - (applied_cycle - env.grid_point(0)) % (2 * setup.period);
  uint64_t last_b = last_boundary - setup.period + setup.launch_delay;
  note("last B launch of the old epoch at %" PRIu64 ", PENDING read 0 %" PRIu64
       " clocks after it (its window ends about %u clocks after the launch)",
       last_b, clear_cycle - last_b, 8 * (bank.round_trip + (1u << bank.code)));
  check(clear_cycle <= applied_cycle + 2 * setup.period + WALK_CLOCKS,
        "PENDING cleared %" PRIu64 " clocks after the apply", clear_cycle - applied_cycle);
  if (drain_writes) {
    note("table writes in the drain: %u accepted while pending, %u refused", drain_writes_ok,
         drain_writes_refused);
    check(drain_writes_refused > 0 && drain_writes_ok == 0,
          "%u table writes of the replaced bank's fiber accepted while PENDING read 1",
          drain_writes_ok);
  }

  // the rest of fiber 3 rewritten at once: new marks, two of them on bins
  // without a reflector, new sensors, half past the new mark count. Fiber 7
  // stays off and is rewritten too.
  std::vector<uint32_t> bitmap = empty_bitmap();
  for (uint32_t bin : {0u, 3u, 5u, 10u}) mark(bitmap, bin);
  std::vector<std::pair<uint32_t, uint32_t>> sensors;
  for (uint32_t index = 0; index < 60; index++) sensors.push_back({index % 8, (index + 1) % 4});
  host.load_fiber(3, bitmap, sensors);
  host.load_fiber(7, bitmap, {{0, 1}, {2, 3}});
  host.verify_fiber(3);
  env.run_polling(4 * 2 * setup.period);

  // enabling fiber 3 again: while pending, fiber 3 refuses and fiber 7 takes
  Bank on = bank;
  on.fibers = 0x7F;
  host.program(on);
  host.remember(on, (env.read(MTH_EPOCH) + 1) & 0xFF);
  while (!clear_of_boundary()) env.run(8);
  env.write_ok(MTH_COMMIT, 1);
  uint32_t resp3 = env.write(sensor_addr(3, 1), sensor_entry(2, 2));
  uint32_t resp7 = env.write(sensor_addr(7, 0), sensor_entry(5, 5));
  uint32_t staging = env.write(MTH_STAGING + MTH_BANK_GUARD, 3);
  bool still_pending = env.read(MTH_COMMIT) & MTH_COMMIT_PENDING;
  check(still_pending, "enabling commit no longer pending after three writes");
  if (still_pending) {
    check(resp3 == AXI_SLVERR, "fiber 3 table write answered %u while it waits to be enabled",
          resp3);
    check(resp7 == AXI_OKAY, "fiber 7 table write answered %u during the commit", resp7);
    check(staging == AXI_SLVERR, "staging write answered %u while PENDING", staging);
  }
  if (resp7 == AXI_OKAY) host.shadow.sensor[7][0] = sensor_entry(5, 5);
  uint64_t waited = 0;
  while ((env.read(MTH_COMMIT) & MTH_COMMIT_PENDING) && waited++ < 20000) env.poll_ring();
  check(!(env.read(MTH_COMMIT) & MTH_COMMIT_PENDING), "enabling commit never completed");
  host.active = on;
  host.table_write(sensor_addr(3, 1), sensor_entry(2, 2), Expect::SLVERR);
  host.table_write(sensor_addr(7, 1), sensor_entry(6, 6), Expect::OKAY);
  host.verify_fiber(3);
  host.verify_fiber(7);
  env.run_polling(8 * 2 * setup.period);
  host.account_pairs();

  // frames of each epoch, the last of the first epoch made with its tables
  std::map<uint32_t, unsigned> per_epoch;
  uint32_t last_old = 0;
  for (const Frame &frame : env.frames) {
    per_epoch[frame.epoch]++;
    if (frame.epoch == old_epoch) last_old = std::max(last_old, frame.pair);
  }
  compare_with_model(env, host, false, false);
  for (const auto &entry : per_epoch) note("epoch %u: %u frames", entry.first, entry.second);
  note("last frame of the first epoch: pair %u", last_old);
  check(per_epoch.size() == 3, "frames of %zu epochs, expected 3", per_epoch.size());
  MagnitudeStats stats;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (snapshot) check_magnitudes(env, frame, *snapshot, stats, 0.3);
  }
  report_magnitudes(stats, 12);
  host.summary();
  env.print_counts("end");
}

// the fastest grid of the specification, and one 24 clocks longer
// the fastest grid the commit checks allow for this bank: check 9 wants
// MOD_DELAY + 8 * 16 + BURST_LATENCY within 8 * (ROUND_TRIP + GUARD), and
// check 10 wants WALK_CLOCKS
constexpr uint32_t REFERENCE_GAP_CHIPS = (64 + 8 * 16 + MTH_BURST_LATENCY + 7) / 8;
constexpr uint32_t FASTEST_PERIOD = std::max<uint32_t>(WALK_CLOCKS, 8 * (512 + REFERENCE_GAP_CHIPS));

void test_commit(Env &env) { commit_flow(env, FASTEST_PERIOD, false); }
void test_commit_slack(Env &env) { commit_flow(env, FASTEST_PERIOD + 24, false); }
void test_drain_write(Env &env) { commit_flow(env, FASTEST_PERIOD + 24, true); }

// ---------------------------------------------------------------- window

// Design review R19 scaled to this build: fiber 0 has 300 marks, 50 of them
// at bins 400 to 479. While running, a commit shortens BINS from 480 to 400
// and a second one lengthens it again. Fiber 1 keeps all its marks in both
// windows.
void test_window(Env &env) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.window(6, 480, 2, 482);
  bank.guard = 16;
  bank.unwrap = 1;
  bank.fibers = 0x03;
  setup.period = bank.spacing() + 4;
  env.optics.config.noise(40, 2.0);
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 19 + 4);
  const uint32_t short_bins = 400, kept = 250, marks = 300;

  // fiber 0: five bins in every eight; the short window ends in the middle
  // of bitmap word 12, so marks 250 to 254 share a word with kept ones.
  // Stray marks past the long window have no reflector.
  std::vector<uint32_t> bitmap = empty_bitmap();
  std::vector<uint32_t> marked;
  for (uint32_t bin = 0; bin < bank.bins; bin++) {
    if (bin % 8 == 2 || bin % 8 == 5 || bin % 8 == 7) continue;
    place(env, bitmap, 0, bin, random_reflector(random, 30, 90), bank);
    marked.push_back(bin);
  }
  for (uint32_t bin = bank.bins + 5; bin < MAX_BINS; bin += 9) mark(bitmap, bin);
  check(marked.size() == marks && marked[kept] == short_bins && marked[kept - 1] < short_bins,
        "fiber 0 set up with %zu marks", marked.size());

  std::vector<std::pair<uint32_t, uint32_t>> sensors = {
      {0, 1},     {1, 0},     {10, 249},  {249, 10},  {248, 249}, {249, 249}, {249, 250},
      {250, 249}, {250, 250}, {0, 250},   {260, 270}, {270, 260}, {100, 200}, {251, 299},
      {299, 0},   {299, 299}, {5, 300},   {300, 5},   {125, 125}, {200, 280}, {50, 150}};
  while (sensors.size() < 64)
    sensors.push_back({uint32_t(random() % 310), uint32_t(random() % 310)});
  host.load_fiber(0, bitmap, sensors);

  // fiber 1: 24 reflectors below bin 400
  std::vector<uint32_t> control = empty_bitmap();
  for (uint32_t index = 0; index < 24; index++)
    place(env, control, 1, 3 + 15 * index, random_reflector(random, 40, 120), bank);
  std::vector<std::pair<uint32_t, uint32_t>> control_sensors;
  for (uint32_t index = 0; index < 30; index++)
    control_sensors.push_back({uint32_t(random() % 26), uint32_t(random() % 26)});
  host.load_fiber(1, control, control_sensors);
  host.verify_fiber(0);
  host.verify_fiber(1);

  check(host.commit_bank(bank), "commit refused");
  uint32_t long_epoch = env.read(MTH_EPOCH) & 0xFF;
  start(host, 6);
  env.run_polling(8 * 2 * setup.period);

  // a window change committed at a random point of a pair
  auto commit_window = [&](uint32_t bins) {
    uint32_t before = env.read(MTH_EPOCH);
    env.run(random() % (2 * setup.period));
    Bank next = host.active;
    next.bins = bins;
    uint64_t written = env.cycle;
    check(host.commit_bank(next), "commit of BINS %u refused, COMMIT 0x%08x", bins,
          env.commit_value);
    uint32_t after = env.read(MTH_EPOCH);
    note("BINS %u committed at %" PRIu64 ", PENDING read 0 after %" PRIu64 " clocks, EPOCH 0x%04x",
         bins, written, env.cycle - written, after);
    check((after >> 8 & 0xFF) == (((before >> 8 & 0xFF) + 1) & 0xFF),
          "layout epoch %u after BINS changed, was %u", after >> 8 & 0xFF, before >> 8 & 0xFF);
    uint32_t active_bins = env.read(MTH_ACTIVE + MTH_BANK_BINS);
    check(active_bins == bins, "active BINS reads %u, committed %u", active_bins, bins);
    env.run_polling(8 * 2 * setup.period);
  };
  uint32_t long_layout = env.read(MTH_EPOCH) >> 8 & 0xFF;
  commit_window(short_bins);
  commit_window(bank.bins);
  host.account_pairs();
  compare_with_model(env, host, false, false);

  // per epoch: layout epoch, initialization pairs and the words of the
  // sensors that reach marks 250 to 299
  const uint32_t order[3] = {long_epoch, (long_epoch + 1) & 0xFF, (long_epoch + 2) & 0xFF};
  unsigned frames[3] = {}, lost_invalid[3] = {}, lost_valid[3] = {};
  unsigned gaps = 0, stray = 0;
  const Frame *previous = nullptr;
  for (const Frame &frame : env.frames) {
    int stage = -1;
    for (int index = 0; index < 3; index++)
      if (frame.epoch == order[index]) stage = index;
    if (stage < 0) {
      stray++;
      continue;
    }
    bool first_of_epoch = frames[stage] == 0;
    frames[stage]++;
    uint32_t layout = (long_layout + stage) & 0xFF;
    check(frame.layout_epoch == layout, "pair %u of epoch %u: layout epoch %u, expected %u",
          frame.pair, frame.epoch, frame.layout_epoch, layout);
    if (previous) {
      gaps += frame.pair != previous->pair + 1;
      if (stage > 0) {
        bool init = frame.flags & 1;
        check(init == first_of_epoch, "pair %u, %s frame of epoch %u: initialization flag %d",
              frame.pair, first_of_epoch ? "first" : "later", frame.epoch, init);
      }
      if (stage > 0 && first_of_epoch)
        check(previous->epoch == order[stage - 1], "pair %u opens epoch %u after epoch %u",
              frame.pair, frame.epoch, previous->epoch);
    }
    previous = &frame;
    if (frame.body.size() < sensors.size()) continue;
    for (size_t index = 0; index < sensors.size(); index++) {
      uint32_t highest = std::max(sensors[index].first, sensors[index].second);
      if (highest < kept || highest >= marks) continue;
      if (frame.body[index] == INVALID_WORD) lost_invalid[stage]++;
      else lost_valid[stage]++;
    }
  }
  unsigned lost = 0;
  for (const auto &sensor : sensors) {
    uint32_t highest = std::max(sensor.first, sensor.second);
    lost += highest >= kept && highest < marks;
  }
  note("frames per window (480, 400, 480): %u, %u, %u; %u sensors on marks 250 to 299; "
       "invalid words on them %u, %u, %u; pairs missing %u",
       frames[0], frames[1], frames[2], lost, lost_invalid[0], lost_invalid[1], lost_invalid[2],
       gaps);
  check(stray == 0, "%u frames of an epoch never committed here", stray);
  check(frames[0] >= 8 && frames[1] >= 6 && frames[2] >= 6, "frames per window %u, %u, %u",
        frames[0], frames[1], frames[2]);
  check(gaps == 0, "%u pairs missing between frames", gaps);
  check(lost_invalid[1] == lost * frames[1] && lost_valid[1] == 0,
        "short window: %u of %u words on the lost marks invalid", lost_invalid[1],
        lost * frames[1]);
  check(lost_invalid[0] == 0 && lost_invalid[2] == 0,
        "long window: %u and %u words on marks 250 to 299 invalid", lost_invalid[0],
        lost_invalid[2]);

  MagnitudeStats stats;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (snapshot) check_magnitudes(env, frame, *snapshot, stats);
  }
  report_magnitudes(stats, 20);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- empty

// enabled fibers with empty bitmaps and no sensors: header-only frames, and
// commits into and out of that state complete
void test_empty(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = WALK_CLOCKS + 100;
  Bank &bank = setup.bank;
  bank.fibers = 0x81;
  host.bring_up(setup);
  host.load_fiber(0, empty_bitmap(), {});
  std::vector<uint32_t> bitmap = empty_bitmap();
  place(env, bitmap, 7, 20, Complex(200, 0), bank);
  host.load_fiber(7, bitmap, {});
  check(host.commit_bank(bank), "commit refused");
  start(host);
  env.run_polling(12 * 2 * setup.period);
  size_t empty_frames = env.frames.size();

  // into a bank with sensors on fiber 7 and out again
  Bank with = bank;
  with.fibers = 0x01;
  uint64_t before = env.cycle;
  check(host.commit_bank(with, 8 * setup.period), "commit disabling fiber 7 did not complete");
  note("commit completed after %" PRIu64 " clocks", env.cycle - before);
  host.load_fiber(7, bitmap, {{0, 0}, {0, 1}});
  with.fibers = 0x81;
  check(host.commit_bank(with, 8 * setup.period), "commit enabling fiber 7 did not complete");
  env.run_polling(6 * 2 * setup.period);
  with.fibers = 0x01;
  check(host.commit_bank(with, 8 * setup.period), "commit back to empty fibers did not complete");
  env.run_polling(6 * 2 * setup.period);
  std::vector<uint32_t> end = host.account_pairs();

  // one frame per kept pair, pairs without gaps once locked
  unsigned headers_only = 0, gaps = 0;
  for (size_t index = 0; index < env.frames.size(); index++) {
    headers_only += env.frames[index].outputs == 0;
    if (index > 0) gaps += env.frames[index].pair - env.frames[index - 1].pair - 1;
  }
  note("frames %zu (%zu before the first commit), header only %u, pairs missing %u",
       env.frames.size(), empty_frames, headers_only, gaps);
  check(empty_frames >= 8, "only %zu header-only frames", empty_frames);
  check(gaps == 0, "%u pairs missing between frames", gaps);
  uint32_t header_bursts = 0, longer = 0;
  for (const BurstRun &run : env.burst_runs) {
    if (run.expected == 1) header_bursts += run.bursts == 1;
    else longer++;
  }
  note("frames of one burst %u, longer %u", header_bursts, longer);
  check(header_bursts >= headers_only, "header-only frames took more than one burst");
  check(end[EV_FRAME] == env.frames.size(), "%u published, %zu read", end[EV_FRAME],
        env.frames.size());
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- full load

// 2,048 sensors, 512-chip codes, the shortest grid for a 64-bin window, and
// a write channel slowed until the DMA FIFO fills in the middle of a walk
void test_full_load(Env &env) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.window(9, 64, 0, 64);
  bank.guard = 0;
  bank.fibers = 0xFF;
  bank.unwrap = 1;
  setup.period = bank.spacing();
  setup.pages = 3;
  setup.slots = 6;
  env.optics.config.noise(40, 2.0);
  env.optics.config.linewidth_hz = 1000;
  env.optics.config.if_offset_hz = -20e3;
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 17 + 11);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 0; bin < bank.bins; bin += 2)
      place(env, bitmap, fiber, bin + (fiber & 1), random_reflector(random, 15, 40), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index < SENSOR_MAX; index++)
      sensors.push_back({uint32_t(random() % 34), uint32_t(random() % 32)});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 6);
  env.run_polling(6 * 2 * setup.period);
  std::vector<uint32_t> before = env.counts();
  size_t frames_before = env.frames.size();
  check(frames_before >= 4, "only %zu frames at full load", frames_before);

  // slow W from the header burst of a frame until the overflow is seen
  uint64_t slot_bytes = uint64_t(setup.pages) * 4096;
  uint64_t bursts = env.mem.burst_count();
  while (env.mem.burst_count() == bursts || (env.mem.last_address - RING_BASE) % slot_bytes)
    env.run(1);
  env.mem.config.w_ready_percent = 8;
  uint64_t slowed = env.cycle;
  while (!(env.read(MTH_IRQ_STATUS) & (1u << EV_OVERFLOW)) && env.cycle < slowed + 3 * setup.period)
    env.run(20);
  uint64_t overflow_seen = env.cycle;
  env.mem.config.w_ready_percent = 100;
  note("write channel slowed at %" PRIu64 ", overflow seen %" PRIu64 " clocks later", slowed,
       overflow_seen - slowed);
  env.run_polling(8 * 2 * setup.period);
  std::vector<uint32_t> after = host.account_pairs();
  compare_with_model(env, host, true, false);
  uint32_t overflows = after[EV_OVERFLOW] - before[EV_OVERFLOW];
  note("overflow drops %u, ring-full drops %u, frames %u around the slow channel", overflows,
       after[EV_RING_FULL] - before[EV_RING_FULL], after[EV_FRAME] - before[EV_FRAME]);
  check(overflows >= 1, "no mid-frame drop with the write channel slowed");

  // the cut-off frame at memory and the frames after it
  unsigned cut = 0;
  for (const BurstRun &run : env.burst_runs) {
    if (run.bursts != run.expected) {
      cut++;
      note("frame of pair %u cut after %u of %u bursts", run.pair, run.bursts, run.expected);
    }
  }
  check(cut == overflows, "%u frames cut off at memory, %u overflow drops", cut, overflows);
  unsigned after_drop = 0;
  for (size_t index = frames_before; index < env.frames.size(); index++)
    after_drop += env.frames[index].seen_cycle > overflow_seen;
  check(after_drop >= 4, "only %u frames after the drop", after_drop);
  check(env.frames.size() == after[EV_FRAME], "host read %zu frames, counter %u",
        env.frames.size(), after[EV_FRAME]);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- pairing

// B without its A from reset and after a commit, a missing and a clipped
// reference burst, a PPS one clock late
void test_pairing(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  Bank &bank = setup.bank;
  bank.fibers = 0x24;
  env.optics.config.noise(40, 0.0);
  const uint64_t missing_shot = 30, clipped_shot = 45;
  env.optics.on_launch = [&](uint64_t shot, ShotOptics &optics) {
    if (shot == missing_shot) optics.reference_gain = 0.0;
    if (shot == clipped_shot) optics.reference_gain = 4.0;
  };
  env.record_samples = true;
  host.bring_up(setup);
  host.fault_flags_free = true;
  for (int fiber : {2, 5}) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 10, Complex(300, 0), bank);
    place(env, bitmap, fiber, 40, Complex(0, 300), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 0}, {1, 2}});
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 4);
  uint64_t late_index = env.sources.next_pps_index(env.origin) + 1;
  env.sources.pps_shift[late_index] = 1;
  uint64_t late_edge = env.sources.pps_edge(late_index);
  env.run_polling_until(late_edge + 2 * setup.period);
  std::vector<uint32_t> middle = env.counts();
  check(middle[EV_B_WITHOUT_A] == 0, "B without A counted %u times from reset",
        middle[EV_B_WITHOUT_A]);
  check(middle[EV_MISSING] == 1, "missing bursts counted %u", middle[EV_MISSING]);
  check(middle[EV_CLIPPED] == 1, "clipped bursts counted %u", middle[EV_CLIPPED]);
  check(middle[EV_LOST_LOCK] == 1, "PPS one clock late counted %u", middle[EV_LOST_LOCK]);

  // a wider spacing committed under the running grid skips every A
  size_t frames_before = env.frames.size();
  env.write_ok(MTH_GRID_PERIOD, 4 * setup.period);
  Bank wide = bank;
  wide.round_trip = 420;
  wide.guard = 60;
  check(wide.spacing() > setup.period && wide.spacing() < 2 * setup.period, "spacing %u",
        wide.spacing());
  host.program(wide);
  host.remember(wide, (env.read(MTH_EPOCH) + 1) & 0xFF);
  env.write_ok(MTH_COMMIT, 1);
  uint64_t commit_cycle = env.cycle;
  env.run_polling(12 * 2 * setup.period);
  std::vector<uint32_t> after = env.counts();
  uint32_t skips = after[EV_LAUNCH_SKIP] - middle[EV_LAUNCH_SKIP];
  uint32_t lonely = after[EV_B_WITHOUT_A] - middle[EV_B_WITHOUT_A];
  note("after the commit: skipped points %u, B without A %u", skips, lonely);
  check(skips >= 10, "only %u skipped points", skips);
  check(lonely + 1 >= skips && lonely <= skips, "B without A %u against %u skipped A", lonely,
        skips);
  for (size_t index = frames_before; index < env.frames.size(); index++)
    check(env.frames[index].seen_cycle < commit_cycle + 4 * setup.period,
          "frame of pair %u published under the skipping grid", env.frames[index].pair);
  env.write_ok(MTH_CONTROL, 0);
  env.run_polling(4 * setup.period);
  compare_with_model(env, host, false, false);

  // the frame whose span holds the late edge carries flag 1, no other does
  unsigned flagged = 0;
  for (const Frame &frame : env.frames) {
    uint64_t from = env.grid_point(2ull * frame.pair);
    uint64_t to = env.grid_point(2ull * frame.pair + 1) + env.launch_delay;
    bool expected = late_edge >= from && late_edge < to;
    bool flag = frame.flags & 2;
    flagged += flag;
    check(flag == expected, "pair %u: lost-lock flag %d, expected %d", frame.pair, flag, expected);
    check(!(frame.flags & 4), "pair %u: reference-fault flag", frame.pair);
    check(frame.pair != missing_shot / 2 && frame.pair != clipped_shot / 2,
          "pair %u with a bad burst published", frame.pair);
  }
  note("PPS late at %" PRIu64 ", frames with the lost-lock flag %u", late_edge, flagged);

  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- pi step

// B launched half a turn from its A (phasor exactly -1), and the far
// reflectors turned by half a turn between two pairs: every sensor across
// the step reads exactly -8192 once
void test_pi_step(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4320;
  Bank &bank = setup.bank;
  bank.bins = 200;
  bank.round_trip = 200;
  bank.fibers = 0x11;
  env.optics.on_launch = [&](uint64_t shot, ShotOptics &optics) {
    optics.probe_phase = (shot & 1) ? M_PI : 0.0;
  };
  env.optics.config.strain_fiber = 4;
  env.optics.config.strain_lag = 100;
  env.optics.config.strain_step = M_PI;
  host.bring_up(setup);
  for (int fiber : {0, 4}) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    place(env, bitmap, fiber, 10, Complex(1500, 0), bank);
    place(env, bitmap, fiber, 90, Complex(0, 1200), bank);
    place(env, bitmap, fiber, 170, Complex(-900, 900), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 2}, {2, 1}, {0, 2}, {1, 1}});
  }
  check(host.commit_bank(bank), "commit refused");
  host.mark_base();
  env.enable_at_next_pps();
  const uint32_t step_pair = 14;
  env.optics.config.strain_step_cycle =
      env.grid_point(2 * step_pair - 1) + setup.launch_delay + setup.period / 2;
  env.run_polling(26 * 2 * setup.period);
  host.account_pairs();

  unsigned exact = 0, stepped = 0, wrong = 0;
  // fiber 4 sensors 1, 2 and 3 cross the step, 2 in reverse
  const int expected_step[10] = {0, 0, 0, 0, 0, 0, -8192, -8192, -8192, 0};
  for (const Frame &frame : env.frames) {
    if (frame.phasor_re == -16384 && frame.phasor_im == 0) exact++;
    if (frame.body.size() != 10 || (frame.flags & 1)) continue;
    for (unsigned index = 0; index < 10; index++) {
      int32_t increment = int32_t(sign_extend(frame.body[index] & 0xFFFFFF, 24));
      int32_t expected = frame.pair == step_pair ? expected_step[index] : 0;
      if (increment == -8192) stepped++;
      if (increment != expected && wrong++ < 8)
        note("pair %u sensor %u: increment %d, expected %d", frame.pair, index, increment,
             expected);
    }
  }
  note("frames %zu, phasor exactly -1 in %u, increments of exactly -8192 %u (expected 3)",
       env.frames.size(), exact, stepped);
  check(env.frames.size() >= 10, "only %zu frames", env.frames.size());
  check(exact == env.frames.size(), "phasor not -1 in %zu frames", env.frames.size() - exact);
  check(wrong == 0 && stepped == 3, "%u increments off, %u half turns", wrong, stepped);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- reflector

// An isolated reflector per fiber under the exact conditions: every sensor
// that pairs it with an empty marked bin reads a magnitude of exactly 0, and
// the reflector with itself never moves
void test_reflector(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4320;
  Bank &bank = setup.bank;
  bank.bins = 150;
  bank.round_trip = 150;
  bank.fibers = 0xFF;
  host.bring_up(setup);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    uint32_t bin = 20 + 13 * fiber;
    place(env, bitmap, fiber, bin, std::polar(1500.0, 0.7 * fiber), bank);
    for (uint32_t empty : {bin - 2, bin - 1, bin + 1, bin + 2, bin + 64, 149u}) mark(bitmap, empty);
    // reflector r = 2 is the echo, the others are empty
    host.load_fiber(fiber, bitmap, {{2, 2}, {2, 0}, {1, 2}, {2, 3}, {4, 2}, {2, 5}, {6, 2}, {0, 1}});
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 6);
  env.run_polling(16 * 2 * setup.period);
  host.account_pairs();
  unsigned frames = 0, leaks = 0;
  for (const Frame &frame : env.frames) {
    if (frame.body.size() != 8 * FIBERS) continue;
    frames++;
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      const uint32_t *words = &frame.body[8 * fiber];
      check(word_magnitude(words[0]) > 1000 && (words[0] & 0xFFFFFF) == 0,
            "pair %u fiber %d: the reflector with itself reads 0x%08x", frame.pair, fiber,
            words[0]);
      for (int sensor = 1; sensor < 8; sensor++) {
        if (words[sensor] >> 25 == 0) continue;
        if (leaks++ < 6)
          note("pair %u fiber %d sensor %d: 0x%08x on an empty mark", frame.pair, fiber, sensor,
               words[sensor]);
      }
    }
  }
  note("frames %u, sensors on empty marks with a nonzero magnitude %u", frames, leaks);
  check(frames >= 10, "only %u frames", frames);
  check(leaks == 0, "%u sensors on an empty mark with a nonzero magnitude", leaks);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- ring full

// host holding every frame under a slow write channel: drops at frame start,
// no overwrite, and the flow resumes once frames are released
void test_ring_full(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  setup.slots = 4;
  setup.pages = 1;
  Bank &bank = setup.bank;
  bank.window(7, 120, 0, 120);
  bank.fibers = 0xFF;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 19 + 1);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 5; bin < bank.bins; bin += 11)
      place(env, bitmap, fiber, bin, random_reflector(random, 50, 150), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index < 100; index++)
      sensors.push_back({uint32_t(random() % 11), uint32_t(random() % 12)});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused");
  env.mem.config.w_ready_percent = 30;
  env.mem.config.aw_ready_percent = 50;
  env.mem.config.b_delay_max = 60;
  env.release_frames = false;
  start(host, 0);
  env.run_polling(20 * 2 * setup.period);
  uint32_t held = env.read(MTH_RING_PRODUCER);
  std::vector<uint32_t> middle = env.counts();
  check(held == setup.slots, "producer %u with the host holding %u slots", held, setup.slots);
  check(middle[EV_RING_FULL] > 0, "no ring-full drop");
  check(middle[EV_FRAME] == setup.slots, "%u frames published into a %u-slot ring",
        middle[EV_FRAME], setup.slots);
  env.release_frames = true;
  env.run_polling(20 * 2 * setup.period);
  std::vector<uint32_t> end = host.account_pairs();
  check(env.frames.size() == end[EV_FRAME], "host read %zu frames, counter %u",
        env.frames.size(), end[EV_FRAME]);
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- reset

// scene of the reset cases
Setup reset_setup() {
  Setup setup;
  setup.period = WALK_CLOCKS + 300;
  setup.pages = 3;
  setup.bank.window(8, 40, 0, 40);
  setup.bank.fibers = 0xFF;
  return setup;
}

// a reflector on every fifth bin from bin 1 + fiber
void add_reset_reflectors(Env &env, const Bank &bank, std::mt19937_64 &random) {
  for (int fiber = 0; fiber < FIBERS; fiber++)
    for (uint32_t bin = 1 + fiber; bin < bank.bins; bin += 5)
      env.optics.add(fiber, bin + bank.bin_offset, random_reflector(random, 20, 60));
}

void load_reset_tables(Host &host, const Bank &bank, std::mt19937_64 &random,
                       uint32_t sensors_per_fiber) {
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 1 + fiber; bin < bank.bins; bin += 5) mark(bitmap, bin);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index < sensors_per_fiber; index++)
      sensors.push_back({uint32_t(random() % 9), uint32_t(random() % 8)});
    host.load_fiber(fiber, bitmap, sensors);
  }
}

// launches, frames and tables of earlier runs dropped ahead of a new one
void forget_history(Env &env, Host &host) {
  env.launches.clear();
  env.frames.clear();
  env.burst_runs.clear();
  host.forget_previous();
  host.epochs.clear();
  host.shadow = Tables();
}

// reset in the middle of a walk and in the middle of a burst; after each the
// tables are written anew and the frames follow them
void test_reset(Env &env) {
  Host host(env);
  Setup setup = reset_setup();
  Bank &bank = setup.bank;
  std::mt19937_64 random(env.seed * 23 + 9);
  add_reset_reflectors(env, bank, random);
  env.mem.config.w_ready_percent = 60;

  for (int round = 0; round < 3; round++) {
    host.bring_up(setup, round == 0);
    forget_history(env, host);
    load_reset_tables(host, bank, random, round == 0 ? 200 : round == 1 ? 120 : 256);
    check(host.commit_bank(bank), "commit refused in round %d", round);
    start(host, 6);
    env.run_polling(6 * 2 * setup.period);
    check(env.frames.size() >= 3, "round %d: only %zu frames", round, env.frames.size());
    if (round == 2) break;

    if (round == 0) {
      // the walk follows the end of a B window: reset some way into it
      uint64_t k = (env.cycle - env.origin - setup.offset) / setup.period + 2;
      if (k % 2 == 0) k++;
      uint64_t b_launch = env.grid_point(k) + setup.launch_delay;
      env.run_polling_until(b_launch + 8 * (bank.round_trip + 256) + 1500);
      note("reset at %" PRIu64 ", %" PRIu64 " clocks after a B launch", env.cycle,
           env.cycle - b_launch);
    } else {
      while (!(env.top->o_mem_wvalid && env.mem.outstanding() > 0)) env.run(1);
      env.run(3);
      note("reset at %" PRIu64 " with %u bursts outstanding", env.cycle, env.mem.outstanding());
    }
    env.top->i_rst_n = 0;
    env.reset(5);

    // a table access in the first clock after reset
    env.host.start_write(sensor_addr(2, 3), sensor_entry(4, 5));
    env.host.start_read(MTH_COUNT(EV_FRAME));
    env.run(1);
    uint64_t waited = 0;
    while ((env.host.write_busy() || env.host.read_busy()) && waited++ < 100) env.run(1);
    check(env.host.write_resp() == AXI_OKAY, "table write right after reset answered %u",
          env.host.write_resp());
    check(env.host.read_result().data == 0, "frame counter %u right after reset",
          env.host.read_result().data);
    for (int event = 0; event < EVENTS; event++)
      check(env.count(event) == 0, "COUNT[%d] = %u after reset", event, env.count(event));
    check(env.read(MTH_STATUS) == MTH_STATUS_DMA_IDLE, "STATUS 0x%08x after reset",
          env.read(MTH_STATUS));
    for (int fiber = 0; fiber < FIBERS; fiber++)
      check(env.read(sensors_addr(fiber)) == 0, "SENSORS[%d] after reset", fiber);
  }
  std::vector<uint32_t> end = host.account_pairs();
  check(end[EV_B_WITHOUT_A] == 0, "B without A after reset");
  host.summary();
  env.print_counts("end");
}

// Check 11 refuses the correction with fiber 7 and check 12 a bandwidth
// outside 2 to 14, with nothing applied. An accepted bank with the
// correction runs on a dark aux lane, so the tracker never leaves the aid
// and every pair is degraded and left uncorrected.
void test_laser_refused(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4400;
  Bank &bank = setup.bank;
  bank.window(6, 100, 0, 112);
  bank.unwrap = 1;
  env.optics.config.noise(40, 1.0);
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 29 + 7);
  // fiber 7 is marked but its lane stays dark
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 6; bin < bank.bins; bin += 12) {
      if (fiber < 7)
        place(env, bitmap, fiber, bin, random_reflector(random, 80, 160), bank);
      else
        mark(bitmap, bin);
    }
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 2}, {0, 5}, {3, 7}});
  }

  // a refused commit names its cause and leaves the active bank and epoch
  auto refuse = [&](uint32_t fibers, uint32_t laser, uint32_t cause, const char *what) {
    uint32_t epoch = env.read(MTH_EPOCH);
    uint32_t active_fibers = env.read(MTH_ACTIVE + MTH_BANK_FIBERS);
    uint32_t active_laser = env.read(MTH_ACTIVE + BANK_LASER);
    uint32_t active_average = env.read(MTH_ACTIVE + BANK_LASER_AVERAGE);
    Bank trial = bank;
    trial.fibers = fibers;
    host.laser = laser;
    host.average = (active_average + 5) & 0xF;
    host.program(trial);
    env.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
    uint32_t commit = env.read(MTH_COMMIT);
    check(commit == (MTH_COMMIT_ERROR | cause << 8), "%s: COMMIT 0x%08x, expected cause %u", what,
          commit, cause);
    check(env.read(MTH_EPOCH) == epoch, "%s: EPOCH moved", what);
    check(env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == active_fibers &&
              env.read(MTH_ACTIVE + BANK_LASER) == active_laser,
          "%s: active FIBERS 0x%02x LASER 0x%08x, before 0x%02x 0x%08x", what,
          env.read(MTH_ACTIVE + MTH_BANK_FIBERS), env.read(MTH_ACTIVE + BANK_LASER), active_fibers,
          active_laser);
    check(env.read(MTH_ACTIVE + BANK_LASER_AVERAGE) == active_average,
          "%s: active LASER_AVERAGE %u, before %u", what, env.read(MTH_ACTIVE + BANK_LASER_AVERAGE),
          active_average);
  };
  auto accept = [&](uint32_t fibers, uint32_t laser, uint32_t cause_kept, const char *what) {
    Bank trial = bank;
    trial.fibers = fibers;
    host.laser = laser;
    host.average = (laser >> 4) & 0xF;
    check(host.commit_bank(trial), "%s: refused, COMMIT 0x%08x", what, env.commit_value);
    uint32_t commit = env.read(MTH_COMMIT);
    check(commit == cause_kept << 8, "%s: COMMIT 0x%08x, expected cause %u kept", what, commit,
          cause_kept);
    check(env.read(MTH_ACTIVE + BANK_LASER) == laser, "%s: active LASER 0x%08x, committed 0x%08x",
          what, env.read(MTH_ACTIVE + BANK_LASER), laser);
    check(env.read(MTH_ACTIVE + BANK_LASER_AVERAGE) == host.average,
          "%s: active LASER_AVERAGE %u, committed %u", what, env.read(MTH_ACTIVE + BANK_LASER_AVERAGE),
          host.average);
  };

  refuse(0xFF, laser_word(true, 8), CAUSE_LASER_FIBER, "fiber 7 with the correction");
  refuse(0x80, laser_word(true, 6), CAUSE_LASER_FIBER, "fiber 7 alone with the correction");
  refuse(0xFF, laser_word(true, 1), CAUSE_LASER_FIBER, "fiber 7 and bandwidth 1");
  refuse(0x7F, laser_word(true, 1), CAUSE_LASER_BANDWIDTH, "bandwidth 1");
  refuse(0x7F, laser_word(true, 15), CAUSE_LASER_BANDWIDTH, "bandwidth 15");
  refuse(0x7F, laser_word(true, 0), CAUSE_LASER_BANDWIDTH, "bandwidth 0");
  refuse(0xFF, laser_word(false, 15), CAUSE_LASER_BANDWIDTH, "bandwidth 15 without the correction");
  accept(0xFF, laser_word(false, 8), CAUSE_LASER_BANDWIDTH, "fiber 7 without the correction");
  accept(0x7F, laser_word(true, 2), CAUSE_LASER_BANDWIDTH, "bandwidth 2");
  accept(0x7F, laser_word(true, 14), CAUSE_LASER_BANDWIDTH, "bandwidth 14");
  LaserField field = LaserField::from(laser_word(true, 6));
  field.gain = 1100;
  field.aux_min = 80;
  accept(0x7F, field.word(), CAUSE_LASER_BANDWIDTH, "gain 1100, aux minimum 80");

  start(host, 2);
  refuse(0xFF, laser_word(true, 6), CAUSE_LASER_FIBER, "fiber 7 with the correction, running");
  env.run_polling(20 * 2 * setup.period);
  uint32_t status = env.read(REG_LASER_STATUS);
  uint32_t freq = env.read(REG_LASER_FREQ);
  check((status & 7) == 0 && (status >> 16) < 16 * field.aux_min && freq == 0,
        "dark aux lane: LASER_STATUS 0x%08x, LASER_FREQ 0x%08x", status, freq);
  host.account_pairs();
  ModelResult model = compare_with_model(env, host, false, false);
  check(model.compared >= 15 && model.matched == model.compared,
        "%u of %u frames equal to the chain without the correction", model.matched, model.compared);

  // every complete pair gives a degraded verdict, discarded ones too
  std::map<int64_t, unsigned> points;
  for (const Launch &launch : env.launches) {
    int64_t k = launch.cycle >= env.origin ? env.grid_index(launch.cycle) : -1;
    if (k >= 0) points[k / 2] |= 1u << (k & 1);
  }
  uint32_t complete = 0;
  for (const auto &entry : points) complete += entry.second == 3;
  uint32_t degraded = env.count(EVENT_LASER);
  unsigned applied = 0;
  for (const Frame &frame : env.frames) applied += (frame.trailer & aux::APPLIED) != 0;
  note("complete pairs %u, COUNT[13] %u, frames %zu, applied %u", complete, degraded,
       env.frames.size(), applied);
  check(degraded == complete, "COUNT[13] %u for %u complete pairs with the correction", degraded,
        complete);
  check(env.read(MTH_IRQ_STATUS) >> EVENT_LASER & 1, "IRQ_STATUS bit 13 not set");
  check(applied == 0, "%u frames applied the correction", applied);
  check(host.trailers_lit == 0 && host.trailers_dark == env.frames.size(),
        "trailers judged on a dark aux lane %u of %zu", host.trailers_dark, env.frames.size());
  host.summary();
  env.print_counts("end");
}

// Full load with the correction: 256 sensors on each of fibers 0 to 6 (the
// most with fiber 7 off), 512-chip codes, a grid of 20 kHz, a wide loop and
// an average over 8 bursts. Once the tracker is locked and the average
// settled every pair is corrected and every frame published.
void test_laser_full(Env &env) {
  Host host(env);
  Setup setup;
  Bank &bank = setup.bank;
  bank.window(9, 1000, 0, 1100);
  bank.fibers = 0x7F;
  bank.unwrap = 1;
  setup.period = 24000;
  setup.pages = 2;
  setup.slots = 8;
  env.optics.config.noise(40, 2.0);
  nominal_aux(env);
  const uint32_t bandwidth = 2;
  host.laser = laser_word(true, bandwidth);
  host.average = 3;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 19 + 3);
  for (int fiber = 0; fiber < 7; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 0; bin < bank.bins; bin += 2)
      place(env, bitmap, fiber, bin + (fiber & 1), random_reflector(random, 15, 40), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (uint32_t index = 0; index < SENSOR_MAX; index++)
      sensors.push_back({uint32_t(random() % 500), uint32_t(random() % 500)});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused, COMMIT 0x%08x", env.commit_value);
  const Snapshot *snapshot = host.active_snapshot();
  host.mark_base();
  env.enable_at_next_pps();
  std::map<uint64_t, LaunchLook> looks;
  uint64_t ready_at = run_looking_until_applicable(env, lock_clocks(bandwidth), looks);
  check(ready_at != 0, "tracker not locked or average not settled %llu clocks after the origin",
        (unsigned long long)(env.cycle - env.origin));
  note("tracker locked and average settled %llu clocks after the origin",
       (unsigned long long)(ready_at - env.origin));
  check_locked_status(env);
  run_looking(env, 16, looks);
  check_locked_status(env);
  std::vector<uint32_t> end = host.account_pairs();

  unsigned after_lock = 0, applied = 0, sensors = 0;
  for (size_t number = 0; number < env.frames.size(); number++) {
    const Frame &frame = env.frames[number];
    sensors = std::max<unsigned>(sensors, frame.outputs);
    if (env.grid_point(2ull * frame.pair) + setup.launch_delay < ready_at) continue;
    after_lock++;
    applied += env.frames[number].trailer == (aux::ENABLED | aux::APPLIED);
  }
  uint32_t drops = end[EV_RING_FULL] + end[EV_OVERFLOW] + end[EV_WRITE_ERROR];
  note("frames %zu of %u sensors, after the lock and the settling %u, corrected without a skip "
       "%u, drops %u, COUNT[13] %u",
       env.frames.size(), sensors, after_lock, applied, drops, env.count(EVENT_LASER));
  check(sensors == 7 * SENSOR_MAX, "frames of %u sensors", sensors);
  check(after_lock >= 7 && applied == after_lock,
        "%u of %u frames launched after the lock and the settling corrected without a skip or a "
        "loss of lock",
        applied, after_lock);
  check(drops == 0, "%u frames dropped", drops);
  HeldCheck held = check_held_values(env, looks, [&](uint32_t) { return snapshot; });
  held.report("held values");
  check(held.applied >= 7, "only %u applied frames with their held values checked", held.applied);
  host.summary();
  env.print_counts("end");
}

// S reflectors 80 chips apart (bins 20, 100 and 180) on fibers 0 to 6, with
// sensors over both neighbours and over the outer two. The run with the
// laser corrects the pairs after the lock; the run without the laser is
// left uncorrected and gives the reference of every phase.
struct TargetRun {
  std::map<uint32_t, std::vector<double>> phases;  // by pair
  std::map<uint32_t, uint32_t> trailers;
  std::map<uint32_t, int32_t> freq;
  std::set<uint32_t> init;
  uint32_t first_settled = 0;  // pairs, TARGET_PAIRS + 1 when none
  uint32_t first_applied = 0;
  // sensor phases of the block and of the double model driven by the
  // block's launches, held delays and APPLIED, with the block's or the
  // ideal held frequency and launch phases
  laser::RunPhases block;
  std::array<laser::RunPhases, laser::DRIVES> model;
};

constexpr uint32_t TARGET_SPACING = 80;
// The lock dwell ends about 135 pairs after the first launch at BANDWIDTH 6.
constexpr unsigned TARGET_PAIRS = 200;
// The average of SHIFT 8 settles after 256 bursts (128 pairs), before the
// lock, and the reset value of 6 would add 1.3 kHz rms to the held frequency.
constexpr uint32_t TARGET_SHIFT = 8;

unsigned target_pairs(VerilatedContext *context) {
  std::string pairs = context->commandArgsPlusMatch("pairs=");
  return pairs.empty() ? TARGET_PAIRS : unsigned(std::stoul(pairs.substr(std::strlen("+pairs="))));
}

TargetRun target_run(VerilatedContext *context, uint64_t seed, double linewidth, bool corrected,
                     double aux_offset = 0.0) {
  Env env(context, seed);
  Host host(env);
  Setup setup;
  setup.period = 4400;
  Bank &bank = setup.bank;
  bank.window(6, 200, 0, 200);
  bank.fibers = 0x7F;
  bank.unwrap = 1;
  env.optics.config.noise(40, 1.0);
  env.optics.config.linewidth_hz = linewidth;
  nominal_aux(env);
  env.optics.aux.dc_offset = aux_offset;
  env.record_samples = true;
  const uint32_t bandwidth = 6;
  host.laser = laser_word(corrected, bandwidth);
  host.average = TARGET_SHIFT;
  host.bring_up(setup);
  std::mt19937_64 random(77);
  for (int fiber = 0; fiber < 7; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 20; bin < bank.bins; bin += TARGET_SPACING)
      place(env, bitmap, fiber, bin, random_reflector(random, 150, 300), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 2}, {0, 2}});
  }
  check(host.commit_bank(bank), "commit refused, COMMIT 0x%08x", env.commit_value);
  const Snapshot *snapshot = host.active_snapshot();
  host.mark_base();
  env.enable_at_next_pps();
  std::map<uint64_t, LaunchLook> looks;
  run_looking(env, 2ull * (target_pairs(context) + 1), looks);
  TargetRun run;
  if (corrected) {
    check(env.read(REG_LASER_STATUS) & 1, "tracker not locked at the end of the run");
    check_locked_status(env);
  }
  host.account_pairs();
  HeldCheck held = check_held_values(env, looks, [&](uint32_t) { return snapshot; });
  held.report(corrected ? "held values with the correction" : "held values without the laser");
  run.first_settled = run.first_applied = target_pairs(context) + 1;
  for (const auto &entry : held.settled)
    if (entry.second == 1) {
      run.first_settled = uint32_t(entry.first / 2);
      break;
    }
  for (size_t number = 0; number < env.frames.size(); number++) {
    const Frame &frame = env.frames[number];
    if (frame.outputs != 21 || frame.body.size() != 21) continue;
    std::vector<double> &phases = run.phases[frame.pair];
    for (uint32_t word : frame.body) phases.push_back(word_phase(word));
    run.trailers[frame.pair] = env.frames[number].trailer;
    run.freq[frame.pair] = frame.freq;
    if (frame.flags & 1) run.init.insert(frame.pair);
    if (frame.trailer & aux::APPLIED) run.first_applied = std::min(run.first_applied, frame.pair);
  }

  // the double chain on the same samples, driven by the block's values
  laser::DriveSetup drive_setup;
  drive_setup.variant = mth::Variant::S;
  drive_setup.config = bank_config(bank, mth::Variant::S);
  drive_setup.tables = model_tables(snapshot->tables);
  drive_setup.aux_period = env.optics.aux.if_period;
  drive_setup.bandwidth = bandwidth;
  std::vector<laser::DriveLaunch> launches;
  std::vector<laser::PairValues> pairs;
  for (const Launch &launch : env.launches) {
    int64_t k = launch.cycle >= env.origin ? env.grid_index(launch.cycle) : -1;
    auto look = looks.find(uint64_t(k & ~int64_t(1)));
    if (k < 0 || look == looks.end()) continue;
    launches.push_back({launch.cycle - env.release_cycle, look->second.delay, (k & 1) == 1});
  }
  for (const Frame &frame : env.frames) {
    mth::PairControl control;
    if (!pair_control(env, frame, control) || frame.body.size() != 21) continue;
    laser::PairValues values;
    values.pair = frame.pair;
    values.launch_a = control.a.launch_clock;
    values.launch_b = control.b.launch_clock;
    values.held_delay = frame.held_delay;
    values.held_freq = frame.freq;
    values.phase_a = uint16_t(frame.phase_a);
    values.phase_b = uint16_t(frame.phase_b);
    values.applied = frame.trailer & aux::APPLIED;
    values.init = frame.flags & 1;
    pairs.push_back(values);
    laser::PairPhases &block = run.block[frame.pair];
    block.applied = values.applied;
    block.init = values.init;
    for (uint32_t word : frame.body) block.phase.push_back(word_phase(word));
  }
  uint64_t zero = env.release_cycle;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + zero;
    return index < env.samples.size() ? env.samples[index][lane] : 0;
  };
  laser::DoubleDrive drive(drive_setup);
  run.model = drive.run(source, launches, pairs);
  note("double model driven by the block's values over %zu pairs and %zu launches, %" PRIu64
       " aux chips skipped",
       pairs.size(), launches.size(), drive.skipped());
  host.summary();
  env.print_counts(corrected ? "with the laser, corrected after the lock" : "without the laser");

  // launches and frames of the run, for the double model outside the testbench
  std::string values = context->commandArgsPlusMatch("laser_values=");
  if (!values.empty()) {
    std::string path = values.substr(std::strlen("+laser_values=")) + (corrected ? ".laser" : ".dark");
    FILE *file = std::fopen(path.c_str(), "w");
    check(file != nullptr, "cannot write %s", path.c_str());
    if (!file) return run;
    std::fprintf(file, "release %" PRIu64 "\naux %d\n", env.release_cycle,
                 env.optics.aux.if_period);
    for (const Launch &launch : env.launches) {
      std::fprintf(file, "launch %" PRIu64 " %" PRId64 " ", launch.cycle,
                   launch.cycle >= env.origin ? env.grid_index(launch.cycle) : int64_t(-1));
      for (size_t clock = 0; clock < launch.bits.size(); clock += 8)
        std::fputc(launch.bits[clock] ? '1' : '0', file);
      std::fputc('\n', file);
    }
    for (const auto &entry : looks)
      std::fprintf(file, "look %" PRIu64 " %u %u\n", entry.first, entry.second.freq,
                   entry.second.status_before);
    for (const Frame &frame : env.frames) {
      std::fprintf(file, "frame %u %u %u %d %u %u %d %d %u", frame.pair, frame.flags,
                   frame.held_delay, frame.freq, frame.phase_a, frame.phase_b, frame.phasor_re,
                   frame.phasor_im, frame.trailer);
      for (uint32_t word : frame.body) std::fprintf(file, " %u", word);
      std::fputc('\n', file);
    }
    std::fclose(file);
  }
  return run;
}

// Laser-induced phase noise of a sensor is its phase with the laser less its
// phase without it. The mean of each sensor over a set of pairs is removed,
// because the accumulated phase carries the noise of its first pair.
void test_laser_target(VerilatedContext *context, uint64_t seed) {
  std::printf("laser linewidth 5000 Hz, aux lane 60 dB per chip, tau_a 8 samples\n");
  TargetRun laser = target_run(context, seed, 5000.0, true);
  TargetRun dark = target_run(context, seed, 0.0, false);

  // Neighbours over 80 chips, outer sensors over 160. The held frequency of
  // the laser run differs from that of the run without it by what the
  // reference tap saw of the laser, and derotates the bins of a sensor by a
  // ramp over its span. The share of that ramp is fitted and reported.
  struct Fit {
    double slope = 0;
    double residual = 0;
  };
  auto measure = [&](bool applied, bool neighbours, unsigned *count, Fit *fit = nullptr) {
    std::map<size_t, std::vector<double>> differences;
    std::map<size_t, std::vector<double>> ramps;
    for (const auto &entry : laser.phases) {
      auto other = dark.phases.find(entry.first);
      if (other == dark.phases.end()) continue;
      uint32_t word = laser.trailers[entry.first];
      if (applied != ((word & aux::APPLIED) != 0)) continue;
      if (laser.init.count(entry.first) || dark.init.count(entry.first)) continue;
      for (size_t index = 0; index < entry.second.size(); index++) {
        bool near = index % 3 != 2;
        if (near != neighbours) continue;
        differences[index].push_back(entry.second[index] - other->second[index]);
        ramps[index].push_back(double(laser.freq[entry.first] - dark.freq[entry.first]));
      }
    }
    double sum_square = 0, cross = 0, ramp_square = 0;
    *count = 0;
    for (const auto &entry : differences) {
      const std::vector<double> &ramp = ramps[entry.first];
      double mean = 0, ramp_mean = 0;
      for (size_t n = 0; n < entry.second.size(); n++) {
        mean += entry.second[n];
        ramp_mean += ramp[n];
      }
      mean /= double(entry.second.size());
      ramp_mean /= double(entry.second.size());
      for (size_t n = 0; n < entry.second.size(); n++) {
        double value = entry.second[n] - mean, x = ramp[n] - ramp_mean;
        sum_square += value * value;
        cross += value * x;
        ramp_square += x * x;
      }
      *count += unsigned(entry.second.size());
    }
    if (fit && ramp_square > 0 && *count) {
      fit->slope = cross / ramp_square;
      fit->residual = std::sqrt(std::max(0.0, sum_square - cross * cross / ramp_square) / *count);
    }
    return *count ? std::sqrt(sum_square / *count) : 0.0;
  };

  unsigned count[4];
  Fit plain_fit, fixed_fit;
  double plain_near = measure(false, true, &count[0], &plain_fit);
  double fixed_near = measure(true, true, &count[1], &fixed_fit);
  double plain_far = measure(false, false, &count[2]);
  double fixed_far = measure(true, false, &count[3]);
  double gain_near = 20 * std::log10(plain_near / std::max(fixed_near, 1e-9));
  double gain_far = 20 * std::log10(plain_far / std::max(fixed_far, 1e-9));
  note("laser-induced phase noise over 80 chips: %.2f mrad rms uncorrected (%u outputs), %.2f "
       "mrad corrected (%u outputs), %.1f dB lower",
       plain_near * 1e3, count[0], fixed_near * 1e3, count[1], gain_near);
  note("laser-induced phase noise over 160 chips: %.2f mrad rms uncorrected (%u outputs), %.2f "
       "mrad corrected (%u outputs), %.1f dB lower",
       plain_far * 1e3, count[2], fixed_far * 1e3, count[3], gain_far);
  double ramp_per_unit = 2 * M_PI * TARGET_SPACING / 16777216.0;
  note("held frequency of the laser run against the run without it, fitted over 80 chips: "
       "%.3g rad per NCO unit uncorrected and %.3g corrected (a ramp over 80 chips is %.3g); "
       "without that share %.2f mrad uncorrected, %.2f mrad corrected, %.1f dB lower",
       plain_fit.slope, fixed_fit.slope, ramp_per_unit, plain_fit.residual * 1e3,
       fixed_fit.residual * 1e3,
       20 * std::log10(plain_fit.residual / std::max(fixed_fit.residual, 1e-9)));
  note("average settled from pair %u, first corrected pair %u", laser.first_settled,
       laser.first_applied);

  // the block against the double model driven by its own values, both
  // measured as the study measures them
  const char *spans[2] = {"80", "160"};
  double block_db[2], model_db[2];
  for (int far = 0; far < 2; far++) {
    auto chosen = [far](size_t index) { return (index % 3 == 2) == (far == 1); };
    laser::LaserFigure block = laser::laser_figure(laser.block, dark.block, chosen);
    block_db[far] = block.reduction_db();
    note("over %s chips, block %.2f to %.2f mrad (%.1f dB, %u and %u outputs)", spans[far],
         block.uncorrected * 1e3, block.corrected * 1e3, block_db[far], block.uncorrected_count,
         block.corrected_count);
    for (int drive = 0; drive < laser::DRIVES; drive++) {
      laser::LaserFigure model =
          laser::laser_figure(laser.model[drive], dark.model[drive], chosen);
      if (drive == laser::BLOCK_VALUES) model_db[far] = model.reduction_db();
      note("over %s chips, double model with the %s %.2f to %.2f mrad (%.1f dB)", spans[far],
           laser::drive_name(drive), model.uncorrected * 1e3, model.corrected * 1e3,
           model.reduction_db());
    }
  }
  check(count[0] >= 400 && count[1] >= 400, "only %u uncorrected and %u corrected outputs",
        count[0], count[1]);
  check(gain_near >= 20.0, "laser-induced phase noise over 80 chips %.1f dB lower, target 20 dB",
        gain_near);
  check(gain_far >= 20.0, "laser-induced phase noise over 160 chips %.1f dB lower, target 20 dB",
        gain_far);
  for (int far = 0; far < 2; far++)
    check(std::fabs(block_db[far] - model_db[far]) <= 1.0,
          "over %s chips the block reaches %.1f dB, the double model with its values %.1f dB",
          spans[far], block_db[far], model_db[far]);
}

// The S target scene with a converter offset of 64 LSB on the aux lane. The
// run with the laser is made again with the offset, and its figures are
// formed against the run without the laser that top_s_laser_target wrote,
// beside the figures of that case's own run with the laser. The aux mth_ddc
// removes the offset long before the first launch, so both must agree
// within 0.5 dB, and the tracker, the lock and APPLIED must not move.
laser::RunPhases read_target_phases(const std::string &path, bool *ok) {
  laser::RunPhases phases;
  FILE *file = std::fopen(path.c_str(), "r");
  *ok = file != nullptr;
  check(*ok, "cannot read %s, written by top_s_laser_target", path.c_str());
  if (!file) return phases;
  char word[16];
  while (std::fscanf(file, "%15s", word) == 1) {
    if (std::string(word) != "frame") continue;
    unsigned pair, flags, delay, phase_a, phase_b, trailer;
    int freq, phasor_re, phasor_im;
    if (std::fscanf(file, "%u %u %u %d %u %u %d %d %u", &pair, &flags, &delay, &freq, &phase_a,
                    &phase_b, &phasor_re, &phasor_im, &trailer) != 9) {
      *ok = false;
      break;
    }
    laser::PairPhases &entry = phases[pair];
    entry.applied = trailer & aux::APPLIED;
    entry.init = flags & 1;
    for (int index = 0; index < 21; index++) {
      unsigned body = 0;
      if (std::fscanf(file, "%u", &body) != 1) *ok = false;
      entry.phase.push_back(word_phase(body));
    }
  }
  std::fclose(file);
  check(*ok && !phases.empty(), "%s: unreadable frame lines", path.c_str());
  return phases;
}

void test_laser_offset(VerilatedContext *context, uint64_t seed) {
  const double offset = 64.0;
  std::string prefix = context->commandArgsPlusMatch("target_values=");
  check(!prefix.empty(), "+target_values= not given");
  if (prefix.empty()) return;
  prefix = prefix.substr(std::strlen("+target_values="));
  bool read_laser = false, read_dark = false;
  laser::RunPhases plain = read_target_phases(prefix + ".laser", &read_laser);
  laser::RunPhases dark = read_target_phases(prefix + ".dark", &read_dark);
  if (!read_laser || !read_dark) return;
  std::printf("aux converter offset %.0f LSB, laser linewidth 5000 Hz\n", offset);
  TargetRun shifted = target_run(context, seed, 5000.0, true, offset);

  unsigned same_applied = 0, compared = 0;
  for (const auto &entry : shifted.block) {
    auto other = plain.find(entry.first);
    if (other == plain.end()) continue;
    compared++;
    same_applied += other->second.applied == entry.second.applied;
  }
  note("APPLIED of %u pairs against the run without the offset: %u equal", compared, same_applied);
  check(compared >= 150 && same_applied == compared, "APPLIED differs in %u of %u pairs",
        compared - same_applied, compared);
  const char *spans[2] = {"80", "160"};
  for (int far = 0; far < 2; far++) {
    auto chosen = [far](size_t index) { return (index % 3 == 2) == (far == 1); };
    laser::LaserFigure without = laser::laser_figure(plain, dark, chosen);
    laser::LaserFigure with = laser::laser_figure(shifted.block, dark, chosen);
    note("over %s chips: without the offset %.2f to %.2f mrad (%.1f dB), with %.0f LSB %.2f to "
         "%.2f mrad (%.1f dB), %u corrected outputs",
         spans[far], without.uncorrected * 1e3, without.corrected * 1e3, without.reduction_db(),
         offset, with.uncorrected * 1e3, with.corrected * 1e3, with.reduction_db(),
         with.corrected_count);
    check(with.corrected_count >= 400, "only %u corrected outputs", with.corrected_count);
    check(std::fabs(with.reduction_db() - without.reduction_db()) <= 0.5,
          "over %s chips %.2f dB with the offset against %.2f dB without", spans[far],
          with.reduction_db(), without.reduction_db());
  }
}

// The bit-true mth_laser over the recorded aux lane. Every launch restarts
// the aux schedule at the held delay that LOOP_DELAY showed before its A
// launch. An A launch is applied when its bank enables the correction, the
// model's o_locked is 1 in its clock and the average was settled, as the
// update count from LOOP_FREQ tells. Where that count leaves SETTLED open,
// the trailer of the pair decides and the case counts it.
struct LaserReplay {
  std::map<uint64_t, std::vector<uint32_t>> angles;  // by launch clock from the release
  std::map<uint32_t, uint32_t> verdicts;             // by pair
  int stage = 0;
  unsigned launches = 0;
  unsigned settled_from_trailer = 0;
  unsigned locked_unsettled = 0;  // A launches locked with the average not settled
};

LaserReplay replay_laser(Env &env, const Bank &bank, uint32_t laser,
                         const std::map<uint64_t, LaunchLook> &looks, const HeldCheck &held) {
  LaserReplay result;
  uint64_t zero = env.release_cycle;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + zero;
    return index < env.samples.size() ? env.samples[index][lane] : 0;
  };
  std::map<uint32_t, uint32_t> trailers;
  for (const Frame &frame : env.frames) trailers[frame.pair] = frame.trailer;

  // launches and aux dumps in clock order, launches first
  struct Step {
    uint64_t clock;
    int64_t launch;  // grid index, or -1 for a dump
    mth::AuxChip chip;
  };
  std::vector<Step> steps;
  std::vector<uint64_t> starts;
  std::map<int64_t, uint64_t> launch_clocks;
  unsigned missing = 0;
  for (const Launch &launch : env.launches) {
    int64_t k = launch.cycle >= env.origin ? env.grid_index(launch.cycle) : -1;
    if (k < 0) continue;
    auto look = looks.find(uint64_t(k & ~int64_t(1)));
    if (look == looks.end() || look->second.delay_moving) {
      missing++;
      continue;
    }
    launch_clocks[k] = launch.cycle - zero;
    starts.push_back(launch.cycle - zero + look->second.delay);
    steps.push_back({launch.cycle - zero, k, mth::AuxChip()});
  }
  check(missing == 0, "held delay unknown for %u launches", missing);
  uint64_t end = env.samples.size() - zero;
  int aux_lane = mth::aux_lane(mth::Variant::S);
  mth::SampleSource mixed = mth::aux_offset_removed(source, aux_lane);
  for (size_t index = 0; index < starts.size(); index++) {
    uint64_t next = index + 1 < starts.size() ? starts[index + 1] : end;
    for (const mth::AuxChip &chip :
         mth::aux_chips(source, aux_lane, starts[index], next, mth::Mixer::FS4, &mixed))
      steps.push_back({chip.clock, -1, chip});
  }
  std::stable_sort(steps.begin(), steps.end(), [](const Step &left, const Step &right) {
    return left.clock < right.clock || (left.clock == right.clock && left.launch >= 0 &&
                                        right.launch < 0);
  });

  mth::LaserModel tracker;
  LaserField field = LaserField::from(laser);
  mth::LaserBank laser_bank{field.bandwidth, field.aux_min, field.enable};
  mth::LaserChange change;
  unsigned window = window_chips(bank.bin_offset, bank.bins, bank.code);
  std::vector<mth::LaserVerdict> given;
  int64_t current = -1, latest = -1;
  for (const Step &step : steps) {
    if (step.launch >= 0) {
      mth::LaserShot shot;
      shot.code_b = step.launch & 1;
      shot.pair = uint32_t(step.launch / 2);
      shot.enable = field.enable;
      shot.gain = field.gain;
      shot.bin_offset = bank.bin_offset;
      shot.bins = bank.bins;
      shot.code_log2 = bank.code;
      bool changed = change.launch(field.bandwidth, field.enable);
      if (!shot.code_b && field.enable && !changed && tracker.shown(step.clock).locked) {
        auto found = held.settled.find(uint64_t(step.launch));
        int settled = found == held.settled.end() ? -1 : found->second;
        if (settled < 0) {
          auto trailer = trailers.find(shot.pair);
          settled = trailer != trailers.end() && (trailer->second & aux::APPLIED);
          result.settled_from_trailer++;
        }
        shot.apply = settled == 1;
        result.locked_unsettled += settled == 0;
      }
      tracker.launch(step.clock, shot);
      latest = step.launch;
      result.launches++;
      continue;
    }
    mth::LaserChip chip;
    chip.i = int(step.chip.value.real());
    chip.q = int(step.chip.value.imag());
    chip.clip = step.chip.clip;
    chip.first = step.chip.first;
    mth::LaserOut out = tracker.chip(step.clock, chip, laser_bank, &given);
    if (chip.first) current = latest;
    if (current < 0) continue;
    std::vector<uint32_t> &shot_angles = result.angles[launch_clocks[current]];
    if (shot_angles.size() < window) shot_angles.push_back(out.angle);
  }
  for (const mth::LaserVerdict &verdict : given) result.verdicts[verdict.pair] = verdict.word;
  result.stage = tracker.stage();
  return result;
}

// every trailer against the model's verdict of its pair
unsigned compare_trailers(const Env &env, const LaserReplay &replay) {
  unsigned wrong = 0;
  for (const Frame &frame : env.frames) {
    auto verdict = replay.verdicts.find(frame.pair);
    uint32_t expected = verdict == replay.verdicts.end() ? 0xFFFFFFFFu : verdict->second;
    if (frame.trailer != expected && wrong++ < 6)
      note("pair %u: trailer 0x%08x, model 0x%08x", frame.pair, frame.trailer, expected);
  }
  note("trailers %zu, differing from the model %u; model launches %u, A launches locked before "
       "the average settled %u, settling taken from the trailer %u, tracker stage %d",
       env.frames.size(), wrong, replay.launches, replay.locked_unsettled,
       replay.settled_from_trailer, replay.stage);
  check(wrong == 0, "%u trailers differ from the model", wrong);
  return wrong;
}

// Frames and trailers with the correction against the bit-true chain. The
// tracker locks some pairs before the average settles, so those pairs are
// locked, uncorrected and degraded.
void test_laser_frames(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4400;
  Bank &bank = setup.bank;
  bank.window(6, 100, 0, 112);
  bank.unwrap = 1;
  bank.fibers = 0x7F;
  env.optics.config.noise(40, 1.0);
  env.optics.config.linewidth_hz = 2000;
  nominal_aux(env);
  const uint32_t bandwidth = 2;
  host.laser = laser_word(true, bandwidth);
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 23 + 1);
  for (int fiber = 0; fiber < 7; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 3 + fiber; bin < bank.bins; bin += 9)
      place(env, bitmap, fiber, bin, random_reflector(random, 60, 200), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (int index = 0; index < 8; index++)
      sensors.push_back({uint32_t(random() % 11), uint32_t(random() % 11)});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused, COMMIT 0x%08x", env.commit_value);
  const Snapshot *snapshot = host.active_snapshot();
  host.mark_base();
  env.enable_at_next_pps();

  const uint32_t pairs = 44;
  std::map<uint64_t, LaunchLook> looks;
  run_looking(env, 2ull * (pairs + 1), looks);
  host.account_pairs();
  HeldCheck held = check_held_values(env, looks, [&](uint32_t) { return snapshot; });
  held.report("held values");

  LaserReplay replay = replay_laser(env, bank, host.laser, looks, held);
  compare_trailers(env, replay);
  unsigned applied = 0, locked_unsettled = 0;
  for (const Frame &frame : env.frames) {
    applied += (frame.trailer & aux::APPLIED) != 0;
    auto look = looks.find(2ull * frame.pair);
    auto settled = held.settled.find(2ull * frame.pair);
    if (look != looks.end() && look->second.locked() == 1 && settled != held.settled.end() &&
        settled->second == 0)
      locked_unsettled++;
  }
  note("frames %zu, corrected %u, locked with the average unsettled %u", env.frames.size(),
       applied, locked_unsettled);
  check(applied >= 8, "only %u corrected frames", applied);
  check(locked_unsettled >= 4, "only %u frames locked before the average settled",
        locked_unsettled);
  check(replay.settled_from_trailer <= 2, "settling open at %u locked A launches",
        replay.settled_from_trailer);
  ModelResult model = compare_with_model(env, host, false, false, &replay.angles);
  check(model.compared == env.frames.size() && model.matched == model.compared,
        "%u of %u frames equal to the bit-true chain with the correction", model.matched,
        model.compared);
  host.summary();
  env.print_counts("end");
}

// Release 1.1 behaviour with the correction off: all eight fibers, lane 8
// carrying fiber 7's reflectors into its own mth_ddc and the aux one, and
// every frame and trailer word against the bit-true model. The average
// settles but is never held. A commit of the correction with fiber 7 is
// refused while running (cause 11).
void test_laser_off(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4400;
  Bank &bank = setup.bank;
  bank.window(6, 100, 0, 112);
  bank.unwrap = 1;
  bank.fibers = 0xFF;
  env.optics.config.noise(40, 1.0);
  env.optics.config.if_offset_hz = 35e3;
  env.optics.config.linewidth_hz = 500;
  env.record_samples = true;
  host.average = 2;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 37 + 5);
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    double strong = fiber == 7 ? 1500 : 200;
    for (uint32_t bin = 2 + fiber; bin < bank.bins; bin += 7)
      place(env, bitmap, fiber, bin, random_reflector(random, 40, strong), bank);
    std::vector<std::pair<uint32_t, uint32_t>> sensors;
    for (int index = 0; index < 10; index++)
      sensors.push_back({uint32_t(random() % 14), uint32_t(random() % 14)});
    host.load_fiber(fiber, bitmap, sensors);
  }
  check(host.commit_bank(bank), "commit refused, COMMIT 0x%08x", env.commit_value);
  const Snapshot *snapshot = host.active_snapshot();
  host.mark_base();
  env.enable_at_next_pps();

  const uint32_t pairs = 24;
  std::map<uint64_t, LaunchLook> looks;
  run_looking(env, 2ull * pairs, looks);

  // the correction cannot be committed with fiber 7, alone or not
  uint32_t epoch = env.read(MTH_EPOCH);
  for (uint32_t fibers : {0xFFu, 0x80u}) {
    uint64_t b_launch = looks.rbegin()->second.launch;
    env.run_polling_until(b_launch + 200);
    Bank trial = bank;
    trial.fibers = fibers;
    host.laser = laser_word(true, 6);
    host.program(trial);
    env.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
    uint32_t commit = env.read(MTH_COMMIT);
    check(commit == (MTH_COMMIT_ERROR | CAUSE_LASER_FIBER << 8),
          "correction with FIBERS 0x%02x: COMMIT 0x%08x, expected cause %u", fibers, commit,
          CAUSE_LASER_FIBER);
    check(env.read(MTH_EPOCH) == epoch && env.read(MTH_ACTIVE + BANK_LASER) == aux::LASER_RESET &&
              env.read(MTH_ACTIVE + MTH_BANK_FIBERS) == 0xFF,
          "refused commit with FIBERS 0x%02x changed the active bank", fibers);
    run_looking(env, 2, looks);
  }
  host.laser = aux::LASER_RESET;
  host.program(bank);
  run_looking(env, 4, looks);
  host.account_pairs();

  HeldCheck held = check_held_values(env, looks, [&](uint32_t) { return snapshot; });
  held.report("held values");
  check(held.applied == 0 && held.first_settled_launch != 0,
        "%u frames applied, average %s settled", held.applied,
        held.first_settled_launch ? "" : "never");
  unsigned settled_frames = 0;
  for (const Frame &frame : env.frames) {
    auto settled = held.settled.find(2ull * frame.pair);
    settled_frames += settled != held.settled.end() && settled->second == 1;
  }
  note("frames with the average settled at their A launch %u", settled_frames);
  check(settled_frames >= 15, "only %u frames with the average settled", settled_frames);

  LaserReplay replay = replay_laser(env, bank, aux::LASER_RESET, looks, held);
  compare_trailers(env, replay);
  ModelResult model = compare_with_model(env, host, false, false);
  check(model.compared >= 20 && model.matched == model.compared,
        "%u of %u frames equal to the bit-true chain without the correction", model.matched,
        model.compared);
  check(env.count(EVENT_LASER) == 0, "COUNT[13] %u with the correction off",
        env.count(EVENT_LASER));
  note("fiber 7 reflectors through the aux mth_ddc: largest sample %d, trailers with skips %u",
       env.aux_largest, unsigned(std::count_if(env.frames.begin(), env.frames.end(),
                                               [](const Frame &frame) {
                                                 return (frame.trailer & 0x0FFFFFF0u) != 0;
                                               })));
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- decimate

// What a decimated run fixes, pair by pair, from the specification: which
// pairs are kept and close a span, the bank of every pair, and the trailer
// words of every closing pair.
struct DecimateRun {
  struct Pair {
    bool complete = false;  // A and B launched, so a verdict is issued
    bool kept = false;
    bool closes = false;
    uint32_t snapshot = 0;  // epoch of the pair's bank
    uint32_t layout = 0;
  };
  std::map<uint32_t, Pair> pairs;
  std::map<uint32_t, std::array<uint32_t, 2>> trailers;
  std::map<uint32_t, uint32_t> span_flags;  // flag bit 0 of a span with an initialization pair
};

// Pairs from 0 to last: complete from the launches, kept unless listed as
// discarded or launched before timing locked, and the spans they close
DecimateRun decimate_expect(const Env &env, const Host &host, uint32_t last, uint32_t unlocked,
                            const std::set<uint32_t> &discarded,
                            const std::function<uint32_t(uint32_t)> &epoch_of) {
  DecimateRun run;
  std::map<int64_t, unsigned> points;
  for (const Launch &launch : env.launches) {
    int64_t k = launch.cycle >= env.origin ? env.grid_index(launch.cycle) : -1;
    if (k >= 0) points[k / 2] |= 1u << (k & 1);
  }
  uint32_t span_start = 0, verdicts = 0, degraded = 0, layout_seen = 0xFFFF;
  bool span_init = false, span_degraded = false;
  for (uint32_t pair = 0; pair <= last; pair++) {
    DecimateRun::Pair &item = run.pairs[pair];
    uint32_t epoch = epoch_of(pair);
    item.snapshot = epoch & 0xFF;
    item.layout = epoch >> 8 & 0xFF;
    const Snapshot &snapshot = host.epochs.at(item.snapshot);
    item.complete = points[pair] == 3;
    item.kept = item.complete && pair >= unlocked && !discarded.count(pair);
    bool enabled = LaserField::from(snapshot.laser).enable;

    // a dark aux lane skips every window chip, the tracker never locks, and
    // an enabled correction is degraded
    if (item.complete) {
      verdicts++;
      degraded += enabled;
      span_degraded = span_degraded || enabled;
    }
    if (item.kept && item.layout != layout_seen) {
      span_init = true;
      layout_seen = item.layout;
    }
    uint32_t period = snapshot.decimate_pairs;
    item.closes = item.kept && pair % period == period - 1;
    if (!item.closes) continue;
    const Bank &bank = snapshot.bank;
    uint32_t window = window_chips(bank.bin_offset, bank.bins, bank.code);
    uint32_t skips = std::min<uint32_t>(4095, verdicts * window);
    uint32_t first = (enabled ? aux::ENABLED : 0) | (span_degraded ? aux::DEGRADED : 0) | aux::LOCK_LOST |
                     skips << 4 | skips << 16;
    uint32_t second = std::min<uint32_t>(4095, pair + 1 - span_start) | std::min<uint32_t>(1023, degraded) << 22;
    run.trailers[pair] = {first, second};
    run.span_flags[pair] = span_init ? 1 : 0;
    span_start = pair + 1;
    verdicts = degraded = 0;
    span_init = span_degraded = false;
  }
  return run;
}

struct DecimateResult {
  unsigned compared = 0;
  unsigned matched = 0;
  unsigned kept = 0;
  unsigned closing = 0;
  uint64_t wrong = 0;
};

// Every kept pair of an origin through the bit-true model, in pair order.
// The frame of a closing pair that was published is compared word for word,
// both trailer words included. A pair that gives no frame takes the held
// values that LOOP_FREQ and LOOP_DELAY showed before its A, and the launch
// phases and phasor of the published headers, which the case keeps equal
// for every pair (see test_decimate).
DecimateResult compare_decimated(Env &env, const Host &host, const DecimateRun &run,
                                 size_t first_frame, const Frame &phases) {
  mth::BitModel model(mth::Variant::S);
  uint64_t clock_zero = env.release_cycle;
  mth::SampleSource source = [&](uint64_t clock, int lane) -> int {
    uint64_t index = clock + clock_zero;
    return index < env.samples.size() ? env.samples[index][lane] : 0;
  };
  std::map<uint32_t, size_t> published;
  for (size_t index = first_frame; index < env.frames.size(); index++) published[env.frames[index].pair] = index;
  DecimateResult result;
  for (const auto &entry : run.pairs) {
    uint32_t pair = entry.first;
    const DecimateRun::Pair &item = entry.second;
    if (!item.kept) continue;
    result.kept++;
    const Snapshot &snapshot = host.epochs.at(item.snapshot);
    Frame header = phases;
    header.pair = pair;
    header.flags = 0;
    header.epoch = item.snapshot;
    header.layout_epoch = item.layout;
    auto sample = env.loop_samples.find(2 * int64_t(pair));
    bool stable = sample != env.loop_samples.end() && sample->second.stable();
    check(stable, "pair %u: loop registers moving before its A", pair);
    if (stable) {
      header.freq = int32_t(sign_extend(uint32_t(sample->second.frequency()), 24));
      header.held_delay = sample->second.held_delay();
    }
    mth::PairControl control;
    if (!pair_control(env, header, control)) {
      check(false, "pair %u: launches not found", pair);
      continue;
    }
    mth::Config config = model_config(snapshot, item.snapshot, item.layout);
    config.decimate_pairs = snapshot.decimate_pairs;
    config.decimate_bins = snapshot.decimate_bins;
    mth::Frame predicted = model.sensor_frame(source, control, config, model_tables(snapshot.tables));
    check(predicted.emitted == item.closes, "pair %u: model %s, the span rule %s", pair,
          predicted.emitted ? "emits" : "does not emit", item.closes ? "closes" : "does not close");
    if (!item.closes) continue;
    result.closing++;
    auto found = published.find(pair);
    if (found == published.end()) continue;
    const Frame &frame = env.frames[found->second];
    const std::array<uint32_t, 2> words = {frame.trailer, frame.span};
    result.compared++;
    check(frame.held_delay == header.held_delay && frame.freq == header.freq,
          "pair %u: held delay %u and frequency %d, LOOP_DELAY %u and LOOP_FREQ %d", pair, frame.held_delay,
          frame.freq, header.held_delay, header.freq);
    check(frame.phase_a == phases.phase_a && frame.phase_b == phases.phase_b &&
              frame.phasor_re == phases.phasor_re && frame.phasor_im == phases.phasor_im,
          "pair %u: launch phases %u and %u, phasor (%d, %d) differ from pair %u", pair, frame.phase_a,
          frame.phase_b, frame.phasor_re, frame.phasor_im, phases.pair);
    unsigned wrong = 0;
    uint32_t mask = predicted.body_known ? 0xFFFFFFFFu : 0xFF000000u;
    for (size_t index = 0; index < frame.body.size(); index++) {
      uint32_t expected = index < predicted.body.size() ? predicted.body[index] : 0;
      if ((frame.body[index] ^ expected) & mask) {
        if (result.wrong + wrong < 6)
          note("pair %u output %zu: 0x%08x, model 0x%08x", pair, index, frame.body[index], expected);
        wrong++;
      }
    }
    check(predicted.body_known, "pair %u: the model lost the unwrap state", pair);
    check(predicted.body.size() == frame.body.size(), "pair %u: %zu words, model %zu", pair, frame.body.size(),
          predicted.body.size());
    check(predicted.header.flags == frame.flags, "pair %u: flags 0x%x, model 0x%x", pair, frame.flags,
          predicted.header.flags);
    uint32_t flags = FLAG_TWO_TRAILERS | run.span_flags.at(pair) | (snapshot.bank.unwrap & 3) << 3;
    check(frame.flags == flags, "pair %u: flags 0x%x, expected 0x%x", pair, frame.flags, flags);
    const std::array<uint32_t, 2> &expected = run.trailers.at(pair);
    check(words == expected, "pair %u: trailer words 0x%08x 0x%08x, expected 0x%08x 0x%08x", pair, words[0],
          words[1], expected[0], expected[1]);
    check(predicted.span_pairs == (expected[1] & 0xFFF), "pair %u: model span of %u pairs, expected %u", pair,
          predicted.span_pairs, expected[1] & 0xFFF);
    result.wrong += wrong;
    result.matched += wrong == 0;
  }
  note("kept pairs %u, closing %u, frames compared %u, matching %u, wrong words %" PRIu64, result.kept,
       result.closing, result.compared, result.matched, result.wrong);
  return result;
}

// published pairs of an origin against the closing pairs, and the counters
void check_decimated_counts(Env &env, const DecimateRun &run, size_t first_frame, const std::set<uint32_t> &unseen,
                            const std::vector<uint32_t> &counts, uint32_t unlocked, uint32_t dropped,
                            uint32_t write_errors, uint32_t missing) {
  std::vector<uint32_t> expected_pairs, seen_pairs;
  uint32_t closing = 0, complete = 0;
  for (const auto &entry : run.pairs) {
    closing += entry.second.closes;
    complete += entry.second.complete;
    if (entry.second.closes && !unseen.count(entry.first)) expected_pairs.push_back(entry.first);
  }
  for (size_t index = first_frame; index < env.frames.size(); index++) seen_pairs.push_back(env.frames[index].pair);
  std::string seen_text, expected_text;
  for (uint32_t pair : seen_pairs) seen_text += " " + std::to_string(pair);
  for (uint32_t pair : expected_pairs) expected_text += " " + std::to_string(pair);
  note("published pairs:%s", seen_text.c_str());
  check(seen_pairs == expected_pairs, "published pairs differ from the closing pairs:%s", expected_text.c_str());
  check(counts[EV_FRAME] == seen_pairs.size(), "COUNT[0] %u, frames read %zu", counts[EV_FRAME], seen_pairs.size());
  check(counts[EV_FRAME] + counts[EV_RING_FULL] + counts[EV_OVERFLOW] + counts[EV_WRITE_ERROR] == closing,
        "%u closing pairs, %u published, %u and %u dropped, %u not published", closing, counts[EV_FRAME],
        counts[EV_RING_FULL], counts[EV_OVERFLOW], counts[EV_WRITE_ERROR]);
  check(counts[EV_RING_FULL] + counts[EV_OVERFLOW] == dropped && counts[EV_WRITE_ERROR] == write_errors,
        "drops %u and %u, write errors %u, expected %u drops and %u errors", counts[EV_RING_FULL],
        counts[EV_OVERFLOW], counts[EV_WRITE_ERROR], dropped, write_errors);
  check(counts[EV_UNLOCKED] == unlocked && counts[EV_MISSING] == missing && counts[EV_CLIPPED] == 0 &&
            counts[EV_JUMP] == 0 && counts[EV_B_WITHOUT_A] == 0 && counts[EV_A_WITHOUT_B] == 0 &&
            counts[EV_LAUNCH_SKIP] == 0 && counts[EV_REF_FAULT] == 0 && counts[EV_LOST_LOCK] == 0,
        "pair counters: unlocked %u, missing %u (expected %u), clipped %u, jump %u, B alone %u, A alone %u, "
        "skipped %u, faults %u and %u",
        counts[EV_UNLOCKED], counts[EV_MISSING], missing, counts[EV_CLIPPED], counts[EV_JUMP],
        counts[EV_B_WITHOUT_A], counts[EV_A_WITHOUT_B], counts[EV_LAUNCH_SKIP], counts[EV_REF_FAULT],
        counts[EV_LOST_LOCK]);
  note("complete pairs %u, closing %u, published %zu", complete, closing, seen_pairs.size());
}

// The reference tap carries no noise, no IF offset and no laser phase noise,
// and the grid period is a multiple of the IF period, so every A burst sees
// the same samples and so does every B burst. Every pair then holds the same
// launch phases and phasor, which the published headers show, while the
// sensing lanes carry noise and a strain that changes from pair to pair.
void decimate_scene(Env &env, Host &host, const Bank &bank, std::mt19937_64 &random, bool place_optics) {
  for (int fiber = 0; fiber < 7; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 2 + fiber % 3; bin < bank.bins; bin += 3) {
      if (place_optics) env.optics.add(fiber, double(bin + bank.bin_offset), random_reflector(random, 60, 200));
      mark(bitmap, bin);
    }
    uint32_t marks = 0;
    for (uint32_t word : bitmap) marks += __builtin_popcount(word);
    std::vector<std::pair<uint32_t, uint32_t>> sensors(16 + fiber);
    for (auto &sensor : sensors) sensor = {uint32_t(random() % (marks + 1)), uint32_t(random() % marks)};
    host.load_fiber(fiber, bitmap, sensors);
  }
}

void decimate_optics(Env &env, const Bank &bank) {
  env.optics.config.reference_noise = false;
  env.optics.config.sense_noise_rms = 3.0;
  env.optics.config.if_offset_hz = 0.0;
  env.optics.config.linewidth_hz = 0.0;
  env.optics.config.strain_amplitude = 0.6;
  env.optics.config.strain_hz = 3000;
  env.optics.config.strain_lag = 10 + bank.bin_offset;
  env.optics.config.strain_fiber = 3;
  env.record_samples = true;
}

// the first published frame of an origin, whose launch phases every pair shares
const Frame *phase_template(const Env &env, size_t first_frame) {
  return first_frame < env.frames.size() ? &env.frames[first_frame] : nullptr;
}

// M = 4 in increment mode with a discarded closing pair, a write error, a
// full ring at a closing pair and back-pressure; then M = 7 in accumulate
// mode with the correction enabled on a dark aux lane, committed while
// running; reset in mid-period with an access in the first clock after it;
// and M = 4 again from the reset values
void test_decimate(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4416;  // a multiple of 6 and above WALK_CLOCKS
  setup.slots = 2;
  Bank &bank = setup.bank;
  bank.window(8, 40, 0, 40);
  bank.fibers = 0x7F;
  bank.unwrap = 0;
  decimate_optics(env, bank);
  std::mt19937_64 random(env.seed * 37 + 5);
  check(setup.period % 24 == 0 && setup.period >= WALK_CLOCKS, "grid period %u", setup.period);

  const uint32_t missing_pair = 11, error_pair = 19, hold_pair = 25, release_pair = 37, commit_pair = 36;
  const uint32_t reset_pair = 59;
  bool first_origin = true;
  env.optics.on_launch = [&](uint64_t, ShotOptics &optics) {
    if (first_origin && env.grid_index(env.cycle) == 2 * int64_t(missing_pair) + 1) optics.reference_gain = 0.0;
  };
  env.mem.config.aw_ready_percent = 60;
  env.mem.config.w_ready_percent = 50;
  env.mem.config.b_delay_max = 40;
  env.mem.response_for = [&](const MemBurst &burst) -> uint32_t {
    bool header = (burst.addr - RING_BASE) % env.slot_bytes() == 0;
    return first_origin && header && uint32_t(burst.data[0]) == error_pair ? AXI_SLVERR : AXI_OKAY;
  };

  host.bring_up(setup);
  check(env.read(MTH_VERSION) == RELEASE_VERSION, "VERSION 0x%08x", env.read(MTH_VERSION));
  decimate_scene(env, host, bank, random, true);
  host.decimate_pairs = 4;
  check(host.commit_bank(bank), "commit of M 4 refused, COMMIT 0x%08x", env.commit_value);
  check(env.read(MTH_ACTIVE + BANK_DECIMATE_PAIRS) == 4 && env.read(MTH_ACTIVE + BANK_DECIMATE_BINS) == 1,
        "active M %u K %u", env.read(MTH_ACTIVE + BANK_DECIMATE_PAIRS), env.read(MTH_ACTIVE + BANK_DECIMATE_BINS));
  env.sample_loops = true;
  host.mark_base();
  env.enable_at_next_pps();
  size_t first_frame = env.first_frame_of_origin;
  uint32_t epoch_start = env.read(MTH_EPOCH);

  // M = 4, a missing B burst at closing pair 11, an error response at 19 and
  // the ring held from 24 so that 35 finds it full
  env.run_polling_until(env.grid_point(2 * hold_pair));
  env.release_frames = false;
  env.run_polling_until(env.grid_point(2 * commit_pair - 1) + 200);
  uint32_t held = (env.read(MTH_RING_PRODUCER) + 4 - env.consumer) % 4;
  check(held == setup.slots, "%u frames held in a ring of %u slots", held, setup.slots);

  // M = 7 in accumulate mode with the correction, applied at pair 36
  host.decimate_pairs = 7;
  host.laser = laser_word(true, 8);
  Bank accumulated = bank;
  accumulated.unwrap = 1;
  check(host.commit_bank(accumulated), "commit of M 7 refused, COMMIT 0x%08x", env.commit_value);
  check(env.cycle < env.grid_point(2 * commit_pair + 2), "commit of M 7 completed late");
  uint32_t epoch_commit = env.read(MTH_EPOCH);
  check((epoch_commit & 0xFF) == ((epoch_start + 1) & 0xFF) &&
            (epoch_commit >> 8) == (((epoch_start >> 8) + 1) & 0xFF),
        "EPOCH 0x%04x after the commit of M 7, 0x%04x before", epoch_commit, epoch_start);
  env.run_polling_until(env.grid_point(2 * release_pair));
  env.release_frames = true;

  // reset in mid-period, pair 60 under M = 7
  env.run_polling_until(env.grid_point(2 * reset_pair + 2) - 1200);
  std::vector<uint32_t> counts = env.counts();
  env.poll_ring();
  check(env.cycle < env.grid_point(2 * reset_pair + 2), "counters read into pair %u", reset_pair + 1);
  env.run_until(env.grid_point(2 * reset_pair + 2) + env.launch_delay + 1500);
  check(aux_always_skipped(env.aux_largest, LaserField::from(aux::LASER_RESET).aux_min),
        "aux lane not dark, largest sample %d", env.aux_largest);
  auto epoch_of = [&](uint32_t pair) { return pair < commit_pair ? epoch_start : epoch_commit; };
  uint32_t unlocked = counts[EV_UNLOCKED];
  check(unlocked >= 1 && unlocked < missing_pair - 3, "%u pairs before timing locked", unlocked);
  DecimateRun run = decimate_expect(env, host, reset_pair, unlocked, {missing_pair}, epoch_of);
  check(run.pairs.at(missing_pair).complete && !run.pairs.at(missing_pair).closes &&
            run.pairs.at(missing_pair + 4).closes && (run.trailers.at(missing_pair + 4)[1] & 0xFFF) == 8,
        "closing pair %u not discarded, or its period not carried to pair %u", missing_pair, missing_pair + 4);
  check_decimated_counts(env, run, first_frame, {error_pair, commit_pair - 1}, counts, unlocked, 1, 1, 1);
  uint32_t laser_pairs = 0;
  for (const auto &entry : run.pairs) laser_pairs += entry.first >= commit_pair && entry.second.complete;
  check(counts[EVENT_LASER] == laser_pairs, "COUNT[13] %u, %u complete pairs with the correction", counts[EVENT_LASER],
        laser_pairs);
  const Frame *phases = phase_template(env, first_frame);
  check(phases != nullptr, "no frame published before the reset");
  if (phases) {
    DecimateResult result = compare_decimated(env, host, run, first_frame, *phases);
    check(result.compared >= 9 && result.matched == result.compared, "%u of %u frames equal to the model",
          result.matched, result.compared);
  }
  env.print_counts("before the reset");

  // the reset, then a staging write and an active read in the first clock
  // after it
  first_origin = false;
  env.top->i_rst_n = 0;
  env.reset(5);
  env.host.start_write(MTH_STAGING + BANK_DECIMATE_PAIRS, 5);
  env.host.start_read(MTH_ACTIVE + BANK_DECIMATE_PAIRS);
  uint64_t first_clock = env.cycle;
  unsigned waited = 0;
  while ((env.host.write_busy() || env.host.read_busy()) && waited++ < 100) env.run(1);
  check(env.host.write_resp() == AXI_OKAY, "DECIMATE_PAIRS write in the first clock answered %u",
        env.host.write_resp());
  check(env.host.read_result().data == 1 && env.host.read_result().resp == AXI_OKAY,
        "active DECIMATE_PAIRS 0x%08x in the first clock", env.host.read_result().data);
  note("access in the first clock after reset (clock %" PRIu64 "), done %u clocks later", first_clock, waited);
  check(env.read(MTH_STAGING + BANK_DECIMATE_PAIRS) == 5 && env.read(MTH_ACTIVE + BANK_DECIMATE_BINS) == 1 &&
            env.read(MTH_STAGING + BANK_DECIMATE_BINS) == 1 && env.read(MTH_EPOCH) == 0,
        "after reset: staging M %u, K %u and %u, EPOCH 0x%04x", env.read(MTH_STAGING + BANK_DECIMATE_PAIRS),
        env.read(MTH_ACTIVE + BANK_DECIMATE_BINS), env.read(MTH_STAGING + BANK_DECIMATE_BINS), env.read(MTH_EPOCH));
  for (int event = 0; event < EVENTS; event++) check(env.count(event) == 0, "COUNT[%d] after reset", event);

  // M = 4 from the reset values, with the tables written anew
  host.bring_up(setup, false);
  host.epochs.clear();
  host.shadow = Tables();
  host.forget_previous();
  env.launches.clear();
  env.frames.clear();
  host.laser = aux::LASER_RESET;
  host.decimate_pairs = 4;
  decimate_scene(env, host, bank, random, false);
  check(host.commit_bank(bank), "commit of M 4 after reset refused, COMMIT 0x%08x", env.commit_value);
  host.mark_base();
  env.enable_at_next_pps();
  first_frame = env.first_frame_of_origin;
  uint32_t epoch_again = env.read(MTH_EPOCH);
  const uint32_t last_pair = 15;
  env.run_polling_until(env.grid_point(2 * last_pair + 1) + 200);
  env.write_ok(MTH_CONTROL, 0);
  env.run_polling(4 * setup.period + WALK_CLOCKS);
  counts = env.counts();
  DecimateRun again = decimate_expect(env, host, last_pair, counts[EV_UNLOCKED], {},
                                      [&](uint32_t) { return epoch_again; });
  check_decimated_counts(env, again, first_frame, {}, counts, counts[EV_UNLOCKED], 0, 0, 0);
  check(counts[EVENT_LASER] == 0, "COUNT[13] %u with the correction off", counts[EVENT_LASER]);
  phases = phase_template(env, first_frame);
  check(phases != nullptr, "no frame published after the reset");
  if (phases) {
    DecimateResult result = compare_decimated(env, host, again, first_frame, *phases);
    check(result.compared >= 2 && result.matched == result.compared, "%u of %u frames equal to the model",
          result.matched, result.compared);
  }
  host.summary();
  env.print_counts("end");
}

// A commit of K = 2 in S is refused with cause 14 and changes nothing, so
// the frames go on as before under the same epoch
void test_decimate_bins_refused(Env &env) {
  Host host(env);
  Setup setup;
  setup.period = 4400;
  Bank &bank = setup.bank;
  bank.window(6, 64, 0, 70);
  bank.unwrap = 1;
  bank.fibers = 0x7F;
  env.optics.config.noise(40, 2.0);
  env.record_samples = true;
  host.bring_up(setup);
  std::mt19937_64 random(env.seed * 41 + 3);
  for (int fiber = 0; fiber < 7; fiber++) {
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = 4 + fiber; bin < bank.bins; bin += 9)
      place(env, bitmap, fiber, bin, random_reflector(random, 80, 200), bank);
    host.load_fiber(fiber, bitmap, {{0, 1}, {1, 2}, {2, 4}, {0, 5}, {3, 3}});
  }
  check(host.commit_bank(bank), "commit refused");
  start(host, 4);

  const uint32_t words[] = {MTH_BANK_CODE,  MTH_BANK_BINS,   MTH_BANK_BIN_OFFSET, MTH_BANK_ROUND_TRIP,
                            MTH_BANK_GUARD, MTH_BANK_GAUGE,  MTH_BANK_FIBERS,     MTH_BANK_UNWRAP,
                            BANK_LASER,     BANK_LASER_AVERAGE, BANK_DECIMATE_PAIRS, BANK_DECIMATE_BINS};
  std::vector<uint32_t> active;
  for (uint32_t offset : words) active.push_back(env.read(MTH_ACTIVE + offset));
  uint32_t epoch = env.read(MTH_EPOCH);
  struct Trial {
    uint32_t pairs, bins, cause;
  };
  const Trial trials[] = {{1, 2, CAUSE_DECIMATE_BINS}, {1, 16, CAUSE_DECIMATE_BINS}, {6, 2, CAUSE_DECIMATE_BINS},
                          {1, 4, CAUSE_DECIMATE_BINS}, {0, 2, CAUSE_DECIMATE_PAIRS}, {1, 8, CAUSE_DECIMATE_BINS}};
  unsigned refused = 0;
  for (const Trial &trial : trials) {
    env.run_polling(setup.period);
    Bank changed = bank;
    changed.fade = 7;
    host.decimate_pairs = trial.pairs;
    host.decimate_bins = trial.bins;
    host.program(changed);
    env.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
    uint32_t commit = env.read(MTH_COMMIT);
    check(commit == (MTH_COMMIT_ERROR | trial.cause << MTH_COMMIT_CAUSE_SHIFT),
          "M %u K %u: COMMIT 0x%08x, expected cause %u", trial.pairs, trial.bins, commit, trial.cause);
    check(env.read(MTH_STAGING + BANK_DECIMATE_BINS) == trial.bins, "staging K %u not kept",
          env.read(MTH_STAGING + BANK_DECIMATE_BINS));
    refused += (commit & MTH_COMMIT_ERROR) != 0;
    check(env.read(MTH_EPOCH) == epoch, "M %u K %u: EPOCH 0x%04x, before 0x%04x", trial.pairs, trial.bins,
          env.read(MTH_EPOCH), epoch);
    for (size_t index = 0; index < active.size(); index++) {
      uint32_t value = env.read(MTH_ACTIVE + words[index]);
      check(value == active[index], "M %u K %u: active word 0x%02x 0x%08x, before 0x%08x", trial.pairs, trial.bins,
            words[index], value, active[index]);
    }
  }
  host.decimate_pairs = 1;
  host.decimate_bins = 1;
  env.run_polling(6 * 2 * setup.period);
  host.account_pairs();
  unsigned other_epoch = 0;
  for (const Frame &frame : env.frames) {
    other_epoch += frame.epoch != (epoch & 0xFF) || frame.layout_epoch != (epoch >> 8 & 0xFF);
    check(!(frame.flags & FLAG_TWO_TRAILERS), "pair %u: two trailer words without decimation", frame.pair);
  }
  check(other_epoch == 0, "%u frames under another epoch", other_epoch);
  ModelResult model = compare_with_model(env, host, false, false);
  check(model.compared >= 12 && model.matched == model.compared, "%u of %u frames equal to the model",
        model.matched, model.compared);
  note("refused commits %u of %zu, frames %zu", refused, sizeof trials / sizeof trials[0], env.frames.size());
  host.summary();
  env.print_counts("end");
}

// ---------------------------------------------------------------- event triggers

constexpr uint64_t EVENT_BASE = 0x0BCD000000ull;

struct EventPlan {
  uint32_t fibers = 0x2D;
  uint32_t zone_shift = 1;
  uint32_t limit = 64;
  bool enable = true;
  uint32_t records = 4096;
  unsigned pairs = 40;
  unsigned sensors_min = 60;
  unsigned sensors_spread = 100;
  // share of zones with a threshold of 0, low, middle and never reached, in percent
  unsigned zero = 10, low = 40, middle = 30;
};

struct EventResult {
  std::vector<mth_events::Group> groups;
  std::vector<std::vector<std::pair<unsigned, unsigned>>> limited_outputs;  // fiber and j, per group
  std::vector<uint32_t> end;
  uint64_t triggers = 0, limited = 0, records = 0, invalid = 0, faded = 0, rearmed_checks = 0;
  unsigned increments_checked = 0, increments_wrong = 0;
};

uint16_t plan_threshold(const EventPlan &plan, std::mt19937_64 &random) {
  unsigned draw = unsigned(random() % 100);
  if (draw < plan.zero) return 0;
  if (draw < plan.zero + plan.low) return uint16_t(2 + random() % 40);
  if (draw < plan.zero + plan.low + plan.middle) return uint16_t(100 + random() % 1500);
  return 16383;
}

// Sensors over several fibers with a strained span, thresholds per zone, and
// the model fed with the S model's own increments and fades, pair by pair
EventResult event_scene(Env &env, const EventPlan &plan) {
  Host host(env);
  Setup setup;
  setup.period = 4300;
  setup.pages = 2;
  Bank &bank = setup.bank;
  bank.window(7, 100, 4, 110);
  bank.unwrap = 0;
  bank.fibers = plan.fibers;
  bank.fade = 60;
  env.optics.config.noise(40, 1.0);
  env.optics.config.linewidth_hz = 300;
  env.optics.config.strain_amplitude = 6.0;
  env.optics.config.strain_hz = 150;
  env.optics.config.strain_fiber = 3;
  env.optics.config.strain_lag = 40 + bank.bin_offset;
  env.record_samples = true;
  host.bring_up(setup);
  env.event_setup(EVENT_BASE, plan.records);
  std::mt19937_64 random(env.seed * 37 + 11);

  for (int fiber = 0; fiber < FIBERS; fiber++) {
    if (!(plan.fibers >> fiber & 1)) continue;
    std::vector<uint32_t> bitmap = empty_bitmap();
    for (uint32_t bin = random() % 3; bin < bank.bins; bin += 2 + random() % 4) {
      double low = random() % 5 == 0 ? 4 : 40;
      place(env, bitmap, fiber, bin, random_reflector(random, low, 200), bank);
    }
    uint32_t marks = 0;
    for (uint32_t word : bitmap) marks += __builtin_popcount(word);
    std::vector<std::pair<uint32_t, uint32_t>> sensors(plan.sensors_min + random() % plan.sensors_spread);
    for (auto &sensor : sensors) {
      uint32_t first = uint32_t(random() % marks);
      uint32_t second = std::min(marks + 1, first + 1 + uint32_t(random() % 6));
      sensor = {first, second};
    }
    host.load_fiber(fiber, bitmap, sensors);
  }
  mth_events::Thresholds thresholds;
  for (int fiber = 0; fiber < FIBERS; fiber++)
    for (uint32_t zone = 0; zone < mth_events::ZONES; zone++)
      thresholds.value[fiber][zone] = plan_threshold(plan, random);
  env.write_thresholds(thresholds, plan.fibers);
  uint32_t word = event_field(plan.enable, plan.zone_shift, plan.limit);
  bank.event = word;
  check(host.commit_bank(bank), "commit refused");
  check(env.read(MTH_ACTIVE + BANK_EVENT) == word, "active EVENT 0x%08x, staged 0x%08x",
        env.read(MTH_ACTIVE + BANK_EVENT), word);

  start(host, 4);
  env.run_polling(plan.pairs * 2 * setup.period);
  EventResult result;
  result.end = host.account_pairs();
  env.poll_events();
  uint32_t drops = result.end[EV_RING_FULL] + result.end[EV_OVERFLOW] + result.end[EV_WRITE_ERROR];
  check(drops == 0, "%u frames dropped, so the triggers of their pairs are unknown", drops);

  // the model, pair by pair
  mth_events::Triggers triggers;
  std::map<unsigned, unsigned> previous;
  auto visit = [&](const Frame &frame, const mth::Frame &predicted, const mth::SensorTrace &trace) {
    bool init = frame.flags & 1;
    std::vector<mth_events::Output> outputs;
    for (size_t index = 0; index < trace.sensors.size(); index++) {
      const mth::SensorOut &sensor = trace.sensors[index];
      mth_events::Output output;
      output.state = sensor.index();
      output.fiber = sensor.fiber;
      output.j = sensor.sensor;
      output.invalid = sensor.invalid;
      output.fade = sensor.out.fade;
      if (!sensor.invalid) {
        output.d = init ? 0 : mth::unwrap_increment(previous[output.state], sensor.out.phase);
        previous[output.state] = sensor.out.phase;
        if (!init && index < predicted.body.size()) {
          int body = int(sign_extend(predicted.body[index] & 0xFFFFFF, 24));
          result.increments_checked++;
          result.increments_wrong += body != output.d;
        }
      }
      result.invalid += sensor.invalid;
      result.faded += !sensor.invalid && sensor.out.fade;
      outputs.push_back(output);
    }
    mth_events::PairSettings settings;
    settings.pair = frame.pair;
    settings.initialization = init;
    settings.enable = plan.enable;
    settings.zone_shift = plan.zone_shift;
    settings.limit = plan.limit;
    settings.room = mth_events::LIMIT_MAX;
    mth_events::Group group = triggers.evaluate(settings, outputs, thresholds);
    std::vector<std::pair<unsigned, unsigned>> limited;
    for (unsigned position : group.limited_positions) limited.push_back({outputs[position].fiber, outputs[position].j});
    result.limited_outputs.push_back(limited);
    result.triggers += group.triggers;
    result.limited += group.limited;
    result.records += group.records.size();
    result.groups.push_back(group);
  };
  compare_with_model(env, host, false, false, nullptr, visit);
  check(result.increments_wrong == 0, "%u of %u increments differ from the body words", result.increments_wrong,
        result.increments_checked);

  // records at the host and bursts at memory against the model's ring
  std::vector<uint64_t> expected;
  std::vector<mth_events::Burst> bursts;
  mth_events::EventRing ring(EVENT_BASE, plan.records);
  unsigned groups_with_records = 0;
  for (const mth_events::Group &group : result.groups) {
    if (group.records.empty()) continue;
    groups_with_records++;
    for (const mth_events::Burst &burst : ring.bursts(unsigned(group.records.size()))) bursts.push_back(burst);
    for (const mth_events::Record &record : group.records) expected.push_back(record.beat);
    ring.publish(unsigned(group.records.size()));
  }
  unsigned wrong = 0;
  for (size_t index = 0; index < std::max(expected.size(), env.events_seen.size()); index++) {
    uint64_t want = index < expected.size() ? expected[index] : 0;
    uint64_t got = index < env.events_seen.size() ? env.events_seen[index].beat : 0;
    if (want != got && wrong++ < 6)
      note("record %zu: 0x%016" PRIx64 ", model 0x%016" PRIx64, index, got, want);
  }
  check(wrong == 0 && expected.size() == env.events_seen.size(), "%u records differ, %zu read, model %zu", wrong,
        env.events_seen.size(), expected.size());
  unsigned burst_wrong = 0;
  for (size_t index = 0; index < std::max(bursts.size(), env.event_bursts.size()); index++) {
    bool good = index < bursts.size() && index < env.event_bursts.size() &&
                bursts[index].address == env.event_bursts[index].addr &&
                bursts[index].beats == env.event_bursts[index].beats;
    if (!good && burst_wrong++ < 4)
      note("event burst %zu: 0x%llx of %u beats, model 0x%llx of %u", index,
           index < env.event_bursts.size() ? (unsigned long long)env.event_bursts[index].addr : 0ull,
           index < env.event_bursts.size() ? env.event_bursts[index].beats : 0u,
           index < bursts.size() ? (unsigned long long)bursts[index].address : 0ull,
           index < bursts.size() ? bursts[index].beats : 0u);
  }
  check(burst_wrong == 0, "%u event bursts differ from the model's (%zu seen, %zu expected)", burst_wrong,
        env.event_bursts.size(), bursts.size());

  // counters and the producer
  check(result.end[EV_EVENT_GROUP] == groups_with_records, "COUNT[14] %u, model groups %u",
        result.end[EV_EVENT_GROUP], groups_with_records);
  check(result.end[EV_EVENT_ERROR] == 0, "COUNT[15] %u", result.end[EV_EVENT_ERROR]);
  check(result.end[EV_EVENT_LIMIT] == result.limited, "COUNT[16] %u, model %" PRIu64, result.end[EV_EVENT_LIMIT],
        result.limited);
  uint32_t producer = env.read(EVENT_PRODUCER);
  check(producer == ring.producer(), "EVENT_PRODUCER %u, model %u", producer, ring.producer());
  check(env.read(MTH_STATUS) & MTH_STATUS_DMA_IDLE, "DMA_IDLE low after the drain");

  // what follows from the page alone: no invalid sensor triggers, the
  // pair number and MORE of each group
  std::set<std::pair<unsigned, unsigned>> invalid;
  for (const Frame &frame : env.frames) {
    const Snapshot *snapshot = snapshot_of(host, frame);
    if (!snapshot) continue;
    for (const Snapshot::Output &output : snapshot->layout())
      if (!output.valid) invalid.insert({unsigned(output.fiber), output.sensor});
    break;
  }
  unsigned from_invalid = 0;
  for (const EventSeen &seen : env.events_seen) {
    unsigned fiber = unsigned(seen.beat >> 46 & 7), j = unsigned(seen.beat >> 49);
    from_invalid += invalid.count({fiber, j});
  }
  check(from_invalid == 0, "%u records of invalid sensors", from_invalid);
  note("pairs %zu, outputs invalid %" PRIu64 ", faded %" PRIu64 ", triggers %" PRIu64 ", records %" PRIu64
       " in %u groups, beyond the allowance %" PRIu64 ", event bursts %zu, host polls %" PRIu64,
       result.groups.size(), result.invalid, result.faded, result.triggers, result.records, groups_with_records,
       result.limited, env.event_bursts.size(), env.event_polls);
  host.summary();
  env.print_counts("end");
  return result;
}

void test_event(Env &env) {
  EventPlan plan;
  EventResult result = event_scene(env, plan);
  check(result.records >= 40 && result.groups.size() >= 30, "only %" PRIu64 " records in %zu pairs",
        result.records, result.groups.size());
  unsigned zones = 0;
  std::set<unsigned> seen_zones;
  for (const mth_events::Group &group : result.groups)
    for (const mth_events::Record &record : group.records)
      seen_zones.insert(record.fiber * 64 + mth_events::zone_of(record.j, plan.zone_shift));
  zones = unsigned(seen_zones.size());
  check(zones >= 8, "records from only %u zones", zones);
  check(result.invalid > 0 && result.faded > 0, "scene without invalid (%" PRIu64 ") or faded (%" PRIu64
        ") outputs", result.invalid, result.faded);
}

// LIMIT 3 over many zones at threshold 0: each walk admits three, counts the
// rest, and the later pairs report them
void test_event_limit(Env &env) {
  EventPlan plan;
  plan.limit = 3;
  plan.zone_shift = 3;
  plan.zero = 50;
  plan.low = 20;
  plan.middle = 10;
  plan.pairs = 40;
  EventResult result = event_scene(env, plan);
  unsigned more = 0, full = 0;
  for (const mth_events::Group &group : result.groups) {
    if (!group.limited) continue;
    full++;
    more += group.records.back().more;
    check(group.records.size() == plan.limit, "pair %u: %zu records for %u triggers", group.pair,
          group.records.size(), group.triggers);
  }

  // outputs counted in one pair and recorded by a later one, from the records read
  std::map<std::pair<unsigned, unsigned>, uint32_t> counted;
  for (size_t index = 0; index < result.groups.size(); index++)
    for (const auto &output : result.limited_outputs[index])
      counted.emplace(output, result.groups[index].pair);
  unsigned more_seen = 0, reported_later = 0;
  for (const EventSeen &seen : env.events_seen) {
    more_seen += seen.beat >> 31 & 1;
    auto found = counted.find({unsigned(seen.beat >> 46 & 7), unsigned(seen.beat >> 49)});
    if (found != counted.end() && uint32_t(seen.beat & 0x7FFFFFFF) > found->second) {
      reported_later++;
      counted.erase(found);
    }
  }
  check(reported_later >= 10, "only %u outputs counted beyond the allowance were recorded later", reported_later);
  check(full >= 5 && result.limited >= 20, "only %u pairs beyond their allowance, %" PRIu64 " triggers counted",
        full, result.limited);
  check(more_seen == more && more == full, "MORE set in %u records read, model %u, pairs beyond %u", more_seen,
        more, full);
}

// triggers disabled: the armed bits move, nothing is written
void test_event_off(Env &env) {
  EventPlan plan;
  plan.enable = false;
  plan.zero = 40;
  EventResult result = event_scene(env, plan);
  check(result.triggers == 0 && result.records == 0, "model triggers %" PRIu64 " with ENABLE 0", result.triggers);
  check(env.event_bursts.empty() && env.events_seen.empty(), "%zu event bursts, %zu records with ENABLE 0",
        env.event_bursts.size(), env.events_seen.size());
  check(result.end[EV_EVENT_GROUP] == 0 && result.end[EV_EVENT_LIMIT] == 0, "COUNT[14] %u COUNT[16] %u",
        result.end[EV_EVENT_GROUP], result.end[EV_EVENT_LIMIT]);
  check(result.groups.size() >= 30, "only %zu pairs", result.groups.size());
}

#include "tb_top_s_reset_one.h"
#include "tb_top_s_origin.h"
#include "tb_top_s_verdict.h"

const TestCase<Env> tests[] = {
    {"tables", test_tables, nullptr},
    {"sensors", test_sensors, nullptr},
    {"frames", test_frames, nullptr},
    {"random", test_random, nullptr},
    {"marks", test_marks, nullptr},
    {"adjacent", test_adjacent, nullptr},
    {"strain", test_strain, nullptr},
    {"strain_laser", test_strain_laser, nullptr},
    {"commit", test_commit, nullptr},
    {"commit_slack", test_commit_slack, nullptr},
    {"drain_write", test_drain_write, nullptr},
    {"empty", test_empty, nullptr},
    {"full_load", test_full_load, nullptr},
    {"pairing", test_pairing, nullptr},
    {"pi_step", test_pi_step, nullptr},
    {"reflector", test_reflector, nullptr},
    {"ring_full", test_ring_full, nullptr},
    {"reset", test_reset, nullptr},
    {"window", test_window, nullptr},
    {"laser_refused", test_laser_refused, nullptr},
    {"laser_full", test_laser_full, nullptr},
    {"laser_strain", test_laser_strain, nullptr},
    {"laser_target", nullptr, test_laser_target},
    {"laser_offset", nullptr, test_laser_offset},
    {"laser_frames", test_laser_frames, nullptr},
    {"laser_off", test_laser_off, nullptr},
    {"decimate", test_decimate, nullptr},
    {"decimate_bins_refused", test_decimate_bins_refused, nullptr},
    {"event", test_event, nullptr},
    {"event_limit", test_event_limit, nullptr},
    {"event_off", test_event_off, nullptr},
    {"reset_one_idle", test_reset_one_idle, nullptr},
    {"reset_one_walk", test_reset_one_walk, nullptr},
    {"reset_one_traffic", test_reset_one_traffic, nullptr},
    {"origin_in_b", test_origin_in_b, nullptr},
    {"origin_in_a", test_origin_in_a, nullptr},
    {"origin_enable", test_origin_enable, nullptr},
    {"origin_two", test_origin_two, nullptr},
    {"verdict_start", test_verdict_start, nullptr},
    {"verdict_later", test_verdict_later, nullptr},
    {"grid_outside", test_grid_outside, nullptr},
    {"grid_tolerance", test_grid_tolerance, nullptr},
    {"sidelobe", test_sidelobe, nullptr},
    {"repeat", test_repeat, nullptr},
};

}  // namespace

int main(int argc, char **argv) { return run_case(argc, argv, tests); }
