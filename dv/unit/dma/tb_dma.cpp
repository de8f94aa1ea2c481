#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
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
#include "verilated.h"

namespace {

constexpr uint64_t WATCHDOG_CYCLES = 4'000'000;
constexpr int BURST_BEATS = 32;
constexpr int BURST_BYTES = 256;
constexpr int HEADER_BEATS = 4;
constexpr int TRAILER_BYTES = 4;
constexpr uint32_t FLAG_TWO_TRAILERS = 1u << 6;
constexpr uint32_t SKIP_MAX = 4095;
constexpr uint32_t SPAN_COUNT_MAX = 1023;
constexpr int EVENTS = 14;
constexpr uint64_t VERDICT_HOLD = 8;
constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_SLVERR = 2;

// o_events bits
constexpr int EV_FRAME = 0;
constexpr int EV_RING_FULL = 10;
constexpr int EV_OVERFLOW = 11;
constexpr int EV_WRITE_ERROR = 12;

uint64_t error_count = 0;
uint64_t cycle_now = 0;

// the event ring ports exist from release 1.4; the frame cases keep them idle
template <class Top, class = void>
struct HasEventRing : std::false_type {};
template <class Top>
struct HasEventRing<Top, std::void_t<decltype(std::declval<Top &>().i_event_valid)>> : std::true_type {};

template <class Top>
void idle_event_ring(Top &top) {
  if constexpr (HasEventRing<Top>::value) {
    top.i_event_base = 0x40'0000'0000ull;
    top.i_event_records = 8;
    top.i_event_consumer = 0;
    top.i_event_valid = 0;
    top.i_event = 0;
    top.i_group_end = 0;
    top.i_group_more = 0;
    top.i_group_pair = 0;
  }
}

void check(bool condition, const char *format, ...) {
  if (condition) return;
  if (error_count++ >= 40) return;
  std::printf("ERROR @%llu: ", (unsigned long long)cycle_now);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

struct Header {
  uint32_t pair = 0;
  uint32_t flags = 0;
  uint32_t outputs = 0;
  uint32_t seconds = 0;
  uint32_t ticks = 0;
  uint32_t epoch = 0;
  uint32_t layout_epoch = 0;
  uint32_t held_delay = 0;
  uint32_t freq = 0;
  uint32_t phase_a = 0;
  uint32_t phase_b = 0;
  uint32_t phasor_re = 0;
  uint32_t phasor_im = 0;
  uint32_t span_pairs = 0;
};

// the verdicts of a span as the interface sums them for the two trailer words
struct SpanSums {
  bool degraded = false;
  bool lock_lost = false;
  uint32_t skipped_a = 0, skipped_b = 0;
  uint32_t applied_pairs = 0, degraded_pairs = 0;
  uint32_t verdicts = 0;

  void add(uint32_t verdict) {
    degraded |= (verdict >> 2) & 1;
    lock_lost |= (verdict >> 3) & 1;
    skipped_a = std::min(SKIP_MAX, skipped_a + ((verdict >> 4) & 0xFFF));
    skipped_b = std::min(SKIP_MAX, skipped_b + ((verdict >> 16) & 0xFFF));
    applied_pairs = std::min(SPAN_COUNT_MAX, applied_pairs + ((verdict >> 1) & 1));
    degraded_pairs = std::min(SPAN_COUNT_MAX, degraded_pairs + ((verdict >> 2) & 1));
    verdicts++;
  }

  // first word: ENABLED and APPLIED of the frame's own verdict, the rest over the span
  uint32_t first_word(uint32_t own) const {
    return (own & 3) | uint32_t(degraded) << 2 | uint32_t(lock_lost) << 3 | skipped_a << 4 | skipped_b << 16;
  }

  uint32_t second_word(uint32_t pairs) const {
    return (pairs & 0xFFF) | applied_pairs << 12 | degraded_pairs << 22;
  }
};

// a frame is named by the B shot of its pair, which is not in the header
struct Frame {
  Header header;
  uint32_t shot = 0;
  std::vector<uint32_t> body;
  uint32_t trailer = 0;
  // the two trailer words of a decimated frame, known once its span closes
  uint32_t span_first = 0, span_second = 0;

  bool two_trailers() const { return header.flags & FLAG_TWO_TRAILERS; }
  int trailer_words() const { return two_trailers() ? 2 : 1; }

  // beats as the interface page lays them out, padded to whole bursts
  std::vector<uint64_t> beats() const {
    std::vector<uint64_t> out;
    out.push_back(uint64_t(header.pair) | uint64_t(header.outputs) << 32 | uint64_t(header.flags) << 48);
    out.push_back(uint64_t(header.ticks) | uint64_t(header.seconds) << 32);
    out.push_back(uint64_t(header.freq) | uint64_t(header.held_delay) << 32 | uint64_t(header.epoch) << 48 |
                  uint64_t(header.layout_epoch) << 56);
    out.push_back(uint64_t(header.phase_a) | uint64_t(header.phase_b) << 16 | uint64_t(header.phasor_re) << 32 |
                  uint64_t(header.phasor_im) << 48);
    std::vector<uint32_t> words = body;
    if (two_trailers()) {
      words.push_back(span_first);
      words.push_back(span_second);
    } else {
      words.push_back(trailer);
    }
    for (size_t word = 0; word < words.size(); word += 2) {
      uint64_t high = word + 1 < words.size() ? words[word + 1] : 0;
      out.push_back(uint64_t(words[word]) | high << 32);
    }
    while (out.size() % BURST_BEATS) out.push_back(0);
    return out;
  }

  int bursts() const {
    return int((32 + 4 * body.size() + TRAILER_BYTES * trailer_words() + BURST_BYTES - 1) / BURST_BYTES);
  }
};

struct Burst {
  uint64_t addr = 0;
  int beats = 0;
  uint32_t resp = RESP_OKAY;
  uint64_t due = 0;
};

struct Settings {
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_delay_min = 1;
  int b_delay_max = 4;
  uint64_t w_stall_from = 0;
  uint64_t w_stall_until = 0;
  uint64_t aw_stall_from = 0;
  uint64_t aw_stall_until = 0;
  uint64_t window_from = 0;
  uint64_t window_until = 0;
  std::vector<uint64_t> error_bursts;
  int host_delay_min = 10;
  int host_delay_max = 50;
  int error_percent = 0;
  // clocks after the header of a frame without outputs that its verdict can
  // come, 0 for a verdict no later than the header
  int verdict_late_min = 1;
  int verdict_late_max = 0;
  // 0 with the header, 1 with a body word, 2 late, 3 some clocks before the
  // header, -1 any of the first three
  int verdict_mode = -1;
};

enum class Fate { OPEN, PUBLISHED, RING_FULL, OVERFLOW, WRITE_ERROR, RESET };

struct Record {
  Frame frame;
  bool accepted = false;
  Fate fate = Fate::OPEN;
  uint32_t slot = 0;
  int bursts_issued = 0;
  int responses = 0;
  bool error_seen = false;
  bool overflow = false;
  bool last_sent = false;
  size_t words_sent = 0;
  uint64_t beats_sent = 0;
  bool closed = false;
  uint32_t span_verdicts = 0;
};

class Bench {
 public:
  Bench(int argc, char **argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    top_.reset(new Vmth_dma(context_.get()));
    const char *seed = context_->commandArgsPlusMatch("seed=");
    uint64_t seed_value = seed[0] ? std::strtoul(seed + 6, nullptr, 10) : 1;
    random_.seed(seed_value);
    order_ = WriteOrder(seed_value);
    std::string order_text = context_->commandArgsPlusMatch("order=");
    if (!order_text.empty()) order_text = order_text.substr(7);
    SlaveOrder order = SlaveOrder::ADDRESS_FIRST;
    check(parse_order(order_text, order), "unknown slave order '%s'", order_text.c_str());
    order_.set_order(order);
  }

  Settings settings;
  uint64_t ring_base = 0x12'3456'7000ull;
  uint32_t slots = 4;
  uint32_t pages = 4;

  std::mt19937_64 &random() { return random_; }

  void reset() {
    top_->i_rst_n = 0;
    top_->i_enable = 0;
    idle_event_ring(*top_);
    top_->i_header_valid = 0;
    top_->i_header_shot = 0;
    top_->i_valid = 0;
    top_->i_first = 0;
    top_->i_last = 0;
    top_->i_word = 0;
    top_->i_mem_awready = 0;
    top_->i_mem_wready = 0;
    top_->i_mem_bvalid = 0;
    top_->i_mem_bid = 0;
    top_->i_mem_bresp = 0;
    trailer_shot_ = 0;
    trailer_word_ = 0;
    top_->i_trailer_valid = 0;
    sums_ = SpanSums();
    close_waiting_ = -1;
    held_pair_ = 0;
    verdict_pending_ = false;
    verdict_hold_until_ = 0;
    bursts_.clear();
    order_.reset();
    b_taken_ = false;
    abandon_frames();
    for (int cycle = 0; cycle < 8; cycle++) step();
    top_->i_rst_n = 1;
    top_->i_ring_base = ring_base;
    top_->i_ring_slots = slots;
    top_->i_slot_pages = pages;
    consumer_ = 0;
    top_->i_consumer = 0;
    step();
    top_->i_enable = 1;
    for (int cycle = 0; cycle < 4; cycle++) step();
  }

  // header, then the body words at random spacing, or a reset after some words
  void send_frame(const Frame &frame, int word_gap_max, long reset_at = -1, int word_gap_min = 0) {
    while (verdict_pending_) step();

    // verdict with the header, with a body word, or late. A frame with outputs
    // must have its verdict by its last word, because the B window ends before
    // the last output leaves mth_unwrap, so late means with the last word there.
    size_t outputs = frame.body.size();
    int modes = settings.verdict_late_max > 0 ? 3 : 2;
    int mode = settings.verdict_mode >= 0 ? settings.verdict_mode : int(random_() % unsigned(modes));
    if (mode == 1 && outputs == 0) mode = 0;
    long verdict_word = -1;
    if (mode == 1) verdict_word = long(random_() % outputs);
    if (mode == 2 && outputs > 0) verdict_word = long(outputs) - 1;
    if (mode == 0 || mode == 3) {
      while (cycle_now < verdict_hold_until_) step();
      post_verdict(frame, cycle_now);
    }
    if (mode == 3) {
      // the verdict some clocks ahead of its header, as in S
      while (verdict_pending_) step();
      idle(1 + int(random_() % 20));
    }
    verdict_modes_[mode]++;

    records_.push_back({});
    Record &record = records_.back();
    record.frame = frame;
    size_t index = records_.size() - 1;
    put_header(frame.header);
    top_->i_header_valid = 1;
    top_->i_header_shot = frame.shot;
    header_index_ = int(index);
    bool stale = !verdict_pending_ && held_pair_ == frame.header.pair && trailer_shot_ != frame.shot;
    stale_headers_ += stale && outputs == 0;
    step();
    header_index_ = -1;
    top_->i_header_valid = 0;
    top_->i_header_shot = uint32_t(junk_());
    if (outputs == 0) end_of_frame(frame, mode == 2);
    int latency = 5 + int(random_() % 8);
    for (int idle = 0; idle < latency; idle++) step();
    for (size_t word = 0; word < frame.body.size(); word++) {
      if (long(word) == reset_at) {
        resets_++;
        reset();
        return;
      }
      top_->i_valid = 1;
      top_->i_first = word == 0;
      top_->i_last = word + 1 == frame.body.size();
      top_->i_word = frame.body[word];
      records_[index].words_sent = word + 1;
      if (long(word) == verdict_word) post_verdict(frame, cycle_now);
      step();
      records_[index].last_sent = word + 1 == frame.body.size();
      if (records_[index].last_sent) end_of_frame(frame, false);
      top_->i_valid = 0;
      top_->i_first = 0;
      top_->i_last = 0;
      int gap = word_gap_min + int(random_() % unsigned(word_gap_max - word_gap_min + 1));
      for (int idle = 0; idle < gap; idle++) step();
    }
    records_[index].last_sent = true;
  }

  void idle(int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) step();
  }

  // once burst raise_index of the next frame is raised, AWREADY stays low for
  // length clocks and W stops ahead clocks later, for length clocks; the
  // channel released last is released release_gap clocks after the other
  void hold_at_raise(int raise_index, uint64_t ahead, uint64_t length, long release_gap) {
    hold_raise_ = raise_index;
    hold_ahead_ = ahead;
    hold_length_ = length;
    hold_release_gap_ = release_gap;
    hold_record_ = records_.size();
    hold_armed_ = true;
  }

  uint64_t holds() const { return holds_; }
  uint64_t overflow_raised() const { return overflow_raised_; }
  uint64_t overflow_beats_ahead() const { return overflow_beats_ahead_; }
  uint64_t overflow_burst_ahead() const { return overflow_burst_ahead_; }
  SlaveOrder order() const { return order_.order(); }

  // verdicts of pairs without a frame of their own, gap clocks apart, with shot
  // numbers that no header carries
  void send_verdicts(const std::vector<uint32_t> &words, uint64_t gap) {
    for (uint32_t word : words) {
      while (verdict_pending_ || cycle_now < verdict_hold_until_) step();
      verdict_pending_ = true;
      verdict_due_ = cycle_now;
      verdict_shot_ = next_extra_shot_;
      next_extra_shot_ += 2;
      verdict_pair_ = 0xFFFFFFFFu;
      verdict_word_ = word;
      step();
      verdict_hold_until_ = cycle_now + gap - 1;
    }
  }

  // until no frame is in flight, so that the next header is in the first clock it can start
  void wait_idle(uint64_t limit) {
    uint64_t start = cycle_now;
    while (!top_->o_idle && cycle_now - start < limit) step();
    check(top_->o_idle, "unit not idle after %llu cycles", (unsigned long long)limit);
  }

  // run until every frame has its outcome and the host has caught up
  // ENABLE cleared and raised again, with the host holding no frame and C
  // written to 0 as the unit page asks
  void restart_ring() {
    top_->i_enable = 0;
    step();
    step();
    host_queue_.clear();
    host_slots_.clear();
    consumer_ = 0;
    top_->i_consumer = 0;
    top_->i_enable = 1;
    restarting_ = true;
    step();
  }

  // once no frame is in flight the ring has restarted at slot 0. The frame
  // that closed in the meantime is left in the old ring, never released.
  void restart_done() {
    check(uint32_t(top_->o_producer) == 0, "producer %u after the ring restart", uint32_t(top_->o_producer));
    restarting_ = false;
    published_producer_ = 0;
    host_queue_.clear();
    host_slots_.clear();
    consumer_ = 0;
    top_->i_consumer = 0;
  }

  void drain(uint64_t limit) {
    uint64_t start = cycle_now;
    while (cycle_now - start < limit) {
      bool open = false;
      for (const Record &record : records_) open |= record.fate == Fate::OPEN;
      if (!open && top_->o_idle && host_queue_.empty()) break;
      step();
    }
    idle(20);
  }

  Frame make_frame(uint32_t outputs) {
    Frame frame;
    Header &header = frame.header;
    header.pair = next_pair_++;
    frame.shot = next_shot_ + 1;
    next_shot_ += 2;
    do {
      frame.trailer = uint32_t(random_()) & 0x0FFFFFFFu;
    } while (frame.trailer == last_trailer_ || frame.trailer == 0);
    last_trailer_ = frame.trailer;
    header.flags = uint32_t(random_() & 0x1F);
    header.outputs = outputs;
    header.seconds = uint32_t(random_());
    header.ticks = uint32_t(random_());
    header.epoch = uint32_t(random_() & 0xFF);
    header.layout_epoch = uint32_t(random_() & 0xFF);
    header.held_delay = uint32_t(random_() & 0xFFFF);
    header.freq = uint32_t(random_());
    header.phase_a = uint32_t(random_() & 0xFFFF);
    header.phase_b = uint32_t(random_() & 0xFFFF);
    header.phasor_re = uint32_t(random_() & 0xFFFF);
    header.phasor_im = uint32_t(random_() & 0xFFFF);
    // only the second trailer word of a decimated frame carries it
    header.span_pairs = uint32_t(random_() & 0xFFF);
    for (uint32_t word = 0; word < outputs; word++) frame.body.push_back(uint32_t(random_()) | 1u);
    return frame;
  }

  void report(const char *name) {
    int published = 0;
    int ring_full = 0;
    int overflow = 0;
    int write_error = 0;
    int open = 0;
    for (const Record &record : records_) {
      published += record.fate == Fate::PUBLISHED;
      ring_full += record.fate == Fate::RING_FULL;
      overflow += record.fate == Fate::OVERFLOW;
      write_error += record.fate == Fate::WRITE_ERROR;
      open += record.fate == Fate::OPEN;
    }
    check(open == 0, "%d frames without an outcome", open);
    check(events_[EV_FRAME] == uint64_t(published) && events_[EV_RING_FULL] == uint64_t(ring_full) &&
              events_[EV_OVERFLOW] == uint64_t(overflow) && events_[EV_WRITE_ERROR] == uint64_t(write_error),
          "event counts differ from frame outcomes");
    check(released_ + abandoned_ == uint64_t(published), "host released %llu of %d published frames",
          (unsigned long long)released_, published);
    std::printf("%s: %zu frames, %d published, %d ring full, %d overflow, %d write error, %d resets, "
                "%llu bursts, %llu beats checked, %llu in whole bursts, peak outstanding %d, verdicts with the "
                "header %llu, with a body word %llu, with the last word or late %llu, before the header %llu\n",
                name, records_.size(), published, ring_full, overflow, write_error, resets_,
                (unsigned long long)aw_total_, (unsigned long long)beats_checked_,
                (unsigned long long)bursts_beats_checked_, peak_outstanding_,
                (unsigned long long)verdict_modes_[0], (unsigned long long)verdict_modes_[1],
                (unsigned long long)verdict_modes_[2], (unsigned long long)verdict_modes_[3]);
    if (order_.order() == SlaveOrder::ADDRESS_FIRST) return;

    // a run under another order must have seen it
    std::printf("%s: slave %s\n", name, order_.summary().c_str());
    check(order_.bursts_early() > 0, "no burst had data ahead of its address");
    if (order_.order() == SlaveOrder::MIXED)
      check(order_.bursts(SlaveOrder::ADDRESS_FIRST) && order_.bursts(SlaveOrder::AFTER_FIRST_BEAT) &&
                order_.bursts(SlaveOrder::AFTER_LAST_BEAT),
            "mixed order without every kind of burst");
  }

  // a reset drops the frame in flight and the host starts over at C = 0
  void abandon_frames() {
    for (Record &record : records_) {
      if (record.fate == Fate::OPEN) record.fate = Fate::RESET;
    }
    if (current_ >= 0 && records_[current_].fate == Fate::OVERFLOW) closed_overflow_ = true;
    abandoned_ += host_queue_.size();
    host_queue_.clear();
    host_slots_.clear();
    current_ = -1;
    pending_start_ = -1;
    published_producer_ = 0;
    after_reset_ = false;
  }

  int count(Fate fate) const {
    int total = 0;
    for (const Record &record : records_) total += record.fate == fate;
    return total;
  }

  // pair numbers restart at an origin, shot numbers run on
  void restart_pairs(uint32_t pair) { next_pair_ = pair; }

  // shot numbers restart with the design, as after a reset of the whole block
  void restart_shots(uint32_t shot) { next_shot_ = shot; }

  uint64_t stale_headers() const { return stale_headers_; }
  uint64_t verdicts() const { return verdicts_; }
  uint64_t spans_closed() const { return spans_closed_; }
  uint64_t spans_skip_saturated() const { return spans_skip_saturated_; }
  uint64_t spans_count_saturated() const { return spans_count_saturated_; }
  uint64_t spans_several() const { return spans_several_; }
  uint64_t cycles() const { return cycle_now; }
  uint64_t window_w_beats() const { return window_w_beats_; }
  uint64_t window_body_beats() const { return window_body_beats_; }
  const Record &record(size_t index) const { return records_[index]; }
  size_t record_count() const { return records_.size(); }
  int peak_outstanding() const { return peak_outstanding_; }
  bool failed() const { return context_->gotError(); }
  void finish() { top_->final(); }

 private:
  // the verdict of a pair is held on i_trailer_shot and i_trailer until the next one
  void post_verdict(const Frame &frame, uint64_t due) {
    verdict_pending_ = true;
    verdict_due_ = std::max(due, verdict_hold_until_);
    verdict_shot_ = frame.shot;
    verdict_pair_ = frame.header.pair;
    verdict_word_ = frame.trailer;
  }

  // a late verdict comes verdict_late_min to verdict_late_max clocks after the header
  void end_of_frame(const Frame &frame, bool late) {
    int spread = settings.verdict_late_max - settings.verdict_late_min + 1;
    if (late)
      post_verdict(frame, cycle_now + uint64_t(settings.verdict_late_min - 1) + random_() % unsigned(spread));
    verdict_hold_until_ = std::max(verdict_hold_until_, cycle_now + VERDICT_HOLD);
  }

  // a new verdict is presented for one clock with i_trailer_valid and adds to the
  // sums of the span; it closes the span of a header that waits for it
  void drive_verdict() {
    top_->i_trailer_valid = 0;
    if (verdict_pending_ && cycle_now >= verdict_due_) {
      trailer_shot_ = verdict_shot_;
      trailer_word_ = verdict_word_;
      held_pair_ = verdict_pair_;
      verdict_pending_ = false;
      verdict_hold_until_ = cycle_now + VERDICT_HOLD;
      top_->i_trailer_valid = 1;
      sums_.add(trailer_word_);
      verdicts_++;
      if (close_waiting_ >= 0 && records_[close_waiting_].frame.shot == trailer_shot_) {
        close_span(size_t(close_waiting_));
        close_waiting_ = -1;
      }
    }
    top_->i_trailer_shot = trailer_shot_;
    top_->i_trailer = trailer_word_;
  }

  // a header closes its span once the verdict of its own B is in the sums,
  // whether its frame is taken or dropped
  void header_close(size_t index) {
    check(close_waiting_ < 0, "bench: header of shot %u while the span of shot %u waits for its verdict",
          records_[index].frame.shot, close_waiting_ >= 0 ? records_[close_waiting_].frame.shot : 0);
    if (trailer_shot_ == records_[index].frame.shot) {
      close_span(index);
    } else {
      close_waiting_ = int(index);
    }
  }

  void close_span(size_t index) {
    Record &record = records_[index];
    record.closed = true;
    record.span_verdicts = sums_.verdicts;
    record.frame.span_first = sums_.first_word(record.frame.trailer);
    record.frame.span_second = sums_.second_word(record.frame.header.span_pairs);
    if (record.frame.two_trailers()) {
      spans_closed_++;
      if (sums_.skipped_a == SKIP_MAX || sums_.skipped_b == SKIP_MAX) spans_skip_saturated_++;
      if (sums_.applied_pairs == SPAN_COUNT_MAX || sums_.degraded_pairs == SPAN_COUNT_MAX) spans_count_saturated_++;
      if (sums_.verdicts > 1) spans_several_++;
    }
    sums_ = SpanSums();
  }

  // header_t from its most significant field, span_pairs last
  void put_header(const Header &header) {
    const std::pair<int, uint32_t> fields[] = {
        {32, header.pair},      {16, header.flags},     {16, header.outputs},     {32, header.seconds},
        {32, header.ticks},     {8, header.epoch},      {8, header.layout_epoch}, {16, header.held_delay},
        {32, header.freq},      {16, header.phase_a},   {16, header.phase_b},     {16, header.phasor_re},
        {16, header.phasor_im}, {12, header.span_pairs}};
    int lsb = 0;
    for (const auto &field : fields) lsb += field.first;
    for (int word = 0; word < (lsb + 31) / 32; word++) top_->i_header[word] = 0;
    for (const auto &field : fields) {
      lsb -= field.first;
      put_bits(top_->i_header, lsb, field.first, field.second);
    }
  }

  uint32_t ring_fill() const {
    uint32_t modulo = 2 * slots;
    return (uint32_t(top_->o_producer) + modulo - consumer_) % modulo;
  }

  // a frame starts only with a free slot and the previous frame closed
  void predict_start(size_t index) {
    bool previous_open = false;
    if (current_ >= 0) {
      const Record &previous = records_[current_];
      previous_open = previous.overflow ? !closed_overflow_ : previous.responses < previous.frame.bursts();
    }
    bool full = ring_fill() >= slots;
    Record &record = records_[index];
    record.accepted = !previous_open && !full;
    if (record.accepted) {
      record.slot = uint32_t(top_->o_producer) % slots;
      current_ = int(index);
      closed_overflow_ = false;
    }
    pending_start_ = int(index);
    pending_cycle_ = cycle_now;
  }

  void step() {
    drive_verdict();
    if (top_->i_header_valid && header_index_ >= 0) header_close(size_t(header_index_));
    drive_slave();
    drive_host();
    top_->i_clk = 0;
    top_->eval();
    observe();
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_now++;
    if (cycle_now > WATCHDOG_CYCLES) {
      std::printf("ERROR: watchdog after %llu cycles\n", (unsigned long long)cycle_now);
      std::exit(2);
    }
  }

  void drive_slave() {
    if (!top_->i_rst_n) return;
    if (b_taken_) {
      top_->i_mem_bvalid = 0;
      b_taken_ = false;
    }
    arm_hold();
    bool stall = cycle_now >= settings.w_stall_from && cycle_now < settings.w_stall_until;
    bool aw_stall = cycle_now >= settings.aw_stall_from && cycle_now < settings.aw_stall_until;
    top_->i_mem_awready =
        int(random_() % 100) < settings.aw_ready_percent && !aw_stall && order_.address_allowed();
    top_->i_mem_wready = !stall && int(random_() % 100) < settings.w_ready_percent;
    if (!top_->i_mem_bvalid && !bursts_.empty()) {
      const Burst &burst = bursts_.front();
      if (burst.beats == BURST_BEATS && burst.due <= cycle_now) {
        top_->i_mem_bvalid = 1;
        top_->i_mem_bresp = burst.resp;
        top_->i_mem_bid = 0;
      }
    }
  }

  void arm_hold() {
    if (!hold_armed_ || hold_record_ >= records_.size() || current_ != int(hold_record_)) return;
    const Record &record = records_[hold_record_];
    if (!top_->o_mem_awvalid || record.bursts_issued != hold_raise_) return;
    uint64_t aw_end = cycle_now + hold_length_ + uint64_t(std::max(0l, hold_release_gap_));
    uint64_t w_end = cycle_now + hold_length_ + uint64_t(std::max(0l, -hold_release_gap_));
    settings.aw_stall_from = cycle_now;
    settings.aw_stall_until = aw_end;
    settings.w_stall_from = cycle_now + hold_ahead_;
    settings.w_stall_until = std::max(w_end, settings.w_stall_from);
    hold_armed_ = false;
    holds_++;
  }

  void drive_host() {
    if (host_queue_.empty() || host_queue_.front().second > cycle_now) return;
    auto [index, due] = host_queue_.front();
    host_queue_.pop_front();
    check_slot(records_[index], "release");
    consumer_ = (consumer_ + 1) % (2 * slots);
    top_->i_consumer = consumer_;
    released_++;
    host_slots_.erase(records_[index].slot);
  }

  void observe() {
    bool in_reset = !top_->i_rst_n;
    if (in_reset || !after_reset_) {
      after_reset_ = !in_reset;
      if (cycle_now > 0) check(!top_->o_mem_awvalid && !top_->o_mem_wvalid && !top_->o_mem_bready,
            "transfer possible in reset or in its last clock");
      return;
    }

    // events of the previous clock
    uint32_t events = top_->o_events;
    if (events >> EV_RING_FULL & 1) handle_refusal();
    if (events >> EV_FRAME & 1) handle_close(Fate::PUBLISHED);
    if (events >> EV_WRITE_ERROR & 1) handle_close(Fate::WRITE_ERROR);
    if (events >> EV_OVERFLOW & 1) handle_overflow();
    check((events & ~(1u << EV_FRAME | 1u << EV_RING_FULL | 1u << EV_OVERFLOW | 1u << EV_WRITE_ERROR)) == 0,
          "event bits %x outside the unit", events);
    for (int bit = 0; bit < EVENTS; bit++) events_[bit] += events >> bit & 1;
    if (pending_start_ >= 0 && cycle_now > pending_cycle_) {
      // no refusal came, so the frame must have been predicted to start
      check(records_[pending_start_].accepted, "frame of shot %u started against the prediction",
            records_[pending_start_].frame.shot);
      pending_start_ = -1;
    }
    if (header_index_ >= 0) predict_start(size_t(header_index_));

    // body beats complete on the upper word or on the last one
    bool body_beat = top_->i_valid && (odd_word_ || top_->i_last);
    if (top_->i_header_valid) odd_word_ = false;
    if (top_->i_valid) odd_word_ = !odd_word_ && !top_->i_last;
    if (cycle_now >= settings.window_from && cycle_now < settings.window_until) {
      window_body_beats_ += body_beat;
      window_w_beats_ += top_->o_mem_wvalid && top_->i_mem_wready;
    }

    bool addressed_open = false;
    for (const Burst &burst : bursts_) addressed_open |= burst.beats < BURST_BEATS;
    for (const std::string &fault : order_.check(write_channels(*top_), addressed_open))
      check(false, "%s", fault.c_str());
    handshake_aw();
    handshake_w();
    handshake_b();
    update_overflow_close();

    // a burst whose address was taken in this clock is in the list already
    int outstanding = int(bursts_.size());
    if (top_->o_mem_awvalid && !top_->i_mem_awready) outstanding++;
    if (outstanding > peak_outstanding_) peak_outstanding_ = outstanding;
    check(outstanding <= 8, "%d bursts outstanding", outstanding);
  }

  void handle_refusal() {
    check(pending_start_ >= 0, "ring-full event without a frame start");
    if (pending_start_ < 0) return;
    Record &record = records_[pending_start_];
    check(!record.accepted, "frame of shot %u refused against the prediction", record.frame.shot);
    record.fate = Fate::RING_FULL;
    pending_start_ = -1;
  }

  void handle_close(Fate fate) {
    check(current_ >= 0 && records_[current_].fate == Fate::OPEN, "close event without an open frame");
    if (current_ < 0) return;
    Record &record = records_[current_];
    if (record.fate != Fate::OPEN) return;
    record.fate = fate;
    check(record.responses == record.frame.bursts() && record.bursts_issued == record.frame.bursts(),
          "frame of shot %u closed after %d of %d responses", record.frame.shot, record.responses,
          record.frame.bursts());
    if (fate == Fate::PUBLISHED) {
      check(!record.error_seen, "frame of shot %u published after an error response", record.frame.shot);
      check(uint32_t(top_->o_producer) == (published_producer_ + 1) % (2 * slots), "producer %u after %u",
            uint32_t(top_->o_producer), published_producer_);
      published_producer_ = uint32_t(top_->o_producer);
      check(current_ > last_published_ || !any_published_, "frame of shot %u out of order", record.frame.shot);
      last_published_ = current_;
      any_published_ = true;
      check_slot(record, "publish");
      host_slots_[record.slot] = current_;
      uint64_t delay = settings.host_delay_min +
                       random_() % uint64_t(settings.host_delay_max - settings.host_delay_min + 1);
      // a frame published while the ring restarts stays in the old ring, so the
      // host never releases it and C never passes P
      if (restarting_) {
        abandoned_++;
      } else {
        host_queue_.push_back({size_t(current_), cycle_now + delay});
      }
    } else {
      check(record.error_seen, "frame of shot %u reported a write error without one", record.frame.shot);
      check(uint32_t(top_->o_producer) == published_producer_, "producer moved on an unpublished frame");
    }
  }

  void handle_overflow() {
    check(current_ >= 0 && records_[current_].fate == Fate::OPEN, "overflow without an open frame");
    if (current_ < 0) return;
    Record &record = records_[current_];
    record.overflow = true;
    record.fate = Fate::OVERFLOW;
    if (top_->o_mem_awvalid) {
      overflow_raised_++;
      if (!order_.early.empty()) overflow_beats_ahead_++;
      if (!order_.early.empty() && order_.early.back().last) overflow_burst_ahead_++;
    }
    // the fifo holds 128 beats, so at most 128 + 28 pad beats can be waiting,
    // with the trailer as one more word once the body has ended
    uint64_t words = record.words_sent + (record.last_sent ? uint64_t(record.frame.trailer_words()) : 0);
    uint64_t written_max = HEADER_BEATS + (words + 1) / 2 + 28;
    check(written_max >= 128 + record.beats_sent, "overflow with %llu beats sent of at most %llu written",
          (unsigned long long)record.beats_sent, (unsigned long long)written_max);
    check(uint32_t(top_->o_producer) == published_producer_, "producer moved on an overflow");
  }

  void update_overflow_close() {
    if (current_ < 0 || !records_[current_].overflow || closed_overflow_) return;
    Record &record = records_[current_];
    if (record.last_sent && !top_->o_mem_awvalid && record.responses == record.bursts_issued) {
      closed_overflow_ = true;
    }
  }

  uint64_t slot_address(uint32_t slot) const { return ring_base + uint64_t(slot) * pages * 4096; }

  void handshake_aw() {
    if (!(top_->o_mem_awvalid && top_->i_mem_awready)) return;
    aw_total_++;
    uint64_t addr = top_->o_mem_awaddr;
    check(top_->o_mem_awid == 0 && top_->o_mem_awlen == 31 && top_->o_mem_awsize == 3 &&
              top_->o_mem_awburst == 1 && top_->o_mem_awlock == 0 && top_->o_mem_awcache == 3 &&
              top_->o_mem_awprot == 0 && top_->o_mem_awqos == 0,
          "burst attributes");
    check((addr & 0xFF) == 0 && (addr & 0xFFF) <= 0xF00, "burst address %llx", (unsigned long long)addr);
    check(current_ >= 0, "burst without a frame");
    if (current_ >= 0) {
      Record &record = records_[current_];
      uint64_t want = slot_address(record.slot) + uint64_t(record.bursts_issued) * BURST_BYTES;
      check(addr == want, "frame of shot %u burst %d at %llx, expected %llx", record.frame.shot,
            record.bursts_issued, (unsigned long long)addr, (unsigned long long)want);
      check(record.bursts_issued < record.frame.bursts(), "frame of shot %u: too many bursts", record.frame.shot);
      check(host_slots_.count(record.slot) == 0, "slot %u written before the host released it", record.slot);
      record.bursts_issued++;
    }
    Burst burst;
    burst.addr = addr;
    burst.resp = RESP_OKAY;
    for (uint64_t index : settings.error_bursts) {
      if (index == aw_total_) burst.resp = RESP_SLVERR;
    }
    if (settings.error_percent && int(random_() % 100) < settings.error_percent) burst.resp = RESP_SLVERR;
    bursts_.push_back(burst);

    // beats that came ahead of this address are its first ones
    order_.address_taken();
    while (!order_.early.empty() && bursts_.back().beats < BURST_BEATS) {
      take_beat(bursts_.back(), order_.early.front().data, order_.early.front().last);
      order_.early.pop_front();
    }
    check(order_.early.empty(), "%zu beats left over past the burst at %llx", order_.early.size(),
          (unsigned long long)addr);
    order_.early.clear();
  }

  void handshake_w() {
    if (!(top_->o_mem_wvalid && top_->i_mem_wready)) return;
    check(top_->o_mem_wstrb == 0xFF, "strobes %x", top_->o_mem_wstrb);
    if (current_ >= 0) records_[current_].beats_sent++;
    Burst *target = nullptr;
    for (Burst &burst : bursts_) {
      if (burst.beats < BURST_BEATS) {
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

  void take_beat(Burst &burst, uint64_t data, bool last) {
    Burst *target = &burst;
    check(last == (target->beats == BURST_BEATS - 1), "wlast %d on beat %d of the burst at %llx", last,
          target->beats + 1, (unsigned long long)target->addr);
    memory_[target->addr + uint64_t(target->beats) * 8] = data;
    target->beats++;
    if (target->beats == BURST_BEATS) check_burst(*target);
    if (target->beats == BURST_BEATS) {
      target->due = cycle_now + settings.b_delay_min +
                    random_() % uint64_t(settings.b_delay_max - settings.b_delay_min + 1);
    }
  }

  void handshake_b() {
    if (!top_->i_mem_bvalid) return;
    if (!top_->o_mem_bready) return;
    check(!bursts_.empty() && bursts_.front().beats == BURST_BEATS, "response slot empty");
    if (bursts_.empty()) return;
    Burst burst = bursts_.front();
    bursts_.pop_front();
    b_taken_ = true;
    if (current_ >= 0) {
      Record &record = records_[current_];
      record.responses++;
      record.error_seen |= burst.resp != RESP_OKAY;
    }
  }

  // every whole burst, of a dropped frame too, holds its own frame's header
  // and body beats; the beat of the trailer and the padding are checked when
  // the frame is published
  void check_burst(const Burst &burst) {
    if (current_ < 0) return;
    const Record &record = records_[current_];
    uint64_t base = slot_address(record.slot);
    if (burst.addr < base) return;
    std::vector<uint64_t> beats = record.frame.beats();
    size_t known = HEADER_BEATS + record.frame.body.size() / 2;
    size_t first = size_t((burst.addr - base) / 8);
    int wrong = 0;
    for (size_t beat = first; beat < first + BURST_BEATS && beat < known; beat++) {
      uint64_t value = memory_[base + beat * 8];
      if (value != beats[beat] && wrong++ < 2)
        check(false, "frame of shot %u (%s) beat %zu: %016llx, expected %016llx", record.frame.shot,
              record.fate == Fate::OVERFLOW ? "dropped" : "in flight", beat, (unsigned long long)value,
              (unsigned long long)beats[beat]);
      bursts_beats_checked_++;
    }
  }

  void check_slot(const Record &record, const char *when) {
    std::vector<uint64_t> beats = record.frame.beats();
    uint64_t base = slot_address(record.slot);
    int wrong = 0;
    for (size_t beat = 0; beat < beats.size(); beat++) {
      auto found = memory_.find(base + beat * 8);
      uint64_t value = found == memory_.end() ? ~0ull : found->second;
      if (value != beats[beat]) {
        if (wrong++ < 4) {
          check(false, "%s frame of shot %u beat %zu: %016llx, expected %016llx", when, record.frame.shot, beat,
                (unsigned long long)value, (unsigned long long)beats[beat]);
        }
      }
      beats_checked_++;
    }
    check(wrong == 0, "%s frame of shot %u: %d beats wrong", when, record.frame.shot, wrong);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmth_dma> top_;
  std::mt19937_64 random_{1};
  std::mt19937 junk_{7};
  std::deque<Burst> bursts_;
  WriteOrder order_{1};
  std::map<uint64_t, uint64_t> memory_;
  std::vector<Record> records_;
  std::deque<std::pair<size_t, uint64_t>> host_queue_;
  std::map<uint32_t, int> host_slots_;
  uint32_t consumer_ = 0;
  uint32_t published_producer_ = 0;
  bool restarting_ = false;
  int last_published_ = 0;
  bool any_published_ = false;
  int current_ = -1;
  bool closed_overflow_ = false;
  bool b_taken_ = false;
  int header_index_ = -1;
  int pending_start_ = -1;
  uint64_t pending_cycle_ = 0;
  bool after_reset_ = false;
  uint32_t next_pair_ = 100;
  uint32_t next_shot_ = 200;
  uint64_t events_[EVENTS] = {};
  uint32_t trailer_shot_ = 0;
  uint32_t trailer_word_ = 0;
  SpanSums sums_;
  int close_waiting_ = -1;
  uint64_t verdicts_ = 0;
  uint64_t spans_closed_ = 0, spans_skip_saturated_ = 0, spans_count_saturated_ = 0, spans_several_ = 0;
  uint32_t next_extra_shot_ = 0x80000001u;
  uint32_t held_pair_ = 0;
  bool verdict_pending_ = false;
  uint64_t verdict_due_ = 0;
  uint32_t verdict_shot_ = 0;
  uint32_t verdict_pair_ = 0;
  uint64_t stale_headers_ = 0;
  uint32_t verdict_word_ = 0;
  uint64_t verdict_hold_until_ = 0;
  uint32_t last_trailer_ = 0;
  uint64_t verdict_modes_[4] = {};
  uint64_t aw_total_ = 0;
  uint64_t beats_checked_ = 0;
  uint64_t released_ = 0;
  uint64_t abandoned_ = 0;
  int resets_ = 0;
  bool hold_armed_ = false;
  int hold_raise_ = 0;
  uint64_t hold_ahead_ = 0, hold_length_ = 0;
  long hold_release_gap_ = 0;
  size_t hold_record_ = 0;
  uint64_t holds_ = 0;
  uint64_t overflow_raised_ = 0, overflow_beats_ahead_ = 0, overflow_burst_ahead_ = 0;
  uint64_t bursts_beats_checked_ = 0;
  int peak_outstanding_ = 0;
  bool odd_word_ = false;
  uint64_t window_w_beats_ = 0;
  uint64_t window_body_beats_ = 0;
};

// frames of several sizes under random back-pressure
void test_sizes(Bench &bench) {
  bench.settings.aw_ready_percent = 60;
  bench.settings.w_ready_percent = 70;
  bench.settings.b_delay_max = 20;
  bench.reset();
  const uint32_t sizes[] = {1, 2, 55, 56, 57, 63, 64, 120, 121, 500, 1000, 4087, 0, 3, 2047};
  for (uint32_t size : sizes) {
    bench.send_frame(bench.make_frame(size), 1);
    bench.drain(200000);
  }
  for (int frame = 0; frame < 30; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 3000)), 2);
    bench.drain(200000);
  }

  // slow responses keep eight bursts outstanding: frames of eight or nine
  // bursts all issued before the first response returns
  bench.settings.aw_ready_percent = 100;
  bench.settings.w_ready_percent = 100;
  bench.settings.b_delay_min = 600;
  bench.settings.b_delay_max = 700;
  for (int frame = 0; frame < 6; frame++) {
    bench.send_frame(bench.make_frame(500 + uint32_t(bench.random()() % 40)), 0);
    bench.drain(200000);
  }
  bench.report("sizes");
  check(bench.count(Fate::PUBLISHED) == 51, "not every frame published");
  check(bench.peak_outstanding() == 8, "peak of %d bursts outstanding, expected 8", bench.peak_outstanding());
}

// a slow channel and a slow host fill the ring
void test_ring_full(Bench &bench) {
  bench.slots = 3;
  bench.pages = 1;
  bench.settings.aw_ready_percent = 30;
  bench.settings.w_ready_percent = 40;
  bench.settings.b_delay_min = 20;
  bench.settings.b_delay_max = 200;
  bench.settings.host_delay_min = 2000;
  bench.settings.host_delay_max = 6000;
  bench.reset();
  for (int frame = 0; frame < 120; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 1000)), 3);
    bench.idle(int(bench.random()() % 600));
  }
  bench.drain(400000);
  bench.report("ring_full");
  check(bench.count(Fate::RING_FULL) > 10, "too few ring-full drops to show the case");
  check(bench.count(Fate::PUBLISHED) > 10, "too few published frames");
}

