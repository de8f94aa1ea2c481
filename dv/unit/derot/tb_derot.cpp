#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmth_derot.h"
#include "chip_stream.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

#ifndef TB_LANES
#define TB_LANES 4
#endif

namespace {

constexpr int LANES = TB_LANES;
constexpr int STEP = (LANES == 4) ? 2 : 1;
constexpr int CHIP_CLOCKS = 8;

// figures of the unit page at MAX_CODE_LOG2 = 9
constexpr int DELAY_SAMPLES = (LANES == 4) ? 32 : 62;
constexpr int ROTATOR_CLOCKS = 22;
constexpr int CHIP_TO_OUTPUT = (LANES == 4) ? 87 : 85;
constexpr int GOLAY_LATENCY = (LANES == 4) ? 17 : 19;
constexpr int FIRST_BIN_CLOCKS = 104;
constexpr int BURST_LATENCY = 96;

// correction angles arrive at a fixed latency of at most this many clocks
constexpr uint64_t ANGLE_LATENCY_MAX = 32;

constexpr uint64_t WATCHDOG_CYCLES = 2'000'000;

struct Chip {
  uint64_t clock = 0;
  bool first = false;
  uint32_t angle = 0;
  int i[LANES] = {};
  int q[LANES] = {};
};

struct Angle {
  uint64_t clock = 0;
  bool first = false;
  uint32_t angle = 0;
};

struct Launch {
  uint64_t clock = 0;
  uint32_t shot = 0;
  uint32_t freq = 0;
};

struct Sample {
  uint64_t clock = 0;
  int chip = 0;
  int lane = 0;
  bool first = false;
  int i = 0;
  int q = 0;
};

// rotator of the unit page
int64_t round_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  int64_t bias = (int64_t(1) << (shift - 1)) - (value < 0 ? 1 : 0);
  int64_t sum = value + bias;
  return sum >= 0 ? (sum >> shift) : -((-sum + (int64_t(1) << shift) - 1) >> shift);
}

int64_t atan_step(int stage) {
  double turns = std::atan(std::ldexp(1.0, -stage)) / (2.0 * M_PI);
  int64_t wide = std::llround(turns * 4294967296.0);
  return (wide + (1 << 13)) >> 14;
}

int limit(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32767) return -32767;
  return int(value);
}

uint64_t model_overflows = 0;
uint64_t dropped_lanes = 0;

void rotate(int in_i, int in_q, uint32_t acc, int &out_i, int &out_q) {
  uint32_t angle = (acc >> 6) & 0x3FFFF;
  int quadrant = int(((angle >> 16) + ((angle >> 15) & 1)) & 3);
  int64_t z = int64_t(angle & 0xFFFF);
  if (z >= 32768) z -= 65536;
  int64_t x = int64_t(in_i) * 16;
  int64_t y = int64_t(in_q) * 16;
  int64_t x0 = x;
  int64_t y0 = y;
  switch (quadrant) {
    case 1:
      x0 = -y;
      y0 = x;
      break;
    case 2:
      x0 = -x;
      y0 = -y;
      break;
    case 3:
      x0 = y;
      y0 = -x;
      break;
    default:
      break;
  }
  x = x0;
  y = y0;
  for (int stage = 0; stage < 16; stage++) {
    int64_t shifted_x = round_shift(x, stage);
    int64_t shifted_y = round_shift(y, stage);
    if (z >= 0) {
      x -= shifted_y;
      y += shifted_x;
      z -= atan_step(stage);
    } else {
      x += shifted_y;
      y -= shifted_x;
      z += atan_step(stage);
    }
    if (std::llabs(x) >= (int64_t(1) << 21) || std::llabs(y) >= (int64_t(1) << 21)) model_overflows++;
  }
  out_i = limit(round_shift(311 * x, 13));
  out_q = limit(round_shift(311 * y, 13));
}

struct Plan {
  std::vector<Chip> chips;
  std::vector<Launch> launches;
  uint64_t end = 0;
  int symmetric_chips = 0;
};

