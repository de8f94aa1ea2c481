#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "mth_model.h"
#include "mth_model_stage.h"

namespace mth {

// tables

void STables::write_bitmap(unsigned fiber, unsigned word, uint32_t value) {
  if (fiber < FIBER_MAX && word < bitmap[fiber].size()) bitmap[fiber][word] = value;
}

void STables::write_sensor(unsigned fiber, unsigned index, uint32_t value) {
  if (fiber >= FIBER_MAX || index >= SENSOR_MAX) return;
  sensor[fiber][index].first = value & (REFLECTOR_MAX - 1);
  sensor[fiber][index].second = (value >> 16) & (REFLECTOR_MAX - 1);
}

bool STables::write_sensors(unsigned fiber, uint32_t value) {
  unsigned count = value & 0x1ff;
  if (fiber >= FIBER_MAX || count > SENSOR_MAX) return false;
  sensors[fiber] = count;
  return true;
}

uint32_t STables::sensor_word(unsigned fiber, unsigned index) const {
  const Sensor &entry = sensor[fiber][index];
  return (entry.first & (REFLECTOR_MAX - 1)) | ((entry.second & (REFLECTOR_MAX - 1)) << 16);
}

bool STables::marked(unsigned fiber, unsigned bin) const {
  if (fiber >= FIBER_MAX || bin >= static_cast<unsigned>(S_MAX_BINS)) return false;
  return (bitmap[fiber][bin / BITMAP_WORD_BINS] >> (bin % BITMAP_WORD_BINS)) & 1;
}

void STables::mark(unsigned fiber, unsigned bin, bool on) {
  if (fiber >= FIBER_MAX || bin >= static_cast<unsigned>(S_MAX_BINS)) return;
  uint32_t bit = uint32_t{1} << (bin % BITMAP_WORD_BINS);
  uint32_t &word = bitmap[fiber][bin / BITMAP_WORD_BINS];
  word = on ? (word | bit) : (word & ~bit);
}

void STables::set_sensor(unsigned fiber, unsigned index, unsigned first, unsigned second) {
  write_sensor(fiber, index, (first & 0x1ff) | ((second & 0x1ff) << 16));
}

static bool fiber_enabled(const Config &config, unsigned fiber) {
  return fiber < static_cast<unsigned>(fiber_count(Variant::S)) &&
         ((config.fiber_enable >> fiber) & 1);
}

unsigned STables::outputs(const Config &config) const {
  unsigned count = 0;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++)
    if (fiber_enabled(config, fiber)) count += sensors[fiber];
  return count;
}

// reflector selection, the same in A and B

Reflectors select_reflectors(const STables &tables, const Config &config) {
  Reflectors reflectors;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    if (!fiber_enabled(config, fiber)) continue;
    for (unsigned bin = 0; bin < config.bins; bin++) {
      if (!tables.marked(fiber, bin)) continue;
      if (reflectors.marks[fiber] == static_cast<unsigned>(REFLECTOR_MAX)) {
        reflectors.overflow = true;
        continue;
      }
      reflectors.bins[fiber].push_back(bin);
      reflectors.marks[fiber]++;
    }
  }
  return reflectors;
}

// bit-true model

std::vector<ReflectorSum> BitModel::reflector_sums(const ShotTrace &a, const ShotTrace &b,
                                                   const Reflectors &reflectors,
                                                   const PairControl &control,
                                                   const Config &config) const {
  std::vector<ReflectorSum> sums;
  std::array<unsigned, FIBER_MAX> next{};
  for (unsigned bin = 0; bin < config.bins; bin++) {
    for (unsigned fiber = 0; fiber < FIBER_MAX && fiber < a.bins.size(); fiber++) {
      unsigned index = next[fiber];
      if (index >= reflectors.marks[fiber] || reflectors.bins[fiber][index] != bin) continue;
      ReflectorSum sum;
      sum.fiber = fiber;
      sum.index = index;
      sum.bin = bin;
      sum.sum = pair_add(a.bins[fiber][bin], b.bins[fiber][bin], control.phasor_re,
                         control.phasor_im);
      sums.push_back(sum);
      next[fiber]++;
    }
  }
  return sums;
}