// the write channel stops during a long frame, then frames follow
void test_overflow(Bench &bench) {
  bench.settings.b_delay_max = 10;
  bench.reset();
  bench.send_frame(bench.make_frame(300), 0);
  bench.drain(100000);
  bench.settings.w_stall_from = bench.cycles() + 100;
  bench.settings.w_stall_until = bench.cycles() + 3000;
  bench.send_frame(bench.make_frame(3000), 0);
  bench.drain(100000);
  for (int frame = 0; frame < 12; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 2000)), 0);
    bench.drain(100000);
  }
  bench.settings.w_ready_percent = 35;
  for (int frame = 0; frame < 20; frame++) {
    bench.send_frame(bench.make_frame(200 + uint32_t(bench.random()() % 2000)), 0);
    bench.drain(100000);
  }
  bench.report("overflow");
  check(bench.count(Fate::OVERFLOW) >= 1, "no overflow");
  check(bench.count(Fate::PUBLISHED) >= 13, "frames after the overflow not published");
}

// an error response leaves its frame unpublished
void test_error(Bench &bench) {
  bench.settings.aw_ready_percent = 80;
  bench.settings.w_ready_percent = 80;
  bench.settings.error_bursts = {3, 20, 21, 60};
  bench.reset();
  for (int frame = 0; frame < 30; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 600)), 1);
    bench.drain(100000);
  }
  bench.report("error");
  check(bench.count(Fate::WRITE_ERROR) >= 2, "too few write errors");
}

