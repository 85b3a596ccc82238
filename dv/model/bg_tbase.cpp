// Time base and PPS of the reference model (time-base section)

#include <deque>
#include <map>
#include <set>

#include "bg_model.h"

namespace {
constexpr uint64_t kNsPerS = 1000000000ull;
constexpr uint64_t kIncReset = 0x000320000000ull;
constexpr unsigned kLead = 8;
constexpr unsigned kHist = 64;

struct Cmd {
  uint64_t c;  // strobe cycle
  int kind;    // 0 load, 1 step, 2 slew, 3 inc_set, 4 slew_stop
  BgTime load;
  int64_t step;  // 2^-16 ns
  uint64_t inc;
  uint64_t cycles;
};
}  // namespace

struct BgTbase::State {
  uint64_t x = 0;  // next cycle
  BgTime acc;      // A(x - 1) after the last cycle() (A of the last returned cycle)
  // per-cycle history, index by cycle mod kHist
  BgTime a_hist[kHist];
  uint64_t i_hist[kHist] = {};
  bool slew_hist[kHist] = {};
  std::set<uint64_t> stepped_pulses;  // cycles with stat_o.stepped high
  uint64_t sticky_from = 0;            // pulses at or after this cycle count in TB_STATUS[1]
  bool pps_hist[kHist] = {};

  uint64_t inc = kIncReset;
  uint64_t slew_inc = 0;
  bool slewing = false;
  uint64_t slew_end = 0;  // last cycle of the slew
  int64_t step_next = 0;  // S(x) in 2^-16 ns
  bool load_pending = false;
  uint64_t load_at = 0;
  BgTime load_time;
  uint64_t i_cur = kIncReset;  // I of the last returned cycle
  int64_t s_cur = 0;
  std::deque<Cmd> cmds;

  // registers
  uint32_t inc_frac = 0x20000000, inc_ns = 3;
  uint32_t load_sec_lo = 0, load_sec_hi = 0, load_ns = 0, load_frac = 0;
  uint32_t step_ns = 0, step_frac = 0, slew_frac = 0, slew_ns = 0, slew_cycles = 0;
  bool stepped_sticky = false;
  BgTime snap;
  uint32_t pps_ctrl = 0, pps_off_ns = 0, pps_off_frac = 0, pps_width = 3200000;
  uint32_t read_alt = 0;

  // PPS
  std::map<uint64_t, uint8_t> candidates;  // rise cycle -> code
  std::map<uint64_t, uint8_t> accepted;    // rise cycle -> code, not yet started
  bool pulse_on = false;
  uint64_t pulse_start = 0, pulse_end = 0;  // [start, end]
  uint8_t fine = 0;
  std::map<uint64_t, uint8_t> fine_at;  // cycle -> code taking effect
  bool pps_en_hist[kHist] = {};

  // skipped edges: K of the last accumulator cycle and whether it had a candidate
  bool k_valid = false;
  uint64_t k_prev = 0;
  uint64_t o_prev = 0;  // offset of the last candidate test
  bool cand_prev = false;
  bool skip_now = false;
  std::set<uint64_t> passed;  // rise cycles x of slots whose update passed an edge (E > 0)

  bool pps_out(uint64_t y) const {
    if (y >= x) return false;
    return pps_hist[y % kHist];
  }
};

BgTbase::BgTbase() : st_(new State) { reset(); }
BgTbase::~BgTbase() { delete st_; }

void BgTbase::reset() { *st_ = State(); }

uint64_t BgTbase::cycle_count() const { return st_->x; }
BgTime BgTbase::accumulator() const { return st_->acc; }
uint64_t BgTbase::inc() const { return st_->inc; }
bool BgTbase::slew_active() const { return st_->slewing; }

BgTime BgTbase::visible(uint64_t x) const {
  if (x < kLead || x >= st_->x + kLead || x + kHist - kLead < st_->x) return BgTime();
  BgTime t = st_->a_hist[(x - kLead) % kHist];
  t.frac &= 0xFFFF0000u;
  return t;
}

uint64_t BgTbase::stat_inc(uint64_t x) const {
  if (x < kLead) return kIncReset;
  return st_->i_hist[(x - kLead) % kHist];
}

