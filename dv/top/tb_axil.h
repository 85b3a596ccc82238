// AXI4-Lite master for the register slave
#pragma once

#include <deque>
#include <functional>

#include "tb_ports.h"

namespace bgtb {

enum class WriteOrder { kTogether, kAwFirst, kWFirst };

struct AxilTxn {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  WriteOrder order = WriteOrder::kTogether;
  unsigned gap = 0;          // cycles between the first and the second half of a write
  unsigned ready_delay = 0;  // cycles bready/rready stay low after the response is valid
  int expect_resp = -1;      // checked when >= 0
  // results
  bool done = false;
  bool aborted = false;  // lost to a reset
  uint8_t resp = 0;
  uint32_t rdata = 0;
  uint64_t aw_cycle = 0, w_cycle = 0, ar_cycle = 0, resp_cycle = 0;
  uint64_t accept_cycle = 0;  // write: the later of AW and W; read: AR
  unsigned id = 0;
};

// One write and one read can be in progress at once, each in its own queue.
class AxilMaster {
 public:
  explicit AxilMaster(Checker* chk) : chk_(chk) {}

  // Called for every accepted write (both halves held) and read, at the accepting edge
  std::function<void(AxilTxn&)> on_accept;
  std::function<void(AxilTxn&)> on_done;
  // First cycle in which the response of a write or read is valid (before the edge of that cycle)
  std::function<void(AxilTxn&, uint8_t resp, uint32_t rdata)> on_response_valid;

  unsigned push(const AxilTxn& t) {
    AxilTxn c = t;
    c.id = next_id_++;
    (t.write ? wq_ : rq_).push_back(c);
    return c.id;
  }
  bool idle() const { return wq_.empty() && rq_.empty(); }
  bool write_busy() const { return !wq_.empty(); }
  bool read_busy() const { return !rq_.empty(); }
  std::deque<AxilTxn>& finished() { return finished_; }

  // Handshakes of the edge that ends `cycle`, with the values held before it
  void sample(uint64_t cycle, const AxilIn& in, const AxilOut& out, bool in_reset) {
    if (in_reset) return;
    // write channel
    if (!wq_.empty()) {
      AxilTxn& t = wq_.front();
      if (in.awvalid && out.awready) {
        aw_done_ = true;
        t.aw_cycle = cycle;
      }
      if (in.wvalid && out.wready) {
        w_done_ = true;
        t.w_cycle = cycle;
      }
      if (aw_done_ && w_done_ && !accepted_w_) {
        accepted_w_ = true;
        cover(t.aw_cycle < t.w_cycle ? "axil.write.aw_first"
              : t.aw_cycle > t.w_cycle ? "axil.write.w_first" : "axil.write.together");
        t.accept_cycle = cycle;
        if (on_accept) on_accept(t);
      }
      if (out.bvalid && !b_first_) {
        b_first_ = true;
        if (on_response_valid) on_response_valid(t, out.bresp, 0);
      }
      if (out.bvalid && in.bready) {
        if (!accepted_w_) chk_->fail(cycle, "axil", "B before both write halves were accepted");
        t.resp = out.bresp;
        t.resp_cycle = cycle;
        finish(t, cycle);
        wq_.pop_front();
        reset_write_state();
      }
    } else if (out.bvalid) {
      chk_->fail(cycle, "axil", "BVALID with no write in progress");
    }
    // read channel
    if (!rq_.empty()) {
      AxilTxn& t = rq_.front();
      if (in.arvalid && out.arready) {
        ar_done_ = true;
        t.ar_cycle = t.accept_cycle = cycle;
        if (accepted_w_ && wq_.front().accept_cycle == cycle && wq_.front().addr == t.addr)
          cover("axil.read_write_same_cycle_same_address");
        if (on_accept) on_accept(t);
      }
      if (out.rvalid && !r_first_ && ar_done_) {
        r_first_ = true;
        if (on_response_valid) on_response_valid(t, out.rresp, out.rdata);
      }
      if (out.rvalid && in.rready) {
        if (!ar_done_) chk_->fail(cycle, "axil", "R before AR");
        t.resp = out.rresp;
        t.rdata = out.rdata;
        t.resp_cycle = cycle;
        finish(t, cycle);
        rq_.pop_front();
        reset_read_state();
      }
    } else if (out.rvalid) {
      chk_->fail(cycle, "axil", "RVALID with no read in progress");
    }
    // response stability while waiting
    if (out.bvalid && !in.bready) {
      if (b_hold_ && (out.bresp != b_resp_held_))
        chk_->fail(cycle, "axil", "BRESP changed while BVALID waited");
      b_hold_ = true;
      b_resp_held_ = out.bresp;
    } else {
      b_hold_ = false;
    }
    if (out.rvalid && !in.rready) {
      if (r_hold_ && (out.rdata != r_data_held_ || out.rresp != r_resp_held_))
        chk_->fail(cycle, "axil", "RDATA or RRESP changed while RVALID waited");
      r_hold_ = true;
      r_data_held_ = out.rdata;
      r_resp_held_ = out.rresp;
    } else {
      r_hold_ = false;
    }
    b_seen_ = out.bvalid;
    r_seen_ = out.rvalid;
  }

