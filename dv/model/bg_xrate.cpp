// Cross-rate blanking and canceller of the reference model (interface specification)

#include "bg_model_units.h"

namespace {
constexpr uint32_t kFeDelay = 55;  // BG_FE_DELAY_Q4 / 16
constexpr uint32_t kFeDelayQ4 = 880;
using u128 = unsigned __int128;
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline bool below_half(uint32_t v) { return v < 0x80000000u; }
}  // namespace

BgXrate::BgXrate(bool cancel_built) : built_(cancel_built) { reset(); }

void BgXrate::reset() {
  guard_ = 0;
  cancel_en_ = false;
  for (unsigned s = 0; s < 32; s++) {
    en_[s] = false;
    station_[s] = npulses_[s] = ratio_[s] = gain_[s] = ratio_cancel_[s] = 0;
    allowed_[s] = false;
    code_[s] = 0;
    p_count_[s] = 0;
    parity_[s] = false;
    for (auto& e : e_[s]) e = Entry();
    next_[s] = 0;
    a_[s] = Power();
  }
}

void BgXrate::set_glb(unsigned guard, bool cancel_en) {
  guard_ = guard & 0xFFFF;
  cancel_en_ = cancel_en && built_;
}

void BgXrate::commit(unsigned slot, const uint32_t w[16]) {
  const unsigned s = slot & 31;
  const bool en = w[0] & 1, restart = (w[0] >> 1) & 1;
  if (en && (!en_[s] || restart)) {
    // enabling or restarting commit: the pulse count starts over, stored intervals are kept
    p_count_[s] = 0;
    parity_[s] = false;
  }
  if (!en && en_[s]) {
    for (auto& e : e_[s])
      if (e.valid) e.disabled = true;
  }
  en_[s] = en;
  station_[s] = (w[0] >> 8) & 0xFF;
  npulses_[s] = (w[0] >> 16) & 31;
  code_[s] = w[7];
  ratio_[s] = w[15] & 0xFF;
  ratio_cancel_[s] = (w[15] >> 9) & 0x7F;
  allowed_[s] = built_ && ((w[15] >> 8) & 1);
  gain_[s] = built_ ? (w[15] >> 16) : 0;
}

bool BgXrate::interval(unsigned slot, uint32_t first, uint32_t last, BgGate* gate) {
  const unsigned s = slot & 31;
  // intervals of enabled slots also go to the nulling gate with the slot's power
  const bool gated = en_[s];
  if (gated && gate) {
    gate->slot = s;
    gate->first = first;
    gate->last = last;
    gate->power = a_[s].p;
  }
  Entry& e = e_[s][next_[s]];
  next_[s] = (next_[s] + 1) % kEntries;
  e.valid = true;
  e.first = first;
  e.last = last;
  e.disabled = false;
  e.parity = parity_[s];
  const uint32_t word = parity_[s] ? (code_[s] >> 16) : (code_[s] & 0xFFFF);
  e.code = (word >> (p_count_[s] & 15)) & 1;
  const unsigned n = npulses_[s];
  if (p_count_[s] + 1 >= n) {
    p_count_[s] = 0;
    parity_[s] = !parity_[s];
  } else {
    p_count_[s]++;
  }
  return gated;
}

void BgXrate::amp(unsigned slot, const int32_t (&re)[3], const int32_t (&im)[3]) {
  const unsigned s = slot & 31;
  Power& a = a_[s];
  const unsigned q = a.pending_parity ? 1 : 0;
  uint64_t p = 0;
  for (int l = 0; l < 3; l++) {
    // the E channel takes no part in the power
    if (l < 2) p += uint64_t(int64_t(re[l]) * re[l]) + uint64_t(int64_t(im[l]) * im[l]);
    auto scale = [&](int32_t v) {
      return int16_t(clamp((int64_t(v) * gain_[s] + (1 << 10)) >> 11, -32767, 32767));
    };
    a.c[q][l].re = scale(re[l]);
    a.c[q][l].im = scale(im[l]);
  }
  a.p = p;
  a.last = q != 0;
  a.arrived[q] = true;
  if (a.pending_cancel) {
    // a group with a cancelled window: its power is kept apart from the measured one
    a.v[q] = p;
    a.src[q] = a.pending_src;
  } else {
    // the measured power holds the slots that overlapped the windows it was measured in
    a.u[q] = p;
    a.held[q] = a.pending;
    a.v[q] = 0;
  }
  a.pending = 0;
  a.pending_cancel = false;
}

