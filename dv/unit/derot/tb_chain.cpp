#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_derot_golay.h"
#include "chip_stream.h"
#include "golay.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

#ifndef TB_LANES
#define TB_LANES 4
#endif

namespace {

constexpr int LANES = TB_LANES;
constexpr int CHIP_CLOCKS = 8;
constexpr int FIRST_BIN_CLOCKS = 104;
constexpr uint64_t ANGLE_LATENCY = 32;

constexpr uint64_t WATCHDOG_CYCLES = 1'000'000;

struct Shot {
  int log2 = 6;
  uint32_t freq = 0;
  uint64_t launch = 0;
  uint64_t chip0 = 0;
  int chips = 0;
  int bin[LANES] = {};
};

}  // namespace

// derot and golay in series: the first bin of a shot leaves a fixed number
// of clocks after chip N-1, and a reflector on a carrier offset comes out as
// a real correlation peak at its bin
int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vtb_derot_golay>(context.get());

  std::mt19937_64 rng(plusarg_number(argc, argv, "seed", 1));
  if (!shot_port_fits(top->i_shot)) return 1;

  // shots of every code length, each on its own carrier offset
  std::vector<Shot> shots;
  uint64_t clock = 40;
  for (int log2 = 6; log2 <= 9; log2++) {
    Shot shot;
    shot.log2 = log2;
    shot.freq = uint32_t(rng()) & 0xFFFFFF;
    shot.launch = clock;
    shot.chip0 = clock + 3 + 2 * CHIP_CLOCKS;
    shot.chips = 2 * (1 << log2) + 80;
    for (int lane = 0; lane < LANES; lane++) shot.bin[lane] = 5 + int(rng() % 60);
    shots.push_back(shot);
    clock = shot.chip0 + uint64_t(shot.chips + 4) * CHIP_CLOCKS;
  }
  uint64_t end = clock + 400;
  constexpr int AMPLITUDE = 12000;

  top->i_launch = 0;
  reset_stream(*top);

  size_t shot_index = 0;
  int current = -1;
  std::vector<int> code_a;
  std::vector<int> code_b;
  // per shot and lane: corr_A from lag 0 on
  std::vector<std::vector<std::vector<std::pair<int64_t, int64_t>>>> corr(shots.size());
  // correction angle of each chip, all 0, as (clock, first)
  std::deque<std::pair<uint64_t, bool>> angles;
  int output_shot = -1;
  uint64_t latency_checks = 0;
  uint64_t ctx_checks = 0;
  // every field of a record, as driven, including those the units do not use
  std::vector<std::vector<uint32_t>> records(shots.size());

  for (uint64_t cycle = 0; cycle < end; cycle++) {
    top->i_launch = 0;
    top->i_valid = 0;
    top->i_first = 0;
    top->i_angle_valid = 0;
    top->i_angle_first = 0;
    top->i_angle = 0;
    if (!angles.empty() && angles.front().first == cycle) {
      top->i_angle_valid = 1;
      top->i_angle_first = angles.front().second;
      angles.pop_front();
    }
    if (shot_index < shots.size() && shots[shot_index].launch == cycle) {
      const Shot &shot = shots[shot_index];
      top->i_launch = 1;
      for (size_t word = 0; word < sizeof(top->i_shot) / 4; word++) top->i_shot[word] = uint32_t(rng());
      put_bits(top->i_shot, SHOT_NUMBER_LSB, 32, 700 + shot_index);
      put_bits(top->i_shot, HELD_FREQ_LSB, 24, shot.freq);
      put_bits(top->i_shot, CODE_LOG2_LSB, 4, uint64_t(shot.log2));
      records[shot_index] = record_words(top->i_shot);
      current = int(shot_index);
      golay_pair(shot.log2, code_a, code_b);
      shot_index++;
    }

    // chips every 8 clocks, phase-aligned to chip 0 of the current shot
    if (current >= 0 && cycle >= shots[size_t(current)].chip0 &&
        (cycle - shots[size_t(current)].chip0) % CHIP_CLOCKS == 0) {
      const Shot &shot = shots[size_t(current)];
      int chip = int((cycle - shot.chip0) / CHIP_CLOCKS);
      top->i_valid = 1;
      top->i_first = (chip == 0);
      angles.push_back({cycle + ANGLE_LATENCY, chip == 0});
      double turns = std::fmod(double(chip) * double(shot.freq) / 16777216.0, 1.0);
      double angle = 2.0 * M_PI * turns;
      for (int lane = 0; lane < LANES; lane++) {
        int position = chip - shot.bin[lane];
        double value = (position >= 0 && position < (1 << shot.log2)) ? AMPLITUDE * code_a[size_t(position)] : 0.0;
        set_lane(top->i_i, lane, int(std::lround(value * std::cos(angle))));
        set_lane(top->i_q, lane, int(std::lround(value * std::sin(angle))));
      }
    }

    if (!stream_clock(*context, *top, cycle, WATCHDOG_CYCLES)) return 1;

    if (top->o_valid && top->o_first && top->o_lane == 0) {
      output_shot++;
      const Shot &shot = shots[size_t(output_shot)];
      uint64_t last_chip = shot.chip0 + uint64_t((1 << shot.log2) - 1) * CHIP_CLOCKS;
      uint64_t seen = cycle + 1;
      check(seen == last_chip + FIRST_BIN_CLOCKS, "shot %d: lag 0 of lane 0 %llu clocks after chip N-1, expected %d",
            output_shot, (unsigned long long)(seen - last_chip), FIRST_BIN_CLOCKS);
      note("N %d: lag 0 of lane 0 leaves %llu clocks after chip N-1 enters", 1 << shot.log2,
           (unsigned long long)(seen - last_chip));
      latency_checks++;
      uint32_t shot_number = uint32_t(get_bits(top->o_ctx, SHOT_NUMBER_LSB, 32));
      check(shot_number == uint32_t(700 + output_shot), "o_ctx shot %u, expected %d", shot_number,
            700 + output_shot);
      check(record_words(top->o_ctx) == records[size_t(output_shot)], "o_ctx of shot %d differs from its record",
            output_shot);
      ctx_checks++;
      corr[size_t(output_shot)].assign(LANES, {});
    }
    if (top->o_valid && output_shot >= 0) {
      auto &lanes = corr[size_t(output_shot)];
      if (!lanes.empty()) {
        lanes[top->o_lane].push_back({corr_value(top->o_a_i), corr_value(top->o_a_q)});
      }
    }
  }

  // peak at the reflector's bin, real after derotation
  double worst_phase = 0.0;
  double worst_gain = 0.0;
  for (size_t index = 0; index < shots.size(); index++) {
    const Shot &shot = shots[index];
    int length = 1 << shot.log2;
    for (int lane = 0; lane < LANES; lane++) {
      const auto &values = corr[index].empty() ? std::vector<std::pair<int64_t, int64_t>>() : corr[index][size_t(lane)];
      if (values.size() <= size_t(shot.bin[lane])) {
        check(false, "shot %zu lane %d: %zu lags", index, lane, values.size());
        continue;
      }
      size_t peak = 0;
      double peak_mag = 0.0;
      for (size_t lag = 0; lag < values.size(); lag++) {
        double mag = std::hypot(double(values[lag].first), double(values[lag].second));
        if (mag > peak_mag) {
          peak_mag = mag;
          peak = lag;
        }
      }
      const auto &at_bin = values[size_t(shot.bin[lane])];
      double phase = std::atan2(double(at_bin.second), double(at_bin.first));
      double gain = std::hypot(double(at_bin.first), double(at_bin.second)) / (double(length) * AMPLITUDE);
      worst_phase = std::max(worst_phase, std::fabs(phase));
      worst_gain = std::max(worst_gain, std::fabs(gain - 1.0));
      check(peak == size_t(shot.bin[lane]), "shot %zu lane %d: peak at lag %zu, reflector at %d", index, lane,
            peak, shot.bin[lane]);
      check(std::fabs(phase) < 2e-3, "shot %zu lane %d: peak phase %.5f rad", index, lane, phase);
      check(std::fabs(gain - 1.0) < 1e-3, "shot %zu lane %d: peak gain %.6f", index, lane, gain);
    }
  }
  check(latency_checks == shots.size() && ctx_checks == shots.size(), "%llu lag-0 outputs for %zu shots",
        (unsigned long long)latency_checks, shots.size());
  note("lanes %d, %zu shots: peaks at their bins, largest phase %.2e rad, largest gain error %.2e", LANES,
       shots.size(), worst_phase, worst_gain);

  return end_case(*top);
}