// resets in mid-frame with bursts outstanding, frames checked after each
void test_reset(Bench &bench) {
  bench.settings.aw_ready_percent = 70;
  bench.settings.w_ready_percent = 60;
  bench.settings.b_delay_min = 10;
  bench.settings.b_delay_max = 60;
  bench.reset();
  for (int round = 0; round < 8; round++) {
    for (int frame = 0; frame < 3; frame++) {
      bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 1500)), 1);
      bench.drain(100000);
    }
    bench.send_frame(bench.make_frame(1500), 0, 100 + long(bench.random()() % 1200));
  }
  for (int frame = 0; frame < 3; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 1500)), 1);
    bench.drain(100000);
  }
  bench.report("reset");
  check(bench.count(Fate::PUBLISHED) == 27, "frames around the resets not all published");
  check(bench.count(Fate::RESET) == 8, "frames cut by reset: %d", bench.count(Fate::RESET));

  // ENABLE raised again while a frame is in flight: a header in the meantime
  // is dropped, and the ring restarts at slot 0 once the frame has closed
  bench.settings.b_delay_min = 300;
  bench.settings.b_delay_max = 400;
  bench.send_frame(bench.make_frame(600), 0);
  bench.restart_ring();
  int refused = bench.count(Fate::RING_FULL);
  bench.send_frame(bench.make_frame(100), 0);
  check(bench.count(Fate::RING_FULL) == refused + 1, "header during the restart not dropped");
  bench.drain(100000);
  bench.restart_done();
  bench.settings.b_delay_min = 10;
  bench.settings.b_delay_max = 60;
  for (int frame = 0; frame < 3; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 1500)), 1);
    bench.drain(100000);
  }
  bench.report("restart");
  check(bench.count(Fate::PUBLISHED) == 31, "frames around the ring restart not all published");
}

