// Cross-rate blanking and canceller of the reference model (interface specification)

#include "bg_model_units.h"

namespace {
constexpr uint32_t kFeDelay = 55;  // BG_FE_DELAY_Q4 / 16
constexpr uint32_t kFeDelayQ4 = 880;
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
    p_[s] = 0;
    c_[s][0] = c_[s][1] = c_[s][2] = BgCplx16();
    held_[s] = pending_[s] = 0;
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
    gate->power = p_[s];
  }
  Entry& e = e_[s][next_[s]];
  next_[s] = (next_[s] + 1) % kEntries;
  e.valid = true;
  e.first = first;
  e.last = last;
  e.disabled = false;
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
  uint64_t p = 0;
  for (int l = 0; l < 3; l++) {
    // the E channel takes no part in the power
    if (l < 2) p += uint64_t(int64_t(re[l]) * re[l]) + uint64_t(int64_t(im[l]) * im[l]);
    auto scale = [&](int32_t a) {
      return int16_t(clamp((int64_t(a) * gain_[s] + (1 << 10)) >> 11, -32767, 32767));
    };
    c_[s][l].re = scale(re[l]);
    c_[s][l].im = scale(im[l]);
    amp_re_[s][l] = re[l];
    amp_im_[s][l] = im[l];
  }
  p_[s] = p;
  // the new power holds the slots that overlapped the windows it was measured in
  held_[s] = pending_[s];
  pending_[s] = 0;
}

void BgXrate::token(unsigned slot, bool start) {
  const unsigned s = slot & 31;
  pending_[s] = 0;
  if (!start) return;
  p_[s] = 0;
  c_[s][0] = c_[s][1] = c_[s][2] = BgCplx16();
  held_[s] = 0;
}

BgXrate::Power BgXrate::power_state(unsigned slot) const {
  const unsigned s = slot & 31;
  return Power{p_[s], {c_[s][0], c_[s][1], c_[s][2]}, held_[s], pending_[s]};
}

void BgXrate::set_power_state(unsigned slot, const Power& p) {
  const unsigned s = slot & 31;
  p_[s] = p.p;
  for (int l = 0; l < 3; l++) c_[s][l] = p.c[l];
  held_[s] = p.held;
  pending_[s] = p.pending;
}

BgXrateDecision BgXrate::decide(unsigned slot, uint32_t m0, unsigned ntaps) {
  const unsigned x = slot & 31;
  BgXrateDecision d;
  const unsigned nt = (ntaps == 0 || ntaps > 64) ? 64 : ntaps;
  const uint32_t lo = 4 * m0 - kFeDelay - guard_;
  const uint32_t hi = 4 * (m0 + 14 + nt) + 3 - kFeDelay + guard_;
  // a slot in H(x) is tested at ratio 1, or at RATIO when that is lower
  const unsigned r_held = ratio_[x] < 16 ? ratio_[x] : 16;
  const unsigned __int128 threshold = (unsigned __int128)ratio_[x] * ratio_[x] * p_[x];
  const unsigned __int128 threshold_held = (unsigned __int128)r_held * r_held * p_[x];

  unsigned count = 0, ys = 0, ye = 0;
  uint32_t overlap = 0;
  for (unsigned y = 0; y < 32; y++) {
    for (unsigned k = 0; k < kEntries; k++) {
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
      overlap |= 1u << y;
      if (p_[y] == 0) continue;
      const bool held = (held_[x] >> y) & 1;
      if (!((unsigned __int128)256 * p_[y] > (held ? threshold_held : threshold))) continue;
      count++;
      ys = y;
      ye = k;
    }
  }
  // a slot without a power is neither blanked nor cancelled
  if (p_[x] == 0) count = 0;
  d.interferers = count;
  d.overlap = overlap;
  if (count == 0) {
    pending_[x] |= overlap;
    return d;
  }
  const Entry& e = e_[ys][ye];
  const unsigned rc = ratio_cancel_[x];
  const bool within = rc == 0 || (unsigned __int128)64 * p_[ys] <= (unsigned __int128)rc * rc * p_[x];
  const bool can = built_ && cancel_en_ && allowed_[x] && en_[ys] && !e.disabled && within;
  if (count == 1 && can) {
    d.cancel.en = true;
    d.cancel.slot = ys;
    d.cancel.code_neg = e.code;
    const uint64_t tap0 = (uint64_t(16) * e.first + kFeDelayQ4) / 64;
    d.cancel.offset = int16_t(uint16_t(tap0 - m0));
    d.cancel.amp[0] = c_[ys][0];
    d.cancel.amp[1] = c_[ys][1];
    d.cancel.amp[2] = c_[ys][2];
    pending_[x] |= overlap;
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
