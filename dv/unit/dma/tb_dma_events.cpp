#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vmth_dma.h"
#include "axi_write_order.h"
#include "bits.h"
#include "model/mth_model_events.h"
#include "shot_fields.h"
#include "sim_check.h"
#include "unit_case.h"
#include "verilated.h"

namespace {

constexpr uint64_t WATCHDOG_CYCLES = 3'000'000;
constexpr unsigned FRAME_BEATS = 32;
constexpr unsigned OUTSTANDING_MAX = 8;
constexpr uint64_t OPTIONAL_WAIT_CYCLES = 500;
constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_SLVERR = 2;
constexpr uint64_t RING_BASE = 0x12'3456'7000ull;
constexpr uint32_t RING_SLOTS = 4;
constexpr uint32_t SLOT_PAGES = 1;

constexpr int EV_FRAME = 0;
constexpr int EV_RING_FULL = 10;
constexpr int EV_OVERFLOW = 11;
constexpr int EV_WRITE_ERROR = 12;
constexpr int EV_EVENT_GROUP = 14;
constexpr int EV_EVENT_ERROR = 15;
constexpr int EVENTS = 17;

template <class Top, class = void>
struct HasEventRing : std::false_type {};
template <class Top>
struct HasEventRing<Top, std::void_t<decltype(std::declval<Top &>().i_event_valid)>> : std::true_type {};

struct GroupIn {
  uint32_t pair = 0;
  bool more = false;
  std::vector<uint32_t> events;
  // ring index of the first record, known once the group is written
  unsigned first = 0;
  std::vector<mth_events::Burst> bursts;
  unsigned bursts_issued = 0;
  unsigned responses = 0;
  bool error = false;
  uint64_t first_record_clock = UINT64_MAX;
  uint64_t last_response_clock = 0;
  bool written = false;
  bool closed = false;
  // a group given against the allowance rule may be written or not
  bool optional = false;
};

struct BurstOut {
  uint64_t address = 0;
  unsigned beats = 0;
  unsigned received = 0;
  bool event = false;
  int group = -1;
  unsigned first = 0;
  uint32_t resp = RESP_OKAY;
  uint64_t due = 0;
};

uint64_t record_beat(const GroupIn &group, size_t index) {
  bool more = group.more && index + 1 == group.events.size();
  return uint64_t(group.pair & 0x7FFFFFFFu) | uint64_t(more) << 31 | uint64_t(group.events[index]) << 32;
}

class Bench {
 public:
  Bench(int argc, char **argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    top_.reset(new Vmth_dma(context_.get()));
    uint64_t seed = plusarg_number(argc, argv, "seed", 1);
    random_.seed(seed);
    order_ = WriteOrder(seed);
    std::string order_text = plusarg_text(argc, argv, "order");
    SlaveOrder order = SlaveOrder::ADDRESS_FIRST;
    check(parse_order(order_text, order), "unknown slave order '%s'", order_text.c_str());
    order_.set_order(order);
  }

  const WriteOrder &order() const { return order_; }

  // memory side
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_delay_min = 1;
  int b_delay_max = 6;
  int error_percent = 0;
  uint64_t w_stall_from = 0, w_stall_until = 0;
  // event host: C follows P after this many clocks, or stays
  int host_delay_min = 5, host_delay_max = 40;
  bool host_holds = false;

  std::mt19937_64 &random() { return random_; }
  uint64_t clock() const { return clock_; }
  const mth_events::EventRing &ring() const { return ring_; }
  unsigned room() const { return top_->o_event_room; }
  uint64_t events(int bit) const { return events_[bit]; }
  size_t groups() const { return groups_.size(); }
  const GroupIn &group(size_t index) const { return groups_[index]; }
  uint64_t published() const { return published_; }
  uint64_t failed_groups() const { return failed_; }
  uint64_t event_bursts() const { return event_bursts_; }
  uint64_t frame_bursts() const { return frame_bursts_; }
  unsigned peak_outstanding() const { return peak_outstanding_; }
  uint64_t interleaved() const { return interleaved_; }
  bool failed() const { return context_->gotError(); }