void BgXrate::token(unsigned slot, bool start) {
  const unsigned s = slot & 31;
  if (start) {
    a_[s] = Power();
    return;
  }
  a_[s].pending = 0;
  a_[s].pending_cancel = false;
}

BgXrateDecision BgXrate::decide(unsigned slot, bool parity, uint16_t seq, uint32_t m0, unsigned ntaps) {
  const unsigned x = slot & 31;
  const unsigned px = parity ? 1 : 0;
  Power& ax = a_[x];
  BgXrateDecision d;
  const unsigned nt = (ntaps == 0 || ntaps > 64) ? 64 : ntaps;
  const uint32_t lo = 4 * m0 - kFeDelay - guard_;
  const uint32_t hi = 4 * (m0 + 14 + nt) + 3 - kFeDelay + guard_;
  const bool measured_x = ax.u[0] != 0 || ax.u[1] != 0;

  // relation chosen for each interferer slot: parities of x and y, their measured powers, and
  // whether it is held (each held set names the other slot)
  struct Rel {
    unsigned qx = 0, qy = 0;
    uint64_t ux = 0, uy = 0;
    bool held = false;
  };
  Rel rel[32];
  unsigned count = 0, ys = 0, ye = 0;
  uint32_t overlap = 0;
  for (unsigned y = 0; y < 32; y++) {
    unsigned hits = 0, hit_k = 0;
    bool py = false;
    // newest entry first, so the first overlap found gives y's parity
    for (unsigned i = 0; i < kEntries; i++) {
      const unsigned k = (next_[y] + kEntries - 1 - i) % kEntries;
      Entry& e = e_[y][k];
      if (!e.valid) continue;
      // far-past entries expire
      const uint32_t age = lo - e.last;
      if (age > (1u << 24) && below_half(age)) {
        e.valid = false;
        continue;
      }
      if (y == x || station_[y] == station_[x]) continue;
      if (!below_half(e.last - lo) || !below_half(hi - e.first)) continue;
      if (hits == 0) py = e.parity;
      hits++;
      hit_k = k;
    }
    if (hits == 0) continue;
    overlap |= 1u << y;
    if (!measured_x) continue;
    const Power& ay = a_[y];
    auto make = [&](unsigned qx, unsigned qy) {
      return Rel{qx, qy, ax.u[qx], ay.u[qy], ((ax.held[qx] >> y) & 1) && ((ay.held[qy] >> x) & 1)};
    };
    // complete: both powers measured; one that is not held (clean or mixed) is tested at RATIO
    auto complete = [&](const Rel& r) { return r.ux != 0 && r.uy != 0; };
    auto holds = [&](const Rel& r) {
      const unsigned ratio = r.held && ratio_[x] > 16 ? 16 : ratio_[x];
      return u128(256) * r.uy > u128(ratio) * ratio * r.ux;
    };
    // r1: this window's parity against y's; r2: both other parities; r3: the parities of the first
    // measured powers, only when neither r1 nor r2 is complete
    const unsigned qy1 = py ? 1 : 0;
    Rel cand[2];
    unsigned n = 0;
    const Rel r1 = make(px, qy1), r2 = make(1 - px, 1 - qy1);
    if (complete(r1)) cand[n++] = r1;
    if (complete(r2)) cand[n++] = r2;
    if (n == 0) {
      const Rel r3 = make(ax.u[0] != 0 ? 0 : 1, ay.u[0] != 0 ? 0 : 1);
      if (complete(r3)) cand[n++] = r3;
    }
    // the interferer's relation: the first held one that holds, else the first that holds
    int chosen = -1;
    for (unsigned i = 0; i < n; i++)
      if (holds(cand[i]) && (chosen < 0 || (cand[i].held && !cand[chosen].held))) chosen = int(i);
    if (chosen < 0) continue;
    rel[y] = cand[chosen];
    // every overlapping interval of an interferer slot counts
    count += hits;
    ys = y;
    ye = hit_k;
  }
  d.interferers = count;
  d.overlap = overlap;
  if (count == 0) {
    ax.pending |= overlap;
    ax.pending_parity = parity;
    return d;
  }

  // cancel limit, taken on the interferer's relation
  const Entry& e = e_[ys][ye];
  const Rel& r = rel[ys];
  const u128 rc2 = u128(ratio_cancel_[x]) * ratio_cancel_[x];
  bool within = ratio_cancel_[x] == 0;
  if (!within && !r.held) {
    within = u128(64) * r.uy <= rc2 * r.ux;
  } else if (!within) {
    if (ax.v[r.qx] != 0 && ax.src[r.qx] == ys) {
      // own-power limit: (Uy - Ux)^2 against the cancelled power of x times Uy, lifted in the two
      // re-measure groups of every 16 so that a refusing V_qx is measured again
      if (r.uy <= r.ux || (seq & 15) < 2) {
        within = true;
      } else {
        const u128 diff = r.uy - r.ux;
        within = u128(64) * diff * diff <= rc2 * ax.v[r.qx] * r.uy;
      }
    } else {
      // no cancelled power of x against y in this parity yet: cancel once to measure one
      within = true;
    }
  }
  const bool can = built_ && cancel_en_ && allowed_[x] && en_[ys] && !e.disabled && within;
  if (count == 1 && can) {
    const Power& ay = a_[ys];
    const unsigned qy = e.parity ? 1 : 0;
    // held: the amplitude of the interfering pulse's parity (the other one before it came);
    // not held: the source's last amplitude
    const unsigned c = r.held ? (ay.arrived[qy] ? qy : 1 - qy) : (ay.last ? 1 : 0);
    d.cancel.en = true;
    d.cancel.slot = ys;
    d.cancel.code_neg = e.code;
    const uint64_t tap0 = (uint64_t(16) * e.first + kFeDelayQ4) / 64;
    d.cancel.offset = int16_t(uint16_t(tap0 - m0));
    d.cancel.amp[0] = ay.c[c][0];
    d.cancel.amp[1] = ay.c[c][1];
    d.cancel.amp[2] = ay.c[c][2];
    ax.pending |= overlap;
    ax.pending_parity = parity;
    ax.pending_cancel = true;
    ax.pending_src = ys;
  } else {
    d.blank = true;
  }
  return d;
}

void BgXrate::cancel_samples(const BgCancel& c, unsigned loop, const BgCplx16 taps[64], BgCplx16* s,
                             unsigned count) {
  if (!c.en) return;
  const BgCplx16 a = c.amp[loop < 3 ? loop : 0];
  for (unsigned i = 0; i < count; i++) {
    const int32_t j = int32_t(i) - c.offset;
    if (j < 0 || j > 63) continue;
    int64_t gr = taps[j].re, gi = taps[j].im;
    if (c.code_neg) {
      gr = -gr;
      gi = -gi;
    }
    const int64_t rr = (int64_t(a.re) * gr - int64_t(a.im) * gi + (1 << 14)) >> 15;
    const int64_t ri = (int64_t(a.re) * gi + int64_t(a.im) * gr + (1 << 14)) >> 15;
    s[i].re = int16_t(clamp(int64_t(s[i].re) - rr, -32768, 32767));
    s[i].im = int16_t(clamp(int64_t(s[i].im) - ri, -32768, 32767));
  }
}
