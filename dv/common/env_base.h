#pragma once

#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vmth_top.h"
#include "axi_lite_host.h"
#include "axi_mem_slave.h"
#include "mth_regs.h"
#include "optics.h"
#include "sim_check.h"
#include "verilated.h"

constexpr uint64_t REFERENCE_PERIOD = 48;

// registers of release 1.1, for a register header that predates them
#ifndef MTH_LASER_STATUS
#define MTH_LASER_STATUS 0x0034u
#endif
#ifndef MTH_LASER_FREQ
#define MTH_LASER_FREQ 0x0038u
#endif
#ifndef MTH_BANK_LASER
#define MTH_BANK_LASER 0x3Cu
#endif

// and of release 1.2
#ifndef MTH_BANK_LASER_AVERAGE
#define MTH_BANK_LASER_AVERAGE 0x80u
#endif

// and of release 1.4
#ifndef MTH_EVENT_BASE_LO
#define MTH_EVENT_BASE_LO 0x0068u
#endif
#ifndef MTH_EVENT_BASE_HI
#define MTH_EVENT_BASE_HI 0x006Cu
#endif
#ifndef MTH_EVENT_RECORDS
#define MTH_EVENT_RECORDS 0x0070u
#endif
#ifndef MTH_EVENT_PRODUCER
#define MTH_EVENT_PRODUCER 0x0074u
#endif
#ifndef MTH_EVENT_CONSUMER
#define MTH_EVENT_CONSUMER 0x0078u
#endif
#ifndef MTH_BANK_EVENT
#define MTH_BANK_EVENT 0x8Cu
#endif
#ifndef MTH_THRESHOLD
#define MTH_THRESHOLD(f, z) (0x0400u + 256u * (f) + 4u * (z))
#endif

enum Event {
  EV_FRAME = MTH_EV_FRAME,
  EV_REF_FAULT = MTH_EV_REF_FAULT,
  EV_LOST_LOCK = MTH_EV_LOST_LOCK,
  EV_LAUNCH_SKIP = MTH_EV_LAUNCH_SKIP,
  EV_MISSING = MTH_EV_MISSING,
  EV_CLIPPED = MTH_EV_CLIPPED,
  EV_JUMP = MTH_EV_JUMP,
  EV_UNLOCKED = MTH_EV_UNLOCKED,
  EV_B_WITHOUT_A = MTH_EV_B_WITHOUT_A,
  EV_A_WITHOUT_B = MTH_EV_A_WITHOUT_B,
  EV_RING_FULL = MTH_EV_RING_FULL,
  EV_OVERFLOW = MTH_EV_OVERFLOW,
  EV_WRITE_ERROR = MTH_EV_WRITE_ERROR,
  EV_LASER = 13,
  EV_EVENT_GROUP = 14,
  EV_EVENT_ERROR = 15,
  EV_EVENT_LIMIT = 16,
  EV_COUNT = 17
};

inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return int64_t(value ^ sign) - int64_t(sign);
}

// PPS and 10 MHz sources. PPS pulses come every pps_period clocks from
// pps_first (none when the period is 0), each one movable or missing, and
// a case may schedule more edges of its own.
struct TimingSources {
  uint64_t pps_first = 3000;
  uint64_t pps_period = 0;
  uint64_t pps_width = 20;
  std::map<uint64_t, int64_t> pps_shift;  // pulse index to clocks late
  std::set<uint64_t> pps_missing;
  std::vector<uint64_t> pps_scheduled;
  std::vector<uint64_t> pps_edges;  // every rising edge driven

  uint64_t tick_phase = 7;
  std::map<uint64_t, int64_t> tick_shift;  // edge index to clocks late
  std::set<uint64_t> tick_missing;

  uint64_t tick_edge(uint64_t index) const {
    auto shift = tick_shift.find(index);
    return tick_phase + index * REFERENCE_PERIOD + (shift == tick_shift.end() ? 0 : shift->second);
  }

  uint64_t pps_edge(uint64_t index) const {
    auto shift = pps_shift.find(index);
    return pps_first + index * pps_period + (shift == pps_shift.end() ? 0 : shift->second);
  }

