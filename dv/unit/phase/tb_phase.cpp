#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_phase.h"
#include "phase_model.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

namespace {

constexpr int LANES = 4;
constexpr int FIBERS = 2;
constexpr int LATENCY = 34;
constexpr int DONE_DELAY = 35;
constexpr uint64_t WATCHDOG_CYCLES = 2'000'000;

struct Frame {
  FrameCtx ctx;
  std::vector<int64_t> re, im;  // bin * LANES + lane
};

// alignment of the running sum of a group: z added at a larger, an equal and
// a smaller exponent than the sum's
struct GroupStats {
  uint64_t sum_larger = 0, equal = 0, z_larger = 0;
  int64_t largest = 0;
};

GroupStats group_stats;

// distance of each component of a group sum of 2^31 or more from the
// rounding tie of its normalization, by component and sign
struct TieStats {
  uint64_t wide = 0;
  uint64_t exact[2][2] = {}, below[2][2] = {}, above[2][2] = {};  // [im][negative]
};

TieStats tie_stats;

void count_ties(const Quad &w) {
  int64_t magnitude[2] = {std::llabs(w.re), std::llabs(w.im)};
  if (std::max(magnitude[0], magnitude[1]) < (int64_t(1) << 31)) return;
  tie_stats.wide++;
  int shift = bit_length(uint64_t(magnitude[0] | magnitude[1])) - 14;
  int64_t half = int64_t(1) << (shift - 1);
  int64_t values[2] = {w.re, w.im};
  for (int part = 0; part < 2; part++) {
    int64_t distance = (magnitude[part] & ((int64_t(1) << shift) - 1)) - half;
    int negative = values[part] < 0;
    if (distance == 0) tie_stats.exact[part][negative]++;
    else if (distance >= -15 && distance < 0) tie_stats.below[part][negative]++;
    else if (distance > 0 && distance <= 15) tie_stats.above[part][negative]++;
  }
}

// the X and Y sum z of fiber bin c, with its exponent E0
Quad fiber_sum(const Frame &frame, int fiber, int bin) {
  const FrameCtx &ctx = frame.ctx;
  Quad q[2];
  for (int pol = 0; pol < 2; pol++) {
    int lane = 2 * fiber + pol;
    Normalized a =
        normalize(frame.re[(bin - ctx.gauge) * LANES + lane], frame.im[(bin - ctx.gauge) * LANES + lane]);
    Normalized n = normalize(frame.re[bin * LANES + lane], frame.im[bin * LANES + lane]);
    q[pol] = conj_product(a, n);
  }
  const Quad &big = q[0].exponent >= q[1].exponent ? q[0] : q[1];
  const Quad &small = q[0].exponent >= q[1].exponent ? q[1] : q[0];
  int align = big.exponent - small.exponent;
  Quad z;
  z.re = big.re + (align ? signed_rnd(small.re, align) : small.re);
  z.im = big.im + (align ? signed_rnd(small.im, align) : small.im);
  z.exponent = big.exponent;
  return z;
}

// running sum of a group: the operand with the smaller exponent is rounded to
// the larger one, and the sum counts as X when they are equal
void add_at_exponent(Quad &w, const Quad &z) {
  if (w.exponent >= z.exponent) {
    int align = w.exponent - z.exponent;
    w.re += align ? signed_rnd(z.re, align) : z.re;
    w.im += align ? signed_rnd(z.im, align) : z.im;
    if (align) group_stats.sum_larger++;
    else group_stats.equal++;
  } else {
    int align = z.exponent - w.exponent;
    w.re = signed_rnd(w.re, align) + z.re;
    w.im = signed_rnd(w.im, align) + z.im;
    w.exponent = z.exponent;
    group_stats.z_larger++;
  }
  group_stats.largest = std::max<int64_t>({group_stats.largest, std::llabs(w.re), std::llabs(w.im)});
}

// outputs of a frame: K products of a fiber per output, output-major, the
// products left over at the end dropped
std::vector<Output> model(const Frame &frame) {
  std::vector<Output> outs;
  const FrameCtx &ctx = frame.ctx;
  int group = std::max(1, int(ctx.decimate_bins));
  int first_fiber = -1, last_fiber = -1;
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    if ((ctx.fibers >> fiber) & 1) {
      if (first_fiber < 0) first_fiber = fiber;
      last_fiber = fiber;
    }
  }
  int groups = (ctx.bins - ctx.gauge) / group;
  for (int output = 0; output < groups; output++) {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!((ctx.fibers >> fiber) & 1)) continue;
      int first_bin = ctx.gauge + output * group;
      Quad w = fiber_sum(frame, fiber, first_bin);
      for (int bin = first_bin + 1; bin < first_bin + group; bin++) add_at_exponent(w, fiber_sum(frame, fiber, bin));
      check(std::llabs(w.re) < (int64_t(1) << 35) && std::llabs(w.im) < (int64_t(1) << 35),
            "model: group sum beyond 36 bits");
      count_ties(w);
      Output out = vector_out(w.re, w.im, w.exponent, ctx.fade);
      out.first = output == 0 && fiber == first_fiber;
      out.last = output == groups - 1 && fiber == last_fiber;
      outs.push_back(out);
    }
  }
  return outs;
}

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_phase> top;
  std::mt19937_64 random;
  uint64_t cycle = 0;
  std::deque<Output> expected;
  std::deque<uint64_t> y_cycles;
  std::deque<std::pair<uint32_t, uint64_t>> expected_dones;
  size_t outputs_checked = 0;
  size_t ctx_changes = 0;
  size_t fades = 0;
  size_t frames = 0;
  int pi_outputs = 0;
  uint64_t last_output_cycle = 0;
  std::vector<std::pair<uint32_t, uint64_t>> dones;
  size_t dones_checked = 0;
  bool have_ctx = false;
  FrameCtx previous_ctx;

  explicit Bench(int argc, char **argv, uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vmth_phase>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_valid = 0;
    top->i_shot_end = 0;
    top->i_walk = 0;
    leave_reset(*top, [this] { tick(); });
  }

  void tick() {
    clock_and_read(*top, [this] { monitor(); }, cycle, WATCHDOG_CYCLES);
  }

  void monitor() {
    // outputs seen after an edge belong to the next clock
    uint64_t now = cycle + 1;
    if (top->o_shot_done) dones.push_back({top->o_shot_done_num, now});
    check(!top->o_sensor_read, "sensor table request in D");
    if (!top->o_valid) return;
    if (expected.empty()) {
      check(false, "output that the model does not expect");
      return;
    }
    Output want = expected.front();
    expected.pop_front();
    uint64_t y_cycle = y_cycles.front();
    y_cycles.pop_front();
    check(now - y_cycle == LATENCY, "latency %llu, expected %d", (unsigned long long)(now - y_cycle),
          LATENCY);
    check(int(top->o_phase) == want.phase && int(top->o_mag) == want.mag && bool(top->o_fade) == want.fade,
          "output %zu: phase %d mag %d fade %d, expected %d %d %d", outputs_checked, int(top->o_phase),
          int(top->o_mag), int(top->o_fade), want.phase, want.mag, int(want.fade));
    check(bool(top->o_first) == want.first && bool(top->o_last) == want.last,
          "output %zu: first %d last %d, expected %d %d", outputs_checked, int(top->o_first),
          int(top->o_last), int(want.first), int(want.last));
    FrameCtx seen = read_ctx(top->o_ctx);
    check(seen == want.ctx, "output %zu: context of shot %u, expected shot %u (fade %u, expected %u)",
          outputs_checked, seen.shot, want.ctx.shot, seen.fade, want.ctx.fade);
    check(!top->o_invalid && top->o_index == 0, "output %zu: S flags in D", outputs_checked);
    if (have_ctx && !(seen == previous_ctx)) ctx_changes++;
    previous_ctx = seen;
    have_ctx = true;
    if (want.fade) fades++;
    if (want.phase == 8192) pi_outputs++;
    outputs_checked++;
    last_output_cycle = now;
  }

  // the context holds from the first bin to the last one only
  void junk_ctx() {
    FrameCtx junk = noise_ctx(random);
    junk.accumulate = random() & 1;
    junk.highpass = random() & 1;
    junk.highpass_shift = uint8_t(random() % 16);
    write_ctx(top->i_ctx, junk);
  }

  void idle(int clocks) {
    top->i_valid = 0;
    top->i_first = 0;
    top->i_last = 0;
    for (int step = 0; step < clocks; step++) tick();
  }

  // bins of one frame, then its shot end in the clock after the last bin
  void send(const Frame &frame) {
    const FrameCtx &ctx = frame.ctx;
    for (auto out : model(frame)) {
      out.ctx = ctx;
      expected.push_back(out);
    }
    write_ctx(top->i_ctx, ctx);
    for (int bin = 0; bin < ctx.bins; bin++) {
      for (int lane = 0; lane < LANES; lane++) {
        int index = bin * LANES + lane;
        if (index) idle((random() % 6 == 0) ? 2 : 1);
        top->i_valid = 1;
        top->i_first = index == 0;
        top->i_last = index == ctx.bins * LANES - 1;
        top->i_lane = lane;
        top->i_i = uint32_t(frame.re[index]) & 0x3ffffff;
        top->i_q = uint32_t(frame.im[index]) & 0x3ffffff;
        int fiber = lane / 2;
        int group = std::max(1, int(ctx.decimate_bins));
        int product = bin - ctx.gauge;
        bool closes = product >= 0 && product % group == group - 1 && product / group < (ctx.bins - ctx.gauge) / group;
        if ((lane & 1) && closes && ((ctx.fibers >> fiber) & 1)) y_cycles.push_back(cycle);
        tick();
      }
    }
    top->i_valid = 0;
    top->i_first = 0;
    top->i_last = 0;
    junk_ctx();
    top->i_shot_end = 1;
    top->i_shot_end_num = ctx.shot;
    expected_dones.push_back({ctx.shot, cycle + DONE_DELAY});
    tick();
    top->i_shot_end = 0;
    frames++;
  }

  void drain() {
    idle(DONE_DELAY + 4);
    check(expected.empty(), "%zu outputs missing", expected.size());
    check(dones.size() == expected_dones.size(), "%zu shot done pulses, expected %zu", dones.size(),
          expected_dones.size());
    for (size_t index = 0; index < std::min(dones.size(), expected_dones.size()); index++) {
      check(dones[index].first == expected_dones[index].first, "shot done number %u, expected %u",
            dones[index].first, expected_dones[index].first);
      check(dones[index].second == expected_dones[index].second, "shot done of shot %u at %llu, expected %llu",
            dones[index].first, (unsigned long long)dones[index].second,
            (unsigned long long)expected_dones[index].second);
    }
    check(dones.empty() || dones.back().second > last_output_cycle, "shot done before the last output");
    dones_checked += dones.size();
    dones.clear();
    expected_dones.clear();
    expected.clear();
    y_cycles.clear();
  }

  void run(const Frame &frame) {
    idle((random() % 6 == 0) ? 2 : 1);
    send(frame);
    drain();
  }
};

