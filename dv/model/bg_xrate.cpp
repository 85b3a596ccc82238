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
    for (auto& o : order_[s]) o = Order::kNone;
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
  bool clamped = false, loop_clamped = false;
  for (int l = 0; l < 3; l++) {
    // the E channel takes no part in the power
    if (l < 2) p += uint64_t(int64_t(re[l]) * re[l]) + uint64_t(int64_t(im[l]) * im[l]);
    // a part at tracking's sat16s bound, or a cancel amplitude that the clamp changes, marks C;
    // only the loop parts mark U, so the E channel never changes a blanking decision
    auto scale = [&](int32_t v) {
      const int64_t c = (int64_t(v) * gain_[s] + (1 << 10)) >> 11;
      const bool bound = v >= 32767 || v <= -32767;
      if (bound || c > 32767 || c < -32767) clamped = true;
      if (bound && l < 2) loop_clamped = true;
      return int16_t(clamp(c, -32767, 32767));
    };
    a.c[q][l].re = scale(re[l]);
    a.c[q][l].im = scale(im[l]);
  }
  a.p = p;
  a.last = q != 0;
  a.arrived[q] = true;
  a.c_clamped[q] = clamped;
  if (a.pending_cancel) {
    // a group with a cancelled window: its power is kept apart from the measured one
    a.v[q] = p;
    a.src[q] = a.pending_src;
  } else {
    // the measured power holds the slots that overlapped the windows it was measured in
    a.u[q] = p;
    a.held[q] = a.pending;
    a.span_first[q] = a.pending_first;
    a.span_last[q] = a.pending_last;
    a.age[q] = 0;
    a.u_clamped[q] = loop_clamped;
    a.v[q] = 0;
    form_orders(s, p, loop_clamped);
  }
  a.pending = 0;
  a.pending_first = a.pending_last = 0;
  a.pending_joined = false;
  a.pending_cancel = false;
}

void BgXrate::form_orders(unsigned x, uint64_t u, bool loop_clamped) {
  const Power& ax = a_[x];
  const uint32_t w = ax.pending, f = ax.pending_first, l = ax.pending_last;

  // pairs that no longer overlap lose their order
  for (unsigned z = 0; z < 32; z++)
    if (z != x && !((w >> z) & 1)) order_[x][z] = order_[z][x] = Order::kNone;

  for (uint32_t rest = w & ~(1u << x); rest; rest &= rest - 1) {
    const unsigned y = unsigned(__builtin_ctz(rest));
    const Power& ay = a_[y];
    // y meets in parity c with a power of this event: x held, not aged out by two tokens, spans
    // intersecting
    bool meets[2];
    for (unsigned c = 0; c < 2; c++)
      meets[c] = ay.u[c] != 0 && ((ay.held[c] >> x) & 1) && ay.age[c] < 2 && below_half(ay.span_last[c] - f) &&
                 below_half(l - ay.span_first[c]);
    if (!meets[0] && !meets[1]) continue;
    const unsigned ly = ay.last ? 1 : 0;
    const unsigned c = meets[ly] ? ly : 1 - ly;
    const uint64_t uy = ay.u[c];
    const bool ky = ay.u_clamped[c];

    // a power with a loop part at the clamp is the louder against one without, otherwise the larger
    Order for_x = Order::kEven;
    if ((ky && !loop_clamped) || (ky == loop_clamped && uy > u))
      for_x = Order::kOtherLouder;
    else if ((loop_clamped && !ky) || (ky == loop_clamped && u > uy))
      for_x = Order::kOwnLouder;
    order_[x][y] = for_x;
    order_[y][x] = for_x == Order::kOtherLouder ? Order::kOwnLouder
                   : for_x == Order::kOwnLouder ? Order::kOtherLouder
                                                : Order::kEven;
  }
}

void BgXrate::drop_pairs(unsigned s) {
  for (unsigned k = 0; k < 32; k++) order_[s][k] = order_[k][s] = Order::kNone;
}

void BgXrate::token(unsigned slot, bool start) {
  const unsigned s = slot & 31;
  if (start) {
    a_[s] = Power();
    drop_pairs(s);
    return;
  }
  Power& a = a_[s];
  a.pending = 0;
  a.pending_first = a.pending_last = 0;
  a.pending_joined = false;
  a.pending_cancel = false;
  for (unsigned q = 0; q < 2; q++)
    if (a.age[q] < 2) a.age[q]++;
}

