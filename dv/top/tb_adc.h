// Converter model: answers each strobe after a programmable latency, with optional faults
#pragma once

#include <deque>
#include <functional>
#include <set>

#include "tb_ports.h"

namespace bgtb {

struct AdcStrobe {
  uint64_t n;      // strobe index since reset
  uint64_t cycle;  // strobe cycle
};

class AdcDriver {
 public:
  explicit AdcDriver(Checker* chk) : chk_(chk) {}

  // Samples of strobe n (loop A, loop B, E channel); zero when unset, and the E channel is zero
  // unless the source writes it
  std::function<void(uint64_t n, int16_t* a, int16_t* b, int16_t* e)> source;
  // Called once per strobe, in the strobe cycle
  std::function<void(const AdcStrobe&)> on_strobe;
  // Called for every answered strobe, in the cycle of its valid
  std::function<void(uint64_t n, uint64_t cycle)> on_answer;
  // With bursts on, a burst also ends after the strobe this names
  std::function<bool(uint64_t n)> burst_stop;

  void set_latency(unsigned lat) { latency_ = lat; }
  // Bursts: the valids wait until the oldest strobe's deadline, and then every strobe pending at
  // that moment is answered on consecutive cycles, which the time base allows for any valid from
  // the strobe cycle up to its deadline
  void set_bursts(bool on) {
    bursts_ = on;
    burst_left_ = 0;
  }
  unsigned latency() const { return latency_; }
  void drop_strobe(uint64_t n) { drop_.insert(n); }       // never answer strobe n
  void extra_valid(uint64_t cycle) { extra_.insert(cycle); }  // a valid with no strobe behind it
  uint64_t strobes() const { return count_; }
  const std::deque<AdcStrobe>& history() const { return history_; }

  // Outputs of the block in the cycle now being driven (adc_sample_o is a register output)
  void drive(uint64_t cycle, bool strobe, bool* valid, int16_t* a, int16_t* b, int16_t* e) {
    if (strobe) {
      AdcStrobe s{count_++, cycle};
      if (s.n == 0) cover(latency_ == 0 ? "adc.latency0" : latency_ >= 4095 ? "adc.latency_max" : "adc.latency" );
      if (drop_.count(s.n)) cover("adc.missing_valid");
      if (!drop_.count(s.n)) due_.push_back(s);
      history_.push_back(s);
      if (history_.size() > 70000) history_.pop_front();
      if (on_strobe) on_strobe(s);
    }
    *valid = false;
    *a = *b = *e = 0;
    if (bursts_ && !burst_left_ && !due_.empty() && due_.front().cycle + latency_ == cycle) {
      burst_left_ = due_.size();
      cover("adc.burst");
    }
    if (!due_.empty() && (bursts_ ? burst_left_ > 0 : due_.front().cycle + latency_ == cycle)) {
      AdcStrobe s = due_.front();
      due_.pop_front();
      *valid = true;
      if (source) source(s.n, a, b, e);
      if (on_answer) on_answer(s.n, cycle);
      if (burst_left_) burst_left_ = burst_stop && burst_stop(s.n) ? 0 : burst_left_ - 1;
    } else if (!due_.empty() && due_.front().cycle + latency_ < cycle) {
      chk_->fail(cycle, "adc", "strobe answer overtaken (latency changed while strobes were due)");
      due_.pop_front();
    }
    if (extra_.count(cycle)) {
      cover("adc.extra_valid");
      if (*valid) chk_->fail(cycle, "adc", "extra valid placed on an answered cycle");
      *valid = true;
      *a = 0x1234;
      *b = -0x1234;
    }
  }

  // Faults planted for the run are cleared too
  void reset() {
    due_.clear();
    count_ = 0;
    history_.clear();
    drop_.clear();
    extra_.clear();
    burst_left_ = 0;
  }

 private:
  Checker* chk_;
  unsigned latency_ = 0;
  bool bursts_ = false;
  size_t burst_left_ = 0;
  uint64_t count_ = 0;
  std::deque<AdcStrobe> due_, history_;
  std::set<uint64_t> drop_, extra_;
};

// PPS output: rising edges with their fine code and width
struct PpsEdge {
  uint64_t cycle = 0;
  uint8_t fine = 0;
  uint64_t width = 0;  // cycles high, 0 while still high
};

class PpsMonitor {
 public:
  explicit PpsMonitor(Checker* chk) : chk_(chk) {}
  // Fine code rule of the time-base section: a new code is shown at least kLead cycles before
  // pps_o rises, and it does not change before the (kHold + 1)-th low cycle after the pulse.
  static constexpr uint64_t kLead = 2;
  static constexpr uint64_t kHold = 2;
  bool check_fine_rule = true;

  void sample(uint64_t cycle, bool pps, uint8_t fine, bool in_reset) {
    if (in_reset) {
      if (pps) chk_->fail(cycle, "pps", "pps_o high during reset");
      high_ = false;
      fine_ = 0;
      return;
    }
    if (fine != fine_) {
      if (check_fine_rule && pps) chk_->fail(cycle, "pps", "pps_fine_o changed while pps_o was high");
      else if (check_fine_rule && have_high_ && cycle - last_high_ <= kHold)
        chk_->fail(cycle, "pps", "pps_fine_o changed within the hold after pps_o fell");
      last_change_ = cycle;
      have_change_ = true;
      fine_ = fine;
    }
    if (pps && !high_) {
      edges_.push_back(PpsEdge{cycle, fine, 0});
      cover("pps.fine" + std::to_string(fine));
      if (check_fine_rule && have_change_ && cycle - last_change_ < kLead)
        chk_->fail(cycle, "pps", "pps_fine_o changed less than the lead before pps_o rose");
    }
    if (!pps && high_) edges_.back().width = cycle - edges_.back().cycle;
    if (pps) {
      last_high_ = cycle;
      have_high_ = true;
    }
    high_ = pps;
  }
  std::vector<PpsEdge>& edges() { return edges_; }

 private:
  Checker* chk_;
  bool high_ = false;
  uint8_t fine_ = 0;
  bool have_change_ = false, have_high_ = false;
  uint64_t last_change_ = 0, last_high_ = 0;
  std::vector<PpsEdge> edges_;
};

// Interrupt line: every change with its cycle
class IrqMonitor {
 public:
  explicit IrqMonitor(Checker* chk) : chk_(chk) {}
  void sample(uint64_t cycle, bool irq, bool in_reset) {
    if (in_reset && irq) chk_->fail(cycle, "irq", "irq_o high during reset");
    if (irq != level_) changes_.push_back({cycle, irq});
    level_ = irq;
  }
  bool level() const { return level_; }
  struct Change {
    uint64_t cycle;
    bool level;
  };
  const std::vector<Change>& changes() const { return changes_; }

 private:
  Checker* chk_;
  bool level_ = false;
  std::vector<Change> changes_;
};

}  // namespace bgtb
