#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vmth_golay.h"
#include "chip_stream.h"
#include "golay.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

#ifndef TB_LANES
#define TB_LANES 4
#endif
#ifndef TB_MAX_CODE_LOG2
#define TB_MAX_CODE_LOG2 9
#endif

namespace {

constexpr int LANES = TB_LANES;
constexpr int STEP = (LANES == 4) ? 2 : 1;
constexpr int MAX_LOG2 = TB_MAX_CODE_LOG2;
constexpr int CHIP_CLOCKS = 8;

constexpr uint64_t WATCHDOG_CYCLES = 3'000'000;

// latency rule of the unit page
int page_latency() {
  int clocks = 0;
  for (int stage = 0; stage < MAX_LOG2; stage++) {
    int bits = LANES * (1 << stage) * 2 * (16 + stage);
    clocks += (bits > 4096) ? 3 : 1;
  }
  return clocks;
}

enum class Fill { kRandom, kImpulse, kCodeA, kCodeB };

struct Shot {
  int log2 = 6;
  Fill fill = Fill::kRandom;
  int chips = 0;
  int offset = 0;
  int scale = 1;
  bool glitch = false;
};

struct Input {
  uint64_t clock = 0;
  int lane = 0;
  bool first = false;
  int i = 0;
  int q = 0;
  int shot = -1;
  int chip = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vmth_golay>(context.get());

  std::mt19937_64 rng(plusarg_number(argc, argv, "seed", 1));
  std::uniform_int_distribution<int> any16(-32768, 32767);
  if (!shot_port_fits(top->i_ctx)) return 1;
  const int latency = page_latency();

  // shots: every code length, then changes between shots, an A and B
  // pair of reflector shots per length, impulses and random data
  std::vector<Shot> shots;
  for (int log2 = 6; log2 <= MAX_LOG2; log2++) {
    int offset = 1 + int(rng() % 40);
    int scale = any16(rng) | 1;
    if (scale == -32767 || scale < -32000) scale = -32001;
    shots.push_back({log2, Fill::kRandom, 0, 0, 1, false});
    shots.push_back({log2, Fill::kCodeA, 0, offset, scale, false});
    shots.push_back({log2, Fill::kCodeB, 0, offset, scale, false});
    shots.push_back({log2, Fill::kImpulse, 0, 0, 1, true});
  }
  for (int extra = 0; extra < 16; extra++) {
    int log2 = 6 + int(rng() % (MAX_LOG2 - 5));
    shots.push_back({log2, (extra % 2) ? Fill::kImpulse : Fill::kRandom, 0, 0, 1, (extra % 3) == 0});
  }
  for (Shot &shot : shots) {
    bool reflector = (shot.fill == Fill::kCodeA || shot.fill == Fill::kCodeB);
    shot.chips = (reflector ? 2 : 1) * (1 << shot.log2) + 48 + int(rng() % 40);
  }

  // slot stream as mth_derot gives it; a glitch drops the last lanes of the
  // chip before chip 0, as a realignment of the chip clock can
  std::vector<Input> inputs;
  std::vector<std::vector<std::vector<int>>> lane_i(shots.size());
  std::vector<std::vector<std::vector<int>>> lane_q(shots.size());
  uint64_t clock = 30;
  for (int lead = 0; lead < 6; lead++) {
    for (int lane = 0; lane < LANES; lane++) {
      inputs.push_back({clock + uint64_t(STEP * lane), lane, false, any16(rng), any16(rng), -1, 0});
    }
    clock += CHIP_CLOCKS;
  }
  uint64_t glitches = 0;
  for (size_t index = 0; index < shots.size(); index++) {
    const Shot &shot = shots[index];
    std::vector<int> code_a;
    std::vector<int> code_b;
    golay_pair(shot.log2, code_a, code_b);
    int length = 1 << shot.log2;
    if (shot.glitch) {
      int kept = 1 + int(rng() % (LANES - 1));
      for (int lane = 0; lane < kept; lane++) {
        inputs.push_back({clock + uint64_t(STEP * lane), lane, false, any16(rng), any16(rng),
                          int(index) - 1, -1});
      }
      clock += uint64_t(STEP * kept);
      glitches++;
    }
    lane_i[index].assign(LANES, std::vector<int>(size_t(shot.chips), 0));
    lane_q[index].assign(LANES, std::vector<int>(size_t(shot.chips), 0));
    std::vector<int> impulse_chip(LANES);
    for (int lane = 0; lane < LANES; lane++) impulse_chip[lane] = int(rng() % uint64_t(shot.chips));
    for (int chip = 0; chip < shot.chips; chip++) {
      for (int lane = 0; lane < LANES; lane++) {
        int value_i = 0;
        int value_q = 0;
        switch (shot.fill) {
          case Fill::kRandom:
            value_i = any16(rng);
            value_q = any16(rng);
            break;
          case Fill::kImpulse:
            if (chip == impulse_chip[lane]) {
              value_i = any16(rng);
              value_q = any16(rng);
            }
            break;
          case Fill::kCodeA:
          case Fill::kCodeB: {
            int position = chip - shot.offset - lane;
            if (position >= 0 && position < length) {
              int sign = (shot.fill == Fill::kCodeA) ? code_a[size_t(position)] : code_b[size_t(position)];
              value_i = sign * shot.scale;
              value_q = -sign * (shot.scale / 3);
            }
            break;
          }
        }
        lane_i[index][size_t(lane)][size_t(chip)] = value_i;
        lane_q[index][size_t(lane)][size_t(chip)] = value_q;
        inputs.push_back({clock + uint64_t(STEP * lane), lane, chip == 0, value_i, value_q, int(index), chip});
      }
      clock += CHIP_CLOCKS;
    }
  }
  uint64_t end = clock + uint64_t(latency) + 50;