  void configure(uint64_t base, unsigned records) {
    event_base_ = base;
    event_records_ = records;
  }

  void reset(bool access_after = false) {
    top_->i_rst_n = 0;
    top_->i_enable = 0;
    top_->i_header_valid = 0;
    top_->i_valid = 0;
    top_->i_first = 0;
    top_->i_last = 0;
    top_->i_trailer_valid = 0;
    top_->i_trailer_shot = 0;
    top_->i_trailer = 0;
    top_->i_header_shot = 0;
    top_->i_event_valid = 0;
    top_->i_group_end = 0;
    top_->i_ring_base = RING_BASE;
    top_->i_ring_slots = RING_SLOTS;
    top_->i_slot_pages = SLOT_PAGES;
    top_->i_consumer = 0;
    top_->i_event_base = event_base_;
    top_->i_event_records = event_records_;
    top_->i_event_consumer = 0;
    bursts_.clear();
    order_.reset();
    for (GroupIn &group : groups_)
      if (!group.closed) group.closed = group.optional = true;
    writing_ = -1;
    ring_.configure(event_base_, event_records_);
    host_due_ = 0;
    frame_consumer_ = 0;
    restart_pending_ = false;
    for (int step = 0; step < 8; step++) tick();
    top_->i_rst_n = 1;
    top_->i_enable = 1;
    reset_clock_ = clock_;
    // ENABLE rises with the end of reset here, so the ring restarts once no
    // group is in flight, and the room is 0 meanwhile
    restart_pending_ = true;
    if (!access_after) {
      idle(12);
      if (!group_open()) restart_now();
    }
  }

  // one group as mth_unwrap gives it: records 2 to 5 clocks apart, the group
  // end with the last record or after it
  void give_group(uint32_t pair, unsigned count, bool more, bool optional = false) {
    int current = start_group(pair, count, more, optional);
    for (unsigned index = 0; index < count; index++) {
      put_record(current, index);
      bool last = index + 1 == count;
      if (last && random_() % 3 == 0) put_group_end(pair, more);
      tick();
      top_->i_event_valid = 0;
      top_->i_event = uint32_t(random_());
      if (top_->i_group_end) {
        top_->i_group_end = 0;
        return;
      }
      idle(1 + int(random_() % 4));
    }
    put_group_end(pair, more);
    tick();
    top_->i_group_end = 0;
    top_->i_group_more = random_() & 1;
    top_->i_group_pair = uint32_t(random_());
  }

  // a frame with its verdict in the header clock and its words one every
  // gap clocks, and the records of its pair among the words
  void give_frame(uint32_t pair, unsigned outputs, int gap, unsigned records = 0, bool more = false) {
    uint32_t shot = 2 * pair + 1;
    for (size_t word = 0; word < sizeof(top_->i_header) / sizeof(top_->i_header[0]); word++) top_->i_header[word] = 0;
    put_bits(top_->i_header, field_lsb(HEADER_FIELDS, 0, "pair"), 32, pair);
    put_bits(top_->i_header, field_lsb(HEADER_FIELDS, 0, "outputs"), 16, outputs);
    top_->i_header_valid = 1;
    top_->i_header_shot = shot;
    top_->i_trailer_valid = 1;
    top_->i_trailer_shot = shot;
    top_->i_trailer = pair & 0x0FFFFFFF;
    tick();
    top_->i_header_valid = 0;
    top_->i_trailer_valid = 0;
    idle(6);
    records = std::min(records, outputs);
    int current = start_group(pair, records, more, false);
    std::vector<bool> with_record(outputs, false);
    for (unsigned index = 0; index < records; index++) with_record[index] = true;
    std::shuffle(with_record.begin(), with_record.end(), random_);
    unsigned given = 0;
    for (unsigned word = 0; word < outputs; word++) {
      top_->i_valid = 1;
      top_->i_first = word == 0;
      top_->i_last = word + 1 == outputs;
      top_->i_word = pair ^ word;
      if (with_record[word]) put_record(current, given++);
      tick();
      top_->i_valid = 0;
      top_->i_first = 0;
      top_->i_last = 0;
      top_->i_event_valid = 0;
      idle(gap - 1);
    }
    put_group_end(pair, more);
    tick();
    top_->i_group_end = 0;
  }

