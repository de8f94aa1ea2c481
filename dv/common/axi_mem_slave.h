#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <unordered_map>
#include <vector>

#include "axi_lite_host.h"
#include "axi_write_order.h"
#include "sim_check.h"

struct MemBurst {
  uint64_t index = 0;
  uint64_t addr = 0;
  std::vector<uint64_t> data;
  uint64_t aw_cycle = 0;
  uint64_t data_cycle = 0;
  uint64_t due_cycle = 0;
  uint64_t response_cycle = 0;
  uint32_t resp = AXI_OKAY;
  unsigned beats = 0;
  bool event = false;
};

struct MemSlaveConfig {
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_delay_min = 2;
  int b_delay_max = 6;
  unsigned max_outstanding = 8;
  unsigned beats = 32;
  // held W ready low over [w_stall_from, w_stall_until)
  uint64_t w_stall_from = 0;
  uint64_t w_stall_until = 0;
};

// AXI4 write slave on the i_mem_* / o_mem_* ports: random back-pressure on
// AW and W, the address taken before the data, after the first beat or after
// the last, delayed responses on B, injected error responses, and a sparse
// memory of 64-bit beats that keeps every write
template <class Top>
class AxiMemSlave {
 public:
  AxiMemSlave(Top *top, uint64_t seed) : order(seed), top_(top), random_(seed) { reset(); }

  void reset() {
    bursts_.clear();
    order.reset();
    top_->i_mem_awready = 0;
    top_->i_mem_wready = 0;
    top_->i_mem_bvalid = 0;
    top_->i_mem_bid = 0;
    top_->i_mem_bresp = 0;
  }

  void sample(bool in_reset, uint64_t cycle) {
    if (in_reset) {
      check(!top_->o_mem_awvalid && !top_->o_mem_wvalid && !top_->o_mem_bready,
            "mem: awvalid %d wvalid %d bready %d in reset", top_->o_mem_awvalid,
            top_->o_mem_wvalid, top_->o_mem_bready);
      return;
    }

    // held requests stay, and no beat goes ahead of its burst's AWVALID
    bool addressed_open = false;
    for (const auto &burst : bursts_) addressed_open |= !complete(burst);
    for (const std::string &fault : order.check(write_channels(*top_), addressed_open))
      check(false, "mem: %s", fault.c_str());

    // address channel
    if (top_->o_mem_awvalid && top_->i_mem_awready) {
      uint64_t addr = top_->o_mem_awaddr;
      MemBurst burst;
      burst.event = in_event_ring(addr);
      burst.beats = burst.event ? top_->o_mem_awlen + 1u : config.beats;
      if (burst.event)
        check_event_address(addr, burst.beats);
      else
        check(top_->o_mem_awlen == config.beats - 1, "mem: awlen %u", top_->o_mem_awlen);
      check(top_->o_mem_awsize == 3, "mem: awsize %u", top_->o_mem_awsize);
      check(top_->o_mem_awburst == 1, "mem: awburst %u", top_->o_mem_awburst);
      check(top_->o_mem_awid == 0, "mem: awid %u", top_->o_mem_awid);
      check(top_->o_mem_awcache == 3, "mem: awcache %u", top_->o_mem_awcache);
      check(top_->o_mem_awprot == 0, "mem: awprot %u", top_->o_mem_awprot);
      check(top_->o_mem_awlock == 0, "mem: awlock %u", top_->o_mem_awlock);
      check(top_->o_mem_awqos == 0, "mem: awqos %u", top_->o_mem_awqos);
      if (!burst.event)
        check((addr & 0xFF) == 0, "mem: burst address 0x%llx not 256-byte aligned",
              (unsigned long long)addr);
      check(outstanding() < config.max_outstanding, "mem: more than %u bursts outstanding",
            config.max_outstanding);
      burst.index = burst_count_++;
      burst.addr = addr;
      burst.aw_cycle = cycle;
      last_address = addr;
      bursts_.push_back(burst);
      peak_outstanding = std::max(peak_outstanding, outstanding());
      order.address_taken();
      while (!order.early.empty() && !complete(bursts_.back())) {
        take_beat(bursts_.back(), order.early.front().data, order.early.front().last, cycle);
        order.early.pop_front();
      }
      check(order.early.empty(), "mem: %zu beats left over past the burst at 0x%llx", order.early.size(),
            (unsigned long long)addr);
      order.early.clear();
    }

    // data channel; a beat with no address open waits for the raised one
    if (top_->o_mem_wvalid && top_->i_mem_wready) {
      check(top_->o_mem_wstrb == 0xFF, "mem: wstrb 0x%02x", top_->o_mem_wstrb);
      MemBurst *target = nullptr;
      for (auto &burst : bursts_) {
        if (!complete(burst)) {
          target = &burst;
          break;
        }
      }
      if (target) {
        take_beat(*target, top_->o_mem_wdata, top_->o_mem_wlast, cycle);
      } else {
        order.take_early(top_->o_mem_wdata, top_->o_mem_wlast);
      }
    }

    // response channel
    if (top_->i_mem_bvalid && top_->o_mem_bready) {
      check(!bursts_.empty(), "mem: response without burst");
      if (!bursts_.empty()) {
        responses_++;
        bursts_.front().response_cycle = cycle;
        if (on_response) on_response(bursts_.front());
        bursts_.pop_front();
      }
    }
  }