  // optional reset in mid-traffic, at chip 20 of the first shot
  constexpr uint64_t RESET_CLOCKS = 4;
  uint64_t reset_at = UINT64_MAX;
  uint64_t reset_end = UINT64_MAX;
  std::vector<uint64_t> shot_start(shots.size(), 0);
  for (const Input &input : inputs) {
    if (input.first && input.lane == 0) shot_start[size_t(input.shot)] = input.clock;
  }
  if (plusarg_flag(argc, argv, "reset")) {
    for (const Input &input : inputs) {
      if (input.shot == 0 && input.chip == 20 && input.lane == 0) reset_at = input.clock;
    }
    reset_end = reset_at + RESET_CLOCKS;
  }
  auto after_reset = [&](int shot) { return reset_at == UINT64_MAX || shot_start[size_t(shot)] >= reset_end; };
  auto lost = [&](const Input &input) {
    return input.clock + uint64_t(latency) > reset_at && input.clock < reset_end;
  };

  // expected correlations, direct sums over the shot's chips
  struct Expect {
    bool defined = false;
    bool first = false;
    int64_t a_i = 0, a_q = 0, b_i = 0, b_q = 0;
  };
  std::vector<Expect> expected(inputs.size());
  uint64_t defined_count = 0;
  uint64_t late_lags = 0;
  for (size_t index = 0; index < inputs.size(); index++) {
    const Input &input = inputs[index];
    if (input.shot < 0 || input.chip < 0 || lost(input)) continue;
    if (input.clock >= reset_end && !after_reset(input.shot)) continue;
    const Shot &shot = shots[size_t(input.shot)];
    int length = 1 << shot.log2;
    int lag = input.chip - (length - 1);
    std::vector<int> xi = lane_i[size_t(input.shot)][size_t(input.lane)];
    std::vector<int> xq = lane_q[size_t(input.shot)][size_t(input.lane)];
    if (lag < 0) {
      // late lags of the previous shot, defined when the code length stays
      // and the stream ran on without a gap
      if (input.shot == 0 || shot.glitch || shots[size_t(input.shot) - 1].log2 != shot.log2) continue;
      if (input.clock >= reset_end && !after_reset(input.shot - 1)) continue;
      const Shot &previous = shots[size_t(input.shot) - 1];
      std::vector<int> joined_i = lane_i[size_t(input.shot) - 1][size_t(input.lane)];
      std::vector<int> joined_q = lane_q[size_t(input.shot) - 1][size_t(input.lane)];
      joined_i.insert(joined_i.end(), xi.begin(), xi.end());
      joined_q.insert(joined_q.end(), xq.begin(), xq.end());
      xi.swap(joined_i);
      xq.swap(joined_q);
      lag += previous.chips;
      late_lags++;
    }
    std::vector<int> code_a;
    std::vector<int> code_b;
    golay_pair(shot.log2, code_a, code_b);
    Expect &want = expected[index];
    want.defined = true;
    want.first = (input.chip == length - 1);
    for (int chip = 0; chip < length; chip++) {
      size_t position = size_t(lag + chip);
      want.a_i += int64_t(code_a[size_t(chip)]) * xi[position];
      want.a_q += int64_t(code_a[size_t(chip)]) * xq[position];
      want.b_i += int64_t(code_b[size_t(chip)]) * xi[position];
      want.b_q += int64_t(code_b[size_t(chip)]) * xq[position];
    }
    defined_count++;
  }

