// Tracking unit of the reference model (tracking section)

#include <cmath>
#include <vector>

#include "bg_model_units.h"

namespace {

// rnd(x, s) = floor((x + 2^(s-1)) / 2^s)
inline int64_t rnd(__int128 x, unsigned s) {
  return int64_t((x + ((__int128)1 << (s - 1))) >> s);
}
inline int64_t floordiv_pow2(__int128 x, unsigned s) { return int64_t(x >> s); }
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }

const int32_t kEre[10] = {32767, 26509, 10126, -10126, -26509, -32767, -26509, -10126, 10126, 26509};
const int32_t kEim[10] = {0, 19260, 31163, 31163, 19260, 0, -19260, -31163, -31163, -19260};
const int32_t kC[17] = {0, 0, -771, -451, -320, -248, -203, -171, -148, -131, -117, -106, -97, -89, -82, -77, -72};

struct Cplx {
  int64_t re = 0, im = 0;
};

// interp(Pa, Pb, u) = Pa + floor(((Pb - Pa) * u + 2^15) / 2^16)
inline int64_t interp1(int64_t a, int64_t b, uint32_t u) {
  return a + floordiv_pow2((__int128)(b - a) * u + (1 << 15), 16);
}
inline Cplx interp(const BgCplx64& a, const BgCplx64& b, uint32_t u) {
  return Cplx{interp1(a.re, b.re, u), interp1(a.im, b.im, u)};
}

int32_t tlog_table(unsigned m) {
  return int32_t(std::floor(4096.0 * std::log2(1.0 + m / 256.0) + 0.5));
}

}  // namespace

struct BgTrack::SlotState {
  // settings
  bool data_accum = false;
  unsigned s10 = 0;
  int32_t w_re[2] = {0, 0}, w_im[2] = {0, 0};
  uint32_t loop = 0, lock_word = 0;
  // group
  bool open = false;
  bool empty = true;
  unsigned measured = 0, blanked = 0, lost = 0;
  bool cancelled = false;
  BgJob token;
  bool latched = false;  // notch set latched by the group's first window
  BgNotchDly notch;
  Rot rot[2];
  uint32_t phi = 0;
  std::array<BgCplx64, 16> acc{};
  uint64_t q = 0;
  int64_t a_re[2] = {0, 0}, a_im[2] = {0, 0};
  // loop state
  bool init = false;
  int64_t rate = 0;
  int32_t xenv = 0;
  bool snr_valid = false;
  int16_t snr = 0;
  bool lock = false;
  unsigned count = 0;
  unsigned gear = 0;
};

BgTrack::BgTrack() : st_(new std::vector<SlotState>(32)) {
  rot_[0] = rot_[1] = notch_rotation(dc_delay(dc_shift_));
}

BgTrack::~BgTrack() { delete st_; }

void BgTrack::reset() {
  for (auto& s : *st_) {
    s.open = false;
    s.empty = true;
    s.init = false;
    s.measured = s.blanked = s.lost = 0;
  }
  published_ = BgNotchDly();
  dc_shift_ = 10;
  rot_[0] = rot_[1] = notch_rotation(dc_delay(dc_shift_));
}

void BgTrack::cfg_word(unsigned slot, unsigned word, uint32_t data) {
  SlotState& s = (*st_)[slot & 31];
  switch (word) {
    case 0: s.data_accum = (data >> 2) & 1; break;
    case 6: s.s10 = (data & 0xFFFF) % 10; break;
    case 9:
      s.w_re[0] = int16_t(data & 0xFFFF);
      s.w_im[0] = int16_t(data >> 16);
      break;
    case 10:
      s.w_re[1] = int16_t(data & 0xFFFF);
      s.w_im[1] = int16_t(data >> 16);
      break;
    case 11: s.loop = data; break;
    case 12: s.lock_word = data; break;
    default: break;
  }
}

int32_t BgTrack::dc_delay(unsigned dc_shift) {
  static const int32_t kDdc[16] = {-131072, -83272, -43232, -21124, -10330, -5096, -2529, -1260,
                                   -629,    -314,   -157,   -78,    -39,    -20,   -10,   -5};
  return kDdc[dc_shift & 15];
}