std::vector<SensorOut> BitModel::walk(const std::vector<ReflectorSum> &sums,
                                      const Reflectors &reflectors, const STables &tables,
                                      const Config &config) const {
  // the reflector store, normalized in phase_vector
  std::vector<Cplx> store(FIBER_MAX * REFLECTOR_MAX);
  std::vector<bool> written(FIBER_MAX * REFLECTOR_MAX, false);
  for (const ReflectorSum &sum : sums) {
    unsigned address = sum.fiber * REFLECTOR_MAX + sum.index;
    store[address] = sum.sum;
    written[address] = true;
  }

  std::vector<SensorOut> outputs;
  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    if (!fiber_enabled(config, fiber)) continue;
    for (unsigned sensor = 0; sensor < tables.sensors[fiber]; sensor++) {
      SensorOut out;
      out.fiber = fiber;
      out.sensor = sensor;
      out.first = tables.sensor[fiber][sensor].first;
      out.second = tables.sensor[fiber][sensor].second;
      out.invalid =
          out.first >= reflectors.marks[fiber] || out.second >= reflectors.marks[fiber];
      if (out.invalid) {
        out.out.fade = true;
      } else {
        unsigned first = fiber * REFLECTOR_MAX + out.first;
        unsigned second = fiber * REFLECTOR_MAX + out.second;
        if (!written[first] || !written[second])
          throw std::runtime_error("sensor reads a reflector without a sum");
        out.out = phase_vector({store[first]}, {store[second]}, config.fade);
      }
      outputs.push_back(out);
    }
  }
  return outputs;
}

Frame BitModel::pack_sensors(const std::vector<SensorOut> &outputs, const PairControl &control,
                             const Config &config, bool overflow) {
  std::vector<UnwrapIn> inputs;
  for (const SensorOut &sensor : outputs) inputs.push_back({sensor.index(), &sensor.out, sensor.invalid});
  return unwrap(inputs, FIBER_MAX * SENSOR_MAX, !outputs.empty(), control, config,
                overflow ? FLAG_REFLECTOR_OVERFLOW : 0);
}

Frame BitModel::sensor_frame(const SampleSource &source, const PairControl &control,
                             const Config &config, const STables &tables, SensorTrace *trace) {
  if (variant_ != Variant::S) throw std::runtime_error("sensor frames exist in S only");
  SensorTrace local;
  SensorTrace &pair = trace ? *trace : local;
  pair.a = shot(source, control.a, config);
  pair.b = shot(source, control.b, config);
  pair.reflectors = select_reflectors(tables, config);
  pair.sums = reflector_sums(pair.a, pair.b, pair.reflectors, control, config);
  pair.sensors = walk(pair.sums, pair.reflectors, tables, config);
  return pack_sensors(pair.sensors, control, config, pair.reflectors.overflow);
}

// double model

SensorReference DoubleModel::sensors(const std::vector<std::vector<CplxD>> &bins,
                                     const Reflectors &reflectors, const STables &tables,
                                     const Config &config) const {
  SensorReference reference;
  for (unsigned fiber = 0; fiber < FIBER_MAX && fiber < bins.size(); fiber++) {
    double total = 0.0;
    for (unsigned bin : reflectors.bins[fiber]) {
      reference.sums[fiber].push_back(bins[fiber][bin]);
      total += std::abs(bins[fiber][bin]);
    }
    if (!reflectors.bins[fiber].empty())
      reference.mean_amplitude[fiber] = total / reflectors.bins[fiber].size();
  }

  for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++) {
    if (!fiber_enabled(config, fiber)) continue;
    for (unsigned sensor = 0; sensor < tables.sensors[fiber]; sensor++) {
      SensorDouble out;
      out.fiber = fiber;
      out.sensor = sensor;
      unsigned first = tables.sensor[fiber][sensor].first;
      unsigned second = tables.sensor[fiber][sensor].second;
      out.invalid = first >= reflectors.marks[fiber] || second >= reflectors.marks[fiber];
      if (!out.invalid) {
        CplxD x_first = reference.sums[fiber][first];
        CplxD x_second = reference.sums[fiber][second];
        CplxD product = std::conj(x_first) * x_second;
        out.out = {std::arg(product), std::abs(product)};
        out.amplitude_first = std::abs(x_first);
        out.amplitude_second = std::abs(x_second);
      }
      reference.sensors.push_back(out);
    }
  }
  return reference;
}

SensorReference DoubleModel::sensors(const SampleSource &source, const PairControl &control,
                                     const Config &config, const STables &tables) const {
  if (variant_ != Variant::S) throw std::runtime_error("sensor outputs exist in S only");
  return sensors(pair_bins(source, control, config), select_reflectors(tables, config), tables,
                 config);
}

}  // namespace mth
