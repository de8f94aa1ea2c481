#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../../rtl/mth_regs.h"
#include "../../common/bits.h"
#include "../../common/shot_fields.h"
#include "../../common/sim_check.h"
#include "../../common/unit_case.h"
#include "Vmth_regs.h"
#include "verilated.h"

namespace {

#ifndef TB_VARIANT_S
#define TB_VARIANT_S 0
#endif
#ifndef TB_MAX_BINS
#define TB_MAX_BINS 32768
#endif

constexpr uint64_t WATCHDOG = 3000000;
constexpr bool VARIANT_S = TB_VARIANT_S;
constexpr uint32_t MAX_BINS = TB_MAX_BINS;
constexpr uint32_t MAX_CODE_LOG2 = 9;
constexpr uint32_t RING_SLOTS_MAX = 65536;
constexpr uint32_t FIBERS = VARIANT_S ? 8 : 2;
constexpr uint32_t FIBER_WORDS = (MAX_BINS + MTH_BITMAP_WORD_BINS - 1) / MTH_BITMAP_WORD_BINS;
constexpr uint32_t SENSOR_ENTRIES = 256;
constexpr int TABLE_LATENCY = 3;
constexpr uint32_t TICKS_PER_SECOND = 37;

// map items of releases 1.2 to 1.4
constexpr int EVENTS = 17;
constexpr uint32_t EV_LASER = 13;
constexpr uint32_t EV_FRAME = 0;
constexpr uint32_t BANK_WORDS = 16;
constexpr uint32_t BANK_SPACE = 64;
constexpr uint32_t VERSION_VALUE = 0x00000105;
constexpr uint32_t LASER_STATUS = 0x0034;
constexpr uint32_t LASER_STATUS_SETTLED = 1u << 3;
constexpr uint32_t BANK_LASER_AVERAGE = 0x80;
constexpr uint32_t LASER_AVERAGE_RESET = 6;
constexpr uint32_t LASER_AVERAGE_MASK = 0xF;
constexpr uint32_t LASER_FREQ = 0x0038;
constexpr uint32_t BANK_LASER = 0x3C;
constexpr uint32_t LASER_RESET = 0x04040080;
constexpr uint32_t LASER_MASK = 0xFFFFFFF1;
constexpr uint32_t LASER_ENABLE = 1u << 0;
constexpr int LASER_BANDWIDTH_SHIFT = 4;
constexpr int LASER_GAIN_SHIFT = 8;
constexpr int LASER_AUX_MIN_SHIFT = 20;
constexpr uint32_t LASER_BANDWIDTH_MIN = 2;
constexpr uint32_t LASER_BANDWIDTH_MAX = 14;
constexpr uint32_t CAUSE_AUX_LANE = 11;
constexpr uint32_t CAUSE_LASER_BANDWIDTH = 12;
constexpr uint32_t TRAILER_BYTES = 4;
constexpr uint32_t AUX_FIBER = 7;
constexpr uint32_t BANK_DECIMATE_PAIRS = 0x84;
constexpr uint32_t BANK_DECIMATE_BINS = 0x88;
constexpr uint32_t DECIMATE_PAIRS_RESET = 1;
constexpr uint32_t DECIMATE_BINS_RESET = 1;
constexpr uint32_t DECIMATE_PAIRS_MASK = 0x1FF;
constexpr uint32_t DECIMATE_BINS_MASK = 0x1F;
constexpr uint32_t DECIMATE_PAIRS_MAX = 256;
constexpr uint32_t CAUSE_DECIMATE_PAIRS = 13;
constexpr uint32_t CAUSE_DECIMATE_BINS = 14;
constexpr uint32_t EV_EVENT_GROUP = 14;
constexpr uint32_t EV_EVENT_ERROR = 15;
constexpr uint32_t EV_EVENT_LIMIT = 16;
constexpr uint32_t EVENT_BASE_LO = 0x0068;
constexpr uint32_t EVENT_BASE_HI = 0x006C;
constexpr uint32_t EVENT_RECORDS = 0x0070;
constexpr uint32_t EVENT_PRODUCER = 0x0074;
constexpr uint32_t EVENT_CONSUMER = 0x0078;
constexpr uint32_t EVENT_BASE_LO_MASK = 0xFFFFF000;
constexpr uint32_t EVENT_BASE_HI_MASK = 0xFF;
constexpr uint32_t EVENT_INDEX_MASK = 0x1FFFF;
constexpr uint32_t EVENT_RECORDS_RESET = 8;
constexpr uint32_t EVENT_RECORDS_MIN = 8;
constexpr uint32_t EVENT_RECORDS_MAX = 65536;
constexpr uint32_t BANK_EVENT = 0x8C;
constexpr uint32_t EVENT_RESET = 0x4000;
constexpr uint32_t EVENT_MASK = 0x7FF1;
constexpr uint32_t EVENT_ENABLE = 1u << 0;
constexpr int EVENT_ZONE_SHIFT = 4;
constexpr int EVENT_LIMIT_SHIFT = 8;
constexpr uint32_t EVENT_LIMIT_MAX = 64;
constexpr uint32_t CAUSE_EVENT_LIMIT = 15;
constexpr uint32_t THRESHOLD_BASE = 0x0400;
constexpr uint32_t THRESHOLD_ZONES = 64;
constexpr uint32_t THRESHOLD_MASK = 0x3FFF;

uint32_t threshold_addr(uint32_t fiber, uint32_t zone) { return THRESHOLD_BASE + 256 * fiber + 4 * zone; }

uint32_t event_word(bool enable, uint32_t zone, uint32_t limit) {
  return (enable ? EVENT_ENABLE : 0) | zone << EVENT_ZONE_SHIFT | limit << EVENT_LIMIT_SHIFT;
}

// a bank spans 64 words: sixteen from offset 0x00, then LASER_AVERAGE,
// DECIMATE_PAIRS, DECIMATE_BINS and EVENT from 0x80, the others unmapped with
// reset and mask 0
const uint32_t BANK_RESET[BANK_SPACE] = {
    MTH_BANK_CODE_RESET,      MTH_BANK_BINS_RESET,         MTH_BANK_BIN_OFFSET_RESET,
    MTH_BANK_ROUND_TRIP_RESET, MTH_BANK_GUARD_RESET,       MTH_BANK_GAUGE_RESET,
    VARIANT_S ? MTH_BANK_FIBERS_RESET_S : MTH_BANK_FIBERS_RESET_D, MTH_BANK_FADE_RESET,         MTH_BANK_UNWRAP_RESET,
    MTH_BANK_MOD_DELAY_RESET, MTH_BANK_SEARCH_RESET,       MTH_BANK_BURST_ENERGY_RESET,
    MTH_BANK_BURST_PEAK_RESET, MTH_BANK_CLIP_RESET,        MTH_BANK_LOOP_RESET,
    LASER_RESET,              0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
    LASER_AVERAGE_RESET,      DECIMATE_PAIRS_RESET,        DECIMATE_BINS_RESET,
    EVENT_RESET};
const uint32_t BANK_MASK[BANK_SPACE] = {
    MTH_BANK_CODE_MASK,      MTH_BANK_BINS_MASK,         MTH_BANK_BIN_OFFSET_MASK,
    MTH_BANK_ROUND_TRIP_MASK, MTH_BANK_GUARD_MASK,       MTH_BANK_GAUGE_MASK,
    MTH_BANK_FIBERS_MASK,    MTH_BANK_FADE_MASK,         MTH_BANK_UNWRAP_MASK,
    MTH_BANK_MOD_DELAY_MASK, MTH_BANK_SEARCH_MASK,       MTH_BANK_BURST_ENERGY_MASK,
    MTH_BANK_BURST_PEAK_MASK, MTH_BANK_CLIP_MASK,        MTH_BANK_LOOP_MASK,
    LASER_MASK,              0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
    LASER_AVERAGE_MASK,      DECIMATE_PAIRS_MASK,        DECIMATE_BINS_MASK,
    EVENT_MASK};

uint32_t word_of(uint32_t bank_offset) { return bank_offset / 4; }

bool bank_mapped(uint32_t word) {
  return word < BANK_WORDS || (word >= word_of(BANK_LASER_AVERAGE) && word <= word_of(BANK_EVENT));
}

// K is one of 1, 2, 4, 8 and 16
bool bins_power(uint32_t bins) { return bins >= 1 && bins <= 16 && (bins & (bins - 1)) == 0; }

// word indices of the bank words
std::vector<uint32_t> bank_words() {
  std::vector<uint32_t> words;
  for (uint32_t word = 0; word < BANK_SPACE; word++)
    if (bank_mapped(word)) words.push_back(word);
  return words;
}

constexpr uint32_t CAPS_VALUE = (MAX_BINS << MTH_CAPS_BINS_SHIFT) |
                                (MAX_CODE_LOG2 << MTH_CAPS_CODE_LOG2_SHIFT) |
                                (VARIANT_S ? MTH_CAPS_VARIANT_S : 0);

// S table address classes; fiber and index of a table address
enum class Table { NONE, SENSORS, BITMAP, SENSOR };

Table table_of(uint32_t addr) {
  addr &= 0xFFFC;
  if (!VARIANT_S) return Table::NONE;
  if (addr >= MTH_SENSORS(0) && addr < MTH_SENSORS(8)) return Table::SENSORS;
  if (addr >= MTH_BITMAP(0, 0) && addr < MTH_BITMAP(8, 0)) {
    return ((addr & 0x1FF) / 4 < FIBER_WORDS) ? Table::BITMAP : Table::NONE;
  }
  if (addr >= MTH_SENSOR(0, 0) && addr < MTH_SENSOR(8, 0)) return Table::SENSOR;
  return Table::NONE;
}

uint32_t table_fiber(uint32_t addr) {
  addr &= 0xFFFC;
  switch (table_of(addr)) {
    case Table::SENSORS: return (addr - MTH_SENSORS(0)) / 4;
    case Table::BITMAP: return (addr - MTH_BITMAP(0, 0)) / 512;
    case Table::SENSOR: return (addr - MTH_SENSOR(0, 0)) / 1024;
    default: return 0;
  }
}

uint32_t table_index(uint32_t addr) {
  addr &= 0xFFFC;
  switch (table_of(addr)) {
    case Table::BITMAP: return (addr & 0x1FF) / 4;
    case Table::SENSOR: return (addr & 0x3FF) / 4;
    default: return 0;
  }
}

// inputs of one clock
struct Inputs {
  bool rst_n = true;
  uint32_t producer = 0;
  bool dma_idle = true;
  bool boundary = false;
  bool running = false;
  bool launch = false;
  uint32_t launch_shot = 0;
  bool shot_done = false;
  uint32_t shot_done_num = 0;
  uint32_t ticks = 0, seconds = 0;
  bool lost_lock = false, ref_fault = false, timing_locked = false;
  uint32_t track_delay = 0, track_freq = 0;
  uint32_t events = 0;
  bool laser_locked = false, laser_settled = false;
  uint32_t laser_stage = 0, laser_freq = 0, laser_mag = 0;
  bool bitmap_read = false, sensor_read = false;
  uint32_t bitmap_addr = 0, sensor_addr = 0;
  uint32_t event_producer = 0;
  bool threshold_read = false;
  uint32_t threshold_addr = 0;
};

// fiber and zone of a mapped THRESHOLD address
bool threshold_of(uint32_t addr, uint32_t &fiber, uint32_t &zone) {
  addr &= 0xFFFC;
  if (addr < THRESHOLD_BASE || addr >= THRESHOLD_BASE + 256 * FIBERS) return false;
  fiber = (addr - THRESHOLD_BASE) / 256;
  zone = (addr & 0xFF) / 4;
  return true;
}

// register file as the interface specification and the unit page describe it
struct Model {
  bool enable = false, pending = false, error = false;
  uint32_t replaced_fibers = 0;
  uint32_t cause = 0;
  bool apply_wait = false, draining = false, drain_idle = false;
  uint32_t drain_shot = 0;
  bool launched = false, done = false;
  uint32_t last_launched = 0, last_done = 0;
  uint32_t irq_status = 0, irq_enable = 0;
  bool irq = false;
  uint32_t seconds_value = 0, seconds_latch = 0;
  bool seconds_set = false, resync = false;
  uint32_t grid_period = 0, grid_offset = 0, launch_delay = MTH_GRID_LAUNCH_DELAY_RESET;
  uint32_t ring_lo = 0, ring_hi = 0, ring_slots = MTH_RING_SLOTS_RESET;
  uint32_t slot_pages = MTH_RING_SLOT_PAGES_RESET, consumer = 0;
  uint32_t count[EVENTS] = {};
  uint32_t staged[BANK_SPACE], active[BANK_SPACE];
  uint32_t epoch = 0, layout_epoch = 0;
  uint64_t applies = 0, refusals = 0;
  bool applied_now = false, drained_now = false;

  // S tables; RAM words are undefined until written after reset
  uint32_t sensors[8] = {};
  uint32_t bitmap[8][128] = {};
  bool bitmap_known[8][128] = {};
  uint32_t sensor[8][256] = {};
  bool sensor_known[8][256] = {};

  // event ring registers and the threshold RAM, whose words are undefined
  // until written; each write is kept with the clock it was handled in
  uint32_t event_lo = 0, event_hi = 0, event_records = EVENT_RECORDS_RESET, event_consumer = 0;
  std::vector<std::pair<uint64_t, uint32_t>> threshold_writes[8][THRESHOLD_ZONES];
  uint64_t now = 0;

  Model() {
    std::copy(BANK_RESET, BANK_RESET + BANK_SPACE, staged);
    std::copy(BANK_RESET, BANK_RESET + BANK_SPACE, active);
  }

  static uint32_t popcount(uint32_t value) { return (uint32_t)__builtin_popcount(value); }

  // first failed commit check, 0 when all pass
  uint32_t commit_cause() const {
    uint64_t code = staged[word_of(MTH_BANK_CODE)];
    uint64_t bins = staged[word_of(MTH_BANK_BINS)];
    uint64_t offset = staged[word_of(MTH_BANK_BIN_OFFSET)];
    uint64_t round_trip = staged[word_of(MTH_BANK_ROUND_TRIP)];
    uint64_t guard = staged[word_of(MTH_BANK_GUARD)];
    uint64_t gauge = staged[word_of(MTH_BANK_GAUGE)];
    uint32_t fibers = staged[word_of(MTH_BANK_FIBERS)];
    uint32_t unwrap = staged[word_of(MTH_BANK_UNWRAP)];
    uint64_t mod_delay = staged[word_of(MTH_BANK_MOD_DELAY)];
    uint64_t spacing = 8 * (round_trip + (1ull << code) + guard);
    if (code < 6 || code > MAX_CODE_LOG2) return MTH_CAUSE_CODE;
    if (bins < 1 || bins > MAX_BINS) return MTH_CAUSE_BINS;
    if (gauge < 1 || gauge > 16 || (!VARIANT_S && bins <= gauge)) return MTH_CAUSE_GAUGE;
    if (round_trip < offset + bins) return MTH_CAUSE_WINDOW;
    if (spacing > grid_period) return MTH_CAUSE_SPACING;
    if (fibers == 0 || (fibers >> FIBERS) != 0) return MTH_CAUSE_FIBERS;
    if ((unwrap & MTH_UNWRAP_HIGHPASS) && ((unwrap >> MTH_UNWRAP_SHIFT_SHIFT) & 0xF) == 0) {
      return MTH_CAUSE_SHIFT;
    }
    if (!frame_fits()) return MTH_CAUSE_FRAME;
    uint64_t search = staged[word_of(MTH_BANK_SEARCH)];
    uint64_t widest = std::max(search & 0xFF, (search >> 8) & 0xFF);
    if (mod_delay + 8 * widest + MTH_BURST_LATENCY > 8 * (round_trip + guard)) return MTH_CAUSE_MOD_DELAY;
    if (VARIANT_S && grid_period < MTH_WALK_CLOCKS) return MTH_CAUSE_WALK;
    uint32_t laser = staged[word_of(BANK_LASER)];
    if (VARIANT_S && (laser & LASER_ENABLE) && (fibers >> AUX_FIBER & 1)) return CAUSE_AUX_LANE;
    uint32_t bandwidth = laser >> LASER_BANDWIDTH_SHIFT & 0xF;
    if (bandwidth < LASER_BANDWIDTH_MIN || bandwidth > LASER_BANDWIDTH_MAX) return CAUSE_LASER_BANDWIDTH;
    uint32_t pairs = staged[word_of(BANK_DECIMATE_PAIRS)];
    if (pairs < 1 || pairs > DECIMATE_PAIRS_MAX) return CAUSE_DECIMATE_PAIRS;
    uint32_t decimate = staged[word_of(BANK_DECIMATE_BINS)];
    if (VARIANT_S ? decimate != 1 : (!bins_power(decimate) || bins - gauge < decimate)) return CAUSE_DECIMATE_BINS;
    uint32_t limit = staged[word_of(BANK_EVENT)] >> EVENT_LIMIT_SHIFT & 0x7F;
    if (limit < 1 || limit > EVENT_LIMIT_MAX) return CAUSE_EVENT_LIMIT;
    return 0;
  }

  // check 8: 32 + 4 * outputs + 4 * T bytes at most the slot, T = 2 when M
  // is above 1, with K as written and no outputs for K of 0
  bool frame_fits() const {
    uint64_t bins = staged[word_of(MTH_BANK_BINS)];
    uint64_t gauge = staged[word_of(MTH_BANK_GAUGE)];
    uint32_t fibers = staged[word_of(MTH_BANK_FIBERS)];
    uint32_t decimate = staged[word_of(BANK_DECIMATE_BINS)];
    uint64_t outputs = decimate ? popcount(fibers) * ((bins - gauge) / decimate) : 0;
    if (VARIANT_S) {
      outputs = 0;
      for (uint32_t fiber = 0; fiber < FIBERS; fiber++) {
        if (fibers >> fiber & 1) outputs += sensors[fiber];
      }
    }
    uint64_t trailers = staged[word_of(BANK_DECIMATE_PAIRS)] > 1 ? 2 : 1;
    return 32 + 4 * outputs + TRAILER_BYTES * trailers <= 4096ull * slot_pages;
  }

  static bool records_valid(uint32_t records) {
    return records >= EVENT_RECORDS_MIN && records <= EVENT_RECORDS_MAX && (records & (records - 1)) == 0;
  }

  static bool in_bank(uint32_t addr, uint32_t base) {
    return addr >= base && addr < base + 4 * BANK_SPACE && bank_mapped((addr - base) / 4);
  }
  bool is_staging(uint32_t addr) const { return in_bank(addr, MTH_STAGING); }
  bool ring_locked(const Inputs &in) const { return enable || !in.dma_idle; }

  // a table write is refused for a fiber in use or about to be
  bool table_guarded(uint32_t fiber) const {
    uint32_t mask = 1u << fiber;
    return (active[word_of(MTH_BANK_FIBERS)] & mask) ||
           (pending && ((staged[word_of(MTH_BANK_FIBERS)] | replaced_fibers) & mask));
  }

  // false for a RAM word not written since reset, whose read is undefined
  bool read_known(uint32_t addr) const {
    uint32_t threshold_fiber, threshold_zone, threshold;
    if (threshold_of(addr, threshold_fiber, threshold_zone)) {
      return threshold_value(threshold_fiber, threshold_zone, threshold);
    }
    uint32_t fiber = table_fiber(addr), index = table_index(addr);
    switch (table_of(addr)) {
      case Table::BITMAP: return bitmap_known[fiber][index];
      case Table::SENSOR: return sensor_known[fiber][index];
      default: return true;
    }
  }

  // latest threshold value, and whether the word has been written
  bool threshold_value(uint32_t fiber, uint32_t zone, uint32_t &value) const {
    const auto &history = threshold_writes[fiber][zone];
    if (history.empty()) return false;
    value = history.back().second;
    return true;
  }

  // values a read may see when the RAM is read in clock from and answered
  // in clock to: the value before from and every value written up to to,
  // with a margin of 4 clocks before from for a write still on its way into
  // the RAM
  std::vector<uint32_t> threshold_choices(uint32_t fiber, uint32_t zone, uint64_t from, uint64_t to) const {
    std::vector<uint32_t> values;
    bool before_seen = false;
    uint32_t before_value = 0;
    for (const auto &write : threshold_writes[fiber][zone]) {
      if (write.first + 4 < from) {
        before_seen = true;
        before_value = write.second;
      } else if (write.first <= to) {
        values.push_back(write.second);
      }
    }
    if (before_seen) values.push_back(before_value);
    return values;
  }

  uint32_t read(uint32_t addr, const Inputs &in) const {
    addr &= 0xFFFC;
    uint32_t threshold_fiber, threshold_zone, threshold;
    if (threshold_of(addr, threshold_fiber, threshold_zone)) {
      return threshold_value(threshold_fiber, threshold_zone, threshold) ? threshold : 0;
    }
    switch (table_of(addr)) {
      case Table::SENSORS: return sensors[table_fiber(addr)];
      case Table::BITMAP: return bitmap[table_fiber(addr)][table_index(addr)];
      case Table::SENSOR: return sensor[table_fiber(addr)][table_index(addr)];
      default: break;
    }
    if (addr >= MTH_COUNT(0) && addr < MTH_COUNT(EVENTS)) return count[(addr - MTH_COUNT(0)) / 4];
    if (is_staging(addr)) return staged[(addr - MTH_STAGING) / 4];
    if (in_bank(addr, MTH_ACTIVE)) return active[(addr - MTH_ACTIVE) / 4];
    switch (addr) {
      case MTH_ID: return MTH_ID_VALUE;
      case MTH_CAPS: return CAPS_VALUE;
      case MTH_VERSION: return VERSION_VALUE;
      case LASER_STATUS:
        return (in.laser_locked ? 1u : 0u) | (in.laser_stage & 3) << 1 |
               (in.laser_settled ? LASER_STATUS_SETTLED : 0u) | (in.laser_mag & 0xFFFF) << 16;
      case LASER_FREQ: return in.laser_freq;
      case MTH_CONTROL: return enable ? MTH_CONTROL_ENABLE : 0;
      case MTH_COMMIT:
        return (pending ? MTH_COMMIT_PENDING : 0) | (error ? MTH_COMMIT_ERROR : 0) |
               (cause << MTH_COMMIT_CAUSE_SHIFT);
      case MTH_STATUS:
        return (in.running ? MTH_STATUS_RUNNING : 0) | (in.lost_lock ? MTH_STATUS_LOST_LOCK : 0) |
               (in.ref_fault ? MTH_STATUS_REF_FAULT : 0) |
               (in.timing_locked ? MTH_STATUS_TIMING_LOCKED : 0) |
               (in.dma_idle ? MTH_STATUS_DMA_IDLE : 0);
      case MTH_IRQ_STATUS: return irq_status;
      case MTH_IRQ_ENABLE: return irq_enable;
      case MTH_TIME_SECONDS_SET: return seconds_value;
      case MTH_TIME_TICKS: return in.ticks;
      case MTH_TIME_SECONDS: return seconds_latch;
      case MTH_LOOP_FREQ: return (uint32_t)((int32_t)(in.track_freq << 8) >> 8);
      case MTH_LOOP_DELAY: return in.track_delay & 0xFFFF;
      case MTH_GRID_PERIOD: return grid_period;
      case MTH_GRID_OFFSET: return grid_offset;
      case MTH_GRID_LAUNCH_DELAY: return launch_delay;
      case MTH_RING_BASE_LO: return ring_lo;
      case MTH_RING_BASE_HI: return ring_hi;
      case MTH_RING_SLOTS: return ring_slots;
      case MTH_RING_SLOT_PAGES: return slot_pages;
      case MTH_RING_PRODUCER: return in.producer;
      case MTH_RING_CONSUMER: return consumer;
      case MTH_EPOCH: return epoch | (layout_epoch << MTH_EPOCH_LAYOUT_SHIFT);
      case EVENT_BASE_LO: return event_lo;
      case EVENT_BASE_HI: return event_hi;
      case EVENT_RECORDS: return event_records;
      case EVENT_PRODUCER: return in.event_producer & EVENT_INDEX_MASK;
      case EVENT_CONSUMER: return event_consumer;
      default: return 0;
    }
  }