// the write channel stops while a long body streams in, then runs again with
// beats still being written. The fifo has one port and writes come first, so
// once released the channel must take every clock that no beat is written in,
// less the three clocks of the read pipeline.
void test_w_stall(Bench &bench) {
  bench.settings.b_delay_max = 10;
  bench.reset();
  const struct {
    int gap;
    int stall;
  } runs[] = {{1, 400}, {0, 150}, {1, 400}, {0, 150}};
  for (const auto &run : runs) {
    uint64_t start = bench.cycles();
    bench.settings.w_stall_from = start + 200;
    bench.settings.w_stall_until = start + 200 + uint64_t(run.stall);
    bench.settings.window_from = bench.settings.w_stall_until + 4;
    bench.settings.window_until = bench.settings.window_from + 80;
    uint64_t w_before = bench.window_w_beats();
    uint64_t body_before = bench.window_body_beats();
    bench.send_frame(bench.make_frame(3000), run.gap, -1, run.gap);
    bench.drain(100000);
    uint64_t w_beats = bench.window_w_beats() - w_before;
    uint64_t body_beats = bench.window_body_beats() - body_before;
    uint64_t expected = 80 - body_beats - 3;
    std::printf("w_stall: gap %d, stall %d: %llu W beats and %llu body beats in 80 clocks after release\n",
                run.gap, run.stall, (unsigned long long)w_beats, (unsigned long long)body_beats);
    check(body_beats > 0, "no body beat written while the channel drained");
    check(w_beats >= expected, "%llu W beats after release, expected at least %llu", (unsigned long long)w_beats,
          (unsigned long long)expected);
  }
  bench.report("w_stall");
  check(bench.count(Fate::PUBLISHED) == 4, "frames with the stalled channel not all published");
}