  void idle(int clocks) {
    for (int step = 0; step < clocks; step++) tick();
  }

  // until every group given has its outcome and no burst is open
  void drain(uint64_t limit) {
    uint64_t start = clock_;
    while (clock_ - start < limit) {
      bool open = !bursts_.empty() || group_open() || writing_ >= 0 || top_->o_mem_awvalid;
      // a group that the unit may leave out gets some clocks to start
      for (const GroupIn &group : groups_)
        open |= !group.closed && group.optional && group.first_record_clock != UINT64_MAX &&
                clock_ < group.first_record_clock + OPTIONAL_WAIT_CYCLES;
      if (!open) break;
      tick();
    }
    idle(10);
    for (GroupIn &group : groups_) {
      check(group.closed || (group.optional && !group.written), "group of pair %u still open after %llu clocks",
            group.pair, (unsigned long long)limit);
      group.closed = true;
    }
    if (restart_pending_ && top_->i_enable) restart_now();
    check(unsigned(top_->o_event_producer) == ring_.producer(), "event producer %u after the drain, expected %u",
          unsigned(top_->o_event_producer), ring_.producer());
  }

  // ENABLE low for a few clocks, C written to 0, then ENABLE high again
  void restart_ring() {
    top_->i_enable = 0;
    restart_pending_ = true;
    idle(3);
    top_->i_event_consumer = 0;
    top_->i_enable = 1;
    if (!group_open()) restart_now();
    tick();
  }

  void finish() { top_->final(); }

 private:
  int start_group(uint32_t pair, unsigned count, bool more, bool optional) {
    GroupIn group;
    group.pair = pair;
    group.more = more;
    group.optional = optional;
    for (unsigned index = 0; index < count; index++) group.events.push_back(uint32_t(random_()));
    group.closed = count == 0;
    groups_.push_back(group);
    return int(groups_.size()) - 1;
  }

  void put_record(int current, unsigned index) {
    top_->i_event_valid = 1;
    top_->i_event = groups_[current].events[index];
    if (index == 0) groups_[current].first_record_clock = clock_;
  }

  bool group_open() const {
    for (const GroupIn &group : groups_)
      if (!group.closed && (!group.optional || group.written)) return true;
    return false;
  }

  void put_group_end(uint32_t pair, bool more) {
    top_->i_group_end = 1;
    top_->i_group_more = more;
    top_->i_group_pair = pair;
  }

  void restart_now() {
    ring_.restart();
    ring_.set_consumer(0);
    restart_pending_ = false;
  }

  void tick() {
    drive();
    top_->i_clk = 0;
    top_->eval();
    if (top_->i_rst_n) observe();
    else check(!top_->o_mem_awvalid && !top_->o_mem_wvalid && !top_->o_mem_bready, "transfer in reset");
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    count_clock(clock_, WATCHDOG_CYCLES);
  }

  void drive() {
    bool stall = clock_ >= w_stall_from && clock_ < w_stall_until;
    top_->i_mem_awready = int(random_() % 100) < aw_ready_percent && order_.address_allowed();
    top_->i_mem_wready = !stall && int(random_() % 100) < w_ready_percent;
    top_->i_mem_bvalid = 0;
    top_->i_mem_bresp = 0;
    top_->i_mem_bid = 0;
    if (!bursts_.empty() && bursts_.front().received == bursts_.front().beats && bursts_.front().due <= clock_) {
      top_->i_mem_bvalid = 1;
      top_->i_mem_bresp = bursts_.front().resp;
    }

    // frame host releases every slot at once
    top_->i_consumer = frame_consumer_;

    // event host
    if (!host_holds && !restart_pending_ && top_->i_rst_n) {
      if (host_due_ == 0 && ring_.fill() > 0)
        host_due_ = clock_ + host_delay_min + random_() % unsigned(host_delay_max - host_delay_min + 1);
      if (host_due_ && clock_ >= host_due_) {
        ring_.set_consumer(ring_.producer());
        top_->i_event_consumer = ring_.consumer();
        host_due_ = 0;
        consumer_clock_ = clock_;
      }
    }
  }

