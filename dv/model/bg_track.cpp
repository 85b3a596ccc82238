// Tracking unit of the reference model (tracking section)

#include <cmath>
#include <vector>

#include "bg_model_null.h"
#include "bg_model_units.h"

namespace {

// rnd(x, s) = floor((x + 2^(s-1)) / 2^s)
inline int64_t rnd(__int128 x, unsigned s) {
  return int64_t((x + ((__int128)1 << (s - 1))) >> s);
}
inline int64_t floordiv_pow2(__int128 x, unsigned s) { return int64_t(x >> s); }
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline bool fits(__int128 x, unsigned bits) {
  return x >= -((__int128)1 << (bits - 1)) && x < ((__int128)1 << (bits - 1));
}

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
  bool null_bit = false;
  unsigned s10 = 0;
  int32_t w_re[3] = {0, 0, 0}, w_im[3] = {0, 0, 0};
  uint32_t loop = 0, lock_word = 0;
  // group
  bool open = false;
  bool empty = true;
  unsigned measured = 0, blanked = 0, lost = 0;
  bool cancelled = false;
  BgJob token;
  bool latched = false;  // notch set latched by the group's first window
  BgNotchDly notch;
  Rot rot[3];
  // weight set chosen at the first window
  unsigned mat_k = 0;
  bool adaptive = false, fallback = false;
  // source of the last nulling group, and a switch group's responses (new, old) fitted to 32 bits
  bool src_measured = false;
  bool sig_switch = false;
  int64_t sw_new_re = 0, sw_new_im = 0, sw_old_re = 0, sw_old_im = 0;
  int32_t wg_re[3] = {0, 0, 0}, wg_im[3] = {0, 0, 0};
  uint32_t phi = 0;
  std::array<BgCplx64, 16> acc{};
  uint64_t q = 0;
  int64_t a_re[3] = {0, 0, 0}, a_im[3] = {0, 0, 0};
  int64_t b_re[3] = {0, 0, 0}, b_im[3] = {0, 0, 0};  // signature sums S_l of the group
  // spatial signature
  int64_t sig_re[3] = {0, 0, 0}, sig_im[3] = {0, 0, 0};
  unsigned nsig = 0;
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

BgTrack::BgTrack(bool e_built) : st_(new std::vector<SlotState>(32)), e_built_(e_built), mats_(new BgNullPair) {
  rot_[0] = rot_[1] = rot_[2] = notch_rotation(dc_delay(dc_shift_));
  mats_->reset();
}

BgTrack::~BgTrack() {
  delete st_;
  delete mats_;
}

void BgTrack::reset() {
  for (auto& s : *st_) {
    s.open = false;
    s.empty = true;
    s.init = false;
    s.src_measured = false;
    s.measured = s.blanked = s.lost = 0;
  }
  published_ = BgNotchDly();
  dc_shift_ = 10;
  rot_[0] = rot_[1] = rot_[2] = notch_rotation(dc_delay(dc_shift_));
  mats_->reset();
}

void BgTrack::publish(const BgNullMat& m) {
  if (e_built_) mats_->publish(m);
}

void BgTrack::signature(unsigned slot, int64_t re[3], int64_t im[3], unsigned* nsig) const {
  const SlotState& s = (*st_)[slot & 31];
  for (int l = 0; l < 3; l++) {
    re[l] = s.sig_re[l];
    im[l] = s.sig_im[l];
  }
  *nsig = s.nsig;
}

void bg_null_entry(const BgNullMat& m, unsigned i, unsigned j, int64_t* re, int64_t* im) {
  if (i == j) {
    *re = m.diag[i];
    *im = 0;
    return;
  }
  const unsigned lo = i < j ? i : j, hi = i < j ? j : i;
  const unsigned idx = lo == 0 ? (hi == 1 ? 0 : 1) : 2;
  *re = m.off[idx].re;
  *im = i < j ? m.off[idx].im : -int64_t(m.off[idx].im);
}

bool BgNullUnit::sample(uint64_t m, const BgCplx16 x[3], BgNullEnd* end, BgNullStat* stat) {
  if (!unit_.sample(m, x, end)) return false;
  if (stat) {
    const BgNullR& r = unit_.rs();
    for (int i = 0; i < 3; i++) {
      stat->r_diag[i] = int32_t(r[i]);
      stat->r_off_re[i] = int32_t(r[3 + 2 * i]);
      stat->r_off_im[i] = int32_t(r[4 + 2 * i]);
    }
    stat->mat = unit_.mat();
    stat->m_exp = unit_.sm();
    stat->r_exp = unit_.sr();
  }
  return true;
}

BgWeights BgTrack::null_weights(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3],
                                const int32_t w_re[3], const int32_t w_im[3], unsigned den_e) {
  BgWeights r;

  int64_t al_re[3], al_im[3], be_re[3], be_im[3];
  steer(m, sig_re, sig_im, al_re, al_im, be_re, be_im, &r.sh, &r.sb);
  bool any = false;
  for (int l = 0; l < 3; l++) any = any || al_re[l] != 0 || al_im[l] != 0;
  if (!any) {
    r.fall = BgWeightFall::kZeroSig;
    return r;
  }

  // den = Re(alpha^H beta)
  int64_t den = 0;
  for (int l = 0; l < 3; l++) den += al_re[l] * be_re[l] + al_im[l] * be_im[l];
  r.den = den;
  if ((__int128)den < ((__int128)1 << den_e)) {
    r.fall = BgWeightFall::kDen;
    return r;
  }

  // num = w^T alpha, scaled to 18 bits
  int64_t num_re = 0, num_im = 0;
  for (int l = 0; l < 3; l++) {
    num_re += int64_t(w_re[l]) * al_re[l] - int64_t(w_im[l]) * al_im[l];
    num_im += int64_t(w_re[l]) * al_im[l] + int64_t(w_im[l]) * al_re[l];
  }
  unsigned sn = 0;
  while (!fits(num_re >> sn, 18) || !fits(num_im >> sn, 18)) sn++;
  r.sn = sn;
  const int64_t nu_re = num_re >> sn, nu_im = num_im >> sn;

  // reciprocal of den normalized to [2^17, 2^18)
  const int e = 63 - __builtin_clzll(uint64_t(den));
  const uint64_t dn = e <= 17 ? uint64_t(den) << (17 - e) : uint64_t(den) >> (e - 17);
  r.e = e;
  r.rec = bg_div(uint64_t(1) << 17, dn, 18, 18, 19, 18).quo;
  const int64_t f_re = rnd((__int128)nu_re * int64_t(r.rec), 18);
  const int64_t f_im = rnd((__int128)nu_im * int64_t(r.rec), 18);
  r.f_re = f_re;
  r.f_im = f_im;

  // u = f conj(beta) / 2^T
  const int t = e - int(sn);
  r.t = t;
  if (t < 1) {
    r.fall = BgWeightFall::kShift;
    return r;
  }
  for (int l = 0; l < 3; l++) {
    const int64_t ur = rnd((__int128)f_re * be_re[l] + (__int128)f_im * be_im[l], unsigned(t));
    const int64_t ui = rnd((__int128)f_im * be_re[l] - (__int128)f_re * be_im[l], unsigned(t));
    if (!fits(ur, 18) || !fits(ui, 18)) {
      r.fall = BgWeightFall::kRange;
      for (int k = 0; k < 3; k++) r.u_re[k] = r.u_im[k] = 0;
      return r;
    }
    r.u_re[l] = int32_t(ur);
    r.u_im[l] = int32_t(ui);
  }
  return r;
}