// frames with no outputs, each header in the first clock after the previous
// frame closes, then at random spacing among short frames
void test_empty_frames(Bench &bench) {
  bench.settings.host_delay_min = 1;
  bench.settings.host_delay_max = 20;
  bench.reset();
  for (int frame = 0; frame < 40; frame++) {
    bench.wait_idle(10000);
    bench.send_frame(bench.make_frame(0), 0);
  }
  bench.drain(100000);
  check(bench.count(Fate::PUBLISHED) == 40, "header-only frames back to back: %d of 40 published",
        bench.count(Fate::PUBLISHED));

  bench.settings.aw_ready_percent = 70;
  bench.settings.w_ready_percent = 70;
  bench.settings.b_delay_max = 30;
  for (int frame = 0; frame < 200; frame++) {
    uint32_t outputs = bench.random()() % 3 ? 0 : 1 + uint32_t(bench.random()() % 200);
    bench.send_frame(bench.make_frame(outputs), 1);
    bench.idle(int(bench.random()() % 40));
  }
  bench.drain(100000);
  bench.report("empty_frames");
  int empty_published = 0;
  int empty_refused = 0;
  for (size_t index = 0; index < bench.record_count(); index++) {
    const Record &record = bench.record(index);
    if (record.frame.body.empty()) {
      empty_published += record.fate == Fate::PUBLISHED;
      empty_refused += record.fate == Fate::RING_FULL;
    }
  }
  check(empty_published > 40 && empty_refused > 10, "%d header-only frames published and %d refused",
        empty_published, empty_refused);
}

