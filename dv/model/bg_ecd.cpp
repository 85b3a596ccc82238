// ECD unit and group record assembly of the reference model (ECD section)

#include <cmath>

#include "bg_model_units.h"

namespace {
inline int64_t rnd(__int128 x, unsigned s) { return int64_t((x + ((__int128)1 << (s - 1))) >> s); }
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline int64_t wrap32(int64_t v) { return int64_t(int32_t(uint32_t(uint64_t(v)))); }
inline int64_t floor_div_pow2(__int128 x, unsigned s) { return int64_t(x >> s); }
}  // namespace

struct BgEcd::State {
  uint32_t word13[32] = {}, word14[32] = {};
  int16_t w0[16] = {}, w1[16] = {};
  unsigned div = 320;
  uint64_t inc = 0x000320000000ull;
  bool notch_en = false;
  // per-slot filter state
  bool init[32] = {};
  bool snr_valid[32] = {};
  int64_t f[32] = {};
  unsigned n[32] = {};
  int cyc[32] = {};
  bool time_step[32] = {};
};

BgEcd::BgEcd() : st_(new State) {}
BgEcd::~BgEcd() { delete st_; }
void BgEcd::reset() {
  for (int s = 0; s < 32; s++) {
    st_->init[s] = false;
    st_->snr_valid[s] = false;
    st_->time_step[s] = false;
  }
}
void BgEcd::cfg_word(unsigned slot, unsigned word, uint32_t data) {
  if (word == 13) st_->word13[slot & 31] = data;
  if (word == 14) st_->word14[slot & 31] = data;
}
void BgEcd::set_weights(const int16_t w0[16], const int16_t w1[16]) {
  for (int j = 0; j < 16; j++) {
    st_->w0[j] = w0[j];
    st_->w1[j] = w1[j];
  }
}
void BgEcd::set_div(unsigned div, uint64_t inc) {
  st_->div = div;
  st_->inc = inc;
}
void BgEcd::set_notch_built(bool built) { st_->notch_en = built; }
void BgEcd::time_event() {
  for (int s = 0; s < 32; s++) st_->time_step[s] = true;
}

int32_t BgEcd::quarter_sine(unsigned k) {
  return int32_t(std::floor(32767.0 * std::sin(2.0 * M_PI * double(k) / 256.0) + 0.5));
}

void BgEcd::cos_sin(uint32_t carrier_phase, int32_t* cs, int32_t* sn) {
  unsigned q = unsigned(rnd(carrier_phase, 24)) & 255;
  unsigned quad = q >> 6, k = q & 63;
  switch (quad) {
    case 0: *cs = quarter_sine(64 - k); *sn = quarter_sine(k); break;
    case 1: *cs = -quarter_sine(k); *sn = quarter_sine(64 - k); break;
    case 2: *cs = -quarter_sine(64 - k); *sn = -quarter_sine(k); break;
    default: *cs = quarter_sine(k); *sn = -quarter_sine(64 - k); break;
  }
}