  reset_stream(*top);

  // inputs whose outputs must appear, in order
  std::vector<size_t> out_list;
  uint64_t firsts_expected = 0;
  for (size_t index = 0; index < inputs.size(); index++) {
    if (lost(inputs[index])) continue;
    out_list.push_back(index);
    if (expected[index].first) firsts_expected++;
  }

  size_t next_input = 0;
  size_t next_output = 0;
  uint64_t compared = 0;
  uint64_t first_seen = 0;
  uint64_t ctx_checks = 0;
  // every field of a record, as driven, including those the unit does not use
  std::vector<std::vector<uint32_t>> records(shots.size());
  int current_shot = -1;
  // per shot and lane: corr_A of an A reflector shot and corr_B of its B
  std::vector<std::vector<std::vector<int64_t>>> reflector_a(shots.size());
  std::vector<std::vector<std::vector<int64_t>>> reflector_b(shots.size());

  for (uint64_t cycle = 0; cycle < end; cycle++) {
    top->i_rst_n = (cycle >= reset_at && cycle < reset_end) ? 0 : 1;
    top->i_valid = 0;
    top->i_first = 0;
    top->i_lane = uint8_t(rng() % 16);
    top->i_i = uint16_t(rng());
    top->i_q = uint16_t(rng());
    if (next_input < inputs.size() && inputs[next_input].clock == cycle) {
      const Input &input = inputs[next_input];
      top->i_valid = 1;
      top->i_first = input.first;
      top->i_lane = uint8_t(input.lane);
      top->i_i = uint16_t(input.i);
      top->i_q = uint16_t(input.q);
      if (input.first && input.lane == 0) {
        current_shot = input.shot;
        for (size_t word = 0; word < sizeof(top->i_ctx) / 4; word++) top->i_ctx[word] = uint32_t(rng());
        put_bits(top->i_ctx, SHOT_NUMBER_LSB, 32, uint64_t(500 + current_shot));
        put_bits(top->i_ctx, CODE_LOG2_LSB, 4, uint64_t(shots[size_t(current_shot)].log2));
        records[size_t(current_shot)] = record_words(top->i_ctx);
      }
      next_input++;
    }

    if (!stream_clock(*context, *top, cycle, WATCHDOG_CYCLES)) return 1;

    // outputs of this edge are seen in clock cycle + 1
    if (cycle + 1 > reset_at && cycle + 1 <= reset_end) check(!top->o_valid, "output valid in reset");
    if (top->o_valid) {
      if (next_output >= out_list.size()) {
        check(false, "output beyond the inputs");
        continue;
      }
      const Input &input = inputs[out_list[next_output]];
      const Expect &want = expected[out_list[next_output]];
      check(cycle + 1 == input.clock + uint64_t(latency), "output %zu at clock %llu, input at %llu, latency %d",
            next_output, (unsigned long long)(cycle + 1), (unsigned long long)input.clock, latency);
      check(top->o_lane == input.lane, "output %zu lane %d, expected %d", next_output, top->o_lane, input.lane);
      check(bool(top->o_first) == want.first, "output %zu first %d, expected %d (shot %d chip %d lane %d)",
            next_output, top->o_first, want.first, input.shot, input.chip, input.lane);
      int64_t a_i = corr_value(top->o_a_i);
      int64_t a_q = corr_value(top->o_a_q);
      int64_t b_i = corr_value(top->o_b_i);
      int64_t b_q = corr_value(top->o_b_q);
      if (want.defined) {
        check(a_i == want.a_i && a_q == want.a_q && b_i == want.b_i && b_q == want.b_q,
              "shot %d log2 %d chip %d lane %d: A (%lld, %lld) B (%lld, %lld), expected A (%lld, %lld) "
              "B (%lld, %lld)",
              input.shot, shots[size_t(input.shot)].log2, input.chip, input.lane, (long long)a_i,
              (long long)a_q, (long long)b_i, (long long)b_q, (long long)want.a_i, (long long)want.a_q,
              (long long)want.b_i, (long long)want.b_q);
        compared++;
        const Shot &shot = shots[size_t(input.shot)];
        if ((shot.fill == Fill::kCodeA || shot.fill == Fill::kCodeB) && input.chip >= (1 << shot.log2) - 1) {
          auto &store = (shot.fill == Fill::kCodeA) ? reflector_a : reflector_b;
          if (store[size_t(input.shot)].empty()) store[size_t(input.shot)].resize(LANES);
          store[size_t(input.shot)][size_t(input.lane)].push_back(shot.fill == Fill::kCodeA ? a_i : b_i);
        }
      }
      if (top->o_first) {
        first_seen++;
        if (top->o_lane == 0) {
          uint32_t shot_number = uint32_t(get_bits(top->o_ctx, SHOT_NUMBER_LSB, 32));
          check(shot_number == uint32_t(500 + input.shot), "o_ctx shot %u at lag 0 of shot %d", shot_number,
                input.shot);
          check(record_words(top->o_ctx) == records[size_t(input.shot)],
                "o_ctx at lag 0 of shot %d differs from its record", input.shot);
          ctx_checks++;
        }
      }
      next_output++;
    } else {
      check(!top->o_first, "o_first without o_valid");
    }
  }
  check(next_output == out_list.size(), "%zu outputs, expected %zu", next_output, out_list.size());