// everything at once, at random
void test_random(Bench &bench) {
  bench.slots = 5;
  bench.pages = 2;
  bench.settings.aw_ready_percent = 50;
  bench.settings.w_ready_percent = 55;
  bench.settings.b_delay_min = 1;
  bench.settings.b_delay_max = 80;
  bench.settings.host_delay_min = 100;
  bench.settings.host_delay_max = 3000;
  bench.settings.error_percent = 1;
  bench.reset();
  for (int frame = 0; frame < 200; frame++) {
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 2039)), int(bench.random()() % 3));
    bench.idle(int(bench.random()() % 400));
  }
  bench.drain(400000);
  bench.report("random");
}

// the trailer word behind the body, its verdict early, with the last word, or
// late in a frame without outputs
void test_trailer(Bench &bench) {
  bench.settings.verdict_late_max = 40;
  bench.settings.b_delay_max = 10;
  bench.reset();

  // 32 + 4 * outputs + 4 bytes on both sides of the 256 and 512-byte boundaries
  const uint32_t sizes[] = {0, 1, 2, 53, 54, 55, 56, 117, 118, 119, 120};
  for (int round = 0; round < 4; round++) {
    for (uint32_t size : sizes) {
      if (round < 3) bench.settings.verdict_mode = round;
      bench.send_frame(bench.make_frame(size), round % 3);
      bench.drain(100000);
    }
  }
  bench.settings.verdict_mode = -1;
  check(bench.count(Fate::PUBLISHED) == 44, "boundary frames: %d of 44 published", bench.count(Fate::PUBLISHED));

  // frames without outputs, each header in the first clock after the previous frame closes
  for (int frame = 0; frame < 20; frame++) {
    bench.wait_idle(10000);
    bench.send_frame(bench.make_frame(0), 0);
  }
  bench.drain(100000);
  check(bench.count(Fate::PUBLISHED) == 64, "header-only frames: %d of 64 published", bench.count(Fate::PUBLISHED));

  // back-pressure on AW and W, slow responses and a slow host
  bench.settings.aw_ready_percent = 50;
  bench.settings.w_ready_percent = 45;
  bench.settings.b_delay_max = 80;
  bench.settings.host_delay_max = 800;
  for (int frame = 0; frame < 120; frame++) {
    uint32_t outputs = bench.random()() % 2 ? sizes[bench.random()() % 11] : uint32_t(bench.random()() % 400);
    bench.send_frame(bench.make_frame(outputs), int(bench.random()() % 3));
    bench.idle(int(bench.random()() % 200));
  }
  bench.drain(400000);
  check(bench.count(Fate::PUBLISHED) > 124, "back-pressure: %d frames published in all", bench.count(Fate::PUBLISHED));

  // W stopped from before the header: 247 outputs and the trailer fill the 128
  // beats exactly, 248 and more overflow at the trailer or the padding behind it
  bench.settings.aw_ready_percent = 100;
  bench.settings.w_ready_percent = 100;
  bench.settings.b_delay_max = 10;
  bench.settings.host_delay_max = 50;
  int overflows = 0;
  for (uint32_t outputs = 245; outputs <= 250; outputs++) {
    for (int late = 0; late < 2; late++) {
      bench.settings.verdict_mode = late ? 2 : 0;
      int overflow_before = bench.count(Fate::OVERFLOW);
      int published_before = bench.count(Fate::PUBLISHED);
      bench.settings.w_stall_from = bench.cycles();
      bench.settings.w_stall_until = bench.cycles() + 2000;
      bench.send_frame(bench.make_frame(outputs), 0);
      bench.drain(100000);
      bool overflow = bench.count(Fate::OVERFLOW) == overflow_before + 1;
      bool published = bench.count(Fate::PUBLISHED) == published_before + 1;
      bool want = outputs >= 248;
      check(overflow == want && published == !want, "%u outputs, verdict with the %s, W stopped: %s, expected %s",
            outputs, late ? "last word" : "header", overflow ? "overflow" : published ? "published" : "neither",
            want ? "overflow" : "published");
      overflows += overflow;

      // the next frame is whole, with its own trailer
      bench.settings.verdict_mode = -1;
      bench.send_frame(bench.make_frame(55 + outputs % 3), 0);
      bench.drain(100000);
      check(bench.count(Fate::PUBLISHED) == published_before + (want ? 1 : 2), "frame after %u outputs not published",
            outputs);
    }
  }
  bench.settings.verdict_mode = -1;

  // frames without outputs while the verdict held is of the same pair number
  // and an older shot, first after a reset, which leaves shot 0 and word 0
  // held, then after pair numbers restart at an origin
  bench.settings.verdict_late_min = 8;
  int published_before = bench.count(Fate::PUBLISHED);
  uint64_t stale_before = bench.stale_headers();
  for (int round = 0; round < 6; round++) {
    bench.reset();
    bench.restart_shots(0);
    bench.restart_pairs(0);
    bench.settings.verdict_mode = 2;
    bench.send_frame(bench.make_frame(0), 0);
    bench.drain(100000);
    bench.settings.verdict_mode = -1;
    bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 60)), 1);
    bench.drain(100000);
  }
  for (int round = 0; round < 12; round++) {
    uint32_t pair = uint32_t(bench.random()() % 4);
    bench.restart_pairs(pair);
    bench.settings.verdict_mode = round % 3;
    bench.send_frame(bench.make_frame(round % 2 ? 0 : 1 + uint32_t(bench.random()() % 120)), 1);
    bench.drain(100000);
    bench.restart_pairs(pair);
    bench.settings.verdict_mode = 2;
    bench.send_frame(bench.make_frame(0), 0);
    bench.drain(100000);
  }
  bench.settings.verdict_mode = -1;
  uint64_t stale = bench.stale_headers() - stale_before;
  check(bench.count(Fate::PUBLISHED) == published_before + 36, "stale verdicts: %d of 36 frames published",
        bench.count(Fate::PUBLISHED) - published_before);
  check(stale >= 18, "only %llu frames without outputs behind a stale verdict of their pair number",
        (unsigned long long)stale);

  bench.report("trailer");
  std::printf("trailer: %d overflows at the end of the body, %llu frames without outputs behind a stale "
              "verdict of their pair number\n", overflows, (unsigned long long)stale);
}