// ddc-like chip stream: regular chips, realigned at every launch
Plan make_plan(std::mt19937_64 &rng, int shots) {
  Plan plan;
  std::uniform_int_distribution<int> any16(-32768, 32767);
  std::uniform_int_distribution<int> sym16(-32767, 32767);
  uint64_t clock = 20;
  for (int shot = 0; shot < shots; shot++) {
    Launch launch;
    launch.clock = clock;
    launch.shot = 1000 + shot;
    switch (shot % 5) {
      case 0:
        launch.freq = 0;
        break;
      case 1:
        launch.freq = uint32_t(rng() % 4096);
        break;
      case 2:
        launch.freq = uint32_t(-int32_t(rng() % 4096)) & 0xFFFFFF;
        break;
      default:
        launch.freq = uint32_t(rng()) & 0xFFFFFF;
        break;
    }
    plan.launches.push_back(launch);

    // first dump after the realignment, then chip 0 a few chips later
    uint64_t chip_clock = clock + 1 + rng() % 12;
    int lead = int(rng() % 4);
    int count = 70 + int(rng() % 60);
    for (int chip = 0; chip < lead + count; chip++) {
      Chip entry;
      entry.clock = chip_clock;
      entry.first = (chip == lead);
      int kind = int(rng() % 8);
      for (int lane = 0; lane < LANES; lane++) {
        if (kind == 0) {
          entry.i[lane] = (rng() & 1) ? 32767 : -32767;
          entry.q[lane] = int(rng() % 3) - 1;
        } else if (kind == 1) {
          entry.i[lane] = int(rng() % 64) - 32;
          entry.q[lane] = int(rng() % 64) - 32;
        } else {
          entry.i[lane] = any16(rng);
          entry.q[lane] = any16(rng);
        }
      }
      if (kind == 2 || kind == 3) {
        for (int lane = 0; lane < LANES; lane += 2) {
          entry.i[lane] = sym16(rng);
          entry.q[lane] = sym16(rng);
          entry.i[lane + 1] = -entry.i[lane];
          entry.q[lane + 1] = -entry.q[lane];
        }
        plan.symmetric_chips++;
      }
      plan.chips.push_back(entry);
      chip_clock += CHIP_CLOCKS;
    }
    clock = chip_clock - CHIP_CLOCKS + 1 + rng() % 8;
  }
  plan.end = clock + 400;
  return plan;
}