  // response of a write handled with this state and these inputs
  uint32_t write_resp(uint32_t addr, uint32_t data, const Inputs &in) const {
    addr &= 0xFFFC;
    bool error_resp = false;
    if (is_staging(addr)) error_resp = pending;
    Table table = table_of(addr);
    if (table != Table::NONE) {
      error_resp = table_guarded(table_fiber(addr)) || (table == Table::SENSORS && (data & 0x1FF) > MTH_SENSORS_MAX);
    }
    switch (addr) {
      case MTH_GRID_LAUNCH_DELAY: error_resp = (data & 0xFFFF) < MTH_LAUNCH_DELAY_MIN; break;
      case MTH_RING_BASE_LO:
      case MTH_RING_BASE_HI: error_resp = ring_locked(in); break;
      case MTH_RING_SLOTS: error_resp = ring_locked(in) || data == 0 || data > RING_SLOTS_MAX; break;
      case MTH_RING_SLOT_PAGES: error_resp = ring_locked(in) || (data & 0xFFFF) == 0; break;
      case MTH_RING_CONSUMER: error_resp = data >= 2ull * ring_slots; break;
      case EVENT_BASE_LO:
      case EVENT_BASE_HI: error_resp = ring_locked(in); break;
      case EVENT_RECORDS: error_resp = ring_locked(in) || !records_valid(data & EVENT_INDEX_MASK); break;
      case EVENT_CONSUMER: error_resp = (data & EVENT_INDEX_MASK) >= 2ull * event_records; break;
      default: break;
    }
    return error_resp ? 2 : 0;
  }

  // one clock: state of the next clock from this clock's inputs, write and read
  void step(const Inputs &in, bool write, uint32_t waddr, uint32_t wdata, bool read,
            uint32_t raddr) {
    waddr &= 0xFFFC;
    raddr &= 0xFFFC;
    bool write_ok = write && write_resp(waddr, wdata, in) == 0;
    resync = false;
    seconds_set = false;
    applied_now = false;
    drained_now = false;

    // apply, with the launch and done of this clock counted in
    bool apply = apply_wait && (!in.running || in.boundary);
    bool launched_any = launched || in.launch;
    uint32_t launched_last = in.launch ? in.launch_shot : last_launched;
    bool done_any = done || in.shot_done;
    uint32_t done_last = in.shot_done ? in.shot_done_num : last_done;
    bool enable_rise = write_ok && waddr == MTH_CONTROL && (wdata & 1) && !enable;
    // the done of the drain's shot or of any later one, by serial number order
    bool drain_end = draining && (drain_idle || (in.shot_done && int32_t(in.shot_done_num - drain_shot) >= 0));
    if (drain_end) {
      draining = false;
      pending = false;
      drained_now = true;
    }
    if (apply) {
      bool layout = false;
      const uint32_t layout_words[] = {word_of(MTH_BANK_BINS),      word_of(MTH_BANK_BIN_OFFSET),
                                       word_of(MTH_BANK_GAUGE),     word_of(MTH_BANK_FIBERS),
                                       word_of(BANK_DECIMATE_PAIRS), word_of(BANK_DECIMATE_BINS)};
      for (uint32_t word : layout_words) layout |= staged[word] != active[word];
      uint32_t unwrap_word = word_of(MTH_BANK_UNWRAP);
      bool accumulate_changed = (staged[unwrap_word] ^ active[unwrap_word]) & MTH_UNWRAP_ACCUMULATE;
      layout |= accumulate_changed && staged[word_of(BANK_DECIMATE_PAIRS)] > 1;
      std::copy(staged, staged + BANK_SPACE, active);
      epoch = (epoch + 1) & 0xFF;
      if (layout || enable_rise) layout_epoch = (layout_epoch + 1) & 0xFF;
      apply_wait = false;
      draining = true;
      drain_shot = launched_last;
      drain_idle = !launched_any || (done_any && done_last == launched_last);
      applies++;
      applied_now = true;
    } else if (enable_rise) {
      layout_epoch = (layout_epoch + 1) & 0xFF;
    }
    launched = launched_any;
    last_launched = launched_last;
    done = done_any;
    last_done = done_last;

    // interrupt
    uint32_t status = irq_status;
    if (write && waddr == MTH_IRQ_STATUS) status &= ~wdata;
    status = (status | in.events) & ((1u << EVENTS) - 1);
    if (write && waddr == MTH_IRQ_ENABLE) irq_enable = wdata & ((1u << EVENTS) - 1);
    irq_status = status;
    irq = (irq_status & irq_enable) != 0;

    for (int event = 0; event < EVENTS; event++) {
      if (in.events & (1u << event)) count[event]++;
    }
    if (read && raddr == MTH_TIME_TICKS) seconds_latch = in.seconds;

    if (!write_ok) return;
    uint32_t threshold_fiber, threshold_zone;
    if (threshold_of(waddr, threshold_fiber, threshold_zone)) {
      threshold_writes[threshold_fiber][threshold_zone].push_back({now, wdata & THRESHOLD_MASK});
    }
    uint32_t fiber = table_fiber(waddr), index = table_index(waddr);
    switch (table_of(waddr)) {
      case Table::SENSORS: sensors[fiber] = wdata & MTH_SENSORS_MASK; break;
      case Table::BITMAP:
        bitmap[fiber][index] = wdata;
        bitmap_known[fiber][index] = true;
        break;
      case Table::SENSOR:
        sensor[fiber][index] = wdata & MTH_SENSOR_MASK;
        sensor_known[fiber][index] = true;
        break;
      default: break;
    }
    if (is_staging(waddr)) {
      uint32_t word = (waddr - MTH_STAGING) / 4;
      staged[word] = wdata & BANK_MASK[word];
    }
    switch (waddr) {
      case MTH_CONTROL:
        enable = wdata & MTH_CONTROL_ENABLE;
        resync = (wdata & MTH_CONTROL_ENABLE) && (wdata & MTH_CONTROL_RESYNC);
        break;
      case MTH_COMMIT:
        if ((wdata & MTH_COMMIT_PENDING) && !pending) {
          uint32_t failed = commit_cause();
          if (failed) {
            error = true;
            cause = failed;
            refusals++;
          } else {
            error = false;
            pending = true;
            replaced_fibers = active[word_of(MTH_BANK_FIBERS)];
            apply_wait = true;
          }
        }
        break;
      case MTH_TIME_SECONDS_SET:
        seconds_value = wdata;
        seconds_set = true;
        break;
      case MTH_GRID_PERIOD: grid_period = wdata; break;
      case MTH_GRID_OFFSET: grid_offset = wdata; break;
      case MTH_GRID_LAUNCH_DELAY: launch_delay = wdata & 0xFFFF; break;
      case MTH_RING_BASE_LO: ring_lo = wdata & MTH_RING_BASE_LO_MASK; break;
      case MTH_RING_BASE_HI: ring_hi = wdata & MTH_RING_BASE_HI_MASK; break;
      case MTH_RING_SLOTS: ring_slots = wdata; break;
      case MTH_RING_SLOT_PAGES: slot_pages = wdata & 0xFFFF; break;
      case MTH_RING_CONSUMER: consumer = wdata; break;
      case EVENT_BASE_LO: event_lo = wdata & EVENT_BASE_LO_MASK; break;
      case EVENT_BASE_HI: event_hi = wdata & EVENT_BASE_HI_MASK; break;
      case EVENT_RECORDS: event_records = wdata & EVENT_INDEX_MASK; break;
      case EVENT_CONSUMER: event_consumer = wdata & EVENT_INDEX_MASK; break;
      default: break;
    }
  }
};

// cfg_t fields from the most significant end, with the bank word and bit they come from
struct CfgField {
  int width;
  int word;  // -1 epoch, -2 layout epoch
  int shift;
};
const std::vector<CfgField> CFG_LAYOUT = {
    {8, -1, 0}, {8, -2, 0}, {4, 0, 0},   {16, 1, 0},  {16, 2, 0},  {16, 3, 0},  {8, 4, 0},
    {5, 5, 0},  {8, 6, 0},  {16, 7, 0},  {1, 8, 0},   {1, 8, 1},   {4, 8, 4},   {16, 9, 0},
    {8, 10, 0}, {8, 10, 8}, {8, 10, 16}, {4, 10, 24}, {16, 11, 0}, {16, 12, 0}, {10, 13, 0},
    {4, 14, 0}, {4, 14, 4}, {4, 14, 8},  {3, 14, 12}, {1, 15, 0},  {4, 15, 4},  {12, 15, 8},
    {12, 15, 20}, {4, 32, 0},  {9, 33, 0},  {5, 34, 0},  {1, 35, 0},  {4, 35, 4},  {7, 35, 8}};

int cfg_width() {
  int width = 0;
  for (const CfgField &field : CFG_LAYOUT) width += field.width;
  return width;
}

// lsb of the o_cfg field taken from bit 0 of a bank word
int cfg_lsb(uint32_t bank_offset) {
  int lsb = cfg_width();
  for (const CfgField &field : CFG_LAYOUT) {
    lsb -= field.width;
    if (field.word == (int)word_of(bank_offset) && field.shift == 0) return lsb;
  }
  return -1;
}

struct WriteOp {
  uint32_t addr, data;
  int aw_delay, w_delay;
  std::function<void(uint32_t resp, uint64_t exec)> done;
};

struct ReadOp {
  uint32_t addr;
  int ar_delay;
  std::function<void(uint32_t data, uint64_t exec)> done;
};

class Bench {
 public:
  // the context takes the arguments before the model exists, so that the
  // random reset values apply to it
  Bench(uint32_t seed, int argc, char **argv) : rng(seed) {
    context.reset(new VerilatedContext);
    context->commandArgs(argc, argv);
    top.reset(new Vmth_regs(context.get()));
  }

  ~Bench() { top->final(); }

  uint32_t random(uint32_t range) { return range ? rng() % range : 0; }
  bool chance(int percent) { return (int)(rng() % 100) < percent; }

  // host queue
  void write(uint32_t addr, uint32_t data, std::function<void(uint32_t, uint64_t)> done = nullptr) {
    writes.push_back({addr, data, delay(), delay(), done});
  }
  void read(uint32_t addr, std::function<void(uint32_t, uint64_t)> done = nullptr) {
    reads.push_back({addr, delay(), done});
  }
  int delay() { return back_pressure ? (int)random(4) : 0; }
  bool idle() const { return writes.empty() && reads.empty() && !write_open && !read_open; }
  void drain() {
    while (!idle()) clock();
  }

  // blocking helpers
  uint32_t write_now(uint32_t addr, uint32_t data) {
    uint32_t result = 99;
    write(addr, data, [&](uint32_t resp, uint64_t) { result = resp; });
    drain();
    return result;
  }
  uint32_t read_now(uint32_t addr) {
    uint32_t result = 0;
    read(addr, [&](uint32_t data, uint64_t) { result = data; });
    drain();
    return result;
  }

  void clock() {
    check(cycle < WATCHDOG, "watchdog: %llu clocks", (unsigned long long)cycle);
    if (cycle >= WATCHDOG) finish(1);
    sim_errors().cycle = cycle;
    if (environment) environment(*this);
    drive();
    top->i_clk = 0;
    top->eval();
    sample();
    top->i_clk = 1;
    top->eval();
    cycle++;
    before = in;
    in.launch = false;
    in.shot_done = false;
    in.boundary = false;
    in.events = 0;
    in.bitmap_read = false;
    in.sensor_read = false;
    in.threshold_read = false;
  }

  void reset(int clocks) {
    in.rst_n = false;
    for (int count = 0; count < clocks; count++) clock();
    in.rst_n = true;
    model = Model();
    modelled = true;
    last_epoch = 0;
    write_open = read_open = false;
    aw_done = w_done = b_seen = ar_done = r_seen = false;
    writes.clear();
    reads.clear();
    table_due.clear();
    threshold_due.clear();
  }

  void finish(int code) {
    top->final();
    std::printf("%s: %llu clocks, %llu writes, %llu reads, %llu slverr, %llu commits applied, "
                "%llu refused, %llu datapath table reads checked, %llu host table accesses, "
                "%llu threshold reads checked (%llu near a write), %llu errors\n",
                code ? "FAIL" : "done", (unsigned long long)cycle,
                (unsigned long long)writes_done, (unsigned long long)reads_done,
                (unsigned long long)slverrs, (unsigned long long)model.applies,
                (unsigned long long)model.refusals, (unsigned long long)table_checks,
                (unsigned long long)host_table_accesses, (unsigned long long)threshold_checks,
                (unsigned long long)threshold_near_writes, (unsigned long long)sim_errors().count);
    std::exit(code);
  }

  Inputs in, before;
  Model model;
  std::mt19937 rng;
  uint64_t cycle = 0;
  bool back_pressure = true;
  bool modelled = false;
  std::function<void(Bench &)> environment;
  std::function<void(uint64_t clock, bool write)> on_handshake;
  uint64_t writes_done = 0, reads_done = 0, slverrs = 0;
  uint64_t table_checks = 0, table_unknown = 0, host_table_accesses = 0;
  uint64_t table_writes_in_apply = 0, table_writes_in_drain = 0;
  uint64_t threshold_checks = 0, threshold_unknown = 0, threshold_near_writes = 0;
  uint64_t table_writes_refused_in_apply = 0;
  std::vector<uint8_t> datapath_requests;
  uint64_t last_write_exec = 0, last_read_exec = 0;
  uint32_t last_epoch = 0;
  std::vector<uint64_t> epoch_changes;
  std::deque<WriteOp> writes;
  std::deque<ReadOp> reads;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmth_regs> top;

 private:
  void drive() {
    if (!write_open && !writes.empty()) {
      current_write = writes.front();
      writes.pop_front();
      write_open = true;
      aw_done = w_done = false;
    }
    if (!read_open && !reads.empty()) {
      current_read = reads.front();
      reads.pop_front();
      read_open = true;
      ar_done = false;
    }
    top->i_rst_n = in.rst_n;
    top->i_csr_awvalid = write_open && !aw_done && current_write.aw_delay <= 0;
    top->i_csr_awaddr = current_write.addr;
    top->i_csr_awprot = random(8);
    top->i_csr_wvalid = write_open && !w_done && current_write.w_delay <= 0;
    top->i_csr_wdata = current_write.data;
    top->i_csr_wstrb = random(16);
    top->i_csr_bready = write_open && aw_done && w_done && (!back_pressure || chance(50));
    top->i_csr_arvalid = read_open && !ar_done && current_read.ar_delay <= 0;
    top->i_csr_araddr = current_read.addr;
    top->i_csr_arprot = random(8);
    top->i_csr_rready = read_open && ar_done && (!back_pressure || chance(50));
    if (write_open) {
      current_write.aw_delay--;
      current_write.w_delay--;
    }
    if (read_open) current_read.ar_delay--;

    top->i_producer = in.producer;
    top->i_dma_idle = in.dma_idle;
    top->i_pair_boundary = in.boundary;
    top->i_running = in.running;
    top->i_launch = in.launch;
    top->i_launch_shot = in.launch_shot;
    top->i_shot_done = in.shot_done;
    top->i_shot_done_num = in.shot_done_num;
    top->i_time = ((uint64_t)in.seconds << 32) | in.ticks;
    top->i_lost_lock = in.lost_lock;
    top->i_ref_fault = in.ref_fault;
    top->i_timing_locked = in.timing_locked;
    top->i_track_delay = in.track_delay;
    top->i_track_freq = in.track_freq;
    top->i_events = in.events;
    top->i_laser_status = (uint64_t)in.laser_settled << 51 | (uint64_t)in.laser_locked << 50 |
                          (uint64_t)(in.laser_stage & 3) << 48 | (uint64_t)in.laser_freq << 16 |
                          (in.laser_mag & 0xFFFF);
    top->i_bitmap_read = in.bitmap_read;
    top->i_bitmap_addr = in.bitmap_addr;
    top->i_sensor_read = in.sensor_read;
    top->i_sensor_addr = in.sensor_addr;
    top->i_event_producer = in.event_producer;
    top->i_threshold_read = in.threshold_read;
    top->i_threshold_addr = in.threshold_addr;
    datapath_requests.push_back(in.rst_n ? (in.bitmap_read ? 1 : 0) | (in.sensor_read ? 2 : 0) : 0);
  }

  struct TableRead {
    uint64_t due;
    bool sensor;
    uint32_t addr;
    uint32_t data;
    bool known;
  };

  struct ThresholdRead {
    uint64_t request, due;
    uint32_t addr;
  };

  // a threshold read made in the reset or its last clock is not checked
  void check_thresholds() {
    while (!threshold_due.empty() && threshold_due.front().due <= cycle) {
      ThresholdRead want = threshold_due.front();
      threshold_due.pop_front();
      check(want.due == cycle, "threshold read due at %llu missed", (unsigned long long)want.due);
      uint32_t fiber = want.addr >> 6 & 7, zone = want.addr & 63;
      std::vector<uint32_t> choices = model.threshold_choices(fiber, zone, want.request, want.due);
      if (choices.empty()) {
        threshold_unknown++;
        continue;
      }
      threshold_checks++;
      if (choices.size() > 1) threshold_near_writes++;
      uint32_t got = top->o_threshold;
      check(std::find(choices.begin(), choices.end(), got) != choices.end(),
            "threshold read of fiber %u zone %u at %llu: 0x%04x, expected 0x%04x", fiber, zone,
            (unsigned long long)want.request, got, choices.back());
    }
  }

  // the RAM of a host access in clock c is free when no request was made in c - 1
  bool ram_free(uint64_t clock, bool sensor) const {
    if (clock == 0 || clock - 1 >= datapath_requests.size()) return true;
    return !(datapath_requests[clock - 1] & (sensor ? 2 : 1));
  }

  void check_datapath() {
    while (!table_due.empty() && table_due.front().due <= cycle) {
      TableRead want = table_due.front();
      table_due.pop_front();
      check(want.due == cycle, "table read due at %llu missed", (unsigned long long)want.due);
      uint32_t got = want.sensor ? top->o_sensor_data : top->o_bitmap_data;
      if (!want.known) {
        table_unknown++;
        continue;
      }
      table_checks++;
      check(got == want.data, "%s read of 0x%03x: 0x%08x, expected 0x%08x", want.sensor ? "sensor" : "bitmap",
            want.addr, got, want.data);
    }
  }

  // datapath request of the clock just modelled, answered TABLE_LATENCY clocks after it
  void expect_datapath() {
    uint64_t due = cycle - 1 + TABLE_LATENCY;
    if (before.threshold_read) threshold_due.push_back({cycle - 1, due, before.threshold_addr});
    if (before.bitmap_read) {
      uint32_t fiber = before.bitmap_addr >> 7, word = before.bitmap_addr & 0x7F;
      uint32_t data = VARIANT_S ? model.bitmap[fiber][word] : 0;
      table_due.push_back({due, false, before.bitmap_addr, data, !VARIANT_S || model.bitmap_known[fiber][word]});
    }
    if (before.sensor_read) {
      uint32_t fiber = before.sensor_addr >> 8, index = before.sensor_addr & 0xFF;
      uint32_t entry = model.sensor[fiber][index];
      uint32_t data = VARIANT_S ? (entry & 0x1FF) | ((entry >> 16 & 0x1FF) << 9) : 0;
      table_due.push_back({due, true, before.sensor_addr, data, !VARIANT_S || model.sensor_known[fiber][index]});
    }
  }

