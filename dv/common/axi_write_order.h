#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

// when a write slave takes the address of a burst against its data
enum class SlaveOrder { ADDRESS_FIRST, AFTER_FIRST_BEAT, AFTER_LAST_BEAT, MIXED };

inline const char *order_name(SlaveOrder order) {
  switch (order) {
    case SlaveOrder::ADDRESS_FIRST: return "address_first";
    case SlaveOrder::AFTER_FIRST_BEAT: return "first_beat";
    case SlaveOrder::AFTER_LAST_BEAT: return "last_beat";
    default: return "mixed";
  }
}

// +order= value; an unknown name is a fault of the case
inline bool parse_order(const std::string &text, SlaveOrder &order) {
  const SlaveOrder orders[] = {SlaveOrder::ADDRESS_FIRST, SlaveOrder::AFTER_FIRST_BEAT, SlaveOrder::AFTER_LAST_BEAT,
                               SlaveOrder::MIXED};
  if (text.empty()) {
    order = SlaveOrder::ADDRESS_FIRST;
    return true;
  }
  for (SlaveOrder candidate : orders)
    if (text == order_name(candidate)) {
      order = candidate;
      return true;
    }
  return false;
}

struct EarlyBeat {
  uint64_t data = 0;
  bool last = false;
};

// the signals of one clock on the write address and data channels
struct WriteChannels {
  bool awvalid = false;
  bool awready = false;
  uint64_t awaddr = 0;
  unsigned awlen = 0;
  bool wvalid = false;
  bool wready = false;
  uint64_t wdata = 0;
  bool wlast = false;
  unsigned wstrb = 0;
  bool bready = false;
};

template <class Top>
WriteChannels write_channels(const Top &top) {
  WriteChannels channels;
  channels.awvalid = top.o_mem_awvalid;
  channels.awready = top.i_mem_awready;
  channels.awaddr = top.o_mem_awaddr;
  channels.awlen = top.o_mem_awlen;
  channels.wvalid = top.o_mem_wvalid;
  channels.wready = top.i_mem_wready;
  channels.wdata = top.o_mem_wdata;
  channels.wlast = top.o_mem_wlast;
  channels.wstrb = top.o_mem_wstrb;
  channels.bready = top.o_mem_bready;
  return channels;
}

// Slave side of the write order. Beats that arrive before their address wait
// in early and go to the addresses in AW order, as AXI4 has no WID. Only the
// burst whose AWVALID is raised can have beats waiting, because one address
// is raised at a time and no beat may go ahead of its burst's AWVALID.
class WriteOrder {
 public:
  explicit WriteOrder(uint64_t seed) : random_(seed * 31 + 17) { reset(); }

  std::deque<EarlyBeat> early;

  void set_order(SlaveOrder value) {
    order_ = value;
    next_ = draw();
  }
  SlaveOrder order() const { return order_; }

  void reset() {
    early.clear();
    aw_waiting_ = w_waiting_ = false;
    aw_wait_ = 0;
    after_reset_ = true;
    next_ = draw();
  }

  // AWREADY may be high in the next clock
  bool address_allowed() const {
    switch (next_) {
      case SlaveOrder::AFTER_FIRST_BEAT: return !early.empty();
      case SlaveOrder::AFTER_LAST_BEAT: return !early.empty() && early.back().last;
      default: return true;
    }
  }

  // the address of the waiting burst was taken; the next one draws its order
  void address_taken() {
    bursts_[int(next_)]++;
    if (!early.empty()) bursts_early_++;
    if (!early.empty() && early.back().last) bursts_whole_early_++;
    next_ = draw();
  }

  // a beat taken while no address is open for it
  void take_early(uint64_t data, bool last) {
    early.push_back({data, last});
    early_beats_++;
  }

