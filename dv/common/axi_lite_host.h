#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "sim_check.h"

enum : uint32_t { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

struct CsrResult {
  uint32_t data = 0;
  uint32_t resp = 0;
};

// AXI4-Lite host on the i_csr_* / o_csr_* ports of any top. Call sample()
// after the low-phase eval (handshakes of this clock) and drive() after the
// rising edge (inputs for the next clock). Blocking calls step the clock
// through the tick function, so everything else keeps running meanwhile.
template <class Top>
class AxiLiteHost {
 public:
  AxiLiteHost(Top *top, std::function<void()> tick) : top_(top), tick_(tick) { idle(); }

  void idle() {
    top_->i_csr_awvalid = 0;
    top_->i_csr_awaddr = 0;
    top_->i_csr_awprot = 0;
    top_->i_csr_wvalid = 0;
    top_->i_csr_wdata = 0;
    top_->i_csr_wstrb = 0;
    top_->i_csr_bready = 0;
    top_->i_csr_arvalid = 0;
    top_->i_csr_araddr = 0;
    top_->i_csr_arprot = 0;
    top_->i_csr_rready = 0;
  }

  // drop every transfer, as the interconnect does when reset with the block
  void reset() {
    aw_pending_ = w_pending_ = b_waiting_ = ar_pending_ = r_waiting_ = false;
    b_seen_valid_ = r_seen_valid_ = false;
    side_open_ = side_ready_ = side_held_ = false;
    idle();
  }

  void start_write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
    check(!aw_pending_ && !w_pending_ && !b_waiting_, "host: write started while one is open");
    aw_pending_ = w_pending_ = b_waiting_ = true;
    write_addr_ = addr;
    write_data_ = data;
    write_strobe_ = strobe;
    apply();
  }

  void start_read(uint32_t addr) {
    finish_side_read();
    open_read(addr);
  }

  // A read of the environment's own, started between clocks while the read
  // channel is free. A read of the host waits for it, and no side read starts
  // while one does.
  bool start_side_read(uint32_t addr) {
    if (ar_pending_ || r_waiting_ || side_held_) return false;
    open_read(addr);
    side_open_ = true;
    return true;
  }

  bool side_busy() const { return side_open_; }

  // the result of the latest side read, once
  bool take_side_result(CsrResult *result) {
    if (!side_ready_) return false;
    *result = side_result_;
    side_ready_ = false;
    return true;
  }

  bool write_busy() const { return aw_pending_ || w_pending_ || b_waiting_; }
  bool read_busy() const { return ar_pending_ || r_waiting_; }
  uint32_t write_resp() const { return write_resp_; }
  CsrResult read_result() const { return read_result_; }

