// Unit testbench of bg_null: stimulus, reference model and checks, one case per run

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_null.h"
#include "bg_null.h"
#include "verilated.h"

namespace {

constexpr unsigned kSpacing = 128;  // one beat per 128 cycles at DIV 32
constexpr unsigned kLatency = 400;  // publication after the block's last sample
constexpr unsigned kQuiet = 110;    // gate arrivals only this long after a beat, once its pops are done
constexpr unsigned kLead = 384;     // interval sent this many input samples before its first
constexpr unsigned kBurstSpacing = 57;  // beats of a front-end burst, four input samples per 57 cycles
constexpr unsigned kBurstMax = 64;      // beats in a burst at most
constexpr unsigned kSettle = 400;       // in burst mode, the unit has done every removal this long after a beat

std::string hex(uint64_t v) {
  char b[24];
  snprintf(b, sizeof b, "0x%llx", (unsigned long long)v);
  return b;
}

std::string describe(const BgNullMat& m) {
  char b[256];
  snprintf(b, sizeof b, "ident %d sat %d m_last %u k %u diag %u %u %u off (%d,%d) (%d,%d) (%d,%d)", m.ident, m.sat,
           m.m_last, m.k, m.diag[0], m.diag[1], m.diag[2], m.off[0].re, m.off[0].im, m.off[1].re, m.off[1].im,
           m.off[2].re, m.off[2].im);
  return b;
}

struct Pending {
  uint64_t accept;  // cycle of the block's last sample
  BgNullMat mat;
};

// Block end seen by the model: the stat_o the unit must show once its window has passed
struct Window {
  uint64_t accept;
  bool strobed = false;
  unsigned pub = 0, sat = 0, skip = 0;  // expected events
  unsigned seen_pub = 0, seen_sat = 0, seen_skip = 0;
  BgNullR rs{};
  bool exp_valid = false;
  int sm = 0;
  unsigned sr = 0;
  bool mat_valid = false;
  BgNullMat mat;
};

struct GateReq {
  unsigned slot;
  uint32_t first, last;
  uint64_t power;
};

// The gate's waiting entries per slot, kept from the unit section only to time the intervals the
// testbench sends; expected values come from the model
class GateMirror {
 public:
  static constexpr unsigned kSlots = 32;
  using Counts = std::array<uint8_t, kSlots>;

  void clear() {
    for (auto& q : first_) q.clear();
    removed_.fill(0);
  }
  // A third interval merges the two waiting ones, which keep the older first sample
  void arrive(unsigned slot, uint32_t first) {
    std::deque<uint32_t>& q = first_[slot % kSlots];
    if (q.size() >= 2) {
      q.pop_back();
      merges_++;
    }
    q.push_back(first);
  }
  // The entries that the sample of index m removes
  void sample(uint64_t m) {
    const uint32_t hi = uint32_t(4 * m) - 52;
    for (unsigned s = 0; s < kSlots; s++) {
      removed_[s] = 0;
      while (!first_[s].empty() && BgNull::le(first_[s].front(), hi)) {
        first_[s].pop_front();
        removed_[s]++;
      }
    }
  }
  unsigned count(unsigned slot) const { return unsigned(first_[slot % kSlots].size()); }
  unsigned total() const {
    unsigned n = 0;
    for (const auto& q : first_) n += unsigned(q.size());
    return n;
  }
  const Counts& removed() const { return removed_; }
  uint64_t merges() const { return merges_; }

