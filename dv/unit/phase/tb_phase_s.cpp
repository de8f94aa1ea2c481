#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_phase.h"
#include "phase_model.h"
#include "bits.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

namespace {

constexpr int FIBERS = 8;
constexpr int REFLECTORS = 512;
constexpr int SENSORS = 256;
constexpr int TABLE_LATENCY = 3;
constexpr int LATENCY = 30;
constexpr int DONE_DELAY = 31;
constexpr int WALK_CLOCKS = 4224;
constexpr uint64_t WATCHDOG_CYCLES = 20'000'000;

struct Sensor {
  int first = 0, second = 0;
};

struct Sum {
  int fiber = 0, index = 0;
  int64_t re = 0, im = 0;
};

// one kept B: its sums in arrival order, the context and mark counts of the walk
struct Pair {
  FrameCtx ctx;
  int marks[FIBERS] = {};
  std::vector<Sum> sums;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_phase> top;
  std::mt19937_64 random;
  uint64_t cycle = 0;

  // the sensor table of mth_regs and the reflector store, as the page has them
  Sensor table[FIBERS][SENSORS];
  int counts[FIBERS] = {};
  Normalized store[FIBERS][REFLECTORS];
  bool written[FIBERS][REFLECTORS] = {};

  std::map<uint64_t, uint32_t> responses;
  std::deque<std::pair<uint64_t, int>> expected_requests;
  std::deque<std::pair<uint64_t, Output>> expected;
  std::deque<std::pair<uint32_t, uint64_t>> expected_dones;
  std::vector<std::pair<uint32_t, uint64_t>> dones;
  bool walking = false;
  uint8_t walk_enable = 0;
  uint32_t next_shot = 1000;

  size_t outputs_checked = 0, invalid_outputs = 0, faded = 0, walks = 0, sensors_walked = 0;
  size_t requests_seen = 0, dones_checked = 0;
  uint64_t longest_walk = 0;
  std::vector<std::pair<Output, Output>> seen_outputs;

  explicit Bench(int argc, char **argv, uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vmth_phase>(context.get());
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      for (int sensor = 0; sensor < SENSORS; sensor++) {
        table[fiber][sensor].first = int(random() % REFLECTORS);
        table[fiber][sensor].second = int(random() % REFLECTORS);
      }
    }
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_valid = 0;
    top->i_first = 0;
    top->i_last = 0;
    top->i_shot_end = 0;
    top->i_walk = 0;
    drive_counts();
    leave_reset(*top, [this] { tick(); });
  }

  void drive_counts() {
    for (int fiber = 0; fiber < FIBERS; fiber++) put_bits(top->i_sensor_count, 9 * fiber, 9, counts[fiber]);
  }

  // the walk context and mark counts hold only in the clock of the walk
  void junk_walk_inputs() {
    write_ctx(top->i_ctx, noise_ctx(random));
    for (int fiber = 0; fiber < FIBERS; fiber++) put_bits(top->i_marks, 10 * fiber, 10, random() % 1024);
  }

  void junk_sum_inputs() {
    top->i_lane = uint8_t(random() % 16);
    top->i_index = uint16_t(random() % REFLECTORS);
    top->i_i = uint32_t(random()) & 0x3ffffff;
    top->i_q = uint32_t(random()) & 0x3ffffff;
  }

  void tick() {
    // the table answers exactly TABLE_LATENCY clocks after a request
    auto response = responses.find(cycle);
    if (response != responses.end()) {
      top->i_sensor_data = response->second;
      responses.erase(response);
    } else {
      top->i_sensor_data = uint32_t(random()) & 0x3ffff;
    }
    if (walking && random() % 4 == 0) {
      // counts of fibers outside the walk may change during it
      int fiber = int(random() % FIBERS);
      if (!((walk_enable >> fiber) & 1)) {
        counts[fiber] = int(random() % (SENSORS + 1));
        drive_counts();
      }
    }
    clock_and_read(*top, [this] { monitor(); }, cycle, WATCHDOG_CYCLES);
  }