  void drive(uint64_t cycle) {
    bool stall = cycle >= config.w_stall_from && cycle < config.w_stall_until;
    top_->i_mem_awready = percent(config.aw_ready_percent) && order.address_allowed();
    top_->i_mem_wready = percent(config.w_ready_percent) && !stall;
    top_->i_mem_bvalid = 0;
    top_->i_mem_bresp = 0;
    top_->i_mem_bid = 0;
    if (!bursts_.empty() && complete(bursts_.front()) && cycle >= bursts_.front().due_cycle &&
        !(hold_responses && hold_responses(bursts_.front()))) {
      top_->i_mem_bvalid = 1;
      top_->i_mem_bresp = bursts_.front().resp;
    }
  }

  unsigned outstanding() const { return bursts_.size(); }
  uint64_t burst_count() const { return burst_count_; }
  uint64_t response_count() const { return responses_; }

  uint64_t read64(uint64_t addr) const {
    auto found = memory.find(addr & ~7ull);
    return found == memory.end() ? 0 : found->second;
  }

  uint32_t read32(uint64_t addr) const {
    uint64_t beat = read64(addr);
    return (addr & 4) ? uint32_t(beat >> 32) : uint32_t(beat);
  }

  // bursts into [event_base, event_base + event_bytes) are event bursts:
  // 1 to 8 beats within one aligned block of 64 bytes, the other rules as
  // for frame bursts
  void set_event_ring(uint64_t base, uint64_t bytes) {
    event_base = base;
    event_bytes = bytes;
  }
  bool in_event_ring(uint64_t addr) const {
    return addr >= event_base && addr < event_base + event_bytes;
  }

  MemSlaveConfig config;
  WriteOrder order;
  uint64_t event_base = 0;
  uint64_t event_bytes = 0;
  uint64_t last_address = 0;
  unsigned peak_outstanding = 0;
  std::unordered_map<uint64_t, uint64_t> memory;
  std::vector<MemBurst> history;
  // resp for a burst by its index and address, OKAY unless a test says so
  std::function<uint32_t(const MemBurst &)> response_for;
  // every burst once its last beat has arrived, before it is written
  std::function<void(const MemBurst &)> on_burst;
  std::function<void(const MemBurst &)> on_response;
  // true while the response of a complete burst is to be held back
  std::function<bool(const MemBurst &)> hold_responses;

 private:
  bool complete(const MemBurst &burst) const { return burst.data.size() == burst.beats; }

  void check_event_address(uint64_t addr, unsigned beats) {
    check(beats >= 1 && beats <= 8, "mem: event burst 0x%llx of %u beats",
          (unsigned long long)addr, beats);
    check((addr & 7) == 0, "mem: event burst 0x%llx not on a record", (unsigned long long)addr);
    check((addr & 63) + 8ull * beats <= 64, "mem: event burst 0x%llx of %u beats crosses a "
          "64-byte block", (unsigned long long)addr, beats);
    check(addr + 8ull * beats <= event_base + event_bytes, "mem: event burst 0x%llx of %u beats "
          "runs past the end of the ring", (unsigned long long)addr, beats);
  }

  bool percent(int value) {
    if (value >= 100) return true;
    if (value <= 0) return false;
    return int(random_() % 100) < value;
  }

  void take_beat(MemBurst &burst, uint64_t data, bool last, uint64_t cycle) {
    burst.data.push_back(data);
    check(last == complete(burst), "mem: wlast %d on beat %zu of burst 0x%llx", last,
          burst.data.size(), (unsigned long long)burst.addr);
    if (!complete(burst)) return;
    burst.data_cycle = cycle;
    int span = config.b_delay_max - config.b_delay_min + 1;
    burst.due_cycle = cycle + config.b_delay_min + (span > 0 ? random_() % span : 0);
    burst.resp = response_for ? response_for(burst) : AXI_OKAY;
    if (on_burst) on_burst(burst);
    for (unsigned beat = 0; beat < burst.beats; beat++)
      memory[burst.addr + 8ull * beat] = burst.data[beat];
    history.push_back(burst);
  }

  Top *top_;
  std::mt19937_64 random_;
  std::deque<MemBurst> bursts_;
  uint64_t burst_count_ = 0, responses_ = 0;
};