  void observe() {
    uint32_t events = top_->o_events;
    for (int bit = 0; bit < EVENTS; bit++) events_[bit] += events >> bit & 1;
    if (events >> EV_FRAME & 1) frame_consumer_ = (frame_consumer_ + 1) % (2 * RING_SLOTS);

    check_room();

    // producer as published in an earlier clock
    if (producer_check_ && clock_ > producer_clock_)
      check(unsigned(top_->o_event_producer) == ring_.producer(), "event producer %u, expected %u",
            unsigned(top_->o_event_producer), ring_.producer()),
          producer_check_ = false;

    if (events >> EV_EVENT_GROUP & 1) close_group(true);
    if (events >> EV_EVENT_ERROR & 1) close_group(false);

    bool addressed_open = false;
    for (const BurstOut &burst : bursts_) addressed_open |= burst.received < burst.beats;
    for (const std::string &fault : order_.check(write_channels(*top_), addressed_open))
      check(false, "%s", fault.c_str());
    handshake_aw();
    handshake_w();
    handshake_b();

    unsigned outstanding = unsigned(bursts_.size()) + (top_->o_mem_awvalid && !top_->i_mem_awready);
    peak_outstanding_ = std::max(peak_outstanding_, outstanding);
    check(outstanding <= OUTSTANDING_MAX, "%u bursts outstanding", outstanding);
  }

  // 0 while a group is held, min(64, room) once nothing has moved for a few clocks
  void check_room() {
    unsigned room = top_->o_event_room;
    check(room <= mth_events::LIMIT_MAX, "event room %u", room);
    bool held = false;
    for (const GroupIn &group : groups_) {
      if (group.events.empty() || (group.optional && !group.written)) continue;
      uint64_t end = group.closed ? group.last_response_clock : UINT64_MAX;
      if (group.first_record_clock != UINT64_MAX && clock_ > group.first_record_clock + 1 && clock_ < end)
        held = true;
    }
    if (held) check(room == 0, "event room %u while a group is held", room);
    bool quiet = !held && !restart_pending_ && clock_ > reset_clock_ + 8 && clock_ > consumer_clock_ + 3 && clock_ > last_close_clock_ + 3 &&
                 !top_->i_event_valid;
    for (const GroupIn &group : groups_)
      quiet &= group.closed && (group.events.empty() || clock_ > group.last_response_clock + 3);
    if (quiet) {
      check(room == ring_.room_port(), "event room %u, expected %u (producer %u consumer %u)", room,
            ring_.room_port(), ring_.producer(), ring_.consumer());
      room_checks_++;
    }
  }

  // an optional group that the unit left out is passed over when the burst
  // does not fit it
  int next_group_to_write(uint64_t address, unsigned beats) {
    for (size_t index = 0; index < groups_.size(); index++) {
      GroupIn &group = groups_[index];
      if (group.closed || group.written || group.events.empty()) continue;
      if (group.optional) {
        mth_events::Burst want = ring_.bursts(unsigned(group.events.size())).front();
        bool later = false;
        for (size_t other = index + 1; other < groups_.size(); other++)
          later |= !groups_[other].closed && !groups_[other].events.empty();
        if (later && (want.address != address || want.beats != beats)) {
          group.closed = true;
          continue;
        }
      }
      return int(index);
    }
    return -1;
  }

