// Notch bank of the reference model (notch bank section)

#include <algorithm>
#include <cmath>

#include "bg_model_units.h"

namespace {
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline int64_t fshr(__int128 x, unsigned s) { return int64_t(x >> s); }  // floor(x / 2^s)
constexpr int64_t kFmin = int64_t(256) << 16, kFmax = int64_t(32512) << 16;

// eLoran band kept free of adapting notches, sides split at 100 kHz
constexpr unsigned kBandLo = 5898, kBandHi = 7209, kBandSplit = 6554;

// guard band of each width around the carrier, kept free of every notch
constexpr unsigned kGuardLow[8] = {3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105};
constexpr unsigned kGuardHigh[8] = {9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002};

struct Word {
  bool en, frz;
  unsigned k, d, f0;
  bool upper() const { return f0 >= kBandSplit; }
  int64_t guard_edge() const { return int64_t(upper() ? kGuardHigh[k - 3] : kGuardLow[k - 3]) << 16; }
  // F held out of the guard band on the side of f0
  int64_t guard_hold(int64_t f) const { return upper() ? std::max(f, guard_edge()) : std::min(f, guard_edge()); }
};
Word decode(uint32_t ctrl, uint32_t w) {
  Word o;
  o.en = (w & 1) && (ctrl & 1);
  o.frz = (w >> 1) & 1;
  o.k = ((w >> 4) & 7) + 3;
  o.d = (w >> 8) & 0xFF;
  o.f0 = unsigned(clamp(w >> 16, 256, 32512));
  return o;
}

// constants floor(2^30 x + 0.5) of the delay report, by index: C1, C2, S1, S2
const int64_t kRep[3][4] = {
    {868675383, 331804471, -631129609, -1021189159},
    {866735017, 325532326, -633791697, -1023205849},
    {870607573, 338064124, -628461580, -1019134021},
};

// Stack correction: the cubic of a gated notch's or a channel's gated (phase, spread, curve, slope), in 2^-47
// turns. Pair (a, b) of the scaled values takes A and the terms B * u_c listed for it (b <= c).
struct CubicPair {
  int a, b;
  int64_t A;
  int64_t B[4];
};
const CubicPair kCubic[10] = {
    {0, 0, 1365, {-7736, 19414, 16800, 40652}},
    {0, 1, -3904, {0, -9542, 8478, -40641}},
    {0, 2, 332, {0, 0, 16049, -38149}},
    {0, 3, -2417, {0, 0, 0, -72413}},
    {1, 1, 16, {0, 117, -3157, 19960}},
    {1, 2, 2615, {0, 0, -737, -7437}},
    {1, 3, 9575, {0, 0, 0, 20094}},
    {2, 2, -33, {0, 0, -16114, 28346}},
    {2, 3, -694, {0, 0, 0, -15696}},
    {3, 3, 1088, {0, 0, 0, 45472}},
};

__int128 cubic(int64_t p, int64_t g, int64_t c, int64_t m) {
  const int64_t u[4] = {fshr(p, 9), fshr(g, 4), c, fshr(m, 2)};
  __int128 f = 0;
  for (const CubicPair& q : kCubic) {
    __int128 acc = (__int128)q.A * 65536;
    for (int k = q.b; k < 4; k++) acc += (__int128)q.B[k] * u[k];
    const __int128 t = acc >> 16;
    f += (__int128)u[q.a] * u[q.b] * t;
  }
  return f;
}

// cosines of the gate: a notch of width w takes part in the stack correction when
// kGateHigh[w] <= c <= kGateLow[w], within D[w] of its guard band edge
constexpr int32_t kGateLow[8] = {32490, 30926, 29730, 28794, 28200, 27773, 27527, 27399};
constexpr int32_t kGateHigh[8] = {14202, 19873, 22294, 23774, 24589, 25122, 25412, 25558};

// base-2 logarithm in 2^-20 of a CORDIC magnitude, from the interpolated table L
int64_t log_table(unsigned j) { return int64_t(std::floor(1048576.0 * std::log2(1.0 + j / 256.0) + 0.5)); }

int64_t log2_q20(int64_t x) {
  if (x <= 0) return 0;
  int e = 63 - __builtin_clzll(uint64_t(x));
  const uint64_t y = e <= 33 ? uint64_t(x) << (33 - e) : uint64_t(x) >> (e - 33);
  const unsigned j = unsigned(y >> 25) & 255, p = unsigned(y >> 9) & 0xFFFF;
  const int64_t l0 = log_table(j), l1 = log_table(j + 1);
  return int64_t(e) * 1048576 + l0 + fshr((l1 - l0) * int64_t(p), 16);
}
}  // namespace

