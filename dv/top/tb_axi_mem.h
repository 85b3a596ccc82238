// AXI4 write slave standing in for the ring memory, with stalls, error responses and protocol checks
#pragma once

#include <deque>
#include <functional>
#include <map>

#include "tb_ports.h"

namespace bgtb {

struct AxiBurst {
  uint64_t addr = 0;
  uint64_t beat[4] = {0, 0, 0, 0};
  unsigned beats = 0;
  bool have_aw = false;
  bool have_w = false;  // wlast seen
  uint8_t resp = 0;     // response given
  uint64_t aw_cycle = 0, wlast_cycle = 0, b_cycle = 0;
  uint64_t index = 0;  // burst number since reset, in AW order
};

struct StallWindow {
  uint64_t from = 0, to = 0;  // cycles [from, to)
};

struct AxiMemConfig {
  double aw_stall = 0.0;  // per-cycle probability that AWREADY is low
  double w_stall = 0.0;
  double b_stall = 0.0;           // per-cycle probability that a due BVALID is held back
  unsigned b_min_delay = 0;       // cycles from the burst's completion to BVALID, at least
  unsigned b_max_delay = 0;       // and at most
  std::vector<StallWindow> aw_windows, w_windows, b_windows;  // forced stalls
  // response of burst `index` (AW order since reset); OKAY when unset
  std::function<uint8_t(uint64_t index)> resp_of;
  uint64_t seed = 1;
};

class AxiMemSlave {
 public:
  AxiMemSlave(Checker* chk, const AxiMemConfig& cfg) : chk_(chk), cfg_(cfg), rng_(cfg.seed) {}

  AxiMemConfig& config() { return cfg_; }
  std::function<void(const AxiBurst&)> on_response;  // after each B handshake

  // Bursts answered since reset, oldest first (consumers pop them)
  std::deque<AxiBurst>& answered() { return answered_; }
  const std::map<uint64_t, uint64_t>& memory() const { return mem_; }
  uint64_t read64(uint64_t addr) const {
    auto it = mem_.find(addr);
    return it == mem_.end() ? 0 : it->second;
  }
  unsigned outstanding() const { return outstanding_; }
  unsigned max_outstanding() const { return max_outstanding_; }
  uint64_t bursts() const { return aw_count_; }

  void sample(uint64_t cycle, const AxiOut& o, const AxiIn& i, bool in_reset) {
    if (in_reset) {
      if (o.awvalid || o.wvalid) chk_->fail(cycle, "axi", "AWVALID or WVALID during reset");
      if (o.bready) chk_->fail(cycle, "axi", "BREADY during reset");
      aw_hold_ = w_hold_ = false;
      return;
    }
    // payload stability while valid waits
    if (aw_hold_) {
      if (!o.awvalid)
        chk_->fail(cycle, "axi", "AWVALID dropped before AWREADY");
      else if (o.awaddr != aw_last_.awaddr || o.awlen != aw_last_.awlen ||
               o.awsize != aw_last_.awsize || o.awburst != aw_last_.awburst ||
               o.awid != aw_last_.awid || o.awcache != aw_last_.awcache ||
               o.awprot != aw_last_.awprot)
        chk_->fail(cycle, "axi", "AW payload changed while waiting");
    }
    if (w_hold_) {
      if (!o.wvalid)
        chk_->fail(cycle, "axi", "WVALID dropped before WREADY");
      else if (o.wdata != aw_last_.wdata || o.wstrb != aw_last_.wstrb || o.wlast != aw_last_.wlast)
        chk_->fail(cycle, "axi", "W payload changed while waiting");
    }
    aw_hold_ = o.awvalid && !i.awready;
    w_hold_ = o.wvalid && !i.wready;
    aw_last_ = o;

    // AW handshake
    if (o.awvalid && i.awready) {
      check_aw(cycle, o);
      AxiBurst* b = burst_for_aw();
      b->have_aw = true;
      b->addr = o.awaddr;
      b->aw_cycle = cycle;
      b->index = aw_count_++;
    }
    // W handshake
    if (o.wvalid && i.wready) {
      AxiBurst* b = burst_for_w();
      if (b->beats == 0 && !b->have_aw) cover("axi.w_before_aw");
      if (o.wstrb != 0xFF) chk_->fail(cycle, "axi", "WSTRB not all ones");
      if (b->beats < 4) b->beat[b->beats] = o.wdata;
      b->beats++;
      bool last_expected = b->beats == 4;
      if (o.wlast != last_expected) {
        char m[96];
        snprintf(m, sizeof m, "WLAST %d on beat %u of a 4-beat burst", o.wlast, b->beats);
        chk_->fail(cycle, "axi", m);
      }
      if (o.wlast || b->beats >= 4) {
        b->have_w = true;
        b->wlast_cycle = cycle;
        w_cursor_++;
      }
    }
    // bursts started but not answered
    unsigned started = unsigned(pending_.size());
    outstanding_ = started;
    if (outstanding_ > max_outstanding_) max_outstanding_ = outstanding_;
    if (outstanding_ == 4) cover("axi.four_outstanding");
    if (o.awvalid && !i.awready && in_window(cfg_.aw_windows, cycle)) cover("axi.aw_long_stall");
    if (i.bvalid && in_window(cfg_.b_windows, cycle)) cover("axi.b_in_stall_window");
    if (outstanding_ > 4) {
      char m[64];
      snprintf(m, sizeof m, "%u bursts outstanding, at most 4 allowed", outstanding_);
      chk_->fail(cycle, "axi", m);
    }
    // B handshake
    if (i.bvalid && o.bready) {
      AxiBurst done = pending_.front();
      pending_.pop_front();
      if (w_cursor_ > 0) w_cursor_--;
      if (aw_cursor_ > 0) aw_cursor_--;
      done.resp = i.bresp;
      cover(done.resp == 0 ? "axi.resp.okay" : done.resp == 2 ? "axi.resp.slverr" : "axi.resp.decerr");
      done.b_cycle = cycle;
      if (done.resp == 0)
        for (unsigned k = 0; k < 4; k++) mem_[done.addr + 8 * k] = done.beat[k];
      answered_.push_back(done);
      if (on_response) on_response(done);
      b_due_valid_ = false;
    }
    if (i.bvalid && !o.bready) b_waited_ = true;
  }