BgTime BgTbase::add(const BgTime& a, __int128 v) {
  __int128 add_ns = v >> 32;  // floor
  uint64_t add_frac = uint64_t(v) & 0xFFFFFFFFull;
  uint64_t fs = uint64_t(a.frac) + add_frac;
  int c = fs >= (uint64_t(1) << 32) ? 1 : 0;
  __int128 r = (__int128)a.ns + add_ns + c;
  int w;
  if (r >= 2 * (__int128)kNsPerS) w = 2;
  else if (r >= (__int128)kNsPerS) w = 1;
  else if (r >= 0) w = 0;
  else w = -1;
  BgTime o;
  o.frac = uint32_t(fs);
  o.ns = uint32_t(r - (__int128)w * kNsPerS);
  o.sec = (a.sec + uint64_t(int64_t(w))) & 0xFFFFFFFFFFFFull;
  return o;
}

bool BgTbase::pps_place(uint64_t t, uint64_t o, uint64_t inc, uint8_t* fine) {
  if (inc == 0) return false;
  unsigned __int128 d = o >= t ? (o - t) : ((unsigned __int128)o + ((unsigned __int128)kNsPerS << 32) - t);
  if (d >= inc) return false;
  // five-step restoring division
  unsigned __int128 r = d;
  unsigned code = 0;
  for (int b = 4; b >= 0; b--) {
    r <<= 1;
    if (r >= inc) {
      code |= 1u << b;
      r -= inc;
    }
  }
  *fine = uint8_t(code);
  return true;
}

