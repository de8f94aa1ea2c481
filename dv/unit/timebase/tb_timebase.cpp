#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmth_timebase.h"
#include "../../common/bits.h"
#include "../../common/golay.h"
#include "../../common/shot_fields.h"
#include "../../common/sim_check.h"
#include "../../common/unit_case.h"
#include "verilated.h"

namespace {

constexpr uint32_t CLOCKS_PER_SECOND = 20000;
constexpr int REF_CLOCKS = 48;
constexpr uint64_t WATCHDOG = 2000000;
constexpr int EV_REF_FAULT = 1;
constexpr int EV_LOST_LOCK = 2;
constexpr int EV_LAUNCH_SKIP = 3;

// packed struct widths
const int CFG_BITS = total_width(CFG_FIELDS);
const int SHOT_BITS = total_width(SHOT_FIELDS) + CFG_BITS;

struct Cfg {
  std::vector<uint64_t> field;  // in CFG_FIELDS order
  Cfg() : field(CFG_FIELDS.size(), 0) {}
  uint64_t &at(const char *name) {
    for (size_t index = 0; index < CFG_FIELDS.size(); index++) {
      if (!std::strcmp(CFG_FIELDS[index].name, name)) return field[index];
    }
    std::abort();
  }
  uint64_t at(const char *name) const { return const_cast<Cfg *>(this)->at(name); }
  bool operator==(const Cfg &other) const { return field == other.field; }
  // lsb of the struct within a larger word array
  template <class Words>
  void pack(Words &words, int base) const {
    int lsb = base + CFG_BITS;
    for (size_t index = 0; index < CFG_FIELDS.size(); index++) {
      lsb -= CFG_FIELDS[index].width;
      put_bits(words, lsb, CFG_FIELDS[index].width, field[index]);
    }
  }
  template <class Words>
  static Cfg unpack(const Words &words, int base) {
    Cfg cfg;
    int lsb = base + CFG_BITS;
    for (size_t index = 0; index < CFG_FIELDS.size(); index++) {
      lsb -= CFG_FIELDS[index].width;
      cfg.field[index] = get_bits(words, lsb, CFG_FIELDS[index].width);
    }
    return cfg;
  }
};

struct Inputs {
  bool rst_n = true;
  bool ref_tick = false;
  bool pps = false;
  bool enable = false;
  bool resync = false;
  uint32_t period = 0, offset = 0, launch_delay = 8;
  Cfg cfg;
  bool seconds_set = false;
  uint32_t seconds_value = 0;
  uint32_t track_delay = 0;
  uint32_t track_freq = 0;
  bool timing_locked = false;
  uint32_t freq_average = 0;
  bool laser_locked = false;
  uint32_t average_count = 0;
};

// the frequency average has taken 2^k updates, k of the bank, and k is not
// above the shift of the latest launch before this clock
bool settled(const Inputs &in, uint64_t launch_shift) {
  uint64_t shift = in.cfg.at("laser_average");
  return in.average_count >= (1u << shift) && shift <= launch_shift;
}

// LASER.BANDWIDTH differs from the latest launch's, or LASER.ENABLE is set
// after 0
bool laser_change(const Cfg &cfg, uint64_t bandwidth, uint64_t enable) {
  return cfg.at("laser_bandwidth") != bandwidth || (cfg.at("laser_enable") && !enable);
}

struct Record {
  bool first, after_a;
  uint32_t shot, pair;
  bool code_b;
  uint32_t seconds, ticks;
  uint32_t held_delay, held_freq;
  bool unlocked;
  bool laser_apply;
  uint32_t period_index;
  bool period_end;
  bool pps_failed, ref_failed;
  Cfg cfg;
};

struct PendingLaunch {
  uint64_t clock;
  uint64_t index;
  uint64_t span;
};

// the timebase as the interface specification and the unit page describe it
class Model {
 public:
  void reset() { *this = Model(); }

  // expected outputs of clock `now` from the inputs of that clock
  void step(uint64_t now, const Inputs &in, const Inputs &before) {
    events = 0;
    launch = false;
    boundary = false;
    settled_before = settled_out;
    settled_out = settled(in, launch_shift);

    // reference tick
    bool ref_edge = in.ref_tick && !ref_prev;
    if (ref_edge) {
      if (ref_armed && ref_count != REF_CLOCKS) fault_now(EV_REF_FAULT);
      else if (ref_armed) ref_fault_next = false;
      ref_armed = true;
      ref_count = 1;
    } else if (ref_armed) {
      if (ref_count == REF_CLOCKS + 1) {
        fault_now(EV_REF_FAULT);
        ref_armed = false;
      } else {
        ref_count++;
      }
    }
    ref_prev = in.ref_tick;

    // origin
    bool pps_edge = in.pps && !pps_prev;
    pps_prev = in.pps;
    bool origin = pps_edge && armed && in.enable;
    running_out = running || origin;

    // time of this clock
    bool load = load_armed || in.seconds_set;
    uint32_t wrapped = load ? in.seconds_value : seconds + 1;
    if (origin) {
      time_ticks = 0;
      time_seconds = wrapped;
    } else {
      time_ticks = ticks;
      time_seconds = seconds;
    }

    // pps check
    if (origin) {
      seen = true;
      failed = false;
      lost_next = false;
    } else {
      if (ticks == CLOCKS_PER_SECOND / 2) {
        seen = false;
        failed = false;
      }
      if (running) {
        if (pps_edge) {
          if (ticks == 0 && !failed) {
            lost_next = false;
          } else if (!failed) {
            failed = true;
            lost_next = true;
            event_next |= 1u << EV_LOST_LOCK;
          }
        } else if (!seen && !failed && ticks == CLOCKS_PER_SECOND / 2 - 1) {
          failed = true;
          lost_next = true;
          event_next |= 1u << EV_LOST_LOCK;
        }
      }
      if (pps_edge) seen = true;
    }

    // next time
    if (origin) {
      ticks = 1;
      seconds = time_seconds;
      load_armed = false;
    } else if (ticks == CLOCKS_PER_SECOND - 1) {
      ticks = 0;
      seconds = wrapped;
      load_armed = false;
    } else {
      ticks++;
      if (in.seconds_set) load_armed = true;
    }

    bool cancel = !in.enable || in.resync;

    // grid point of this clock
    bool point = false;
    uint64_t point_index = 0;
    if (origin) {
      grid_on = true;
      period = in.period;
      delay = in.launch_delay;
      next_point = now + in.offset;
      next_index = 0;
      launches.clear();
      origin_before_launch = true;
      periods.clear();
    }
    if (grid_on && now == next_point) {
      point = true;
      point_index = next_index;
      next_index++;
      next_point = now + (period == 0 ? (1ull << 32) : period);
      boundary = (point_index % 2) == 0;
      if (boundary) period_pending.push_back({now, point_index / 2});
      if (!cancel) decisions.push_back({now, point_index});
    }
    if (cancel && !origin) {
      grid_on = false;
      // points two clocks back are still in the decision pipeline
      while (!decisions.empty() && decisions.back().clock + 2 >= now) decisions.pop_back();
    }

    // the period of a pair is p mod M, M of the bank in the clock after its boundary
    while (!period_pending.empty() && period_pending.front().first + 1 == now) {
      uint64_t pair = period_pending.front().second;
      uint64_t pairs = in.cfg.at("decimate_pairs");
      period_pending.pop_front();
      if (pairs == 0) {
        check(false, "model: DECIMATE_PAIRS of 0 at the boundary of pair %llu", (unsigned long long)pair);
        pairs = 1;
      }
      periods[uint32_t(pair)] = {uint32_t(pair % pairs), pair % pairs == pairs - 1};
      periods_formed++;
    }

    // decisions fall two clocks after their point, with the bank of the clock after it
    for (auto &decision : decisions) {
      if (decision.clock + 1 == now) {
        decision.span = 8ull * (in.cfg.field[5] + (1ull << in.cfg.field[2]) + in.cfg.field[6]);
      }
    }
    if (!decisions.empty() && decisions.front().clock + 2 == now) {
      Decision decision = decisions.front();
      decisions.pop_front();
      // a launch of this clock has fired, one of a later clock is still pending
      bool busy = false;
      bool have_previous = have_fired;
      uint64_t previous = last_fired;
      uint64_t previous_span = last_fired_span;
      for (const PendingLaunch &pending : launches) {
        if (pending.clock > now) {
          busy = true;
        } else {
          have_previous = true;
          previous = pending.clock;
          previous_span = pending.span;
        }
      }
      // launch clocks are compared, so the delay of each origin counts, and
      // the span of the previous launch counts as well as the active one
      uint64_t launch_at = decision.clock + delay;
      bool close = have_previous && launch_at - previous < std::max(decision.span, previous_span);
      if (!cancel) {
        if (busy || close) {
          event_next |= 1u << EV_LAUNCH_SKIP;
        } else {
          launches.push_back({launch_at, decision.index, decision.span});
        }
      }
    }
    if (cancel) {
      while (!launches.empty() && launches.back().clock > now) launches.pop_back();
    }

    // failed checks from the pair boundary on: a check made in clock c shows
    // at the event outputs in clock c + 1
    bool pps_now = event_reg & (1u << EV_LOST_LOCK);
    bool ref_now = event_reg & (1u << EV_REF_FAULT);
    pps_failed = (boundary_before ? false : pps_failed) || pps_now;
    ref_failed = (boundary_before ? false : ref_failed) || ref_now;
    boundary_before = boundary;

    // launch of this clock
    if (!launches.empty() && launches.front().clock == now) {
      PendingLaunch fired = launches.front();
      launches.pop_front();
      launch = true;
      last_fired = now;
      last_fired_span = fired.span;
      have_fired = true;
      record.first = origin_before_launch;
      origin_before_launch = false;
      record.shot = shot_count++;
      record.pair = (uint32_t)(fired.index >> 1);
      record.code_b = fired.index & 1;
      record.seconds = time_seconds;
      record.ticks = time_ticks;
      record.cfg = before.cfg;
      record.pps_failed = pps_failed;
      record.ref_failed = ref_failed;
      record.period_index = 0;
      record.period_end = false;
      if (record.code_b) {
        auto found = periods.find(record.pair);
        check(found != periods.end(), "model: B of pair %u without its boundary", record.pair);
        if (found != periods.end()) {
          record.period_index = found->second.first;
          record.period_end = found->second.second;
        }
      }
      // a B keeps the values of its A only when the launch before it was that
      // A, in the same origin
      with_a = record.code_b && previous_a && previous_pair == record.pair && !record.first;
      record.after_a = with_a;
      changed = laser_change(before.cfg, launch_bandwidth, launch_enable);
      apply_own = before.cfg.at("laser_enable") && before.laser_locked && settled_before && !changed;
      if (!with_a) {
        record.laser_apply = !record.code_b && apply_own;
        record.held_delay = before.track_delay;
        record.held_freq = record.laser_apply ? before.freq_average : before.track_freq;
        record.unlocked = !before.timing_locked;
      }
      previous_a = !record.code_b;
      previous_pair = record.pair;
      launch_bandwidth = record.cfg.at("laser_bandwidth");
      launch_enable = record.cfg.at("laser_enable");
      launch_shift = record.cfg.at("laser_average");
      code_on = true;
      code_start = now;
      code_b = record.code_b;
      golay_pair((int)before.cfg.field[2], code_a_chips, code_b_chips);
    }
    if (code_on && now >= code_start + 8 * code_a_chips.size()) code_on = false;
    gate = code_on;
    // the code bit is high for a chip of -1
    code_bit = code_on && (code_b ? code_b_chips : code_a_chips)[(now - code_start) / 8] < 0;

    // registered status and events
    events = event_reg;
    event_reg = event_next;
    event_next = 0;
    lost_lock = lost_reg;
    lost_reg = lost_next;
    ref_fault = ref_fault_reg;
    ref_fault_reg = ref_fault_next;
    if (!in.enable) {
      armed = false;
    } else if (!before_enable || in.resync) {
      armed = true;
    } else if (origin) {
      armed = false;
    }
    running = in.enable && (running || origin);
    before_enable = in.enable;
  }