BgTrack::Rot BgTrack::notch_rotation(int64_t delay) {
  uint32_t alpha = uint32_t(floordiv_pow2((__int128)delay * 6710886 + (1 << 25), 26)) & 0xFFFF;
  BgCordic c(16, 16, 16);
  BgCordicResult r = c.rotate(19897, 0, alpha);
  Rot o;
  o.re = int32_t(clamp(r.x, -32767, 32767));
  o.im = int32_t(clamp(r.y, -32767, 32767));
  return o;
}

void BgTrack::set_notch(const BgNotchDly& d, unsigned dc_shift) {
  dc_shift &= 15;
  if (d == published_ && dc_shift == dc_shift_) return;
  published_ = d;
  dc_shift_ = dc_shift;
  rot_[0] = notch_rotation(int64_t(d.phase[0]) + dc_delay(dc_shift));
  rot_[1] = notch_rotation(int64_t(d.phase[1]) + dc_delay(dc_shift));
}

int32_t BgTrack::snr_log2(uint64_t x) {
  if (x == 0) return 0;
  int b = 63 - __builtin_clzll(x);
  uint64_t m = b >= 8 ? (x >> (b - 8)) : (x << (8 - b));
  m -= 256;
  return b * 4096 + tlog_table(unsigned(m));
}

int16_t BgTrack::snr_estimate(uint64_t num, uint64_t den, unsigned n, int8_t snr_ofs) {
  if (den == 0) return 32767;
  int64_t d = int64_t(snr_log2(num)) - int64_t(snr_log2(den));
  int64_t v = floordiv_pow2((__int128)d * 12330 + (1 << 15), 16) + kC[n] - 64 * int64_t(snr_ofs);
  return int16_t(clamp(v, -32768, 32767));
}