BgCycleOut BgTbase::cycle() {
  State& s = *st_;
  const uint64_t x = s.x;

  // accumulator update at the end of cycle x - 1
  if (x > 0) {
    if (s.load_pending && s.load_at == x) {
      s.acc = s.load_time;
      s.load_pending = false;
    } else {
      s.acc = add(s.acc, (__int128)s.i_cur + ((__int128)s.s_cur << 16));
    }
  } else {
    s.acc = BgTime();
  }

  // commands strobed in cycle x - 1 act from cycle x
  s.s_cur = 0;
  while (!s.cmds.empty() && s.cmds.front().c + 1 <= x) {
    Cmd c = s.cmds.front();
    s.cmds.pop_front();
    bool load_same = false;
    for (const Cmd& o : s.cmds)
      if (o.c == c.c && o.kind == 0) load_same = true;
    switch (c.kind) {
      case 0:
        s.load_pending = true;
        s.load_at = c.c + 2;
        s.load_time = c.load;
        s.load_time.frac &= 0xFFFF0000u;
        s.stepped_pulses.insert(c.c + 9);
        break;
      case 1:
        if (!load_same) s.s_cur = c.step;
        s.stepped_pulses.insert(c.c + 9);
        break;
      case 2:
        if (c.cycles > 0) {
          s.slewing = true;
          s.slew_inc = c.inc;
          s.slew_end = c.c + c.cycles;
          s.stepped_pulses.insert(c.c + 9);
        } else {
          s.slewing = false;
        }
        break;
      case 3: s.inc = c.inc; break;
      case 4: s.slewing = false; break;
    }
  }
  if (s.slewing && x > s.slew_end) s.slewing = false;
  s.i_cur = s.slewing ? s.slew_inc : s.inc;

  // history of A(x) and I(x)
  s.a_hist[x % kHist] = s.acc;
  s.i_hist[x % kHist] = s.i_cur;
  s.slew_hist[x % kHist] = s.slewing;
  s.pps_en_hist[(x + kHist - 1) % kHist] = s.pps_ctrl & 1;  // register value of cycle x - 1

  // PPS candidate on the accumulator of cycle x, rising in cycle x + 8
  {
    uint64_t t = (uint64_t(s.acc.ns) << 32) | s.acc.frac;
    uint64_t o = (uint64_t(s.pps_off_ns) << 32) | (uint64_t(s.pps_off_frac & 0xFFFF) << 16);
    uint8_t code;
    const bool cand = pps_place(t, o, s.i_cur, &code);
    if (cand) s.candidates[x + kLead] = code;

    // K(y) numbers the next edge at or after the accumulator time; E > 0 means edges were passed
    const uint64_t k = (s.acc.sec + (o < t ? 1 : 0)) & 0xFFFFFFFFFFFFull;
    if (s.k_valid) {
      // an offset change across the end of the second renumbers the edge, which W undoes
      const int64_t d = int64_t(o) - int64_t(s.o_prev), half = int64_t(500000000) << 32;
      const int64_t w = d > half ? 1 : (d <= -half ? -1 : 0);
      uint64_t e = (k - s.k_prev - (s.cand_prev ? 1 : 0) + uint64_t(w)) & 0xFFFFFFFFFFFFull;
      bool positive = e != 0 && e < (uint64_t(1) << 47);
      if (positive) s.passed.insert(x - 1 + kLead);
    }
    s.k_valid = true;
    s.k_prev = k;
    s.o_prev = o;
    s.cand_prev = cand;
  }

  // acceptance of the candidate rising in x + 2: pps_en of cycle x - 1, pps_o low in x - 2 .. x + 1
  {
    auto it = s.candidates.find(x + 2);
    bool dropped = false;
    if (it != s.candidates.end()) {
      uint64_t xr = x + 2;
      bool en = x >= 1 && (s.pps_ctrl & 1);
      bool low = true;
      for (uint64_t y = xr - 4; y < xr && xr >= 4; y++) {
        if (y < x) {
          if (s.pps_out(y)) low = false;
        } else {
          if (s.pulse_on && y >= s.pulse_start && y <= s.pulse_end) low = false;
          for (auto& a : s.accepted)
            if (a.first <= y) low = false;
        }
      }
      if (en && low) {
        s.accepted[xr] = it->second;
        s.fine_at[x] = it->second;
      } else {
        dropped = true;
      }
      s.candidates.erase(it);
    }
    while (!s.candidates.empty() && s.candidates.begin()->first < x + 2) s.candidates.erase(s.candidates.begin());

    // skip report of the slot rising in x + 2, in cycle x, under the acceptance's pps_en
    auto ps = s.passed.find(x + 2);
    const bool passed = ps != s.passed.end();
    if (passed) s.passed.erase(ps);
    while (!s.passed.empty() && *s.passed.begin() < x + 2) s.passed.erase(s.passed.begin());
    s.skip_now = x >= 1 && (s.pps_ctrl & 1) && (passed || dropped);
  }

  // outputs of cycle x
  auto fa = s.fine_at.find(x);
  if (fa != s.fine_at.end()) {
    s.fine = fa->second;
    s.fine_at.erase(fa);
  }
  auto ac = s.accepted.find(x);
  if (ac != s.accepted.end()) {
    uint32_t w = s.pps_width & 0xFFFFFF;
    if (w == 0) w = 1;
    s.pulse_on = true;
    s.pulse_start = x;
    s.pulse_end = x + w - 1;
    s.accepted.erase(ac);
  }
  BgCycleOut out;
  out.pps = s.pulse_on && x >= s.pulse_start && x <= s.pulse_end;
  if (s.pulse_on && x >= s.pulse_end) s.pulse_on = false;
  out.pps_fine = s.fine;
  out.pps_skip = s.skip_now;
  out.now = visible(x);
  s.pps_hist[x % kHist] = out.pps;
  s.x = x + 1;
  return out;
}