  // clock and grid index of the next launch already decided
  bool next_launch(uint64_t &clock, uint64_t &index) const {
    if (launches.empty()) return false;
    clock = launches.front().clock;
    index = launches.front().index;
    return true;
  }

  // outputs of the clock
  bool launch = false, boundary = false, running_out = false;
  bool pps_failed = false, ref_failed = false, boundary_before = false;
  bool gate = false, code_bit = false;
  bool lost_lock = false, ref_fault = false;
  bool settled_out = false, settled_before = false;
  // the A rule of this launch's own inputs, and its change of LASER
  bool apply_own = false, changed = false;
  // bank fields of the latest launch, 0 after reset
  uint64_t launch_bandwidth = 0, launch_enable = 0, launch_shift = 0;
  bool with_a = false;
  uint32_t events = 0;
  uint32_t time_ticks = 0, time_seconds = 0;
  Record record{};
  uint64_t shot_count = 0;
  uint64_t periods_formed = 0;

 private:
  struct Decision {
    uint64_t clock;
    uint64_t index;
    uint64_t span = 0;
  };

  void fault_now(int event) {
    event_next |= 1u << event;
    ref_fault_next = true;
  }

  bool ref_prev = true, ref_armed = false;
  int ref_count = 0;
  bool ref_fault_next = false, ref_fault_reg = false;
  bool pps_prev = true, armed = false, running = false, before_enable = false;
  uint32_t ticks = 0, seconds = 0;
  bool load_armed = false;
  bool seen = false, failed = false, lost_next = false, lost_reg = false;
  uint32_t event_next = 0, event_reg = 0;
  bool grid_on = false, origin_before_launch = false;
  uint64_t period = 0, delay = 0, next_point = 0, next_index = 0;
  std::deque<Decision> decisions;
  std::deque<PendingLaunch> launches;
  std::deque<std::pair<uint64_t, uint64_t>> period_pending;
  std::map<uint32_t, std::pair<uint32_t, bool>> periods;
  bool have_fired = false;
  uint64_t last_fired = 0;
  uint64_t last_fired_span = 0;
  bool code_on = false, code_b = false;
  uint64_t code_start = 0;
  std::vector<int> code_a_chips, code_b_chips;
  bool previous_a = false;
  uint32_t previous_pair = 0;
};

class Bench {
 public:
  // the context takes the arguments before the model exists, so that the
  // random reset values apply to it
  Bench(uint32_t seed, int argc, char **argv)
      : rng(seed), laser_rng(seed + 0x1a5e7u), average_rng(seed + 0x5e771eu) {
    context.reset(new VerilatedContext);
    context->commandArgs(argc, argv);
    top.reset(new Vmth_timebase(context.get()));
    in.cfg.at("code_log2") = 6;
    in.cfg.at("round_trip") = 64;
    in.cfg.at("guard") = 16;
    in.cfg.at("laser_average") = 6;
    in.cfg.at("decimate_pairs") = 1;
    in.cfg.at("decimate_bins") = 1;
  }

  ~Bench() { top->final(); }

  // one clock: inputs, compare, rising edge
  void clock() {
    check(cycle < WATCHDOG, "watchdog: %llu clocks", (unsigned long long)cycle);
    if (cycle >= WATCHDOG) finish(1);
    sim_errors().cycle = cycle;
    in.track_delay = rng() & 0xFFFF;
    in.track_freq = rng() & 0xFFFFFF;
    if ((rng() % 64) == 0) in.timing_locked = !in.timing_locked;
    in.freq_average = laser_rng() & 0xFFFFFF;
    if (laser_random) {
      if ((laser_rng() % laser_toggle) == 0) in.laser_locked = !in.laser_locked;
      // counts just below and at 2^k, so that settled changes as often as the lock
      if ((average_rng() % laser_toggle) == 0) {
        uint32_t limit = 1u << in.cfg.at("laser_average");
        in.average_count = (average_rng() % 8 == 0) ? (average_rng() & 0xFFFF)
                                                   : limit - 1 + (average_rng() & 1);
      }
    }
    apply();
    top->i_clk = 0;
    top->eval();
    compare();
    top->i_clk = 1;
    top->eval();
    cycle++;
    before = in;
    in.seconds_set = false;
    in.resync = false;
    if (context->gotFinish()) finish(1);
  }

  void run(uint64_t clocks) {
    for (uint64_t count = 0; count < clocks; count++) {
      pps_and_tick();
      clock();
    }
  }

  // sources: pps on its own second counter, reference tick every 48 clocks
  void pps_and_tick() {
    pps_phase++;
    if (pps_phase >= CLOCKS_PER_SECOND) pps_phase = 0;
    bool fire = (pps_phase == pps_at) && pps_on;
    if (pps_extra_at >= 0 && (int64_t)cycle == pps_extra_at) fire = true;
    if (pps_drop_at >= 0 && fire && (int64_t)cycle >= pps_drop_at) {
      fire = false;
      pps_drop_at = -1;
    }
    in.pps = fire || (pps_high_left > 0);
    if (fire) pps_high_left = 200;
    if (pps_high_left > 0) pps_high_left--;
    if (tick_on) {
      tick_phase++;
      if (tick_phase >= tick_period) {
        tick_phase = 0;
        tick_period = tick_next_period;
        tick_next_period = REF_CLOCKS;
      }
      in.ref_tick = tick_phase < REF_CLOCKS / 2;
    }
  }

  void reset(int clocks) {
    in.rst_n = false;
    for (int count = 0; count < clocks; count++) clock();
    in.rst_n = true;
    model.reset();
    modelled = true;
    gate_before = false;
    have_shot = false;
  }

  // one field of the record at the port, found by name
  uint64_t shot_field(const char *name) const {
    int lsb = CFG_BITS + total_width(SHOT_FIELDS);
    for (const Field &field : SHOT_FIELDS) {
      lsb -= field.width;
      if (!std::strcmp(field.name, name)) return get_bits(top->o_shot, lsb, field.width);
    }
    check(false, "no record field %s", name);
    return 0;
  }