  // first nominal pulse index whose edge is at or after cycle
  uint64_t next_pps_index(uint64_t cycle) const {
    if (cycle <= pps_first) return 0;
    return (cycle - pps_first + pps_period - 1) / pps_period;
  }

  bool pps_level(uint64_t cycle) const {
    for (uint64_t edge : pps_scheduled)
      if (cycle >= edge && cycle < edge + pps_width) return true;
    if (pps_period == 0 || cycle + 4 < pps_first) return false;
    uint64_t base = (cycle + 4 - pps_first) / pps_period;
    for (uint64_t index = base > 0 ? base - 1 : 0; index <= base + 1; index++) {
      if (pps_missing.count(index)) continue;
      uint64_t edge = pps_edge(index);
      if (cycle >= edge && cycle < edge + pps_width) return true;
    }
    return false;
  }

  bool tick_level(uint64_t cycle) const {
    if (cycle < tick_phase) return false;
    uint64_t index = (cycle - tick_phase) / REFERENCE_PERIOD;
    for (uint64_t edge_index = index > 0 ? index - 1 : 0; edge_index <= index + 1; edge_index++) {
      if (tick_missing.count(edge_index)) continue;
      uint64_t edge = tick_edge(edge_index);
      if (cycle >= edge && cycle < edge + REFERENCE_PERIOD / 2) return true;
    }
    return false;
  }
};

// launch as seen on o_ao_gate and o_code_bit
struct Launch {
  uint64_t cycle = 0;
  uint64_t clocks = 0;
  std::vector<uint8_t> bits;
  bool finished = false;
};

// The block on its ports: clock, reset, timing sources, converter lanes from
// the optics model, the control host and the memory. Harnesses add their
// own monitors and host behaviour on top.
class EnvBase {
 public:
  EnvBase(VerilatedContext *context, uint64_t seed, Layout layout, uint64_t clocks_per_second)
      : seed(seed),
        context_(context),
        top(new Vmth_top(context, "top")),
        host(top.get(), [this] { tick(); }),
        mem(top.get(), seed * 7 + 1),
        optics(seed * 13 + 5, layout) {
    // +order= sets when the memory takes each address against its data
    std::string order_text = context->commandArgsPlusMatch("order=");
    if (!order_text.empty()) order_text = order_text.substr(7);
    SlaveOrder order = SlaveOrder::ADDRESS_FIRST;
    check(parse_order(order_text, order), "unknown slave order '%s'", order_text.c_str());
    mem.order.set_order(order);
    if (order != SlaveOrder::ADDRESS_FIRST) std::printf("memory slave order %s\n", order_name(order));
    top->i_rst_n = 0;
    top->i_clk = 0;
    top->i_pps = 0;
    top->i_ref_tick = 0;
    for (int word = 0; word < 4; word++) top->i_lane[word] = 0;
    sources.pps_period = clocks_per_second;
  }

  // a run under another order must have seen it: data ahead of an address,
  // and under the mixed order every kind of burst
  virtual ~EnvBase() {
    top->final();
    const WriteOrder &order = mem.order;
    if (order.order() == SlaveOrder::ADDRESS_FIRST) return;
    std::printf("memory slave %s\n", order.summary().c_str());
    check(order.bursts_early() > 0, "no burst had data ahead of its address");
    if (order.order() == SlaveOrder::MIXED)
      check(order.bursts(SlaveOrder::ADDRESS_FIRST) && order.bursts(SlaveOrder::AFTER_FIRST_BEAT) &&
                order.bursts(SlaveOrder::AFTER_LAST_BEAT),
            "mixed order without every kind of burst");
  }