  // a and b reflector shots: the sum is one peak of 2N at the reflector's lag
  uint64_t pair_checks = 0;
  for (size_t index = 0; index + 1 < shots.size(); index++) {
    if (shots[index].fill != Fill::kCodeA || shots[index + 1].fill != Fill::kCodeB) continue;
    const Shot &shot = shots[index];
    int length = 1 << shot.log2;
    int64_t largest_side = 0;
    int64_t peak = 0;
    for (int lane = 0; lane < LANES; lane++) {
      const auto &corr_a = reflector_a[index][size_t(lane)];
      const auto &corr_b = reflector_b[index + 1][size_t(lane)];
      size_t lags = std::min(corr_a.size(), corr_b.size());
      int bin = shot.offset + lane;
      check(lags > size_t(bin + length), "shot %zu lane %d: only %zu lags", index, lane, lags);
      for (size_t lag = 0; lag < lags; lag++) {
        int64_t sum = corr_a[lag] + corr_b[lag];
        if (int(lag) == bin) {
          peak = sum;
          check(sum == int64_t(2 * length) * shot.scale, "N %d lane %d: peak %lld at lag %d, expected %lld",
                length, lane, (long long)sum, bin, (long long)(int64_t(2 * length) * shot.scale));
        } else {
          largest_side = std::max<int64_t>(largest_side, std::llabs(sum));
          check(sum == 0, "N %d lane %d: A+B %lld at lag %zu, reflector at %d", length, lane, (long long)sum,
                lag, bin);
        }
      }
    }
    note("N %d: A+B peak %lld (2N x %d), largest sidelobe %lld", length, (long long)peak, shot.scale,
         (long long)largest_side);
    pair_checks++;
  }

  check(compared > 1000 && pair_checks == size_t(MAX_LOG2 - 5) && ctx_checks * LANES == firsts_expected &&
            first_seen == firsts_expected && firsts_expected + LANES >= uint64_t(LANES) * shots.size(),
        "too few checks: compared %llu, pairs %llu, records %llu, first samples %llu",
        (unsigned long long)compared, (unsigned long long)pair_checks, (unsigned long long)ctx_checks,
        (unsigned long long)first_seen);
  if (reset_at != UINT64_MAX) {
    note("reset at clock %llu for %llu clocks, %zu inputs lost", (unsigned long long)reset_at,
         (unsigned long long)RESET_CLOCKS, inputs.size() - out_list.size());
  }
  note("lanes %d, max code log2 %d, latency %d clocks, %zu shots, %zu inputs, %llu outputs compared "
       "(%llu defined, %llu of them late lags of the previous shot), %llu glitches before chip 0, %llu lag-0 records",
       LANES, MAX_LOG2, latency, shots.size(), inputs.size(), (unsigned long long)compared,
       (unsigned long long)defined_count, (unsigned long long)late_lags, (unsigned long long)glitches, (unsigned long long)ctx_checks);

  return end_case(*top);
}