  Record shot_record() const {
    Record got;
    got.first = shot_field("first");
    got.after_a = shot_field("after_a");
    got.pps_failed = shot_field("pps_failed");
    got.ref_failed = shot_field("ref_failed");
    got.shot = (uint32_t)shot_field("shot");
    got.pair = (uint32_t)shot_field("pair");
    got.code_b = shot_field("code_b");
    uint64_t time = shot_field("launch_time");
    got.seconds = (uint32_t)(time >> 32);
    got.ticks = (uint32_t)time;
    got.held_delay = (uint32_t)shot_field("held_delay");
    got.held_freq = (uint32_t)shot_field("held_freq");
    got.unlocked = shot_field("unlocked");
    got.laser_apply = shot_field("laser_apply");
    got.period_index = (uint32_t)shot_field("period_index");
    got.period_end = shot_field("period_end");
    got.cfg = Cfg::unpack(top->o_shot, 0);
    return got;
  }

  void finish(int code) {
    top->final();
    std::printf("%s: %llu clocks, %llu launches, %llu errors\n", code ? "FAIL" : "done",
                (unsigned long long)cycle, (unsigned long long)launches,
                (unsigned long long)sim_errors().count);
    std::exit(code);
  }

  Inputs in, before;
  Model model;
  std::mt19937 rng;
  std::mt19937 laser_rng;
  std::mt19937 average_rng;
  bool laser_random = true;
  uint32_t laser_toggle = 64;
  uint64_t cycle = 0;
  uint64_t launches = 0, skips = 0, lost_events = 0, ref_events = 0, boundaries = 0;
  // A launches by bank enable, lock and settled average in the clock before the launch
  uint64_t held_kinds[2][2][2] = {};
  uint64_t b_copies = 0, b_copies_across = 0, b_alone = 0, applied = 0;
  // B records by the M of their bank: count, period ends and largest index
  std::map<uint32_t, uint64_t> period_bs, period_ends;
  std::map<uint32_t, uint32_t> period_top;
  uint32_t largest_b_pair = 0;
  // the latest launch: its record and the inputs of the clock before it
  Record last_record{};
  Inputs last_before;
  bool last_with_a = false;
  std::vector<uint64_t> launch_clocks;
  std::vector<uint64_t> launch_pulses;
  // every launch seen at the ports, with its record, and the skip events seen there
  std::vector<std::pair<uint64_t, Record>> port_launches;
  uint64_t port_skips = 0;
  bool modelled = false;
  bool gate_before = false;
  bool have_shot = false;
  std::vector<uint32_t> last_shot;
  bool tick_on = true;
  int tick_phase = 0, tick_period = REF_CLOCKS, tick_next_period = REF_CLOCKS;
  bool pps_on = true;
  uint32_t pps_phase = 0, pps_at = 777;
  int64_t pps_extra_at = -1, pps_drop_at = -1;
  int pps_high_left = 0;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_timebase> top;

 private:
  void apply() {
    top->i_rst_n = in.rst_n;
    top->i_ref_tick = in.ref_tick;
    top->i_pps = in.pps;
    top->i_enable = in.enable;
    top->i_resync = in.resync;
    top->i_grid[0] = in.launch_delay & 0xFFFF;
    top->i_grid[0] |= in.offset << 16;
    top->i_grid[1] = (in.offset >> 16) | (in.period << 16);
    top->i_grid[2] = in.period >> 16;
    in.cfg.pack(top->i_cfg, 0);
    top->i_seconds_set = in.seconds_set;
    top->i_seconds_value = in.seconds_value;
    top->i_track_delay = in.track_delay;
    top->i_track_freq = in.track_freq;
    top->i_timing_locked = in.timing_locked;
    top->i_freq_average = in.freq_average;
    top->i_laser_locked = in.laser_locked;
    top->i_average_count = in.average_count;
  }

  void compare() {
    if (!in.rst_n) {
      check(!top->o_code_bit && !top->o_ao_gate, "code bit or gate high in reset");
      return;
    }
    if (!modelled) return;
    model.step(cycle, in, before);
    check(top->o_launch == model.launch, "o_launch %d, expected %d", top->o_launch, model.launch);
    check(top->o_ao_gate == model.gate, "o_ao_gate %d, expected %d", top->o_ao_gate, model.gate);
    check(top->o_code_bit == model.code_bit, "o_code_bit %d, expected %d", top->o_code_bit,
          model.code_bit);
    check(top->o_pair_boundary == model.boundary, "o_pair_boundary %d, expected %d",
          top->o_pair_boundary, model.boundary);
    check(top->o_running == model.running_out, "o_running %d, expected %d", top->o_running,
          model.running_out);
    check(top->o_lost_lock == model.lost_lock, "o_lost_lock %d, expected %d", top->o_lost_lock,
          model.lost_lock);
    check(top->o_ref_fault == model.ref_fault, "o_ref_fault %d, expected %d", top->o_ref_fault,
          model.ref_fault);
    check(top->o_events == model.events, "o_events 0x%x, expected 0x%x", top->o_events,
          model.events);
    check(top->o_laser_settled == model.settled_out, "o_laser_settled %d, expected %d",
          top->o_laser_settled, model.settled_out);
    uint32_t ticks = (uint32_t)top->o_time;
    uint32_t seconds = (uint32_t)(top->o_time >> 32);
    check(ticks == model.time_ticks && seconds == model.time_seconds,
          "time %u.%u, expected %u.%u", seconds, ticks, model.time_seconds, model.time_ticks);
    if (model.events & (1u << EV_LAUNCH_SKIP)) skips++;
    if (model.events & (1u << EV_LOST_LOCK)) lost_events++;
    if (model.events & (1u << EV_REF_FAULT)) ref_events++;
    if (model.boundary) boundaries++;
    if (top->o_events & (1u << EV_LAUNCH_SKIP)) port_skips++;
    if (top->o_launch) {
      launches++;
      launch_pulses.push_back(cycle);
      port_launches.push_back({cycle, shot_record()});
    }
    if (top->o_ao_gate && !gate_before) launch_clocks.push_back(cycle);
    gate_before = top->o_ao_gate;
    if (model.launch) {
      compare_record();
      count_held();
    }
    // the record holds from one launch to the next
    std::vector<uint32_t> shot(top->o_shot.data(), top->o_shot.data() + (SHOT_BITS + 31) / 32);
    if (!model.launch && have_shot) check(shot == last_shot, "o_shot changed between launches");
    last_shot = shot;
    have_shot = have_shot || model.launch;
  }

  void count_held() {
    bool own = model.apply_own;
    if (!model.record.code_b) {
      held_kinds[before.cfg.at("laser_enable")][before.laser_locked][model.settled_before]++;
    } else if (model.with_a) {
      b_copies++;
      if (own != model.record.laser_apply) b_copies_across++;
    } else {
      b_alone++;
    }
    if (model.record.laser_apply) applied++;
    if (model.record.code_b) {
      uint32_t pairs = (uint32_t)model.record.cfg.at("decimate_pairs");
      period_bs[pairs]++;
      period_ends[pairs] += model.record.period_end;
      if (model.record.period_index > period_top[pairs]) period_top[pairs] = model.record.period_index;
      if (model.record.pair > largest_b_pair) largest_b_pair = model.record.pair;
    }
    last_record = model.record;
    last_before = before;
    last_with_a = model.with_a;
  }