BgNotch::BgNotch() { reset(); }

void BgNotch::reset() {
  n_ = 0;
  written_ = false;
  reported_ = false;
  snap_ctrl_ = 0;
  snap_link_ = false;
  for (int l = 0; l < 3; l++) {
    clip_[l] = 0;
    for (int i = 0; i < 8; i++) {
      snap_cfg_[l][i] = 0;
      s1_[l][i] = s2_[l][i] = 0;
      f_[l][i] = 0;
      lim_[l][i] = false;
      guard_[l][i] = false;
    }
  }
  report_ = BgNotchDly();
}

int32_t BgNotch::cos_table(unsigned j) {
  return int32_t(std::floor(32767.0 * std::cos(2.0 * M_PI * double(j) / 1024.0) + 0.5));
}

int32_t BgNotch::cos_q15(unsigned theta) {
  theta &= 0xFFFF;
  const unsigned u = theta < 16384 ? theta : 32768 - theta;
  const unsigned j = u / 64, p = u % 64;
  const int32_t t0 = cos_table(j), t1 = cos_table(j + 1 > 256 ? 256 : j + 1);
  const int32_t v = t0 + int32_t(fshr((int64_t(t1) - t0) * p + 32, 6));
  return theta < 16384 ? v : -v;
}

void BgNotch::notch_angles(int32_t c, unsigned k, unsigned d, int32_t* phase, int32_t* spread, int32_t* curve,
                           int64_t* slope) {
  const int64_t ck = int64_t(c) * 16384;
  const int64_t d1 = -ck + fshr(ck, k);
  const int64_t d2 = (int64_t(1) << 28) - (int64_t(1) << (29 - k)) + (int64_t(1) << (28 - 2 * k));
  const int64_t n1 = d1 - fshr((__int128)(d + 1) * c * 64, k);
  const int64_t n2 = d2 + int64_t(d + 1) * ((int64_t(1) << (21 - k)) - (int64_t(1) << (20 - 2 * k)));
  BgCordic cordic(32, 24, 24, 2, 4);
  int64_t ang[2][3], mag[2][3];
  const int64_t b[2][2] = {{d1, d2}, {n1, n2}};
  for (int poly = 0; poly < 2; poly++)
    for (int idx = 0; idx < 3; idx++) {
      const int64_t re = (int64_t(1) << 28) +
                         fshr((__int128)b[poly][0] * kRep[idx][0] + (__int128)b[poly][1] * kRep[idx][1] + (1 << 29), 30);
      const int64_t im = fshr((__int128)b[poly][0] * kRep[idx][2] + (__int128)b[poly][1] * kRep[idx][3] + (1 << 29), 30);
      BgCordicResult r = cordic.vector(re, im);
      ang[poly][idx] = r.zero ? 0 : int64_t(r.angle);
      mag[poly][idx] = r.zero ? 0 : log2_q20(r.x);
    }
  auto wrap24 = [](int64_t v) { return int32_t(int64_t(uint64_t(v) << 40) >> 40); };
  *phase = wrap24(ang[1][0] - ang[0][0]);
  *spread = wrap24((ang[1][1] - ang[0][1]) - (ang[1][2] - ang[0][2]));
  if (curve) *curve = wrap24((ang[1][1] - ang[0][1]) + (ang[1][2] - ang[0][2]) - 2 * (ang[1][0] - ang[0][0]));
  // spread of the log-magnitude, in which the CORDIC gain cancels
  if (slope) *slope = (mag[1][1] - mag[0][1]) - (mag[1][2] - mag[0][2]);
}

