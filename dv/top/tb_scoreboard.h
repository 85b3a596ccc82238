// Ring scoreboard: classifies every burst, checks ring addressing, compares records with the
// model and checks the record invariants that do not need the model
#pragma once

#include <functional>
#include <map>
#include <set>

#include "bg_model.h"
#include "tb_axi_mem.h"
#include "tb_ports.h"

namespace bgtb {

struct SlotExpect {
  unsigned pulses = 0;     // pulses per group (0: not checked)
  unsigned data_mask = 0;  // data pulses, left out of the accumulator
  bool data_accum = false;
};

struct SlotTrack {
  bool seen = false;
  uint16_t seq = 0;
  bool parity = false;
  int8_t cycle = 0;
  uint64_t records = 0;
  uint64_t slips = 0;
};

class Scoreboard {
 public:
  Scoreboard(Checker* chk, BgModel* model) : chk_(chk), model_(model) {}

  // Ring settings as software wrote them
  uint64_t ring_base = 0;
  unsigned ring_size = 0;
  bool compare_model = true;
  bool verbose = false;
  bool check_time = true;
  std::map<unsigned, SlotExpect> expect;
  // Time of day of strobe n (sec, ns); false when unknown
  std::function<bool(uint64_t n, BgTime* t)> strobe_time;
  std::function<uint64_t()> strobe_count;
  // Every written record, in ring order
  std::vector<BgRecord> written;
  std::vector<uint64_t> written_cycle;
  std::function<void(const BgRecord&, uint64_t cycle)> on_record;
  // Most slots whose records may stop being compared after an open cross-rate decision
  unsigned max_excused_slots = 0;

  uint64_t okay_count() const { return okay_; }  // expected RING_WR
  uint64_t err_drops() const { return err_drops_; }
  bool stopped() const { return stopped_; }
  const std::map<unsigned, SlotTrack>& slots() const { return slots_; }
  const std::set<unsigned>& excused_slots() const { return excused_; }
  uint64_t excused_records() const { return excused_records_; }

  // Software re-armed the writer (RING_CTRL write of 1 performed while stopped)
  void rearm(uint64_t bursts_seen) {
    stopped_ = false;
    rearm_after_ = bursts_seen;
  }
  void reset() {
    okay_ = 0;
    stopped_ = false;
    rearm_after_ = 0;
    pending_drops_ = 0;
    slots_.clear();
  }

  // Single slot in the ring: the "dropped before" flag can be checked exactly
  bool single_slot = true;
  uint64_t inferred_drops() const { return inferred_drops_; }

  void burst(const AxiBurst& b) {
    BgRecord r;
    for (int k = 0; k < 4; k++) r.beat[k] = b.beat[k];
    bool stale = stopped_ || b.index < rearm_after_;
    if (stale) cover("ring.stale_burst_dropped");
    if (stale || b.resp != 0) {
      // the record went out but the block drops it: it must still be the model's record
      err_drops_++;
      if (!stale) stopped_ = true;
      consume(r, b.b_cycle, false);
      pending_drops_++;
      return;
    }
    uint64_t expect_addr = ring_base + 32 * (okay_ & ((1ull << ring_size) - 1));
    if (b.addr != expect_addr) {
      char m[128];
      snprintf(m, sizeof m, "record %llu written at 0x%llx, ring slot is at 0x%llx",
               (unsigned long long)okay_, (unsigned long long)b.addr,
               (unsigned long long)expect_addr);
      chk_->fail(b.b_cycle, "ring", m);
    }
    okay_++;
    if (verbose) printf("record %llu: %s\n", (unsigned long long)okay_ - 1, r.str().c_str());
    written.push_back(r);
    written_cycle.push_back(b.b_cycle);
    consume(r, b.b_cycle, true);
    invariants(r, b.b_cycle);
    if (on_record) on_record(r, b.b_cycle);
  }

  // A record of the model's own stream, in a run without the block: kept and checked for the
  // invariants as a written one, with no ring address and no comparison
  void model_record(const BgRecord& r, uint64_t cycle) {
    okay_++;
    written.push_back(r);
    written_cycle.push_back(cycle);
    invariants(r, cycle);
    if (on_record) on_record(r, cycle);
  }

  void consume(const BgRecord& r, uint64_t cycle, bool written_ok) {
    if (!model_ || !compare_model) return;
    std::string why;
    if (excused_.count(r.slot())) {
      // the model's record of this group is taken off its queue and not compared
      model_->match_record(r, &why);
      excused_records_++;
      return;
    }
    // records of this slot that the model has ahead of this one were dropped by the block
    auto& q = model_->records();
    unsigned skip = 0;
    bool found = false;
    for (auto& e : q)
      if (e.slot() == r.slot() && e.type() == r.type()) {
        if (e.seq() == r.seq()) {
          found = true;
          break;
        }
        skip++;
      }
    if (found && skip) {
      cover("ring.records_dropped");
      unsigned left = skip;
      for (auto it = q.begin(); it != q.end() && left;)
        if (it->slot() == r.slot() && it->type() == r.type()) {
          it = q.erase(it);
          left--;
        } else {
          ++it;
        }
      inferred_drops_ += skip;
      pending_drops_ += skip;
    }
    if (written_ok) {
      bool f9 = r.flags() & BgRecord::kDroppedBefore;
      if (single_slot && pending_drops_ > 0 && !f9)
        chk_->fail(cycle, "record", "a record was dropped before this one and flag 9 is clear");
      if (single_slot && pending_drops_ == 0 && f9)
        chk_->fail(cycle, "record", "flag 9 set with no record dropped before it");
      if (f9) model_->note_drop();
      pending_drops_ = 0;
    }
    if (model_->match_record(r, &why)) return;
    if (open_decision(r)) {
      if (excused_.size() < max_excused_slots) {
        excused_.insert(r.slot());
        excused_records_++;
        cover("record.excused_open_xrate");
        printf("excused: slot %u from seq %u on, after an open cross-rate decision: %s\n", r.slot(), r.seq(),
               why.c_str());
        return;
      }
      why += " (after an open cross-rate decision, with " + std::to_string(excused_.size()) + " of at most " +
             std::to_string(max_excused_slots) + " slots excused)";
    }
    chk_->fail(cycle, "record", why + (written_ok ? "" : " (dropped burst)"));
  }