  void compare_record() {
    Record got = shot_record();
    const Record &want = model.record;
    check(got.first == want.first, "record first %d, expected %d", got.first, want.first);
    check(got.after_a == want.after_a, "record after_a %d, expected %d", got.after_a,
          want.after_a);
    check(got.shot == want.shot, "record shot %u, expected %u", got.shot, want.shot);
    check(got.pair == want.pair, "record pair %u, expected %u", got.pair, want.pair);
    check(got.code_b == want.code_b, "record code_b %d, expected %d", got.code_b, want.code_b);
    check(got.seconds == want.seconds && got.ticks == want.ticks,
          "record time %u.%u, expected %u.%u", got.seconds, got.ticks, want.seconds, want.ticks);
    check(got.held_delay == want.held_delay, "record held delay 0x%x, expected 0x%x",
          got.held_delay, want.held_delay);
    check(got.held_freq == want.held_freq, "record held freq 0x%x, expected 0x%x", got.held_freq,
          want.held_freq);
    check(got.unlocked == want.unlocked, "record unlocked %d, expected %d", got.unlocked,
          want.unlocked);
    check(got.laser_apply == want.laser_apply, "record laser_apply %d, expected %d",
          got.laser_apply, want.laser_apply);
    check(got.pps_failed == want.pps_failed && got.ref_failed == want.ref_failed,
          "record failed checks %d %d, expected %d %d", got.pps_failed, got.ref_failed,
          want.pps_failed, want.ref_failed);
    check(got.period_index == want.period_index && got.period_end == want.period_end,
          "record of %s pair %u: period index %u end %d, expected %u %d", want.code_b ? "B" : "A", want.pair,
          got.period_index, got.period_end, want.period_index, want.period_end);
    check(got.cfg == want.cfg, "record bank differs from the bank at the launch");
  }
};

// grid points computed here from the pps clock, apart from the model
void expect_grid(Bench &bench, uint64_t origin, uint32_t offset, uint32_t period, uint32_t delay,
                 size_t first_launch, const char *what) {
  size_t index = 0;
  for (size_t launch = first_launch; launch < bench.launch_clocks.size(); launch++, index++) {
    uint64_t want = origin + offset + (uint64_t)index * period + delay;
    check(bench.launch_clocks[launch] == want, "%s: launch %zu at %llu, expected %llu", what,
          index, (unsigned long long)bench.launch_clocks[launch], (unsigned long long)want);
  }
}

// several seconds at a period of 3 modulo 8 that does not divide the second
void test_grid(Bench &bench) {
  struct Setup {
    int code_log2;
    uint32_t period;
  };
  const Setup setups[] = {{6, 1235}, {7, 1667}, {9, 4739}};
  for (const Setup &setup : setups) {
    bench.reset(3);
    bench.launch_clocks.clear();
    bench.in.cfg.at("code_log2") = setup.code_log2;
    bench.in.period = setup.period;
    bench.in.offset = 100 + bench.rng() % 500;
    bench.in.launch_delay = 8 + bench.rng() % 200;
    bench.run(50);
    bench.in.enable = true;
    uint64_t skips = bench.skips;
    uint64_t first_pps = 0;
    for (uint64_t count = 0; count < 4 * CLOCKS_PER_SECOND; count++) {
      bench.pps_and_tick();
      if (!first_pps && count > 0 && bench.in.pps && !bench.before.pps) first_pps = bench.cycle;
      bench.clock();
    }
    size_t expected = 0;
    for (uint64_t clock = first_pps + bench.in.offset + bench.in.launch_delay;
         clock < bench.cycle; clock += setup.period) {
      expected++;
    }
    note("grid N=%d period %u offset %u delay %u: %zu launches, %zu expected", 1 << setup.code_log2,
         setup.period, bench.in.offset, bench.in.launch_delay, bench.launch_clocks.size(),
         expected);
    check(bench.launch_clocks.size() == expected, "grid: %zu launches, expected %zu",
          bench.launch_clocks.size(), expected);
    check(bench.skips == skips, "grid: %llu skips", (unsigned long long)(bench.skips - skips));
    check(bench.lost_events == 0, "grid: lost lock with a clean pps");
    expect_grid(bench, first_pps, bench.in.offset, setup.period, bench.in.launch_delay, 0, "grid");
  }
}

// one pps early, one late and one missing, each exactly one event, grid kept
void test_pps(Bench &bench) {
  bench.reset(3);
  bench.launch_clocks.clear();
  bench.in.period = 1235;
  bench.in.offset = 300;
  bench.in.launch_delay = 40;
  bench.run(20);
  bench.in.enable = true;
  uint64_t enabled_at = bench.cycle;
  uint64_t first_pps = 0;
  auto run_watch = [&](uint64_t clocks) {
    for (uint64_t count = 0; count < clocks; count++) {
      bench.pps_and_tick();
      if (!first_pps && bench.cycle > enabled_at && bench.in.pps && !bench.before.pps) {
        first_pps = bench.cycle;
      }
      bench.clock();
    }
  };
  run_watch(2 * CLOCKS_PER_SECOND);
  check(bench.lost_events == 0, "pps: lost lock before any fault");

  const int shifts[] = {-1, +1};
  for (int shift : shifts) {
    uint64_t events = bench.lost_events;
    bench.pps_at = (bench.pps_at + CLOCKS_PER_SECOND + shift) % CLOCKS_PER_SECOND;
    run_watch(CLOCKS_PER_SECOND);
    bench.pps_at = (bench.pps_at + CLOCKS_PER_SECOND - shift) % CLOCKS_PER_SECOND;
    run_watch(2 * CLOCKS_PER_SECOND);
    note("pps %+d clock: %llu lost-lock events", shift,
         (unsigned long long)(bench.lost_events - events));
    check(bench.lost_events - events == 1, "pps %+d: %llu lost-lock events, expected 1", shift,
          (unsigned long long)(bench.lost_events - events));
  }
  uint64_t events = bench.lost_events;
  bench.pps_drop_at = (int64_t)bench.cycle;
  run_watch(3 * CLOCKS_PER_SECOND);
  note("missing pps: %llu lost-lock events", (unsigned long long)(bench.lost_events - events));
  check(bench.lost_events - events == 1, "missing pps: %llu lost-lock events, expected 1",
        (unsigned long long)(bench.lost_events - events));
  check(!bench.top->o_lost_lock, "lost lock still set after good pps edges");
  expect_grid(bench, first_pps, 300, 1235, 40, 0, "pps");
  check(bench.skips == 0, "pps: skips");
}

// tick spacing of 47 and 49 clocks and a missing tick
void test_ref(Bench &bench) {
  bench.reset(3);
  bench.run(500);
  check(bench.ref_events == 0, "ref: fault with a clean tick");
  const int spacings[] = {47, 49};
  for (int spacing : spacings) {
    uint64_t events = bench.ref_events;
    bench.tick_next_period = spacing;
    bench.run(400);
    check(bench.ref_events - events == 1, "ref spacing %d: %llu faults, expected 1", spacing,
          (unsigned long long)(bench.ref_events - events));
    note("ref spacing %d: %llu faults", spacing, (unsigned long long)(bench.ref_events - events));
  }
  uint64_t events = bench.ref_events;
  bench.tick_on = false;
  bench.in.ref_tick = false;
  bench.run(300);
  check(bench.ref_events - events == 1, "ref missing: %llu faults, expected 1",
        (unsigned long long)(bench.ref_events - events));
  check(bench.top->o_ref_fault, "ref missing: status not set");
  bench.tick_on = true;
  bench.tick_phase = -1;
  bench.run(400);
  check(bench.ref_events - events == 1, "ref restart: %llu faults, expected 1",
        (unsigned long long)(bench.ref_events - events));
  check(!bench.top->o_ref_fault, "ref restart: status still set");
}

// spacing from round trip, code and guard of the active bank
void test_skip(Bench &bench) {
  bench.reset(3);
  bench.launch_clocks.clear();
  bench.in.period = 696;
  bench.in.offset = 10;
  bench.in.launch_delay = 20;
  bench.in.cfg.at("round_trip") = 64;
  bench.in.cfg.at("guard") = 16;
  bench.in.cfg.at("code_log2") = 6;
  bench.run(20);
  bench.in.enable = true;
  bench.run(CLOCKS_PER_SECOND / 2);
  uint64_t launches = bench.launches, skips = bench.skips;
  // spacing 1152 against period 696: every second point
  bench.run(CLOCKS_PER_SECOND);
  uint64_t run_launches = bench.launches - launches, run_skips = bench.skips - skips;
  note("skip at spacing 1152, period 696: %llu launches, %llu skips",
       (unsigned long long)run_launches, (unsigned long long)run_skips);
  check(run_launches > 10 && (run_skips + 1 >= run_launches) && (run_skips <= run_launches + 1),
        "skip: %llu launches and %llu skips, expected alternate",
        (unsigned long long)run_launches, (unsigned long long)run_skips);
  // round trip 7 gives 8 * (7 + 64 + 16) = 696, exactly the period, so no point is skipped
  bench.in.cfg.at("round_trip") = 7;
  bench.run(3000);
  skips = bench.skips;
  bench.run(CLOCKS_PER_SECOND / 2);
  check(bench.skips == skips, "skip: %llu skips at spacing 696", (unsigned long long)(bench.skips - skips));
  // round trip 8 gives 704, every second point again
  bench.in.cfg.at("round_trip") = 8;
  bench.run(3000);
  skips = bench.skips;
  bench.run(CLOCKS_PER_SECOND / 2);
  note("round trip 8: %llu skips", (unsigned long long)(bench.skips - skips));
  check(bench.skips - skips > 5, "skip: no skips at spacing 704");
  // a resync just before the pps puts the first new point close to the last launch
  bench.in.cfg.at("round_trip") = 64;
  bench.run(3000);
  while (bench.pps_phase != (bench.pps_at + CLOCKS_PER_SECOND - 30) % CLOCKS_PER_SECOND) {
    bench.pps_and_tick();
    bench.clock();
  }
  uint64_t last_launch = bench.launch_pulses.back();
  bench.in.resync = true;
  size_t before_resync = bench.launch_pulses.size();
  uint64_t skips_before = bench.port_skips;
  uint64_t origin = 0;
  for (int count = 0; count < 200; count++) {
    bench.pps_and_tick();
    if (!origin && count > 0 && bench.in.pps && !bench.before.pps) origin = bench.cycle;
    bench.clock();
  }
  // the first point of the new origin would launch within the spacing of the
  // latest launch, so it is skipped, and the first launch keeps the spacing
  uint64_t first_gap = origin + 10 + 20 - last_launch;
  note("first point after a resync %llu clocks after the previous launch, spacing 1152",
       (unsigned long long)first_gap);
  check(origin > 0 && first_gap < 1152, "resync case did not bring the first point within the spacing");
  check(bench.launch_pulses.size() == before_resync && bench.port_skips == skips_before + 1,
        "resync: %zu launches and %llu skips after the origin, expected 0 and 1",
        bench.launch_pulses.size() - before_resync,
        (unsigned long long)(bench.port_skips - skips_before));
  while (bench.launch_pulses.size() == before_resync) {
    bench.pps_and_tick();
    bench.clock();
  }
  uint64_t gap = bench.launch_pulses.back() - last_launch;
  note("first launch after the resync %llu clocks after the previous one", (unsigned long long)gap);
  check(gap >= 1152 && gap < 1152 + 696, "resync: first launch %llu clocks after the previous one",
        (unsigned long long)gap);
  // the bank changes at a pair boundary as the register file does it
  bench.in.cfg.at("round_trip") = 7;
  for (int changes = 0; changes < 40;) {
    bench.pps_and_tick();
    bool boundary = bench.top->o_pair_boundary;
    bench.clock();
    if (boundary) {
      bench.in.cfg.at("round_trip") = 4 + bench.rng() % 8;
      bench.in.cfg.at("guard") = 12 + bench.rng() % 8;
      changes++;
    }
  }

  // launch delay above the period: every second point finds the launch of the
  // one before still pending
  bench.in.cfg.at("round_trip") = 7;
  bench.in.cfg.at("guard") = 16;
  bench.in.launch_delay = 1000;
  bench.in.resync = true;
  bench.run(CLOCKS_PER_SECOND);
  launches = bench.launches;
  skips = bench.skips;
  bench.run(CLOCKS_PER_SECOND / 2);
  run_launches = bench.launches - launches;
  run_skips = bench.skips - skips;
  note("launch delay 1000, period 696: %llu launches, %llu skips", (unsigned long long)run_launches,
       (unsigned long long)run_skips);
  check(run_launches > 5 && (run_skips + 1 >= run_launches) && (run_skips <= run_launches + 1),
        "pending launch: %llu launches and %llu skips, expected alternate",
        (unsigned long long)run_launches, (unsigned long long)run_skips);

  // a resync after a launch is decided and before it fires: that launch never
  // comes, and the next origin is at least offset plus delay away
  bool boundary = false;
  while (!boundary) {
    bench.pps_and_tick();
    boundary = bench.top->o_pair_boundary;
    bench.clock();
  }
  bench.run(10);
  bench.in.resync = true;
  bench.run(1);
  launches = bench.launches;
  bench.run(1000);
  check(bench.launches == launches, "resync: %llu launches after it, expected none",
        (unsigned long long)(bench.launches - launches));
  bench.run(2 * CLOCKS_PER_SECOND);
}

// resync moves the origin to the next pps, seconds set takes effect at the wrap
void test_resync(Bench &bench) {
  bench.reset(3);
  bench.launch_clocks.clear();
  bench.in.period = 1235;
  bench.in.offset = 0;
  bench.in.launch_delay = 8;
  bench.run(20);
  bench.in.enable = true;
  bench.run(CLOCKS_PER_SECOND + CLOCKS_PER_SECOND / 3);
  bench.in.seconds_value = 0x12345678;
  bench.in.seconds_set = true;
  bench.run(CLOCKS_PER_SECOND);
  uint32_t seconds = (uint32_t)(bench.top->o_time >> 32);
  check(seconds == 0x12345678 || seconds == 0x12345679, "seconds set: 0x%08x", seconds);
  // new pps phase and new grid fields, taken at the next pps only
  bench.pps_at = (bench.pps_at + 5000) % CLOCKS_PER_SECOND;
  bench.in.period = 1667;
  bench.in.offset = 77;
  bench.in.launch_delay = 12;
  bench.in.resync = true;
  size_t first = bench.launch_clocks.size();
  uint64_t origin = 0;
  for (uint64_t count = 0; count < 3 * CLOCKS_PER_SECOND; count++) {
    bench.pps_and_tick();
    if (!origin && count > 0 && bench.in.pps && !bench.before.pps) origin = bench.cycle;
    bench.clock();
  }
  size_t after = first;
  while (after < bench.launch_clocks.size() && bench.launch_clocks[after] < origin) after++;
  note("resync: origin at %llu, %zu launches after it", (unsigned long long)origin,
       bench.launch_clocks.size() - after);
  check(bench.launch_clocks.size() - after > 20, "resync: too few launches after the origin");
  expect_grid(bench, origin, 77, 1667, 12, after, "resync");
  // disable stops everything, enable takes a new origin
  bench.in.enable = false;
  bench.run(CLOCKS_PER_SECOND / 2);
  check(!bench.top->o_running, "running after disable");
  bench.in.enable = true;
  bench.run(CLOCKS_PER_SECOND * 2);
}

// reset in mid-traffic and the first clock after it
void test_reset(Bench &bench) {
  bench.reset(3);
  bench.in.period = 1235;
  bench.in.offset = 5;
  bench.in.launch_delay = 8;
  bench.in.cfg.at("code_log2") = 9;
  bench.in.period = 4739;
  bench.run(20);
  bench.in.enable = true;
  for (int round = 0; round < 4; round++) {
    bench.run(CLOCKS_PER_SECOND + bench.rng() % 3000);
    while (!bench.top->o_ao_gate) {
      bench.pps_and_tick();
      bench.clock();
    }
    bench.run(bench.rng() % 1000);
    uint64_t before_launches = bench.launches;
    bench.in.enable = false;
    bench.reset(1 + bench.rng() % 4);
    check(!bench.top->o_code_bit && !bench.top->o_ao_gate && !bench.top->o_launch &&
              !bench.top->o_running && (uint32_t)bench.top->o_time == 0,
          "first clock after reset not idle");
    check(bench.top->o_events == 0, "events in the first clock after reset");
    bench.run(100);
    check(bench.launches == before_launches, "launch right after reset");
    bench.in.enable = true;
  }
  bench.run(2 * CLOCKS_PER_SECOND);
}

// APPLIED and the held frequency of the A launches with LASER.ENABLE, the
// laser lock and the average count changing every few clocks, and their copy
// in the B launches
void test_held_average(Bench &bench) {
  bench.reset(3);
  bench.laser_toggle = 2;
  bench.in.period = 1235;
  bench.in.offset = 50 + bench.rng() % 500;
  bench.in.launch_delay = 8 + bench.rng() % 100;
  bench.in.cfg.at("code_log2") = 6;
  const int shifts[] = {0, 3, 6, 15};
  bench.run(20);
  bench.in.enable = true;
  for (uint64_t count = 0; count < 10 * CLOCKS_PER_SECOND; count++) {
    bench.pps_and_tick();
    bench.clock();
    if (bench.laser_rng() % 300 == 0) bench.in.cfg.at("laser_enable") ^= 1;
    if (bench.laser_rng() % 700 == 0) bench.in.cfg.at("laser_average") = shifts[bench.laser_rng() % 4];
  }
  const char *names[2] = {"0", "1"};
  for (int enable = 0; enable < 2; enable++) {
    for (int locked = 0; locked < 2; locked++) {
      for (int average = 0; average < 2; average++) {
        uint64_t count = bench.held_kinds[enable][locked][average];
        note("A launches with enable %s, lock %s and settled %s before the launch: %llu",
             names[enable], names[locked], names[average], (unsigned long long)count);
        check(count > 0, "no A launch with enable %d, lock %d and settled %d", enable, locked,
              average);
      }
    }
  }
  note("B launches %llu, %llu of them with a bank, lock and average that would decide otherwise",
       (unsigned long long)bench.b_copies, (unsigned long long)bench.b_copies_across);
  check(bench.b_copies_across > 0, "no B launch whose own decision differs from its A's");
  check(bench.applied > 0, "no launch with APPLIED");
}

// APPLIED of an A against a one-clock change of the lock or of the settled
// average two clocks before the launch clock, one clock before it (the clock
// the record takes), in it and one clock after it, each way
void test_apply_clock(Bench &bench) {
  bench.reset(3);
  bench.laser_random = false;
  bench.in.period = 1235;
  bench.in.offset = 50 + bench.rng() % 500;
  bench.in.launch_delay = 40;
  bench.in.cfg.at("code_log2") = 6;
  bench.in.cfg.at("laser_enable") = 1;
  bench.in.cfg.at("laser_average") = 6;
  const uint32_t limit = 1u << 6;
  bench.run(20);
  bench.in.enable = true;

  // plan of the next A: signal (0 lock, 1 settled), position from -2 to +1
  // around the launch clock, level outside the changed clock
  const char *signals[2] = {"lock", "settled"};
  uint64_t seen[2][4][2] = {};
  uint64_t plan = 0;
  uint64_t planned_clock = 0;
  int signal = 0, position = 0, level = 0;
  bool planned = false;
  uint64_t checked = 0;
  while (checked < 8 * 16) {
    uint64_t clock = 0, index = 0;
    // the first A has a change of LASER (ENABLE 1 after reset), so it is not planned
    if (!planned && bench.model.shot_count > 0 && bench.model.next_launch(clock, index) &&
        index % 2 == 0 && clock > bench.cycle + 4) {
      planned = true;
      planned_clock = clock;
      signal = plan % 2;
      position = (int)((plan / 2) % 4) - 2;
      level = (plan / 8) % 2;
      plan++;
    }
    bool lock = true, average = true;
    if (planned) {
      bool changed = bench.cycle == planned_clock + position;
      bool value = changed ? !level : level;
      if (signal == 0) lock = value; else average = value;
    }
    bench.in.laser_locked = lock;
    bench.in.average_count = average ? limit + (bench.rng() % 4) : limit - 1 - (bench.rng() % 4);
    bench.pps_and_tick();
    bench.clock();
    if (planned && bench.cycle == planned_clock + 2) {
      planned = false;
      const Record &record = bench.last_record;
      bool want = position == -1 ? !level : level;
      check(!record.code_b, "planned launch is a B");
      check(record.laser_apply == want, "%s changed at launch %+d with level %d: APPLIED %d",
            signals[signal], position, level, record.laser_apply);
      uint32_t freq = want ? bench.last_before.freq_average : bench.last_before.track_freq;
      check(record.held_freq == freq, "%s changed at launch %+d: held frequency 0x%x, expected 0x%x",
            signals[signal], position, record.held_freq, freq);
      seen[signal][position + 2][level]++;
      checked++;
    }
  }
  for (int which = 0; which < 2; which++) {
    for (int at = 0; at < 4; at++) {
      note("%s changed for one clock at launch %+d: %llu and %llu A launches from levels 0 and 1",
           signals[which], at - 2, (unsigned long long)seen[which][at][0],
           (unsigned long long)seen[which][at][1]);
      check(seen[which][at][0] > 0 && seen[which][at][1] > 0, "%s at launch %+d not run both ways",
            signals[which], at - 2);
    }
  }
}

// APPLIED and SETTLED against changes of LASER.BANDWIDTH, LASER.ENABLE and
// LASER_AVERAGE.SHIFT, mostly in the clock after a pair boundary, some in
// the clock before an A launch, in it or in the middle of a pair
void test_laser_change(Bench &bench) {
  bench.reset(3);
  bench.laser_random = false;
  bench.in.laser_locked = true;
  bench.in.average_count = 1u << 10;
  bench.in.period = 1235;
  bench.in.offset = 50 + bench.rng() % 500;
  bench.in.launch_delay = 40;
  bench.in.cfg.at("code_log2") = 6;
  bench.in.cfg.at("laser_enable") = 1;
  bench.in.cfg.at("laser_bandwidth") = 6;
  bench.in.cfg.at("laser_average") = 6;
  bench.run(20);
  bench.in.enable = true;

  enum Cause { NONE, BANDWIDTH, ENABLE_SET, ENABLE_CLEARED, SHIFT_RAISED, SHIFT_LOWERED, CAUSES };
  const char *names[CAUSES] = {"no change", "bandwidth changed", "enable set", "enable cleared",
                               "shift raised", "shift lowered"};
  uint64_t seen[CAUSES][2] = {};
  uint64_t unsettled_clocks = 0, at_launch[2] = {}, raised_settled_after = 0;
  std::mt19937 change_rng(bench.rng());
  bool after_boundary = false;
  bool check_settled_after = false;
  uint64_t settled_check_clock = 0;

  // one bank field changed, the others kept
  auto change = [&]() {
    Cfg &cfg = bench.in.cfg;
    switch (change_rng() % 5) {
      case 0: cfg.at("laser_bandwidth") = 2 + (cfg.at("laser_bandwidth") - 2 + 1 + change_rng() % 12) % 13; break;
      case 1: cfg.at("laser_enable") ^= 1; break;
      case 2:
      case 3: cfg.at("laser_average") = 2 + change_rng() % 9; break;
      default: break;
    }
  };

  while (bench.model.shot_count < 400) {
    uint64_t clock = 0, index = 0;
    bool next = bench.model.next_launch(clock, index);
    if (after_boundary && change_rng() % 3 != 0) change();
    if (next && index % 2 == 0 && (clock == bench.cycle + 1 || clock == bench.cycle) &&
        change_rng() % 8 == 0) {
      change();
      at_launch[clock == bench.cycle]++;
    }
    if (change_rng() % 4000 == 0) change();
    bench.pps_and_tick();
    uint64_t launches = bench.model.shot_count;
    Record previous = bench.last_record;
    bool first = launches == 0;
    bench.clock();
    after_boundary = bench.model.boundary;

    // the second term alone holds SETTLED low
    uint64_t shift = bench.before.cfg.at("laser_average");
    if (!first && bench.before.average_count >= (1u << shift) && shift > bench.last_record.cfg.at("laser_average") &&
        bench.model.shot_count == launches) {
      unsettled_clocks++;
    }
    // the clock after a launch that raised the shift, compared with the model
    if (check_settled_after && bench.cycle == settled_check_clock) {
      check_settled_after = false;
      if (bench.model.settled_out) raised_settled_after++;
    }
    if (bench.model.shot_count == launches) continue;

    const Record &record = bench.last_record;
    if (record.code_b || first) continue;
    const Cfg &cfg = record.cfg;
    Cause cause = NONE;
    if (cfg.at("laser_bandwidth") != previous.cfg.at("laser_bandwidth")) cause = BANDWIDTH;
    else if (cfg.at("laser_enable") && !previous.cfg.at("laser_enable")) cause = ENABLE_SET;
    else if (!cfg.at("laser_enable")) cause = ENABLE_CLEARED;
    else if (cfg.at("laser_average") > previous.cfg.at("laser_average")) cause = SHIFT_RAISED;
    else if (cfg.at("laser_average") < previous.cfg.at("laser_average")) cause = SHIFT_LOWERED;
    bool want = cause == NONE || (cause == SHIFT_LOWERED && cfg.at("laser_average") <= 10);
    if (cfg.at("laser_average") > 10) want = false;
    check(record.laser_apply == want, "A of pair %u with %s (shift %llu after %llu): APPLIED %d",
          record.pair, names[cause], (unsigned long long)cfg.at("laser_average"),
          (unsigned long long)previous.cfg.at("laser_average"), record.laser_apply);
    seen[cause][record.laser_apply]++;
    if (cause == SHIFT_RAISED) {
      check_settled_after = true;
      settled_check_clock = bench.cycle + 1;
      check(!bench.model.settled_before, "model: settled before a launch that raised the shift");
    }
  }
  for (int cause = 0; cause < CAUSES; cause++) {
    note("A launches with %s: %llu applied, %llu not", names[cause],
         (unsigned long long)seen[cause][1], (unsigned long long)seen[cause][0]);
    check(seen[cause][0] + seen[cause][1] > 0, "no A launch with %s", names[cause]);
  }
  check(seen[NONE][1] > 0 && seen[SHIFT_LOWERED][1] > 0, "no APPLIED after a lowered shift");
  note("changes in the clock before an A launch %llu, in its launch clock %llu",
       (unsigned long long)at_launch[0], (unsigned long long)at_launch[1]);
  note("clocks with 2^k updates and k above the latest launch's shift: %llu",
       (unsigned long long)unsettled_clocks);
  check(at_launch[0] > 0 && at_launch[1] > 0, "no change next to an A launch");
  check(unsettled_clocks > 0, "no clock that only the shift of the latest launch holds unsettled");
  note("launches that raised the shift with SETTLED 1 from the next clock: %llu",
       (unsigned long long)raised_settled_after);
  check(raised_settled_after > 0, "SETTLED never back after a launch that raised the shift");
}

// B launches without their A: Bs alone after a bank change that skips the A
// points, then after a resync a spacing that launches every third point, so
// each B follows the A of another pair
void test_b_without_a(Bench &bench) {
  bench.reset(3);
  bench.laser_random = false;
  bench.in.laser_locked = true;
  bench.in.average_count = 0xFFFF;
  bench.in.period = 696;
  bench.in.offset = 10;
  bench.in.launch_delay = 20;
  bench.in.cfg.at("code_log2") = 6;
  bench.in.cfg.at("round_trip") = 7;
  bench.in.cfg.at("guard") = 16;
  bench.in.cfg.at("laser_enable") = 1;
  bench.run(20);
  bench.in.enable = true;

  // a B launch alone must carry its own clock's loop values, never those of
  // the launch before it
  uint64_t alone = 0, paired = 0;
  auto watch = [&](uint64_t clocks) {
    for (uint64_t count = 0; count < clocks; count++) {
      bench.pps_and_tick();
      Record previous = bench.last_record;
      uint64_t launches = bench.launches;
      bench.clock();
      if (bench.launches == launches) continue;
      const Record &record = bench.last_record;
      if (!record.code_b) continue;
      if (bench.last_with_a) {
        paired++;
        continue;
      }
      alone++;
      check(!record.laser_apply, "B alone of pair %u with APPLIED", record.pair);
      check(record.held_delay == bench.last_before.track_delay &&
                record.held_freq == bench.last_before.track_freq,
            "B alone of pair %u: held values not those of its own launch clock", record.pair);
      check(record.held_freq != previous.held_freq || record.held_delay != previous.held_delay,
            "B alone of pair %u repeats the held values of the launch before it", record.pair);
    }
  };

  // pairs, then spacing 8 * (64 + 64 + 16) = 1152 from a pair boundary on:
  // every A point lies one period after a B launch
  watch(CLOCKS_PER_SECOND + CLOCKS_PER_SECOND / 2);
  uint64_t applied = bench.applied;
  check(applied > 0 && alone == 0, "before the bank change: %llu applied, %llu B alone",
        (unsigned long long)applied, (unsigned long long)alone);
  bool boundary = false;
  while (!boundary) {
    bench.pps_and_tick();
    boundary = bench.top->o_pair_boundary;
    bench.clock();
  }
  bench.in.cfg.at("round_trip") = 64;
  watch(2 * CLOCKS_PER_SECOND);
  uint64_t after_commit = alone;
  note("bank change that skips the A points: %llu B launches alone", (unsigned long long)alone);
  check(after_commit > 10, "bank change: %llu B launches alone", (unsigned long long)after_commit);

  // pairs again, then a resync with spacing 8 * (150 + 64 + 16) = 1840,
  // between two and three periods
  bench.in.cfg.at("round_trip") = 7;
  watch(CLOCKS_PER_SECOND / 2);
  uint64_t paired_before = paired;
  check(paired_before > 0, "no pairs after the bank change back");
  bench.in.cfg.at("round_trip") = 150;
  bench.in.resync = true;
  watch(4 * CLOCKS_PER_SECOND);
  note("resync at spacing 1840: %llu B launches alone after the A of another pair",
       (unsigned long long)(alone - after_commit));
  check(alone - after_commit > 10, "resync: %llu B launches alone",
        (unsigned long long)(alone - after_commit));
  check(paired == paired_before, "resync: %llu B launches with their A at spacing 1840",
        (unsigned long long)(paired - paired_before));
}

// period fields of the B records: M of 7, 256, 3 and 1 committed at pair
// boundaries while pair numbers run into the thousands on a short grid that
// launches every fifth point, then a resync to a grid that launches every
// point, M changed at a boundary again, and a launch delay of two grid
// periods, so that a later boundary starts its remainder before the B launch
void test_period(Bench &bench) {
  bench.reset(3);
  bench.in.cfg.at("round_trip") = 0;
  bench.in.cfg.at("guard") = 0;
  bench.in.cfg.at("code_log2") = 6;
  bench.in.cfg.at("decimate_pairs") = 7;
  bench.in.period = 110;
  bench.in.offset = 40;
  bench.in.launch_delay = 8;
  bench.run(20);
  bench.in.enable = true;

  // M changes as a commit applies it, in the clock after o_pair_boundary
  auto run_to_pair = [&](uint32_t pair, int pairs_next) {
    uint32_t seen = 0;
    while (true) {
      bench.pps_and_tick();
      bool boundary = bench.top->o_pair_boundary;
      bench.clock();
      if (!boundary) continue;
      if (++seen > pair + 1) break;
    }
    if (pairs_next > 0) bench.in.cfg.at("decimate_pairs") = (uint64_t)pairs_next;
  };
  // the first origin comes at the next PPS, so count from there
  while (!bench.top->o_running) {
    bench.pps_and_tick();
    bench.clock();
  }
  run_to_pair(900, 256);
  run_to_pair(1800, 3);
  run_to_pair(400, 1);
  run_to_pair(300, 256);
  uint32_t fast_top = bench.largest_b_pair;
  note("short grid: B records up to pair %u", fast_top);

  // every point launched, so every B has its A
  bench.in.period = 600;
  bench.in.resync = true;
  bench.run(CLOCKS_PER_SECOND / 2);
  while (!bench.top->o_running) {
    bench.pps_and_tick();
    bench.clock();
  }
  run_to_pair(300, 7);
  run_to_pair(60, 0);

  // launch delay of two periods and more: a launch every third point
  bench.in.launch_delay = 1300;
  bench.in.cfg.at("decimate_pairs") = 3;
  bench.in.resync = true;
  bench.run(CLOCKS_PER_SECOND / 2);
  while (!bench.top->o_running) {
    bench.pps_and_tick();
    bench.clock();
  }
  run_to_pair(150, 0);

  for (auto &entry : bench.period_bs) {
    note("M = %u: %llu B records, %llu with PERIOD_END, largest index %u", entry.first,
         (unsigned long long)entry.second, (unsigned long long)bench.period_ends[entry.first],
         bench.period_top[entry.first]);
  }
  for (uint32_t pairs : {1u, 3u, 7u, 256u}) {
    check(bench.period_bs[pairs] > 20, "M = %u: only %llu B records", pairs,
          (unsigned long long)bench.period_bs[pairs]);
    check(bench.period_ends[pairs] > 0, "M = %u: no B record with PERIOD_END", pairs);
    check(bench.period_top[pairs] == pairs - 1, "M = %u: largest period index %u", pairs,
          bench.period_top[pairs]);
  }
  check(fast_top > 3000, "largest pair number %u on the short grid", fast_top);
  check(bench.b_copies > 100 && bench.b_alone > 100, "%llu B records with their A and %llu without",
        (unsigned long long)bench.b_copies, (unsigned long long)bench.b_alone);
}

// origins of a case as the bench placed them; a point is skipped when its
// launch would come fewer than `span` clocks after the previous launch that
// fired, of any origin, and a stop (resync or cleared ENABLE) drops the points
// from two clocks before it and every launch after it
struct Origin {
  uint64_t clock;
  uint32_t offset, period, delay;
  uint64_t stop;
  uint64_t span = 0;  // the plan's span where 0
};

struct Planned {
  uint64_t clock;
  size_t origin;
  uint64_t index;
};

struct Plan {
  uint64_t span = 0;
  std::vector<Origin> origins;
  // whether the first point of an origin launches, as each scenario intends
  std::vector<std::pair<size_t, bool>> intended;
  size_t first_port = 0;
  uint64_t skips_before = 0;
};

void plan_launches(const Plan &plan, uint64_t until, std::vector<Planned> &launches,
                   uint64_t &skips) {
  bool have_previous = false;
  uint64_t previous = 0;
  uint64_t previous_span = 0;
  skips = 0;
  for (size_t which = 0; which < plan.origins.size(); which++) {
    const Origin &origin = plan.origins[which];
    uint64_t span = origin.span ? origin.span : plan.span;
    check(origin.delay < origin.period, "plan: launch delay not below the period");
    for (uint64_t index = 0;; index++) {
      uint64_t point = origin.clock + origin.offset + index * origin.period;
      if (point + 2 >= origin.stop || point + 3 >= until) break;
      uint64_t launch = point + origin.delay;
      if (have_previous && launch - previous < std::max(span, previous_span)) {
        skips++;
        continue;
      }
      if (launch > origin.stop) continue;
      launches.push_back({launch, which, index});
      previous = launch;
      previous_span = span;
      have_previous = true;
    }
  }
}

// the case from its start: every launch clock, skip count and the two record bits
void check_plan(Bench &bench, const Plan &plan, const char *what) {
  std::vector<Planned> launches;
  uint64_t skips = 0;
  plan_launches(plan, bench.cycle, launches, skips);
  size_t seen = bench.port_launches.size() - plan.first_port;
  note("%s: %zu origins, %zu launches and %llu skips planned, %zu and %llu seen", what,
       plan.origins.size(), launches.size(), (unsigned long long)skips, seen,
       (unsigned long long)(bench.port_skips - plan.skips_before));
  check(seen == launches.size(), "%s: %zu launches, planned %zu", what, seen, launches.size());
  check(bench.port_skips - plan.skips_before == skips, "%s: %llu skips, planned %llu", what,
        (unsigned long long)(bench.port_skips - plan.skips_before), (unsigned long long)skips);
  for (size_t index = 0; index < launches.size() && index < seen; index++) {
    const Planned &want = launches[index];
    const auto &got = bench.port_launches[plan.first_port + index];
    bool first = index == 0 || launches[index - 1].origin != want.origin;
    bool after_a = want.index % 2 == 1 && !first && launches[index - 1].index == want.index - 1;
    check(got.first == want.clock, "%s: launch %zu in clock %llu, planned %llu", what, index,
          (unsigned long long)got.first, (unsigned long long)want.clock);
    check(got.second.pair == want.index / 2 && got.second.code_b == (want.index % 2 == 1),
          "%s: launch %zu of pair %u %s, planned point %llu", what, index, got.second.pair,
          got.second.code_b ? "B" : "A", (unsigned long long)want.index);
    check(got.second.first == first && got.second.after_a == after_a,
          "%s: launch %zu first %d after_a %d, planned %d %d", what, index, got.second.first,
          got.second.after_a, first, after_a);
  }
  for (const auto &entry : plan.intended) {
    bool launched = false;
    for (const Planned &planned : launches) {
      if (planned.origin == entry.first && planned.index == 0) launched = true;
    }
    check(launched == entry.second, "%s: first point of origin %zu %s, intended otherwise", what,
          entry.first, launched ? "launched" : "skipped");
  }
}

// N 64, round trip 129 and guard 16 give a spacing of 1,672 clocks on a grid
// of 2,034, and only PPS edges placed by the case
Plan start_origins(Bench &bench, uint32_t delay) {
  bench.reset(3);
  bench.pps_on = false;
  bench.in.cfg.at("code_log2") = 6;
  bench.in.cfg.at("round_trip") = 129;
  bench.in.cfg.at("guard") = 16;
  bench.in.period = 2034;
  bench.in.offset = 0;
  bench.in.launch_delay = delay;
  bench.run(20);
  bench.in.enable = true;
  Plan plan;
  plan.span = 1672;
  plan.first_port = bench.port_launches.size();
  plan.skips_before = bench.port_skips;
  bench.pps_extra_at = (int64_t)bench.cycle + 50;
  plan.origins.push_back({bench.cycle + 50, 0, 2034, delay, UINT64_MAX});
  bench.run(60);
  return plan;
}

// clock of the next launch of an A or a B that is not the first of its origin
uint64_t run_to_launch(Bench &bench, bool code_b) {
  while (true) {
    size_t seen = bench.port_launches.size();
    bench.pps_and_tick();
    bench.clock();
    if (bench.port_launches.size() == seen) continue;
    const auto &latest = bench.port_launches.back();
    if (latest.second.code_b == code_b && !latest.second.first) return latest.first;
  }
}

void run_to_clock(Bench &bench, uint64_t clock) {
  while (bench.cycle < clock) {
    bench.pps_and_tick();
    bench.clock();
  }
}

// a stop in clock `stop`, by a resync or by ENABLE cleared until clock
// `enable_at`, then an origin whose first point would launch `gap` clocks
// after the launch in clock `launch`
void next_origin(Bench &bench, Plan &plan, uint64_t launch, uint64_t stop, uint64_t gap,
                 uint32_t offset, uint32_t delay, bool launched, uint64_t enable_at = 0) {
  uint64_t origin = launch + gap - offset - delay;
  check(origin > stop && origin > enable_at, "plan: origin not after its stop");
  run_to_clock(bench, stop);
  if (enable_at) {
    bench.in.enable = false;
    run_to_clock(bench, enable_at);
    bench.in.enable = true;
  } else {
    bench.in.resync = true;
  }
  bench.in.offset = offset;
  bench.in.launch_delay = delay;
  bench.pps_extra_at = (int64_t)origin;
  plan.origins.back().stop = stop;
  plan.origins.push_back({origin, offset, 2034, delay, UINT64_MAX});
  plan.intended.push_back({plan.origins.size() - 1, launched});
  run_to_clock(bench, origin + 1);
}

// the first point of a new origin inside an A code: 86 clocks after its
// start, then 300, and 88 clocks after its end
void test_origin_in_a(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  for (uint64_t gap : {86, 300, 600}) {
    uint64_t launch = run_to_launch(bench, false);
    next_origin(bench, plan, launch, launch + 20, gap, 0, 8, false);
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "origin in an A code");
}

// the first point inside a B code: a resync in the clock after the launch and
// the origin in the next, then 300 clocks after the start of the code, and in
// its last clock at a grid offset of 17
void test_origin_in_b(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  for (uint64_t gap : {10, 300, 511}) {
    uint64_t launch = run_to_launch(bench, true);
    next_origin(bench, plan, launch, launch + 1, gap, gap == 511 ? 17 : 0, 8, false);
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "origin in a B code");
}

// the first point after the code and within the spacing: 920 clocks after a
// B, then one clock short of the spacing after an A and a B, then exactly at
// the spacing and one clock beyond it
void test_origin_after_code(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  struct Step {
    bool code_b;
    uint64_t gap;
    bool launched;
  };
  const Step steps[] = {{true, 920, false},   {false, 1671, false}, {true, 1671, false},
                        {false, 1672, true},  {true, 1672, true},   {false, 1673, true}};
  for (const Step &step : steps) {
    uint64_t launch = run_to_launch(bench, step.code_b);
    next_origin(bench, plan, launch, launch + 36, step.gap, 0, 8, step.launched);
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "origin after a code");
}

// ENABLE cleared after a launch and set again, the new origin's first point
// 700 clocks and one short of the spacing after it; then ENABLE cleared after
// a launch is decided and before it fires, at a launch delay of 600, so that
// the next first point lies beyond the spacing of the launch that fired and
// within that of the one cancelled
void test_enable_again(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  for (uint64_t gap : {700, 1671}) {
    uint64_t launch = run_to_launch(bench, false);
    next_origin(bench, plan, launch, launch + 10, gap, 0, 8, false, launch + 40);
  }
  uint64_t launch = run_to_launch(bench, true);
  next_origin(bench, plan, launch, launch + 10, 1700, 0, 600, true, launch + 40);
  launch = run_to_launch(bench, false);
  // the next point lies at launch - 600 + 2034, its launch 2034 after this one
  uint64_t point = launch - 600 + 2034;
  next_origin(bench, plan, launch, point + 100, 1800, 0, 8, true, point + 150);
  check(plan.origins[plan.origins.size() - 2].stop < point + 600,
        "plan: the cancelled launch would not fire before the stop");
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "ENABLE again");
}