// A frame dropped in mid-frame while a raised burst waits for its address.
// AWREADY is held low from the clock in which burst k of the frame is raised,
// W runs on for 0 to 130 clocks, so that none, some or all beats of that burst
// go ahead of its address under the orders that allow it, then stops until
// the FIFO has overflowed. Body words come one a clock, so W takes a beat in
// about every other clock. Either channel is released first. The bursts
// already raised complete with their own beats, and the frames behind are
// compared word for word.
void test_raised_overflow(Bench &bench) {
  bench.settings.b_delay_max = 10;
  bench.reset();
  const uint64_t aheads[] = {0, 1, 5, 16, 31, 40, 62, 64, 66, 90, 130};
  int rounds = 0;
  int published_expected = 0;
  for (uint64_t ahead : aheads) {
    for (long release_gap : {-150l, 0l, 150l}) {
      int raise_index = int(bench.random()() % 4);
      int overflow_before = bench.count(Fate::OVERFLOW);
      bench.hold_at_raise(raise_index, ahead, 1500, release_gap);
      bench.send_frame(bench.make_frame(2500 + uint32_t(bench.random()() % 1500)), 0);
      bench.drain(100000);
      check(bench.count(Fate::OVERFLOW) == overflow_before + 1,
            "burst %d raised, W %llu clocks on, release gap %ld: frame not dropped in mid-frame", raise_index,
            (unsigned long long)ahead, release_gap);
      for (int frame = 0; frame < 3; frame++) {
        bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 1200)), int(bench.random()() % 2));
        bench.drain(100000);
      }
      published_expected += 3;
      rounds++;
    }
  }

  // the same on a channel with random back-pressure
  bench.settings.aw_ready_percent = 60;
  bench.settings.w_ready_percent = 60;
  bench.settings.b_delay_max = 40;
  for (int round = 0; round < 10; round++) {
    bench.hold_at_raise(int(bench.random()() % 5), bench.random()() % 160, 2000, long(bench.random()() % 301) - 150);
    bench.send_frame(bench.make_frame(3000 + uint32_t(bench.random()() % 1000)), 0);
    bench.drain(100000);
    for (int frame = 0; frame < 2; frame++) {
      bench.send_frame(bench.make_frame(1 + uint32_t(bench.random()() % 2000)), 1 + int(bench.random()() % 2));
      bench.drain(100000);
    }
    published_expected += 2;
    rounds++;
  }
  bench.report("raised_overflow");
  std::printf("raised_overflow: %d rounds, %llu overflows with an address waiting, %llu of them with beats of "
              "its burst taken, %llu with all of them\n", rounds, (unsigned long long)bench.overflow_raised(),
              (unsigned long long)bench.overflow_beats_ahead(), (unsigned long long)bench.overflow_burst_ahead());
  check(bench.overflow_raised() >= uint64_t(rounds) - 10, "only %llu overflows with an address waiting",
        (unsigned long long)bench.overflow_raised());
  if (bench.order() != SlaveOrder::ADDRESS_FIRST)
    check(bench.overflow_burst_ahead() >= 5, "only %llu overflows with a whole burst ahead of its address",
          (unsigned long long)bench.overflow_burst_ahead());
  check(bench.holds() == uint64_t(rounds), "%llu holds placed in %d rounds", (unsigned long long)bench.holds(),
        rounds);
  check(bench.count(Fate::OVERFLOW) >= rounds - 10 + 5, "only %d frames dropped in mid-frame",
        bench.count(Fate::OVERFLOW));
  check(bench.count(Fate::PUBLISHED) == published_expected, "%d frames published, expected %d",
        bench.count(Fate::PUBLISHED), published_expected);
}