  // faults of one clock, seen before its handshakes; addressed_open is true
  // while an accepted burst still waits for beats
  std::vector<std::string> check(const WriteChannels &now, bool addressed_open) {
    std::vector<std::string> faults;
    char text[160];
    if (!now.bready && !after_reset_) faults.push_back("BREADY low after reset");
    after_reset_ = false;
    if (aw_waiting_) {
      if (!now.awvalid) faults.push_back("AWVALID dropped before AWREADY");
      else if (now.awaddr != aw_addr_ || now.awlen != aw_len_) {
        std::snprintf(text, sizeof text, "AW changed while waiting: %llx len %u, was %llx len %u",
                      (unsigned long long)now.awaddr, now.awlen, (unsigned long long)aw_addr_, aw_len_);
        faults.push_back(text);
      }
    }
    if (w_waiting_) {
      if (!now.wvalid) faults.push_back("WVALID dropped before WREADY");
      else if (now.wdata != w_data_ || now.wlast != w_last_ || now.wstrb != w_strb_)
        faults.push_back("WDATA, WLAST or WSTRB changed while waiting");
    }
    // a write channel that hangs is reported once, not left to the run's end
    aw_wait_ = aw_waiting_ ? aw_wait_ + 1 : 0;
    if (aw_wait_ == AW_WAIT_MAX) {
      std::snprintf(text, sizeof text, "address %llx waiting for %llu clocks, %zu of its beats taken",
                    (unsigned long long)aw_addr_, (unsigned long long)AW_WAIT_MAX, early.size());
      faults.push_back(text);
    }
    aw_waiting_ = now.awvalid && !now.awready;
    aw_addr_ = now.awaddr;
    aw_len_ = now.awlen;
    w_waiting_ = now.wvalid && !now.wready;
    w_data_ = now.wdata;
    w_last_ = now.wlast;
    w_strb_ = now.wstrb;

    // a beat with no accepted burst open belongs to the raised one, and only
    // while that burst still lacks beats
    if (now.wvalid && !addressed_open) {
      if (!now.awvalid) {
        std::snprintf(text, sizeof text, "W beat presented with no burst raised (%zu beats waiting)",
                      early.size());
        faults.push_back(text);
      } else if (early.size() >= size_t(now.awlen) + 1) {
        std::snprintf(text, sizeof text, "W beat of a burst not yet raised: %zu beats wait for %llx of %u",
                      early.size(), (unsigned long long)now.awaddr, now.awlen + 1);
        faults.push_back(text);
      }
    }
    return faults;
  }

  uint64_t early_beats() const { return early_beats_; }
  uint64_t bursts_early() const { return bursts_early_; }
  uint64_t bursts_whole_early() const { return bursts_whole_early_; }
  uint64_t bursts(SlaveOrder order) const { return bursts_[int(order)]; }

  std::string summary() const {
    char text[200];
    std::snprintf(text, sizeof text,
                  "order %s: addresses taken first %llu, after the first beat %llu, after the last beat %llu; "
                  "%llu bursts with data ahead, %llu whole, %llu early beats",
                  order_name(order_), (unsigned long long)bursts_[0], (unsigned long long)bursts_[1],
                  (unsigned long long)bursts_[2], (unsigned long long)bursts_early_,
                  (unsigned long long)bursts_whole_early_, (unsigned long long)early_beats_);
    return text;
  }

 private:
  SlaveOrder draw() {
    if (order_ != SlaveOrder::MIXED) return order_;
    return SlaveOrder(random_() % 3);
  }

  static constexpr uint64_t AW_WAIT_MAX = 100000;

  std::mt19937_64 random_;
  uint64_t aw_wait_ = 0;
  SlaveOrder order_ = SlaveOrder::ADDRESS_FIRST;
  SlaveOrder next_ = SlaveOrder::ADDRESS_FIRST;
  bool aw_waiting_ = false, w_waiting_ = false;
  uint64_t aw_addr_ = 0, w_data_ = 0;
  unsigned aw_len_ = 0, w_strb_ = 0;
  bool w_last_ = false;
  bool after_reset_ = true;
  uint64_t bursts_[3] = {};
  uint64_t early_beats_ = 0, bursts_early_ = 0, bursts_whole_early_ = 0;
};