// two origins within one A code, and two within one B code, each stopped by a
// resync, then the grid of the last one
void test_two_origins(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  for (bool code_b : {false, true}) {
    uint64_t launch = run_to_launch(bench, code_b);
    next_origin(bench, plan, launch, launch + 20, 100, 0, 8, false);
    next_origin(bench, plan, launch, launch + 150, 400, 0, 8, false);
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "two origins in one code");
}

// a launch delay of 700 after one of 8, and the reverse, with the first point
// one clock short of the spacing and at the spacing, both measured between
// launch clocks; their grid points lie 692 clocks farther or closer
void test_origin_delay(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  struct Step {
    uint32_t delay;
    uint64_t gap;
    bool launched;
  };
  const Step steps[] = {{700, 1672, true}, {8, 1671, false}, {700, 1671, false},
                        {8, 1672, true},   {700, 1700, true}, {8, 1000, false}};
  bool code_b = false;
  for (const Step &step : steps) {
    uint64_t launch = run_to_launch(bench, code_b);
    next_origin(bench, plan, launch, launch + 30, step.gap, 0, step.delay, step.launched);
    code_b = !code_b;
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "launch delay of each origin");
}

// a commit applied while ENABLE is cleared shortens the span from 1,672 to
// 832 clocks (ROUND_TRIP 40, GUARD 0); the first point of the next origin
// 1,000 or 1,671 clocks after the last launch is still skipped by the span of
// that launch, and one at 1,672 is not; a point 1,000 clocks after a launch
// of the short span is skipped when the span grows back
void test_origin_shrink(Bench &bench) {
  Plan plan = start_origins(bench, 8);
  struct Step {
    uint32_t round_trip, guard;
    uint64_t span, gap;
    bool launched;
  };
  const Step steps[] = {{40, 0, 832, 1000, false},   {40, 0, 832, 900, true},
                        {129, 16, 1672, 1000, false}, {40, 0, 832, 1672, true},
                        {129, 16, 1672, 1671, false}, {40, 0, 832, 1671, false}};
  bool code_b = false;
  for (const Step &step : steps) {
    uint64_t launch = run_to_launch(bench, code_b);
    run_to_clock(bench, launch + 10);
    bench.in.enable = false;
    bench.in.cfg.at("round_trip") = step.round_trip;
    bench.in.cfg.at("guard") = step.guard;
    next_origin(bench, plan, launch, launch + 10, step.gap, 0, 8, step.launched, launch + 40);
    plan.origins.back().span = step.span;
    code_b = !code_b;
  }
  run_to_clock(bench, bench.cycle + 3 * 2034);
  check_plan(bench, plan, "span shortened while stopped");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = (uint32_t)plusarg_number(argc, argv, "seed", 1);
  std::string test = plusarg_text(argc, argv, "test");
  Bench bench(seed, argc, argv);
  note("test %s, seed %u", test.c_str(), seed);
  bench.in.rst_n = false;
  bench.clock();
  const std::map<std::string, void (*)(Bench &)> tests = {
      {"grid", test_grid},     {"pps", test_pps},       {"ref", test_ref},
      {"skip", test_skip},     {"resync", test_resync}, {"reset", test_reset},
      {"held_average", test_held_average}, {"apply_clock", test_apply_clock},
      {"b_without_a", test_b_without_a}, {"period", test_period},
      {"laser_change", test_laser_change}, {"origin_in_a", test_origin_in_a},
      {"origin_in_b", test_origin_in_b}, {"origin_after_code", test_origin_after_code},
      {"enable_again", test_enable_again}, {"two_origins", test_two_origins},
      {"origin_delay", test_origin_delay}, {"origin_shrink", test_origin_shrink}};
  run_test(tests, test, bench);
  note("%llu launches, %llu boundaries, %llu skips, %llu lost-lock, %llu ref faults",
       (unsigned long long)bench.launches, (unsigned long long)bench.boundaries,
       (unsigned long long)bench.skips, (unsigned long long)bench.lost_events,
       (unsigned long long)bench.ref_events);
  check(bench.launches > 0 || test == "ref", "no launch seen");
  bench.finish(sim_errors().count ? 1 : 0);
  return 0;
}