  void monitor() {
    // outputs seen after an edge belong to the next clock
    uint64_t now = cycle + 1;
    if (!top->i_rst_n) return;
    if (top->o_shot_done) dones.push_back({top->o_shot_done_num, now});
    if (top->o_sensor_read) {
      requests_seen++;
      int address = top->o_sensor_addr;
      if (expected_requests.empty()) {
        check(false, "sensor request %d that the model does not expect", address);
      } else {
        auto want = expected_requests.front();
        expected_requests.pop_front();
        check(want.first == now && want.second == address, "sensor request %d at %llu, expected %d at %llu",
              address, (unsigned long long)now, want.second, (unsigned long long)want.first);
      }
      const Sensor &entry = table[address >> 8][address & 0xff];
      responses[now + TABLE_LATENCY] = uint32_t(entry.first) | (uint32_t(entry.second) << 9);
    }
    if (!top->o_valid) {
      check(!top->o_first && !top->o_last && !top->o_invalid, "flags without an output");
      return;
    }
    if (expected.empty()) {
      check(false, "output that the model does not expect");
      return;
    }
    uint64_t when = expected.front().first;
    Output want = expected.front().second;
    expected.pop_front();
    Output seen;
    seen.phase = top->o_phase;
    seen.mag = top->o_mag;
    seen.fade = top->o_fade;
    seen.first = top->o_first;
    seen.last = top->o_last;
    seen.invalid = top->o_invalid;
    seen.index = top->o_index;
    seen.ctx = read_ctx(top->o_ctx);
    check(now == when, "output %zu (index %d) at %llu, expected at %llu", outputs_checked, want.index,
          (unsigned long long)now, (unsigned long long)when);
    check(seen.index == want.index, "output %zu: index %d, expected %d", outputs_checked, seen.index, want.index);
    check(seen.phase == want.phase && seen.mag == want.mag && seen.fade == want.fade &&
              seen.invalid == want.invalid,
          "output %zu (index %d): phase %d mag %d fade %d invalid %d, expected %d %d %d %d", outputs_checked,
          want.index, seen.phase, seen.mag, int(seen.fade), int(seen.invalid), want.phase, want.mag,
          int(want.fade), int(want.invalid));
    check(seen.first == want.first && seen.last == want.last, "output %zu: first %d last %d, expected %d %d",
          outputs_checked, int(seen.first), int(seen.last), int(want.first), int(want.last));
    check(seen.ctx == want.ctx, "output %zu: context of shot %u, expected shot %u", outputs_checked, seen.ctx.shot,
          want.ctx.shot);
    seen_outputs.push_back({want, seen});
    if (want.invalid) invalid_outputs++;
    if (want.fade) faded++;
    outputs_checked++;
  }

  void idle(int clocks) {
    for (int step = 0; step < clocks; step++) {
      top->i_valid = 0;
      junk_sum_inputs();
      tick();
    }
  }

  // sums of the B shot, at most one a clock, gaps of up to max_gap clocks
  void send_sums(const std::vector<Sum> &sums, int max_gap) {
    for (const Sum &sum : sums) {
      top->i_valid = 1;
      top->i_lane = uint8_t(sum.fiber);
      top->i_index = uint16_t(sum.index);
      top->i_i = uint32_t(sum.re) & 0x3ffffff;
      top->i_q = uint32_t(sum.im) & 0x3ffffff;
      tick();
      store[sum.fiber][sum.index] = normalize(sum.re, sum.im);
      written[sum.fiber][sum.index] = true;
      if (max_gap) idle(int(random() % (max_gap + 1)));
    }
    top->i_valid = 0;
    junk_sum_inputs();
  }