bool BgTrack::result(const BgCorrRsp& r, BgGroup* grp, std::vector<BgPpmPulse>* ppm) {
  SlotState& s = (*st_)[r.job.slot & 31];

  if (r.res == BgRes::kToken) {
    s.open = true;
    s.empty = true;
    s.measured = s.blanked = s.lost = 0;
    s.cancelled = false;
    s.token = r.job;
    s.phi = bg_phase_ref(r.job.g_int, r.job.g_frac);
    s.q = 0;
    s.a_re[0] = s.a_re[1] = s.a_im[0] = s.a_im[1] = 0;
    s.latched = false;
    return false;
  }
  if (!s.open) return false;

  // the group's first window, whatever its result, latches the chosen notch set
  if (!s.latched) {
    s.latched = true;
    s.notch = published_;
    s.rot[0] = rot_[0];
    s.rot[1] = rot_[1];
  }

  if (r.res == BgRes::kBlank) {
    s.blanked++;
  } else if (r.res == BgRes::kLost) {
    s.lost++;
  } else {
    bool accumulate = !r.job.data || s.data_accum;
    unsigned k = (r.job.pulse * s.s10) % 10;
    // per-loop vectors: notch rotation, alignment, weight
    int64_t v_re[2], v_im[2];
    for (int l = 0; l < 2; l++) {
      int64_t q_re = rnd((__int128)s.rot[l].re * kEre[k] - (__int128)s.rot[l].im * kEim[k], 15);
      int64_t q_im = rnd((__int128)s.rot[l].re * kEim[k] + (__int128)s.rot[l].im * kEre[k], 15);
      v_re[l] = rnd((__int128)s.w_re[l] * q_re - (__int128)s.w_im[l] * q_im, 15);
      v_im[l] = rnd((__int128)s.w_re[l] * q_im + (__int128)s.w_im[l] * q_re, 15);
    }
    BgPpmPulse pp;
    for (unsigned d = 0; d < 16; d++) {
      const BgCplx64* c[2] = {&r.c0[d], &r.c1[d]};
      int64_t a_re[2], a_im[2];
      __int128 sum_re = 0, sum_im = 0;
      for (int l = 0; l < 2; l++) {
        a_re[l] = clamp(rnd(c[l]->re, 12), -(1 << 23), (1 << 23) - 1);
        a_im[l] = clamp(rnd(c[l]->im, 12), -(1 << 23), (1 << 23) - 1);
        sum_re += (__int128)a_re[l] * v_re[l] - (__int128)a_im[l] * v_im[l];
        sum_im += (__int128)a_re[l] * v_im[l] + (__int128)a_im[l] * v_re[l];
      }
      int64_t y_re = rnd(sum_re, 15), y_im = rnd(sum_im, 15);
      pp.c[d].re = y_re;
      pp.c[d].im = y_im;
      if (accumulate) {
        if (s.empty) {
          s.acc[d].re = y_re;
          s.acc[d].im = y_im;
        } else {
          s.acc[d].re = int32_t(uint32_t(s.acc[d].re + y_re));
          s.acc[d].im = int32_t(uint32_t(s.acc[d].im + y_im));
        }
        if (d == 8) {
          s.q += uint64_t(y_re * y_re + y_im * y_im);
          for (int l = 0; l < 2; l++) {
            s.a_re[l] += a_re[l];
            s.a_im[l] += a_im[l];
          }
        }
      }
    }
    if (accumulate) {
      s.empty = false;
      s.measured++;
    }
    if (r.job.cancel_en) s.cancelled = true;
    if (r.job.data && ppm) {
      pp.slot = r.job.slot;
      pp.parity = r.job.parity;
      pp.ts = s.token.ts;
      pp.seq = r.job.seq;
      pp.pulse = r.job.pulse;
      pp.sub = r.job.sub;
      pp.ref_phase = s.phi;
      ppm->push_back(pp);
    }
  }
  if (!r.job.last) return false;

  // group engine
  s.open = false;
  BgGroup g;
  BgGrpHdr& h = g.hdr;
  h.slot = r.job.slot;
  h.seq = s.token.seq;
  h.parity = s.token.parity;
  h.start = s.token.start;
  h.late = s.token.late;
  h.g_int = s.token.g_int;
  h.g_frac = s.token.g_frac;
  h.ts = s.token.ts;
  h.measured = s.measured;
  h.blanked = s.blanked;
  h.lost = s.lost;
  h.cancelled = s.cancelled;
  h.sub = r.job.sub;
  h.notch = s.notch;
  unsigned n = s.measured;
  if (n > 0) g.p = s.acc;

  if (s.token.start || !s.init) {
    s.init = true;
    s.rate = 0;
    s.xenv = 0;
    s.snr_valid = false;
    s.snr = 0;
    s.lock = false;
    s.count = 0;
    s.gear = 0;
  }
  bool lock_before = s.lock;

  uint32_t s16 = r.job.sub >> 16;
  Cplx z{0, 0};
  if (n > 0) z = interp(g.p[8], g.p[9], s16);
  h.coast = n == 0 || (z.re == 0 && z.im == 0);

  // LOOP word
  const unsigned kp_m = s.loop & 0x7F, kp_e = (s.loop >> 7) & 0xF;
  const unsigned ki_m = (s.loop >> 11) & 0x7F, ki_e = (s.loop >> 18) & 0xF;
  const unsigned ke_e = (s.loop >> 22) & 0x7, snr_e = (s.loop >> 25) & 0x3;
  const unsigned gear_steps = (s.loop >> 27) & 0x3, gear_len = (s.loop >> 29) & 0x7;
  BgCordic cordic(32, 16, 16);

  if (h.coast) {
    h.phase_err = 0;
    h.phase_step = 0;
    h.rate = s.rate;
    h.carrier_phase = s.phi;
    h.env_err = 4 * s.xenv;
    h.snr = s.snr_valid ? s.snr : 0;
    h.lock = s.lock;
    h.lock_chg = false;
    *grp = g;
    return true;
  }

  // carrier loop
  BgCordicResult zc = cordic.vector(z.re, z.im);
  uint32_t theta32 = (zc.angle & 0xFFFF) << 16;
  int32_t e = int32_t(s.phi - theta32);
  int64_t delta = 10 * int64_t(e);
  // gear boost from the measured groups since initialisation (state before this group)
  int boost = 0;
  if (gear_len != 0) {
    int passed = 0;
    for (unsigned t = 1; t <= 3; t++)
      if (4 * t * gear_len <= s.gear) passed++;
    boost = int(gear_steps) - passed;
    if (boost < 0) boost = 0;
  }
  const unsigned sp = unsigned(7 + int(kp_e) - boost), si = unsigned(7 + int(ki_e) - 2 * boost);
  int64_t step = floordiv_pow2((__int128)delta * kp_m + ((__int128)1 << (sp - 1)), sp);
  int64_t rinc = floordiv_pow2((__int128)delta * ki_m + ((__int128)1 << (si - 1)), si);
  if (s.gear < 63) s.gear++;
  const int64_t kMax48 = (int64_t(1) << 47) - 1;
  s.rate = clamp(s.rate + rinc, -kMax48, kMax48);
  h.phase_err = e;
  h.phase_step = step;
  h.rate = s.rate;
  h.carrier_phase = theta32;

  // envelope loop
  int64_t pos = 8 * 65536 + int64_t(s16) + s.xenv;
  int i = int(pos >> 16);
  uint32_t u = uint32_t(pos & 0xFFFF);
  Cplx ee = interp(g.p[i - 1], g.p[i], u);
  Cplx la = interp(g.p[i + 1], g.p[i + 2], u);
  int64_t me = cordic.vector(ee.re, ee.im).x;
  int64_t ml = cordic.vector(la.re, la.im).x;
  int64_t dsum = ml + me, ddif = ml - me;
  int64_t dd = 0;
  if (dsum != 0) {
    int64_t mag = ddif < 0 ? -ddif : ddif;
    BgDivResult q = bg_div(uint64_t(mag), uint64_t(dsum), 40, 40, 20, 16);
    dd = ddif < 0 ? -int64_t(q.quo) : int64_t(q.quo);
  }
  s.xenv = int32_t(clamp(s.xenv + floordiv_pow2(dd, ke_e), -6 * 65536, 5 * 65536));
  h.env_err = 4 * s.xenv;

  // SNR and lock
  if (n >= 2) {
    const BgCplx64& S = g.p[8];
    uint64_t num = uint64_t(S.re * S.re) + uint64_t(S.im * S.im);
    uint64_t den = uint64_t(n) * s.q - num;
    int8_t ofs = int8_t(s.lock_word >> 24);
    int16_t snr_g = snr_estimate(num, den, n, ofs);
    last_snr_ = {num, den, s.q, snr_g};
    if (!s.snr_valid) {
      s.snr = snr_g;
      s.snr_valid = true;
    } else {
      s.snr = int16_t(s.snr + floordiv_pow2(int64_t(snr_g) - s.snr, snr_e));
    }
    int32_t on = int8_t(s.lock_word & 0xFF) * 128, off = int8_t((s.lock_word >> 8) & 0xFF) * 128;
    unsigned on_cnt = (s.lock_word >> 16) & 0xF, off_cnt = (s.lock_word >> 20) & 0xF;
    if (on_cnt == 0) on_cnt = 1;
    if (off_cnt == 0) off_cnt = 1;
    if (!s.lock) {
      if (s.snr >= on) s.count++; else s.count = 0;
      if (s.count >= on_cnt) {
        s.lock = true;
        s.count = 0;
      }
    } else {
      if (s.snr < off) s.count++; else s.count = 0;
      if (s.count >= off_cnt) {
        s.lock = false;
        s.count = 0;
      }
    }
  }
  h.snr = s.snr_valid ? s.snr : 0;
  h.lock = s.lock;
  h.lock_chg = s.lock != lock_before;

  // amplitude for the canceller
  const int64_t rn = (65536 + int64_t(n) / 2) / int64_t(n);
  g.amp_valid = true;
  for (int l = 0; l < 2; l++) {
    g.amp_re[l] = int32_t(clamp(floordiv_pow2((__int128)s.a_re[l] * rn + (1 << 21), 22), -32767, 32767));
    g.amp_im[l] = int32_t(clamp(floordiv_pow2((__int128)s.a_im[l] * rn + (1 << 21), 22), -32767, 32767));
  }
  *grp = g;
  return true;
}