int BgTbase::reg_write(uint16_t addr, uint32_t data) {
  State& s = *st_;
  const uint64_t c = s.x == 0 ? 0 : s.x - 1;  // strobe cycle
  Cmd cmd{};
  cmd.c = c;
  switch (addr) {
    case 0x100: {
      uint32_t b = data & 0x1F;
      if (b == 0 || (b & (b - 1))) return 2;
      if (b == 1) {
        if (s.load_ns >= kNsPerS) return 2;
        cmd.kind = 0;
        cmd.load.sec = (uint64_t(s.load_sec_hi & 0xFFFF) << 32) | s.load_sec_lo;
        cmd.load.ns = s.load_ns;
        cmd.load.frac = (s.load_frac & 0xFFFF) << 16;
      } else if (b == 2) {
        int64_t step = int64_t(int32_t(s.step_ns)) * 65536 + (s.step_frac & 0xFFFF);
        int64_t mag = step < 0 ? -step : step;
        if (mag >= int64_t(kNsPerS) * 65536) return 2;
        cmd.kind = 1;
        cmd.step = step;
      } else if (b == 4) {
        cmd.kind = 2;
        cmd.inc = (uint64_t(s.slew_ns & 0xFFFF) << 32) | s.slew_frac;
        cmd.cycles = s.slew_cycles;
      } else if (b == 8) {
        cmd.kind = 3;
        cmd.inc = (uint64_t(s.inc_ns & 0xFFFF) << 32) | s.inc_frac;
      } else {
        cmd.kind = 4;
      }
      s.cmds.push_back(cmd);
      return 0;
    }
    case 0x104: s.inc_frac = data; return 0;
    case 0x108: s.inc_ns = data & 0xFFFF; return 0;
    case 0x110: s.load_sec_lo = data; return 0;
    case 0x114: s.load_sec_hi = data & 0xFFFF; return 0;
    case 0x118: s.load_ns = data; return 0;
    case 0x11C: s.load_frac = data & 0xFFFF; return 0;
    case 0x120: s.step_ns = data; return 0;
    case 0x124: s.step_frac = data & 0xFFFF; return 0;
    case 0x128: s.slew_frac = data; return 0;
    case 0x12C: s.slew_ns = data & 0xFFFF; return 0;
    case 0x130: s.slew_cycles = data; return 0;
    case 0x134: return 0;
    case 0x140: case 0x144: case 0x148: case 0x14C: return 0;
    case 0x150: s.pps_ctrl = data & 1; return 0;
    case 0x154:
      if (data >= kNsPerS) return 2;
      s.pps_off_ns = data;
      return 0;
    case 0x158: s.pps_off_frac = data & 0xFFFF; return 0;
    case 0x15C:
      if ((data & 0xFFFFFF) == 0) return 2;
      s.pps_width = data & 0xFFFFFF;
      return 0;
    default: return 2;
  }
}

uint32_t BgTbase::reg_read_alt() const { return st_->read_alt; }
uint32_t BgTbase::reg_read_slew_cycles() const { return st_->slew_cycles; }

int BgTbase::reg_read(uint16_t addr, uint32_t* data) {
  State& s = *st_;
  *data = 0;
  // the read is performed at the edge that ends cycle e
  const uint64_t e = s.x >= 2 ? s.x - 2 : 0;
  int rc = 0;
  switch (addr) {
    case 0x100: break;
    case 0x104: *data = s.inc_frac; break;
    case 0x108: *data = s.inc_ns; break;
    case 0x110: *data = s.load_sec_lo; break;
    case 0x114: *data = s.load_sec_hi; break;
    case 0x118: *data = s.load_ns; break;
    case 0x11C: *data = s.load_frac; break;
    case 0x120: *data = s.step_ns; break;
    case 0x124: *data = s.step_frac; break;
    case 0x128: *data = s.slew_frac; break;
    case 0x12C: *data = s.slew_ns; break;
    case 0x130: *data = s.slew_cycles; break;
    case 0x134: {
      bool slew = e >= kLead && s.slew_hist[(e - kLead) % kHist];
      bool before = false, incl = false;
      for (uint64_t p : s.stepped_pulses) {
        if (p >= s.sticky_from && p < e) before = true;
        if (p >= s.sticky_from && p <= e) incl = true;
      }
      *data = (slew ? 1u : 0u) | (before ? 2u : 0u);
      s.read_alt = (slew ? 1u : 0u) | (incl ? 2u : 0u);
      s.sticky_from = e;
      while (!s.stepped_pulses.empty() && *s.stepped_pulses.begin() < e) s.stepped_pulses.erase(s.stepped_pulses.begin());
      return 0;
    }
    case 0x140:
      s.snap = visible(e);
      *data = uint32_t(s.snap.sec);
      break;
    case 0x144: *data = uint32_t(s.snap.sec >> 32) & 0xFFFF; break;
    case 0x148: *data = s.snap.ns; break;
    case 0x14C: *data = s.snap.frac >> 16; break;
    case 0x150: *data = s.pps_ctrl; break;
    case 0x154: *data = s.pps_off_ns; break;
    case 0x158: *data = s.pps_off_frac; break;
    case 0x15C: *data = s.pps_width; break;
    default: rc = 2; break;
  }
  s.read_alt = *data;
  return rc;
}