  void handshake_aw() {
    if (!(top_->o_mem_awvalid && top_->i_mem_awready)) return;
    uint64_t address = top_->o_mem_awaddr;
    unsigned beats = unsigned(top_->o_mem_awlen) + 1;
    check(top_->o_mem_awid == 0 && top_->o_mem_awsize == 3 && top_->o_mem_awburst == 1 &&
              top_->o_mem_awlock == 0 && top_->o_mem_awcache == 3 && top_->o_mem_awprot == 0 &&
              top_->o_mem_awqos == 0,
          "burst attributes at %llx", (unsigned long long)address);
    BurstOut burst;
    burst.address = address;
    burst.beats = beats;
    bool event = address >= event_base_ && address < event_base_ + 8ull * event_records_;
    burst.event = event;
    if (!bursts_.empty() && bursts_.back().event != event) interleaved_++;
    if (event) {
      event_bursts_++;
      if (writing_ < 0) {
        writing_ = next_group_to_write(address, beats);
        if (writing_ >= 0) {
          GroupIn &group = groups_[writing_];
          group.written = true;
          group.first = ring_.producer();
          group.bursts = ring_.bursts(unsigned(group.events.size()));
        }
      }
      check(writing_ >= 0, "event burst at %llx without a group", (unsigned long long)address);
      if (writing_ >= 0) {
        GroupIn &group = groups_[writing_];
        check(group.bursts_issued < group.bursts.size(), "pair %u: burst %u of %zu", group.pair,
              group.bursts_issued + 1, group.bursts.size());
        if (group.bursts_issued < group.bursts.size()) {
          const mth_events::Burst &want = group.bursts[group.bursts_issued];
          check(address == want.address && beats == want.beats, "pair %u burst %u: %llx, %u beats, expected %llx, %u",
                group.pair, group.bursts_issued, (unsigned long long)address, beats,
                (unsigned long long)want.address, want.beats);
          burst.first = want.first - group.first;
        }
        burst.group = writing_;
        group.bursts_issued++;
      }
      check((address % 64) / 8 + beats <= 8, "event burst at %llx of %u beats crosses a block",
            (unsigned long long)address, beats);
    } else {
      frame_bursts_++;
      check(beats == FRAME_BEATS && (address & 0xFF) == 0 && address >= RING_BASE &&
                address < RING_BASE + RING_SLOTS * SLOT_PAGES * 4096ull,
            "frame burst at %llx of %u beats", (unsigned long long)address, beats);
    }
    if (error_percent && int(random_() % 100) < error_percent) burst.resp = RESP_SLVERR;
    for (uint64_t index : error_bursts) burst.resp = index == event_bursts_ && event ? RESP_SLVERR : burst.resp;
    bursts_.push_back(burst);

    // beats that came ahead of this address are its first ones
    order_.address_taken();
    while (!order_.early.empty() && bursts_.back().received < bursts_.back().beats) {
      take_beat(bursts_.back(), order_.early.front().data, order_.early.front().last);
      order_.early.pop_front();
    }
    check(order_.early.empty(), "%zu beats left over past the burst at %llx", order_.early.size(),
          (unsigned long long)address);
    order_.early.clear();
  }

  void handshake_w() {
    if (!(top_->o_mem_wvalid && top_->i_mem_wready)) return;
    check(top_->o_mem_wstrb == 0xFF, "strobes %x", top_->o_mem_wstrb);
    BurstOut *target = nullptr;
    for (BurstOut &burst : bursts_) {
      if (burst.received < burst.beats) {
        target = &burst;
        break;
      }
    }
    if (target) {
      take_beat(*target, top_->o_mem_wdata, top_->o_mem_wlast);
    } else {
      order_.take_early(top_->o_mem_wdata, top_->o_mem_wlast);
    }
  }

  void take_beat(BurstOut &burst, uint64_t data, bool last) {
    BurstOut *target = &burst;
    check(last == (target->received + 1 == target->beats), "wlast %d on beat %u of %u at %llx", last,
          target->received + 1, target->beats, (unsigned long long)target->address);
    memory_[target->address + 8ull * target->received] = data;
    if (target->event && target->group >= 0) {
      const GroupIn &group = groups_[target->group];
      size_t index = target->first + target->received;
      if (index < group.events.size())
        check(data == record_beat(group, index), "pair %u record %zu: %016llx, expected %016llx", group.pair, index,
              (unsigned long long)data, (unsigned long long)record_beat(group, index));
    }
    target->received++;
    if (target->received == target->beats)
      target->due = clock_ + b_delay_min + random_() % unsigned(b_delay_max - b_delay_min + 1);
  }