bool BgEcd::group(const BgGroup& g, BgRecord* rec, BgUpd* upd, std::string* why) {
  State& st = *st_;
  const BgGrpHdr& h = g.hdr;
  const unsigned s = h.slot & 31;
  why->clear();

  // projection onto the carrier phase and alignment to the tracking point
  int32_t cs, sn;
  cos_sin(h.carrier_phase, &cs, &sn);
  int64_t y[16], x[16];
  for (int j = 0; j < 16; j++)
    y[j] = wrap32(rnd((__int128)g.p[j].re * cs + (__int128)g.p[j].im * sn, 15));
  const int64_t u = h.sub >> 16;
  for (int j = 0; j < 15; j++) x[j] = y[j] + floor_div_pow2((__int128)(y[j + 1] - y[j]) * u + (1 << 15), 16);
  // point 15 is extrapolated with the step of points 14 and 15 and saturated to 32 bits
  x[15] = clamp(y[15] + floor_div_pow2((__int128)(y[15] - y[14]) * u + (1 << 15), 16), INT32_MIN, INT32_MAX);

  // first pass: dot products, divider and the shift p in whole delay points
  __int128 a1 = 0, b1 = 0;
  for (int j = 0; j < 16; j++) {
    a1 += (__int128)st.w0[j] * x[j];
    b1 += (__int128)st.w1[j] * x[j];
  }
  int64_t shift = 0;
  if (a1 > 0) {
    BgDivResult q1 = bg_div(uint64_t(b1 < 0 ? -b1 : b1), uint64_t(a1), 52, 51, 16, 18);
    if (q1.overflow || q1.div_zero) {
      shift = b1 >= 0 ? 3 : -3;
    } else {
      const int64_t t1 = b1 >= 0 ? int64_t(q1.quo) : -int64_t(q1.quo);
      shift = clamp(floor_div_pow2((__int128)t1 + (1 << 13), 14), -3, 3);
    }
  }

  // second pass on the points moved by the shift
  __int128 a = 0, b = 0;
  for (int j = 0; j < 16; j++) {
    const int64_t x2 = x[clamp(j + shift, 0, 15)];
    a += (__int128)st.w0[j] * x2;
    b += (__int128)st.w1[j] * x2;
  }
  const uint32_t w13 = st.word13[s];
  const unsigned kf = w13 & 15, en = (w13 >> 4) & 1, nw = (w13 >> 5) & 31, amin = (w13 >> 10) & 63;
  const int64_t hyst = w13 >> 16;
  const int64_t e_exp = int16_t(st.word14[s] & 0xFFFF);
  const int64_t smin = int8_t((st.word14[s] >> 16) & 0xFF);
  const bool sgate = (st.word14[s] >> 24) & 1;

  uint64_t babs = uint64_t(b < 0 ? -b : b);
  BgDivResult q = bg_div(babs, a > 0 ? uint64_t(a) : 0, 52, 51, 16, 18);
  const int64_t t2 = b >= 0 ? int64_t(q.quo) : -int64_t(q.quo);
  const int64_t tau12 = shift * 16384 + t2;
  // slot initialisation, and the SNR estimate's fill bit with this group included
  if (h.start || !st.init[s]) {
    st.init[s] = true;
    st.f[s] = 0;
    st.n[s] = 0;
    st.cyc[s] = 0;
    st.snr_valid[s] = false;
  }
  const bool snr_valid = st.snr_valid[s] || (!h.coast && h.measured >= 2);
  st.snr_valid[s] = snr_valid;
  bool counts = !h.coast && a > 0 && !q.overflow && !q.div_zero &&
                (!sgate || (snr_valid && int64_t(h.snr) >= smin * 128));
  if (counts) {
    uint64_t hi = uint64_t(a >> 64), lo = uint64_t(a);
    int lg = hi ? 64 + (63 - __builtin_clzll(hi)) : (63 - __builtin_clzll(lo));
    if (lg < int(amin)) counts = false;
  }

  // notch correction: the signed share NS / 32 of the loop-weighted group delay
  int64_t dn = 0;
  if (st.notch_en) {
    const int64_t d0 = h.notch.group[0], d1 = h.notch.group[1];
    const int64_t nwp = nw > 16 ? 16 : nw;
    const int64_t ns = int64_t(int32_t(st.word14[s]) >> 25);
    dn = floor_div_pow2((__int128)ns * ((__int128)nwp * d0 + (__int128)(16 - nwp) * d1), 9);
  }

  // ECD measurement
  const int64_t dc = rnd((__int128)10 * h.phase_err, 16);
  const int64_t xe = 16 * tau12 - dn - dc;
  const int64_t m = clamp(rnd((__int128)125 * xe, 11), -(1 << 17), (1 << 17) - 1);

  // filter
  const unsigned kp = kf > 8 ? 8 : kf;
  int64_t f1 = st.f[s];
  unsigned n1 = st.n[s];
  if (counts) {
    unsigned lgn = 31 - __builtin_clz(st.n[s] + 1);
    unsigned gsh = lgn < kp ? lgn : kp;
    f1 = st.f[s] + floor_div_pow2((__int128)256 * m - st.f[s], gsh);
    n1 = st.n[s] + 1 > 256 ? 256 : st.n[s] + 1;
  }

  // cycle choice
  const int64_t F = floor_div_pow2(f1, 8);
  const int64_t d = F - e_exp;
  int64_t k = 0;
  if (counts && en && n1 >= (1u << kp) && (d > 20000 + hyst || d < -(20000 + hyst))) {
    __int128 t = (__int128)d + 20000;
    k = int64_t(t >= 0 ? t / 40000 : -((-t + 39999) / 40000));
  }
  // a source switch moves the carrier by -10 d / 2^16 samples, and the filter with it
  const int64_t sw = h.sig_switch ? floor_div_pow2((__int128)625 * h.switch_phase + 2, 2) : 0;
  const int64_t f2 = clamp(f1 - (int64_t)40000 * 256 * k + sw, -(int64_t(1) << 25), (int64_t(1) << 25) - 1);
  const int cyc2 = int(int8_t(uint8_t(st.cyc[s] + int(k))));
  st.f[s] = f2;
  st.n[s] = n1;
  st.cyc[s] = cyc2;
  const int64_t ecd = clamp(floor_div_pow2(f2, 8), -32768, 32767);

  // TOAs
  uint64_t p = uint64_t(((unsigned __int128)st.div * st.inc) >> 16);
  if (p > 0xFFFFFFFFull) p = 0xFFFFFFFFull;
  const int64_t gf = rnd(h.g_frac, 16);
  const int64_t st_step = clamp(rnd((__int128)h.phase_step, 16), -(1 << 20), (1 << 20) - 1);
  const int64_t ct = gf + st_step;
  const int64_t et = counts ? clamp(gf + 16 * tau12 - dn, -(1 << 23), (1 << 23) - 1) : ct;
  const int64_t ctoa = rnd((__int128)ct * p, 24);
  const int64_t etoa = rnd((__int128)et * p, 24);
  if (ctoa != int64_t(int32_t(ctoa)) || etoa != int64_t(int32_t(etoa)))
    *why = "a TOA does not fit 32 bits, which the ECD section rules out";

  // update
  upd->slot = h.slot;
  upd->seq = h.seq;
  upd->phase_step = h.phase_step;
  upd->rate = h.rate;
  upd->cycle_shift = int8_t(k);

  // record
  uint16_t flags = 0;
  if (h.lock) flags |= BgRecord::kLock;
  if (k != 0) flags |= BgRecord::kSlip;
  if (st.time_step[s]) flags |= BgRecord::kTimeStep;
  st.time_step[s] = false;
  if (h.cancelled) flags |= BgRecord::kCancelled;
  // the four delays of the loops; the E channel's take no part (ECD section, record flags)
  const bool notch_active = h.notch.phase[0] != 0 || h.notch.phase[1] != 0 || h.notch.group[0] != 0 ||
                            h.notch.group[1] != 0;
  if (st.notch_en && notch_active) flags |= BgRecord::kNotchActive;
  if (h.late) flags |= BgRecord::kLateUpdate;
  if (h.lost) flags |= BgRecord::kLostData;
  if (!counts) flags |= BgRecord::kCoast;
  if (h.start) flags |= BgRecord::kStart;
  if (h.adaptive) flags |= BgRecord::kAdaptive;
  if (h.fallback) flags |= BgRecord::kFallback;
  if (h.sig_switch) flags |= BgRecord::kSigSwitch;

  BgRecord r;
  r.beat[0] = 0x01 | (uint64_t(h.slot & 31) << 8) | (uint64_t(h.parity) << 13) | (uint64_t(h.seq) << 16) |
              (uint64_t(flags) << 32) | (uint64_t(h.blanked & 31) << 48) | (uint64_t(h.lost & 31) << 56);
  r.beat[1] = uint64_t(h.ts.ns) | (uint64_t(uint32_t(h.ts.sec)) << 32);
  r.beat[2] = uint64_t(uint32_t(int32_t(ctoa))) | (uint64_t(uint32_t(int32_t(etoa))) << 32);
  r.beat[3] = uint64_t(uint16_t(int16_t(ecd))) | (uint64_t(uint8_t(cyc2)) << 16) |
              (uint64_t(h.measured & 31) << 24) | (uint64_t(uint16_t(h.snr)) << 32) |
              (uint64_t(h.g_int & 0xFFFF) << 48);
  *rec = r;

  last_.a = a;
  last_.b = b;
  last_.a1 = a1;
  last_.b1 = b1;
  last_.p = shift;
  last_.tau12 = tau12;
  last_.counts = counts;
  last_.m = m;
  last_.k = k;
  for (int j = 0; j < 16; j++) last_.x[j] = x[j];
  return true;
}