  void sample() {
    bool in_reset = !in.rst_n || !before.rst_n;
    if (in_reset) {
      check(!top->o_csr_awready && !top->o_csr_wready && !top->o_csr_arready &&
                !top->o_csr_bvalid && !top->o_csr_rvalid,
            "ready or valid high in reset or in the clock it ends");
      if (!in.rst_n) check(!top->o_irq, "o_irq high in reset");
      if (!in.rst_n) return;
    }

    // response rules
    if (b_seen) check(top->o_csr_bvalid && top->o_csr_bresp == b_resp, "B dropped or changed");
    if (r_seen) check(top->o_csr_rvalid && top->o_csr_rdata == r_data, "R dropped or changed");
    bool b_rise = top->o_csr_bvalid && !b_seen;
    bool r_rise = top->o_csr_rvalid && !r_seen;
    check(!top->o_csr_bvalid || (write_open && aw_done && w_done), "bvalid without a write");
    check(!top->o_csr_rvalid || (read_open && ar_done), "rvalid without a read");

    // a write is handled in the clock before its bvalid rises, a read before its rvalid
    bool write_exec = b_rise;
    bool read_exec = r_rise;
    if (write_exec && read_exec) check(false, "write and read handled in one clock");
    Table read_table = table_of(current_read.addr);
    bool read_ram = read_table == Table::BITMAP || read_table == Table::SENSOR;
    Table write_table = table_of(current_write.addr);
    bool write_ram = write_table == Table::BITMAP || write_table == Table::SENSOR;
    if (modelled) {
      if (read_exec) {
        uint32_t want = model.read(current_read.addr, before);
        uint32_t threshold_fiber, threshold_zone;
        bool threshold_read = threshold_of(current_read.addr, threshold_fiber, threshold_zone);
        if (threshold_read) {
          std::vector<uint32_t> choices = model.threshold_choices(threshold_fiber, threshold_zone, cycle - 8, cycle);
          if (!choices.empty()) {
            check(std::find(choices.begin(), choices.end(), top->o_csr_rdata) != choices.end(),
                  "read THRESHOLD 0x%04x: 0x%08x, expected 0x%08x", current_read.addr, top->o_csr_rdata, want);
          }
        } else if (model.read_known(current_read.addr)) {
          check(top->o_csr_rdata == want, "read 0x%04x: 0x%08x, expected 0x%08x", current_read.addr,
                top->o_csr_rdata, want);
        }
        check(top->o_csr_rresp == 0, "read 0x%04x: resp %u", current_read.addr, top->o_csr_rresp);
        if (read_ram) {
          host_table_accesses++;
          check(ram_free(cycle - 3, read_table == Table::SENSOR), "host read 0x%04x in a datapath clock",
                current_read.addr);
        }
      }
      if (write_exec && write_ram) {
        host_table_accesses++;
        check(ram_free(cycle - 1, write_table == Table::SENSOR), "host write 0x%04x in a datapath clock",
              current_write.addr);
      }
      if (write_exec) {
        uint32_t want = model.write_resp(current_write.addr, current_write.data, before);
        check(top->o_csr_bresp == want, "write 0x%04x = 0x%08x: resp %u, expected %u",
              current_write.addr, current_write.data, top->o_csr_bresp, want);
      }
      // the first clock after reset starts from the reset state
      check_datapath();
      check_thresholds();
      if (before.rst_n) {
        model.now = cycle - 1;
        model.step(before, write_exec, current_write.addr, current_write.data, read_exec,
                   current_read.addr);
        expect_datapath();
        if (write_exec && write_table != Table::NONE) {
          if (model.applied_now) table_writes_in_apply++;
          if (model.applied_now && top->o_csr_bresp == 2) table_writes_refused_in_apply++;
          if (model.drained_now) table_writes_in_drain++;
        }
      }
      compare_outputs();
      uint32_t epoch = (uint32_t)get_bits(top->o_cfg, cfg_width() - 8, 8);
      if (epoch != last_epoch) epoch_changes.push_back(cycle);
      last_epoch = epoch;
    }
    if (write_exec) last_write_exec = cycle - 1;
    if (read_exec) last_read_exec = cycle - (read_ram ? 3 : 1);

    // handshakes
    if (top->i_csr_awvalid && top->o_csr_awready) {
      aw_done = true;
      if (on_handshake) on_handshake(cycle, true);
    }
    if (top->i_csr_wvalid && top->o_csr_wready) w_done = true;
    if (top->i_csr_arvalid && top->o_csr_arready) {
      ar_done = true;
      if (on_handshake) on_handshake(cycle, false);
    }
    b_seen = top->o_csr_bvalid;
    b_resp = top->o_csr_bresp;
    if (top->o_csr_bvalid && top->i_csr_bready) {
      b_seen = false;
      write_open = false;
      writes_done++;
      if (top->o_csr_bresp == 2) slverrs++;
      if (current_write.done) current_write.done(top->o_csr_bresp, last_write_exec);
    }
    r_seen = top->o_csr_rvalid;
    r_data = top->o_csr_rdata;
    if (top->o_csr_rvalid && top->i_csr_rready) {
      r_seen = false;
      read_open = false;
      reads_done++;
      if (current_read.done) current_read.done(top->o_csr_rdata, last_read_exec);
    }
  }

  void compare_outputs() {
    const Model &m = model;
    check(top->o_enable == m.enable, "o_enable %d, expected %d", top->o_enable, m.enable);
    check(top->o_resync == m.resync, "o_resync %d, expected %d", top->o_resync, m.resync);
    check(top->o_seconds_set == m.seconds_set, "o_seconds_set %d, expected %d",
          top->o_seconds_set, m.seconds_set);
    check(top->o_seconds_value == m.seconds_value, "o_seconds_value");
    check(top->o_irq == m.irq, "o_irq %d, expected %d", top->o_irq, m.irq);
    uint64_t base = ((uint64_t)m.ring_hi << 32) | m.ring_lo;
    check(top->o_ring_base == base, "o_ring_base 0x%llx, expected 0x%llx",
          (unsigned long long)top->o_ring_base, (unsigned long long)base);
    check(top->o_ring_slots == m.ring_slots, "o_ring_slots %u, expected %u", top->o_ring_slots,
          m.ring_slots);
    check(top->o_slot_pages == m.slot_pages, "o_slot_pages");
    check(top->o_consumer == m.consumer, "o_consumer %u, expected %u", top->o_consumer,
          m.consumer);
    uint64_t event_base = ((uint64_t)m.event_hi << 32) | m.event_lo;
    check(top->o_event_base == event_base, "o_event_base 0x%llx, expected 0x%llx",
          (unsigned long long)top->o_event_base, (unsigned long long)event_base);
    check(top->o_event_records == m.event_records, "o_event_records %u, expected %u", top->o_event_records,
          m.event_records);
    check(top->o_event_consumer == m.event_consumer, "o_event_consumer %u, expected %u", top->o_event_consumer,
          m.event_consumer);
    for (uint32_t fiber = 0; fiber < 8; fiber++) {
      uint32_t got = (uint32_t)(get_bits(top->o_sensor_count, 9 * fiber, 9));
      check(got == m.sensors[fiber], "o_sensor_count[%u] %u, expected %u", fiber, got, m.sensors[fiber]);
    }
    uint64_t grid_want[3] = {m.launch_delay | (m.grid_offset << 16),
                             (m.grid_offset >> 16) | ((uint64_t)m.grid_period << 16),
                             m.grid_period >> 16};
    for (int word = 0; word < 3; word++) {
      check(top->o_grid[word] == (uint32_t)grid_want[word], "o_grid word %d", word);
    }
    int lsb = cfg_width();
    for (const CfgField &field : CFG_LAYOUT) {
      lsb -= field.width;
      uint64_t got = get_bits(top->o_cfg, lsb, field.width);
      uint64_t want;
      if (field.word == -1) {
        want = m.epoch;
      } else if (field.word == -2) {
        want = m.layout_epoch;
      } else {
        want = (m.active[field.word] >> field.shift) & ((1ull << field.width) - 1);
      }
      check(got == want, "o_cfg bits %d+%d: 0x%llx, expected 0x%llx", lsb, field.width,
            (unsigned long long)got, (unsigned long long)want);
    }
  }

  WriteOp current_write{};
  ReadOp current_read{};
  bool write_open = false, read_open = false;
  bool aw_done = false, w_done = false, b_seen = false, ar_done = false, r_seen = false;
  uint32_t b_resp = 0, r_data = 0;
  std::deque<TableRead> table_due;
  std::deque<ThresholdRead> threshold_due;
};

// time, status and loop inputs keep moving; launches and drains follow a simple grid
struct Environment {
  uint32_t period = 400;
  uint32_t done_latency = 700;
  uint32_t phase = 0;
  uint32_t shot = 0;
  int event_percent = 3;
  int laser_percent = 5;
  int threshold_percent = 0;
  bool threshold_alternate = false;
  bool grid = false;
  bool random_status = true;
  std::deque<std::pair<uint64_t, uint32_t>> in_flight;

  // status inputs held and no events
  static Environment quiet() {
    Environment environment;
    environment.random_status = false;
    environment.event_percent = 0;
    return environment;
  }

  static void randomize_laser(Bench &bench) {
    Inputs &in = bench.in;
    in.laser_locked = bench.chance(50);
    in.laser_settled = bench.chance(50);
    in.laser_stage = bench.random(4);
    in.laser_freq = bench.rng();
    in.laser_mag = bench.random(0x10000);
  }

  void operator()(Bench &bench) {
    Inputs &in = bench.in;
    if (++in.ticks >= TICKS_PER_SECOND) {
      in.ticks = 0;
      in.seconds++;
    }
    if (random_status) {
      if (bench.chance(2)) in.lost_lock = !in.lost_lock;
      if (bench.chance(2)) in.ref_fault = !in.ref_fault;
      if (bench.chance(2)) in.timing_locked = !in.timing_locked;
      if (bench.chance(1)) in.dma_idle = !in.dma_idle;
      in.track_delay = bench.random(0x10000);
      in.track_freq = bench.random(0x1000000);
      in.producer = bench.random(2 * RING_SLOTS_MAX);
      in.event_producer = bench.random(2 * EVENT_RECORDS_MAX);
      if (bench.chance(laser_percent)) randomize_laser(bench);
    }
    for (int event = 0; event < EVENTS; event++) {
      if (bench.chance(event_percent)) in.events |= 1u << event;
    }
    if (threshold_alternate ? bench.cycle % 2 == 0 : bench.chance(threshold_percent)) {
      in.threshold_read = true;
      in.threshold_addr = bench.random(FIBERS) << 6 | bench.random(THRESHOLD_ZONES);
    }
    if (grid && in.running) {
      phase++;
      if (phase >= period) phase = 0;
      in.boundary = (phase == 0);
      if (phase == 10 || phase == period / 2 + 10) {
        in.launch = true;
        in.launch_shot = shot++;
        in_flight.push_back({bench.cycle + done_latency, in.launch_shot});
      }
    }
    if (!in_flight.empty() && in_flight.front().first <= bench.cycle) {
      in.shot_done = true;
      in.shot_done_num = in_flight.front().second;
      in_flight.pop_front();
    }
  }
};

uint32_t all_addresses[] = {
    MTH_ID,           MTH_CAPS,         MTH_CONTROL,          MTH_COMMIT,
    MTH_STATUS,       MTH_IRQ_STATUS,   MTH_IRQ_ENABLE,       MTH_TIME_SECONDS_SET,
    MTH_TIME_TICKS,   MTH_TIME_SECONDS, MTH_LOOP_FREQ,        MTH_LOOP_DELAY,
    MTH_VERSION,      MTH_GRID_PERIOD,  MTH_GRID_OFFSET,  MTH_GRID_LAUNCH_DELAY, MTH_RING_BASE_LO,
    MTH_RING_BASE_HI, MTH_RING_SLOTS,   MTH_RING_SLOT_PAGES,  MTH_RING_PRODUCER,
    MTH_RING_CONSUMER, MTH_EPOCH,       LASER_STATUS,         LASER_FREQ,
    EVENT_BASE_LO,    EVENT_BASE_HI,    EVENT_RECORDS,        EVENT_PRODUCER,
    EVENT_CONSUMER};

std::vector<uint32_t> mapped_addresses() {
  std::vector<uint32_t> list(std::begin(all_addresses), std::end(all_addresses));
  for (uint32_t event = 0; event < EVENTS; event++) list.push_back(MTH_COUNT(event));
  for (uint32_t word : bank_words()) {
    list.push_back(MTH_STAGING + 4 * word);
    list.push_back(MTH_ACTIVE + 4 * word);
  }
  return list;
}

void settle(Bench &bench, int clocks) {
  for (int count = 0; count < clocks; count++) bench.clock();
}

// a staging bank that passes every check at the given period
void write_good_bank(Bench &bench, uint32_t code, uint32_t bins) {
  bench.write(MTH_STAGING + MTH_BANK_CODE, code);
  bench.write(MTH_STAGING + MTH_BANK_BINS, bins);
  bench.write(MTH_STAGING + MTH_BANK_BIN_OFFSET, 3);
  bench.write(MTH_STAGING + MTH_BANK_ROUND_TRIP, bins + 3);
  bench.write(MTH_STAGING + MTH_BANK_GUARD, 4);
  bench.write(MTH_STAGING + MTH_BANK_GAUGE, 2);
  bench.write(MTH_STAGING + MTH_BANK_FIBERS, 3);
  bench.write(MTH_STAGING + MTH_BANK_MOD_DELAY, 20);
  bench.write(MTH_STAGING + MTH_BANK_SEARCH, MTH_BANK_SEARCH_RESET);
  bench.drain();
}

// reset values through the register header, then every access type
void test_access(Bench &bench) {
  bench.environment = nullptr;
  bench.reset(4);
  struct Expect {
    uint32_t addr, value;
  };
  const Expect resets[] = {
      {MTH_ID, MTH_ID_VALUE},
      {MTH_CAPS, CAPS_VALUE},
      {MTH_CONTROL, 0},
      {MTH_COMMIT, 0},
      {MTH_STATUS, MTH_STATUS_DMA_IDLE},
      {MTH_IRQ_STATUS, 0},
      {MTH_IRQ_ENABLE, 0},
      {MTH_TIME_SECONDS_SET, 0},
      {MTH_TIME_SECONDS, 0},
      {MTH_GRID_PERIOD, 0},
      {MTH_GRID_OFFSET, 0},
      {MTH_GRID_LAUNCH_DELAY, MTH_GRID_LAUNCH_DELAY_RESET},
      {MTH_RING_BASE_LO, 0},
      {MTH_RING_BASE_HI, 0},
      {MTH_RING_SLOTS, MTH_RING_SLOTS_RESET},
      {MTH_RING_SLOT_PAGES, MTH_RING_SLOT_PAGES_RESET},
      {MTH_RING_CONSUMER, 0},
      {MTH_EPOCH, 0},
      {LASER_STATUS, 0},
      {LASER_FREQ, 0},
      {EVENT_BASE_LO, 0},
      {EVENT_BASE_HI, 0},
      {EVENT_RECORDS, EVENT_RECORDS_RESET},
      {EVENT_PRODUCER, 0},
      {EVENT_CONSUMER, 0}};
  for (const Expect &expect : resets) {
    uint32_t value = bench.read_now(expect.addr);
    check(value == expect.value, "reset 0x%04x: 0x%08x, expected 0x%08x", expect.addr, value,
          expect.value);
  }
  for (uint32_t event = 0; event < EVENTS; event++) {
    check(bench.read_now(MTH_COUNT(event)) == 0, "reset COUNT[%u] not 0", event);
  }
  for (uint32_t word : bank_words()) {
    uint32_t staged = bench.read_now(MTH_STAGING + 4 * word);
    uint32_t active = bench.read_now(MTH_ACTIVE + 4 * word);
    check(staged == BANK_RESET[word] && active == BANK_RESET[word],
          "reset bank word %u: staging 0x%x active 0x%x, expected 0x%x", word, staged, active,
          BANK_RESET[word]);
  }
  note("reset values checked");
  check(cfg_width() == total_width(CFG_FIELDS), "cfg_t of %d bits in the bench, %d in the field list", cfg_width(),
        total_width(CFG_FIELDS));
  check(cfg_lsb(BANK_DECIMATE_BINS) == field_lsb(CFG_FIELDS, 0, "decimate_bins") &&
            cfg_lsb(BANK_DECIMATE_PAIRS) == field_lsb(CFG_FIELDS, 0, "decimate_pairs") &&
            cfg_lsb(BANK_LASER_AVERAGE) == field_lsb(CFG_FIELDS, 0, "laser_average"),
        "o_cfg positions of the bank words from 0x80 differ from the field list");

  // software builds against the register header, so it must give the same map
  check(MTH_BANK_WORDS == BANK_WORDS && MTH_EV_COUNT == (uint32_t)EVENTS && MTH_VERSION_VALUE == VERSION_VALUE,
        "register header: %u bank words, %u events, VERSION 0x%08x, expected %u, %d, 0x%08x",
        (uint32_t)MTH_BANK_WORDS, (uint32_t)MTH_EV_COUNT, (uint32_t)MTH_VERSION_VALUE, BANK_WORDS, EVENTS,
        VERSION_VALUE);
  check(MTH_LASER_STATUS == LASER_STATUS && MTH_LASER_FREQ == LASER_FREQ && MTH_BANK_LASER == BANK_LASER &&
            MTH_BANK_LASER_RESET == LASER_RESET && MTH_BANK_LASER_MASK == LASER_MASK &&
            MTH_CAUSE_LASER_AUX == CAUSE_AUX_LANE && MTH_CAUSE_LASER_BANDWIDTH == CAUSE_LASER_BANDWIDTH &&
            MTH_EV_LASER == EV_LASER && MTH_COUNT(MTH_EV_LASER) == 0x00B4u,
        "register header: laser offsets, reset value, mask, causes or event differ from the map");
  check(MTH_BANK_LASER_AVERAGE == BANK_LASER_AVERAGE && MTH_BANK_LASER_AVERAGE_RESET == LASER_AVERAGE_RESET &&
            MTH_BANK_LASER_AVERAGE_MASK == LASER_AVERAGE_MASK && MTH_LASER_AVERAGE_SHIFT_MASK == LASER_AVERAGE_MASK &&
            MTH_LASER_STATUS_SETTLED == LASER_STATUS_SETTLED,
        "register header: LASER_AVERAGE or SETTLED differ from the map");
  check(MTH_BANK_DECIMATE_PAIRS == BANK_DECIMATE_PAIRS && MTH_BANK_DECIMATE_BINS == BANK_DECIMATE_BINS &&
            MTH_BANK_DECIMATE_PAIRS_RESET == DECIMATE_PAIRS_RESET && MTH_BANK_DECIMATE_BINS_RESET == DECIMATE_BINS_RESET &&
            MTH_BANK_DECIMATE_PAIRS_MASK == DECIMATE_PAIRS_MASK && MTH_BANK_DECIMATE_BINS_MASK == DECIMATE_BINS_MASK &&
            MTH_CAUSE_DECIMATE_PAIRS == CAUSE_DECIMATE_PAIRS && MTH_CAUSE_DECIMATE_BINS == CAUSE_DECIMATE_BINS &&
            MTH_DECIMATE_PAIRS_MAX == DECIMATE_PAIRS_MAX && MTH_FLAG_TWO_TRAILERS == (1u << 6),
        "register header: DECIMATE words, causes 13 and 14 or flag 6 differ from the map");

  // VERSION carries release 1.5 and ignores a write with OKAY
  uint32_t version = bench.read_now(MTH_VERSION);
  uint32_t major = (version & MTH_VERSION_MAJOR_MASK) >> MTH_VERSION_MAJOR_SHIFT;
  uint32_t minor = (version & MTH_VERSION_MINOR_MASK) >> MTH_VERSION_MINOR_SHIFT;
  check(version == VERSION_VALUE && major == 1 && minor == 5, "VERSION 0x%08x (release %u.%u), expected 0x%08x",
        version, major, minor, VERSION_VALUE);
  uint32_t version_resp = bench.write_now(MTH_VERSION, ~version);
  uint32_t version_after = bench.read_now(MTH_VERSION);
  check(version_resp == 0 && version_after == version,
        "VERSION write: resp %u, reads 0x%08x after it", version_resp, version_after);

  // every mapped register written with random data and read back, checked by the model
  Environment environment;
  environment.event_percent = 1;
  bench.environment = std::ref(environment);
  std::vector<uint32_t> addresses = mapped_addresses();
  for (int round = 0; round < 6; round++) {
    for (uint32_t addr : addresses) {
      uint32_t data = bench.rng();
      if (addr == MTH_CONTROL) data &= ~MTH_CONTROL_ENABLE;
      if (addr == MTH_COMMIT) continue;
      if (addr == MTH_IRQ_ENABLE) data = 0;
      // bits above the index field are left clear, because the page does not
      // say whether the range check of these two sees them
      if (addr == EVENT_RECORDS || addr == EVENT_CONSUMER) data &= EVENT_INDEX_MASK;
      bench.write(addr, data);
      bench.read(addr);
      if (bench.chance(30)) bench.read(addresses[bench.random(addresses.size())]);
    }
    bench.drain();
  }
  // ring registers with small valid values so that their writes also succeed
  for (int round = 0; round < 40; round++) {
    bench.in.dma_idle = bench.chance(70);
    bench.write(MTH_RING_SLOTS, bench.random(6) == 0 ? 0 : 1 + bench.random(RING_SLOTS_MAX + 2));
    bench.write(MTH_RING_SLOT_PAGES, bench.random(3));
    bench.write(MTH_RING_CONSUMER, bench.random(2 * 8 + 2));
    bench.write(MTH_RING_BASE_LO, bench.rng());
    bench.read(MTH_RING_SLOTS);
    bench.read(MTH_RING_CONSUMER);
    bench.drain();
  }
  // unmapped addresses read 0 and ignore writes
  for (int round = 0; round < 200; round++) {
    uint32_t addr = bench.random(0x10000);
    bench.write(addr, bench.rng());
    bench.read(addr);
  }
  bench.drain();
  note("access: %llu writes, %llu reads", (unsigned long long)bench.writes_done,
       (unsigned long long)bench.reads_done);
}

// refused writes change nothing
void test_slverr(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);
  struct Case {
    uint32_t addr, data;
    bool enable, dma_idle;
    uint32_t resp;
  };
  const Case cases[] = {
      {MTH_GRID_LAUNCH_DELAY, 7, false, true, 2},      {MTH_GRID_LAUNCH_DELAY, 0x10007, false, true, 2},
      {MTH_GRID_LAUNCH_DELAY, 8, false, true, 0},      {MTH_RING_BASE_LO, 0x12345000, true, true, 2},
      {MTH_RING_BASE_HI, 0x12, false, false, 2},       {MTH_RING_BASE_HI, 0x12, false, true, 0},
      {MTH_RING_SLOTS, 0, false, true, 2},             {MTH_RING_SLOTS, RING_SLOTS_MAX + 1, false, true, 2},
      {MTH_RING_SLOTS, RING_SLOTS_MAX, false, true, 0}, {MTH_RING_SLOTS, 4, true, true, 2},
      {MTH_RING_SLOTS, 4, false, true, 0},             {MTH_RING_SLOT_PAGES, 0, false, true, 2},
      {MTH_RING_SLOT_PAGES, 0x10000, false, true, 2},  {MTH_RING_SLOT_PAGES, 3, false, false, 2},
      {MTH_RING_SLOT_PAGES, 3, false, true, 0},        {MTH_RING_CONSUMER, 8, true, false, 2},
      {MTH_RING_CONSUMER, 7, true, false, 0},          {MTH_RING_CONSUMER, 0xFFFFFFFF, false, true, 2},
      {MTH_RING_PRODUCER, 5, false, true, 0},          {MTH_ID, 5, false, true, 0}};
  for (const Case &item : cases) {
    bench.in.dma_idle = item.dma_idle;
    bench.write_now(MTH_CONTROL, item.enable ? MTH_CONTROL_ENABLE : 0);
    uint32_t resp = bench.write_now(item.addr, item.data);
    check(resp == item.resp, "write 0x%04x = 0x%x (enable %d idle %d): resp %u, expected %u",
          item.addr, item.data, item.enable, item.dma_idle, resp, item.resp);
  }
  bench.write_now(MTH_CONTROL, 0);
  bench.in.dma_idle = true;
  // staging while pending: running with no boundary keeps the commit pending
  bench.write_now(MTH_GRID_PERIOD, 100000);
  bench.in.running = true;
  write_good_bank(bench, 7, 100);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit not pending");
  uint32_t before = bench.read_now(MTH_STAGING + MTH_BANK_BINS);
  uint32_t resp = bench.write_now(MTH_STAGING + MTH_BANK_BINS, 200);
  check(resp == 2, "staging write while pending: resp %u", resp);
  check(bench.read_now(MTH_STAGING + MTH_BANK_BINS) == before, "refused staging write changed it");
  check(bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING) == 0, "commit while pending refused");
  note("slverr: %llu refused writes", (unsigned long long)bench.slverrs);
}

