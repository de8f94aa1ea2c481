#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "sim_check.h"

// +NAME=VALUE on the command line of a case
inline std::string plusarg_text(int argc, char **argv, const char *name, const std::string &fallback = "") {
  std::string key = std::string("+") + name + "=";
  std::string value = fallback;
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], key.c_str(), key.size()) == 0) value = argv[index] + key.size();
  }
  return value;
}

inline uint64_t plusarg_number(int argc, char **argv, const char *name, uint64_t fallback) {
  std::string text = plusarg_text(argc, argv, name);
  return text.empty() ? fallback : std::stoull(text);
}

// +NAME alone
inline bool plusarg_flag(int argc, char **argv, const char *name) {
  std::string flag = std::string("+") + name;
  for (int index = 1; index < argc; index++) {
    if (flag == argv[index]) return true;
  }
  return false;
}

// the test of that name, or a failed case when there is none
template <class Bench>
void run_test(const std::map<std::string, void (*)(Bench &)> &tests, const std::string &name, Bench &bench) {
  auto found = tests.find(name);
  if (found != tests.end()) {
    found->second(bench);
  } else {
    check(false, "unknown test '%s'", name.c_str());
  }
}

// the final blocks of the model, then the verdict of the case from its error
// count, as its exit code
template <class Top>
int end_case(Top &top) {
  top.final();
  if (sim_errors().count) {
    std::printf("FAIL: %llu errors\n", (unsigned long long)sim_errors().count);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

// one more clock in the error log; a case that runs past its watchdog fails at once
inline void count_clock(uint64_t &cycle, uint64_t watchdog) {
  cycle++;
  sim_errors().cycle = cycle;
  if (cycle <= watchdog) return;
  check(false, "watchdog: %llu clocks", (unsigned long long)cycle);
  std::printf("FAIL\n");
  std::exit(1);
}

// one clock of a bench that reads the outputs of each rising edge before the
// falling one
template <class Top, class Read>
void clock_and_read(Top &top, Read &&read, uint64_t &cycle, uint64_t watchdog) {
  top.i_clk = 1;
  top.eval();
  read();
  top.i_clk = 0;
  top.eval();
  count_clock(cycle, watchdog);
}

// eight clocks in reset from the inputs set so far, then the first clock after it
template <class Top, class Tick>
void leave_reset(Top &top, Tick &&tick) {
  top.eval();
  for (int step = 0; step < 8; step++) tick();
  top.i_rst_n = 1;
  tick();
}