  void drive(uint64_t cycle, AxiIn& i) {
    i.awready = !in_window(cfg_.aw_windows, cycle) && !rng_.chance(cfg_.aw_stall);
    i.wready = !in_window(cfg_.w_windows, cycle) && !rng_.chance(cfg_.w_stall);
    i.bid = 0;
    // keep BVALID and its payload until the handshake
    if (b_due_valid_) {
      i.bvalid = true;
      i.bresp = b_resp_;
      return;
    }
    i.bvalid = false;
    i.bresp = 0;
    if (pending_.empty()) return;
    AxiBurst& head = pending_.front();
    if (!head.have_aw || !head.have_w) return;
    uint64_t complete = head.aw_cycle > head.wlast_cycle ? head.aw_cycle : head.wlast_cycle;
    if (head_delay_for_ != head.index + 1) {
      head_delay_for_ = head.index + 1;
      head_delay_ = unsigned(rng_.range(cfg_.b_min_delay, cfg_.b_max_delay));
    }
    if (cycle < complete + 1 + head_delay_) return;
    if (in_window(cfg_.b_windows, cycle) || rng_.chance(cfg_.b_stall)) return;
    b_due_valid_ = true;
    b_resp_ = cfg_.resp_of ? cfg_.resp_of(head.index) : 0;
    i.bvalid = true;
    i.bresp = b_resp_;
  }

  // rst_n asserted: everything in flight is forgotten; memory keeps its contents
  void reset() {
    pending_.clear();
    aw_cursor_ = w_cursor_ = 0;
    aw_count_ = 0;
    outstanding_ = 0;
    b_due_valid_ = false;
    head_delay_for_ = 0;
    aw_hold_ = w_hold_ = false;
  }

 private:
  static bool in_window(const std::vector<StallWindow>& w, uint64_t c) {
    for (auto& s : w)
      if (c >= s.from && c < s.to) return true;
    return false;
  }
  void check_aw(uint64_t cycle, const AxiOut& o) {
    char m[160];
    if (o.awid != 0) chk_->fail(cycle, "axi", "AWID not 0");
    if (o.awlen != 3 || o.awsize != 3 || o.awburst != 1) {
      snprintf(m, sizeof m, "burst len %u size %u burst %u, expected 4 beats of 8 bytes INCR",
               o.awlen + 1, o.awsize, o.awburst);
      chk_->fail(cycle, "axi", m);
    }
    if (o.awcache != 3 || o.awprot != 0) chk_->fail(cycle, "axi", "AWCACHE or AWPROT wrong");
    if (o.awaddr & 31) {
      snprintf(m, sizeof m, "AWADDR 0x%llx not 32-byte aligned", (unsigned long long)o.awaddr);
      chk_->fail(cycle, "axi", m);
    }
  }
  // AW and W of one burst may come in either order; the n-th AW and the n-th W burst belong together
  AxiBurst* burst_for_aw() {
    if (aw_cursor_ >= pending_.size()) pending_.emplace_back();
    return &pending_[aw_cursor_++];
  }
  AxiBurst* burst_for_w() {
    if (w_cursor_ >= pending_.size()) pending_.emplace_back();
    return &pending_[w_cursor_];
  }

  Checker* chk_;
  AxiMemConfig cfg_;
  Rng rng_;
  std::deque<AxiBurst> pending_, answered_;
  std::map<uint64_t, uint64_t> mem_;
  size_t aw_cursor_ = 0, w_cursor_ = 0;
  uint64_t aw_count_ = 0;
  unsigned outstanding_ = 0, max_outstanding_ = 0;
  bool b_due_valid_ = false, b_waited_ = false;
  uint8_t b_resp_ = 0;
  uint64_t head_delay_for_ = 0;
  unsigned head_delay_ = 0;
  bool aw_hold_ = false, w_hold_ = false;
  AxiOut aw_last_;
};

}  // namespace bgtb