// each commit check alone, then random banks against the model
void test_commit(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.write_now(MTH_GRID_PERIOD, 5000);
  struct Case {
    uint32_t offset, value, cause;
  };
  // the base bank: code 7, bins 100, offset 3, round trip 103, guard 4, gauge 2, fibers 3
  const Case cases[] = {{MTH_BANK_CODE, 5, 1},          {MTH_BANK_CODE, 10, 1},
                        {MTH_BANK_BINS, 0, 2},          {MTH_BANK_BINS, MAX_BINS + 1, 2},
                        {MTH_BANK_GAUGE, 0, 3},         {MTH_BANK_GAUGE, 17, 3},
                        {MTH_BANK_GAUGE, 16, 0},        {MTH_BANK_ROUND_TRIP, 102, 4},
                        {MTH_BANK_ROUND_TRIP, 493, 0},  {MTH_BANK_ROUND_TRIP, 494, 5},
                        {MTH_BANK_CODE, 9, 0},          {MTH_BANK_FIBERS, 0, 6},
                        {MTH_BANK_FIBERS, 4, 6},        {MTH_BANK_FIBERS, 1, 0},
                        {MTH_BANK_UNWRAP, 0x02, 7},     {MTH_BANK_UNWRAP, 0x13, 0},
                        {MTH_BANK_MOD_DELAY, 632, 0},   {MTH_BANK_MOD_DELAY, 633, 9},
                        {MTH_BANK_SEARCH, 0x0402085C, 0}, {MTH_BANK_SEARCH, 0x0402085D, 9},
                        {MTH_BANK_SEARCH, 0x04025C10, 0}, {MTH_BANK_SEARCH, 0x04025D10, 9}};
  for (const Case &item : cases) {
    write_good_bank(bench, 7, 100);
    bench.write_now(MTH_STAGING + MTH_BANK_UNWRAP, 0);
    bench.write_now(MTH_STAGING + item.offset, item.value);
    bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
    uint32_t commit = bench.read_now(MTH_COMMIT);
    uint32_t cause = (commit & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT;
    bool error = commit & MTH_COMMIT_ERROR;
    if (item.cause) {
      check(error && cause == item.cause && !(commit & MTH_COMMIT_PENDING),
            "bank word 0x%02x = %u: COMMIT 0x%x, expected cause %u", item.offset, item.value,
            commit, item.cause);
    } else {
      check(!error, "bank word 0x%02x = %u: refused with cause %u", item.offset, item.value, cause);
    }
    bench.drain();
    for (int wait = 0; wait < 5; wait++) bench.clock();
  }
  // frame check: 2 fibers of 1000 outputs need 8036 bytes
  write_good_bank(bench, 6, 1002);
  bench.write_now(MTH_GRID_PERIOD, 100000);
  bench.write_now(MTH_RING_SLOT_PAGES, 1);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(((bench.read_now(MTH_COMMIT) & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT) == 8,
        "frame of 8036 bytes in one page not refused with cause 8");
  bench.write_now(MTH_RING_SLOT_PAGES, 2);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(!(bench.read_now(MTH_COMMIT) & MTH_COMMIT_ERROR), "frame of 8036 bytes in two pages refused");
  settle(bench, 5);

  // spacing from the round trip: bins 64 at offset 0 pass, a 55 km cable round trip does not
  bench.write_now(MTH_GRID_PERIOD, 8 * (64 + 64 + 16));
  write_good_bank(bench, 6, 64);
  bench.write_now(MTH_STAGING + MTH_BANK_BIN_OFFSET, 0);
  bench.write_now(MTH_STAGING + MTH_BANK_GUARD, 16);
  bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, 1);
  bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, 64);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(!(bench.read_now(MTH_COMMIT) & MTH_COMMIT_ERROR), "spacing at round trip 64 refused");
  settle(bench, 5);
  bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, 32500);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = bench.read_now(MTH_COMMIT);
  check((commit & MTH_COMMIT_ERROR) && ((commit & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT) == 5,
        "round trip 32500 with bins 64: COMMIT 0x%x, expected cause 5", commit);

  // random banks, the model names the cause; commits apply at once while not running
  for (int round = 0; round < 300; round++) {
    if (bench.chance(50)) {
      uint32_t code = 6 + bench.random(4);
      uint32_t bins = 2 + bench.random(300);
      uint32_t offset = bench.random(50);
      uint32_t round_trip = offset + bins + bench.random(100);
      uint32_t guard = bench.random(256);
      uint32_t spacing = 8 * (round_trip + (1u << code) + guard);
      bench.write(MTH_STAGING + MTH_BANK_CODE, code);
      bench.write(MTH_STAGING + MTH_BANK_BINS, bins);
      bench.write(MTH_STAGING + MTH_BANK_BIN_OFFSET, offset);
      bench.write(MTH_STAGING + MTH_BANK_ROUND_TRIP, round_trip);
      bench.write(MTH_STAGING + MTH_BANK_GUARD, guard);
      bench.write(MTH_STAGING + MTH_BANK_GAUGE, 1 + bench.random(std::min(bins - 1, 16u)));
      bench.write(MTH_STAGING + MTH_BANK_FIBERS, 1 + bench.random(3));
      bench.write(MTH_STAGING + MTH_BANK_UNWRAP, bench.random(256) | 0x10);
      bench.write(MTH_STAGING + MTH_BANK_MOD_DELAY, bench.random(spacing));
      bench.write(MTH_GRID_PERIOD, spacing + bench.random(100));
      bench.write(MTH_STAGING + BANK_DECIMATE_PAIRS, 1 + bench.random(4));
      bench.write(MTH_STAGING + BANK_DECIMATE_BINS, 1u << bench.random(3));
    }
    const uint32_t words[] = {MTH_BANK_CODE,   MTH_BANK_BINS,      MTH_BANK_BIN_OFFSET, MTH_BANK_ROUND_TRIP,
                              MTH_BANK_GUARD,  MTH_BANK_GAUGE,     MTH_BANK_FIBERS,     MTH_BANK_UNWRAP,
                              MTH_BANK_MOD_DELAY, BANK_DECIMATE_PAIRS, BANK_DECIMATE_BINS};
    uint32_t word = words[bench.random(11)];
    uint32_t value;
    const uint32_t pairs[] = {0, 1, 2, 255, 256, 257, 511};
    switch (word) {
      case BANK_DECIMATE_PAIRS: value = bench.chance(50) ? pairs[bench.random(7)] : bench.random(600); break;
      case BANK_DECIMATE_BINS: value = bench.random(34); break;
      case MTH_BANK_CODE: value = 5 + bench.random(6); break;
      case MTH_BANK_BINS: value = bench.random(400); break;
      case MTH_BANK_BIN_OFFSET: value = bench.random(100); break;
      case MTH_BANK_ROUND_TRIP: value = bench.random(700); break;
      case MTH_BANK_GUARD: value = bench.random(64); break;
      case MTH_BANK_GAUGE: value = bench.random(20); break;
      case MTH_BANK_FIBERS: value = bench.random(6); break;
      case MTH_BANK_UNWRAP: value = bench.random(256); break;
      default: value = bench.random(3000); break;
    }
    if (bench.chance(50)) bench.write(MTH_STAGING + word, value);
    if (bench.chance(10)) bench.write(MTH_GRID_PERIOD, 2000 + bench.random(8000));
    if (bench.chance(10)) bench.write(MTH_RING_SLOT_PAGES, bench.random(3));
    if (bench.chance(70)) bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    bench.read(MTH_COMMIT);
    bench.read(MTH_EPOCH);
    if (bench.chance(10)) bench.write(MTH_CONTROL, bench.random(2));
    bench.drain();
  }
  note("commit: %llu applied, %llu refused", (unsigned long long)bench.model.applies,
       (unsigned long long)bench.model.refusals);
  check(bench.model.applies > 20 && bench.model.refusals > 20, "commit: too few of either kind");
}

// apply at a pair boundary, a commit in the boundary clock, and pending until drained
void test_boundary(Bench &bench) {
  Environment environment;
  environment.grid = true;
  environment.period = 400;
  environment.done_latency = 900;
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.write_now(MTH_GRID_PERIOD, 100000);
  bench.in.running = true;
  uint64_t same_clock = 0, next_clock = 0;
  std::vector<uint64_t> boundaries;
  auto environment_logged = [&](Bench &b) {
    environment(b);
    if (b.in.boundary) boundaries.push_back(b.cycle);
  };
  bench.environment = environment_logged;
  uint32_t bins = 50;
  for (int round = 0; round < 24; round++) {
    // the commit handshake is placed so that it is handled in, or a clock before, a boundary
    int shift = round % 3;
    if (shift != 2) bins++;
    write_good_bank(bench, 6 + round % 4, bins);
    while (environment.phase != environment.period - 4 + shift) bench.clock();
    uint64_t handled = 0;
    bench.back_pressure = false;
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING, [&](uint32_t, uint64_t exec) { handled = exec; });
    uint64_t applied_epoch = bench.model.epoch;
    bench.drain();
    // enable toggled in the boundary clock of an apply that keeps the layout
    if (shift == 2) {
      while (environment.phase != environment.period - 2) bench.clock();
      uint32_t layout = bench.model.layout_epoch;
      bool rise = !bench.model.enable;
      bench.write(MTH_CONTROL, rise ? MTH_CONTROL_ENABLE : 0);
      bench.drain();
      settle(bench, 3);
      if (rise) {
        check(bench.model.layout_epoch == ((layout + 1) & 0xFF),
              "round %d: layout epoch %u after an enable rise in the apply clock, expected %u",
              round, bench.model.layout_epoch, (layout + 1) & 0xFF);
      }
    }
    bench.back_pressure = true;
    uint64_t boundary_clock = 0;
    // poll pending back to back until it clears
    uint64_t clears = 0;
    for (int polls = 0; polls < 2000 && !clears; polls++) {
      bench.read(MTH_COMMIT, [&](uint32_t data, uint64_t) {
        if (!(data & MTH_COMMIT_PENDING)) clears = bench.cycle;
      });
      if (bench.chance(20)) bench.write(MTH_STAGING + MTH_BANK_FADE, bench.rng());
      bench.drain();
      if (!boundary_clock && bench.model.epoch != applied_epoch) boundary_clock = bench.cycle;
    }
    check(clears != 0, "round %d: pending never cleared", round);
    // the bank changes in the clock after the first boundary after the commit clock
    uint64_t expected = 0;
    for (uint64_t boundary : boundaries) {
      if (boundary > handled) {
        expected = boundary + 1;
        break;
      }
    }
    uint64_t changed = 0;
    for (uint64_t change : bench.epoch_changes) {
      if (change > handled) {
        changed = change;
        break;
      }
    }
    bool in_boundary = std::find(boundaries.begin(), boundaries.end(), handled) != boundaries.end();
    check(changed == expected, "round %d: commit handled at %llu%s, bank changed at %llu, expected %llu",
          round, (unsigned long long)handled, in_boundary ? " (a boundary clock)" : "",
          (unsigned long long)changed, (unsigned long long)expected);
    if (in_boundary) same_clock++;
    else next_clock++;
  }
  note("boundary: %llu commits in a boundary clock, %llu just before, %llu applies",
       (unsigned long long)same_clock, (unsigned long long)next_clock,
       (unsigned long long)bench.model.applies);
  check(same_clock >= 4, "boundary: too few commits in a boundary clock");
  check(bench.model.applies >= 24, "boundary: %llu applies", (unsigned long long)bench.model.applies);

  // stopped block: disabled, or enabled and waiting for the origin, applies at once
  bench.in.running = false;
  for (int wait = 0; wait < 1200; wait++) bench.clock();
  environment.in_flight.clear();
  for (int round = 0; round < 4; round++) {
    write_good_bank(bench, 6, 60 + round);
    bench.write_now(MTH_CONTROL, round % 2 ? MTH_CONTROL_ENABLE : 0);
    bench.back_pressure = false;
    uint64_t commit_exec = 0;
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING, [&](uint32_t, uint64_t exec) { commit_exec = exec; });
    bench.drain();
    bench.clock();
    bench.clock();
    uint32_t commit = 0;
    uint64_t read_exec = 0;
    bench.read(MTH_COMMIT, [&](uint32_t data, uint64_t exec) {
      commit = data;
      read_exec = exec;
    });
    bench.drain();
    bench.back_pressure = true;
    note("stopped commit handled at %llu, pending reads %u at %llu", (unsigned long long)commit_exec,
         commit & 1, (unsigned long long)read_exec);
    check(!(commit & MTH_COMMIT_PENDING), "stopped block: commit still pending %llu clocks later",
          (unsigned long long)(read_exec - commit_exec));
  }
  // stopped, but shots of the old epoch still in flight: pending until the last is done
  bench.in.running = true;
  for (int wait = 0; wait < 500; wait++) bench.clock();
  bench.in.running = false;
  check(!environment.in_flight.empty(), "no shot in flight for the drain case");
  write_good_bank(bench, 7, 70);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "drain: pending cleared with shots in flight");
  while (!environment.in_flight.empty()) bench.clock();
  for (int wait = 0; wait < 4; wait++) bench.clock();
  check(!(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "drain: pending after the last shot left");
}

// the last shot launched before an apply never reports its end, as when two
// origins cut it in turn: the done of the next shot ends the drain
void test_drain_lost(Bench &bench) {
  Environment environment;
  environment.grid = true;
  environment.period = 400;
  environment.done_latency = 900;
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.write_now(MTH_GRID_PERIOD, 100000);
  bench.in.running = true;
  bench.back_pressure = false;
  for (int round = 0; round < 8; round++) {
    write_good_bank(bench, 6 + round % 4, 50 + round);
    uint32_t epoch = bench.model.epoch;
    bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
    for (int wait = 0; wait < 1000 && bench.model.epoch == epoch; wait++) bench.clock();
    check(bench.model.epoch != epoch && bench.model.draining, "round %d: no apply with a drain", round);
    uint32_t lost = bench.model.drain_shot;
    auto lost_entry = std::find_if(environment.in_flight.begin(), environment.in_flight.end(),
                                   [&](const std::pair<uint64_t, uint32_t> &entry) { return entry.second == lost; });
    check(lost_entry != environment.in_flight.end(), "round %d: shot %u not in flight", round, lost);
    if (lost_entry == environment.in_flight.end()) break;
    environment.in_flight.erase(lost_entry);
    // the next shot launches under the new epoch
    uint64_t next_due = 0;
    for (int wait = 0; wait < 1000 && !next_due; wait++) {
      bench.clock();
      for (const auto &entry : environment.in_flight) {
        if (entry.second == lost + 1) next_due = entry.first;
      }
    }
    check(next_due != 0, "round %d: shot %u never launched", round, lost + 1);
    uint64_t cleared = 0;
    for (int polls = 0; polls < 3000 && !cleared; polls++) {
      if (!(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING)) cleared = bench.cycle;
    }
    check(cleared != 0, "round %d: pending never cleared after shot %u was lost", round, lost);
    check(cleared > next_due, "round %d: pending cleared at %llu, before the done of shot %u at %llu",
          round, (unsigned long long)cleared, lost + 1, (unsigned long long)next_due);
    if (!cleared) break;
  }
  note("drain_lost: %llu applies", (unsigned long long)bench.model.applies);
}

// requests that meet in one clock
void test_meet(Bench &bench) {
  Environment environment;
  environment.event_percent = 0;
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.back_pressure = false;
  uint64_t counter_meets = 0, w1c_meets = 0, wrap_meets = 0, write_read_meets = 0;
  uint64_t consumer_meets = 0;
  uint64_t pending_event = 0;
  uint64_t event_delay = 1;
  int pending_bit = -1;
  // events land in the clock after a handshake, which is the clock the request is handled
  bench.on_handshake = [&](uint64_t clock, bool) { pending_event = clock + event_delay; };
  auto environment_with_event = [&](Bench &b) {
    environment(b);
    if (pending_bit >= 0 && b.cycle == pending_event) b.in.events |= 1u << pending_bit;
  };
  bench.environment = environment_with_event;
  bench.write_now(MTH_IRQ_ENABLE, (1u << EVENTS) - 1);
  for (int round = 0; round < 40; round++) {
    pending_bit = (int)bench.random(EVENTS);
    uint32_t before_count = bench.model.count[pending_bit];
    uint32_t value = 0;
    uint64_t exec = 0;
    bench.read(MTH_COUNT(pending_bit), [&](uint32_t data, uint64_t when) {
      value = data;
      exec = when;
    });
    bench.drain();
    if (exec == pending_event && bench.model.count[pending_bit] == before_count + 1) {
      counter_meets++;
      check(value == before_count, "counter read with increment: %u, expected %u", value,
            before_count);
    }
    // w1c of a bit in the clock of its event
    pending_bit = (int)bench.random(EVENTS);
    uint64_t write_exec = 0;
    bench.write(MTH_IRQ_STATUS, 1u << pending_bit, [&](uint32_t, uint64_t when) { write_exec = when; });
    bench.drain();
    if (write_exec == pending_event) {
      w1c_meets++;
      check(bench.read_now(MTH_IRQ_STATUS) & (1u << pending_bit), "w1c cleared a bit set in its clock");
    }
    // consumer write in the clock of a publication: both take effect. The new
    // consumer reaches the DMA one clock after the write is handled, so the
    // publication comes in that clock.
    pending_bit = EV_FRAME;
    event_delay = 2;
    uint32_t frames_before = bench.model.count[EV_FRAME];
    uint32_t consumer_value = bench.random(2);
    uint64_t consumer_exec = 0;
    bench.write(MTH_RING_CONSUMER, consumer_value,
                [&](uint32_t, uint64_t when) { consumer_exec = when; });
    bench.drain();
    pending_bit = -1;
    event_delay = 1;
    if (consumer_exec + 1 == pending_event) {
      consumer_meets++;
      check(bench.read_now(MTH_RING_CONSUMER) == consumer_value,
            "consumer write with a publication: consumer not taken");
      uint32_t frames = bench.read_now(MTH_COUNT(EV_FRAME));
      check(frames == frames_before + 1,
            "consumer write with a publication: %u frames counted, expected %u", frames,
            frames_before + 1);
    }
    pending_bit = -1;
    bench.write_now(MTH_IRQ_STATUS, (1u << EVENTS) - 1);
  }
  bench.on_handshake = nullptr;
  // time: ticks and seconds of the read clock, around every wrap
  for (int round = 0; round < 3 * TICKS_PER_SECOND; round++) {
    uint32_t ticks = 0;
    uint64_t exec = 0;
    bench.read(MTH_TIME_TICKS, [&](uint32_t data, uint64_t when) {
      ticks = data;
      exec = when;
    });
    bench.drain();
    uint32_t seconds = bench.read_now(MTH_TIME_SECONDS);
    (void)seconds;
    if (ticks == 0) wrap_meets++;
    (void)exec;
    bench.clock();
  }
  // write and read presented in the same clock: the read sees the write
  for (int round = 0; round < 20; round++) {
    uint32_t data = bench.rng();
    uint32_t value = 0;
    bench.write(MTH_GRID_OFFSET, data);
    bench.read(MTH_GRID_OFFSET, [&](uint32_t got, uint64_t) { value = got; });
    bench.drain();
    check(value == data, "read with write in one clock: 0x%08x, expected 0x%08x", value, data);
    write_read_meets++;
  }
  note("meetings: %llu counter reads with increment, %llu w1c with event, %llu reads at a wrap, "
       "%llu write and read, %llu consumer writes with a publication",
       (unsigned long long)counter_meets, (unsigned long long)w1c_meets,
       (unsigned long long)wrap_meets, (unsigned long long)write_read_meets,
       (unsigned long long)consumer_meets);
  check(counter_meets >= 10 && w1c_meets >= 10 && wrap_meets >= 1 && consumer_meets >= 10,
        "meetings not reached");
  bench.back_pressure = true;
}

// reset in mid-traffic, then an access in the first clock after it
void test_reset(Bench &bench) {
  Environment environment;
  environment.grid = true;
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.in.running = true;
  std::vector<uint32_t> addresses = mapped_addresses();
  for (int round = 0; round < 8; round++) {
    for (int count = 0; count < 30; count++) {
      uint32_t addr = addresses[bench.random(addresses.size())];
      if (addr == MTH_CONTROL || addr == MTH_IRQ_ENABLE) continue;
      bench.write(addr, bench.rng());
      bench.read(addresses[bench.random(addresses.size())]);
    }
    bench.write(MTH_IRQ_ENABLE, bench.rng());
    bench.write(MTH_CONTROL, 1);
    for (int wait = bench.random(300); wait > 0; wait--) bench.clock();
    // present a write and a read while reset is low and hold them through its end
    bench.reset(1 + bench.random(3));
    bench.back_pressure = false;
    uint64_t reset_end = bench.cycle;
    uint64_t write_exec = 0, read_exec = 0;
    uint32_t value = 0;
    bench.write(MTH_GRID_OFFSET, 0xABCD0000u + round, [&](uint32_t, uint64_t when) { write_exec = when; });
    bench.read(MTH_RING_SLOTS, [&](uint32_t data, uint64_t when) {
      value = data;
      read_exec = when;
    });
    bench.drain();
    bench.back_pressure = true;
    check(value == MTH_RING_SLOTS_RESET, "ring slots after reset: %u", value);
    note("reset ended at %llu: write handled at %llu, read at %llu", (unsigned long long)reset_end,
         (unsigned long long)write_exec, (unsigned long long)read_exec);
    check(write_exec == reset_end + 2, "first write after reset handled at %llu, expected %llu",
          (unsigned long long)write_exec, (unsigned long long)(reset_end + 2));
    check(bench.read_now(MTH_GRID_OFFSET) == 0xABCD0000u + round, "write after reset lost");
  }

  // the laser registers and event 13 read their reset values from the first read after reset
  for (int round = 0; round < 6; round++) {
    environment.random_status = true;
    environment.event_percent = 3;
    for (int count = 0; count < 20; count++) {
      bench.write(MTH_STAGING + BANK_LASER, bench.rng());
      bench.write(MTH_STAGING + BANK_LASER_AVERAGE, bench.rng());
      bench.in.events |= 1u << EV_LASER;
      bench.write(MTH_IRQ_ENABLE, 1u << EV_LASER);
      bench.read(MTH_COUNT(EV_LASER));
    }
    bench.write(MTH_STAGING + BANK_LASER, LASER_RESET ^ 0x00101000u);
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    for (int wait = 200 + bench.random(300); wait > 0; wait--) bench.clock();
    check(bench.model.count[EV_LASER] > 0, "no event 13 before the reset");

    environment.random_status = false;
    environment.event_percent = 0;
    bench.in.laser_locked = false;
    bench.in.laser_settled = false;
    bench.in.laser_stage = 0;
    bench.in.laser_freq = 0;
    bench.in.laser_mag = 0;
    bench.reset(1 + bench.random(3));
    bench.back_pressure = false;
    uint64_t reset_end = bench.cycle;
    struct Probe {
      uint32_t addr, value, read;
      uint64_t exec;
    };
    Probe probes[] = {{MTH_STAGING + BANK_LASER, LASER_RESET, 0, 0},
                      {MTH_ACTIVE + BANK_LASER, LASER_RESET, 0, 0},
                      {MTH_STAGING + BANK_LASER_AVERAGE, LASER_AVERAGE_RESET, 0, 0},
                      {MTH_ACTIVE + BANK_LASER_AVERAGE, LASER_AVERAGE_RESET, 0, 0},
                      {MTH_COUNT(EV_LASER), 0, 0, 0},
                      {MTH_IRQ_STATUS, 0, 0, 0},
                      {MTH_IRQ_ENABLE, 0, 0, 0},
                      {LASER_STATUS, 0, 0, 0},
                      {LASER_FREQ, 0, 0, 0},
                      {MTH_VERSION, VERSION_VALUE, 0, 0}};
    Probe *first = &probes[round % 4];
    std::swap(probes[0], *first);
    for (Probe &probe : probes) {
      bench.read(probe.addr, [&probe](uint32_t data, uint64_t when) {
        probe.read = data;
        probe.exec = when;
      });
    }
    bench.drain();
    bench.back_pressure = true;
    check(probes[0].exec == reset_end + 2, "first read after reset handled at %llu, expected %llu",
          (unsigned long long)probes[0].exec, (unsigned long long)(reset_end + 2));
    for (const Probe &probe : probes) {
      check(probe.read == probe.value, "read 0x%04x after reset: 0x%08x, expected 0x%08x", probe.addr,
            probe.read, probe.value);
    }
    check(!bench.top->o_irq, "o_irq after reset");
  }
  environment.random_status = true;
  environment.event_percent = 3;
  note("reset: laser registers read back their reset values after 6 resets");
}