  void handshake_b() {
    if (!(top_->i_mem_bvalid && top_->o_mem_bready)) return;
    BurstOut burst = bursts_.front();
    bursts_.pop_front();
    if (!burst.event || burst.group < 0) return;
    GroupIn &group = groups_[burst.group];
    group.responses++;
    group.error |= burst.resp != RESP_OKAY;
    if (group.responses == group.bursts.size()) group.last_response_clock = clock_;
  }

  void close_group(bool publish) {
    check(writing_ >= 0, "event %d without a group written", publish ? EV_EVENT_GROUP : EV_EVENT_ERROR);
    if (writing_ < 0) return;
    GroupIn &group = groups_[writing_];
    check(group.responses == group.bursts.size() && group.bursts_issued == group.bursts.size(),
          "pair %u closed after %u of %zu responses", group.pair, group.responses, group.bursts.size());
    check(publish == !group.error, "pair %u: %s with error %d", group.pair, publish ? "published" : "error event",
          group.error);
    if (publish) {
      for (size_t index = 0; index < group.events.size(); index++) {
        uint64_t address = ring_.address(unsigned(group.first + index));
        auto found = memory_.find(address);
        check(found != memory_.end() && found->second == record_beat(group, index),
              "published pair %u record %zu at %llx", group.pair, index, (unsigned long long)address);
      }
      ring_.publish(unsigned(group.events.size()));
      published_++;
    } else {
      failed_++;
    }
    group.closed = true;
    writing_ = -1;
    last_close_clock_ = clock_;
    bool restarted = restart_pending_ && !group_open();
    if (restarted) restart_now();
    producer_check_ = !restarted;
    producer_clock_ = clock_;
  }