  // one clock: inputs of this clock are set, the low phase settles, the
  // monitors look at the handshakes, then the rising edge
  void tick() {
    sim_errors().cycle = cycle;
    top->i_clk = 0;
    top->eval();

    // the ports are quiet in every clock with i_rst_n low, the first included,
    // and in the clock in which it returns high
    bool quiet = rst_low_ || rst_low_previous_;
    if (quiet)
      check(!top->o_code_bit && !top->o_ao_gate && !top->o_irq,
            "reset: code_bit %d ao_gate %d irq %d", top->o_code_bit, top->o_ao_gate, top->o_irq);
    host.sample(quiet);
    mem.sample(quiet, cycle);
    monitor_launch();
    monitor(rst_low_);
    if (!top->o_ao_gate) check(!top->o_code_bit, "code bit high with the gate low");
    if (on_clock) on_clock();

    top->i_clk = 1;
    top->eval();
    check(!context_->gotError(), "simulator reported an error (assertion)");
    if (!stop_on_error) {
      context_->gotError(false);
      context_->gotFinish(false);
    }
    if (context_->gotError() || context_->gotFinish()) abort_run("assertion or $finish");
    cycle++;
    if (cycle >= watchdog) {
      check(false, "watchdog: %llu clocks", (unsigned long long)watchdog);
      abort_run("watchdog");
    }

    // inputs of the next clock
    rst_low_previous_ = rst_low_;
    if (rst_low_) {
      host.reset();
      mem.reset();
    } else {
      host.drive();
      mem.drive(cycle);
    }
    top->i_pps = sources.pps_level(cycle);
    top->i_ref_tick = sources.tick_level(cycle);
    if (top->i_pps && !pps_previous_) sources.pps_edges.push_back(cycle);
    pps_previous_ = top->i_pps;
    drive_lanes();
    if (!rst_low_) between_clocks();
  }

  void run(uint64_t clocks) {
    for (uint64_t index = 0; index < clocks; index++) tick();
  }

  void run_until(uint64_t target) {
    while (cycle < target) tick();
  }

  // reset held for some clocks; the interconnect and memory reset with it
  void reset(uint64_t clocks = 8) {
    rst_low_ = true;
    top->i_rst_n = 0;
    host.reset();
    mem.reset();
    run(clocks);
    rst_low_ = false;
    top->i_rst_n = 1;
    release_cycle = cycle;
    launch_active_ = false;
    released();
    run(1);
  }

  uint32_t read(uint32_t addr) { return host.read(addr); }
  uint32_t write(uint32_t addr, uint32_t data) { return host.write(addr, data); }
  void write_ok(uint32_t addr, uint32_t data) {
    uint32_t resp = host.write(addr, data);
    check(resp == AXI_OKAY, "write 0x%04x = 0x%08x answered %u", addr, data, resp);
  }
  void stage(uint32_t offset, uint32_t value) { write_ok(MTH_STAGING + offset, value); }
  uint32_t count(int event) { return read(MTH_COUNT(event)); }

  // ring registers, which take writes only with ENABLE 0 and the DMA idle
  void ring_setup(uint64_t base, uint32_t slots, uint32_t pages) {
    ring_base = base;
    ring_slots = slots;
    ring_pages = pages;
    write_ok(MTH_RING_BASE_LO, uint32_t(base));
    write_ok(MTH_RING_BASE_HI, uint32_t(base >> 32));
    write_ok(MTH_RING_SLOTS, slots);
    write_ok(MTH_RING_SLOT_PAGES, pages);
    consumer = 0;
  }

  uint64_t slot_bytes() const { return uint64_t(ring_pages) * 4096; }
  uint64_t slot_address(uint32_t slot) const { return ring_base + slot * slot_bytes(); }

  std::vector<uint32_t> counts() {
    std::vector<uint32_t> values;
    for (int event = 0; event < EV_COUNT; event++) values.push_back(count(event));
    return values;
  }

  void print_counts(const char *label) {
    std::vector<uint32_t> values = counts();
    std::string line;
    for (int event = 0; event < EV_COUNT; event++)
      line += " " + std::to_string(event) + ":" + std::to_string(values[event]);
    note("%s counters%s", label, line.c_str());
  }

  uint64_t seed;
  VerilatedContext *context_;
  std::unique_ptr<Vmth_top> top;
  AxiLiteHost<Vmth_top> host;
  AxiMemSlave<Vmth_top> mem;
  Optics optics;
  TimingSources sources;

  uint64_t cycle = 0;
  uint64_t watchdog = 4000000;
  bool stop_on_error = true;
  uint64_t release_cycle = 0;
  std::vector<Launch> launches;
  uint64_t ring_base = 0;
  uint32_t ring_slots = 0;
  uint32_t ring_pages = 1;
  uint32_t consumer = 0;
  std::function<void()> on_clock;