// S tables

uint32_t random_table_addr(Bench &bench, bool sensor) {
  uint32_t fiber = bench.random(8);
  return sensor ? MTH_SENSOR(fiber, bench.random(SENSOR_ENTRIES)) : MTH_BITMAP(fiber, bench.random(FIBER_WORDS));
}

uint32_t random_table_data(Bench &bench, bool sensor) {
  uint32_t data = bench.rng();
  return sensor && bench.chance(50) ? MTH_SENSOR_ENTRY(data, data >> 16) : data;
}

// every bitmap word and sensor entry of the fibers in the mask
void fill_tables(Bench &bench, uint32_t fibers) {
  for (uint32_t fiber = 0; fiber < 8; fiber++) {
    if (!(fibers >> fiber & 1)) continue;
    for (uint32_t word = 0; word < FIBER_WORDS; word++) bench.write(MTH_BITMAP(fiber, word), bench.rng());
    for (uint32_t index = 0; index < SENSOR_ENTRIES; index++) {
      bench.write(MTH_SENSOR(fiber, index), random_table_data(bench, true));
    }
    bench.drain();
  }
}

// datapath requests of one clock, each table asked with its own chance
struct Datapath {
  int bitmap_percent = 0;
  int sensor_percent = 0;
  uint64_t bitmap_requests = 0, sensor_requests = 0;

  void operator()(Bench &bench) {
    Inputs &in = bench.in;
    if (!in.rst_n) return;
    if (bench.chance(bitmap_percent)) {
      in.bitmap_read = true;
      in.bitmap_addr = bench.random(8) << 7 | bench.random(FIBER_WORDS);
      bitmap_requests++;
    }
    if (bench.chance(sensor_percent)) {
      in.sensor_read = true;
      in.sensor_addr = bench.random(8) << 8 | bench.random(SENSOR_ENTRIES);
      sensor_requests++;
    }
  }
};

// the environment and then the datapath drive the inputs of every clock
void drive_with(Bench &bench, Environment &environment, Datapath &datapath) {
  bench.environment = [&environment, &datapath](Bench &b) {
    environment(b);
    datapath(b);
  };
}

// commit the staging bank with these fibers while stopped, and wait until it is applied
void commit_fibers(Bench &bench, uint32_t fibers) {
  bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, fibers);
  check(bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING) == 0, "commit of fibers 0x%02x refused", fibers);
  for (int poll = 0; poll < 100 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  uint32_t active = bench.read_now(MTH_ACTIVE + MTH_BANK_FIBERS);
  check(active == fibers, "active fibers 0x%02x, expected 0x%02x", active, fibers);
}

// reset values of S, then every register and table address with random data
void test_s_access(Bench &bench) {
  bench.environment = nullptr;
  bench.reset(4);
  check(bench.read_now(MTH_CAPS) == CAPS_VALUE, "CAPS 0x%08x", bench.read_now(MTH_CAPS));
  check(bench.read_now(MTH_VERSION) == VERSION_VALUE, "VERSION 0x%08x",
        bench.read_now(MTH_VERSION));
  uint32_t staged = bench.read_now(MTH_STAGING + MTH_BANK_FIBERS);
  uint32_t active = bench.read_now(MTH_ACTIVE + MTH_BANK_FIBERS);
  check(staged == MTH_BANK_FIBERS_RESET_S && active == MTH_BANK_FIBERS_RESET_S,
        "FIBERS after reset: staging 0x%x active 0x%x, expected 0x%x", staged, active, MTH_BANK_FIBERS_RESET_S);
  for (uint32_t fiber = 0; fiber < 8; fiber++) {
    check(bench.read_now(MTH_SENSORS(fiber)) == 0, "SENSORS[%u] not 0 after reset", fiber);
  }
  note("S reset values checked");

  Environment environment;
  environment.event_percent = 1;
  Datapath datapath{30, 30};
  drive_with(bench, environment, datapath);
  fill_tables(bench, 0xFF);
  std::vector<uint32_t> addresses = mapped_addresses();
  for (uint32_t fiber = 0; fiber < 8; fiber++) addresses.push_back(MTH_SENSORS(fiber));
  for (int round = 0; round < 4; round++) {
    for (uint32_t addr : addresses) {
      uint32_t data = bench.rng();
      if (addr == MTH_CONTROL) data &= ~MTH_CONTROL_ENABLE;
      if (addr == MTH_COMMIT) continue;
      if (addr == MTH_IRQ_ENABLE) data = 0;
      if (table_of(addr) == Table::SENSORS && bench.chance(70)) data = bench.random(300);
      bench.write(addr, data);
      bench.read(addr);
      bool sensor = bench.chance(50);
      uint32_t table_addr = random_table_addr(bench, sensor);
      bench.write(table_addr, random_table_data(bench, sensor));
      bench.read(table_addr);
      if (bench.chance(30)) bench.read(random_table_addr(bench, !sensor));
    }
    bench.drain();
  }
  // table space that is not mapped: bitmap words past the window, gaps between tables
  for (int round = 0; round < 200; round++) {
    uint32_t addr;
    switch (round % 4) {
      case 0: addr = MTH_BITMAP(bench.random(8), 0) + 4 * (FIBER_WORDS + bench.random(128 - FIBER_WORDS + 1)); break;
      case 1: addr = MTH_SENSORS(8) + 4 * bench.random(56); break;
      case 2: addr = 0x5000 + 4 * bench.random(0xC00); break;
      default: addr = 0xA000 + 4 * bench.random(0x1800); break;
    }
    addr &= 0xFFFC;
    if (table_of(addr) != Table::NONE) continue;
    bench.write(addr, bench.rng());
    bench.read(addr);
  }
  bench.drain();
  note("S access: %llu writes, %llu reads, %llu host table accesses, %llu datapath reads checked",
       (unsigned long long)bench.writes_done, (unsigned long long)bench.reads_done,
       (unsigned long long)bench.host_table_accesses, (unsigned long long)bench.table_checks);
}

// host and datapath on the table RAMs
void test_s_tables(Bench &bench) {
  Environment environment = Environment::quiet();
  Datapath datapath;
  drive_with(bench, environment, datapath);
  bench.reset(3);
  fill_tables(bench, 0xFF);

  // latency of an idle table: handshake to valid in 4 clocks for a read, 2 for a write
  bench.back_pressure = false;
  for (int round = 0; round < 16; round++) {
    bool sensor = round & 1;
    uint64_t handshake = 0;
    bench.on_handshake = [&](uint64_t clock, bool) { handshake = clock; };
    uint32_t addr = random_table_addr(bench, sensor);
    uint64_t write_exec = 0, read_exec = 0;
    bench.write(addr, random_table_data(bench, sensor), [&](uint32_t, uint64_t exec) { write_exec = exec; });
    bench.drain();
    check(write_exec == handshake + 1, "idle table write handled %llu clocks after its handshake",
          (unsigned long long)(write_exec - handshake));
    bench.read(addr, [&](uint32_t, uint64_t exec) { read_exec = exec; });
    bench.drain();
    check(read_exec == handshake + 1, "idle table read handled %llu clocks after its handshake",
          (unsigned long long)(read_exec - handshake));
    bench.on_handshake = nullptr;
  }
  note("idle latency checked");

  // random datapath reads of both tables interleaved with host accesses
  bench.back_pressure = true;
  datapath.bitmap_percent = 40;
  datapath.sensor_percent = 40;
  for (int round = 0; round < 3000; round++) {
    bool sensor = bench.chance(50);
    uint32_t addr = random_table_addr(bench, sensor);
    if (bench.chance(50)) bench.write(addr, random_table_data(bench, sensor));
    bench.read(addr);
    if (bench.chance(20)) bench.read(MTH_GRID_OFFSET);
    if (bench.chance(10)) bench.write(MTH_SENSORS(bench.random(8)), bench.random(258));
    if (round % 8 == 7) bench.drain();
  }
  bench.drain();
  note("interleaved: %llu bitmap and %llu sensor requests", (unsigned long long)datapath.bitmap_requests,
       (unsigned long long)datapath.sensor_requests);

  // the datapath reads every clock for a long run: table accesses wait, then complete
  for (int table = 0; table < 3; table++) {
    datapath.bitmap_percent = table != 1 ? 100 : 0;
    datapath.sensor_percent = table != 0 ? 100 : 0;
    for (int wait = 0; wait < 4; wait++) bench.clock();
    uint64_t run_start = bench.cycle;
    uint64_t bitmap_write = 0, bitmap_read = 0, sensor_write = 0, sensor_read = 0;
    bench.write(MTH_BITMAP(3, FIBER_WORDS - 1), 0xA5A50000u + table,
                [&](uint32_t, uint64_t exec) { bitmap_write = exec; });
    bench.read(MTH_BITMAP(3, FIBER_WORDS - 1), [&](uint32_t, uint64_t exec) { bitmap_read = exec; });
    bench.write(MTH_SENSOR(5, 200), MTH_SENSOR_ENTRY(17 + table, 300),
                [&](uint32_t, uint64_t exec) { sensor_write = exec; });
    bench.read(MTH_SENSOR(5, 200), [&](uint32_t, uint64_t exec) { sensor_read = exec; });
    for (int clock = 0; clock < 5000; clock++) bench.clock();
    uint64_t run_end = bench.cycle;
    datapath.bitmap_percent = 0;
    datapath.sensor_percent = 0;
    bench.drain();
    note("run of %llu clocks on %s: bitmap write %llu read %llu, sensor write %llu read %llu",
         (unsigned long long)(run_end - run_start), table == 0 ? "the bitmap" : table == 1 ? "the sensors" : "both",
         (unsigned long long)bitmap_write, (unsigned long long)bitmap_read, (unsigned long long)sensor_write,
         (unsigned long long)sensor_read);
    // the host queue is in order, so the first blocked access holds back the rest
    uint64_t first = table == 1 ? sensor_write : bitmap_write;
    check(first >= run_end, "table access handled at %llu during the datapath run", (unsigned long long)first);
    check(bitmap_write && bitmap_read && sensor_write && sensor_read, "table access not completed after the run");
    check(bitmap_read < run_end + 40 && sensor_read < run_end + 40, "table accesses slow after the run");
  }
}

// writes to the tables of a fiber in use are refused
void test_s_guard(Bench &bench) {
  Environment environment = Environment::quiet();
  Datapath datapath{25, 25};
  drive_with(bench, environment, datapath);
  bench.reset(3);
  fill_tables(bench, 0xFF);
  bench.write_now(MTH_GRID_PERIOD, 100000);
  write_good_bank(bench, 7, 100);
  for (uint32_t fiber = 0; fiber < 8; fiber++) bench.write_now(MTH_SENSORS(fiber), 10 + fiber);

  struct Probe {
    uint32_t fiber;
    bool refused;
  };
  uint64_t refused = 0, accepted = 0;
  auto probe = [&](const char *when, const std::vector<Probe> &probes) {
    for (const Probe &item : probes) {
      uint32_t addrs[3] = {MTH_BITMAP(item.fiber, bench.random(FIBER_WORDS)),
                           MTH_SENSOR(item.fiber, bench.random(SENSOR_ENTRIES)), MTH_SENSORS(item.fiber)};
      for (uint32_t addr : addrs) {
        uint32_t before = bench.read_now(addr);
        uint32_t data = table_of(addr) == Table::SENSORS ? bench.random(257) : random_table_data(bench, true);
        uint32_t resp = bench.write_now(addr, data);
        uint32_t after = bench.read_now(addr);
        check(resp == (item.refused ? 2u : 0u), "%s: write 0x%04x (fiber %u): resp %u, expected %s", when, addr,
              item.fiber, resp, item.refused ? "SLVERR" : "OKAY");
        if (item.refused) {
          check(after == before, "%s: refused write 0x%04x changed it from 0x%x to 0x%x", when, addr, before, after);
          refused++;
        } else {
          accepted++;
        }
      }
    }
  };

  // active bank: fibers 0 and 2
  commit_fibers(bench, 0x05);
  probe("active 0x05", {{0, true}, {2, true}, {1, false}, {7, false}});

  // pending with fibers 1 and 2 staged: running without a boundary holds the commit
  bench.in.running = true;
  bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x06);
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit not pending");
  probe("pending 0x06 over 0x05", {{0, true}, {1, true}, {2, true}, {3, false}});

  // a shot of the old epoch is in flight, so the apply leaves the commit
  // pending and the replaced bank still guards fiber 0
  bench.in.launch = true;
  bench.in.launch_shot = 41;
  bench.clock();
  bench.in.boundary = true;
  bench.clock();
  for (int wait = 0; wait < 4; wait++) bench.clock();
  check(bench.read_now(MTH_ACTIVE + MTH_BANK_FIBERS) == 0x06, "bank 0x06 not applied");
  check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit not pending while its old shot drains");
  probe("draining 0x05 into 0x06", {{0, true}, {1, true}, {2, true}, {3, false}});

  // applied and drained: fiber 0 is free again, fiber 1 is in use
  bench.in.shot_done = true;
  bench.in.shot_done_num = 41;
  bench.clock();
  for (int poll = 0; poll < 20 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  check(!(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "commit still pending");
  probe("active 0x06", {{0, false}, {1, true}, {2, true}, {3, false}});
  bench.in.running = false;

  // sensor counts from 0 to 256 only
  commit_fibers(bench, 0x80);
  // the count is judged on its own field, [8:0]
  const uint32_t counts[][2] = {{256, 0}, {257, 2}, {0, 0}, {0x10000, 0}, {0x100, 0}, {0x80000000u, 0},
                                {0x3FF, 2}, {0x301, 2}, {1, 0}};
  for (const auto &item : counts) {
    uint32_t before = bench.read_now(MTH_SENSORS(4));
    uint32_t resp = bench.write_now(MTH_SENSORS(4), item[0]);
    uint32_t after = bench.read_now(MTH_SENSORS(4));
    check(resp == item[1], "SENSORS = 0x%x: resp %u, expected %u", item[0], resp, item[1]);
    check(after == (item[1] ? before : (item[0] & 0x1FF)), "SENSORS = 0x%x reads %u", item[0], after);
  }
  note("guard: %llu table writes refused, %llu accepted", (unsigned long long)refused,
       (unsigned long long)accepted);
}

// checks 8 and 10 in S, gauge without the D bin rule, then random banks
uint32_t commit_cause_now(Bench &bench) {
  bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = bench.read_now(MTH_COMMIT);
  return (commit & MTH_COMMIT_ERROR) ? (commit & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT : 0;
}

void test_s_commit(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  auto restart = [&](uint32_t period) {
    bench.reset(3);
    bench.write_now(MTH_GRID_PERIOD, period);
    write_good_bank(bench, 7, 100);
  };
  struct Case {
    uint32_t offset, value, cause;
  };
  // no bin rule on the gauge in S; fibers up to eight
  const Case cases[] = {{MTH_BANK_GAUGE, 16, 0},  {MTH_BANK_BINS, 2, 0},       {MTH_BANK_GAUGE, 17, 3},
                        {MTH_BANK_FIBERS, 0, 6},  {MTH_BANK_FIBERS, 0xFF, 0},  {MTH_BANK_FIBERS, 0x80, 0},
                        {MTH_BANK_BINS, MAX_BINS, 0}, {MTH_BANK_BINS, MAX_BINS + 1, 2}};
  for (const Case &item : cases) {
    restart(5000);
    bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, 16);
    bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, MAX_BINS + 3);
    bench.write_now(MTH_STAGING + item.offset, item.value);
    uint32_t cause = commit_cause_now(bench);
    check(cause == item.cause, "bank word 0x%02x = %u with gauge 16: cause %u, expected %u", item.offset,
          item.value, cause, item.cause);
  }

  // check 10: the grid period must cover the walk
  const uint32_t periods[][2] = {{MTH_WALK_CLOCKS - 1, MTH_CAUSE_WALK}, {MTH_WALK_CLOCKS, 0},
                                 {MTH_WALK_CLOCKS + 1, 0}, {2000, MTH_CAUSE_WALK}, {1879, MTH_CAUSE_SPACING},
                                 {0, MTH_CAUSE_SPACING}};
  for (const auto &item : periods) {
    restart(100000);
    // the period written right before the commit, which waits for the checks
    bench.back_pressure = false;
    bench.write(MTH_GRID_PERIOD, item[0]);
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    bench.drain();
    bench.back_pressure = true;
    uint32_t commit = bench.read_now(MTH_COMMIT);
    uint32_t cause = (commit & MTH_COMMIT_ERROR) ? (commit & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT : 0;
    check(cause == item[1], "grid period %u: cause %u, expected %u", item[0], cause, item[1]);
  }

  // check 8: 32 + 4 * sum of SENSORS over the staged fibers + 4, against the slot
  struct FrameCase {
    uint32_t base, extra, fibers, pages, cause;
    bool back_to_back;
  };
  const FrameCase frames[] = {{127, 126, 0xFF, 1, 0, false}, {127, 127, 0xFF, 1, 8, false},
                              {127, 128, 0xF7, 1, 0, false}, {127, 128, 0xFF, 1, 8, true},
                              {256, 256, 0x0F, 1, 8, false}, {256, 256, 0x0F, 2, 0, false},
                              {256, 256, 0xFF, 2, 8, false}, {256, 256, 0xFF, 3, 0, false},
                              {0, 0, 0xFF, 1, 0, false},     {0, 256, 0x08, 1, 0, true}};
  for (const FrameCase &item : frames) {
    restart(100000);
    bench.write_now(MTH_RING_SLOT_PAGES, item.pages);
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, item.fibers);
    for (uint32_t fiber = 0; fiber < 8; fiber++) bench.write_now(MTH_SENSORS(fiber), item.base);
    // fiber 3 changed last, right before the commit when back to back
    bench.back_pressure = !item.back_to_back;
    bench.write(MTH_SENSORS(3), item.extra);
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    bench.drain();
    bench.back_pressure = true;
    uint32_t commit = bench.read_now(MTH_COMMIT);
    uint32_t cause = (commit & MTH_COMMIT_ERROR) ? (commit & MTH_COMMIT_CAUSE_MASK) >> MTH_COMMIT_CAUSE_SHIFT : 0;
    check(cause == item.cause, "sensors %u and %u, fibers 0x%02x, %u pages: cause %u, expected %u", item.base,
          item.extra, item.fibers, item.pages, cause, item.cause);
  }
  note("S checks: %llu commits applied, %llu refused", (unsigned long long)bench.model.applies,
       (unsigned long long)bench.model.refusals);

  // random banks and sensor counts, the model names the cause
  restart(5000);
  uint64_t applies = bench.model.applies, refusals = bench.model.refusals;
  for (int round = 0; round < 300; round++) {
    if (bench.chance(30)) bench.write(MTH_STAGING + MTH_BANK_FIBERS, bench.random(256));
    if (bench.chance(40)) bench.write(MTH_SENSORS(bench.random(8)), bench.random(260));
    if (bench.chance(20)) bench.write(MTH_STAGING + MTH_BANK_GAUGE, bench.random(20));
    if (bench.chance(20)) bench.write(MTH_STAGING + MTH_BANK_BINS, 1 + bench.random(MAX_BINS + 1));
    if (bench.chance(20)) bench.write(MTH_STAGING + MTH_BANK_ROUND_TRIP, MAX_BINS + bench.random(200));
    if (bench.chance(15)) bench.write(MTH_GRID_PERIOD, MTH_WALK_CLOCKS - 50 + bench.random(100));
    if (bench.chance(10)) bench.write(MTH_GRID_PERIOD, 30000 + bench.random(10000));
    if (bench.chance(10)) bench.write(MTH_RING_SLOT_PAGES, 1 + bench.random(3));
    if (bench.chance(15)) bench.write(MTH_STAGING + BANK_DECIMATE_PAIRS, bench.chance(80) ? 1 + bench.random(3) : bench.random(300));
    if (bench.chance(10)) bench.write(MTH_STAGING + BANK_DECIMATE_BINS, bench.chance(80) ? 1 : bench.random(20));
    if (bench.chance(70)) bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    bench.read(MTH_COMMIT);
    bench.read(MTH_EPOCH);
    bench.drain();
  }
  note("S random: %llu applied, %llu refused", (unsigned long long)(bench.model.applies - applies),
       (unsigned long long)(bench.model.refusals - refusals));
  check(bench.model.applies - applies > 20 && bench.model.refusals - refusals > 20, "too few of either kind");
}

// table writes in the clock of an apply and in the clock in which pending clears
void test_s_meet(Bench &bench) {
  Environment environment = Environment::quiet();
  environment.grid = true;
  environment.period = 400;
  environment.done_latency = 900;
  Datapath datapath{20, 20};
  drive_with(bench, environment, datapath);
  bench.reset(3);
  fill_tables(bench, 0x03);
  bench.write_now(MTH_GRID_PERIOD, 100000);
  write_good_bank(bench, 6, 60);
  commit_fibers(bench, 0x01);
  bench.in.running = true;
  uint32_t fibers = 0x01;
  bench.back_pressure = false;
  for (int round = 0; round < 40; round++) {
    fibers ^= 0x02;
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, fibers);
    bench.write_now(MTH_COMMIT, MTH_COMMIT_PENDING);
    // writes of fiber 1 back to back until the commit has completed, starting at a
    // different clock each round
    for (int wait = round % 3; wait > 0; wait--) bench.clock();
    int count = 0;
    while (bench.model.pending || bench.model.apply_wait) {
      uint32_t addr = (count++ % 2) ? MTH_BITMAP(1, bench.random(FIBER_WORDS)) : MTH_SENSORS(1);
      bench.write(addr, table_of(addr) == Table::SENSORS ? bench.random(257) : bench.rng());
      bench.drain();
    }
    for (int extra = 0; extra < 3; extra++) {
      bench.write(MTH_BITMAP(1, bench.random(FIBER_WORDS)), bench.rng());
      bench.drain();
    }
  }
  bench.back_pressure = true;
  note("meet: %llu table writes in the clock of an apply (%llu refused), %llu in the clock pending clears",
       (unsigned long long)bench.table_writes_in_apply, (unsigned long long)bench.table_writes_refused_in_apply,
       (unsigned long long)bench.table_writes_in_drain);
  check(bench.table_writes_in_apply >= 4 && bench.table_writes_refused_in_apply >= 2 &&
            bench.table_writes_in_drain >= 4,
        "meetings not reached");
}

