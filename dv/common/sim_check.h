#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

struct SimErrors {
  uint64_t count = 0;
  uint64_t printed = 0;
  uint64_t cycle = 0;
};

inline SimErrors &sim_errors() {
  static SimErrors errors;
  return errors;
}

// keep the log short: the first 40 failures are printed, all are counted
inline void check(bool condition, const char *format, ...) {
  if (condition) return;
  SimErrors &errors = sim_errors();
  errors.count++;
  if (errors.printed++ >= 40) return;
  std::printf("ERROR @%llu: ", (unsigned long long)errors.cycle);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

inline void note(const char *format, ...) {
  std::printf("@%llu: ", (unsigned long long)sim_errors().cycle);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}
