#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <random>
#include <utility>
#include <vector>

#include "bits.h"
#include "sim_check.h"

// model of the mth_phase page, shared by the D and S benches

struct FrameCtx {
  uint32_t shot = 0;
  uint8_t epoch = 0, layout = 0;
  uint16_t bins = 2;
  uint8_t gauge = 1;
  uint8_t fibers = 3;
  uint16_t fade = 0;
  bool accumulate = false, highpass = false;
  uint8_t highpass_shift = 0;
  bool emit = true, decimate_pairs = false;
  uint8_t decimate_bins = 1;

  bool operator==(const FrameCtx &other) const {
    return shot == other.shot && epoch == other.epoch && layout == other.layout && bins == other.bins &&
           gauge == other.gauge && fibers == other.fibers && fade == other.fade &&
           accumulate == other.accumulate && highpass == other.highpass &&
           highpass_shift == other.highpass_shift && emit == other.emit &&
           decimate_pairs == other.decimate_pairs && decimate_bins == other.decimate_bins;
  }
};

// frame_ctx_t from the most significant field
constexpr int CTX_BITS = 106;

inline std::vector<std::pair<int, uint64_t>> ctx_fields(const FrameCtx &ctx) {
  return {{32, ctx.shot},      {8, ctx.epoch},          {8, ctx.layout},       {16, ctx.bins},
          {5, ctx.gauge},      {8, ctx.fibers},         {16, ctx.fade},        {1, ctx.accumulate},
          {1, ctx.highpass},   {4, ctx.highpass_shift}, {1, ctx.emit},         {1, ctx.decimate_pairs},
          {5, ctx.decimate_bins}};
}

template <typename W>
void write_ctx(W &wide, const FrameCtx &ctx) {
  for (int word = 0; word < 4; word++) wide[word] = 0;
  int position = CTX_BITS;
  for (auto &field : ctx_fields(ctx)) {
    position -= field.first;
    put_bits(wide, position, field.first, field.second);
  }
}

template <typename W>
FrameCtx read_ctx(const W &wide) {
  std::vector<uint64_t> values;
  int position = CTX_BITS;
  for (auto &field : ctx_fields(FrameCtx())) {
    position -= field.first;
    values.push_back(get_bits(wide, position, field.first));
  }
  FrameCtx ctx;
  ctx.shot = uint32_t(values[0]);
  ctx.epoch = uint8_t(values[1]);
  ctx.layout = uint8_t(values[2]);
  ctx.bins = uint16_t(values[3]);
  ctx.gauge = uint8_t(values[4]);
  ctx.fibers = uint8_t(values[5]);
  ctx.fade = uint16_t(values[6]);
  ctx.accumulate = values[7];
  ctx.highpass = values[8];
  ctx.highpass_shift = uint8_t(values[9]);
  ctx.emit = values[10];
  ctx.decimate_pairs = values[11];
  ctx.decimate_bins = uint8_t(values[12]);
  return ctx;
}

inline int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

inline int64_t rnd(int64_t magnitude, int shift) { return ((2 * magnitude >> shift) + 1) >> 1; }
inline int64_t signed_rnd(int64_t value, int shift) {
  return value < 0 ? -rnd(-value, shift) : rnd(value, shift);
}

struct Normalized {
  int64_t re = 0, im = 0;
  int shift = 0;
};

inline Normalized normalize(int64_t re, int64_t im) {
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
  bool invalid = false;
  int index = 0;
  FrameCtx ctx;
};

// conj(a) * n with the exponent of the page
struct Quad {
  int64_t re = 0, im = 0;
  int exponent = 0;
};

inline Quad conj_product(const Normalized &a, const Normalized &n) {
  Quad q;
  q.re = a.re * n.re + a.im * n.im;
  q.im = a.re * n.im - a.im * n.re;
  q.exponent = a.shift + n.shift;
  return q;
}

inline Output vector_out(int64_t z_re, int64_t z_im, int exponent, uint16_t fade) {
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

// stimulus of both benches

constexpr int SUM_BITS = 26;

// a sum of any size up to SUM_BITS, zero included
inline int64_t random_value(std::mt19937_64 &random) {
  int bits = int(random() % (SUM_BITS + 1));
  if (bits == 0) return 0;
  int64_t limit = int64_t(1) << (bits - 1);
  return int64_t(random() % uint64_t(2 * limit)) - limit;
}

// context fields for the clocks in which the context has no meaning
inline FrameCtx noise_ctx(std::mt19937_64 &random) {
  FrameCtx noise;
  noise.shot = uint32_t(random());
  noise.epoch = uint8_t(random());
  noise.layout = uint8_t(random());
  noise.bins = uint16_t(random());
  noise.gauge = uint8_t(random() % 32);
  noise.fibers = uint8_t(random());
  noise.fade = uint16_t(random());
  noise.emit = random() & 1;
  noise.decimate_pairs = random() & 1;
  noise.decimate_bins = uint8_t(random() % 32);
  return noise;
}