// slot stream, delay line, nco and rotator as the unit page gives them
std::vector<Sample> model(const Plan &plan, uint64_t start, std::vector<Sample> &issued) {
  issued.clear();
  for (size_t index = 0; index < plan.chips.size(); index++) {
    const Chip &chip = plan.chips[index];
    if (chip.clock < start) continue;
    uint64_t next = (index + 1 < plan.chips.size()) ? plan.chips[index + 1].clock : UINT64_MAX;
    for (int lane = 0; lane < LANES; lane++) {
      uint64_t clock = chip.clock + 1 + uint64_t(STEP * lane);
      if (clock > next) {
        dropped_lanes += uint64_t(LANES - lane);
        break;
      }
      Sample sample;
      sample.clock = clock;
      sample.chip = int(index);
      sample.lane = lane;
      sample.first = chip.first;
      sample.i = chip.i[lane];
      sample.q = chip.q[lane];
      issued.push_back(sample);
    }
  }

  std::vector<Sample> out;
  uint32_t acc = 32;
  uint32_t freq = 0;
  for (size_t index = 0; index + DELAY_SAMPLES < issued.size(); index++) {
    const Sample &late = issued[index];
    uint64_t leave = issued[index + DELAY_SAMPLES].clock;
    if (late.lane == 0) {
      if (late.first) {
        acc = 32;
        for (const Launch &launch : plan.launches) {
          if (launch.clock < leave) freq = launch.freq;
        }
      } else {
        acc = (acc - freq) & 0xFFFFFF;
      }
    }
    Sample result = late;
    result.clock = leave + ROTATOR_CLOCKS;
    uint32_t rotation = (acc + plan.chips[size_t(late.chip)].angle) & 0xFFFFFF;
    rotate(late.i, late.q, rotation, result.i, result.q);
    out.push_back(result);
  }
  return out;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vmth_derot>(context.get());

  int shots = int(plusarg_number(argc, argv, "shots", 24));
  // optional reset in mid-traffic, clocks [reset_at, reset_at + RESET_CLOCKS)
  constexpr uint64_t RESET_CLOCKS = 4;
  uint64_t reset_at = plusarg_number(argc, argv, "reset_at", UINT64_MAX);
  uint64_t reset_end = (reset_at == UINT64_MAX) ? UINT64_MAX : reset_at + RESET_CLOCKS;
  // random correction angles, or 0 for every chip
  bool angles = plusarg_number(argc, argv, "angles", 0) != 0;
  uint64_t angle_latency = plusarg_number(argc, argv, "angle_latency", ANGLE_LATENCY_MAX);
  std::mt19937_64 rng(plusarg_number(argc, argv, "seed", 1));
  // angles draw from their own generator, so the rest of the stimulus stays that of the seed
  std::mt19937_64 angle_rng(plusarg_number(argc, argv, "seed", 1) + 0x5A5A);
  if (!shot_port_fits(top->i_shot)) return 1;
  check(angle_latency >= 1 && angle_latency <= ANGLE_LATENCY_MAX, "angle latency %llu outside 1 to %llu",
        (unsigned long long)angle_latency, (unsigned long long)ANGLE_LATENCY_MAX);

  Plan plan = make_plan(rng, shots);
  if (angles) {
    for (Chip &chip : plan.chips) chip.angle = uint32_t(angle_rng()) & 0xFFFFFF;
  }

  // one angle per chip; a reset clears the angles still in flight, as it
  // clears the unit that computes them
  std::vector<Angle> schedule;
  for (const Chip &chip : plan.chips) {
    uint64_t clock = chip.clock + angle_latency;
    bool lost = reset_at != UINT64_MAX && chip.clock < reset_end && clock >= reset_at;
    if (!lost) schedule.push_back({clock, chip.first, chip.angle});
  }
  std::vector<Sample> issued;
  std::vector<Sample> expected = model(plan, 0, issued);
  if (reset_at != UINT64_MAX) {
    // everything in flight is lost, and the unit starts afresh after reset
    std::vector<Sample> before;
    for (const Sample &sample : expected) {
      if (sample.clock <= reset_at) before.push_back(sample);
    }
    std::vector<Sample> after = model(plan, reset_end, issued);
    note("reset at clock %llu: %zu outputs before it, %zu after", (unsigned long long)reset_at,
         before.size(), after.size());
    expected = before;
    expected.insert(expected.end(), after.begin(), after.end());
  }
  uint64_t firsts_expected = 0;
  uint64_t records_expected = 0;
  for (const Sample &sample : expected) {
    if (sample.first) firsts_expected++;
    if (sample.first && sample.lane == 0) records_expected++;
  }
  note("lanes %d, %zu chips, %zu launches, %zu expected outputs, %d chips with negated lane pairs, "
       "%llu lanes dropped at realignments",
       LANES, plan.chips.size(), plan.launches.size(), expected.size(), plan.symmetric_chips,
       (unsigned long long)dropped_lanes);
  note("correction angles %s, %zu driven at %llu clocks after their chips", angles ? "random" : "all 0",
       schedule.size(), (unsigned long long)angle_latency);
  check(model_overflows == 0, "model exceeded 22-bit rotator range %llu times",
        (unsigned long long)model_overflows);

  top->i_launch = 0;
  reset_stream(*top);

  size_t chip_index = 0;
  size_t angle_index = 0;
  size_t launch_index = 0;
  size_t out_index = 0;
  std::vector<Sample> seen;
  std::vector<int> chip_outputs_first(plan.chips.size(), -1);
  uint64_t first_outputs = 0;
  uint64_t ctx_checks = 0;
  // every field of a record, as driven, including those the unit does not use
  std::vector<std::vector<uint32_t>> records(plan.launches.size());

  for (uint64_t clock = 0; clock < plan.end; clock++) {
    top->i_rst_n = (clock >= reset_at && clock < reset_end) ? 0 : 1;
    top->i_valid = 0;
    top->i_first = 0;
    top->i_launch = 0;
    top->i_angle_valid = 0;
    top->i_angle_first = 0;
    top->i_angle = uint32_t(angle_rng()) & 0xFFFFFF;
    if (angle_index < schedule.size() && schedule[angle_index].clock == clock) {
      top->i_angle_valid = 1;
      top->i_angle_first = schedule[angle_index].first;
      top->i_angle = schedule[angle_index].angle;
      angle_index++;
    }
    if (launch_index < plan.launches.size() && plan.launches[launch_index].clock == clock) {
      const Launch &launch = plan.launches[launch_index];
      top->i_launch = 1;
      for (size_t word = 0; word < sizeof(top->i_shot) / 4; word++) top->i_shot[word] = uint32_t(rng());
      put_bits(top->i_shot, SHOT_NUMBER_LSB, 32, launch.shot);
      put_bits(top->i_shot, HELD_FREQ_LSB, 24, launch.freq);
      records[launch_index] = record_words(top->i_shot);
      launch_index++;
    }
    if (chip_index < plan.chips.size() && plan.chips[chip_index].clock == clock) {
      const Chip &chip = plan.chips[chip_index];
      top->i_valid = 1;
      top->i_first = chip.first;
      for (int lane = 0; lane < LANES; lane++) {
        set_lane(top->i_i, lane, chip.i[lane]);
        set_lane(top->i_q, lane, chip.q[lane]);
      }
      chip_index++;
    } else {
      for (int lane = 0; lane < LANES; lane++) {
        set_lane(top->i_i, lane, int(rng() % 65536) - 32768);
        set_lane(top->i_q, lane, int(rng() % 65536) - 32768);
      }
    }

    if (!stream_clock(*context, *top, clock, WATCHDOG_CYCLES)) return 1;

    // outputs registered at this edge belong to clock + 1
    uint64_t out_clock = clock + 1;
    if (out_clock > reset_at && out_clock <= reset_end) {
      check(!top->o_valid && !top->o_first, "output valid in reset");
    }
    if (top->o_valid) {
      Sample got;
      got.clock = out_clock;
      got.lane = top->o_lane;
      got.first = top->o_first;
      got.i = int(sign_extend(top->o_i, 16));
      got.q = int(sign_extend(top->o_q, 16));
      if (out_index < expected.size()) {
        const Sample &want = expected[out_index];
        check(got.clock == want.clock && got.lane == want.lane && got.first == want.first &&
                  got.i == want.i && got.q == want.q,
              "output %zu: got clock %llu lane %d first %d (%d, %d), expected clock %llu lane %d "
              "first %d (%d, %d)",
              out_index, (unsigned long long)got.clock, got.lane, got.first, got.i, got.q,
              (unsigned long long)want.clock, want.lane, want.first, want.i, want.q);
        got.chip = want.chip;
        if (got.lane == 0 && chip_outputs_first[size_t(want.chip)] < 0) {
          chip_outputs_first[size_t(want.chip)] = int(out_index);
        }
      } else {
        check(false, "unexpected output %zu", out_index);
      }
      if (got.first) first_outputs++;
      seen.push_back(got);
      out_index++;
    } else {
      check(!top->o_first, "o_first without o_valid");
    }
    if (top->o_valid && top->o_first && top->o_lane == 0) {
      uint32_t shot = uint32_t(get_bits(top->o_ctx, SHOT_NUMBER_LSB, 32));
      uint32_t freq = uint32_t(get_bits(top->o_ctx, HELD_FREQ_LSB, 24));
      // the record must be the one launched before the chip 0 now leaving
      uint32_t want_shot = 0;
      uint32_t want_freq = 0;
      size_t want_launch = plan.launches.size();
      for (size_t index = 0; index < plan.launches.size(); index++) {
        const Launch &launch = plan.launches[index];
        if (launch.clock < plan.chips[size_t(seen.back().chip)].clock) {
          want_shot = launch.shot;
          want_freq = launch.freq;
          want_launch = index;
        }
      }
      check(shot == want_shot && freq == want_freq,
            "o_ctx with chip 0: shot %u freq %06x, expected shot %u freq %06x", shot, freq,
            want_shot, want_freq);
      check(want_launch < plan.launches.size() && record_words(top->o_ctx) == records[want_launch],
            "o_ctx of shot %u differs from its record outside the shot number and frequency", shot);
      ctx_checks++;
    }
  }

  check(out_index == expected.size(), "got %zu outputs, expected %zu", out_index, expected.size());

  // fixed delay from the page table, on chips with a regular stream around them
  uint64_t delay_checks = 0;
  int span = (DELAY_SAMPLES + LANES - 1) / LANES + 2;
  for (size_t chip = 0; chip + size_t(span) < plan.chips.size(); chip++) {
    bool regular = true;
    for (int ahead = 0; ahead < span; ahead++) {
      if (plan.chips[chip + size_t(ahead) + 1].clock - plan.chips[chip + size_t(ahead)].clock != CHIP_CLOCKS) {
        regular = false;
      }
    }
    if (!regular || chip_outputs_first[chip] < 0) continue;
    if (reset_at != UINT64_MAX && plan.chips[chip].clock + 300 > reset_at &&
        plan.chips[chip].clock < reset_end + 300) {
      continue;
    }
    size_t index = size_t(chip_outputs_first[chip]);
    for (int lane = 0; lane < LANES; lane++) {
      const Sample &sample = seen[index + size_t(lane)];
      check(sample.lane == lane && sample.clock == plan.chips[chip].clock + CHIP_TO_OUTPUT + uint64_t(STEP * lane),
            "chip %zu lane %d left at clock %llu, %llu after its input", chip, lane,
            (unsigned long long)sample.clock, (unsigned long long)(sample.clock - plan.chips[chip].clock));
    }
    delay_checks++;
  }

  // odd symmetry on chips with negated lane pairs
  uint64_t symmetry_checks = 0;
  for (size_t index = 0; index + 1 < seen.size(); index++) {
    const Sample &even = seen[index];
    const Sample &odd = seen[index + 1];
    if (even.lane % 2 != 0 || odd.lane != even.lane + 1 || odd.chip != even.chip) continue;
    const Chip &chip = plan.chips[size_t(even.chip)];
    if (chip.i[even.lane] != -chip.i[odd.lane] || chip.q[even.lane] != -chip.q[odd.lane]) continue;
    check(odd.i == -even.i && odd.q == -even.q, "chip %d lanes %d/%d: (%d, %d) and (%d, %d) not negated",
          even.chip, even.lane, odd.lane, even.i, even.q, odd.i, odd.q);
    symmetry_checks++;
  }

  // nco cleared: chip 0 is rotated by its correction angle alone, rounded to
  // the rotator's 2^-18 turn, and otherwise only sees the gain. Away from a
  // zero rotation the angle error of the iterations adds to the 2 LSB bound:
  // the rounding of the atan table plus the residual angle after stage 15.
  double angle_error = std::atan(std::ldexp(1.0, -15)) / (2.0 * M_PI) * 262144.0;
  for (int stage = 0; stage < 16; stage++) {
    angle_error += std::fabs(double(atan_step(stage)) -
                             std::atan(std::ldexp(1.0, -stage)) / (2.0 * M_PI) * 262144.0);
  }
  angle_error *= 2.0 * M_PI / 262144.0;
  uint64_t clear_checks = 0;
  uint64_t clear_failures = 0;
  double gain_error = 0.0;
  for (const Sample &sample : seen) {
    if (!sample.first) continue;
    const Chip &chip = plan.chips[size_t(sample.chip)];
    uint32_t steps = ((32 + chip.angle) >> 6) & 0x3FFFF;
    double turn = 2.0 * M_PI * double(steps) / 262144.0;
    double in_i = chip.i[sample.lane];
    double in_q = chip.q[sample.lane];
    double want_i = (in_i * std::cos(turn) - in_q * std::sin(turn)) * 1.0002782;
    double want_q = (in_i * std::sin(turn) + in_q * std::cos(turn)) * 1.0002782;
    double error = std::max(std::fabs(sample.i - std::max(-32767.0, std::min(32767.0, want_i))),
                            std::fabs(sample.q - std::max(-32767.0, std::min(32767.0, want_q))));
    double bound = 2.0 + ((steps == 0) ? 0.0 : std::hypot(in_i, in_q) * angle_error);
    if (error > bound) clear_failures++;
    gain_error = std::max(gain_error, error);
    clear_checks++;
  }
  check(clear_failures == 0, "%llu chip-0 samples not rotated by their correction angle, largest error %.2f",
        (unsigned long long)clear_failures, gain_error);

  check(first_outputs == firsts_expected && firsts_expected + 2 * LANES >= uint64_t(LANES) * plan.launches.size(),
        "%llu first samples, %llu expected, %zu shots", (unsigned long long)first_outputs,
        (unsigned long long)firsts_expected, plan.launches.size());
  check(delay_checks > 100 && symmetry_checks > 50 && clear_checks > 0 && ctx_checks == records_expected,
        "too few checks: delay %llu symmetry %llu clear %llu ctx %llu", (unsigned long long)delay_checks,
        (unsigned long long)symmetry_checks, (unsigned long long)clear_checks, (unsigned long long)ctx_checks);

  note("outputs compared %zu, chip delays checked %llu (%d clocks), negated pairs %llu, chip-0 samples %llu "
       "(largest error against gain 1.000278: %.2f), records %llu",
       out_index, (unsigned long long)delay_checks, CHIP_TO_OUTPUT, (unsigned long long)symmetry_checks,
       (unsigned long long)clear_checks, gain_error, (unsigned long long)ctx_checks);
  note("chip N-1 to first bin at mth_pair: %d + %d = %d clocks, burst at most %d, margin %d",
       CHIP_TO_OUTPUT, GOLAY_LATENCY, CHIP_TO_OUTPUT + GOLAY_LATENCY, BURST_LATENCY,
       CHIP_TO_OUTPUT + GOLAY_LATENCY - BURST_LATENCY);
  check(CHIP_TO_OUTPUT + GOLAY_LATENCY == FIRST_BIN_CLOCKS, "latency sum differs from the page");

  return end_case(*top);
}