BgXrate::Undo BgXrate::take_undo(unsigned slot) const {
  Undo u;
  u.slot = slot & 31;
  u.power = a_[u.slot];
  for (unsigned k = 0; k < 32; k++) {
    u.row[k] = order_[u.slot][k];
    u.col[k] = order_[k][u.slot];
  }
  return u;
}

void BgXrate::undo(const Undo& u) {
  const unsigned s = u.slot;
  a_[s] = u.power;
  for (unsigned k = 0; k < 32; k++) {
    order_[s][k] = u.row[k];
    order_[k][s] = u.col[k];
  }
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

  // an unblanked window joins the pending state: its overlapping slots and its span
  auto join = [&](uint32_t overlap) {
    ax.pending |= overlap;
    if (!ax.pending_joined) ax.pending_first = lo;
    ax.pending_last = hi;
    ax.pending_joined = true;
    ax.pending_parity = parity;
  };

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
    auto complete = [&](const Rel& r) { return r.ux != 0 && r.uy != 0; };
    // only a complete relation that is not held is tested, at RATIO as set; a clamped power of y
    // exceeds any ratio of an unclamped one of x
    auto holds = [&](const Rel& r) {
      return complete(r) && !r.held &&
             (u128(256) * r.uy > u128(ratio_[x]) * ratio_[x] * r.ux || (ay.u_clamped[r.qy] && !ax.u_clamped[r.qx]));
    };
    // r1: this window's parity against y's; r2: both other parities; r3: the parities of the first
    // measured powers, only when neither r1 nor r2 is complete
    const unsigned qy1 = py ? 1 : 0;
    Rel cand[2];
    unsigned n = 0;
    cand[n++] = make(px, qy1);
    cand[n++] = make(1 - px, 1 - qy1);
    if (!complete(cand[0]) && !complete(cand[1])) {
      n = 0;
      cand[n++] = make(ax.u[0] != 0 ? 0 : 1, ay.u[0] != 0 ? 0 : 1);
    }

    // the pair's order decides alone; without one, any relation that holds
    bool interferer = false;
    const Order ord = order_[x][y];
    if (ord != Order::kNone) {
      interferer = ord == Order::kOtherLouder;
    } else {
      for (unsigned i = 0; i < n; i++) interferer = interferer || holds(cand[i]);
    }
    if (!interferer) continue;

    // the interferer's relation: the first complete and held, else the first that holds, else
    // the first complete
    int chosen = -1;
    for (unsigned i = 0; i < n && chosen < 0; i++)
      if (complete(cand[i]) && cand[i].held) chosen = int(i);
    for (unsigned i = 0; i < n && chosen < 0; i++)
      if (holds(cand[i])) chosen = int(i);
    for (unsigned i = 0; i < n && chosen < 0; i++)
      if (complete(cand[i])) chosen = int(i);
    rel[y] = cand[chosen < 0 ? 0 : chosen];
    // every overlapping interval of an interferer slot counts
    count += hits;
    ys = y;
    ye = hit_k;
  }
  d.interferers = count;
  d.overlap = overlap;
  if (count == 0) {
    join(overlap);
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
      // the source against the cancelled power of x, lifted in the two re-measure groups of every
      // 16 so that a refusing V_qx is measured again
      within = (seq & 15) < 2 || u128(49) * r.uy <= rc2 * ax.v[r.qx];
    } else {
      // no cancelled power of x against y in this parity yet: cancel once to measure one
      within = true;
    }
  }
  const Power& ay = a_[ys];
  const unsigned qy = e.parity ? 1 : 0;
  // held: the amplitude of the interfering pulse's parity (the other one before it came);
  // not held: the source's last amplitude
  const unsigned c = r.held ? (ay.arrived[qy] ? qy : 1 - qy) : (ay.last ? 1 : 0);
  // a clamped amplitude or power of the source is never cancelled, re-measure groups included
  const bool clamped = ay.c_clamped[c] || ay.u_clamped[r.qy];
  const bool can = built_ && cancel_en_ && allowed_[x] && en_[ys] && !e.disabled && !clamped && within;
  if (count == 1 && can) {
    d.cancel.en = true;
    d.cancel.slot = ys;
    d.cancel.code_neg = e.code;
    const uint64_t tap0 = (uint64_t(16) * e.first + kFeDelayQ4) / 64;
    d.cancel.offset = int16_t(uint16_t(tap0 - m0));
    d.cancel.amp[0] = ay.c[c][0];
    d.cancel.amp[1] = ay.c[c][1];
    d.cancel.amp[2] = ay.c[c][2];
    join(overlap);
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