  // the walk of the page: fibers ascending, sensors in table order
  std::vector<Output> model_walk(const Pair &pair) {
    std::vector<Output> outs;
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!((pair.ctx.fibers >> fiber) & 1)) continue;
      for (int sensor = 0; sensor < counts[fiber]; sensor++) {
        const Sensor &entry = table[fiber][sensor];
        Output out;
        if (entry.first < pair.marks[fiber] && entry.second < pair.marks[fiber]) {
          check(written[fiber][entry.first] && written[fiber][entry.second],
                "bench: fiber %d sensor %d reads a reflector never written", fiber, sensor);
          Quad q = conj_product(store[fiber][entry.first], store[fiber][entry.second]);
          out = vector_out(q.re, q.im, q.exponent, pair.ctx.fade);
        } else {
          out.invalid = true;
          out.fade = true;
        }
        out.index = fiber * SENSORS + sensor;
        out.ctx = pair.ctx;
        outs.push_back(out);
      }
    }
    if (!outs.empty()) {
      outs.front().first = true;
      outs.back().last = true;
    }
    return outs;
  }

  void shot_end(uint32_t shot, bool walk, const Pair *pair) {
    top->i_valid = 0;
    top->i_shot_end = 1;
    top->i_shot_end_num = shot;
    top->i_walk = walk;
    uint64_t start = cycle;
    size_t sensors = 0;
    if (walk) {
      write_ctx(top->i_ctx, pair->ctx);
      for (int fiber = 0; fiber < FIBERS; fiber++) put_bits(top->i_marks, 10 * fiber, 10, pair->marks[fiber]);
      std::vector<Output> outs = model_walk(*pair);
      sensors = outs.size();
      for (size_t index = 0; index < outs.size(); index++) {
        uint64_t request = start + 1 + 2 * index;
        expected_requests.push_back({request, outs[index].index});
        expected.push_back({request + LATENCY, outs[index]});
      }
      walks++;
      sensors_walked += sensors;
      walking = true;
      walk_enable = pair->ctx.fibers;
    }
    expected_dones.push_back({shot, start + DONE_DELAY + 2 * sensors});
    tick();
    top->i_shot_end = 0;
    top->i_walk = 0;
    junk_walk_inputs();
  }

  // until the pending shot is done, then a few clocks more; gives the clock of the last done
  uint64_t drain() {
    uint64_t limit = cycle + WALK_CLOCKS + 100;
    size_t target = expected_dones.size();
    while (dones.size() < target && cycle < limit) idle(1);
    idle(4);
    walking = false;
    check(expected.empty(), "%zu outputs missing", expected.size());
    check(expected_requests.empty(), "%zu sensor requests missing", expected_requests.size());
    check(dones.size() == expected_dones.size(), "%zu shot done pulses, expected %zu", dones.size(),
          expected_dones.size());
    for (size_t index = 0; index < std::min(dones.size(), expected_dones.size()); index++) {
      check(dones[index] == expected_dones[index], "shot done of shot %u at %llu, expected shot %u at %llu",
            dones[index].first, (unsigned long long)dones[index].second, expected_dones[index].first,
            (unsigned long long)expected_dones[index].second);
    }
    dones_checked += dones.size();
    uint64_t last_done = dones.empty() ? 0 : dones.back().second;
    dones.clear();
    expected.clear();
    expected_requests.clear();
    expected_dones.clear();
    responses.clear();
    return last_done;
  }

  // A shot end, then the B sums, its shot end with the walk, and the done
  // gives the clocks from the walk's shot end to its done
  uint64_t run_pair(const Pair &pair, int max_gap, int walk_gap) {
    shot_end(pair.ctx.shot - 1, false, nullptr);
    idle(DONE_DELAY + int(random() % 4));
    drain();
    send_sums(pair.sums, max_gap);
    idle(walk_gap);
    uint64_t start = cycle;
    shot_end(pair.ctx.shot, true, &pair);
    uint64_t done = drain();
    uint64_t clocks = done > start ? done - start : 0;
    longest_walk = std::max(longest_walk, clocks);
    check(clocks <= uint64_t(WALK_CLOCKS), "walk done after %llu clocks", (unsigned long long)clocks);
    return clocks;
  }

  void reset(int clocks) {
    top->i_rst_n = 0;
    idle(clocks);
    top->i_rst_n = 1;
    expected.clear();
    expected_requests.clear();
    expected_dones.clear();
    dones.clear();
    responses.clear();
    walking = false;
    idle(1);
  }

  // a pair for the fibers in enable, marks per fiber, sums of every reflector below them
  Pair make_pair(uint8_t enable, const std::vector<int> &marks) {
    Pair pair;
    pair.ctx.shot = next_shot;
    next_shot += 2;
    pair.ctx.epoch = uint8_t(random());
    pair.ctx.layout = uint8_t(random());
    pair.ctx.bins = uint16_t(random());
    pair.ctx.fibers = enable;
    pair.ctx.fade = uint16_t(random() % 2048);
    pair.ctx.accumulate = random() & 1;
    pair.ctx.highpass = random() & 1;
    pair.ctx.highpass_shift = uint8_t(1 + random() % 15);
    std::vector<std::deque<int>> pending(FIBERS);
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      pair.marks[fiber] = ((enable >> fiber) & 1) ? marks[fiber] : 0;
      for (int index = 0; index < pair.marks[fiber]; index++) pending[fiber].push_back(index);
    }
    // reflectors ascending within a fiber, fibers interleaved
    while (true) {
      std::vector<int> open;
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        if (!pending[fiber].empty()) open.push_back(fiber);
      }
      if (open.empty()) break;
      int fiber = open[random() % open.size()];
      Sum sum;
      sum.fiber = fiber;
      sum.index = pending[fiber].front();
      pending[fiber].pop_front();
      sum.re = random_value(random);
      sum.im = random_value(random);
      pair.sums.push_back(sum);
    }
    return pair;
  }

  void set_counts(const std::vector<int> &values) {
    for (int fiber = 0; fiber < FIBERS; fiber++) counts[fiber] = values[fiber];
    drive_counts();
  }

  void random_table(int fiber, int marks, int valid_percent) {
    for (int sensor = 0; sensor < SENSORS; sensor++) {
      for (int *index : {&table[fiber][sensor].first, &table[fiber][sensor].second}) {
        if (marks > 0 && int(random() % 100) < valid_percent) {
          *index = int(random() % marks);
        } else {
          *index = int(random() % REFLECTORS);
        }
      }
    }
  }
};

