#include <algorithm>
#include <cmath>

#include "mth_model.h"

namespace mth {

namespace {

std::vector<double> radians(const std::vector<PhaseOut> &outputs) {
  std::vector<double> phases;
  for (const PhaseOut &out : outputs) phases.push_back(out.phase * 2.0 * M_PI / (1 << PHASE_W));
  return phases;
}

}  // namespace

const char *selection_name(Selection selection) {
  return selection == Selection::OUTPUTS ? "output magnitude" : "bin amplitudes";
}

void AccuracyTally::add(const Accuracy &accuracy) {
  square += accuracy.rms_rad * accuracy.rms_rad * accuracy.used;
  used += accuracy.used;
  max_rad = std::max(max_rad, accuracy.max_rad);
  rms_rad.push_back(accuracy.rms_rad);
}

double AccuracyTally::rms() const { return used ? std::sqrt(square / used) : 0.0; }

double AccuracyTally::largest() const {
  return rms_rad.empty() ? 0.0 : *std::max_element(rms_rad.begin(), rms_rad.end());
}

double AccuracyTally::median() const {
  if (rms_rad.empty()) return 0.0;
  std::vector<double> sorted = rms_rad;
  std::sort(sorted.begin(), sorted.end());
  size_t middle = sorted.size() / 2;
  return sorted.size() % 2 ? sorted[middle] : (sorted[middle - 1] + sorted[middle]) / 2.0;
}

unsigned AccuracyTally::at_or_above(double bound) const {
  unsigned count = 0;
  for (double value : rms_rad) count += !(value < bound);
  return count;
}

std::vector<bool> select_outputs(const std::vector<DoubleOut> &reference,
                                 const std::vector<std::vector<double>> &amplitudes,
                                 const Config &config, Variant variant, Selection selection,
                                 double fraction) {
  int fibers = fiber_count(variant);

  // fiber and first bin of every output, output-major, enabled fibers
  // ascending; an output sums the products of K bins from its first
  unsigned group = config.decimate_bins ? config.decimate_bins : 1;
  unsigned count = config.bins > config.gauge ? (config.bins - config.gauge) / group : 0;
  std::vector<int> fiber_of;
  std::vector<unsigned> bin_of;
  for (unsigned output = 0; output < count; output++) {
    for (int fiber = 0; fiber < fibers; fiber++) {
      if (!((config.fiber_enable >> fiber) & 1)) continue;
      fiber_of.push_back(fiber);
      bin_of.push_back(output * group);
    }
  }
  if (fiber_of.size() != reference.size()) return {};

  std::vector<bool> selected(reference.size(), false);
  std::vector<double> mean(fibers, 0.0);
  if (selection == Selection::OUTPUTS) {
    std::vector<unsigned> count(fibers, 0);
    for (size_t output = 0; output < reference.size(); output++) {
      mean[fiber_of[output]] += reference[output].magnitude;
      count[fiber_of[output]]++;
    }
    for (int fiber = 0; fiber < fibers; fiber++)
      if (count[fiber]) mean[fiber] /= count[fiber];
    for (size_t output = 0; output < reference.size(); output++)
      selected[output] = reference[output].magnitude > fraction * mean[fiber_of[output]];
    return selected;
  }

  // mean over every bin of the fiber in the frame
  if (static_cast<int>(amplitudes.size()) < fibers) return {};
  for (int fiber = 0; fiber < fibers; fiber++) {
    if (amplitudes[fiber].size() < config.bins) continue;
    for (unsigned bin = 0; bin < config.bins; bin++) mean[fiber] += amplitudes[fiber][bin];
    mean[fiber] /= config.bins;
  }
  for (size_t output = 0; output < reference.size(); output++) {
    const std::vector<double> &amplitude = amplitudes[fiber_of[output]];
    if (amplitude.size() < config.bins) continue;
    double limit = fraction * mean[fiber_of[output]];
    // with K above 1 every bin of the K products must pass
    bool above = true;
    for (unsigned bin = bin_of[output]; bin < bin_of[output] + group; bin++)
      above = above && amplitude[bin] > limit && amplitude[bin + config.gauge] > limit;
    selected[output] = above;
  }
  return selected;
}

std::vector<bool> select_sensors(const SensorReference &reference, Selection selection,
                                 double fraction) {
  std::array<double, FIBER_MAX> mean = reference.mean_amplitude;
  if (selection == Selection::OUTPUTS) {
    std::array<unsigned, FIBER_MAX> count{};
    mean.fill(0.0);
    for (const SensorDouble &sensor : reference.sensors) {
      if (sensor.invalid) continue;
      mean[sensor.fiber] += sensor.out.magnitude;
      count[sensor.fiber]++;
    }
    for (unsigned fiber = 0; fiber < FIBER_MAX; fiber++)
      if (count[fiber]) mean[fiber] /= count[fiber];
  }
  std::vector<bool> selected;
  for (const SensorDouble &sensor : reference.sensors) {
    double limit = fraction * mean[sensor.fiber];
    if (sensor.invalid)
      selected.push_back(false);
    else if (selection == Selection::OUTPUTS)
      selected.push_back(sensor.out.magnitude > limit);
    else
      selected.push_back(sensor.amplitude_first > limit && sensor.amplitude_second > limit);
  }
  return selected;
}

Accuracy phase_accuracy(const std::vector<double> &measured,
                        const std::vector<DoubleOut> &reference,
                        const std::vector<bool> &selected) {
  Accuracy result;
  if (measured.size() != reference.size() || selected.size() != reference.size()) return result;
  result.total = static_cast<unsigned>(reference.size());
  double square = 0.0;
  for (size_t index = 0; index < reference.size(); index++) {
    if (!selected[index]) continue;
    double error = std::remainder(measured[index] - reference[index].phase, 2.0 * M_PI);
    square += error * error;
    result.max_rad = std::max(result.max_rad, std::fabs(error));
    result.used++;
  }
  if (result.used) result.rms_rad = std::sqrt(square / result.used);
  return result;
}

Accuracy phase_accuracy(const std::vector<PhaseOut> &bit_true,
                        const std::vector<DoubleOut> &reference,
                        const std::vector<std::vector<double>> &amplitudes, const Config &config,
                        Variant variant, Selection selection, double fraction) {
  std::vector<bool> selected =
      select_outputs(reference, amplitudes, config, variant, selection, fraction);
  return phase_accuracy(radians(bit_true), reference, selected);
}

Accuracy sensor_accuracy(const std::vector<PhaseOut> &bit_true,
                         const SensorReference &reference, Selection selection, double fraction) {
  std::vector<DoubleOut> outputs;
  for (const SensorDouble &sensor : reference.sensors) outputs.push_back(sensor.out);
  return phase_accuracy(radians(bit_true), outputs,
                        select_sensors(reference, selection, fraction));
}

Accuracy sensor_accuracy(const std::vector<SensorOut> &bit_true,
                         const SensorReference &reference, Selection selection, double fraction) {
  std::vector<PhaseOut> phases;
  for (size_t index = 0; index < bit_true.size(); index++) {
    // a walk that differs in order or validity measures nothing
    if (index >= reference.sensors.size() ||
        bit_true[index].fiber != reference.sensors[index].fiber ||
        bit_true[index].sensor != reference.sensors[index].sensor ||
        bit_true[index].invalid != reference.sensors[index].invalid) {
      Accuracy mismatch;
      mismatch.total = static_cast<unsigned>(reference.sensors.size());
      return mismatch;
    }
    phases.push_back(bit_true[index].out);
  }
  return sensor_accuracy(phases, reference, selection, fraction);
}

}  // namespace mth