  // converter samples of every clock, by clock
  std::vector<std::array<int16_t, LANES>> samples;
  bool record_samples = false;

 protected:
  // monitors of the harness, in the low phase after the launch monitor
  virtual void monitor(bool in_reset) { (void)in_reset; }

  // state of the harness that does not outlive a reset
  virtual void released() {}

  // after the inputs of the next clock are set, where the harness may start
  // a transfer of its own
  virtual void between_clocks() {}

  [[noreturn]] void abort_run(const char *why) {
    std::printf("FAIL: run stopped (%s) after %llu errors\n", why,
                (unsigned long long)sim_errors().count);
    top->final();
    std::fflush(stdout);
    std::exit(1);
  }

 private:
  void drive_lanes() {
    int16_t lanes[LANES];
    optics.sample(cycle, lanes);
    for (int word = 0; word < 4; word++) top->i_lane[word] = 0;
    for (int lane = 0; lane < LANES; lane++) {
      uint32_t value = uint32_t(lanes[lane]) & 0x3FFF;
      int bit = 14 * lane;
      top->i_lane[bit / 32] |= value << (bit % 32);
      if (bit % 32 > 32 - 14) top->i_lane[bit / 32 + 1] |= value >> (32 - bit % 32);
    }
    if (record_samples) {
      samples.resize(cycle + 1);
      std::copy(lanes, lanes + LANES, samples[cycle].begin());
    }
  }

  void monitor_launch() {
    bool gate = top->o_ao_gate;
    bool bit = top->o_code_bit;
    optics.emit(cycle, bit, gate);
    if (gate && !launch_active_) {
      launches.push_back(Launch());
      launches.back().cycle = cycle;
      launch_active_ = true;
    }
    if (!launch_active_) return;
    if (gate) {
      launches.back().clocks++;
      launches.back().bits.push_back(bit);
    } else {
      launches.back().finished = true;
      launch_active_ = false;
    }
  }

  bool rst_low_ = true;
  bool rst_low_previous_ = false;
  bool pps_previous_ = false;
  bool launch_active_ = false;
};

// cases of a harness, each run on its own environment or, for a case that
// builds its own, with the simulator context alone. +linewidth sets the
// laser linewidth of a whole run, in place of the one the case sets.
template <class Env>
struct TestCase {
  const char *name;
  void (*run)(Env &);
  void (*run_alone)(VerilatedContext *, uint64_t);
};

template <class Env, size_t N>
int run_case(int argc, char **argv, const TestCase<Env> (&cases)[N], const char *build = "") {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string name;
  uint64_t seed = 1;
  double linewidth = -1.0;
  for (int index = 1; index < argc; index++) {
    if (!std::strncmp(argv[index], "+test=", 6)) name = argv[index] + 6;
    if (!std::strncmp(argv[index], "+seed=", 6)) seed = std::strtoull(argv[index] + 6, nullptr, 0);
    if (!std::strncmp(argv[index], "+linewidth=", 11)) linewidth = std::atof(argv[index] + 11);
  }
  const TestCase<Env> *selected = nullptr;
  for (const TestCase<Env> &test : cases)
    if (name == test.name) selected = &test;
  if (!selected) {
    std::printf("FAIL: unknown test '%s'\n", name.c_str());
    return 1;
  }

  std::printf("test %s seed %" PRIu64 "%s\n", name.c_str(), seed, build);
  if (selected->run_alone) {
    check(linewidth < 0, "case %s takes no +linewidth", name.c_str());
    selected->run_alone(context.get(), seed);
  } else {
    Env env(context.get(), seed);
    env.optics.linewidth_override = linewidth;
    if (linewidth >= 0) std::printf("laser linewidth %.0f Hz for the whole run\n", linewidth);
    selected->run(env);
    std::printf("clocks %" PRIu64 "\n", env.cycle);
  }
  if (sim_errors().count) {
    std::printf("FAIL: %s, %" PRIu64 " errors\n", name.c_str(), sim_errors().count);
    return 1;
  }
  std::printf("PASS: %s\n", name.c_str());
  return 0;
}