 public:
  std::vector<uint64_t> error_bursts;
  uint64_t room_checks() const { return room_checks_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_dma> top_;
  std::mt19937_64 random_{1};
  uint64_t clock_ = 0;
  uint64_t event_base_ = 0x00AB'CDEF'0000ull;
  unsigned event_records_ = 64;
  mth_events::EventRing ring_;
  std::deque<BurstOut> bursts_;
  WriteOrder order_{1};
  std::deque<GroupIn> groups_;
  std::map<uint64_t, uint64_t> memory_;
  int writing_ = -1;
  uint64_t host_due_ = 0;
  uint64_t consumer_clock_ = 0;
  uint64_t reset_clock_ = 0;
  uint64_t last_close_clock_ = 0;
  uint32_t frame_consumer_ = 0;
  bool restart_pending_ = false;
  bool producer_check_ = false;
  uint64_t producer_clock_ = 0;
  uint64_t events_[EVENTS] = {};
  uint64_t published_ = 0, failed_ = 0;
  uint64_t event_bursts_ = 0, frame_bursts_ = 0, interleaved_ = 0;
  uint64_t room_checks_ = 0;
  unsigned peak_outstanding_ = 0;
};

// as mth_unwrap admits: at most the room seen at the start of the pair
unsigned admitted(Bench &bench, unsigned wanted) { return std::min(wanted, bench.room()); }

void report(Bench &bench, const char *name) {
  std::printf("%s: %zu groups, %llu published, %llu failed, %llu event bursts, %llu frame bursts, %llu changes of "
              "kind, peak outstanding %u, %llu room checks, events 14 %llu 15 %llu 0 %llu 10 %llu 11 %llu 12 %llu\n",
              name, bench.groups(), (unsigned long long)bench.published(), (unsigned long long)bench.failed_groups(),
              (unsigned long long)bench.event_bursts(), (unsigned long long)bench.frame_bursts(),
              (unsigned long long)bench.interleaved(), bench.peak_outstanding(),
              (unsigned long long)bench.room_checks(), (unsigned long long)bench.events(EV_EVENT_GROUP),
              (unsigned long long)bench.events(EV_EVENT_ERROR), (unsigned long long)bench.events(EV_FRAME),
              (unsigned long long)bench.events(EV_RING_FULL), (unsigned long long)bench.events(EV_OVERFLOW),
              (unsigned long long)bench.events(EV_WRITE_ERROR));
  check(bench.events(EV_EVENT_GROUP) == bench.published(), "event 14 count differs from publications");
  check(bench.events(EV_EVENT_ERROR) == bench.failed_groups(), "event 15 count differs from failed groups");
  const WriteOrder &order = bench.order();
  if (order.order() == SlaveOrder::ADDRESS_FIRST) return;

  // a run under another order must have seen it
  std::printf("%s: slave %s\n", name, order.summary().c_str());
  check(order.bursts_early() > 0, "no burst had data ahead of its address");
  if (order.order() == SlaveOrder::MIXED)
    check(order.bursts(SlaveOrder::ADDRESS_FIRST) && order.bursts(SlaveOrder::AFTER_FIRST_BEAT) &&
              order.bursts(SlaveOrder::AFTER_LAST_BEAT),
          "mixed order without every kind of burst");
}

// groups of 0 to 64 records over rings of 8 to 256 records, wrapping many times
void test_groups(Bench &bench) {
  const unsigned sizes[] = {8, 16, 64, 256};
  uint32_t pair = 0x7FFFFFF0u;
  for (unsigned records : sizes) {
    bench.configure(0x00AB'CDEF'0000ull + records * 0x10000ull, records);
    bench.reset();
    bench.aw_ready_percent = 70;
    bench.w_ready_percent = 70;
    for (int round = 0; round < 60; round++) {
      unsigned roll = unsigned(bench.random()() % 8);
      unsigned wanted = roll == 0 ? 0 : roll == 1 ? 64 : 1 + unsigned(bench.random()() % 20);
      bench.give_group(pair++, admitted(bench, wanted), bench.random()() & 1);
      bench.idle(10 + int(bench.random()() % 30));
    }
    bench.drain(20000);
  }
  report(bench, "event_groups");
  check(bench.published() > 100, "only %llu groups published", (unsigned long long)bench.published());
}

// a host that takes nothing: the ring fills, the room reaches 0 and no group is given
void test_full(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 16);
  bench.reset();
  bench.host_holds = true;
  uint32_t pair = 1;
  unsigned zero_rooms = 0;
  for (int round = 0; round < 12; round++) {
    unsigned room = bench.room();
    zero_rooms += room == 0;
    bench.give_group(pair++, admitted(bench, 5), false);
    bench.drain(5000);
  }
  check(bench.ring().room() == 0, "ring room %u after filling", bench.ring().room());
  check(zero_rooms > 0, "room never 0");
  bench.host_holds = false;
  bench.idle(100);
  bench.give_group(pair++, admitted(bench, 7), true);
  bench.drain(5000);
  report(bench, "event_full");
}

// E2: an error response on one group, and the next pair while it awaits its
// responses; that pair sees room 0, the failed group is not published, and the
// group after it takes the same indexes
void test_error(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 64);
  bench.reset();
  bench.b_delay_min = 40;
  bench.b_delay_max = 80;
  uint32_t pair = 10;
  for (int round = 0; round < 10; round++) {
    bench.error_bursts = {bench.event_bursts() + 1};
    bench.give_group(pair++, admitted(bench, 11), true);
    bench.idle(2);
    unsigned second = admitted(bench, 6);
    check(second == 0, "room %u for the pair after a group still awaiting responses", bench.room());
    bench.give_group(pair++, second, false);
    bench.drain(20000);
    bench.error_bursts.clear();
    bench.give_group(pair++, admitted(bench, 9), false);
    bench.drain(20000);
  }
  report(bench, "event_error");
  check(bench.failed_groups() >= 10, "only %llu failed groups", (unsigned long long)bench.failed_groups());
}

