#pragma once

#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

// fields of the packed cfg_t and shot_t of mth_pkg, from the most significant end
struct Field {
  const char *name;
  int width;
};

inline const std::vector<Field> CFG_FIELDS = {
    {"epoch", 8},           {"layout_epoch", 8},     {"code_log2", 4},       {"bin_count", 16},
    {"bin_offset", 16},     {"round_trip", 16},      {"guard", 8},           {"gauge", 5},
    {"fiber_enable", 8},    {"fade_threshold", 16},  {"accumulate", 1},      {"highpass", 1},
    {"highpass_shift", 4},  {"mod_delay", 16},       {"search_window", 8},   {"lock_window", 8},
    {"jump_tolerance", 8},  {"miss_limit", 4},       {"energy_min", 16},     {"peak_min", 16},
    {"clip_max", 10},       {"carrier_kp", 4},       {"carrier_ki", 4},      {"timing_gain", 4},
    {"timing_hysteresis", 3}, {"laser_enable", 1},   {"laser_bandwidth", 4}, {"laser_gain", 12},
    {"aux_min", 12},        {"laser_average", 4},   {"decimate_pairs", 9},  {"decimate_bins", 5},
    {"event_enable", 1},    {"event_zone", 4},      {"event_limit", 7}};

inline const std::vector<Field> SHOT_FIELDS = {
    {"first", 1},        {"after_a", 1},
    {"pps_failed", 1},   {"ref_failed", 1},  {"shot", 32},      {"pair", 32},   {"code_b", 1},
    {"launch_time", 64}, {"held_delay", 16}, {"held_freq", 24}, {"unlocked", 1},
    {"laser_apply", 1},  {"period_index", 8}, {"period_end", 1}};

// fields of the packed frame_ctx_t and header_t, from the most significant end
inline const std::vector<Field> FRAME_CTX_FIELDS = {
    {"pair", 32},           {"event_enable", 1}, {"event_zone", 4},  {"event_limit", 7},
    {"shot", 32},           {"epoch", 8},    {"layout_epoch", 8},   {"bin_count", 16},
    {"gauge", 5},           {"fiber_enable", 8}, {"fade_threshold", 16}, {"accumulate", 1},
    {"highpass", 1},        {"highpass_shift", 4}, {"emit", 1},       {"decimate_pairs", 1},
    {"decimate_bins", 5}};

inline const std::vector<Field> HEADER_FIELDS = {
    {"pair", 32},      {"flags", 16},   {"outputs", 16},      {"seconds", 32},   {"ticks", 32},
    {"epoch", 8},      {"layout_epoch", 8}, {"held_delay", 16}, {"freq", 32},     {"phase_a", 16},
    {"phase_b", 16},   {"phasor_re", 16}, {"phasor_im", 16},  {"span_pairs", 12}};

inline int total_width(const std::vector<Field> &fields) {
  int width = 0;
  for (const Field &field : fields) width += field.width;
  return width;
}

// lsb of a field in a struct whose own lsb is base
inline int field_lsb(const std::vector<Field> &fields, int base, const char *name) {
  int lsb = base + total_width(fields);
  for (const Field &field : fields) {
    lsb -= field.width;
    if (std::string(field.name) == name) return lsb;
  }
  std::printf("FAIL: no field %s\n", name);
  std::exit(1);
}