void BgNotch::channel_report(const std::vector<Sect>& set, int32_t* phase, int32_t* group) {
  int64_t P = 0, G = 0, C = 0;
  int64_t Pg = 0, Gg = 0, Cg = 0, M = 0;
  __int128 single = 0;
  for (const Sect& n : set) {
    int32_t ph, sp, cv;
    int64_t sl;
    notch_angles(n.c, n.k, n.d, &ph, &sp, &cv, &sl);
    P += ph;
    G += sp;
    C += cv;

    // notches near their guard band edge
    const unsigned w = n.k - 3;
    if (n.c < kGateHigh[w] || n.c > kGateLow[w]) continue;
    Pg += ph;
    Gg += sp;
    Cg += cv;
    M += sl;
    single += cubic(ph, sp, cv, sl);
  }

  // phase at the tracking point: the phase at 100 kHz plus 133/8 of its curvature, and the part of
  // the stack's shift that no gated notch has alone
  const __int128 X = cubic(Pg, Gg, Cg, M) - single;
  const int64_t S = fshr((__int128)8 * P + (__int128)133 * C + (X >> 20), 3);
  *phase = int32_t(fshr((__int128)(-10) * S + 128, 8));
  *group = int32_t(-4 * G);
}

void BgNotch::sample(const int16_t x[2], uint32_t ctrl, const uint32_t cfg[2][8], int16_t y[2]) {
  const int16_t x3[3] = {x[0], x[1], 0};
  uint32_t cfg3[3][8] = {};
  for (int l = 0; l < 2; l++)
    for (int i = 0; i < 8; i++) cfg3[l][i] = cfg[l][i];
  int16_t y3[3];
  sample(x3, ctrl, cfg3, false, y3);
  y[0] = y3[0];
  y[1] = y3[1];
}