// frames and groups together on a slow write channel
void test_interleave(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 64);
  bench.reset();
  bench.aw_ready_percent = 40;
  bench.w_ready_percent = 50;
  bench.b_delay_min = 5;
  bench.b_delay_max = 60;
  // a slave that takes addresses after their data holds each burst for a
  // shorter time, so slower responses keep both kinds outstanding together
  if (bench.order().order() != SlaveOrder::ADDRESS_FIRST) {
    bench.b_delay_min = 60;
    bench.b_delay_max = 240;
  }
  uint32_t pair = 500;
  for (int round = 0; round < 40; round++) {
    unsigned records = admitted(bench, 1 + unsigned(bench.random()() % 40));
    bench.give_frame(pair, 100 + unsigned(bench.random()() % 200), 2, records, bench.random()() & 1);
    pair++;
  }
  bench.drain(100000);
  report(bench, "event_interleave");
  check(bench.interleaved() > 20, "only %llu changes of kind between bursts", (unsigned long long)bench.interleaved());
  check(bench.events(EV_FRAME) > 10, "only %llu frames published", (unsigned long long)bench.events(EV_FRAME));
}

// the W channel stopped during a long frame, so it is dropped in mid-frame
// while the records of its pair wait
void test_overflow(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 64);
  bench.reset();
  uint32_t pair = 900;
  for (int round = 0; round < 6; round++) {
    bench.w_stall_from = bench.clock() + 20;
    bench.w_stall_until = bench.clock() + 1500;
    bench.give_frame(pair, 700, 2, admitted(bench, 20), true);
    bench.drain(50000);
    pair++;
  }
  report(bench, "event_overflow");
  check(bench.events(EV_OVERFLOW) >= 3, "only %llu frames dropped in mid-frame",
        (unsigned long long)bench.events(EV_OVERFLOW));
}

// reset with event bursts outstanding, then a group whose first record
// comes in the first clock after reset
void test_reset(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 32);
  bench.reset();
  bench.b_delay_min = 20;
  bench.b_delay_max = 50;
  uint32_t pair = 70;
  for (int round = 0; round < 8; round++) {
    bench.give_group(pair++, admitted(bench, 17), false);
    bench.idle(10 + int(bench.random()() % 20));
    bench.reset(true);
    bench.give_group(pair++, 5, true, true);
    bench.drain(20000);
    bench.give_group(pair++, admitted(bench, 12), false);
    bench.drain(20000);
    check(bench.ring().producer() == 12, "producer %u after reset", bench.ring().producer());
  }
  report(bench, "event_reset");
}

// ENABLE rising while a group is in flight: it is published, then P returns to 0
void test_enable(Bench &bench) {
  bench.configure(0x00AB'CDEF'0000ull, 32);
  bench.reset();
  bench.b_delay_min = 30;
  bench.b_delay_max = 60;
  uint32_t pair = 300;
  for (int round = 0; round < 8; round++) {
    bench.give_group(pair++, admitted(bench, 9), false);
    bench.give_group(pair++, admitted(bench, 13), round & 1);
    bench.idle(5);
    bench.restart_ring();
    bench.drain(20000);
    check(bench.ring().producer() == 0, "producer %u after the restart", bench.ring().producer());
    bench.give_group(pair++, admitted(bench, 3), false);
    bench.drain(20000);
    check(bench.ring().producer() == 3, "producer %u after the first group of the restart",
          bench.ring().producer());
  }
  report(bench, "event_enable");
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::string test = plusarg_text(argc, argv, "test", "groups");
  const std::map<std::string, void (*)(Bench &)> tests = {
      {"groups", test_groups},       {"full", test_full},         {"error", test_error},
      {"interleave", test_interleave}, {"overflow", test_overflow}, {"reset", test_reset},
      {"enable", test_enable}};
  bench.reset();
  run_test(tests, test, bench);
  std::printf("%s: %llu clocks\n", test.c_str(), (unsigned long long)bench.clock());
  bench.finish();
  if (bench.failed()) check(false, "assertion failed in the unit");
  if (sim_errors().count) {
    std::printf("FAIL: %llu errors\n", (unsigned long long)sim_errors().count);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