  // The model marked a window of this slot in this group or an earlier one as open, by its own
  // decision or under a slot that has differed since
  bool open_decision(const BgRecord& r) const {
    for (const auto& m : model_->open_marks())
      if (m.slot == r.slot() && uint16_t(r.seq() - m.seq) < 0x8000 && (m.via >= 32 || excused_.count(m.via)))
        return true;
    return false;
  }

  void invariants(const BgRecord& r, uint64_t cycle) {
    char m[200];
    if (r.type() != 0x01 && r.type() != 0x02) {
      snprintf(m, sizeof m, "record type 0x%02x", r.type());
      chk_->fail(cycle, "record", m);
      return;
    }
    if (r.type() != 0x01) return;
    unsigned s = r.slot();
    SlotTrack& t = slots_[s];
    bool start = r.flags() & BgRecord::kStart;
    bool dropped = r.flags() & BgRecord::kDroppedBefore;
    if (t.seen && !start) {
      // one record per group, in group order
      uint16_t want = uint16_t(t.seq + 1);
      if (r.seq() != want && !dropped) {
        snprintf(m, sizeof m, "slot %u sequence %u after %u", s, r.seq(), t.seq);
        chk_->fail(cycle, "order", m);
      }
      if (r.seq() == want && r.parity_b() == t.parity) {
        snprintf(m, sizeof m, "slot %u sequence %u repeats A/B parity %d", s, r.seq(), t.parity);
        chk_->fail(cycle, "order", m);
      }
      // the chosen cycle moves only with a slip event, and every slip moves it
      bool slip = r.flags() & BgRecord::kSlip;
      if (!dropped && (r.cycle() != t.cycle) != slip) {
        snprintf(m, sizeof m, "slot %u sequence %u cycle %d -> %d with slip flag %d", s, r.seq(),
                 t.cycle, r.cycle(), slip);
        chk_->fail(cycle, "cycle", m);
      }
    }
    if (r.flags() & BgRecord::kSlip) t.slips++;
    static const char* const names[13] = {"lock",       "slip",        "time_step", "cancelled",
                                          "notch_active", "late_update", "lost_data", "coast",
                                          "start",      "dropped_before", "adaptive", "fallback",
                                          "sig_switch"};
    for (int f = 0; f < 13; f++)
      if (r.flags() & (1u << f)) cover(std::string("record.flag.") + names[f]);
    if (r.blanked()) cover("record.blanked");
    if (r.lost()) cover("record.lost");
    // every window of the group accounted for exactly once
    auto e = expect.find(s);
    if (e != expect.end() && e->second.pulses) {
      unsigned total = r.accumulated() + r.blanked() + r.lost();
      unsigned data = __builtin_popcount(e->second.data_mask & ((1u << e->second.pulses) - 1));
      unsigned want = e->second.data_accum ? e->second.pulses : e->second.pulses - data;
      if (total != want) {
        snprintf(m, sizeof m, "slot %u sequence %u: %u accumulated + %u blanked + %u lost, %u windows",
                 s, r.seq(), r.accumulated(), r.blanked(), r.lost(), want);
        chk_->fail(cycle, "windows", m);
      }
    }
    // group time is the timestamp of sample floor(G), except in a group whose token found no
    // timestamp: time 0, every pulse lost, the lost-data and no-envelope flags
    const uint16_t untimed_flags = BgRecord::kLostData | BgRecord::kCoast;
    const bool untimed = r.time_ns() == 0 && r.time_sec() == 0 && (r.flags() & untimed_flags) == untimed_flags &&
                         r.accumulated() == 0 && r.blanked() == 0 && r.lost() > 0;
    if (untimed) cover("record.untimed");
    if (check_time && !untimed && strobe_time && strobe_count) {
      uint64_t now = strobe_count();
      if (now > 0) {
        uint64_t n = (now - 1) & ~0xFFFFull;
        n |= r.start_lo();
        if (n >= now) n -= 0x10000;
        BgTime ts;
        if (n < now && strobe_time(n, &ts)) {
          if (r.time_ns() != ts.ns || r.time_sec() != uint32_t(ts.sec)) {
            snprintf(m, sizeof m,
                     "slot %u sequence %u group time %u s %u ns, strobe %llu was at %u s %u ns", s,
                     r.seq(), r.time_sec(), r.time_ns(), (unsigned long long)n, uint32_t(ts.sec),
                     ts.ns);
            chk_->fail(cycle, "time", m);
          }
        }
      }
    }
    t.seen = true;
    t.seq = r.seq();
    t.parity = r.parity_b();
    t.cycle = r.cycle();
    t.records++;
  }

 private:
  Checker* chk_;
  BgModel* model_;
  uint64_t okay_ = 0;
  uint64_t err_drops_ = 0;
  bool stopped_ = false;
  uint64_t rearm_after_ = 0;
  uint64_t inferred_drops_ = 0, pending_drops_ = 0;
  std::map<unsigned, SlotTrack> slots_;
  std::set<unsigned> excused_;
  uint64_t excused_records_ = 0;
};

}  // namespace bgtb