// reset with a table access open, then table accesses in the first clocks after it
void test_s_reset(Bench &bench) {
  Environment environment = Environment::quiet();
  Datapath datapath;
  drive_with(bench, environment, datapath);
  bench.reset(3);
  uint64_t cut_reads = 0, cut_writes = 0;
  for (int round = 0; round < 12; round++) {
    fill_tables(bench, 1u << (round % 8));
    datapath.bitmap_percent = 50;
    datapath.sensor_percent = 50;
    // a table read in the RAM or a table write waiting for the datapath when reset comes
    bool sensor = round & 1;
    uint32_t addr = MTH_BITMAP(round % 8, 0);
    if (sensor) addr = MTH_SENSOR(round % 8, 0);
    bench.back_pressure = false;
    if (round % 4 < 2) {
      bench.read(addr);
      cut_reads++;
    } else {
      bench.write(addr, random_table_data(bench, sensor));
      cut_writes++;
    }
    for (int wait = 1 + (int)bench.random(3); wait > 0; wait--) bench.clock();
    datapath.bitmap_percent = 0;
    datapath.sensor_percent = 0;
    bench.reset(1 + bench.random(3));
    uint64_t reset_end = bench.cycle;

    // held through the end of reset: a table write, then a read of it
    uint64_t write_exec = 0;
    uint32_t value = 0;
    uint32_t data = random_table_data(bench, sensor);
    bench.in.bitmap_read = true;
    bench.in.bitmap_addr = (round % 8) << 7;
    bench.write(addr, data, [&](uint32_t, uint64_t when) { write_exec = when; });
    bench.read(addr, [&](uint32_t got, uint64_t) { value = got; });
    bench.drain();
    bench.back_pressure = true;
    check(write_exec == reset_end + 2, "first table write after reset handled at %llu, expected %llu",
          (unsigned long long)write_exec, (unsigned long long)(reset_end + 2));
    uint32_t want = sensor ? data & MTH_SENSOR_MASK : data;
    check(value == want, "table write after reset: read 0x%08x, expected 0x%08x", value, want);
    // the datapath sees it too
    bench.in.bitmap_read = !sensor;
    bench.in.bitmap_addr = (round % 8) << 7;
    bench.in.sensor_read = sensor;
    bench.in.sensor_addr = (round % 8) << 8;
    for (int wait = 0; wait < 5; wait++) bench.clock();
  }
  note("reset: %llu table reads and %llu table writes cut by reset, %llu datapath reads checked",
       (unsigned long long)cut_reads, (unsigned long long)cut_writes, (unsigned long long)bench.table_checks);
}

// in D the table space is unmapped and the datapath ports read zero
void test_d_tables(Bench &bench) {
  Environment environment;
  environment.event_percent = 0;
  Datapath datapath{50, 50};
  drive_with(bench, environment, datapath);
  bench.reset(3);
  check(bench.read_now(MTH_STAGING + MTH_BANK_FIBERS) == MTH_BANK_FIBERS_RESET_D, "D fibers after reset");
  for (int round = 0; round < 300; round++) {
    uint32_t addr;
    switch (round % 3) {
      case 0: addr = MTH_SENSORS(bench.random(8)); break;
      case 1: addr = MTH_BITMAP(bench.random(8), bench.random(128)); break;
      default: addr = MTH_SENSOR(bench.random(8), bench.random(256)); break;
    }
    bench.write(addr, bench.rng());
    bench.read(addr);
  }
  bench.drain();
  note("D table space: %llu writes, %llu reads, %llu datapath reads checked", (unsigned long long)bench.writes_done,
       (unsigned long long)bench.reads_done, (unsigned long long)bench.table_checks);
}

// the LASER bank field, the laser status registers, checks 11 and 12 and event 13
uint32_t laser_word(bool enable, uint32_t bandwidth, uint32_t gain, uint32_t aux_min) {
  return (enable ? LASER_ENABLE : 0) | (bandwidth & 0xF) << LASER_BANDWIDTH_SHIFT |
         (gain & 0xFFF) << LASER_GAIN_SHIFT | (aux_min & 0xFFF) << LASER_AUX_MIN_SHIFT;
}

uint32_t commit_and_wait(Bench &bench) {
  uint32_t cause = commit_cause_now(bench);
  for (int poll = 0; poll < 100 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  return cause;
}

void test_laser(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  auto restart = [&]() {
    bench.reset(3);
    bench.write_now(MTH_GRID_PERIOD, 5000);
    write_good_bank(bench, 7, 100);
  };
  restart();

  // reset value and fields
  uint32_t staged = bench.read_now(MTH_STAGING + BANK_LASER);
  uint32_t active = bench.read_now(MTH_ACTIVE + BANK_LASER);
  check(staged == LASER_RESET && active == LASER_RESET, "LASER after reset: staging 0x%08x active 0x%08x", staged,
        active);
  check(LASER_RESET == laser_word(false, 8, 1024, 64), "LASER reset value is not bandwidth 8, gain 1.0, aux 64");
  check(bench.read_now(MTH_VERSION) == VERSION_VALUE, "VERSION 0x%08x", bench.read_now(MTH_VERSION));
  for (int round = 0; round < 40; round++) {
    uint32_t data = round < 2 ? (round ? 0xFFFFFFFFu : 0x0000000Eu) : bench.rng();
    check(bench.write_now(MTH_STAGING + BANK_LASER, data) == 0, "LASER write refused");
    uint32_t value = bench.read_now(MTH_STAGING + BANK_LASER);
    check(value == (data & LASER_MASK), "LASER = 0x%08x reads 0x%08x, expected 0x%08x", data, value,
          data & LASER_MASK);
  }
  check(bench.write_now(MTH_ACTIVE + BANK_LASER, 0) == 0, "active LASER write not ignored with OKAY");
  check(bench.read_now(MTH_ACTIVE + BANK_LASER) == LASER_RESET, "active LASER changed by a write");
  note("LASER field masks checked");

  // status registers follow i_laser_status of the read clock
  struct Status {
    bool locked;
    uint32_t stage, freq, mag, status;
  };
  const Status statuses[] = {{true, 2, 0x80000001u, 0xBEEF, 0xBEEF0005u},
                             {false, 1, 0x7FFFFFFFu, 0x0001, 0x00010002u},
                             {true, 0, 0x00000000u, 0xFFFF, 0xFFFF0001u},
                             {false, 3, 0xFFFFFFFFu, 0x0000, 0x00000006u}};
  for (const Status &item : statuses) {
    bench.in.laser_locked = item.locked;
    bench.in.laser_stage = item.stage;
    bench.in.laser_freq = item.freq;
    bench.in.laser_mag = item.mag;
    uint32_t status = bench.read_now(LASER_STATUS);
    uint32_t freq = bench.read_now(LASER_FREQ);
    check(status == item.status && freq == item.freq, "LASER_STATUS 0x%08x LASER_FREQ 0x%08x, expected 0x%08x 0x%08x",
          status, freq, item.status, item.freq);
    check(bench.write_now(LASER_STATUS, ~status) == 0 && bench.write_now(LASER_FREQ, ~freq) == 0,
          "status register write not ignored with OKAY");
    check(bench.read_now(LASER_STATUS) == status && bench.read_now(LASER_FREQ) == freq,
          "status register changed by a write");
  }
  // new values in every clock, so a read must take those of its own clock
  environment.laser_percent = 100;
  environment.random_status = true;
  uint64_t reads_before = bench.reads_done;
  for (int round = 0; round < 300; round++) {
    bench.read(bench.chance(50) ? LASER_STATUS : LASER_FREQ);
    if (bench.chance(30)) bench.read(MTH_STATUS);
  }
  bench.drain();
  environment.random_status = false;
  note("status registers: %llu reads with i_laser_status changing every clock",
       (unsigned long long)(bench.reads_done - reads_before));

  // check 12 over every bandwidth, with the correction on and off
  for (uint32_t bandwidth = 0; bandwidth < 16; bandwidth++) {
    for (int enable = 0; enable < 2; enable++) {
      uint32_t word = laser_word(enable, bandwidth, bench.random(0x1000), bench.random(0x1000));
      uint32_t before = bench.read_now(MTH_ACTIVE + BANK_LASER);
      bench.write_now(MTH_STAGING + BANK_LASER, word);
      uint32_t cause = commit_and_wait(bench);
      bool in_range = bandwidth >= LASER_BANDWIDTH_MIN && bandwidth <= LASER_BANDWIDTH_MAX;
      uint32_t after = bench.read_now(MTH_ACTIVE + BANK_LASER);
      check(cause == (in_range ? 0 : CAUSE_LASER_BANDWIDTH), "bandwidth %u enable %d: cause %u", bandwidth, enable,
            cause);
      check(after == (in_range ? word : before), "bandwidth %u enable %d: active LASER 0x%08x", bandwidth, enable,
            after);
    }
  }

  // a commit that changes only LASER keeps the layout epoch
  uint32_t epochs = bench.read_now(MTH_EPOCH);
  bench.write_now(MTH_STAGING + BANK_LASER, laser_word(true, 14, 0xFFF, 0));
  check(commit_and_wait(bench) == 0, "LASER with gain 0xFFF and aux 0 refused");
  uint32_t epochs_after = bench.read_now(MTH_EPOCH);
  check((epochs_after & 0xFF) == ((epochs + 1) & 0xFF) && (epochs_after >> 8) == (epochs >> 8),
        "EPOCH 0x%04x after a LASER commit from 0x%04x", epochs_after, epochs);
  note("check 12: every bandwidth with the correction on and off");

  // check 11 in S only, because in D fiber 7 is outside the variant
  struct FiberCase {
    bool enable;
    uint32_t fibers, cause_d, cause_s;
  };
  const FiberCase fiber_cases[] = {{true, 0x80, MTH_CAUSE_FIBERS, CAUSE_AUX_LANE},
                                   {true, 0xFF, MTH_CAUSE_FIBERS, CAUSE_AUX_LANE},
                                   {true, 0x7F, MTH_CAUSE_FIBERS, 0},
                                   {false, 0xFF, MTH_CAUSE_FIBERS, 0},
                                   {true, 0x03, 0, 0},
                                   {true, 0x01, 0, 0},
                                   {false, 0x80, MTH_CAUSE_FIBERS, 0}};
  for (const FiberCase &item : fiber_cases) {
    restart();
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, item.fibers);
    bench.write_now(MTH_STAGING + BANK_LASER, laser_word(item.enable, 10, 1024, 64));
    uint32_t cause = commit_and_wait(bench);
    uint32_t want = VARIANT_S ? item.cause_s : item.cause_d;
    check(cause == want, "LASER.ENABLE %d with fibers 0x%02x: cause %u, expected %u", item.enable, item.fibers, cause,
          want);
    if (want) {
      uint32_t commit = bench.read_now(MTH_COMMIT);
      check(!(commit & MTH_COMMIT_PENDING) && (commit & MTH_COMMIT_ERROR), "refused commit: COMMIT 0x%x", commit);
      check(bench.read_now(MTH_ACTIVE + MTH_BANK_FIBERS) == BANK_RESET[word_of(MTH_BANK_FIBERS)] &&
                bench.read_now(MTH_ACTIVE + BANK_LASER) == LASER_RESET,
            "refused commit changed the active bank");
    }
  }
  note("check 11: fiber 7 with the correction");

  // the first failed check is named when several fail
  struct Several {
    const char *name;
    uint32_t offset, value, laser, cause;
    bool s_only;
  };
  const Several several[] = {
      {"code and bandwidth", MTH_BANK_CODE, 5, laser_word(true, 0, 1024, 64), MTH_CAUSE_CODE, false},
      {"fibers and bandwidth", MTH_BANK_FIBERS, 0, laser_word(false, 15, 1024, 64), MTH_CAUSE_FIBERS, false},
      {"mod delay and bandwidth", MTH_BANK_MOD_DELAY, 3000, laser_word(false, 1, 1024, 64), MTH_CAUSE_MOD_DELAY,
       false},
      {"aux lane and bandwidth", MTH_BANK_FIBERS, 0x81, laser_word(true, 15, 1024, 64), CAUSE_AUX_LANE, true},
      {"gauge and aux lane", MTH_BANK_GAUGE, 17, laser_word(true, 8, 1024, 64), MTH_CAUSE_GAUGE, true},
      {"shift and aux lane", MTH_BANK_UNWRAP, 0x02, laser_word(true, 8, 1024, 64), MTH_CAUSE_SHIFT, true}};
  for (const Several &item : several) {
    if (item.s_only && !VARIANT_S) continue;
    restart();
    if (item.s_only && item.offset != MTH_BANK_FIBERS) bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x83);
    bench.write_now(MTH_STAGING + item.offset, item.value);
    bench.write_now(MTH_STAGING + BANK_LASER, item.laser);
    uint32_t cause = commit_and_wait(bench);
    check(cause == item.cause, "%s: cause %u, expected %u", item.name, cause, item.cause);
  }
  // the walk check comes before the aux lane, the frame check before the bandwidth
  if (VARIANT_S) {
    restart();
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x80);
    bench.write_now(MTH_STAGING + BANK_LASER, laser_word(true, 0, 1024, 64));
    bench.write_now(MTH_GRID_PERIOD, MTH_WALK_CLOCKS - 1);
    uint32_t cause = commit_and_wait(bench);
    check(cause == MTH_CAUSE_WALK, "walk and aux lane: cause %u, expected %u", cause, MTH_CAUSE_WALK);
  }
  restart();
  bench.write_now(MTH_GRID_PERIOD, 100000);
  if (VARIANT_S) {
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x0F);
    for (uint32_t fiber = 0; fiber < 4; fiber++) bench.write_now(MTH_SENSORS(fiber), 256);
  } else {
    bench.write_now(MTH_STAGING + MTH_BANK_BINS, 1200);
    bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, 1203);
    bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, 1);
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x01);
  }
  bench.write_now(MTH_STAGING + BANK_LASER, laser_word(false, 15, 1024, 64));
  uint32_t cause = commit_and_wait(bench);
  check(cause == MTH_CAUSE_FRAME, "frame and bandwidth: cause %u, expected %u", cause, MTH_CAUSE_FRAME);
  note("first failed check named");

  // check 8 counts the trailer word: 1,015 outputs fit a page, 1,016 do not
  for (uint32_t outputs = 1014; outputs <= 1017; outputs++) {
    restart();
    bench.write_now(MTH_GRID_PERIOD, 100000);
    bench.write_now(MTH_RING_SLOT_PAGES, 1);
    if (VARIANT_S) {
      bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x0F);
      for (uint32_t fiber = 0; fiber < 4; fiber++) {
        bench.write_now(MTH_SENSORS(fiber), outputs / 4 + (fiber < outputs % 4 ? 1 : 0));
      }
    } else {
      bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x01);
      bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, 1);
      bench.write_now(MTH_STAGING + MTH_BANK_BINS, outputs + 1);
      bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, outputs + 4);
    }
    bench.write_now(MTH_STAGING + BANK_LASER, laser_word(!VARIANT_S || outputs % 2, 8, 1024, 64));
    uint32_t frame_cause = commit_and_wait(bench);
    uint32_t frame_want = 32 + 4 * outputs + TRAILER_BYTES > 4096 ? MTH_CAUSE_FRAME : 0;
    check(frame_cause == frame_want, "%u outputs in one page: cause %u, expected %u", outputs, frame_cause,
          frame_want);
  }
  note("check 8 with the trailer at the page limit");

  // S: the table guard follows FIBERS whatever the correction
  if (VARIANT_S) {
    restart();
    fill_tables(bench, 0xFF);
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0x41);
    bench.write_now(MTH_STAGING + BANK_LASER, laser_word(true, 8, 1024, 64));
    check(commit_and_wait(bench) == 0, "LASER.ENABLE with fibers 0x41 refused");
    struct Guard {
      uint32_t addr;
      bool refused;
    };
    auto probe = [&](const char *when, const std::vector<Guard> &guards) {
      for (const Guard &item : guards) {
        uint32_t data = table_of(item.addr) == Table::SENSORS ? bench.random(257) : bench.rng();
        uint32_t resp = bench.write_now(item.addr, data);
        check(resp == (item.refused ? 2u : 0u), "%s: write 0x%04x: resp %u", when, item.addr, resp);
      }
    };
    probe("laser on, fibers 0x41", {{MTH_BITMAP(AUX_FIBER, 0), false},
                                    {MTH_SENSOR(AUX_FIBER, 3), false},
                                    {MTH_SENSORS(AUX_FIBER), false},
                                    {MTH_BITMAP(6, 1), true},
                                    {MTH_SENSORS(0), true},
                                    {MTH_SENSOR(2, 9), false}});
    // a refused commit leaves nothing pending, so it guards no table
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, 0xC1);
    check(commit_and_wait(bench) == CAUSE_AUX_LANE, "fiber 7 with the correction on not refused");
    probe("after cause 11", {{MTH_BITMAP(AUX_FIBER, 2), false}, {MTH_SENSORS(AUX_FIBER), false},
                             {MTH_SENSOR(6, 4), true}});
    // a pending commit of fiber 7 with the correction off guards its tables
    bench.in.running = true;
    bench.write_now(MTH_STAGING + BANK_LASER, laser_word(false, 8, 1024, 64));
    check(commit_cause_now(bench) == 0, "fiber 7 with the correction off refused");
    check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "commit not pending");
    probe("pending 0xC1", {{MTH_BITMAP(AUX_FIBER, 2), true}, {MTH_SENSORS(AUX_FIBER), true},
                           {MTH_SENSOR(3, 4), false}});
    bench.in.boundary = true;
    bench.clock();
    for (int poll = 0; poll < 20 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
    bench.in.running = false;
    check(bench.read_now(MTH_ACTIVE + BANK_LASER) == laser_word(false, 8, 1024, 64), "LASER not applied");
    note("S table guard with the correction");
  }

  // event 13: counter, interrupt bit and o_irq, alone and with other events
  restart();
  bench.write_now(MTH_IRQ_ENABLE, 1u << EV_LASER);
  uint32_t laser_events = 0, shared = 0;
  for (int round = 0; round < 60; round++) {
    bench.in.events = 1u << EV_LASER;
    if (round % 3 == 1) {
      bench.in.events |= 1u << bench.random(EV_LASER);
      shared++;
    }
    bench.clock();
    laser_events++;
    for (int wait = bench.random(6); wait > 0; wait--) bench.clock();
    check(bench.top->o_irq, "o_irq low after event 13 with its bit enabled");
    if (round % 10 == 9) {
      check(bench.read_now(MTH_COUNT(EV_LASER)) == laser_events, "COUNT[13] %u, expected %u",
            bench.read_now(MTH_COUNT(EV_LASER)), laser_events);
      check(bench.read_now(MTH_IRQ_STATUS) & (1u << EV_LASER), "IRQ_STATUS bit 13 not set");
      bench.write_now(MTH_IRQ_STATUS, 1u << EV_LASER);
      check(!(bench.read_now(MTH_IRQ_STATUS) & (1u << EV_LASER)), "IRQ_STATUS bit 13 not cleared");
    }
  }
  check(MTH_COUNT(EV_LASER) == 0x00B4, "COUNT[13] at 0x%04x", MTH_COUNT(EV_LASER));
  bench.write_now(MTH_IRQ_STATUS, 0xFFFFFFFFu);
  bench.write_now(MTH_IRQ_ENABLE, (1u << EV_LASER) - 1);
  bench.in.events = 1u << EV_LASER;
  bench.clock();
  settle(bench, 3);
  check(!bench.top->o_irq, "o_irq from event 13 with only the other bits enabled");
  note("event 13: %u events, %u with another event in the same clock", laser_events, shared);

  // random LASER words, fibers and banks, the model names the cause
  restart();
  bench.write_now(MTH_IRQ_ENABLE, 0);
  environment.laser_percent = 20;
  environment.random_status = true;
  environment.event_percent = 2;
  uint64_t applies = bench.model.applies, refusals = bench.model.refusals;
  uint32_t causes[16] = {};
  for (int round = 0; round < 300; round++) {
    if (bench.chance(60)) bench.write(MTH_STAGING + BANK_LASER, bench.rng());
    if (bench.chance(30)) bench.write(MTH_STAGING + MTH_BANK_FIBERS, VARIANT_S ? bench.random(256) : 1 + bench.random(3));
    if (bench.chance(10)) bench.write(MTH_STAGING + MTH_BANK_CODE, 5 + bench.random(6));
    if (VARIANT_S && bench.chance(10)) bench.write(MTH_GRID_PERIOD, MTH_WALK_CLOCKS - 20 + bench.random(40));
    bench.write(MTH_COMMIT, MTH_COMMIT_PENDING);
    bench.read(MTH_COMMIT);
    bench.read(bench.chance(50) ? LASER_STATUS : MTH_ACTIVE + BANK_LASER);
    uint64_t refused = bench.model.refusals;
    bench.drain();
    if (bench.model.refusals != refused) causes[bench.model.cause & 15]++;
  }
  environment.random_status = false;
  environment.event_percent = 0;
  note("random: %llu applied, %llu refused, cause 11 %u times, cause 12 %u times",
       (unsigned long long)(bench.model.applies - applies), (unsigned long long)(bench.model.refusals - refusals),
       causes[CAUSE_AUX_LANE], causes[CAUSE_LASER_BANDWIDTH]);
  check(causes[CAUSE_LASER_BANDWIDTH] > 5 && (!VARIANT_S || causes[CAUSE_AUX_LANE] > 5),
        "random: too few refusals by causes 11 and 12");
  check(VARIANT_S || causes[CAUSE_AUX_LANE] == 0, "cause 11 in D");
}