BgSwitchResp BgTrack::switch_responses(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3],
                                       const int32_t w_re[3], const int32_t w_im[3]) {
  BgSwitchResp r;

  // steps 1, 2 and 4 of the weights on the signature, with the responses unshifted
  int64_t al_re[3], al_im[3], be_re[3], be_im[3];
  unsigned sh, sb;
  steer(m, sig_re, sig_im, al_re, al_im, be_re, be_im, &sh, &sb);
  for (int l = 0; l < 3; l++) {
    r.m_re += int64_t(w_re[l]) * al_re[l] - int64_t(w_im[l]) * al_im[l];
    r.m_im += int64_t(w_re[l]) * al_im[l] + int64_t(w_im[l]) * al_re[l];
    r.s_re += int64_t(w_re[l]) * be_re[l] - int64_t(w_im[l]) * be_im[l];
    r.s_im += int64_t(w_re[l]) * be_im[l] + int64_t(w_im[l]) * be_re[l];
  }
  return r;
}

void BgTrack::steer(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3], int64_t al_re[3],
                    int64_t al_im[3], int64_t be_re[3], int64_t be_im[3], unsigned* sh, unsigned* sb) {
  // signature scaled to 16 bits
  *sh = 0;
  for (; *sh < 16; ++*sh) {
    bool ok = true;
    for (int l = 0; l < 3; l++) ok = ok && fits(sig_re[l] >> *sh, 16) && fits(sig_im[l] >> *sh, 16);
    if (ok) break;
  }
  for (int l = 0; l < 3; l++) {
    al_re[l] = sig_re[l] >> *sh;
    al_im[l] = sig_im[l] >> *sh;
  }

  // b = M alpha, scaled to 18 bits
  int64_t b_re[3], b_im[3];
  for (unsigned i = 0; i < 3; i++) {
    b_re[i] = b_im[i] = 0;
    for (unsigned j = 0; j < 3; j++) {
      int64_t mr, mi;
      bg_null_entry(m, i, j, &mr, &mi);
      b_re[i] += mr * al_re[j] - mi * al_im[j];
      b_im[i] += mr * al_im[j] + mi * al_re[j];
    }
  }
  *sb = 0;
  for (;; ++*sb) {
    bool ok = true;
    for (int l = 0; l < 3; l++) ok = ok && fits(b_re[l] >> *sb, 18) && fits(b_im[l] >> *sb, 18);
    if (ok) break;
  }
  for (int l = 0; l < 3; l++) {
    be_re[l] = b_re[l] >> *sb;
    be_im[l] = b_im[l] >> *sb;
  }
}