 private:
  std::deque<uint32_t> first_[kSlots];
  Counts removed_{};
  uint64_t merges_ = 0;
};

class Bench {
 public:
  // Starts with a reset under the settings c
  Bench(const std::string& name, uint64_t seed, uint64_t max_cycles, const BgNullCfg& c)
      : name_(name), rng_(seed), max_cycles_(max_cycles), cfg_(c) {
    ctx_.randReset(2);
    ctx_.randSeed(int(seed));
    top_ = new Vtb_null(&ctx_);
    top_->bb_valid_i = 0;
    top_->gate_valid_i = 0;
    top_->bb_m_i = 0;
    top_->bb_re_i = 0;
    top_->bb_im_i = 0;
    top_->gate_slot_i = 0;
    top_->gate_first_i = 0;
    top_->gate_last_i = 0;
    top_->gate_power_i = 0;
    apply_cfg();
    top_->rst_ni = 0;
    top_->clk_i = 0;
    top_->eval();
    model_.reset(cfg_);
    for (int i = 0; i < 4; i++) step();
    top_->rst_ni = 1;
    top_->eval();
    for (int i = 0; i < 4; i++) step();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  std::mt19937_64& rng() { return rng_; }
  BgNull& model() { return model_; }
  const GateMirror& mirror() const { return mirror_; }
  const BgNullCfg& cfg() const { return cfg_; }
  uint64_t m() const { return m_; }
  uint64_t cycle() const { return cycle_; }
  void set_m(uint64_t m) { m_ = m; }
  // lets intervals arrive during the removals of a beat as well
  void set_early(bool on) { early_ = on; }
  unsigned early_sent() const { return early_sent_; }
  uint64_t excluded() const { return excluded_; }
  void set_gap(unsigned lo, unsigned hi) {
    gap_lo_ = lo;
    gap_hi_ = hi;
  }
  // Beats in bursts of 1 to 64, 57 cycles apart, each burst followed by idle cycles that keep one
  // beat per 128 cycles on average
  void set_burst(bool on) { burst_ = on; }
  bool in_burst() const { return burst_left_ > 0; }
  unsigned burst_beats() const { return burst_beats_; }

  // glb_i from the next edge on
  void set_cfg(const BgNullCfg& c) {
    cfg_ = c;
    apply_cfg();
    top_->eval();
  }

  // One beat with the next index, after its gap and the queued gate intervals. With at_accept the
  // settings change in the cycle the beat is accepted. Returns true when the beat ended a block.
  bool beat(const BgCplx16 x[3], const BgNullCfg* at_accept = nullptr) {
    if (burst_) return burst_beat(x, at_accept);
    const unsigned gap = gap_lo_ + unsigned(rng_() % (gap_hi_ - gap_lo_ + 1));
    const uint64_t due = last_accept_ == kNever ? cycle_ : last_accept_ + kSpacing + gap;
    while (cycle_ < due || !gates_.empty()) {
      if (!gates_.empty() && (quiet() || early_ok(gates_.front()))) send_gate();
      step();
    }
    return drive_beat(x, at_accept);
  }

  // A beat in burst mode. Intervals go out in the cycles before it whenever the outcome cannot
  // depend on the unit's timing, and never hold the beat back.
  bool burst_beat(const BgCplx16 x[3], const BgNullCfg* at_accept) {
    uint64_t due;
    if (last_accept_ == kNever) {
      due = cycle_;
      burst_left_ = 0;
    } else if (burst_left_ > 0) {
      due = last_accept_ + kBurstSpacing;
    } else {
      due = std::max(last_accept_ + kBurstSpacing, burst_start_ + uint64_t(burst_len_) * kSpacing);
    }
    while (cycle_ < due) {
      if (!gates_.empty() && burst_gate_ok(gates_.front())) send_gate();
      step();
    }
    if (burst_left_ == 0) {
      burst_len_ = unsigned(1 + rng_() % kBurstMax);
      burst_left_ = burst_len_;
      burst_start_ = cycle_;
    }
    burst_left_--;
    if (burst_left_ < burst_len_ - 1) burst_beats_++;
    return drive_beat(x, at_accept);
  }

  bool drive_beat(const BgCplx16 x[3], const BgNullCfg* at_accept) {
    if (at_accept) set_cfg(*at_accept);
    top_->bb_m_i = m_;
    uint64_t re = 0, im = 0;
    for (int c = 0; c < 3; c++) {
      re |= uint64_t(uint16_t(x[c].re)) << (16 * c);
      im |= uint64_t(uint16_t(x[c].im)) << (16 * c);
      x_[c] = x[c];
    }
    top_->bb_re_i = re;
    top_->bb_im_i = im;
    top_->bb_valid_i = 1;
    ended_ = false;
    step();
    m_++;
    return ended_;
  }

  void gate(unsigned slot, uint32_t first, uint32_t last, uint64_t power) {
    gates_.push_back(GateReq{slot, first, last, power});
  }
  size_t gates_queued() const { return gates_.size(); }

  void idle(unsigned n) {
    for (unsigned i = 0; i < n; i++) step();
  }

  // Reset for `cycles`, with glb_i changed to *during while it is asserted. The unit takes the
  // settings of the first cycle after it, and the next beat may come in that cycle.
  void reset(unsigned cycles, const BgNullCfg* during = nullptr) {
    idle(3);
    top_->rst_ni = 0;
    top_->eval();
    model_.reset(cfg_);
    take_cfg_ = true;
    pending_.clear();
    windows_.clear();
    gates_.clear();
    mirror_.clear();
    shown_ = BgNull::identity_marker();
    stat_known_ = false;
    last_accept_ = kNever;
    recent_.clear();
    burst_left_ = 0;
    burst_len_ = 0;
    resets_++;
    idle(cycles);
    if (during) set_cfg(*during);
    top_->rst_ni = 1;
    top_->eval();
  }

  // Lets every pending check run out, then reports
  int finish(const std::string& extra) {
    idle(kLatency + 8);
    if (!pending_.empty()) fail("publication of the block ending at cycle " + std::to_string(pending_.front().accept) +
                                " never came");
    printf("%s: %llu cycles, %u beats, %u block ends (%u skipped), %u publications compared, "
           "%u stat_o windows, longest publication latency %u cycles, %u resets, %u gate entries at most, "
           "%llu merges, %llu samples left out%s\n",
           name_.c_str(), (unsigned long long)cycle_, beats_, block_ends_, skips_, pubs_checked_, windows_checked_,
           max_latency_, resets_, max_waiting_, (unsigned long long)mirror_.merges(), (unsigned long long)excluded_,
           extra.c_str());
    if (pubs_checked_ == 0) fail("no publication was compared");
    if (fails_) {
      printf("FAIL %s: %u mismatches\n", name_.c_str(), fails_);
      return 1;
    }
    printf("PASS %s\n", name_.c_str());
    return 0;
  }

  void fail(const std::string& what) {
    if (fails_ < 20) printf("  cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    fails_++;
  }

  // Coverage of the case's purpose, counted from the model
  unsigned rb_sats = 0, x_lows = 0, m_clamps = 0, m_bounds = 0, sat_blocks = 0;
  unsigned mode_pubs[3] = {0, 0, 0};
  unsigned last_block_n = 0;

 private:
  static constexpr uint64_t kNever = ~uint64_t(0);

  // An entry of M exactly on the low end of its range, which is no clamp
  static bool on_bound(const BgNullAdj& a) {
    for (int i = 0; i < 3; i++)
      if (a.diag[i] == 0 || a.off[i].re == -32768 || a.off[i].im == -32768) return true;
    return false;
  }

  bool quiet() const { return last_accept_ == kNever || cycle_ >= last_accept_ + kQuiet; }

  void send_gate() {
    const GateReq g = gates_.front();
    gates_.pop_front();
    top_->gate_slot_i = g.slot;
    top_->gate_first_i = g.first;
    top_->gate_last_i = g.last;
    top_->gate_power_i = g.power;
    top_->gate_valid_i = 1;
  }

  // An interval that arrives while the unit may still hold entries of its slot that the model has
  // already removed would merge in the unit alone, so it waits unless the slot then has fewer
  // than two entries in the unit either way
  bool merge_safe(const GateReq& g, unsigned unremoved) const {
    return unremoved == 0 || mirror_.count(g.slot) + unremoved < 2;
  }

  // In burst mode beats can wait inside the unit, so it may still hold the entries that the model
  // removed for the beats of the last kSettle cycles. An interval goes out when the unit has
  // settled, or when it starts after the last beat sent and cannot merge in the unit alone.
  bool burst_gate_ok(const GateReq& g) {
    while (!recent_.empty() && cycle_ >= recent_.front().first + kSettle) recent_.pop_front();
    if (recent_.empty()) return true;
    unsigned unsettled = 0;
    for (const auto& r : recent_) unsettled += r.second[g.slot % GateMirror::kSlots];
    if (!merge_safe(g, unsettled)) return false;
    const uint32_t hi = uint32_t(4 * (m_ - 1)) - 52;
    return !BgNull::le(g.first, hi);
  }

  // An interval may also arrive while the unit removes the last beat's entries, when it starts
  // after that beat, as every interval under the lead does, and cannot merge in the unit alone.
  // Half of those cycles are taken, to spread the arrivals.
  bool early_ok(const GateReq& g) {
    if (!early_ || last_accept_ == kNever) return false;
    const uint32_t hi = uint32_t(4 * (m_ - 1)) - 52;
    if (BgNull::le(g.first, hi)) return false;
    if (!merge_safe(g, mirror_.removed()[g.slot % GateMirror::kSlots])) return false;
    if (rng_() & 1) return false;
    early_sent_++;
    return true;
  }

  void apply_cfg() {
    top_->mode_i = cfg_.mode & 3;
    top_->b_i = cfg_.b & 31;
    top_->shift_i = cfg_.shift & 15;
    top_->l_i = cfg_.l & 15;
    top_->den_e_i = cfg_.den_e & 63;
    top_->k_i = cfg_.k & 15;
    top_->min_i = cfg_.min & 0x1FFFF;
    top_->gate_en_i = cfg_.gate_en;
    top_->thresh_i = cfg_.thresh & 0xFFFF;
    top_->tail_i = cfg_.tail & 0xFFF;
  }

  // Matrix from one set of packed port vectors
  static BgNullMat unpack(bool ident, bool sat, uint32_t m_last, unsigned k, uint64_t diag, uint64_t off_re,
                          uint64_t off_im) {
    BgNullMat m;
    m.ident = ident;
    m.sat = sat;
    m.m_last = m_last;
    m.k = k;
    for (int c = 0; c < 3; c++) {
      m.diag[c] = uint16_t(diag >> (16 * c));
      m.off[c].re = int16_t(uint16_t(off_re >> (16 * c)));
      m.off[c].im = int16_t(uint16_t(off_im >> (16 * c)));
    }
    return m;
  }

  BgNullMat read_mat() const {
    return unpack(top_->mat_ident_o, top_->mat_sat_o, top_->mat_m_last_o, top_->mat_k_o, top_->mat_diag_o,
                  top_->mat_off_re_o, top_->mat_off_im_o);
  }

  BgNullMat read_stat_mat() const {
    return unpack(top_->stat_ident_o, top_->stat_sat_o, top_->stat_m_last_o, top_->stat_k_o, top_->stat_diag_o,
                  top_->stat_off_re_o, top_->stat_off_im_o);
  }

  void accept_beat() {
    model_.set_cfg(cfg_);
    const unsigned mode = model_.cfg().mode;
    BgNullEnd e;
    const bool end = model_.sample(m_, x_, &e);
    beats_++;
    if (model_.last_excluded()) excluded_++;
    last_accept_ = cycle_;
    mirror_.sample(m_);
    recent_.push_back({cycle_, mirror_.removed()});
    if (!end) return;
    ended_ = true;
    block_ends_++;
    last_block_n = e.n;
    Window w;
    w.accept = cycle_;
    w.pub = e.published;
    w.sat = e.sat;
    w.skip = e.skipped;
    w.rs = model_.rs();
    w.exp_valid = model_.exp_valid();
    w.sm = model_.sm();
    w.sr = model_.sr();
    w.mat_valid = model_.published_since_reset();
    w.mat = model_.mat();
    windows_.push_back(w);
    if (e.skipped) skips_++;
    if (e.rb_sat) rb_sats++;
    if (!e.skipped && e.adj.x_low) x_lows++;
    if (!e.skipped && e.adj.sat && !e.adj.x_low) m_clamps++;
    if (!e.skipped && !e.adj.sat && on_bound(e.adj)) m_bounds++;
    if (e.sat) sat_blocks++;
    if (e.published) {
      pending_.push_back(Pending{cycle_, e.mat});
      mode_pubs[mode % 3]++;
    }
  }

  void step() {
    top_->clk_i = 1;
    top_->eval();
    if (top_->rst_ni) {
      if (take_cfg_) model_.reset(cfg_);
      take_cfg_ = false;
      if (top_->gate_valid_i) {
        model_.gate(top_->gate_slot_i, top_->gate_first_i, top_->gate_last_i, top_->gate_power_i);
        mirror_.arrive(top_->gate_slot_i, top_->gate_first_i);
      }
      if (top_->bb_valid_i) accept_beat();
      if (mirror_.total() > max_waiting_) max_waiting_ = mirror_.total();
    }
    check();
    top_->clk_i = 0;
    top_->bb_valid_i = 0;
    top_->gate_valid_i = 0;
    top_->eval();
    cycle_++;
    if (cycle_ > max_cycles_) {
      printf("FAIL %s: cycle watchdog at %llu cycles\n", name_.c_str(), (unsigned long long)cycle_);
      exit(1);
    }
  }

  void check_mat_hold(const BgNullMat& got) {
    if (got == shown_) return;
    BgNullMat k_free = got;
    k_free.k = shown_.k;
    if (!published_since_reset_ && k_free == shown_) {
      // the identity marker of reset with another k: reported once per reset
      if (!reset_k_reported_) fail("mat_o after reset has k " + std::to_string(got.k) + ", expected 0");
      reset_k_reported_ = true;
      return;
    }
    if (hold_fails_++ < 5) fail("mat_o between strobes: " + describe(got) + ", expected " + describe(shown_));
  }

  void check() {
    const BgNullMat got = read_mat();
    if (!top_->rst_ni) {
      if (top_->gate_valid_i) fail("testbench: gate_valid_i in reset");
      published_since_reset_ = false;
      reset_k_reported_ = false;
      if (top_->mat_valid_o) fail("mat_valid_o in reset");
      if (top_->stat_pub_evt_o || top_->stat_sat_evt_o || top_->stat_skip_evt_o) fail("stat_o event in reset");
      check_mat_hold(got);
      return;
    }

    // publications
    if (top_->mat_valid_o) {
      if (pending_.empty()) {
        fail("publication with none due: " + describe(got));
      } else {
        const Pending p = pending_.front();
        pending_.pop_front();
        const uint64_t latency = cycle_ - p.accept;
        if (latency > max_latency_) max_latency_ = unsigned(latency);
        if (latency > kLatency) fail("publication " + std::to_string(latency) + " cycles after its last sample");
        if (got != p.mat) fail("publication " + describe(got) + ", expected " + describe(p.mat));
        pubs_checked_++;
        shown_ = p.mat;
        published_since_reset_ = true;
      }
    } else {
      check_mat_hold(got);
      if (!pending_.empty() && cycle_ > pending_.front().accept + kLatency) {
        fail("no publication within " + std::to_string(kLatency) + " cycles of the block ending at m_last " +
             std::to_string(pending_.front().mat.m_last));
        shown_ = pending_.front().mat;
        published_since_reset_ = true;
        pending_.pop_front();
      }
    }

    // events and stat_o: Rs, the exponents and mat change in the cycle of mat_valid_o, with
    // sat_evt and pub_evt; skip_evt comes within the window of a skipped block
    const bool pub = top_->stat_pub_evt_o, sat = top_->stat_sat_evt_o, skip = top_->stat_skip_evt_o;
    Window* open = nullptr;
    for (auto& w : windows_)
      if (cycle_ > w.accept && cycle_ <= w.accept + kLatency) open = &w;
    if (open) {
      open->seen_pub += pub;
      open->seen_sat += sat;
      open->seen_skip += skip;
      if (top_->mat_valid_o && open->pub) {
        open->strobed = true;
        if (pub != 1 || sat != open->sat)
          fail(std::string("events with the strobe: pub_evt ") + (pub ? "1" : "0") + " sat_evt " + (sat ? "1" : "0") +
               ", expected 1 " + (open->sat ? "1" : "0"));
        stat_ = *open;
        stat_known_ = true;
      } else if ((pub || sat) && open->pub) {
        fail(std::string("pub_evt or sat_evt outside the strobe cycle"));
      }
    } else if (pub || sat || skip) {
      fail(std::string("stat_o event outside a block end:") + (pub ? " pub_evt" : "") + (sat ? " sat_evt" : "") +
           (skip ? " skip_evt" : ""));
    }
    while (!windows_.empty() && cycle_ > windows_.front().accept + kLatency) {
      const Window w = windows_.front();
      windows_.pop_front();
      if (w.seen_pub != w.pub || w.seen_sat != w.sat || w.seen_skip != w.skip) {
        fail("events of the block end at cycle " + std::to_string(w.accept) + ": pub " + std::to_string(w.seen_pub) +
             " sat " + std::to_string(w.seen_sat) + " skip " + std::to_string(w.seen_skip) + ", expected " +
             std::to_string(w.pub) + " " + std::to_string(w.sat) + " " + std::to_string(w.skip));
      }
      // a skipped block leaves stat_o as it was, which its snapshot holds too
      stat_ = w;
      stat_known_ = true;
      windows_checked_++;
    }
    if (stat_known_) check_stat();
  }

  void check_stat() {
    std::string diff;
    for (int i = 0; i < 9; i++) {
      const uint32_t got = top_->stat_r_o[i];
      if (got != uint32_t(stat_.rs[i]))
        diff += " r[" + std::to_string(i) + "] " + hex(got) + " (expected " + hex(uint32_t(stat_.rs[i])) + ")";
    }
    if (stat_.exp_valid) {
      if (top_->stat_m_exp_o != (unsigned(stat_.sm) & 63))
        diff += " m_exp " + std::to_string(top_->stat_m_exp_o) + " (expected " + std::to_string(stat_.sm & 63) + ")";
      if (top_->stat_r_exp_o != stat_.sr)
        diff += " r_exp " + std::to_string(top_->stat_r_exp_o) + " (expected " + std::to_string(stat_.sr) + ")";
    }
    if (stat_.mat_valid) {
      const BgNullMat got = read_stat_mat();
      if (got != stat_.mat) diff += " mat " + describe(got) + " (expected " + describe(stat_.mat) + ")";
    }
    if (!diff.empty() && stat_fails_++ < 5) fail("stat_o after the block end at cycle " + std::to_string(stat_.accept) + ":" + diff);
  }

  std::string name_;
  std::mt19937_64 rng_;
  uint64_t max_cycles_;
  VerilatedContext ctx_;
  Vtb_null* top_ = nullptr;
  BgNull model_;
  BgNullCfg cfg_;
  uint64_t cycle_ = 0;
  uint64_t m_ = 0;
  uint64_t last_accept_ = kNever;
  unsigned gap_lo_ = 0, gap_hi_ = 16;
  bool early_ = false;
  unsigned early_sent_ = 0;
  bool burst_ = false;
  unsigned burst_left_ = 0, burst_len_ = 0, burst_beats_ = 0;
  uint64_t burst_start_ = 0;
  std::deque<std::pair<uint64_t, GateMirror::Counts>> recent_;
  GateMirror mirror_;
  BgCplx16 x_[3];
  bool ended_ = false;
  std::deque<GateReq> gates_;
  std::deque<Pending> pending_;
  std::deque<Window> windows_;
  Window stat_;
  bool stat_known_ = false;
  bool take_cfg_ = false;
  BgNullMat shown_;
  bool published_since_reset_ = false;
  bool reset_k_reported_ = false;
  unsigned fails_ = 0, hold_fails_ = 0, stat_fails_ = 0;
  unsigned beats_ = 0, block_ends_ = 0, skips_ = 0, pubs_checked_ = 0, windows_checked_ = 0;
  unsigned max_latency_ = 0, resets_ = 0, max_waiting_ = 0;
  uint64_t excluded_ = 0;
};

// ---------------------------------------------------------------------------------------------
// Stimulus

// A direction 30 dB (or inr_db) above white noise of sigma per part on every channel
struct Scene {
  double a_re[3], a_im[3];
  double amp, sigma;
  std::normal_distribution<double> n{0.0, 1.0};
  Scene(std::mt19937_64& r, double sigma_, double inr_db) : sigma(sigma_) {
    double norm = 0;
    for (int c = 0; c < 3; c++) {
      a_re[c] = n(r);
      a_im[c] = n(r);
      norm += a_re[c] * a_re[c] + a_im[c] * a_im[c];
    }
    for (int c = 0; c < 3; c++) {
      a_re[c] /= std::sqrt(norm);
      a_im[c] /= std::sqrt(norm);
    }
    amp = sigma * std::sqrt(3.0) * std::pow(10.0, inr_db / 20.0);
  }
  static int16_t q(double v) { return int16_t(std::lround(std::fmax(-32768.0, std::fmin(32767.0, v)))); }
  void next(std::mt19937_64& r, BgCplx16 x[3]) {
    const double gr = n(r) * amp / std::sqrt(2.0), gi = n(r) * amp / std::sqrt(2.0);
    for (int c = 0; c < 3; c++) {
      x[c].re = q(gr * a_re[c] - gi * a_im[c] + sigma * n(r));
      x[c].im = q(gr * a_im[c] + gi * a_re[c] + sigma * n(r));
    }
  }
};

// Pulse intervals of up to 32 slots, each sent kLead input samples before its first sample. A
// stream of groups has `pulses` intervals `period` apart and starts a group every `gri` samples.
struct Slots {
  struct Slot {
    unsigned slot;
    uint32_t next;
    unsigned period, length;
    uint64_t power;
    unsigned pulses = 0, gri = 0, pulse = 0;
  };
  std::vector<Slot> slots;
  uint64_t sent = 0;
  void add(uint32_t first, unsigned period, unsigned length, uint64_t power) {
    slots.push_back(Slot{unsigned(slots.size() % 32), first, period, length, power});
  }
  void add_on(unsigned slot, uint32_t first, unsigned period, unsigned length, uint64_t power) {
    slots.push_back(Slot{slot, first, period, length, power});
  }
  void add_groups(unsigned slot, uint32_t first, unsigned spacing, unsigned pulses, unsigned gri, unsigned length,
                  uint64_t power) {
    slots.push_back(Slot{slot, first, spacing, length, power, pulses, gri, 0});
  }
  // Queue every interval whose lead time has come by sample m, at most `most` of each stream
  void pump(Bench& b, uint64_t m, unsigned tail_spread = 0, unsigned most = ~0u) {
    const uint32_t now = uint32_t(4 * m);
    for (Slot& x : slots) {
      unsigned n = 0;
      while (n < most && BgNull::le(x.next, now + kLead)) {
        const unsigned spread = tail_spread ? unsigned(b.rng()() % tail_spread) : 0;
        b.gate(x.slot, x.next, x.next + x.length + spread, x.power);
        n++;
        sent++;
        if (x.pulses != 0 && ++x.pulse == x.pulses) {
          x.next += x.gri - (x.pulses - 1) * x.period;
          x.pulse = 0;
        } else {
          x.next += x.period;
        }
      }
    }
  }
  // Intervals whose lead time has come by sample m but that were not sent
  unsigned overdue(uint64_t m) const {
    unsigned n = 0;
    for (const Slot& x : slots) n += BgNull::le(x.next, uint32_t(4 * m) + kLead);
    return n;
  }
};

BgCplx16 cplx(int re, int im) {
  BgCplx16 c;
  c.re = int16_t(re);
  c.im = int16_t(im);
  return c;
}

BgNullCfg run_cfg(unsigned b = 8) {
  BgNullCfg c;
  c.mode = 1;
  c.b = b;
  return c;
}

unsigned uniform(std::mt19937_64& r, unsigned lo, unsigned hi) { return lo + unsigned(r() % (hi - lo + 1)); }

// Random settings of every field the unit reads
BgNullCfg random_cfg(std::mt19937_64& r, unsigned bmax = 10) {
  BgNullCfg c;
  c.mode = uniform(r, 0, 2);
  c.b = uniform(r, 8, bmax);
  c.shift = uniform(r, 0, 15);
  c.l = uniform(r, 0, 15);
  c.den_e = uniform(r, 0, 63);
  c.k = uniform(r, 0, 15);
  c.min = (r() % 8 == 0) ? uniform(r, 0, 0x1FFFF) : uniform(r, 0, 200);
  c.gate_en = r() & 1;
  c.thresh = uniform(r, 0, 0xFFFF);
  c.tail = (r() % 4 == 0) ? uniform(r, 0, 0xFFF) : uniform(r, 0, 64);
  return c;
}

// Runs beats of the scene until `blocks` block ends, pumping the slots
void run_blocks(Bench& b, Scene& s, Slots* slots, unsigned blocks,
                const std::function<void(unsigned beat_in_block)>& each = nullptr) {
  unsigned ends = 0, in_block = 0;
  while (ends < blocks) {
    if (slots) slots->pump(b, b.m());
    if (each) each(in_block);
    BgCplx16 x[3];
    s.next(b.rng(), x);
    in_block++;
    if (b.beat(x)) {
      ends++;
      in_block = 0;
    }
  }
}

// Index of the last sample of the block that sample m belongs to under B
uint64_t block_last(uint64_t m, unsigned b) { return m | ((uint64_t(1) << b) - 1); }

// ---------------------------------------------------------------------------------------------
// Cases

int case_random(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 4000;
  c.tail = 40;
  Bench b(label, seed, 3000000, c);
  b.set_gap(0, 60);
  b.set_early(true);
  b.set_m((uint64_t(1) << 30) - 700);  // the input index 4m wraps in the run
  Scene s(b.rng(), 300.0, 30.0);
  Slots slots;
  for (unsigned k = 0; k < 8; k++)
    slots.add(uint32_t(4 * b.m()) + 200 * k, 1000 + 37 * k, 60 + 10 * k, (k & 1) ? 2000000 : 500000);
  run_blocks(b, s, &slots, 14);
  if (b.early_sent() == 0) b.fail("testbench: no interval arrived during removals");
  if (b.excluded() == 0) b.fail("testbench: the gate left no sample out");
  return b.finish(", " + std::to_string(slots.sent) + " intervals, " + std::to_string(b.early_sent()) +
                  " of them during removals");
}

int case_modes(uint64_t seed, const std::string& label) {
  Bench b(label, seed, 6000000, run_cfg(8));
  b.set_gap(0, 30);
  Scene s(b.rng(), 200.0, 25.0);
  unsigned at_accept = 0, after = 0;
  for (unsigned blk = 0; blk < 30; blk++) {
    const uint64_t last = block_last(b.m(), b.model().cfg().b);
    // 0: with the block's last sample, 1: in the cycle after it, else anywhere in the block
    const unsigned how = uniform(b.rng(), 0, 3);
    const uint64_t when = how <= 1 ? last : b.m() + b.rng()() % (last - b.m() + 1);
    BgNullCfg next = b.cfg();
    next.mode = uniform(b.rng(), 0, 2);
    next.k = uniform(b.rng(), 0, 15);
    while (true) {
      BgCplx16 x[3];
      s.next(b.rng(), x);
      const uint64_t m = b.m();
      if (m == when && how == 0) {
        b.beat(x, &next);  // in the cycle of the block's last sample: taken now
        at_accept++;
      } else {
        b.beat(x);
        if (m == when) {
          b.set_cfg(next);  // one cycle after acceptance, or mid-block
          if (m == last) after++;
        }
      }
      if (m == last) break;
    }
  }
  for (int i = 0; i < 3; i++)
    if (b.mode_pubs[i] == 0) b.fail("no publication in mode " + std::to_string(i));
  return b.finish(", " + std::to_string(at_accept) + " changes with the last sample, " + std::to_string(after) +
                  " in the cycle after it, publications OFF " + std::to_string(b.mode_pubs[0]) + " RUN " +
                  std::to_string(b.mode_pubs[1]) + " HOLD " + std::to_string(b.mode_pubs[2]));
}

int case_settings(uint64_t seed, const std::string& label) {
  Bench b(label, seed, 12000000, run_cfg(8));
  b.set_gap(0, 20);
  Scene s(b.rng(), 400.0, 20.0);
  Slots slots;
  for (unsigned k = 0; k < 6; k++)
    slots.add(uint32_t(4 * b.m()) + 300 * k, 800 + 53 * k, 40 + 30 * k, uint64_t(1) << (10 + 4 * k));
  unsigned changes = 0;
  for (unsigned blk = 0; blk < 28; blk++) {
    const uint64_t last = block_last(b.m(), b.model().cfg().b);
    const unsigned how = uniform(b.rng(), 0, 3);
    const uint64_t when = how == 0 ? last : b.m() + b.rng()() % (last - b.m() + 1);
    BgNullCfg next = random_cfg(b.rng());
    while (true) {
      slots.pump(b, b.m(), 64);
      BgCplx16 x[3];
      s.next(b.rng(), x);
      const uint64_t m = b.m();
      if (m == when && how == 0) {
        b.beat(x, &next);
      } else {
        b.beat(x);
        if (m == when) b.set_cfg(next);
      }
      if (m == when) changes++;
      if (m == last) break;
    }
  }
  return b.finish(", " + std::to_string(changes) + " setting changes, " + std::to_string(b.sat_blocks) +
                  " saturated blocks");
}

int case_reset(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 100;
  c.tail = 20;
  c.min = 16;
  Bench b(label, seed, 6000000, c);
  b.set_gap(0, 20);
  Scene s(b.rng(), 300.0, 30.0);
  Slots slots;
  for (unsigned k = 0; k < 4; k++) slots.add(uint32_t(4 * b.m()) + 500 * k, 1200 + 77 * k, 100, 1000000);
  unsigned first_cycle = 0;
  for (unsigned r = 0; r < 12; r++) {
    run_blocks(b, s, &slots, 1 + r % 2);
    // where the reset falls: mid-block, while a publication is due, or just before a block end
    const unsigned where = r % 3;
    const uint64_t last = block_last(b.m(), b.model().cfg().b);
    uint64_t stop = b.m() + b.rng()() % (last - b.m());
    if (where == 2) stop = last - 1;
    if (where == 1) stop = b.m();
    while (b.m() < stop) {
      slots.pump(b, b.m());
      BgCplx16 x[3];
      s.next(b.rng(), x);
      b.beat(x);
    }
    if (where == 1) b.idle(uniform(b.rng(), 0, 200));
    // new settings while reset is asserted, in the first cycle after it (both taken at reset),
    // or in the second (taken at the first block end)
    BgNullCfg next = random_cfg(b.rng(), 9);
    next.min = uniform(b.rng(), 0, 100);
    const unsigned change = (r / 2) % 3;
    b.reset(uniform(b.rng(), 1, 5), change == 0 ? &next : nullptr);
    if (change == 1) b.set_cfg(next);
    // the index carries on, or jumps as a new front end would give it
    if (r % 2) b.set_m(b.m() + b.rng()() % 1000);
    slots.slots.clear();
    for (unsigned k = 0; k < 4; k++) slots.add(uint32_t(4 * b.m()) + 500 * k, 1200 + 77 * k, 100, 1000000);
    if (r % 4 == 1) {
      // an interval in the first cycle after reset, then the beat
      slots.pump(b, b.m());
    }
    BgCplx16 x[3];
    s.next(b.rng(), x);
    b.beat(x);  // in the first cycle after reset, or right after the interval
    first_cycle++;
    if (change == 2) b.set_cfg(next);
  }
  run_blocks(b, s, &slots, 2);
  return b.finish(", " + std::to_string(first_cycle) + " beats in the first cycle after reset");
}

int case_sat(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.min = 0;
  c.shift = 0;
  Bench b(label, seed, 12000000, c);
  b.set_gap(0, 10);
  BgCplx16 x[3];
  auto block_of = [&](const std::function<void(uint64_t, BgCplx16*)>& gen) {
    while (true) {
      gen(b.m(), x);
      if (b.beat(x)) break;
    }
  };
  std::mt19937_64& r = b.rng();
  for (unsigned round = 0; round < 4; round++) {
    // full scale: Rb clamps
    block_of([](uint64_t, BgCplx16* v) {
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(-32768, -32768);
    });
    // full scale on one channel only, the others random
    block_of([&](uint64_t, BgCplx16* v) {
      v[0] = cplx(-32768, -32768);
      for (int ch = 1; ch < 3; ch++) v[ch] = cplx(int(r() % 65536) - 32768, int(r() % 65536) - 32768);
    });
    // zero input: X = 0
    block_of([](uint64_t, BgCplx16* v) {
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(0, 0);
    });
    // negative correlations only, in units: X < 0
    block_of([&](uint64_t m, BgCplx16* v) {
      const unsigned k = unsigned(m & 255);
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(0, 0);
      if (k == 1) v[0] = cplx(1, 0), v[1] = cplx(-1, 0);
      if (k == 2) v[0] = cplx(1, 0), v[2] = cplx(-1, 0);
      if (k == 3) v[1] = cplx(1, 0), v[2] = cplx(-1, 0);
    });
    // small rank-one samples: the block mean's floor leaves the matrix indefinite, so X <= 0 or
    // M clamps, with the least loading
    c.l = 15;
    b.set_cfg(c);
    for (unsigned k = 0; k < 6; k++) {
      block_of([&](uint64_t, BgCplx16* v) {
        const int g = int(r() % 15) - 7, h = int(r() % 5) - 2;
        v[0] = cplx(g, 0);
        v[1] = cplx(2 * g, h == 0 ? 0 : g);
        v[2] = cplx(3 * g, -g);
      });
    }
    // a strong rank-one signal with the least loading
    Scene one(r, 0.0, 0.0);
    one.amp = 20000;
    block_of([&](uint64_t, BgCplx16* v) { one.next(r, v); });
    // one channel alone with the least loading: C_00 is about 2^-15 of X, so M_00 floors to
    // exactly 0, the low end of its range, and M is not saturated
    for (unsigned k = 0; k < 2; k++) {
      const int a = int(12000 + r() % 8000);
      block_of([&](uint64_t, BgCplx16* v) {
        v[0] = cplx(a, -a / 2);
        v[1] = cplx(0, 0);
        v[2] = cplx(0, 0);
      });
    }
    c.l = 8;
    b.set_cfg(c);
    // HOLD after saturated blocks keeps the last publication
    BgNullCfg hold = c;
    hold.mode = 2;
    b.set_cfg(hold);
    block_of([](uint64_t, BgCplx16* v) {
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(-32768, -32768);
    });
    block_of([](uint64_t, BgCplx16* v) {
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(0, 0);
    });
    b.set_cfg(c);
    block_of([](uint64_t, BgCplx16* v) {
      for (int ch = 0; ch < 3; ch++) v[ch] = cplx(0, 0);
    });
  }
  if (!b.rb_sats) b.fail("no block saturated Rb");
  if (!b.x_lows) b.fail("no block had X <= 0");
  if (!b.m_clamps) b.fail("no block clamped M with X > 0");
  if (!b.m_bounds) b.fail("no block put an entry of M on the low end of its range without a clamp");
  return b.finish(", " + std::to_string(b.rb_sats) + " with Rb clamped, " + std::to_string(b.x_lows) +
                  " with X <= 0, " + std::to_string(b.m_clamps) + " with M clamped, " +
                  std::to_string(b.m_bounds) + " with an entry of M on its bound");
}

int case_short(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 1000;
  c.tail = 100;
  c.min = 128;
  Bench b(label, seed, 8000000, c);
  b.set_gap(0, 10);
  Scene s(b.rng(), 300.0, 20.0);
  // one strong slot covers about 70 % of the input samples, a weak one every sample
  Slots slots;
  slots.add(uint32_t(4 * b.m()) + 100, 1000, 600, 1000000);
  slots.add(uint32_t(4 * b.m()) + 50, 500, 400, 1000);
  for (unsigned blk = 0; blk < 12; blk++) {
    if (blk == 4) {
      c.thresh = 0xFFFF;  // the strong slot turns weak: the blocks are taken
      b.set_cfg(c);
    }
    if (blk == 6) {
      c.gate_en = false;
      c.min = 300;  // above the block
      b.set_cfg(c);
    }
    if (blk == 8 || blk == 10) {
      c.mode = blk == 8 ? 2 : 0;  // HOLD and OFF still publish at a skipped block
      b.set_cfg(c);
    }
    run_blocks(b, s, &slots, 1);
  }
  const uint64_t skips = b.model().skip_count(), pubs = b.model().pub_count();
  if (skips < 7 || pubs < 2)
    b.fail("testbench: " + std::to_string(skips) + " blocks skipped and " + std::to_string(pubs) +
           " published, expected at least 7 and 2");
  // a short first block after reset, MIN above it
  c.mode = 1;
  c.min = 100;
  b.set_cfg(c);
  b.idle(20);
  while (b.m() % 256 != 200) {
    BgCplx16 x[3];
    s.next(b.rng(), x);
    b.beat(x);
  }
  b.reset(2);
  slots.slots.clear();
  run_blocks(b, s, nullptr, 2);
  if (b.last_block_n != 256) b.fail("testbench: the block after the short one took " + std::to_string(b.last_block_n));
  return b.finish(", " + std::to_string(skips) + " blocks skipped before the reset");
}

int case_merge(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 3000;
  c.tail = 8;
  c.min = 0;
  Bench b(label, seed, 6000000, c);
  b.set_gap(0, 12);
  b.set_early(true);
  Scene s(b.rng(), 300.0, 20.0);
  // 32 slots, two or three intervals each within the lead and the spread below, so that most
  // arrivals meet two waiting entries of their slot and merge them
  Slots slots;
  // powers on both sides of THRESH 3000 and of THRESH 0, and up to the 33-bit limit
  const uint64_t powers[4] = {3000 * 256, 3000 * 256 + 1, 0, 1};
  for (unsigned k = 0; k < 32; k++) {
    const uint64_t power = k < 16 ? powers[k % 4] : (b.rng()() & ((uint64_t(1) << 33) - 1)) >> (k % 12);
    slots.add(uint32_t(4 * b.m()) + 7 * k, 200 + (k % 5), 20 + k, power);
  }
  unsigned full = 0;
  for (unsigned blk = 0; blk < 6; blk++) {
    unsigned ends = 0;
    while (ends == 0) {
      slots.pump(b, b.m() + 40);  // a longer lead than the scheduler's, to bring a third interval
      if (b.mirror().total() == 2 * GateMirror::kSlots) full++;
      BgCplx16 x[3];
      s.next(b.rng(), x);
      ends += b.beat(x);
    }
    if (blk == 2) {
      c.thresh = 0;
      b.set_cfg(c);
    }
  }
  if (b.mirror().merges() < 100) b.fail("testbench: only " + std::to_string(b.mirror().merges()) + " merges");
  if (full == 0) b.fail("testbench: the gate never held two entries of every slot");
  return b.finish(", " + std::to_string(slots.sent) + " intervals from 32 slots, " + std::to_string(b.early_sent()) +
                  " during removals, " + std::to_string(full) + " beats with 64 entries waiting");
}

// Pauses of the scheduler: 32 slots of 16 pulses 320 samples apart, whose intervals are held back
// for a pause and then released at one per input sample and slot, most of them for samples already
// passed, as the scheduler does when SCHED_EN is set again
int case_pause(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 3000;
  c.min = 0;
  Bench b(label, seed, 40000000, c);
  b.set_gap(0, 8);
  b.set_m((uint64_t(1) << 30) - 5000);  // the input index 4m wraps in the run
  Scene s(b.rng(), 300.0, 20.0);
  Slots slots;
  for (unsigned k = 0; k < 32; k++) {
    const uint64_t power = (k % 3 == 0) ? 3000 * 256 : 3000 * 256 + 1 + 1000 * k;
    slots.add_groups(k, uint32_t(4 * b.m()) + 1000 + 211 * k, 320, 16, 6800, 255, power);
  }
  const unsigned pauses[6] = {450, 500, 900, 1500, 3000, 7000};
  const unsigned tails[6] = {0, 400, 8, 100, 0, 64};
  unsigned released = 0;
  for (unsigned r = 0; r < 6; r++) {
    c.tail = tails[r];
    b.set_cfg(c);
    run_blocks(b, s, &slots, 2 + r % 3);
    // the pause: samples go on, no interval is sent
    for (unsigned n = 0; n < pauses[r] / 4; n++) {
      BgCplx16 x[3];
      s.next(b.rng(), x);
      b.beat(x);
    }
    // the release: up to four intervals per slot and beat, until the slots have caught up
    while (slots.overdue(b.m()) != 0) {
      const uint64_t before = slots.sent;
      slots.pump(b, b.m(), 0, 4);
      released += unsigned(slots.sent - before);
      BgCplx16 x[3];
      s.next(b.rng(), x);
      b.beat(x);
    }
  }
  run_blocks(b, s, &slots, 2);
  if (b.mirror().merges() == 0) b.fail("testbench: no interval merged");
  return b.finish(", " + std::to_string(slots.sent) + " intervals, " + std::to_string(released) +
                  " released after pauses of 450 to 7,000 samples");
}

int case_gate(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 3000;
  c.min = 0;
  Bench b(label, seed, 6000000, c);
  b.set_gap(0, 20);
  Scene s(b.rng(), 300.0, 20.0);
  // intervals that never overlap, with powers on both sides of each threshold below
  Slots slots;
  const uint64_t powers[6] = {3000 * 256, 3000 * 256 + 1, 0, 1, 65535 * 256, (uint64_t(1) << 33) - 1};
  for (unsigned k = 0; k < 6; k++) slots.add(uint32_t(4 * b.m()) + 1000 + 400 * k, 2400, 100 + 13 * k, powers[k]);
  const unsigned thresh[4] = {3000, 0, 65535, 3000};
  const unsigned tail[4] = {0, 4095, 7, 1};
  for (unsigned phase = 0; phase < 4; phase++) {
    c.thresh = thresh[phase];
    c.tail = tail[phase];
    b.set_cfg(c);
    run_blocks(b, s, &slots, 3);
  }
  // GATE_EN changed with the block's last sample, while an interval leaves the FIFO at that sample:
  // the block's own settings decide whether it is strong
  c.tail = 0;
  slots.slots.clear();
  for (unsigned k = 0; k < 8; k++) {
    while (b.m() % 256 != 100) {
      BgCplx16 x[3];
      s.next(b.rng(), x);
      b.beat(x);
    }
    const uint64_t last = block_last(b.m(), 8);
    b.gate(k, uint32_t(4 * last) - 52, uint32_t(4 * last) + 200, 1000000);
    while (b.m() < last) {
      BgCplx16 x[3];
      s.next(b.rng(), x);
      b.beat(x);
    }
    c.gate_en = !c.gate_en;
    BgCplx16 x[3];
    s.next(b.rng(), x);
    b.beat(x, &c);
  }
  run_blocks(b, s, nullptr, 1);
  if (b.excluded() == 0) b.fail("testbench: the gate left no sample out");
  return b.finish(", " + std::to_string(slots.sent) + " intervals");
}

int case_b16(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(16);
  c.gate_en = true;
  c.thresh = 5000;
  c.tail = 16;
  Bench b(label, seed, 12000000, c);
  b.set_gap(0, 0);
  b.set_m((uint64_t(7) << 16) - 700);  // a first block of 700 samples
  Scene s(b.rng(), 300.0, 30.0);
  Slots slots;
  for (unsigned k = 0; k < 3; k++) slots.add(uint32_t(4 * b.m()) + 400 * k, 2000 + 111 * k, 80, 30000000);
  run_blocks(b, s, &slots, 1);
  if (b.last_block_n > 700) b.fail("testbench: the first block took " + std::to_string(b.last_block_n));
  // B 8 and HOLD written mid-block of B 16
  c.b = 8;
  c.mode = 2;
  unsigned n = 0;
  run_blocks(b, s, &slots, 1, [&](unsigned) {
    if (n++ == 30000) b.set_cfg(c);
  });
  const unsigned long_n = b.last_block_n;
  c.mode = 1;
  b.set_cfg(c);
  run_blocks(b, s, &slots, 3);
  return b.finish(", a block of B 16 took " + std::to_string(long_n) + " samples");
}

int case_burst(uint64_t seed, const std::string& label) {
  BgNullCfg c = run_cfg(8);
  c.gate_en = true;
  c.thresh = 4000;
  c.tail = 40;
  Bench b(label, seed, 12000000, c);
  b.set_burst(true);
  b.set_m((uint64_t(1) << 30) - 3000);  // the input index 4m wraps in the run
  Scene s(b.rng(), 300.0, 30.0);
  // eight slots of their own and 48 intervals every 1,000 input samples that share their first
  // sample, two on each of the other 24 slots, weak so that the beat that removes them still
  // issues its products and the next beats wait in the unit
  Slots slots;
  for (unsigned k = 0; k < 8; k++)
    slots.add(uint32_t(4 * b.m()) + 200 * k, 1000 + 37 * k, 60 + 10 * k, (k & 1) ? 2000000 : 500000);
  for (unsigned k = 0; k < 48; k++) slots.add_on(8 + k % 24, uint32_t(4 * b.m()) + 1500, 1000, 30 + k, 1000 + k);
  unsigned changes = 0, ends_in_burst = 0;
  for (unsigned blk = 0; blk < 24; blk++) {
    const uint64_t last = block_last(b.m(), b.model().cfg().b);
    // 0: with the block's last sample, 1: in the cycle after it, else anywhere in the block
    const unsigned how = uniform(b.rng(), 0, 3);
    const uint64_t when = how <= 1 ? last : b.m() + b.rng()() % (last - b.m() + 1);
    BgNullCfg next = random_cfg(b.rng());
    if (blk % 3 != 2) {
      next.gate_en = true;
      next.min = uniform(b.rng(), 0, 200);
    }
    while (true) {
      slots.pump(b, b.m());
      BgCplx16 x[3];
      s.next(b.rng(), x);
      const uint64_t m = b.m();
      bool ended;
      if (m == when && how == 0) {
        ended = b.beat(x, &next);
      } else {
        ended = b.beat(x);
        if (m == when) b.set_cfg(next);
      }
      if (m == when) changes++;
      if (ended && b.in_burst()) ends_in_burst++;
      if (m == last) break;
    }
    // a reset in the middle of a burst, with beats possibly waiting in the unit
    if (blk % 8 == 5) {
      while (!b.in_burst()) {
        slots.pump(b, b.m());
        BgCplx16 x[3];
        s.next(b.rng(), x);
        b.beat(x);
      }
      b.reset(uniform(b.rng(), 1, 5));
    }
  }
  if (ends_in_burst < 4) b.fail("testbench: only " + std::to_string(ends_in_burst) + " block ends inside a burst");
  return b.finish(", " + std::to_string(b.burst_beats()) + " beats 57 cycles after the previous, " +
                  std::to_string(ends_in_burst) + " block ends inside a burst, " + std::to_string(changes) +
                  " setting changes, " + std::to_string(slots.sent) + " intervals");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name;
  uint64_t seed = 1;
  // tb_null_sim CASE [SEED]
  if (argc > 1) name = argv[1];
  if (argc > 2) seed = strtoull(argv[2], nullptr, 0);
  const std::map<std::string, std::function<int(uint64_t, const std::string&)>> cases = {
      {"null_random", case_random}, {"null_modes", case_modes}, {"null_settings", case_settings},
      {"null_reset", case_reset},   {"null_sat", case_sat},     {"null_short", case_short},
      {"null_merge", case_merge},   {"null_gate", case_gate},   {"null_b16", case_b16},
      {"null_burst", case_burst},   {"null_pause", case_pause},
  };
  // a seed other than 1 is part of the test's name
  const std::string label = seed == 1 ? name : name + "_seed" + std::to_string(seed);
  auto it = cases.find(name);
  if (it == cases.end()) {
    printf("FAIL %s: no such case\n", label.c_str());
    return 1;
  }
  return it->second(seed, label);
}