// LASER_AVERAGE: an access in the first clock after reset, every shift taken
// by a commit, reserved bits, the pending guard; SETTLED and VERSION
void test_average(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.write_now(MTH_GRID_PERIOD, 5000);

  // a write or a read held through the end of reset is handled in the first
  // clock a handshake allows, against the reset values
  for (int round = 0; round < 8; round++) {
    write_good_bank(bench, 7, 100);
    bench.write_now(MTH_STAGING + BANK_LASER_AVERAGE, 9 + round % 3);
    check(commit_and_wait(bench) == 0, "commit of LASER_AVERAGE %u refused", 9 + round % 3);
    bench.reset(1 + bench.random(3));
    bench.back_pressure = false;
    uint64_t reset_end = bench.cycle;
    uint64_t exec = 0;
    uint32_t first_read = 0;
    uint32_t addr = (round / 2 % 2 ? MTH_ACTIVE : MTH_STAGING) + BANK_LASER_AVERAGE;
    if (round % 2) {
      bench.read(addr, [&](uint32_t data, uint64_t when) {
        first_read = data;
        exec = when;
      });
    } else {
      bench.write(addr, 3, [&](uint32_t resp, uint64_t when) {
        check(resp == 0, "LASER_AVERAGE write after reset: resp %u", resp);
        exec = when;
      });
    }
    bench.drain();
    bench.back_pressure = true;
    check(exec == reset_end + 2, "first access after reset handled at %llu, expected %llu",
          (unsigned long long)exec, (unsigned long long)(reset_end + 2));
    uint32_t staged = bench.read_now(MTH_STAGING + BANK_LASER_AVERAGE);
    uint32_t active = bench.read_now(MTH_ACTIVE + BANK_LASER_AVERAGE);
    bool wrote_staging = round % 2 == 0 && addr == MTH_STAGING + BANK_LASER_AVERAGE;
    check(staged == (wrote_staging ? 3 : LASER_AVERAGE_RESET) && active == LASER_AVERAGE_RESET,
          "LASER_AVERAGE after reset: staging %u active %u", staged, active);
    if (round % 2) check(first_read == LASER_AVERAGE_RESET, "first read 0x%04x: %u", addr, first_read);
    check(bench.read_now(MTH_VERSION) == VERSION_VALUE, "VERSION 0x%08x", bench.read_now(MTH_VERSION));
    bench.write_now(MTH_GRID_PERIOD, 5000);
  }
  note("LASER_AVERAGE: 8 accesses in the first clock after reset");

  // every shift from 0 to 15 passes the checks and reaches the active bank
  write_good_bank(bench, 7, 100);
  for (uint32_t shift = 0; shift < 16; shift++) {
    uint32_t data = (bench.rng() & ~LASER_AVERAGE_MASK) | shift;
    check(bench.write_now(MTH_STAGING + BANK_LASER_AVERAGE, data) == 0, "LASER_AVERAGE = 0x%08x refused", data);
    uint32_t staged = bench.read_now(MTH_STAGING + BANK_LASER_AVERAGE);
    check(staged == shift, "LASER_AVERAGE = 0x%08x reads 0x%08x", data, staged);
    uint32_t epochs = bench.read_now(MTH_EPOCH);
    uint32_t cause = commit_and_wait(bench);
    uint32_t active = bench.read_now(MTH_ACTIVE + BANK_LASER_AVERAGE);
    uint32_t epochs_after = bench.read_now(MTH_EPOCH);
    check(cause == 0 && active == shift, "shift %u: cause %u, active reads %u", shift, cause, active);
    // the first commit also carries the layout of the good bank
    check(shift == 0 || ((epochs_after & 0xFF) == ((epochs + 1) & 0xFF) && (epochs_after >> 8) == (epochs >> 8)),
          "shift %u: EPOCH 0x%04x after 0x%04x", shift, epochs_after, epochs);
    uint64_t field = get_bits(bench.top->o_cfg, cfg_lsb(BANK_LASER_AVERAGE), 4);
    check(field == shift, "o_cfg.laser_average %llu, expected %u", (unsigned long long)field, shift);
  }
  check(bench.write_now(MTH_ACTIVE + BANK_LASER_AVERAGE, 0) == 0 &&
            bench.read_now(MTH_ACTIVE + BANK_LASER_AVERAGE) == 15,
        "active LASER_AVERAGE changed by a write, or the write refused");
  note("LASER_AVERAGE: shifts 0 to 15 committed");

  // the staging word is guarded like the others while PENDING reads 1
  bench.in.running = true;
  bench.write_now(MTH_STAGING + BANK_LASER_AVERAGE, 4);
  check(commit_cause_now(bench) == 0 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "commit not pending");
  check(bench.write_now(MTH_STAGING + BANK_LASER_AVERAGE, 12) == 2, "LASER_AVERAGE write while pending accepted");
  check(bench.read_now(MTH_STAGING + BANK_LASER_AVERAGE) == 4, "refused LASER_AVERAGE write changed it");
  bench.in.boundary = true;
  bench.clock();
  for (int poll = 0; poll < 20 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  bench.in.running = false;
  check(bench.read_now(MTH_ACTIVE + BANK_LASER_AVERAGE) == 4, "LASER_AVERAGE 4 not applied at the boundary");

  // SETTLED is bit 3 of LASER_STATUS, of the read clock
  struct Status {
    bool settled, locked;
    uint32_t stage, mag, status;
  };
  const Status statuses[] = {{true, false, 0, 0x0000, 0x00000008u},
                             {true, true, 2, 0x1234, 0x1234000Du},
                             {false, true, 2, 0xFFFF, 0xFFFF0005u},
                             {true, false, 3, 0x8000, 0x8000000Eu}};
  for (const Status &item : statuses) {
    bench.in.laser_settled = item.settled;
    bench.in.laser_locked = item.locked;
    bench.in.laser_stage = item.stage;
    bench.in.laser_mag = item.mag;
    uint32_t status = bench.read_now(LASER_STATUS);
    check(status == item.status, "LASER_STATUS 0x%08x, expected 0x%08x", status, item.status);
    check(bench.write_now(LASER_STATUS, ~status) == 0 && bench.read_now(LASER_STATUS) == status,
          "LASER_STATUS changed by a write");
  }
  environment.laser_percent = 100;
  environment.random_status = true;
  unsigned settled_reads = 0;
  for (int round = 0; round < 200; round++) {
    bench.read(LASER_STATUS, [&](uint32_t data, uint64_t) { settled_reads += (data & LASER_STATUS_SETTLED) != 0; });
  }
  bench.drain();
  environment.random_status = false;
  note("SETTLED: %u of 200 reads with SETTLED set, i_laser_status changing every clock", settled_reads);
  check(settled_reads > 50 && settled_reads < 150, "SETTLED read 1 in %u of 200 reads", settled_reads);
}

// unmapped offsets of both banks read 0 and take writes with OKAY and no
// effect, while PENDING reads 1 too; EPOCH keeps 0x0240 in the active space
void test_bank_map(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);
  bench.write_now(MTH_GRID_PERIOD, 5000);
  for (uint32_t word : bank_words()) bench.write(MTH_STAGING + 4 * word, bench.rng());
  bench.drain();
  std::vector<uint32_t> unmapped;
  for (uint32_t base : {MTH_STAGING, MTH_ACTIVE}) {
    for (uint32_t word = 0; word < BANK_SPACE; word++) {
      uint32_t addr = base + 4 * word;
      if (!bank_mapped(word) && addr != MTH_EPOCH) unmapped.push_back(addr);
    }
  }
  // 0x40 to 0x7C and 0x90 to 0xFC of both banks, but for EPOCH
  check(unmapped.size() == 2 * (16 + 28) - 1, "%zu unmapped bank offsets", unmapped.size());
  check(std::find(unmapped.begin(), unmapped.end(), MTH_STAGING + 0x90) != unmapped.end() &&
            std::find(unmapped.begin(), unmapped.end(), MTH_ACTIVE + 0xFC) != unmapped.end() &&
            std::find(unmapped.begin(), unmapped.end(), MTH_STAGING + BANK_EVENT) == unmapped.end(),
        "bank map: 0x90 and 0xFC not in the unmapped list, or EVENT in it");
  auto sweep = [&](const char *when) {
    unsigned refused = 0, nonzero = 0;
    for (uint32_t addr : unmapped) {
      refused += bench.write_now(addr, bench.rng() | 1) != 0;
      nonzero += bench.read_now(addr) != 0;
    }
    check(refused == 0 && nonzero == 0, "%s: %u unmapped writes refused, %u reads not 0", when, refused, nonzero);
  };
  uint32_t staged[BANK_SPACE];
  std::copy(bench.model.staged, bench.model.staged + BANK_SPACE, staged);
  sweep("stopped");
  for (uint32_t word : bank_words()) {
    uint32_t value = bench.read_now(MTH_STAGING + 4 * word);
    check(value == staged[word], "staging word 0x%02x 0x%08x changed to 0x%08x", 4 * word, staged[word], value);
  }

  // while PENDING reads 1 the bank words are refused and the gaps are not
  bench.in.running = true;
  for (uint32_t word : bank_words()) bench.write(MTH_STAGING + 4 * word, BANK_RESET[word]);
  write_good_bank(bench, 7, 100);
  check(commit_cause_now(bench) == 0 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "commit not pending");
  sweep("pending");
  const uint32_t edges[] = {0x13C, 0x180, MTH_STAGING + BANK_DECIMATE_PAIRS, MTH_STAGING + BANK_DECIMATE_BINS,
                            MTH_STAGING + BANK_EVENT};
  for (uint32_t offset : edges) {
    check(bench.write_now(offset, 1) == 2, "staging word 0x%04x written while pending", offset);
  }
  uint32_t epoch = bench.read_now(MTH_EPOCH);
  check(epoch == bench.model.read(MTH_EPOCH, bench.in), "EPOCH 0x%08x", epoch);
  bench.in.boundary = true;
  bench.clock();
  for (int poll = 0; poll < 20 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  bench.in.running = false;
  sweep("applied");
  note("bank map: %zu unmapped offsets swept three times", unmapped.size());
}


// DECIMATE_PAIRS and DECIMATE_BINS: reset values, fields in staging and
// active, checks 13 and 14 at their edges, check 8 with the second trailer
// word and K, the order of causes, the layout epoch and the first clock after
// reset
uint32_t decimate_commit(Bench &bench, uint32_t pairs, uint32_t bins) {
  bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, pairs);
  bench.write_now(MTH_STAGING + BANK_DECIMATE_BINS, bins);
  return commit_and_wait(bench);
}

void test_decimate(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  auto restart = [&](uint32_t period) {
    bench.reset(3);
    bench.write_now(MTH_GRID_PERIOD, period);
    write_good_bank(bench, 7, 100);
  };
  restart(5000);

  // reset values, field widths and the active copy
  for (uint32_t base : {MTH_STAGING, MTH_ACTIVE}) {
    check(bench.read_now(base + BANK_DECIMATE_PAIRS) == DECIMATE_PAIRS_RESET &&
              bench.read_now(base + BANK_DECIMATE_BINS) == DECIMATE_BINS_RESET,
          "0x%04x: DECIMATE_PAIRS 0x%x and DECIMATE_BINS 0x%x after reset", base,
          bench.read_now(base + BANK_DECIMATE_PAIRS), bench.read_now(base + BANK_DECIMATE_BINS));
  }
  check(bench.read_now(MTH_VERSION) == VERSION_VALUE, "VERSION 0x%08x", bench.read_now(MTH_VERSION));
  for (int round = 0; round < 40; round++) {
    uint32_t pairs = round == 0 ? 0xFFFFFFFFu : bench.rng();
    uint32_t bins = round == 0 ? 0xFFFFFFFFu : bench.rng();
    check(bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, pairs) == 0 &&
              bench.write_now(MTH_STAGING + BANK_DECIMATE_BINS, bins) == 0,
          "staging DECIMATE write refused");
    uint32_t pairs_read = bench.read_now(MTH_STAGING + BANK_DECIMATE_PAIRS);
    uint32_t bins_read = bench.read_now(MTH_STAGING + BANK_DECIMATE_BINS);
    check(pairs_read == (pairs & DECIMATE_PAIRS_MASK) && bins_read == (bins & DECIMATE_BINS_MASK),
          "DECIMATE_PAIRS = 0x%08x reads 0x%x, DECIMATE_BINS = 0x%08x reads 0x%x", pairs, pairs_read, bins,
          bins_read);
  }
  const uint32_t kept[][2] = {{256, 1}, {2, VARIANT_S ? 1u : 16u}, {37, VARIANT_S ? 1u : 4u}, {1, 1}};
  for (const auto &item : kept) {
    check(decimate_commit(bench, item[0] | 0xFE00u, item[1] | 0xE0u) == 0, "M %u K %u refused", item[0], item[1]);
    check(bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS) == item[0] &&
              bench.read_now(MTH_ACTIVE + BANK_DECIMATE_BINS) == item[1] &&
              bench.read_now(MTH_STAGING + BANK_DECIMATE_PAIRS) == item[0],
          "M %u K %u: active 0x%x and 0x%x", item[0], item[1], bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS),
          bench.read_now(MTH_ACTIVE + BANK_DECIMATE_BINS));
    check(bench.write_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS, 7) == 0 &&
              bench.write_now(MTH_ACTIVE + BANK_DECIMATE_BINS, 8) == 0 &&
              bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS) == item[0] &&
              bench.read_now(MTH_ACTIVE + BANK_DECIMATE_BINS) == item[1],
          "active DECIMATE word changed by a write, or the write refused");
  }
  note("DECIMATE words: reset, masks and active copies");

  // check 13 on the field as written, M in [8:0]
  const uint32_t pair_cases[][2] = {{0, CAUSE_DECIMATE_PAIRS},    {1, 0},   {2, 0},   {255, 0}, {256, 0},
                                    {257, CAUSE_DECIMATE_PAIRS},  {511, CAUSE_DECIMATE_PAIRS},
                                    {512, CAUSE_DECIMATE_PAIRS},  {0xFFFFFF01u, CAUSE_DECIMATE_PAIRS},
                                    {0x00000300u, 0}};
  for (const auto &item : pair_cases) {
    uint32_t before = bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS);
    uint32_t cause = decimate_commit(bench, item[0], 1);
    check(cause == item[1], "M 0x%x: cause %u, expected %u", item[0], cause, item[1]);
    uint32_t after = bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS);
    check(after == (item[1] ? before : item[0] & DECIMATE_PAIRS_MASK), "M 0x%x: active reads 0x%x", item[0], after);
  }

  // check 14: K of 1, 2, 4, 8 or 16, and only 1 in S
  const uint32_t bin_cases[] = {0, 1, 2, 3, 4, 5, 8, 15, 16, 17, 31, 32, 0x22};
  for (uint32_t bins : bin_cases) {
    uint32_t field = bins & DECIMATE_BINS_MASK;
    bool good = VARIANT_S ? field == 1 : bins_power(field);
    uint32_t before = bench.read_now(MTH_ACTIVE + BANK_DECIMATE_BINS);
    uint32_t cause = decimate_commit(bench, 3, bins);
    check(cause == (good ? 0 : CAUSE_DECIMATE_BINS), "K 0x%x: cause %u, expected %u", bins, cause,
          good ? 0 : CAUSE_DECIMATE_BINS);
    uint32_t after = bench.read_now(MTH_ACTIVE + BANK_DECIMATE_BINS);
    check(after == (good ? field : before), "K 0x%x: active reads 0x%x", bins, after);
  }
  decimate_commit(bench, 1, 1);

  // in D, BINS - GAUGE at least K: just below and at K
  if (!VARIANT_S) {
    for (uint32_t gauge : {1u, 2u, 16u}) {
      for (uint32_t bins : {2u, 4u, 8u, 16u}) {
        for (uint32_t extra = 0; extra < 2; extra++) {
          uint32_t window = gauge + bins - 1 + extra;
          bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, gauge);
          bench.write_now(MTH_STAGING + MTH_BANK_BINS, window);
          uint32_t cause = decimate_commit(bench, 2, bins);
          uint32_t want = extra ? 0 : CAUSE_DECIMATE_BINS;
          check(cause == want, "GAUGE %u BINS %u K %u: cause %u, expected %u", gauge, window, bins, cause, want);
        }
      }
    }
    write_good_bank(bench, 7, 100);
    note("check 14 at BINS - GAUGE of K - 1 and K");
  }

  // check 8: 32 + 4 * outputs + 4 * T bytes in one page, T = 2 when M is above 1
  struct FrameCase {
    uint32_t outputs_or_bins, fibers, pairs, bins, cause;
  };
  const FrameCase d_frames[] = {
      {1016, 0x01, 1, 1, 0},      {1016, 0x01, 2, 1, 8},      {1016, 0x01, 256, 1, 8},    {1015, 0x01, 2, 1, 0},
      {2031, 0x01, 1, 1, 8},      {2031, 0x01, 1, 2, 0},      {2032, 0x01, 1, 2, 0},      {2033, 0x01, 1, 2, 8},
      {2031, 0x01, 2, 2, 8},      {2031, 0x01, 2, 4, 0},      {2031, 0x03, 2, 4, 0},      {2033, 0x03, 2, 4, 8},
      {2031, 0x03, 1, 2, 8},      {8129, 0x03, 7, 16, 8},     {8113, 0x03, 7, 16, 0},     {8128, 0x03, 7, 16, 0},
      {1016, 0x01, 257, 1, 8},    {2031, 0x01, 300, 2, 8},
      // check 8 takes a K that check 14 refuses as written, and none for K of 0
      {3046, 0x01, 1, 3, 14},     {3049, 0x01, 1, 3, 8},      {5076, 0x01, 1, 5, 14},     {5081, 0x01, 1, 5, 8},
      {30000, 0x03, 1, 0, 14},    {30000, 0x03, 2, 32, 14},   {30000, 0x03, 1, 31, 8},    {16241, 0x01, 1, 17, 14},
      {17258, 0x01, 2, 17, 8}};
  const FrameCase s_frames[] = {{1015, 0x0F, 1, 1, 0}, {1015, 0x0F, 2, 1, 8},   {1014, 0x0F, 2, 1, 0},
                                {1014, 0x0F, 256, 1, 0}, {1015, 0x0F, 257, 1, 8}, {1016, 0x0F, 1, 2, 8},
                                {1014, 0x0F, 2, 2, CAUSE_DECIMATE_BINS}};
  for (const FrameCase &item : VARIANT_S ? std::vector<FrameCase>(std::begin(s_frames), std::end(s_frames))
                                         : std::vector<FrameCase>(std::begin(d_frames), std::end(d_frames))) {
    restart(300000);
    bench.write_now(MTH_RING_SLOT_PAGES, 1);
    bench.write_now(MTH_STAGING + MTH_BANK_FIBERS, item.fibers);
    if (VARIANT_S) {
      for (uint32_t fiber = 0; fiber < 4; fiber++) {
        bench.write_now(MTH_SENSORS(fiber), item.outputs_or_bins / 4 + (fiber < item.outputs_or_bins % 4 ? 1 : 0));
      }
    } else {
      bench.write_now(MTH_STAGING + MTH_BANK_GAUGE, 1);
      bench.write_now(MTH_STAGING + MTH_BANK_BINS, item.outputs_or_bins);
      bench.write_now(MTH_STAGING + MTH_BANK_ROUND_TRIP, item.outputs_or_bins + 3);
    }
    uint32_t cause = decimate_commit(bench, item.pairs, item.bins);
    check(cause == item.cause, "%s %u, fibers 0x%02x, M %u, K %u: cause %u, expected %u",
          VARIANT_S ? "sensors" : "BINS", item.outputs_or_bins, item.fibers, item.pairs, item.bins, cause,
          item.cause);
  }
  note("check 8 with T and K");

  // the first failed check is named
  struct Several {
    const char *name;
    uint32_t offset, value, pairs, bins, cause;
    int variant;  // 0 both, 1 D, 2 S
  };
  const Several several[] = {
      {"M and K", MTH_BANK_FADE, 0, 0, 3, CAUSE_DECIMATE_PAIRS, 0},
      {"M above 256 and K", MTH_BANK_FADE, 0, 257, 0, CAUSE_DECIMATE_PAIRS, 0},
      {"bandwidth and M", BANK_LASER, laser_word(false, 15, 1024, 64), 0, 1, CAUSE_LASER_BANDWIDTH, 0},
      {"bandwidth and K", BANK_LASER, laser_word(false, 1, 1024, 64), 1, 2, CAUSE_LASER_BANDWIDTH, 0},
      {"gauge and K", MTH_BANK_GAUGE, 17, 1, 3, MTH_CAUSE_GAUGE, 0},
      {"code and M", MTH_BANK_CODE, 5, 0, 1, MTH_CAUSE_CODE, 0},
      {"mod delay and K", MTH_BANK_MOD_DELAY, 3000, 1, 3, MTH_CAUSE_MOD_DELAY, 0},
      {"mod delay and M", MTH_BANK_MOD_DELAY, 3000, 0, 1, MTH_CAUSE_MOD_DELAY, 0},
      {"shift and M", MTH_BANK_UNWRAP, 0x02, 0, 1, MTH_CAUSE_SHIFT, 0},
      {"BINS at GAUGE and K", MTH_BANK_BINS, 2, 1, 2, MTH_CAUSE_GAUGE, 1},
      {"fibers and K", MTH_BANK_FIBERS, 0, 1, 4, MTH_CAUSE_FIBERS, 0},
      {"aux lane and M", MTH_BANK_FIBERS, 0x81, 0, 1, CAUSE_AUX_LANE, 2},
      {"K above 1 in S and M", MTH_BANK_FADE, 0, 0, 2, CAUSE_DECIMATE_PAIRS, 2}};
  for (const Several &item : several) {
    if ((item.variant == 1 && VARIANT_S) || (item.variant == 2 && !VARIANT_S)) continue;
    restart(5000);
    bench.write_now(MTH_STAGING + item.offset, item.value);
    if (item.offset == MTH_BANK_FIBERS && item.value == 0x81) {
      bench.write_now(MTH_STAGING + BANK_LASER, laser_word(true, 8, 1024, 64));
    }
    uint32_t cause = decimate_commit(bench, item.pairs, item.bins);
    check(cause == item.cause, "%s: cause %u, expected %u", item.name, cause, item.cause);
  }
  if (VARIANT_S) {
    restart(5000);
    bench.write_now(MTH_GRID_PERIOD, MTH_WALK_CLOCKS - 1);
    uint32_t cause = decimate_commit(bench, 1, 2);
    check(cause == MTH_CAUSE_WALK, "walk and K: cause %u, expected %u", cause, MTH_CAUSE_WALK);
  }
  note("first failed check named with checks 13 and 14");

  // layout epoch: M, K, and ACCUMULATE while the new M is above 1
  struct Step {
    const char *name;
    uint32_t pairs, bins, unwrap, fade;
    bool layout;
  };
  const Step steps[] = {{"base", 1, 1, 0x00, 0, true},
                        {"M 1 to 4", 4, 1, 0x00, 0, true},
                        {"FADE at M 4", 4, 1, 0x00, 9, false},
                        {"ACCUMULATE set at M 4", 4, 1, 0x01, 9, true},
                        {"HIGHPASS set at M 4", 4, 1, 0x33, 9, false},
                        {"ACCUMULATE cleared at M 4", 4, 1, 0x32, 9, true},
                        {"M 4 to 1 and ACCUMULATE set", 1, 1, 0x33, 9, true},
                        {"ACCUMULATE cleared at M 1", 1, 1, 0x32, 9, false},
                        {"ACCUMULATE set at M 1", 1, 1, 0x33, 9, false},
                        {"M 1 to 2 and ACCUMULATE cleared", 2, 1, 0x32, 9, true},
                        {"ACCUMULATE set at M 2", 2, 1, 0x33, 9, true},
                        {"M 2 to 256", 256, 1, 0x33, 9, true},
                        {"nothing at M 256", 256, 1, 0x33, 9, false},
                        {"K 1 to 2", 256, 2, 0x33, 9, true},
                        {"K 2 to 16", 256, 16, 0x33, 9, true},
                        {"K 16 at M 1", 1, 16, 0x33, 9, true},
                        {"ACCUMULATE cleared at K 16 and M 1", 1, 16, 0x32, 9, false},
                        {"K 16 to 1", 1, 1, 0x32, 9, true}};
  restart(5000);
  unsigned layouts = 0;
  for (const Step &step : steps) {
    if (VARIANT_S && step.bins != 1) continue;
    uint32_t before = bench.read_now(MTH_EPOCH);
    bench.write_now(MTH_STAGING + MTH_BANK_UNWRAP, step.unwrap);
    bench.write_now(MTH_STAGING + MTH_BANK_FADE, step.fade);
    uint32_t cause = decimate_commit(bench, step.pairs, step.bins);
    uint32_t after = bench.read_now(MTH_EPOCH);
    uint32_t want = ((before + 1) & 0xFF) | (((before >> 8) + (step.layout ? 1 : 0)) & 0xFF) << 8;
    check(cause == 0 && after == want, "%s: cause %u, EPOCH 0x%04x after 0x%04x, expected 0x%04x", step.name, cause,
          after, before, want);
    layouts += step.layout;
  }
  note("layout epoch over %zu commits, %u of them new layouts", sizeof steps / sizeof steps[0], layouts);

  // applied at a pair boundary while running, and the staging words guarded while PENDING reads 1
  bench.in.running = true;
  bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, 5);
  uint32_t before = bench.read_now(MTH_EPOCH);
  check(commit_cause_now(bench) == 0 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "commit not pending");
  check(bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, 6) == 2 &&
            bench.write_now(MTH_STAGING + BANK_DECIMATE_BINS, 1) == 2,
        "DECIMATE write while pending accepted");
  check(bench.read_now(MTH_STAGING + BANK_DECIMATE_PAIRS) == 5 && bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS) == 1,
        "DECIMATE_PAIRS staging 0x%x active 0x%x while pending", bench.read_now(MTH_STAGING + BANK_DECIMATE_PAIRS),
        bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS));
  bench.in.boundary = true;
  bench.clock();
  for (int poll = 0; poll < 20 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
  bench.in.running = false;
  uint32_t after = bench.read_now(MTH_EPOCH);
  check(bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS) == 5 && (after >> 8) == (((before >> 8) + 1) & 0xFF),
        "M 5 at the boundary: active 0x%x, EPOCH 0x%04x after 0x%04x", bench.read_now(MTH_ACTIVE + BANK_DECIMATE_PAIRS),
        after, before);

  // an access held through the end of reset is handled in the first clock a
  // handshake allows, against the reset values
  for (int round = 0; round < 8; round++) {
    restart(5000);
    check(decimate_commit(bench, 9 + round, VARIANT_S ? 1 : 8) == 0, "commit before the reset refused");
    bench.reset(1 + bench.random(3));
    bench.back_pressure = false;
    uint64_t reset_end = bench.cycle;
    uint64_t exec = 0;
    uint32_t first_read = 0xFFFFFFFFu;
    uint32_t offset = round % 4 < 2 ? BANK_DECIMATE_PAIRS : BANK_DECIMATE_BINS;
    uint32_t addr = (round / 4 ? MTH_ACTIVE : MTH_STAGING) + offset;
    bool write = round % 2 == 0;
    uint32_t data = offset == BANK_DECIMATE_PAIRS ? 0x1F0u : 0x18u;
    if (write) {
      bench.write(addr, data, [&](uint32_t resp, uint64_t when) {
        check(resp == 0, "0x%04x write after reset: resp %u", addr, resp);
        exec = when;
      });
    } else {
      bench.read(addr, [&](uint32_t value, uint64_t when) {
        first_read = value;
        exec = when;
      });
    }
    bench.drain();
    bench.back_pressure = true;
    check(exec == reset_end + 2, "0x%04x: first access after reset handled at %llu, expected %llu", addr,
          (unsigned long long)exec, (unsigned long long)(reset_end + 2));
    if (!write) check(first_read == 1, "first read 0x%04x after reset: 0x%x", addr, first_read);
    uint32_t staged = bench.read_now(MTH_STAGING + offset);
    uint32_t active = bench.read_now(MTH_ACTIVE + offset);
    bool wrote_staging = write && addr < MTH_ACTIVE;
    check(staged == (wrote_staging ? data : 1u) && active == 1, "0x%02x after reset: staging 0x%x active 0x%x", offset,
          staged, active);
    check(bench.read_now(MTH_EPOCH) == 0, "EPOCH 0x%04x after reset", bench.read_now(MTH_EPOCH));
  }
  note("DECIMATE words: 8 accesses in the first clock after reset");
}