  uint32_t write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
    start_write(addr, data, strobe);
    wait([&] { return !write_busy(); }, "csr write");
    return write_resp_;
  }

  CsrResult read_full(uint32_t addr) {
    start_read(addr);
    wait([&] { return !read_busy(); }, "csr read");
    return read_result_;
  }

  uint32_t read(uint32_t addr) {
    CsrResult result = read_full(addr);
    check(result.resp == AXI_OKAY, "host: read of 0x%04x answered resp %u", addr, result.resp);
    return result.data;
  }

  // write and read presented in the same clock
  CsrResult write_read(uint32_t write_addr, uint32_t data, uint32_t read_addr, uint32_t *resp) {
    finish_side_read();
    start_write(write_addr, data);
    start_read(read_addr);
    wait([&] { return !write_busy() && !read_busy(); }, "csr write and read");
    if (resp) *resp = write_resp_;
    return read_result_;
  }

  // handshakes of the current clock
  void sample(bool in_reset) {
    bool awready = top_->o_csr_awready;
    bool wready = top_->o_csr_wready;
    bool arready = top_->o_csr_arready;
    bool bvalid = top_->o_csr_bvalid;
    bool rvalid = top_->o_csr_rvalid;

    if (in_reset) {
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "csr: ready or valid high in reset (aw %d w %d ar %d b %d r %d)", awready, wready,
            arready, bvalid, rvalid);
      return;
    }

    // response rules
    if (b_seen_valid_) {
      check(bvalid, "csr: bvalid dropped before bready");
      check(top_->o_csr_bresp == b_held_resp_, "csr: bresp changed while waiting");
    }
    if (r_seen_valid_) {
      check(rvalid, "csr: rvalid dropped before rready");
      check(top_->o_csr_rdata == r_held_.data && top_->o_csr_rresp == r_held_.resp,
            "csr: rdata or rresp changed while waiting");
    }
    if (bvalid) {
      check(b_waiting_ && !aw_pending_ && !w_pending_, "csr: bvalid without a completed write");
    }
    if (rvalid) check(r_waiting_ && !ar_pending_, "csr: rvalid without an accepted read");

    if (top_->i_csr_awvalid && awready) {
      aw_pending_ = false;
      aw_cycle = sim_errors().cycle;
    }
    if (top_->i_csr_wvalid && wready) {
      w_pending_ = false;
      w_cycle = sim_errors().cycle;
    }
    if (top_->i_csr_arvalid && arready) ar_pending_ = false;

    b_seen_valid_ = false;
    if (bvalid && top_->i_csr_bready) {
      write_resp_ = top_->o_csr_bresp;
      b_waiting_ = false;
    } else if (bvalid) {
      b_seen_valid_ = true;
      b_held_resp_ = top_->o_csr_bresp;
    }
    r_seen_valid_ = false;
    if (rvalid && top_->i_csr_rready) {
      CsrResult &result = side_open_ ? side_result_ : read_result_;
      result.data = top_->o_csr_rdata;
      result.resp = top_->o_csr_rresp;
      side_ready_ = side_ready_ || side_open_;
      side_open_ = false;
      r_waiting_ = false;
    } else if (rvalid) {
      r_seen_valid_ = true;
      r_held_.data = top_->o_csr_rdata;
      r_held_.resp = top_->o_csr_rresp;
    }
  }

  void drive() { apply(); }

  uint64_t timeout = 2000;
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;

 private:
  void open_read(uint32_t addr) {
    check(!ar_pending_ && !r_waiting_, "host: read started while one is open");
    ar_pending_ = r_waiting_ = true;
    read_addr_ = addr;
    apply();
  }

  void finish_side_read() {
    if (!side_open_) return;
    side_held_ = true;
    wait([&] { return !side_open_; }, "side read");
    side_held_ = false;
  }

  void apply() {
    top_->i_csr_awvalid = aw_pending_;
    top_->i_csr_awaddr = write_addr_;
    top_->i_csr_wvalid = w_pending_;
    top_->i_csr_wdata = write_data_;
    top_->i_csr_wstrb = write_strobe_;
    top_->i_csr_bready = b_waiting_;
    top_->i_csr_arvalid = ar_pending_;
    top_->i_csr_araddr = read_addr_;
    top_->i_csr_rready = r_waiting_;
  }

  void wait(std::function<bool()> done, const char *what) {
    for (uint64_t clocks = 0; !done(); clocks++) {
      check(clocks < timeout, "host: %s timed out (aw %u)", what, write_addr_);
      if (clocks >= timeout) {
        reset();
        return;
      }
      tick_();
    }
  }

  Top *top_;
  std::function<void()> tick_;
  bool aw_pending_ = false, w_pending_ = false, b_waiting_ = false;
  bool ar_pending_ = false, r_waiting_ = false;
  bool b_seen_valid_ = false, r_seen_valid_ = false;
  uint32_t b_held_resp_ = 0;
  CsrResult r_held_;
  uint32_t write_addr_ = 0, write_data_ = 0, write_strobe_ = 0, read_addr_ = 0;
  uint32_t write_resp_ = 0;
  CsrResult read_result_;
  bool side_open_ = false, side_ready_ = false, side_held_ = false;
  CsrResult side_result_;
};