  // Drive the inputs of the next cycle
  void drive(uint64_t cycle, AxilIn& in) {
    in.awvalid = in.wvalid = in.arvalid = false;
    in.bready = in.rready = false;
    in.awprot = in.arprot = 0;
    if (!wq_.empty()) {
      AxilTxn& t = wq_.front();
      if (!started_w_) {
        started_w_ = true;
        w_start_ = cycle;
      }
      uint64_t age = cycle - w_start_;
      bool aw_go = !aw_done_, w_go = !w_done_;
      if (t.order == WriteOrder::kAwFirst) w_go = w_go && aw_done_ && age >= t.gap;
      if (t.order == WriteOrder::kWFirst) aw_go = aw_go && w_done_ && age >= t.gap;
      in.awvalid = aw_go;
      in.awaddr = t.addr;
      in.wvalid = w_go;
      in.wdata = t.data;
      in.wstrb = t.strb;
      if (b_seen_) b_wait_++;
      in.bready = accepted_w_ && b_wait_ >= t.ready_delay;
    }
    if (!rq_.empty()) {
      AxilTxn& t = rq_.front();
      in.arvalid = !ar_done_;
      in.araddr = t.addr;
      if (r_seen_) r_wait_++;
      in.rready = ar_done_ && r_wait_ >= t.ready_delay;
    }
  }

  // rst_n asserted: every transfer in progress is abandoned
  void reset() {
    for (auto* q : {&wq_, &rq_})
      for (auto& t : *q) {
        t.aborted = true;
        finished_.push_back(t);
      }
    wq_.clear();
    rq_.clear();
    reset_write_state();
    reset_read_state();
    b_hold_ = r_hold_ = false;
  }

 private:
  void finish(AxilTxn& t, uint64_t cycle) {
    t.done = true;
    char name[64];
    snprintf(name, sizeof name, "axil.%s.resp%u", t.write ? "write" : "read", t.resp);
    cover(name);
    if (t.expect_resp >= 0 && t.resp != t.expect_resp) {
      char m[160];
      snprintf(m, sizeof m, "%s 0x%04x: response %u, expected %d", t.write ? "write" : "read",
               t.addr, t.resp, t.expect_resp);
      chk_->fail(cycle, "axil", m);
    }
    if (on_done) on_done(t);
    finished_.push_back(t);
    if (finished_.size() > 4096) finished_.pop_front();
  }
  void reset_write_state() {
    aw_done_ = w_done_ = accepted_w_ = started_w_ = b_first_ = false;
    b_wait_ = 0;
  }
  void reset_read_state() {
    ar_done_ = r_first_ = false;
    r_wait_ = 0;
  }

  Checker* chk_;
  std::deque<AxilTxn> wq_, rq_, finished_;
  unsigned next_id_ = 1;
  bool aw_done_ = false, w_done_ = false, accepted_w_ = false, started_w_ = false;
  bool ar_done_ = false;
  bool b_first_ = false, r_first_ = false;
  uint64_t w_start_ = 0;
  unsigned b_wait_ = 0, r_wait_ = 0;
  bool b_seen_ = false, r_seen_ = false;
  bool b_hold_ = false, r_hold_ = false;
  uint8_t b_resp_held_ = 0, r_resp_held_ = 0;
  uint32_t r_data_held_ = 0;
};

}  // namespace bgtb