// event ring registers, the EVENT bank word, check 15, events 14 to 16
void test_event(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);
  check(cfg_width() == total_width(CFG_FIELDS) && cfg_lsb(BANK_EVENT) == field_lsb(CFG_FIELDS, 0, "event_enable"),
        "o_cfg position of EVENT differs from the field list");

  // reset values
  const std::pair<uint32_t, uint32_t> resets[] = {{EVENT_BASE_LO, 0},        {EVENT_BASE_HI, 0},
                                                  {EVENT_RECORDS, 8},        {EVENT_PRODUCER, 0},
                                                  {EVENT_CONSUMER, 0},       {MTH_STAGING + BANK_EVENT, 0x4000},
                                                  {MTH_ACTIVE + BANK_EVENT, 0x4000}};
  for (const auto &reset : resets) {
    uint32_t value = bench.read_now(reset.first);
    check(value == reset.second, "reset 0x%04x: 0x%08x, expected 0x%08x", reset.first, value, reset.second);
  }
  check(bench.read_now(0x018C) == 0x4000 && bench.read_now(0x028C) == 0x4000, "EVENT not at 0x018C and 0x028C");

  // base fields
  check(bench.write_now(EVENT_BASE_LO, 0xFFFFFFFF) == 0 && bench.read_now(EVENT_BASE_LO) == 0xFFFFF000,
        "EVENT_BASE_LO does not keep [31:12] only");
  check(bench.write_now(EVENT_BASE_HI, 0xFFFFFFFF) == 0 && bench.read_now(EVENT_BASE_HI) == 0xFF,
        "EVENT_BASE_HI does not keep [7:0] only");
  bench.write_now(EVENT_BASE_LO, 0x12345ABC);
  bench.write_now(EVENT_BASE_HI, 0x9A);
  check(bench.top->o_event_base == 0x9A12345000ull, "o_event_base 0x%llx",
        (unsigned long long)bench.top->o_event_base);

  // EVENT_RECORDS: powers of two from 8 to 65536, nothing else
  uint32_t accepted = 0;
  for (uint32_t records = 8; records <= 65536; records *= 2) {
    accepted += bench.write_now(EVENT_RECORDS, records) == 0 && bench.read_now(EVENT_RECORDS) == records;
  }
  check(accepted == 14, "%u of the 14 valid EVENT_RECORDS values accepted", accepted);
  bench.write_now(EVENT_RECORDS, 64);
  const uint32_t bad_records[] = {0, 1, 2, 4, 6, 7, 9, 12, 24, 96, 65535, 65537, 98304, 131072, 0x1FFFF};
  for (uint32_t records : bad_records) {
    uint32_t resp = bench.write_now(EVENT_RECORDS, records);
    uint32_t after = bench.read_now(EVENT_RECORDS);
    check(resp == 2 && after == 64, "EVENT_RECORDS = %u: resp %u, reads %u", records, resp, after);
  }

  // locked while ENABLE is set or DMA_IDLE is low, consumer not locked
  struct Lock {
    bool enable, idle;
  };
  for (Lock lock : {Lock{true, true}, Lock{false, false}, Lock{true, false}}) {
    bench.in.dma_idle = lock.idle;
    bench.write_now(MTH_CONTROL, lock.enable ? MTH_CONTROL_ENABLE : 0);
    uint32_t lo = bench.write_now(EVENT_BASE_LO, 0x77777000);
    uint32_t hi = bench.write_now(EVENT_BASE_HI, 0x11);
    uint32_t records = bench.write_now(EVENT_RECORDS, 256);
    uint32_t consumer = bench.write_now(EVENT_CONSUMER, 100);
    check(lo == 2 && hi == 2 && records == 2, "enable %d idle %d: base and records resp %u %u %u", lock.enable,
          lock.idle, lo, hi, records);
    check(consumer == 0 && bench.read_now(EVENT_CONSUMER) == 100, "enable %d idle %d: consumer resp %u",
          lock.enable, lock.idle, consumer);
    check(bench.read_now(EVENT_RECORDS) == 64 && bench.read_now(EVENT_BASE_HI) == 0x9A, "locked write took effect");
    bench.write_now(EVENT_CONSUMER, 0);
  }
  bench.write_now(MTH_CONTROL, 0);
  bench.in.dma_idle = true;

  // EVENT_CONSUMER below 2R
  for (uint32_t records : {8u, 64u, 65536u}) {
    bench.write_now(EVENT_RECORDS, records);
    uint32_t top_ok = bench.write_now(EVENT_CONSUMER, 2 * records - 1);
    uint32_t top_value = bench.read_now(EVENT_CONSUMER);
    uint32_t over = bench.write_now(EVENT_CONSUMER, 2 * records);
    uint32_t after = bench.read_now(EVENT_CONSUMER);
    // 2R of the largest ring has its field [16:0] at 0, which is in range
    bool wraps = 2 * records > EVENT_INDEX_MASK;
    uint32_t expected = wraps ? 0 : 2 * records - 1;
    check(top_ok == 0 && top_value == 2 * records - 1 && over == (wraps ? 0u : 2u) && after == expected,
          "R %u: consumer 2R-1 resp %u reads %u, 2R resp %u reads %u", records, top_ok, top_value, over, after);
    check(bench.top->o_event_consumer == expected, "o_event_consumer %u", bench.top->o_event_consumer);
  }
  bench.write_now(EVENT_RECORDS, 8);
  check(bench.write_now(EVENT_CONSUMER, 3) == 0, "consumer 3 at R 8 refused");

  // producer from the DMA
  for (uint32_t producer : {0u, 1u, 77u, 65535u, 131071u}) {
    bench.in.event_producer = producer;
    check(bench.write_now(EVENT_PRODUCER, 5) == 0, "EVENT_PRODUCER write not OKAY");
    uint32_t value = bench.read_now(EVENT_PRODUCER);
    check(value == producer, "EVENT_PRODUCER %u, expected %u", value, producer);
  }

  // EVENT word fields
  check(bench.write_now(MTH_STAGING + BANK_EVENT, 0xFFFFFFFF) == 0 &&
            bench.read_now(MTH_STAGING + BANK_EVENT) == EVENT_MASK,
        "staging EVENT does not keep [0], [7:4] and [14:8]");
  check(bench.write_now(MTH_ACTIVE + BANK_EVENT, 0x0101) == 0 && bench.read_now(MTH_ACTIVE + BANK_EVENT) == 0x4000,
        "active EVENT written");

  // check 15 whether or not ENABLE is set, and after the other checks
  bench.write_now(MTH_GRID_PERIOD, 5000);
  write_good_bank(bench, 7, 100);
  struct Limit {
    uint32_t limit;
    bool enable;
    uint32_t cause;
  };
  const Limit limits[] = {{0, false, 15},  {0, true, 15},  {65, false, 15}, {65, true, 15}, {127, true, 15},
                          {1, false, 0},   {1, true, 0},   {64, true, 0},   {64, false, 0}, {33, true, 0}};
  for (const Limit &item : limits) {
    uint32_t word = event_word(item.enable, bench.random(16), item.limit);
    uint32_t active = bench.read_now(MTH_ACTIVE + BANK_EVENT);
    bench.write_now(MTH_STAGING + BANK_EVENT, word);
    uint32_t cause = commit_and_wait(bench);
    uint32_t commit = bench.read_now(MTH_COMMIT);
    uint32_t after = bench.read_now(MTH_ACTIVE + BANK_EVENT);
    check(cause == item.cause, "EVENT 0x%04x: cause %u, expected %u", word, cause, item.cause);
    check(after == (item.cause ? active : word), "EVENT 0x%04x: active 0x%04x", word, after);
    if (item.cause) {
      check((commit & MTH_COMMIT_ERROR) && !(commit & MTH_COMMIT_PENDING), "EVENT 0x%04x: COMMIT 0x%x", word,
            commit);
    }
  }
  bench.write_now(MTH_STAGING + BANK_EVENT, event_word(true, 2, 0));
  bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, 0);
  check(commit_and_wait(bench) == CAUSE_DECIMATE_PAIRS, "M of 0 and LIMIT of 0 not refused with cause 13");
  bench.write_now(MTH_STAGING + BANK_DECIMATE_PAIRS, 1);
  bench.write_now(MTH_STAGING + BANK_EVENT, EVENT_RESET);

  // a commit of EVENT alone keeps the layout epoch, while stopped and at a boundary
  check(commit_and_wait(bench) == 0, "base bank refused");
  for (int round = 0; round < 6; round++) {
    bool running = round >= 3;
    bench.in.running = running;
    uint32_t epochs = bench.read_now(MTH_EPOCH);
    uint32_t word = event_word(bench.chance(50), bench.random(16), 1 + bench.random(64));
    bench.write_now(MTH_STAGING + BANK_EVENT, word);
    check(commit_cause_now(bench) == 0, "EVENT 0x%04x refused", word);
    if (running) {
      settle(bench, 5);
      bench.in.boundary = true;
      bench.clock();
    }
    for (int poll = 0; poll < 100 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING); poll++) bench.clock();
    uint32_t after = bench.read_now(MTH_EPOCH);
    check((after & 0xFF) == ((epochs + 1) & 0xFF) && (after >> 8) == (epochs >> 8),
          "EVENT 0x%04x alone (running %d): EPOCH 0x%04x to 0x%04x", word, running, epochs, after);
    check(bench.read_now(MTH_ACTIVE + BANK_EVENT) == word, "EVENT 0x%04x not active", word);
  }
  bench.in.running = false;

  // events 14 to 16: counters, status bits and the interrupt
  bench.write_now(MTH_IRQ_ENABLE, 0xFFFFFFFF);
  check(bench.read_now(MTH_IRQ_ENABLE) == 0x1FFFF, "IRQ_ENABLE 0x%08x", bench.read_now(MTH_IRQ_ENABLE));
  bench.write_now(MTH_IRQ_ENABLE, 0);
  for (uint32_t event : {EV_EVENT_GROUP, EV_EVENT_ERROR, EV_EVENT_LIMIT}) {
    uint32_t times = 1 + bench.random(5);
    for (uint32_t time = 0; time < times; time++) {
      bench.in.events = 1u << event;
      bench.clock();
      bench.clock();
    }
    settle(bench, 2);
    check(bench.read_now(MTH_COUNT(event)) == times, "COUNT[%u] %u, expected %u", event,
          bench.read_now(MTH_COUNT(event)), times);
    check(bench.read_now(MTH_IRQ_STATUS) == 1u << event, "IRQ_STATUS 0x%05x after event %u",
          bench.read_now(MTH_IRQ_STATUS), event);
    check(!bench.top->o_irq, "o_irq with IRQ_ENABLE 0");
    bench.write_now(MTH_IRQ_ENABLE, 1u << event);
    settle(bench, 2);
    check(bench.top->o_irq, "o_irq low with bit %u set and enabled", event);
    bench.write_now(MTH_IRQ_STATUS, 1u << event);
    settle(bench, 2);
    check(!bench.top->o_irq && bench.read_now(MTH_IRQ_STATUS) == 0, "bit %u not cleared", event);
    bench.write_now(MTH_IRQ_ENABLE, 0);
  }
  check(bench.read_now(MTH_COUNT(17)) == 0 && bench.write_now(MTH_COUNT(17), 1) == 0, "0x00C4 not unmapped");

  // all together with random events and producers, checked by the model
  Environment busy;
  busy.event_percent = 20;
  bench.environment = std::ref(busy);
  for (int round = 0; round < 300; round++) {
    uint32_t addr = bench.chance(50) ? MTH_COUNT(14 + bench.random(3)) : EVENT_PRODUCER;
    bench.read(addr);
    if (bench.chance(20)) bench.write(MTH_IRQ_STATUS, bench.rng());
    if (bench.chance(20)) bench.write(MTH_IRQ_ENABLE, bench.rng());
    if (bench.chance(20)) bench.write(EVENT_CONSUMER, bench.random(20));
  }
  bench.drain();
  note("event registers: %llu writes, %llu refused", (unsigned long long)bench.writes_done,
       (unsigned long long)bench.slverrs);
}

// THRESHOLD words: fields, unmapped fibers of D, access at any time, and the
// datapath port with priority over the host
void test_threshold(Bench &bench) {
  Environment environment = Environment::quiet();
  bench.environment = std::ref(environment);
  bench.reset(3);

  // fields and map
  uint32_t shadow[8][THRESHOLD_ZONES];
  for (uint32_t fiber = 0; fiber < 8; fiber++) {
    for (uint32_t zone = 0; zone < THRESHOLD_ZONES; zone++) {
      shadow[fiber][zone] = bench.rng();
      bench.write(threshold_addr(fiber, zone), shadow[fiber][zone], [&, fiber, zone](uint32_t resp, uint64_t) {
        check(resp == 0, "THRESHOLD[%u][%u] write resp %u", fiber, zone, resp);
      });
    }
  }
  bench.drain();
  uint32_t wrong = 0, mapped_fibers = 0;
  for (uint32_t fiber = 0; fiber < 8; fiber++) {
    uint32_t mapped = 0;
    for (uint32_t zone = 0; zone < THRESHOLD_ZONES; zone++) {
      uint32_t value = bench.read_now(threshold_addr(fiber, zone));
      uint32_t want = fiber < FIBERS ? shadow[fiber][zone] & THRESHOLD_MASK : 0;
      wrong += value != want;
      mapped += value != 0;
    }
    mapped_fibers += mapped > 0;
  }
  check(wrong == 0 && mapped_fibers == FIBERS, "THRESHOLD map: %u words wrong, %u fibers hold data", wrong,
        mapped_fibers);
  check(bench.read_now(0x03FC) == 0 && bench.read_now(THRESHOLD_BASE + 256 * FIBERS) == 0,
        "words next to the THRESHOLD range not unmapped");

  // the datapath port, 3 clocks after each read, with no host access
  environment.threshold_percent = 60;
  settle(bench, 400);
  environment.threshold_percent = 0;
  uint64_t quiet_checks = bench.threshold_checks;
  check(quiet_checks > 150, "%llu datapath threshold reads checked", (unsigned long long)quiet_checks);

  // accepted while ENABLE is set, while a commit is pending and while the ring is busy
  bench.write_now(MTH_GRID_PERIOD, 5000);
  write_good_bank(bench, 7, 100);
  bench.in.running = true;
  bench.in.dma_idle = false;
  bench.write_now(MTH_CONTROL, MTH_CONTROL_ENABLE);
  check(commit_cause_now(bench) == 0 && (bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING), "commit not pending");
  for (int round = 0; round < 64; round++) {
    uint32_t fiber = bench.random(FIBERS), zone = bench.random(THRESHOLD_ZONES), data = bench.rng();
    uint32_t resp = bench.write_now(threshold_addr(fiber, zone), data);
    uint32_t value = bench.read_now(threshold_addr(fiber, zone));
    check(resp == 0 && value == (data & THRESHOLD_MASK), "THRESHOLD[%u][%u] while enabled and pending: resp %u, 0x%x",
          fiber, zone, resp, value);
  }
  check(bench.read_now(MTH_COMMIT) & MTH_COMMIT_PENDING, "threshold writes ended the pending commit");
  uint32_t epochs = bench.read_now(MTH_EPOCH);

  // host accesses while the datapath reads every other clock, all complete
  environment.threshold_alternate = true;
  uint64_t before_checks = bench.threshold_checks;
  uint64_t start = bench.cycle;
  int completed = 0;
  for (int round = 0; round < 200; round++) {
    uint32_t fiber = bench.random(FIBERS), zone = bench.random(THRESHOLD_ZONES);
    bench.write(threshold_addr(fiber, zone), bench.rng(), [&](uint32_t resp, uint64_t) { completed += resp == 0; });
    bench.read(threshold_addr(bench.random(FIBERS), bench.random(THRESHOLD_ZONES)),
               [&](uint32_t, uint64_t) { completed++; });
  }
  bench.drain();
  environment.threshold_alternate = false;
  settle(bench, 5);
  check(completed == 400, "%d of 400 host threshold accesses completed in %llu clocks", completed,
        (unsigned long long)(bench.cycle - start));
  check(bench.threshold_checks - before_checks > (bench.cycle - start) / 2 - 10,
        "%llu datapath reads checked in %llu clocks", (unsigned long long)(bench.threshold_checks - before_checks),
        (unsigned long long)(bench.cycle - start));
  check(bench.read_now(MTH_EPOCH) == epochs, "threshold writes changed EPOCH");

  // random mix with datapath reads in half the clocks
  environment.threshold_percent = 50;
  bench.back_pressure = true;
  for (int round = 0; round < 300; round++) {
    uint32_t fiber = bench.random(8), zone = bench.random(THRESHOLD_ZONES);
    if (bench.chance(50)) bench.write(threshold_addr(fiber, zone), bench.rng());
    bench.read(threshold_addr(bench.random(8), zone));
  }
  bench.drain();
  environment.threshold_percent = 0;
  settle(bench, 5);
  bench.in.running = false;
  bench.in.dma_idle = true;
  note("threshold: %llu datapath reads checked, %llu of them near a write", (unsigned long long)bench.threshold_checks,
       (unsigned long long)bench.threshold_near_writes);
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
      {"access", test_access},     {"slverr", test_slverr},     {"commit", test_commit},
      {"boundary", test_boundary}, {"drain_lost", test_drain_lost}, {"meet", test_meet},         {"reset", test_reset},
      {"s_access", test_s_access}, {"s_tables", test_s_tables}, {"s_guard", test_s_guard},
      {"s_commit", test_s_commit}, {"s_meet", test_s_meet},     {"s_reset", test_s_reset},
      {"d_tables", test_d_tables}, {"laser", test_laser},       {"s_laser", test_laser},
      {"average", test_average},   {"bank_map", test_bank_map}, {"decimate", test_decimate},
      {"event", test_event},       {"threshold", test_threshold}};
  run_test(tests, test, bench);
  bench.finish(sim_errors().count ? 1 : 0);
  return 0;
}