void BgTrack::fit32(int64_t* re, int64_t* im) {
  unsigned sh = 0;
  while (!fits(*re >> sh, 32) || !fits(*im >> sh, 32)) sh++;
  *re >>= sh;
  *im >>= sh;
}

int16_t BgTrack::switch_phase(int64_t new_re, int64_t new_im, int64_t old_re, int64_t old_im) {
  BgCordic cordic(32, 16, 16);
  auto turn = [&](int64_t re, int64_t im) -> uint32_t {
    if (re == 0 && im == 0) return 0;
    return cordic.vector(re, im).angle & 0xFFFF;
  };
  const uint32_t t_new = turn(new_re, new_im), t_old = turn(old_re, old_im);
  return int16_t(uint16_t((t_new - t_old) & 0xFFFF));
}

void BgTrack::cfg_word(unsigned slot, unsigned word, uint32_t data, uint32_t ext) {
  SlotState& s = (*st_)[slot & 31];
  switch (word) {
    case 0:
      s.data_accum = (data >> 2) & 1;
      s.null_bit = (data >> 3) & 1;
      break;
    case 6: s.s10 = (data & 0xFFFF) % 10; break;
    case 9:
      s.w_re[0] = int16_t(data & 0xFFFF);
      s.w_im[0] = int16_t(data >> 16);
      break;
    case 10:
      s.w_re[1] = int16_t(data & 0xFFFF);
      s.w_im[1] = int16_t(data >> 16);
      s.w_re[2] = e_built_ ? int16_t(ext & 0xFFFF) : 0;
      s.w_im[2] = e_built_ ? int16_t(ext >> 16) : 0;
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
  for (int l = 0; l < 3; l++) rot_[l] = notch_rotation(int64_t(d.phase[l]) + dc_delay(dc_shift));
}

void BgTrack::choose_weights(SlotState& s, const BgJob& first) {
  const BgNullMat& m = mats_->choose(first.m0 + 40);
  s.mat_k = m.k & 15;
  s.adaptive = s.fallback = s.sig_switch = false;
  for (int l = 0; l < 3; l++) {
    s.wg_re[l] = s.w_re[l];
    s.wg_im[l] = s.w_im[l];
  }
  if (!e_built_ || !s.null_bit || m.ident) return;

  // A group that initialises the slot's state counts as unlocked, because its loop state and
  // signature are cleared by this very group, so it is steered and never a switch group.
  const bool fresh = s.token.start || !s.init;
  const bool measured = !fresh && s.lock && s.nsig >= (1u << s.mat_k);
  s.sig_switch = !fresh && measured != s.src_measured;
  s.src_measured = measured;
  if (s.sig_switch) {
    BgSwitchResp r = switch_responses(m, s.sig_re, s.sig_im, s.w_re, s.w_im);
    fit32(&r.m_re, &r.m_im);
    fit32(&r.s_re, &r.s_im);
    s.sw_new_re = measured ? r.m_re : r.s_re;
    s.sw_new_im = measured ? r.m_im : r.s_im;
    s.sw_old_re = measured ? r.s_re : r.m_re;
    s.sw_old_im = measured ? r.s_im : r.m_im;
  }
  if (m.sat) {
    s.fallback = true;
    return;
  }
  // look direction: the signature, or conj(w) for the steered source
  int64_t a_re[3], a_im[3];
  for (int l = 0; l < 3; l++) {
    a_re[l] = measured ? s.sig_re[l] : int64_t(s.w_re[l]);
    a_im[l] = measured ? s.sig_im[l] : -int64_t(s.w_im[l]);
  }
  const BgWeights w = null_weights(m, a_re, a_im, s.w_re, s.w_im, den_e_);
  if (w.fall != BgWeightFall::kNone) {
    s.fallback = true;
    return;
  }
  s.adaptive = true;
  for (int l = 0; l < 3; l++) {
    s.wg_re[l] = w.u_re[l];
    s.wg_im[l] = w.u_im[l];
  }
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

// Signature rules of a group that is not coast: a group locked before is counted, and a group that
// loses lock empties the average (its words stay for a switch group to read)
void BgTrack::update_signature(SlotState& s, bool lock_before) {
  if (lock_before) {
    for (int l = 0; l < 3; l++) {
      if (s.nsig == 0) {
        s.sig_re[l] = s.b_re[l];
        s.sig_im[l] = s.b_im[l];
      } else {
        s.sig_re[l] += (s.b_re[l] - s.sig_re[l]) >> s.mat_k;
        s.sig_im[l] += (s.b_im[l] - s.sig_im[l]) >> s.mat_k;
      }
    }
    if (s.nsig < (1u << 15)) s.nsig++;
  }
  if (lock_before && !s.lock) s.nsig = 0;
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
    for (int l = 0; l < 3; l++) s.a_re[l] = s.a_im[l] = s.b_re[l] = s.b_im[l] = 0;
    s.latched = false;
    return false;
  }
  if (!s.open) return false;

  // the group's first window, whatever its result, latches the chosen notch set and weight set
  if (!s.latched) {
    s.latched = true;
    s.notch = published_;
    for (int l = 0; l < 3; l++) s.rot[l] = rot_[l];
    choose_weights(s, r.job);
  }

  if (r.res == BgRes::kBlank) {
    s.blanked++;
  } else if (r.res == BgRes::kLost) {
    s.lost++;
  } else {
    bool accumulate = !r.job.data || s.data_accum;
    unsigned k = (r.job.pulse * s.s10) % 10;
    // per-channel vectors: notch rotation, alignment, weight
    int64_t q_re[3], q_im[3], v_re[3], v_im[3];
    for (int l = 0; l < 3; l++) {
      q_re[l] = rnd((__int128)s.rot[l].re * kEre[k] - (__int128)s.rot[l].im * kEim[k], 15);
      q_im[l] = rnd((__int128)s.rot[l].re * kEim[k] + (__int128)s.rot[l].im * kEre[k], 15);
      v_re[l] = rnd((__int128)s.wg_re[l] * q_re[l] - (__int128)s.wg_im[l] * q_im[l], 15);
      v_im[l] = rnd((__int128)s.wg_re[l] * q_im[l] + (__int128)s.wg_im[l] * q_re[l], 15);
    }
    static const std::array<BgCplx64, 16> kZero{};
    const std::array<BgCplx64, 16>& c2 = e_built_ ? r.c2 : kZero;
    BgPpmPulse pp;
    for (unsigned d = 0; d < 16; d++) {
      const BgCplx64* c[3] = {&r.c0[d], &r.c1[d], &c2[d]};
      int64_t a_re[3], a_im[3];
      __int128 sum_re = 0, sum_im = 0;
      for (int l = 0; l < 3; l++) {
        a_re[l] = clamp(rnd(c[l]->re, 12), -(1 << 23), (1 << 23) - 1);
        a_im[l] = clamp(rnd(c[l]->im, 12), -(1 << 23), (1 << 23) - 1);
        sum_re += (__int128)a_re[l] * v_re[l] - (__int128)a_im[l] * v_im[l];
        sum_im += (__int128)a_re[l] * v_im[l] + (__int128)a_im[l] * v_re[l];
      }
      const int64_t kY = int64_t(1) << 27;
      int64_t y_re = clamp(rnd(sum_re, 15), -kY, kY - 1), y_im = clamp(rnd(sum_im, 15), -kY, kY - 1);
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
          for (int l = 0; l < 3; l++) {
            s.a_re[l] += a_re[l];
            s.a_im[l] += a_im[l];
            s.b_re[l] += rnd((__int128)a_re[l] * q_re[l] - (__int128)a_im[l] * q_im[l], 15);
            s.b_im[l] += rnd((__int128)a_re[l] * q_im[l] + (__int128)a_im[l] * q_re[l], 15);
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
  h.adaptive = s.adaptive;
  h.fallback = s.fallback;
  h.sig_switch = s.sig_switch;
  g.nullu_valid = e_built_;
  g.nullu.slot = h.slot;
  g.nullu.adaptive = s.adaptive;
  g.nullu.fallback = s.fallback;
  for (int l = 0; l < 3; l++) {
    g.nullu.u_re[l] = s.wg_re[l];
    g.nullu.u_im[l] = s.wg_im[l];
  }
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
    s.nsig = 0;
    s.src_measured = false;
  }
  const bool lock_before = s.lock;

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

  // source switch: the responses' phase difference, taken out of the carrier loop
  int32_t d = 0;
  if (s.sig_switch) {
    d = switch_phase(s.sw_new_re, s.sw_new_im, s.sw_old_re, s.sw_old_im);
    h.switch_phase = int16_t(d);
  }
  const int64_t switch_step = -655360 * int64_t(d);

  if (h.coast) {
    h.phase_err = 0;
    h.phase_step = switch_step;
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
  int32_t e = int32_t(s.phi + (uint32_t(d) << 16) - theta32);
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
  h.phase_step = step + switch_step;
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
  update_signature(s, lock_before);

  // amplitude for the canceller
  const int64_t rn = (65536 + int64_t(n) / 2) / int64_t(n);
  g.amp_valid = true;
  for (int l = 0; l < 3; l++) {
    g.amp_re[l] = int32_t(clamp(floordiv_pow2((__int128)s.a_re[l] * rn + (1 << 21), 22), -32767, 32767));
    g.amp_im[l] = int32_t(clamp(floordiv_pow2((__int128)s.a_im[l] * rn + (1 << 21), 22), -32767, 32767));
  }
  *grp = g;
  return true;
}