// a decimated frame: two trailer words, the span of 1 to 4,095 pairs
Frame span_frame(Bench &bench, uint32_t outputs) {
  Frame frame = bench.make_frame(outputs);
  frame.header.flags |= FLAG_TWO_TRAILERS;
  uint32_t roll = uint32_t(bench.random()() % 4);
  frame.header.span_pairs = roll == 0 ? 4095 : roll == 1 ? 1 : 1 + uint32_t(bench.random()() % 4095);
  return frame;
}

// verdict words of pairs without a frame, every field at random
std::vector<uint32_t> random_verdicts(Bench &bench, int count) {
  std::vector<uint32_t> words;
  for (int index = 0; index < count; index++) {
    uint32_t skip_a = bench.random()() % 3 ? uint32_t(bench.random()() % 40) : uint32_t(bench.random()() & 0xFFF);
    uint32_t skip_b = bench.random()() % 3 ? uint32_t(bench.random()() % 40) : uint32_t(bench.random()() & 0xFFF);
    words.push_back(uint32_t(bench.random()() & 0xF) | skip_a << 4 | skip_b << 16);
  }
  return words;
}

// trailer words of decimated frames from the verdicts since the last close:
// verdicts of other pairs before the header, the frame's own verdict some
// clocks before its header, with it, with a body word or late, frames dropped
// at their start and in mid-frame, skip sums saturating at 4,095 and counts
// at 1,023, frames of one trailer word among them, a ring restart that leaves
// the sums alone and a reset that clears them
void test_trailer_span(Bench &bench) {
  bench.settings.verdict_late_max = 40;
  bench.settings.b_delay_max = 10;
  bench.reset();
  int published_before = 0;

  // sizes around the burst boundaries with one and with two trailer words,
  // each verdict order in turn
  const uint32_t sizes[] = {0, 1, 2, 53, 54, 55, 56, 117, 118, 119};
  for (int round = 0; round < 4; round++) {
    for (uint32_t size : sizes) {
      bench.settings.verdict_mode = round;
      bench.send_verdicts(random_verdicts(bench, int(bench.random()() % 6)), 8);
      bench.send_frame(span_frame(bench, size), round % 3);
      bench.drain(100000);
    }
  }
  check(bench.count(Fate::PUBLISHED) == 40, "boundary frames: %d of 40 published", bench.count(Fate::PUBLISHED));

  // one and two trailer words mixed, every order, back-pressure
  bench.settings.aw_ready_percent = 60;
  bench.settings.w_ready_percent = 60;
  bench.settings.host_delay_max = 400;
  for (int frame = 0; frame < 80; frame++) {
    bench.settings.verdict_mode = int(bench.random()() % 4);
    bench.send_verdicts(random_verdicts(bench, int(bench.random()() % 8)), 2 + bench.random()() % 20);
    uint32_t outputs = bench.random()() % 3 ? uint32_t(bench.random()() % 300) : 0;
    bench.send_frame(bench.random()() % 4 ? span_frame(bench, outputs) : bench.make_frame(outputs), 1);
    bench.idle(int(bench.random()() % 100));
  }
  bench.drain(400000);

  // saturation: skip counts of 4,095 in a few verdicts, then 1,100 verdicts
  // with APPLIED and DEGRADED set
  bench.settings.aw_ready_percent = 100;
  bench.settings.w_ready_percent = 100;
  bench.settings.verdict_mode = 1;
  bench.send_verdicts({0xFFF0 | 0x0FFF0000u, 0x00010 | 0x00010000u, 0x0FFF0000u}, 8);
  bench.send_frame(span_frame(bench, 20), 0);
  bench.drain(100000);
  bench.send_verdicts(std::vector<uint32_t>(1100, 0x6), 2);
  bench.send_frame(span_frame(bench, 7), 0);
  bench.drain(100000);
  bench.send_verdicts(std::vector<uint32_t>(1030, 0x2), 2);
  bench.settings.verdict_mode = 3;
  bench.send_frame(span_frame(bench, 0), 0);
  bench.drain(100000);
  check(bench.spans_count_saturated() >= 2 && bench.spans_skip_saturated() >= 1,
        "%llu spans with a saturated count and %llu with a saturated skip sum",
        (unsigned long long)bench.spans_count_saturated(), (unsigned long long)bench.spans_skip_saturated());

  // frames dropped at their start: three slots and a slow host, so that
  // headers meet a full ring and their spans close all the same. Two pages
  // per slot hold the long bodies of the mid-frame drops below.
  bench.slots = 3;
  bench.pages = 2;
  bench.settings.host_delay_min = 2000;
  bench.settings.host_delay_max = 5000;
  bench.settings.b_delay_max = 40;
  bench.reset();
  for (int frame = 0; frame < 40; frame++) {
    bench.settings.verdict_mode = int(bench.random()() % 4);
    bench.send_verdicts(random_verdicts(bench, int(bench.random()() % 4)), 8);
    bench.send_frame(span_frame(bench, uint32_t(bench.random()() % 200)), 1);
    bench.idle(int(bench.random()() % 300));
  }
  bench.drain(400000);
  int refused = bench.count(Fate::RING_FULL);
  check(refused >= 5, "only %d frames dropped at their start", refused);

  // frames dropped in mid-frame: W stopped during a long body
  bench.settings.host_delay_min = 10;
  bench.settings.host_delay_max = 50;
  bench.settings.b_delay_max = 10;
  for (int round = 0; round < 3; round++) {
    bench.settings.verdict_mode = round;
    bench.send_verdicts(random_verdicts(bench, 3), 8);
    bench.settings.w_stall_from = bench.cycles() + 50;
    bench.settings.w_stall_until = bench.cycles() + 3000;
    bench.send_frame(span_frame(bench, 1500), 0);
    bench.drain(100000);
    bench.send_verdicts(random_verdicts(bench, 2), 8);
    bench.send_frame(span_frame(bench, 30), 0);
    bench.drain(100000);
  }
  check(bench.count(Fate::OVERFLOW) >= 3, "only %d frames dropped in mid-frame", bench.count(Fate::OVERFLOW));

  // ENABLE low and high again between two spans: the verdicts before it count
  // in the next frame
  bench.settings.verdict_mode = 1;
  bench.send_verdicts(random_verdicts(bench, 3), 8);
  bench.restart_ring();
  bench.drain(100000);
  bench.restart_done();
  bench.send_verdicts(random_verdicts(bench, 2), 8);
  bench.send_frame(span_frame(bench, 12), 0);
  bench.drain(100000);

  // a reset clears the sums: verdicts before it are not counted
  bench.send_verdicts(random_verdicts(bench, 4), 8);
  bench.reset();
  bench.restart_shots(0);
  bench.send_verdicts(random_verdicts(bench, 2), 8);
  bench.send_frame(span_frame(bench, 5), 0);
  bench.drain(100000);

  bench.settings.verdict_mode = -1;
  bench.report("trailer_span");
  std::printf("trailer_span: %llu verdicts, %llu decimated spans closed, %llu of several verdicts, %d frames "
              "dropped at their start, %d in mid-frame, %d published\n",
              (unsigned long long)bench.verdicts(), (unsigned long long)bench.spans_closed(),
              (unsigned long long)bench.spans_several(), refused, bench.count(Fate::OVERFLOW),
              bench.count(Fate::PUBLISHED) - published_before);
  check(bench.spans_several() > 50, "only %llu spans of several verdicts", (unsigned long long)bench.spans_several());
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  std::string test = "sizes";
  for (int index = 1; index < argc; index++) {
    if (std::strncmp(argv[index], "+test=", 6) == 0) test = argv[index] + 6;
  }
  if (test == "sizes") {
    test_sizes(bench);
  } else if (test == "ring_full") {
    test_ring_full(bench);
  } else if (test == "overflow") {
    test_overflow(bench);
  } else if (test == "error") {
    test_error(bench);
  } else if (test == "reset") {
    test_reset(bench);
  } else if (test == "w_stall") {
    test_w_stall(bench);
  } else if (test == "empty_frames") {
    test_empty_frames(bench);
  } else if (test == "random") {
    test_random(bench);
  } else if (test == "trailer") {
    test_trailer(bench);
  } else if (test == "trailer_span") {
    test_trailer_span(bench);
  } else if (test == "raised_overflow") {
    test_raised_overflow(bench);
  } else {
    check(false, "unknown test %s", test.c_str());
  }
  bench.finish();
  std::printf("%s: %llu cycles, %llu errors\n", test.c_str(), (unsigned long long)bench.cycles(),
              (unsigned long long)error_count);
  return (error_count == 0 && !bench.failed()) ? 0 : 1;
}