Frame random_frame(std::mt19937_64 &random, uint32_t shot, int bins, int gauge, int fibers) {
  Frame frame;
  frame.ctx.shot = shot;
  frame.ctx.bins = uint16_t(bins);
  frame.ctx.gauge = uint8_t(gauge);
  frame.ctx.fibers = uint8_t(fibers);
  frame.ctx.fade = uint16_t(random() % 4096);
  frame.ctx.epoch = uint8_t(random());
  frame.ctx.layout = uint8_t(random());
  frame.ctx.accumulate = random() & 1;
  frame.ctx.highpass = random() & 1;
  frame.ctx.highpass_shift = uint8_t(1 + random() % 15);
  frame.ctx.emit = random() & 1;
  frame.ctx.decimate_pairs = random() & 1;
  for (int index = 0; index < bins * LANES; index++) {
    frame.re.push_back(random_value(random));
    frame.im.push_back(random_value(random));
  }
  return frame;
}

int finish(Bench &bench, const char *name) {
  std::printf("%s: %zu frames, %zu outputs checked, %zu faded, %d at half a turn, %zu shot done pulses, "
              "%zu context changes\n",
              name, bench.frames, bench.outputs_checked, bench.fades, bench.pi_outputs, bench.dones_checked,
              bench.ctx_changes);
  return end_case(*bench.top);
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = plusarg_text(argc, argv, "case", "random");
  uint64_t seed = plusarg_number(argc, argv, "seed", 1);
  int frames = int(plusarg_number(argc, argv, "frames", 40));
  Bench bench(argc, argv, seed);
  std::printf("case %s, seed %llu\n", name.c_str(), (unsigned long long)seed);
  uint32_t shot = 100;

  if (name == "gauge") {
    // smallest bins for gauge 1 and 16, every fiber selection
    for (int gauge : {1, 16, 1, 16, 2, 15}) {
      for (int fibers : {3, 1, 2}) {
        bench.run(random_frame(bench.random, shot++, gauge + 1, gauge, fibers));
      }
    }
    check(bench.outputs_checked == 6 * 4, "%zu outputs, expected 24", bench.outputs_checked);
    return finish(bench, "gauge");
  }

  if (name == "pi") {
    // X of each fiber turns by exactly half a turn, Y is zero or turns alike
    for (int trial = 0; trial < 8; trial++) {
      Frame frame = random_frame(bench.random, shot++, 24, 1 + trial % 16, 3);
      for (int index = 0; index < 24 * LANES; index++) {
        int bin = index / LANES;
        int lane = index % LANES;
        int64_t magnitude = int64_t(1) << (3 + (trial * 3 + lane) % 22);
        int64_t sign = ((bin / frame.ctx.gauge) % 2) ? -1 : 1;
        frame.re[index] = sign * magnitude;
        frame.im[index] = 0;
        if ((lane & 1) && trial % 2) frame.re[index] = 0;
      }
      frame.ctx.fade = 0;
      bench.run(frame);
    }
    check(bench.pi_outputs == int(bench.outputs_checked), "%d of %zu outputs at half a turn",
          bench.pi_outputs, bench.outputs_checked);
    return finish(bench, "pi");
  }

  if (name == "fade") {
    // a level between the magnitudes of a frame sets some flags and not others
    for (int trial = 0; trial < 12; trial++) {
      Frame frame = random_frame(bench.random, shot++, 40, 1 + trial, 3);
      for (size_t index = 0; index < frame.re.size(); index++) {
        int64_t scale = int64_t(1) << (14 + bench.random() % 10);
        frame.re[index] = int64_t(bench.random() % uint64_t(2 * scale)) - scale;
        frame.im[index] = int64_t(bench.random() % uint64_t(2 * scale)) - scale;
      }
      frame.ctx.fade = uint16_t(1u << (4 + trial % 10));
      bench.run(frame);
    }
    check(bench.fades > 0 && bench.fades < bench.outputs_checked, "fade flags %zu of %zu", bench.fades,
          bench.outputs_checked);
    return finish(bench, "fade");
  }

  if (name == "context") {
    // a short frame, and from the clock after its shot end the next frame,
    // while the outputs of the short one are still in flight
    for (int trial = 0; trial < 60; trial++) {
      int gauge = 1 + int(bench.random() % 16);
      Frame short_frame = random_frame(bench.random, shot++, gauge + 1, gauge, 1 + int(bench.random() % 3));
      int next_gauge = 1 + int(bench.random() % 16);
      int next_bins = std::max(next_gauge + 1, 5) + int(bench.random() % 8);
      Frame next = random_frame(bench.random, shot++, next_bins, next_gauge, 1 + int(bench.random() % 3));
      bench.idle(DONE_DELAY + 1);
      bench.send(short_frame);
      bench.send(next);
      if (trial % 3 == 0) {
        int third_gauge = 1 + int(bench.random() % 16);
        bench.send(random_frame(bench.random, shot++, std::max(third_gauge + 1, 5), third_gauge,
                                1 + int(bench.random() % 3)));
      }
      bench.drain();
    }
    check(bench.ctx_changes >= 120, "%zu context changes on the outputs", bench.ctx_changes);
    return finish(bench, "context");
  }

  if (name == "decimate") {
    // K products per output: random bins, gauges and data, both fibers and
    // one, leftover products, full-scale coherent sums and back-to-back frames
    const int groups[] = {2, 4, 8, 16};
    const int selections[] = {3, 1, 2};
    int leftover = 0, coherent = 0;
    size_t per_group[17] = {};
    for (int trial = 0; trial < frames; trial++) {
      int group = groups[(trial / 6) % 4];
      int gauge = 1 + int(bench.random() % 16);
      int bins = gauge + group + int(bench.random() % 70);
      int fibers = selections[(trial / 24) % 3];
      Frame frame = random_frame(bench.random, shot++, bins, gauge, fibers);
      frame.ctx.decimate_bins = uint8_t(group);
      int kind = trial % 6;
      if (kind == 0) {
        // every lane bin alike and at full scale, so that every z is the
        // largest and the sum of 16 reaches the top of its 36 bits
        int64_t value = (int64_t(1) << 25) - 1 - int64_t(bench.random() % 4);
        for (size_t index = 0; index < frame.re.size(); index++) {
          frame.re[index] = value;
          frame.im[index] = -value;
        }
        coherent++;
      } else if (kind == 1) {
        // one lane bin in four large, the others small: exponents of the
        // products differ by up to 24 within a group
        for (size_t index = 0; index < frame.re.size(); index++) {
          int bits = (bench.random() % 4 == 0) ? 25 : 2 + int(bench.random() % 6);
          int64_t limit = int64_t(1) << (bits - 1);
          frame.re[index] = int64_t(bench.random() % uint64_t(2 * limit)) - limit;
          frame.im[index] = int64_t(bench.random() % uint64_t(2 * limit)) - limit;
        }
      } else if (kind == 2) {
        // small values: products with exponent 0 and sums moved up before the CORDIC
        for (size_t index = 0; index < frame.re.size(); index++) {
          frame.re[index] = int64_t(bench.random() % 17) - 8;
          frame.im[index] = int64_t(bench.random() % 17) - 8;
        }
      }
      leftover += (bins - gauge) % group != 0;
      per_group[group] += size_t((bins - gauge) / group);
      if (trial % 8 == 7) {
        // a short decimated frame from the clock after the previous shot end
        int next_gauge = 1 + int(bench.random() % 16);
        Frame next = random_frame(bench.random, shot++, next_gauge + group, next_gauge, 3);
        next.ctx.decimate_bins = uint8_t(group);
        bench.idle(DONE_DELAY + 1);
        bench.send(frame);
        bench.send(next);
        bench.drain();
      } else {
        bench.run(frame);
      }
    }
    std::printf("decimate: outputs per fiber at K = 2, 4, 8, 16: %zu %zu %zu %zu, %d frames with products left "
                "over, %d coherent full-scale frames\n",
                per_group[2], per_group[4], per_group[8], per_group[16], leftover, coherent);
    std::printf("decimate: sums added with the sum's exponent larger %llu, equal %llu, smaller %llu, largest "
                "component %lld\n",
                (unsigned long long)group_stats.sum_larger, (unsigned long long)group_stats.equal,
                (unsigned long long)group_stats.z_larger, (long long)group_stats.largest);
    check(leftover > 10, "only %d frames with products left over", leftover);
    check(group_stats.sum_larger > 100 && group_stats.equal > 100 && group_stats.z_larger > 100,
          "exponent alignment not exercised both ways");
    check(group_stats.largest >= (int64_t(1) << 34), "largest group sum %lld, expected 2^34 or more",
          (long long)group_stats.largest);
    return finish(bench, "decimate");
  }

  if (name == "decimate_ties") {
    // groups at K = 16 and 8 whose sum of 2^31 or more sits at a rounding
    // tie of its normalization, or 1 to 15 below or above one. Gauge 1, and
    // every lane bin below 2^14 so that every product has exponent 0 and the
    // sum is exact. Bins 1 to K - 2 of a group turn by a quarter turn times
    // m per bin and give K - 3 equal full-scale products. Bin K - 1 holds
    // (1, 0) on X and (STEP, 0) on Y, so the last product is X + STEP * Y of
    // bin K, which is solved for the target.
    constexpr int64_t STEP = 16383;
    constexpr int64_t LIMIT = 16383;
    int placed = 0, missed = 0;
    auto nearest = [](int64_t value) {
      return value >= 0 ? (value + STEP / 2) / STEP : -((-value + STEP / 2) / STEP);
    };
    auto turn = [](int64_t &re, int64_t &im, int quarters) {
      for (int step = 0; step < (quarters & 3); step++) {
        int64_t old_re = re;
        re = -im;
        im = old_re;
      }
    };
    for (int trial = 0; trial < frames; trial++) {
      int group = (trial % 4 == 3) ? 8 : 16;
      int groups = 8;
      int bins = 1 + group * groups;
      Frame frame = random_frame(bench.random, shot++, bins, 1, 3);
      frame.ctx.decimate_bins = uint8_t(group);
      for (int fiber = 0; fiber < FIBERS; fiber++) {
        int lanes[2] = {2 * fiber, 2 * fiber + 1};
        auto set = [&](int bin, int pol, int64_t re, int64_t im) {
          frame.re[bin * LANES + lanes[pol]] = re;
          frame.im[bin * LANES + lanes[pol]] = im;
        };
        set(0, 0, LIMIT, LIMIT);
        set(0, 1, LIMIT, -LIMIT);
        for (int output = 0; output < groups; output++) {
          int start = output * group;
          int counter = output + fiber * groups + trial * FIBERS * groups;

          // full-scale chain, diagonal or on an axis
          int turns[2];
          turns[0] = counter % 4;
          turns[1] = (counter % 3 == 2) ? turns[0] : (turns[0] + 1) % 4;
          for (int pol = 0; pol < 2; pol++) {
            int64_t base_re = LIMIT - int64_t(bench.random() % 64);
            int64_t base_im = LIMIT - int64_t(bench.random() % 64);
            for (int step = 1; step <= group - 2; step++) {
              int64_t re = base_re, im = base_im;
              turn(re, im, turns[pol] * step);
              set(start + step, pol, re, im);
            }
          }
          set(start + group - 1, 0, 1, 0);
          set(start + group - 1, 1, STEP, 0);

          // sum of the products before the last one
          Quad sum = fiber_sum(frame, fiber, 1 + start);
          for (int bin = 2 + start; bin < start + group; bin++) add_at_exponent(sum, fiber_sum(frame, fiber, bin));

          // target at a tie or 1 to 15 from one, sign of a small component
          // chosen in turn
          int64_t target[2] = {0, 0};
          int64_t partial[2] = {sum.re, sum.im};
          int shift = std::max(18, bit_length(uint64_t(std::llabs(sum.re) | std::llabs(sum.im))) - 14);
          for (int attempt = 0; attempt < 3; attempt++) {
            for (int part = 0; part < 2; part++) {
              int64_t distance = 0;
              if (bench.random() % 3) {
                distance = 1 + int64_t(bench.random() % 15);
                if (bench.random() & 1) distance = -distance;
              }
              int64_t magnitude = std::llabs(partial[part]);
              int64_t sign;
              int64_t multiple;
              if (magnitude >= (int64_t(1) << (shift + 4))) {
                sign = partial[part] < 0 ? -1 : 1;
                multiple = std::max<int64_t>(0, (magnitude >> shift) + int64_t(bench.random() % 9) - 4);
              } else {
                sign = ((counter >> (part + 1)) & 1) ? -1 : 1;
                multiple = int64_t(bench.random() % 16);
              }
              target[part] = sign * ((multiple << shift) + (int64_t(1) << (shift - 1)) + distance);
            }
            int actual = bit_length(uint64_t(std::llabs(target[0]) | std::llabs(target[1]))) - 14;
            if (actual == shift) break;
            shift = std::max(18, actual);
          }

          // last bin: X carries the remainder below STEP, Y the multiples
          int64_t free_re[2], free_im[2];
          int64_t rest_re = target[0] - sum.re, rest_im = target[1] - sum.im;
          free_re[1] = nearest(rest_re);
          free_im[1] = nearest(rest_im);
          free_re[0] = rest_re - STEP * free_re[1];
          free_im[0] = rest_im - STEP * free_im[1];
          bool fits = true;
          for (int pol = 0; pol < 2; pol++) {
            fits = fits && std::llabs(free_re[pol]) <= LIMIT && std::llabs(free_im[pol]) <= LIMIT;
          }
          if (!fits) {
            missed++;
            free_re[0] = free_im[0] = free_re[1] = free_im[1] = 0;
          }
          for (int pol = 0; pol < 2; pol++) set(start + group, pol, free_re[pol], free_im[pol]);

          // the model's sum of the whole group
          Quad w = fiber_sum(frame, fiber, 1 + start);
          for (int bin = 2 + start; bin <= start + group; bin++) add_at_exponent(w, fiber_sum(frame, fiber, bin));
          if (fits) {
            check(w.re == target[0] && w.im == target[1] && w.exponent == 0,
                  "group %d: sum %lld %lld at %d, placed for %lld %lld", counter, (long long)w.re,
                  (long long)w.im, w.exponent, (long long)target[0], (long long)target[1]);
            placed++;
          }
        }
      }
      bench.run(frame);
    }
    std::printf("decimate_ties: %d groups placed, %d out of reach\n", placed, missed);
    const char *parts[2] = {"re", "im"};
    const char *signs[2] = {"positive", "negative"};
    std::printf("decimate_ties: %llu sent groups of 2^31 or more\n", (unsigned long long)tie_stats.wide);
    for (int part = 0; part < 2; part++) {
      for (int negative = 0; negative < 2; negative++) {
        std::printf("decimate_ties: %s %s: %llu at a tie, %llu 1 to 15 below, %llu 1 to 15 above\n", parts[part],
                    signs[negative], (unsigned long long)tie_stats.exact[part][negative],
                    (unsigned long long)tie_stats.below[part][negative],
                    (unsigned long long)tie_stats.above[part][negative]);
        check(tie_stats.exact[part][negative] >= 20, "only %llu %s %s components at a tie",
              (unsigned long long)tie_stats.exact[part][negative], signs[negative], parts[part]);
        check(tie_stats.below[part][negative] >= 20 && tie_stats.above[part][negative] >= 20,
              "too few %s %s components near a tie", signs[negative], parts[part]);
      }
    }
    return finish(bench, "decimate_ties");
  }

  if (name == "random") {
    for (int frame = 0; frame < frames; frame++) {
      int gauge = 1 + int(bench.random() % 16);
      int bins = gauge + 1 + int(bench.random() % 60);
      int fibers = 1 + int(bench.random() % 3);
      bench.run(random_frame(bench.random, shot++, bins, gauge, fibers));
      if (frame == frames / 2) {
        // reset between frames, with the delay store left as it was
        bench.top->i_rst_n = 0;
        bench.idle(3);
        bench.top->i_rst_n = 1;
        bench.idle(1);
      }
    }
    return finish(bench, "random");
  }

  std::printf("unknown case %s\nFAIL\n", name.c_str());
  return 1;
}