int finish(Bench &bench, const char *name) {
  std::printf("%s: %zu walks, %zu sensors, %zu outputs checked, %zu invalid, %zu faded, %zu requests, "
              "%zu shot done pulses, longest walk %llu clocks\n",
              name, bench.walks, bench.sensors_walked, bench.outputs_checked, bench.invalid_outputs, bench.faded,
              bench.requests_seen, bench.dones_checked, (unsigned long long)bench.longest_walk);
  return end_case(*bench.top);
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = plusarg_text(argc, argv, "case", "s_random");
  uint64_t seed = plusarg_number(argc, argv, "seed", 1);
  int pairs = int(plusarg_number(argc, argv, "pairs", 30));
  Bench bench(argc, argv, seed);
  std::printf("case %s, seed %llu\n", name.c_str(), (unsigned long long)seed);
  std::mt19937_64 &random = bench.random;

  auto random_marks = [&]() {
    std::vector<int> marks(FIBERS);
    for (int &mark : marks) {
      int kind = int(random() % 6);
      mark = kind == 0 ? 0 : kind == 1 ? REFLECTORS : 1 + int(random() % 64);
    }
    return marks;
  };

  if (name == "s_random") {
    for (int trial = 0; trial < pairs; trial++) {
      uint8_t enable = uint8_t(random());
      if (!enable) enable = 1;
      std::vector<int> marks = random_marks();
      std::vector<int> counts(FIBERS);
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        counts[fiber] = int(random() % 6) == 0 ? 0 : 1 + int(random() % 40);
        bench.random_table(fiber, marks[fiber], 85);
      }
      bench.set_counts(counts);
      bench.run_pair(bench.make_pair(enable, marks), int(random() % 3), int(random() % 3));
    }
    check(bench.invalid_outputs > 0 && bench.invalid_outputs < bench.outputs_checked, "%zu invalid of %zu",
          bench.invalid_outputs, bench.outputs_checked);
    return finish(bench, "s_random");
  }

  if (name == "s_reference") {
    // one reference reflector against 40 others, and two sensors ending on one reflector
    for (int trial = 0; trial < 6; trial++) {
      int fiber = trial % FIBERS;
      int marks = 60 + int(random() % 200);
      int reference = int(random() % marks);
      std::vector<int> counts(FIBERS, 0);
      counts[fiber] = 42;
      for (int sensor = 0; sensor < 40; sensor++) {
        bench.table[fiber][sensor] = {reference, int(random() % marks)};
      }
      int shared = int(random() % marks);
      bench.table[fiber][40] = {int(random() % marks), shared};
      bench.table[fiber][41] = {int(random() % marks), shared};
      bench.set_counts(counts);
      std::vector<int> all_marks(FIBERS, marks);
      bench.run_pair(bench.make_pair(uint8_t(1 << fiber), all_marks), 1, 0);
    }
    check(bench.outputs_checked == 6 * 42 && bench.invalid_outputs == 0, "%zu outputs, %zu invalid",
          bench.outputs_checked, bench.invalid_outputs);
    return finish(bench, "s_reference");
  }

  if (name == "s_order") {
    // (a, b), (b, a) and (a, a): the reversed sensor is the conjugate
    for (int trial = 0; trial < 8; trial++) {
      int marks = 2 + int(random() % 300);
      std::vector<int> counts(FIBERS, 0);
      uint8_t enable = uint8_t(random() | 1);
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        if (!((enable >> fiber) & 1)) continue;
        counts[fiber] = 60;
        for (int sensor = 0; sensor < 60; sensor += 3) {
          int a = int(random() % marks), b = int(random() % marks);
          bench.table[fiber][sensor] = {a, b};
          bench.table[fiber][sensor + 1] = {b, a};
          bench.table[fiber][sensor + 2] = {a, a};
        }
      }
      bench.set_counts(counts);
      bench.run_pair(bench.make_pair(enable, std::vector<int>(FIBERS, marks)), 0, 1);
    }
    // properties of the outputs themselves, apart from the model
    size_t pairs_seen = 0;
    for (size_t index = 0; index + 2 < bench.seen_outputs.size(); index += 3) {
      const Output &forward = bench.seen_outputs[index].second;
      const Output &reverse = bench.seen_outputs[index + 1].second;
      const Output &same = bench.seen_outputs[index + 2].second;
      int sum = (forward.phase + reverse.phase) & 0x3fff;
      if (sum >= 0x2000) sum -= 0x4000;
      check(forward.mag == 0 || std::abs(sum) <= 2, "sensor %d: phases %d and %d reversed", forward.index,
            forward.phase, reverse.phase);
      check(std::abs(forward.mag - reverse.mag) <= 1, "sensor %d: magnitudes %d and %d reversed", forward.index,
            forward.mag, reverse.mag);
      int phase = same.phase >= 0x2000 ? same.phase - 0x4000 : same.phase;
      check(same.mag == 0 || std::abs(phase) <= 1, "sensor %d: FIRST = SECOND gives phase %d", same.index, same.phase);
      pairs_seen++;
    }
    check(pairs_seen * 3 == bench.outputs_checked && pairs_seen > 0, "%zu triples of %zu outputs", pairs_seen,
          bench.outputs_checked);
    return finish(bench, "s_order");
  }

  if (name == "s_marks") {
    // indices at and beyond the mark count, mark counts of 0, 1, 511 and 512
    for (int trial = 0; trial < 10; trial++) {
      std::vector<int> marks(FIBERS);
      std::vector<int> counts(FIBERS);
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        int choices[] = {0, 1, 2, 511, 512, 1 + int(random() % 510)};
        marks[fiber] = choices[random() % 6];
        counts[fiber] = 24;
        for (int sensor = 0; sensor < 24; sensor++) {
          int edge[] = {0, marks[fiber] - 1, marks[fiber], marks[fiber] + 1, 511, int(random() % REFLECTORS)};
          for (int *index : {&bench.table[fiber][sensor].first, &bench.table[fiber][sensor].second}) {
            *index = std::clamp(edge[random() % 6], 0, REFLECTORS - 1);
          }
        }
      }
      bench.set_counts(counts);
      bench.run_pair(bench.make_pair(uint8_t(random() | 0x81), marks), 0, int(random() % 2));
    }
    check(bench.invalid_outputs > 20 && bench.invalid_outputs + 20 < bench.outputs_checked, "%zu invalid of %zu",
          bench.invalid_outputs, bench.outputs_checked);
    return finish(bench, "s_marks");
  }

  if (name == "s_counts") {
    // 0 and 256 sensors per fiber, one fiber alone, and walks with no sensors
    std::vector<std::vector<int>> patterns = {
        {256, 0, 0, 256, 0, 0, 0, 256}, {0, 0, 0, 0, 0, 0, 0, 0}, {1, 0, 256, 0, 1, 0, 0, 0},
        {0, 0, 0, 0, 0, 0, 0, 256},     {256, 1, 1, 1, 1, 1, 1, 1}, {0, 0, 0, 0, 0, 0, 0, 1}};
    std::vector<uint8_t> enables = {0xff, 0xff, 0x15, 0x80, 0x01, 0x7f};
    for (size_t trial = 0; trial < patterns.size(); trial++) {
      std::vector<int> marks = random_marks();
      for (int fiber = 0; fiber < FIBERS; fiber++) bench.random_table(fiber, marks[fiber], 90);
      bench.set_counts(patterns[trial]);
      size_t before = bench.outputs_checked;
      bench.run_pair(bench.make_pair(enables[trial], marks), int(random() % 2), 0);
      size_t expected_outputs = 0;
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        if ((enables[trial] >> fiber) & 1) expected_outputs += patterns[trial][fiber];
      }
      check(bench.outputs_checked - before == expected_outputs, "pattern %zu: %zu outputs, expected %zu", trial,
            bench.outputs_checked - before, expected_outputs);
    }
    return finish(bench, "s_counts");
  }

  if (name == "s_full" || name == "s_stream") {
    // every fiber at 256 sensors; s_stream also writes all 4,096 reflectors back to back
    bool stream = name == "s_stream";
    for (int trial = 0; trial < 2; trial++) {
      std::vector<int> marks(FIBERS, REFLECTORS);
      if (!stream) marks = random_marks();
      for (int fiber = 0; fiber < FIBERS; fiber++) bench.random_table(fiber, marks[fiber], 90);
      bench.set_counts(std::vector<int>(FIBERS, SENSORS));
      uint64_t clocks = bench.run_pair(bench.make_pair(0xff, marks), stream ? 0 : 1, 0);
      std::printf("walk of 2,048 sensors: shot done %llu clocks after its shot end\n", (unsigned long long)clocks);
    }
    check(bench.outputs_checked == 2 * FIBERS * SENSORS, "%zu outputs", bench.outputs_checked);
    return finish(bench, name.c_str());
  }

  if (name == "s_reset") {
    // a reset in mid-walk, then a walk on the store as it was, then a new pair
    for (int trial = 0; trial < 4; trial++) {
      std::vector<int> marks = random_marks();
      marks[0] = 100;
      for (int fiber = 0; fiber < FIBERS; fiber++) bench.random_table(fiber, marks[fiber], 90);
      std::vector<int> counts(FIBERS, 30);
      bench.set_counts(counts);
      Pair pair = bench.make_pair(0xff, marks);
      bench.send_sums(pair.sums, 1);
      bench.shot_end(pair.ctx.shot, true, &pair);
      bench.idle(20 + int(random() % 300));
      bench.reset(1 + int(random() % 4));
      bench.idle(int(random() % 40));

      // the same walk again, with no new sums
      pair.ctx.shot = bench.next_shot;
      bench.next_shot += 2;
      pair.sums.clear();
      bench.set_counts(counts);
      bench.run_pair(pair, 0, 0);

      // a new pair
      bench.run_pair(bench.make_pair(uint8_t(random() | 1), random_marks()), 1, 0);
    }
    return finish(bench, "s_reset");
  }

  std::printf("unknown case %s\nFAIL\n", name.c_str());
  return 1;
}