void BgNotch::sample(const int16_t x[3], uint32_t ctrl, const uint32_t cfg[3][8], bool link, int16_t y[3]) {
  // snapshot of sample n - 1 runs this sample; sample 0 has every notch off
  int64_t v[3] = {x[0], x[1], x[2]};
  bool clipped[3] = {false, false, false};
  // a change of the link restarts every notch after this sample
  const bool relink = link != snap_link_;
  for (int i = 0; i < 8; i++) {
    Word cw[3];
    bool running[3];
    int64_t gradient = 0;
    bool adapt_linked = false;
    for (int l = 0; l < 3; l++) {
      const Word pw = decode(snap_ctrl_, snap_link_ ? snap_cfg_[0][i] : snap_cfg_[l][i]);
      cw[l] = decode(ctrl, link ? cfg[0][i] : cfg[l][i]);
      running[l] = n_ > 0 && pw.en;
      if (!running[l]) continue;
      const unsigned k = pw.k, sh = (snap_ctrl_ >> 4) & 15;
      const int64_t s1 = s1_[l][i], s2 = s2_[l][i];
      const int64_t c = cos_q15(f_[l][i] >> 16);
      const int64_t m = fshr((__int128)c * s1, 14);
      const int64_t q = -(m >> k) + (s2 >> (k - 1)) - (s2 >> (2 * k));
      const int64_t t = fshr((__int128)(pw.d + 1) * q + 128, 8);
      const int64_t yv = clamp(v[l] + t, -32768, 32767);
      const int64_t sr = v[l] + m - s2 + q, sc = clamp(sr, INT32_MIN, INT32_MAX);
      const int64_t er = v[l] + q, e = clamp(er, -32768, 32767);
      if (yv != v[l] + t || sc != sr || e != er) clipped[l] = true;
      if (!pw.frz) {
        const int64_t a = clamp(s1 >> k, -32768, 32767);
        const int sign = int((e > 0) - (e < 0)) * int((a > 0) - (a < 0));
        if (snap_link_) {
          // one frequency for the three channels, moved by the sign of their summed products
          gradient += e * a;
          adapt_linked = true;
        } else {
          const int64_t delta = int64_t(sign) * (int64_t(1) << (22 - sh));
          const int64_t f = int64_t(f_[l][i]) - delta;

          // The side comes from f0 of this sample's snapshot, not from the frequency reached.
          const bool upper = cw[l].f0 >= kBandSplit;
          const int64_t lo = upper ? int64_t(kBandHi) << 16 : kFmin;
          const int64_t hi = upper ? kFmax : int64_t(kBandLo) << 16;
          const int64_t fc = clamp(f, lo, hi);
          lim_[l][i] = fc != f;
          f_[l][i] = uint32_t(fc);
        }
      } else {
        // a frozen notch makes no correction, so nothing was clamped
        lim_[l][i] = false;
      }
      s2_[l][i] = int32_t(s1);
      s1_[l][i] = int32_t(sc);
      v[l] = yv;
    }
    if (adapt_linked) {
      const unsigned sh = (snap_ctrl_ >> 4) & 15;
      const int64_t delta = int64_t((gradient > 0) - (gradient < 0)) * (int64_t(1) << (22 - sh));
      const int64_t f = int64_t(f_[0][i]) - delta;
      const bool upper = cw[0].f0 >= kBandSplit;
      const int64_t lo = upper ? int64_t(kBandHi) << 16 : kFmin;
      const int64_t hi = upper ? kFmax : int64_t(kBandLo) << 16;
      const int64_t fc = clamp(f, lo, hi);
      for (int l = 0; l < 3; l++) {
        lim_[l][i] = fc != f;
        f_[l][i] = uint32_t(fc);
      }
    }
    // adapting or frozen, out of the guard band of this sample's width
    for (int l = 0; l < 3; l++) {
      if (!running[l]) continue;
      const int64_t f = cw[l].guard_hold(int64_t(f_[l][i]));
      f_[l][i] = uint32_t(f);
      guard_[l][i] = f == cw[l].guard_edge();
    }
    // not running, disabled in the snapshot of this sample, or the link changed: back to the initial
    // frequency held out of the guard band
    for (int l = 0; l < 3; l++)
      if (!running[l] || !cw[l].en || relink) {
        s1_[l][i] = s2_[l][i] = 0;
        f_[l][i] = uint32_t(cw[l].guard_hold(int64_t(cw[l].f0) << 16));
        lim_[l][i] = false;
        guard_[l][i] = false;
      }
  }
  for (int l = 0; l < 3; l++) {
    if (clipped[l]) clip_[l] = uint16_t(clip_[l] + 1);
    y[l] = int16_t(v[l]);
  }
  snap_ctrl_ = ctrl;
  snap_link_ = link;
  for (int l = 0; l < 3; l++)
    for (int i = 0; i < 8; i++) snap_cfg_[l][i] = cfg[l][i];
  written_ = true;

  // delay report of the notches running for sample n + 1, after every 256th sample
  reported_ = (n_ & 255) == 255;
  if (reported_) {
    BgNotchDly r;
    for (int l = 0; l < 3; l++) {
      std::vector<Sect> set;
      for (int i = 0; i < 8; i++) {
        const Word w = decode(snap_ctrl_, snap_link_ ? snap_cfg_[0][i] : snap_cfg_[l][i]);
        if (w.en) set.push_back({cos_q15(f_[l][i] >> 16), w.k, w.d});
      }
      channel_report(set, &r.phase[l], &r.group[l]);
    }
    report_ = r;
  }
  n_++;
}
