#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <unordered_map>
#include <vector>

namespace mth_events {

constexpr int THRESHOLD_W = 14;
constexpr int ZONES = 64;
constexpr int ZONE_LAST = ZONES - 1;
constexpr int FIBERS = 8;
constexpr int LIMIT_MAX = 64;
constexpr int INCREMENT_W = 14;
constexpr int OUTPUT_W = 15;
constexpr int PAIR_W = 31;
constexpr unsigned BLOCK_RECORDS = 8;
constexpr unsigned RECORD_BYTES = 8;

// one output of a kept pair, as the trigger sees it
struct Output {
  unsigned state = 0;  // index of the unwrap state word that holds the armed bit
  unsigned fiber = 0;
  unsigned j = 0;
  int d = 0;  // -8192 to 8191
  bool fade = false;
  bool invalid = false;  // S sensor with the invalid word
};

struct PairSettings {
  uint32_t pair = 0;
  bool initialization = false;
  bool enable = false;
  unsigned zone_shift = 0;
  unsigned limit = 1;
  unsigned room = 0;  // room at admission, 0 to 64
};

struct Record {
  unsigned position = 0;  // output of the pair that made the record
  unsigned fiber = 0;
  unsigned j = 0;
  int d = 0;
  bool more = false;
  uint64_t beat = 0;
};

struct Group {
  uint32_t pair = 0;
  unsigned allowance = 0;
  unsigned triggers = 0;
  unsigned limited = 0;  // triggers counted as event 16
  bool more = false;
  std::vector<Record> records;
  std::vector<unsigned> limited_positions;
};

inline unsigned magnitude(int d) { return static_cast<unsigned>(std::abs(d)); }

inline unsigned zone_of(unsigned j, unsigned zone_shift) {
  return std::min<unsigned>(j >> zone_shift, ZONE_LAST);
}

inline uint64_t record_beat(uint32_t pair, bool more, int d, unsigned fiber, unsigned j) {
  uint64_t beat = pair & ((1u << PAIR_W) - 1);
  beat |= uint64_t(more) << 31;
  beat |= uint64_t(static_cast<unsigned>(d) & ((1u << INCREMENT_W) - 1)) << 32;
  beat |= uint64_t(fiber & 7) << 46;
  beat |= uint64_t(j & ((1u << OUTPUT_W) - 1)) << 49;
  return beat;
}

// event_t of the package, the upper word of a record
inline uint32_t event_word(const Record &record) {
  return static_cast<uint32_t>(record.beat >> 32);
}

// D body order is output-major, so with several fibers enabled the fibers
// alternate within every output
inline void d_position(unsigned count, unsigned fiber_enable, unsigned &fiber, unsigned &j) {
  unsigned fibers[FIBERS];
  unsigned enabled = 0;
  for (unsigned f = 0; f < FIBERS; f++)
    if ((fiber_enable >> f) & 1) fibers[enabled++] = f;
  if (enabled == 0) {
    fiber = 0;
    j = count;
    return;
  }
  fiber = fibers[count % enabled];
  j = count / enabled;
}

inline void s_position(unsigned index, unsigned &fiber, unsigned &j) {
  fiber = (index >> 8) & 7;
  j = index & 0xFF;
}

struct Thresholds {
  uint16_t value[FIBERS][ZONES] = {};
  unsigned of(unsigned fiber, unsigned j, unsigned zone_shift) const {
    return value[fiber & 7][zone_of(j, zone_shift)];
  }
};

class Triggers {
 public:
  bool armed(unsigned state) const {
    auto found = armed_.find(state);
    return found != armed_.end() && found->second;
  }
  void set_armed(unsigned state, bool value) { armed_[state] = value; }
  void clear() { armed_.clear(); }

  static unsigned allowance(const PairSettings &settings) {
    if (!settings.enable) return 0;
    return std::min(settings.limit, settings.room);
  }

  // threshold_of gives the T that each output reads, so a bench can let
  // outputs of one pair see different tables
  template <class ThresholdOf>
  Group evaluate(const PairSettings &settings, const std::vector<Output> &outputs,
                 ThresholdOf threshold_of) {
    Group group;
    group.pair = settings.pair;
    group.allowance = allowance(settings);

    for (unsigned position = 0; position < outputs.size(); position++) {
      const Output &output = outputs[position];
      if (output.invalid) continue;
      if (settings.initialization) {
        armed_[output.state] = true;
        continue;
      }

      unsigned size = magnitude(output.d);
      unsigned threshold = threshold_of(position, output);
      bool &armed = armed_[output.state];
      if (output.fade) {
        armed = false;
      } else if (armed) {
        if (settings.enable && size >= threshold) {
          group.triggers++;
          if (group.records.size() < group.allowance) {
            Record record;
            record.position = position;
            record.fiber = output.fiber;
            record.j = output.j;
            record.d = output.d;
            group.records.push_back(record);
            armed = false;
          } else {
            group.limited++;
            group.limited_positions.push_back(position);
          }
        }
      } else if (2 * size < threshold) {
        armed = true;
      }
    }

    group.more = group.limited > 0;
    for (unsigned index = 0; index < group.records.size(); index++) {
      Record &record = group.records[index];
      record.more = group.more && index + 1 == group.records.size();
      record.beat = record_beat(settings.pair, record.more, record.d, record.fiber, record.j);
    }
    return group;
  }

  Group evaluate(const PairSettings &settings, const std::vector<Output> &outputs,
                 const Thresholds &table) {
    return evaluate(settings, outputs, [&](unsigned, const Output &output) {
      return table.of(output.fiber, output.j, settings.zone_shift);
    });
  }

 private:
  std::unordered_map<unsigned, bool> armed_;
};

struct Burst {
  uint64_t address = 0;
  unsigned first = 0;  // ring index of the first record
  unsigned beats = 0;
};

class EventRing {
 public:
  EventRing(uint64_t base = 0, unsigned records = 8) { configure(base, records); }

  void configure(uint64_t base, unsigned records) {
    base_ = base & ~uint64_t(0xFFF);
    records_ = records;
    producer_ = 0;
    consumer_ = 0;
  }

  uint64_t base() const { return base_; }
  unsigned records() const { return records_; }
  unsigned producer() const { return producer_; }
  unsigned consumer() const { return consumer_; }
  void set_consumer(unsigned consumer) { consumer_ = consumer % (2 * records_); }
  void restart() { producer_ = 0; }

  unsigned fill() const { return (producer_ + 2 * records_ - consumer_) % (2 * records_); }
  unsigned room() const { return records_ - fill(); }
  unsigned room_port() const { return std::min<unsigned>(LIMIT_MAX, room()); }

  uint64_t address(unsigned index) const {
    return base_ + uint64_t(RECORD_BYTES) * (index % records_);
  }

  // bursts of a group of count records from the producer, each within an
  // aligned block of 8 indexes
  std::vector<Burst> bursts(unsigned count) const {
    std::vector<Burst> list;
    unsigned index = producer_;
    unsigned left = count;
    while (left > 0) {
      unsigned offset = (index % records_) % BLOCK_RECORDS;
      unsigned beats = std::min(left, BLOCK_RECORDS - offset);
      list.push_back({address(index), index % (2 * records_), beats});
      index += beats;
      left -= beats;
    }
    return list;
  }

  void publish(unsigned count) { producer_ = (producer_ + count) % (2 * records_); }

 private:
  uint64_t base_ = 0;
  unsigned records_ = 8;
  unsigned producer_ = 0;
  unsigned consumer_ = 0;
};

}  // namespace mth_events
