#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_phase.h"
#include "sim_check.h"
#include "verilated.h"

namespace {

constexpr int LANES = 4;
constexpr int FIBERS = 2;
constexpr int LATENCY = 30;
constexpr int DONE_DELAY = 31;
constexpr int SUM_BITS = 26;
constexpr uint64_t WATCHDOG_CYCLES = 2'000'000;

struct FrameCtx {
  uint32_t shot = 0;
  uint8_t epoch = 0, layout = 0;
  uint16_t bins = 2;
  uint8_t gauge = 1;
  uint8_t fibers = 3;
  uint16_t fade = 0;
};

template <typename W>
void write_ctx(W &wide, const FrameCtx &ctx) {
  // frame_ctx_t, 99 bits from the most significant field
  std::vector<std::pair<int, uint64_t>> fields = {
      {32, ctx.shot}, {8, ctx.epoch}, {8, ctx.layout}, {16, ctx.bins}, {5, ctx.gauge},
      {8, ctx.fibers}, {16, ctx.fade}, {1, 0}, {1, 0}, {4, 0}};
  for (int word = 0; word < 4; word++) wide[word] = 0;
  int position = 99;
  for (auto &field : fields) {
    position -= field.first;
    for (int bit = 0; bit < field.first; bit++) {
      if ((field.second >> bit) & 1) wide[(position + bit) / 32] |= 1u << ((position + bit) % 32);
    }
  }
}

// model of the unit page
int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

int64_t rnd(int64_t magnitude, int shift) { return ((2 * magnitude >> shift) + 1) >> 1; }
int64_t signed_rnd(int64_t value, int shift) {
  return value < 0 ? -rnd(-value, shift) : rnd(value, shift);
}

struct Normalized {
  int64_t re = 0, im = 0;
  int shift = 0;
};

Normalized normalize(int64_t re, int64_t im) {
  Normalized out;
  out.shift = std::max(0, bit_length(std::llabs(re) | std::llabs(im)) - 14);
  out.re = signed_rnd(re, out.shift);
  out.im = signed_rnd(im, out.shift);
  return out;
}

struct Output {
  int phase = 0;
  int mag = 0;
  bool fade = false;
  bool first = false;
  bool last = false;
};

Output vector_out(int64_t z_re, int64_t z_im, int exponent, uint16_t fade) {
  Normalized zn = normalize(z_re, z_im);
  int scale = exponent + zn.shift;
  int length = bit_length(std::llabs(zn.re) | std::llabs(zn.im));
  if (length > 0 && length < 14) {
    zn.re *= int64_t(1) << (14 - length);
    zn.im *= int64_t(1) << (14 - length);
    scale -= 14 - length;
  }
  int64_t x = 2 * zn.re, y = 2 * zn.im;
  int64_t w = 0;
  if (zn.re < 0) {
    x = -x;
    y = -y;
    w = -32768;
  }
  for (int k = 0; k < 14; k++) {
    double turns = std::atan(std::ldexp(1.0, -k)) / (2.0 * M_PI);
    int64_t table = std::llround(turns * 4294967296.0);
    int64_t angle = (table + 32768) >> 16;
    int64_t xs = k ? signed_rnd(x, k) : x;
    int64_t ys = k ? signed_rnd(y, k) : y;
    if (y < 0) {
      x = x - ys;
      y = y + xs;
      w -= angle;
    } else {
      x = x + ys;
      y = y - xs;
      w += angle;
    }
    check(x >= -(1 << 17) && x < (1 << 17) && y >= -(1 << 17) && y < (1 << 17), "model CORDIC range");
    w = ((w + 32768) & 0xffff) - 32768;
  }
  Output out;
  int64_t biased = (w + 2 - (w < 0 ? 1 : 0)) & 0xffff;
  out.phase = int((biased >> 2) & 0x3fff);
  int shift = scale - 27;
  int64_t mag;
  if (shift >= 0) {
    mag = std::min<int64_t>(65535, x << shift);
  } else {
    mag = std::min<int64_t>(65535, rnd(x, -shift));
  }
  out.mag = int(mag);
  out.fade = mag < fade;
  return out;
}

struct Frame {
  FrameCtx ctx;
  std::vector<int64_t> re, im;  // bin * LANES + lane
};

std::vector<Output> model(const Frame &frame) {
  std::vector<Output> outs;
  const FrameCtx &ctx = frame.ctx;
  int first_fiber = -1, last_fiber = -1;
  for (int fiber = 0; fiber < FIBERS; fiber++) {
    if ((ctx.fibers >> fiber) & 1) {
      if (first_fiber < 0) first_fiber = fiber;
      last_fiber = fiber;
    }
  }
  for (int bin = ctx.gauge; bin < ctx.bins; bin++) {
    for (int fiber = 0; fiber < FIBERS; fiber++) {
      if (!((ctx.fibers >> fiber) & 1)) continue;
      int64_t q_re[2], q_im[2];
      int q_exp[2];
      for (int pol = 0; pol < 2; pol++) {
        int lane = 2 * fiber + pol;
        Normalized a = normalize(frame.re[(bin - ctx.gauge) * LANES + lane],
                                 frame.im[(bin - ctx.gauge) * LANES + lane]);
        Normalized n = normalize(frame.re[bin * LANES + lane], frame.im[bin * LANES + lane]);
        q_re[pol] = a.re * n.re + a.im * n.im;
        q_im[pol] = a.re * n.im - a.im * n.re;
        q_exp[pol] = a.shift + n.shift;
      }
      int big = (q_exp[0] >= q_exp[1]) ? 0 : 1;
      int small = 1 - big;
      int align = q_exp[big] - q_exp[small];
      int64_t z_re = q_re[big] + (align ? signed_rnd(q_re[small], align) : q_re[small]);
      int64_t z_im = q_im[big] + (align ? signed_rnd(q_im[small], align) : q_im[small]);
      Output out = vector_out(z_re, z_im, q_exp[big], ctx.fade);
      out.first = bin == ctx.gauge && fiber == first_fiber;
      out.last = bin == ctx.bins - 1 && fiber == last_fiber;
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
  size_t outputs_checked = 0;
  size_t fades = 0;
  size_t frames = 0;
  int pi_outputs = 0;
  bool frame_open = false;
  uint64_t last_output_cycle = 0;
  std::vector<std::pair<uint32_t, uint64_t>> dones;
  FrameCtx current_ctx;

  explicit Bench(int argc, char **argv, uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vmth_phase>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_valid = 0;
    top->i_shot_end = 0;
    top->eval();
    for (int step = 0; step < 8; step++) tick();
    top->i_rst_n = 1;
    tick();
  }

  void tick() {
    top->i_clk = 1;
    top->eval();
    monitor();
    top->i_clk = 0;
    top->eval();
    cycle++;
    sim_errors().cycle = cycle;
    if (cycle > WATCHDOG_CYCLES) {
      check(false, "watchdog");
      std::printf("FAIL\n");
      std::exit(1);
    }
  }

  void monitor() {
    // outputs seen after an edge belong to the next clock
    uint64_t now = cycle + 1;
    if (top->o_shot_done) dones.push_back({top->o_shot_done_num, now});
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
    if (want.fade) fades++;
    if (want.phase == 8192) pi_outputs++;
    outputs_checked++;
    last_output_cycle = now;
  }

  void idle(int clocks) {
    top->i_valid = 0;
    top->i_first = 0;
    top->i_last = 0;
    for (int step = 0; step < clocks; step++) tick();
  }

  void run(const Frame &frame) {
    std::vector<Output> outs = model(frame);
    for (auto &out : outs) expected.push_back(out);
    const FrameCtx &ctx = frame.ctx;
    write_ctx(top->i_ctx, ctx);
    for (int bin = 0; bin < ctx.bins; bin++) {
      for (int lane = 0; lane < LANES; lane++) {
        int index = bin * LANES + lane;
        top->i_valid = 1;
        top->i_first = index == 0;
        top->i_last = index == ctx.bins * LANES - 1;
        top->i_lane = lane;
        top->i_i = uint32_t(frame.re[index]) & 0x3ffffff;
        top->i_q = uint32_t(frame.im[index]) & 0x3ffffff;
        int fiber = lane / 2;
        if ((lane & 1) && bin >= ctx.gauge && ((ctx.fibers >> fiber) & 1)) y_cycles.push_back(cycle);
        tick();
        idle((random() % 6 == 0) ? 2 : 1);
      }
    }
    // the shot end follows the last bin, as mth_pair sends it
    top->i_shot_end = 1;
    top->i_shot_end_num = ctx.shot;
    uint64_t end_cycle = cycle;
    tick();
    top->i_shot_end = 0;
    idle(DONE_DELAY + 4);
    check(expected.empty(), "frame of shot %u: %zu outputs missing", ctx.shot, expected.size());
    check(dones.size() == frames + 1, "shot %u: %zu shot done pulses", ctx.shot, dones.size() - frames);
    if (dones.size() == frames + 1) {
      check(dones.back().first == ctx.shot, "shot done number %u, expected %u", dones.back().first, ctx.shot);
      check(dones.back().second == end_cycle + DONE_DELAY, "shot done %llu clocks after the end",
            (unsigned long long)(dones.back().second - end_cycle));
      check(outs.empty() || dones.back().second > last_output_cycle, "shot done before the last output");
    }
    frames++;
  }
};

int64_t random_value(std::mt19937_64 &random) {
  int bits = int(random() % (SUM_BITS + 1));
  if (bits == 0) return 0;
  int64_t limit = int64_t(1) << (bits - 1);
  return int64_t(random() % uint64_t(2 * limit)) - limit;
}

Frame random_frame(std::mt19937_64 &random, uint32_t shot, int bins, int gauge, int fibers) {
  Frame frame;
  frame.ctx.shot = shot;
  frame.ctx.bins = uint16_t(bins);
  frame.ctx.gauge = uint8_t(gauge);
  frame.ctx.fibers = uint8_t(fibers);
  frame.ctx.fade = uint16_t(random() % 4096);
  for (int index = 0; index < bins * LANES; index++) {
    frame.re.push_back(random_value(random));
    frame.im.push_back(random_value(random));
  }
  return frame;
}

int finish(Bench &bench, const char *name) {
  std::printf("%s: %zu frames, %zu outputs checked, %zu faded, %d at half a turn, %zu shot done pulses\n",
              name, bench.frames, bench.outputs_checked, bench.fades, bench.pi_outputs, bench.dones.size());
  bench.top->final();
#if VM_COVERAGE
  bench.context->coveragep()->write();
#endif
  if (sim_errors().count) {
    std::printf("FAIL: %llu errors\n", (unsigned long long)sim_errors().count);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = "random";
  uint64_t seed = 1;
  int frames = 40;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+case=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+frames=", 0) == 0) frames = std::stoi(arg.substr(8));
  }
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
