// Tracking and acquisition model with the E channel: three-way combine, signature, matrix choice,
// adaptive weights with their fallbacks, and the acquisition's nulling fold

#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "bg_model.h"
#include "bg_model_null.h"
#include "test_check.h"

namespace {

using Cd = std::complex<double>;

std::mt19937_64 rng(11);

int64_t rnd(__int128 x, unsigned s) { return int64_t((x + ((__int128)1 << (s - 1))) >> s); }
int64_t sat(int64_t x, unsigned bits) {
  const int64_t lo = -(int64_t(1) << (bits - 1)), hi = (int64_t(1) << (bits - 1)) - 1;
  return x < lo ? lo : (x > hi ? hi : x);
}

BgNullMat matrix(uint16_t d0, uint16_t d1, uint16_t d2, BgCplx16 o01, BgCplx16 o02, BgCplx16 o12,
                 uint32_t m_last = 0, unsigned k = 2) {
  BgNullMat m;
  m.ident = false;
  m.diag[0] = d0;
  m.diag[1] = d1;
  m.diag[2] = d2;
  m.off[0] = o01;
  m.off[1] = o02;
  m.off[2] = o12;
  m.m_last = m_last;
  m.k = k;
  return m;
}

BgCorrRsp token(unsigned slot, uint16_t seq, bool start) {
  BgCorrRsp r;
  r.res = BgRes::kToken;
  r.job.token = true;
  r.job.slot = slot;
  r.job.seq = seq;
  r.job.g_int = 100000 + 20000 * uint64_t(seq);
  r.job.start = start;
  return r;
}

// a window whose 16 points are the channels' steering times an envelope, with a little noise
BgCorrRsp window(unsigned slot, uint16_t seq, unsigned p, unsigned n, uint32_t m0, const Cd a[3],
                 double scale, double noise) {
  BgCorrRsp r;
  r.res = BgRes::kOk;
  r.job.slot = slot;
  r.job.seq = seq;
  r.job.pulse = p;
  r.job.last = p + 1 == n;
  r.job.m0 = m0;
  r.job.sub = 0x40000000;
  std::normal_distribution<double> nd(0.0, noise > 0 ? noise : 1.0);
  auto draw = [&]() { return noise > 0 ? nd(rng) : 0.0; };
  for (int d = 0; d < 16; d++) {
    const double env = std::exp(-0.5 * (d - 8) * (d - 8) / 9.0);
    std::array<BgCplx64, 16>* c[3] = {&r.c0, &r.c1, &r.c2};
    for (int l = 0; l < 3; l++) {
      const Cd v = a[l] * scale * env;
      (*c[l])[d] = {int64_t(std::llround(v.real() + draw())), int64_t(std::llround(v.imag() + draw()))};
    }
  }
  return r;
}

void setup(BgTrack& t, unsigned slot, bool null_bit, uint32_t w0, uint32_t w1, uint32_t w2) {
  t.cfg_word(slot, 0, 1u | (null_bit ? 8u : 0u) | (4u << 16));
  t.cfg_word(slot, 6, 1000);
  t.cfg_word(slot, 9, w0);
  t.cfg_word(slot, 10, w1, w2);
  t.cfg_word(slot, 11, 0x7C9E0140);
  t.cfg_word(slot, 12, 0x00118080);  // lock at once, never unlock
}

// one group of n pulses; returns the group
BgGroup run_group(BgTrack& t, unsigned slot, uint16_t seq, bool start, uint32_t m0, unsigned n, const Cd a[3],
                  double scale, double noise) {
  BgGroup g;
  t.result(token(slot, seq, start), &g);
  bool done = false;
  for (unsigned p = 0; p < n; p++) done = t.result(window(slot, seq, p, n, m0 + 250 * p, a, scale, noise), &g);
  if (!done) g = BgGroup();
  return g;
}

Cd w_of(uint32_t word) { return Cd(int16_t(word & 0xFFFF), int16_t(word >> 16)) / 32768.0; }

Cd mentry(const BgNullMat& m, unsigned i, unsigned j) {
  int64_t re, im;
  bg_null_entry(m, i, j, &re, &im);
  return Cd(double(re), double(im));
}

// floating-point MVDR weight in the combine's convention, and two conjugation errors of it
struct Mvdr {
  Cd u[3], no_conj[3], conj_w[3];
};
Mvdr mvdr(const BgNullMat& m, const Cd s[3], const Cd w[3]) {
  Cd ms[3];
  for (int i = 0; i < 3; i++) {
    ms[i] = 0;
    for (int j = 0; j < 3; j++) ms[i] += mentry(m, i, j) * s[j];
  }
  Cd den = 0, num = 0, num_cw = 0;
  for (int l = 0; l < 3; l++) {
    den += std::conj(s[l]) * ms[l];
    num += w[l] * s[l];
    num_cw += std::conj(w[l]) * s[l];
  }
  Mvdr r;
  for (int l = 0; l < 3; l++) {
    r.u[l] = num / den.real() * std::conj(ms[l]);
    r.no_conj[l] = num / den.real() * ms[l];
    r.conj_w[l] = num_cw / den.real() * std::conj(ms[l]);
  }
  return r;
}

// 3x3 complex inverse by the adjugate
void inverse3(const Cd r[3][3], Cd out[3][3]) {
  Cd c[3][3];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      const int i1 = (i + 1) % 3, i2 = (i + 2) % 3, j1 = (j + 1) % 3, j2 = (j + 2) % 3;
      c[j][i] = r[i1][j1] * r[i2][j2] - r[i1][j2] * r[i2][j1];
    }
  Cd det = 0;
  for (int j = 0; j < 3; j++) det += r[0][j] * c[j][0];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) out[i][j] = c[i][j] / det;
}

// quantized inverse of signal plus interferer plus noise, scaled like bg_null's M
BgNullMat null_of(const Cd a[3], const Cd b[3], double p_sig, double p_int, double p_noise) {
  Cd r[3][3], inv[3][3];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      r[i][j] = p_sig * a[i] * std::conj(a[j]) + p_int * b[i] * std::conj(b[j]) + (i == j ? p_noise : 0.0);
  inverse3(r, inv);
  double mx = 0;
  for (int i = 0; i < 3; i++) mx = std::max(mx, inv[i][i].real());
  const double k = 30000.0 / mx;
  auto q16 = [&](Cd v) {
    return BgCplx16{int16_t(std::lround(v.real() * k)), int16_t(std::lround(v.imag() * k))};
  };
  auto d16 = [&](Cd v) { return uint16_t(std::lround(v.real() * k)); };
  return matrix(d16(inv[0][0]), d16(inv[1][1]), d16(inv[2][2]), q16(inv[0][1]), q16(inv[0][2]), q16(inv[1][2]));
}

bool same_points(const BgGroup& x, const BgGroup& y) {
  for (int d = 0; d < 16; d++)
    if (!(x.p[d] == y.p[d])) return false;
  const BgGrpHdr &a = x.hdr, &b = y.hdr;
  return a.coast == b.coast && a.measured == b.measured && a.phase_err == b.phase_err && a.rate == b.rate &&
         a.env_err == b.env_err && a.snr == b.snr && a.lock == b.lock && a.carrier_phase == b.carrier_phase &&
         a.adaptive == b.adaptive && a.fallback == b.fallback && x.amp_re[0] == y.amp_re[0] &&
         x.amp_im[1] == y.amp_im[1];
}

void test_combine(Checker& ck) {
  // w_2 = 0: the E channel's correlation changes nothing, and the build without it agrees
  BgTrack with_e, zero_e, no_e(false);
  setup(with_e, 3, false, 0x10007000, 0xF0005000, 0);
  setup(zero_e, 3, false, 0x10007000, 0xF0005000, 0);
  setup(no_e, 3, false, 0x10007000, 0xF0005000, 0x7FFF7FFF);
  std::uniform_int_distribution<int64_t> dist(-(int64_t(1) << 34), int64_t(1) << 34);
  int groups = 0, equal = 0;
  for (uint16_t seq = 0; seq < 12; seq++) {
    const unsigned n = 1 + seq % 5;
    BgGroup g[3];
    bool done[3] = {false, false, false};
    for (auto* t : {&with_e, &zero_e, &no_e}) t->result(token(3, seq, seq == 0), &g[0]);
    for (unsigned p = 0; p < n; p++) {
      BgCorrRsp r;
      r.res = BgRes::kOk;
      r.job.slot = 3;
      r.job.seq = seq;
      r.job.pulse = p;
      r.job.last = p + 1 == n;
      r.job.sub = 0x30000000;
      for (int d = 0; d < 16; d++) {
        r.c0[d] = {dist(rng), dist(rng)};
        r.c1[d] = {dist(rng), dist(rng)};
        r.c2[d] = {dist(rng), dist(rng)};
      }
      done[0] = with_e.result(r, &g[0]);
      done[2] = no_e.result(r, &g[2]);
      r.c2 = {};
      done[1] = zero_e.result(r, &g[1]);
    }
    groups++;
    if (done[0] && done[1] && done[2] && same_points(g[0], g[1]) && same_points(g[1], g[2]) && !g[2].nullu_valid &&
        g[0].nullu_valid && g[2].amp_re[2] == 0)
      equal++;
  }
  ck.expect(equal == groups, "w2 = 0 and the build without E: " + std::to_string(equal) + " of " +
                                 std::to_string(groups) + " groups equal");

  // one pulse on three channels against the combine written out
  BgTrack t;
  const uint32_t w0 = 0x2000C000, w1 = 0x00017FFF, w2 = 0x80007FFF;
  setup(t, 4, false, w0, w1, w2);
  // a start group locks the slot (ON_CNT 1) and leaves the signature empty, because the slot was
  // not locked before it; the group under test then counts
  const Cd lock_a[3] = {1.0, 0.5, 0.25};
  BgGroup g = run_group(t, 4, 0, true, 5000, 2, lock_a, 1e9, 0);
  int64_t s_re[3], s_im[3];
  unsigned nsig = 0;
  t.signature(4, s_re, s_im, &nsig);
  ck.expect(g.hdr.lock && nsig == 0, "a start group locks and leaves nsig at 0");
  t.result(token(4, 1, false), &g);
  BgCorrRsp r;
  r.res = BgRes::kOk;
  r.job.slot = 4;
  r.job.seq = 1;
  r.job.last = true;
  r.job.sub = 0;
  for (int d = 0; d < 16; d++) {
    r.c0[d] = {dist(rng), dist(rng)};
    r.c1[d] = {dist(rng), dist(rng)};
    r.c2[d] = {dist(rng) * 4, dist(rng) * 4};  // some beyond sat24 after scaling
  }
  const bool done = t.result(r, &g);
  const BgTrack::Rot rot = BgTrack::notch_rotation(BgTrack::dc_delay(10));
  const int32_t wr[3] = {int16_t(w0 & 0xFFFF), int16_t(w1 & 0xFFFF), int16_t(w2 & 0xFFFF)};
  const int32_t wi[3] = {int16_t(w0 >> 16), int16_t(w1 >> 16), int16_t(w2 >> 16)};
  // k = 0: q = rnd15(r * 32767)
  const int64_t qr = rnd((__int128)rot.re * 32767, 15), qi = rnd((__int128)rot.im * 32767, 15);
  int bad = 0;
  int64_t sig_re[3] = {0, 0, 0}, sig_im[3] = {0, 0, 0};
  for (int d = 0; d < 16; d++) {
    const BgCplx64* c[3] = {&r.c0[d], &r.c1[d], &r.c2[d]};
    __int128 sr = 0, si = 0;
    for (int l = 0; l < 3; l++) {
      const int64_t vr = rnd((__int128)wr[l] * qr - (__int128)wi[l] * qi, 15);
      const int64_t vi = rnd((__int128)wr[l] * qi + (__int128)wi[l] * qr, 15);
      const int64_t ar = sat(rnd(c[l]->re, 12), 24), ai = sat(rnd(c[l]->im, 12), 24);
      sr += (__int128)ar * vr - (__int128)ai * vi;
      si += (__int128)ar * vi + (__int128)ai * vr;
      if (d == 8) {
        sig_re[l] = rnd((__int128)ar * qr - (__int128)ai * qi, 15);
        sig_im[l] = rnd((__int128)ar * qi + (__int128)ai * qr, 15);
      }
    }
    if (g.p[d].re != sat(rnd(sr, 15), 28) || g.p[d].im != sat(rnd(si, 15), 28)) bad++;
  }
  ck.expect(done && bad == 0, "three-way combine of one pulse: " + std::to_string(bad) + " points differ");
  t.signature(4, s_re, s_im, &nsig);
  bool sig_ok = nsig == 1;
  for (int l = 0; l < 3; l++) sig_ok = sig_ok && s_re[l] == sig_re[l] && s_im[l] == sig_im[l];
  ck.expect(sig_ok, "signature of the first locked group is S");
  ck.expect(g.nullu_valid && !g.nullu.adaptive && !g.nullu.fallback && g.nullu.u_re[2] == 32767 &&
                g.nullu.u_im[2] == -32768 && g.nullu.u_re[0] == -16384 && g.nullu.u_im[0] == 8192,
            "weight beat carries the programmed weights sign-extended");
}

void test_weights_exact(Checker& ck) {
  // cases of the seven steps worked out separately (null_track_values.py)
  const int32_t w1r[3] = {16384, 0, 0}, w1i[3] = {0, 0, 0};
  const int64_t s1r[3] = {1000, 0, 0}, s1i[3] = {0, 0, 0};
  BgNullMat m1 = matrix(16384, 16384, 16384, {0, 0}, {0, 0}, {0, 0});
  BgWeights r = BgTrack::null_weights(m1, s1r, s1i, w1r, w1i, 16);
  ck.expect(r.fall == BgWeightFall::kNone && r.sh == 0 && r.sb == 7 && r.sn == 7 && r.e == 26 &&
                r.den == 128000000 && r.rec == 137438 && r.f_re == 67108 && r.f_im == 0 && r.t == 19 &&
                r.u_re[0] == 16384 && r.u_im[0] == 0 && r.u_re[1] == 0 && r.u_re[2] == 0,
            "weights, single channel on a scaled identity");

  const int32_t w2r[3] = {0x4000, 0, 0x1000}, w2i[3] = {0, 0x2000, -0x800};
  const int64_t s2r[3] = {123456, -54321, 40000}, s2i[3] = {-65432, 98765, 70000};
  BgNullMat m2 = matrix(20000, 15000, 9000, {3000, -1500}, {-2000, 4000}, {500, 2500});
  r = BgTrack::null_weights(m2, s2r, s2i, w2r, w2i, 16);
  const int32_t ur[3] = {8135, -5329, -901}, ui[3] = {-2531, -3312, -1451};
  bool ok = r.fall == BgWeightFall::kNone && r.sh == 2 && r.sb == 12 && r.sn == 12 && r.e == 32 &&
            r.den == 8215900972 && r.rec == 137039 && r.f_re == 48525 && r.f_im == -41870 && r.t == 20;
  for (int l = 0; l < 3; l++) ok = ok && r.u_re[l] == ur[l] && r.u_im[l] == ui[l];
  ck.expect(ok, "weights, complex matrix and signature");

  // every fallback of the computation
  const int64_t z[3] = {0, 0, 0};
  ck.expect(BgTrack::null_weights(m2, z, z, w2r, w2i, 16).fall == BgWeightFall::kZeroSig, "fallback: zero alpha");
  const int64_t tiny[3] = {0, 0, 1};
  ck.expect(BgTrack::null_weights(m2, z, tiny, w2r, w2i, 0).fall == BgWeightFall::kNone &&
                BgTrack::null_weights(m2, tiny, z, w2r, w2i, 14).fall == BgWeightFall::kDen,
            "den against 2^DEN_E (9000 with DEN_E 0 and 14)");
  r = BgTrack::null_weights(m2, s2r, s2i, w2r, w2i, 40);
  ck.expect(r.fall == BgWeightFall::kDen && r.den == 8215900972, "fallback: den below 2^40");
  ck.expect(BgTrack::null_weights(m2, s2r, s2i, w2r, w2i, 32).fall == BgWeightFall::kNone,
            "den 8,215,900,972 passes DEN_E 32");
  ck.expect(BgTrack::null_weights(m2, s2r, s2i, w2r, w2i, 33).fall == BgWeightFall::kDen,
            "den 8,215,900,972 fails DEN_E 33");
  BgNullMat small = matrix(1, 1, 1, {0, 0}, {0, 0}, {0, 0});
  const int64_t one[3] = {1, 0, 0};
  r = BgTrack::null_weights(small, one, z, w1r, w1i, 0);
  ck.expect(r.fall == BgWeightFall::kShift && r.t == 0, "fallback: T below 1");
  BgNullMat wild = matrix(32767, 32767, 1, {-32768, 0}, {0, 0}, {0, 0});
  const int64_t s3r[3] = {10000, 9000, 0};
  const int32_t w3r[3] = {32767, 32767, 0}, w3i[3] = {0, 0, 0};
  r = BgTrack::null_weights(wild, s3r, z, w3r, w3i, 0);
  ck.expect(r.fall == BgWeightFall::kRange, "fallback: u outside 18 bits");
}

// u against the floating-point MVDR weight on a quantized inverse with complex steering
void test_weights_mvdr(Checker& ck) {
  const double kDeg = M_PI / 180.0;
  const Cd w[3] = {w_of(0x00004CCD), w_of(0x3333D99A), w_of(0x20000000)};  // 0.6, -0.3+0.4j, 0.25j
  const int32_t wr[3] = {int16_t(0x4CCD), int16_t(0xD99A), 0}, wi[3] = {0, int16_t(0x3333), int16_t(0x2000)};
  double worst = 0;
  int trials = 0, in_tol = 0, conj_caught = 0, distortionless = 0, nulled = 0;
  for (double e_phase : {90.0, 45.0}) {
    for (int t = 0; t < 8; t++) {
      std::uniform_real_distribution<double> ph(0, 360), amp(0.5, 1.0);
      const Cd a[3] = {1.0, std::polar(0.7, 20 * kDeg), std::polar(0.9, e_phase * kDeg)};
      const Cd b[3] = {std::polar(amp(rng), ph(rng) * kDeg), 1.0, std::polar(amp(rng), ph(rng) * kDeg)};
      const BgNullMat m = null_of(a, b, 0.05, 1000.0, 1.0);
      const Cd common = std::polar(1.0, ph(rng) * kDeg);
      const double scale = 2e6 * (0.25 + 0.1 * t);
      int64_t sr[3], si[3];
      Cd s[3];
      for (int l = 0; l < 3; l++) {
        const Cd v = a[l] * common * scale;
        sr[l] = std::llround(v.real());
        si[l] = std::llround(v.imag());
        s[l] = Cd(double(sr[l]), double(si[l]));
      }
      const BgWeights r = BgTrack::null_weights(m, sr, si, wr, wi, 16);
      const Mvdr f = mvdr(m, s, w);
      trials++;
      if (r.fall != BgWeightFall::kNone) continue;
      double umax = 0, err = 0, err_nc = 0, err_cw = 0;
      Cd gain_u = 0, gain_w = 0, int_u = 0, int_w = 0;
      for (int l = 0; l < 3; l++) {
        const Cd u = Cd(r.u_re[l], r.u_im[l]) / 32768.0;
        umax = std::max(umax, std::abs(f.u[l]));
        err = std::max(err, std::abs(u - f.u[l]));
        err_nc = std::max(err_nc, std::abs(u - f.no_conj[l]));
        err_cw = std::max(err_cw, std::abs(u - f.conj_w[l]));
        gain_u += u * a[l];
        gain_w += w[l] * a[l];
        int_u += u * b[l];
        int_w += w[l] * b[l];
      }
      // tolerance: 4 LSB of Q3.15 plus 2^-12 of the largest weight
      const double tol = 4.0 / 32768 + umax / 4096;
      worst = std::max(worst, err / tol);
      if (err <= tol) in_tol++;
      if (err_nc > 20 * tol && err_cw > 20 * tol) conj_caught++;
      if (std::abs(gain_u - gain_w) <= 0.002 * std::abs(gain_w) + 8.0 / 32768) distortionless++;
      if (std::abs(int_u) < 0.05 * std::abs(int_w) + 0.01) nulled++;
    }
  }
  printf("  mvdr: %d trials, worst error %.3f of the tolerance\n", trials, worst);
  ck.expect(in_tol == trials, "u within 4 LSB + 2^-12 max|u| of the MVDR weight: " + std::to_string(in_tol) +
                                  " of " + std::to_string(trials) + ", worst " + std::to_string(worst) +
                                  " of the tolerance");
  ck.expect(conj_caught == trials, "a conjugation error moves u by more than 20 tolerances in " +
                                       std::to_string(conj_caught) + " of " + std::to_string(trials));
  ck.expect(distortionless == trials, "u^T a = w^T a in " + std::to_string(distortionless));
  ck.expect(nulled == trials, "interferer response below 5 % in " + std::to_string(nulled));
}

// Phase difference d of a switch in 2^-16 turns, from the arguments of the two responses in double
// precision: w^T s under the measured source and w^T M s under the steered one
double switch_phase_float(const BgNullMat& m, const int64_t sr[3], const int64_t si[3], const Cd w[3],
                          bool to_measured) {
  Cd meas = 0, steer = 0;
  for (int i = 0; i < 3; i++) {
    const Cd s_i(double(sr[i]), double(si[i]));
    meas += w[i] * s_i;
    for (int j = 0; j < 3; j++) steer += w[i] * mentry(m, i, j) * Cd(double(sr[j]), double(si[j]));
  }
  double d = (to_measured ? std::arg(meas) - std::arg(steer) : std::arg(steer) - std::arg(meas)) / (2 * M_PI);
  d -= std::floor(d + 0.5);
  return d * 65536.0;
}

// phase_err and phase_step of a switch group against the carrier loop written out: e with d added,
// and the step of the LOOP word 0x7C9E0140 (KP_M 64, KP_E 2, gear of 3 steps of 3 groups) minus
// 655,360 d
bool switch_loop_ok(const BgGroup& g, uint32_t phi, unsigned gear) {
  const BgGrpHdr& h = g.hdr;
  const int64_t d = h.switch_phase;
  if (h.coast) return h.phase_err == 0 && h.phase_step == -655360 * d;
  const int32_t e = int32_t(phi + (uint32_t(d) << 16) - h.carrier_phase);
  int passed = 0;
  for (unsigned t = 1; t <= 3; t++) passed += 4 * t * 3 <= gear;
  const unsigned sp = unsigned(7 + 2 - std::max(0, 3 - passed));
  const int64_t step = int64_t(((__int128)10 * e * 64 + ((__int128)1 << (sp - 1))) >> sp);
  return h.phase_err == e && h.phase_step == step - 655360 * d;
}

uint32_t phi_of(uint16_t seq) { return bg_phase_ref(100000 + 20000 * uint64_t(seq), 0); }

bool same_u(const BgGroup& g, const BgWeights& want) {
  bool ok = want.fall == BgWeightFall::kNone;
  for (int l = 0; l < 3; l++) ok = ok && g.nullu.u_re[l] == want.u_re[l] && g.nullu.u_im[l] == want.u_im[l];
  return ok;
}

// decisions of a slot with NULL set through groups: steered from the start, the switch to the
// measured source, sat, identity, choice, NULL cleared, loss of lock and the switch back
void test_track_decisions(Checker& ck) {
  const double kDeg = M_PI / 180.0;
  const Cd a[3] = {1.0, std::polar(0.7, 20 * kDeg), std::polar(0.9, 90 * kDeg)};
  const Cd b[3] = {std::polar(0.8, 120 * kDeg), 1.0, std::polar(0.6, -60 * kDeg)};
  BgNullMat m = null_of(a, b, 0.05, 1000.0, 1.0);
  m.k = 2;
  const uint32_t w0 = 0x00004CCD, w1 = 0x3333D99A, w2 = 0x20000000;
  const Cd w[3] = {w_of(w0), w_of(w1), w_of(w2)};
  const int32_t wr[3] = {int16_t(w0 & 0xFFFF), int16_t(w1 & 0xFFFF), int16_t(w2 & 0xFFFF)};
  const int32_t wi[3] = {int16_t(w0 >> 16), int16_t(w1 >> 16), int16_t(w2 >> 16)};
  // the steered look direction conj(w), 32-bit
  const int64_t cw_re[3] = {wr[0], wr[1], wr[2]}, cw_im[3] = {-wi[0], -wi[1], -wi[2]};
  const BgWeights steered = BgTrack::null_weights(m, cw_re, cw_im, wr, wi, 16);
  BgTrack t;
  setup(t, 7, true, w0, w1, w2);
  t.set_den_e(16);
  t.publish(m);

  uint32_t m0 = 5000;
  uint16_t seq = 0;
  unsigned gear = 0;
  auto next = [&](bool start = false, double noise = 2e6) {
    if (start) gear = 0;
    BgGroup g = run_group(t, 7, seq, start, m0, 4, a, 3e9, noise);
    seq++;
    m0 += 5000;
    if (!g.hdr.coast) gear++;
    return g;
  };
  BgGroup g = next(true);
  ck.expect(g.hdr.adaptive && !g.hdr.fallback && !g.hdr.sig_switch && same_u(g, steered),
            "start group: steered weights, no switch");

  // the steered weights against ((w^T conj(w)) / (w^T M conj(w))) conj(M conj(w)) in double precision
  const Cd cw[3] = {std::conj(w[0]), std::conj(w[1]), std::conj(w[2])};
  const Mvdr fs = mvdr(m, cw, w);
  double umax = 0, err = 0;
  Cd gain_u = 0, gain_w = 0, int_u = 0, int_w = 0;
  for (int l = 0; l < 3; l++) {
    const Cd u = Cd(steered.u_re[l], steered.u_im[l]) / 32768.0;
    umax = std::max(umax, std::abs(fs.u[l]));
    err = std::max(err, std::abs(u - fs.u[l]));
    gain_u += u * cw[l];
    gain_w += w[l] * cw[l];
    int_u += u * b[l];
    int_w += w[l] * b[l];
  }
  ck.expect(err <= 4.0 / 32768 + umax / 4096, "steered u within 4 LSB + 2^-12 max|u| of the formula: " +
                                                  std::to_string(err * 32768) + " LSB");
  ck.expect(std::abs(gain_u - gain_w) <= 0.002 * std::abs(gain_w) + 8.0 / 32768,
            "steered u keeps the programmed gain toward conj(w)");
  ck.expect(std::abs(int_u) < 0.05 * std::abs(int_w), "steered u nulls the interferer that w passes: " +
                                                          std::to_string(std::abs(int_u) / std::abs(int_w)));

  int steady = 0;
  for (int i = 1; i <= 4; i++) {
    g = next();
    if (g.hdr.adaptive && !g.hdr.fallback && !g.hdr.sig_switch && g.hdr.lock && same_u(g, steered)) steady++;
  }
  ck.expect(steady == 4, "groups 1 to 4 stay steered while the signature fills (nsig 0 to 3 of 2^K = 4)");

  int64_t sr[3], si[3];
  unsigned nsig;
  t.signature(7, sr, si, &nsig);
  const BgWeights want = BgTrack::null_weights(m, sr, si, wr, wi, 16);
  const unsigned gear5 = gear;
  g = next();
  const double d5 = switch_phase_float(m, sr, si, w, true);
  printf("  switch to the measured source: d %d, %.2f in double precision\n", g.hdr.switch_phase, d5);
  ck.expect(nsig == 4 && g.hdr.adaptive && !g.hdr.fallback && g.hdr.sig_switch && same_u(g, want),
            "group 5 switches to the measured weights of its signature");
  ck.expect(std::fabs(g.hdr.switch_phase - d5) <= 3, "switch_phase within 3 LSB of the responses' phase difference");
  ck.expect(switch_loop_ok(g, phi_of(seq - 1), gear5), "switch group: phase_err with d, phase_step minus 655,360 d");
  g = next();
  ck.expect(g.hdr.adaptive && !g.hdr.sig_switch && g.hdr.switch_phase == 0, "group 6: measured, no switch");

  BgNullMat s = m;
  s.sat = true;
  s.m_last = m0;
  t.publish(s);
  g = next();
  ck.expect(g.hdr.fallback && !g.hdr.adaptive && !g.hdr.sig_switch, "saturated matrix: fallback, no switch");
  t.publish(bg_null_identity(m0, 2));
  g = next();
  ck.expect(!g.hdr.fallback && !g.hdr.adaptive && !g.hdr.sig_switch && g.nullu.u_re[0] == 0x4CCD,
            "identity: programmed, no flag");

  // choice by m0: a matrix for a block ending at m0 + 39 is taken, one at m0 + 40 is not
  m.m_last = m0 + 39;
  t.publish(m);
  g = next();
  ck.expect(g.hdr.adaptive && !g.hdr.sig_switch, "m_last = m0 + 39 is chosen, the source kept across the identity");
  t.publish(bg_null_identity(m0 + 40, 2));
  g = next();
  ck.expect(g.hdr.adaptive, "m_last = m0 + 40 is too new: the previous matrix is chosen");
  t.publish(bg_null_identity(m0 + 39, 2));
  g = next();
  ck.expect(!g.hdr.adaptive && !g.hdr.fallback, "the newer identity at m0 + 39 is chosen");

  // NULL clear with a matrix in force
  m.m_last = m0;
  t.publish(m);
  t.cfg_word(7, 0, 1u | (4u << 16));
  g = next();
  ck.expect(!g.hdr.adaptive && !g.hdr.fallback && !g.hdr.sig_switch && g.nullu.u_re[1] == int16_t(0xD99A),
            "NULL clear: programmed");

  t.cfg_word(7, 0, 1u | 8u | (4u << 16));
  g = next();
  ck.expect(g.hdr.adaptive && !g.hdr.sig_switch, "NULL set again: measured, no switch");

  // loss of lock (OFF at 63.5 dB): the losing group is still measured, the next one switches back
  t.cfg_word(7, 12, 0x00117F80);
  int tries = 0;
  for (; tries < 12; tries++) {
    g = next(false, 1e8);
    if (!g.hdr.lock) break;
  }
  ck.expect(tries < 12 && g.hdr.lock_chg && g.hdr.adaptive && !g.hdr.sig_switch, "the group that loses lock: measured");
  t.signature(7, sr, si, &nsig);
  const unsigned gear_back = gear;
  g = next(false, 1e8);
  const double d_back = switch_phase_float(m, sr, si, w, false);
  printf("  switch back to the steered source: d %d, %.2f in double precision\n", g.hdr.switch_phase, d_back);
  ck.expect(nsig == 0 && g.hdr.adaptive && g.hdr.sig_switch && same_u(g, steered),
            "after the loss: steered weights in a switch group");
  ck.expect(std::fabs(g.hdr.switch_phase - d_back) <= 3, "switch back: d from the signature kept through the loss");
  ck.expect(switch_loop_ok(g, phi_of(seq - 1), gear_back), "switch back: phase_err and phase_step");

  // a start on the measured source: steered, no switch; the signature fills again before a switch
  BgTrack r;
  setup(r, 3, true, w0, w1, w2);
  BgNullMat m0k = m;
  m0k.k = 0;
  m0k.m_last = 0;
  r.publish(m0k);
  run_group(r, 3, 0, true, 5000, 4, a, 3e9, 2e6);
  run_group(r, 3, 1, false, 10000, 4, a, 3e9, 2e6);
  g = run_group(r, 3, 2, false, 15000, 4, a, 3e9, 2e6);
  ck.expect(g.hdr.sig_switch && g.hdr.adaptive, "K 0: the third group switches to the measured source");
  g = run_group(r, 3, 3, true, 20000, 4, a, 3e9, 2e6);
  ck.expect(!g.hdr.sig_switch && g.hdr.adaptive && same_u(g, BgTrack::null_weights(m0k, cw_re, cw_im, wr, wi, 16)),
            "a start on the measured source: steered, no switch");
  g = run_group(r, 3, 4, false, 25000, 4, a, 3e9, 2e6);
  ck.expect(!g.hdr.sig_switch, "the group after the start: steered, signature empty");
  g = run_group(r, 3, 5, false, 30000, 4, a, 3e9, 2e6);
  ck.expect(g.hdr.sig_switch, "then a switch to the measured source again");

  // a coast switch group: every window of the group is blanked
  BgTrack c;
  setup(c, 6, true, w0, w1, w2);
  c.publish(m0k);
  run_group(c, 6, 0, true, 5000, 4, a, 3e9, 2e6);
  run_group(c, 6, 1, false, 10000, 4, a, 3e9, 2e6);
  c.signature(6, sr, si, &nsig);
  BgGroup cg;
  c.result(token(6, 2, false), &cg);
  bool closed = false;
  for (unsigned p = 0; p < 4; p++) {
    BgCorrRsp bl = window(6, 2, p, 4, 15000 + 250 * p, a, 0, 0);
    bl.res = BgRes::kBlank;
    closed = c.result(bl, &cg);
  }
  const double d_coast = switch_phase_float(m0k, sr, si, w, true);
  ck.expect(closed && cg.hdr.coast && cg.hdr.sig_switch && cg.hdr.adaptive && cg.hdr.blanked == 4,
            "a blanked group switches and is coast");
  ck.expect(std::fabs(cg.hdr.switch_phase - d_coast) <= 3 && switch_loop_ok(cg, 0, 0),
            "coast switch group: phase_err 0 and phase_step -655,360 d");

  // zero programmed weights fall back from the first group, with no switch
  m.m_last = 0;
  BgTrack z;
  setup(z, 1, true, 0, 0, 0);
  z.publish(m);
  int zero_fb = 0;
  for (uint16_t i = 0; i < 4; i++) {
    g = run_group(z, 1, i, i == 0, 5000 + 5000 * i, 4, a, 3e9, 2e6);
    zero_fb += g.hdr.fallback && !g.hdr.adaptive && !g.hdr.sig_switch && g.nullu.u_re[0] == 0;
  }
  ck.expect(zero_fb == 4, "zero programmed weights: fallback in every group, no switch");

  // an imaginary part of -32768 gives 32768 in conj(w), so sh is 1
  BgTrack h;
  setup(h, 2, true, 0x80000000, w1, w2);
  h.publish(m);
  g = run_group(h, 2, 0, true, 5000, 4, a, 3e9, 2e6);
  const int32_t hr[3] = {0, wr[1], wr[2]}, hi[3] = {-32768, wi[1], wi[2]};
  const int64_t h_re[3] = {0, wr[1], wr[2]}, h_im[3] = {32768, -wi[1], -wi[2]};
  const BgWeights hw = BgTrack::null_weights(m, h_re, h_im, hr, hi, 16);
  ck.expect(hw.sh == 1 && g.hdr.adaptive && same_u(g, hw), "w_0 = -32768j: steered with sh 1");

  // a slot that never locks (threshold 63.5 dB, SNR about 30 dB) stays steered with an empty signature
  BgTrack nl;
  setup(nl, 9, true, w0, w1, w2);
  nl.cfg_word(9, 12, 0x00117F7F);
  nl.publish(m);
  int unlocked = 0;
  for (uint16_t q = 0; q < 7; q++) {
    g = run_group(nl, 9, q, q == 0, 5000 + 5000 * q, 4, a, 3e9, 1e8);
    if (g.hdr.adaptive && !g.hdr.fallback && !g.hdr.sig_switch && !g.hdr.lock && same_u(g, steered)) unlocked++;
  }
  int64_t ur[3], ui[3];
  unsigned un = 0;
  nl.signature(9, ur, ui, &un);
  ck.expect(unlocked == 7 && un == 0, "never locked: steered in all 7 groups, nsig 0");

  // the signature follows an exponential average with K of the group's matrix
  BgTrack u;
  setup(u, 2, false, w0, w1, w2);
  BgNullMat mk = m;
  mk.k = 3;
  mk.m_last = 0;
  u.publish(mk);
  const Cd a2[3] = {Cd(0.5, 0), Cd(0, 0.5), Cd(-0.5, 0.25)};
  run_group(u, 2, 0, true, 4000, 2, a, 1e9, 0);
  run_group(u, 2, 1, false, 9000, 2, a, 1e9, 0);
  int64_t s0r[3], s0i[3], s1r[3], s1i[3];
  unsigned n0, n1;
  u.signature(2, s0r, s0i, &n0);
  BgTrack v;
  setup(v, 2, false, w0, w1, w2);
  run_group(v, 2, 0, true, 4000, 2, a2, 1e9, 0);
  run_group(v, 2, 1, false, 9000, 2, a2, 1e9, 0);
  int64_t vr[3], vi[3];
  unsigned nv;
  v.signature(2, vr, vi, &nv);
  run_group(u, 2, 2, false, 14000, 2, a2, 1e9, 0);
  u.signature(2, s1r, s1i, &n1);
  bool avg = n0 == 1 && n1 == 2 && nv == 1;
  for (int l = 0; l < 3; l++)
    avg = avg && s1r[l] == s0r[l] + ((vr[l] - s0r[l]) >> 3) && s1i[l] == s0i[l] + ((vi[l] - s0i[l]) >> 3);
  ck.expect(avg, "sig = sig + ((S - sig) >>> K) with K = 3");
  int64_t s2r[3], s2i[3];
  unsigned n2;
  run_group(u, 2, 3, true, 19000, 2, a2, 1e9, 0);
  u.signature(2, s2r, s2i, &n2);
  bool kept = n2 == 0;
  for (int l = 0; l < 3; l++) kept = kept && s2r[l] == s1r[l] && s2i[l] == s1i[l];
  ck.expect(kept, "a start clears nsig and keeps the words");
  run_group(u, 2, 4, false, 24000, 2, a2, 1e9, 0);
  u.signature(2, s2r, s2i, &n2);
  ck.expect(n2 == 1 && s2r[0] == vr[0] && s2i[2] == vi[2], "the next locked group takes S");

  // a group that loses lock is counted first and then empties the average
  u.cfg_word(2, 12, 0x00117F80);  // OFF at 63.5 dB, OFF_CNT 1
  // the filtered SNR falls from its noiseless 128 dB by a quarter of the gap per group
  uint16_t q = 5;
  BgGroup lost;
  unsigned before = n2;
  for (; q < 16; q++) {
    u.signature(2, s2r, s2i, &before);
    lost = run_group(u, 2, q, false, 5000 * q + 4000, 2, a, 1e9, 1e8);
    if (!lost.hdr.lock) break;
  }
  u.signature(2, s1r, s1i, &n1);
  bool moved = false;
  for (int l = 0; l < 3; l++) moved = moved || s1r[l] != s2r[l] || s1i[l] != s2i[l];
  ck.expect(q > 5 && before == q - 4 && lost.hdr.lock_chg && n1 == 0 && moved,
            "loss of lock: the group is counted, then nsig is 0");
  run_group(u, 2, q + 1, false, 5000 * q + 9000, 2, a2, 1e9, 1e8);
  u.signature(2, s2r, s2i, &n2);
  ck.expect(n2 == 0 && s2r[1] == s1r[1] && s2i[1] == s1i[1], "an unlocked group is not counted");
}

// adaptive weights near their 18-bit limit on saturated correlations: the combined point clamps at sat28
void test_sat28(Checker& ck) {
  const double kDeg = M_PI / 180.0;
  const Cd a[3] = {1.0, std::polar(0.8, 50 * kDeg), std::polar(0.9, -100 * kDeg)};
  BgTrack t;
  setup(t, 5, true, 0x00007FFF, 0x00007FFF, 0x00007FFF);
  t.set_den_e(0);
  BgNullMat m0 = matrix(16384, 16384, 16384, {0, 0}, {0, 0}, {0, 0}, 0, 0);
  t.publish(m0);
  run_group(t, 5, 0, true, 2000, 2, a, 3e9, 0);
  run_group(t, 5, 1, false, 5000, 2, a, 3e9, 0);
  int64_t sr[3], si[3];
  unsigned nsig;
  t.signature(5, sr, si, &nsig);

  // a Hermitian M with M a = b for a chosen b and a small a^H M a: M = (b a^H + a b^H) / |a|^2 -
  // den a a^H / |a|^4 + gamma (I - a a^H / |a|^2), so u = (w^T a) conj(b) / den
  const int32_t wr[3] = {32767, 32767, 32767}, wi[3] = {0, 0, 0};
  Cd av[3];
  double a2 = 0;
  for (int l = 0; l < 3; l++) {
    av[l] = Cd(double(sr[l]), double(si[l]));
    a2 += std::norm(av[l]);
  }
  // b close to a vector of parts +-1 that is nearly orthogonal to a, so that every part of u is large
  Cd v[3], proj = 0;
  double best = 1e300;
  for (unsigned pat = 0; pat < 64; pat++) {
    Cd t[3], pr = 0;
    for (int l = 0; l < 3; l++) {
      t[l] = Cd((pat >> (2 * l)) & 1 ? 1 : -1, (pat >> (2 * l + 1)) & 1 ? 1 : -1);
      pr += std::conj(av[l]) * t[l];
    }
    if (std::abs(pr) < best) {
      best = std::abs(pr);
      proj = pr;
      for (int l = 0; l < 3; l++) v[l] = t[l];
    }
  }
  Cd bp[3];
  for (int l = 0; l < 3; l++) bp[l] = v[l] - proj / a2 * av[l];
  Cd wta = 0;
  for (int l = 0; l < 3; l++) wta += av[l];
  BgNullMat big;
  BgWeights wb;
  bool found = false;
  for (double den = 0.01; den < 3.0 && !found; den *= 1.02) {
    Cd bv[3], mm[3][3];
    for (int l = 0; l < 3; l++) bv[l] = bp[l] + den * std::sqrt(a2) / a2 * av[l];
    double gamma = 0;
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) {
        mm[i][j] = (bv[i] * std::conj(av[j]) + av[i] * std::conj(bv[j])) / a2 -
                   den * std::sqrt(a2) * av[i] * std::conj(av[j]) / (a2 * a2);
        gamma = std::max(gamma, 2 * std::abs(mm[i][j]));
      }
    double mx = 0;
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) {
        mm[i][j] += gamma * ((i == j ? 1.0 : 0.0) - av[i] * std::conj(av[j]) / a2);
        mx = std::max(mx, std::max(std::fabs(mm[i][j].real()), std::fabs(mm[i][j].imag())));
      }
    const double k = 30000.0 / mx;
    auto q16 = [&](Cd x) { return BgCplx16{int16_t(std::lround(x.real() * k)), int16_t(std::lround(x.imag() * k))}; };
    big = matrix(uint16_t(std::lround(mm[0][0].real() * k)), uint16_t(std::lround(mm[1][1].real() * k)),
                 uint16_t(std::lround(mm[2][2].real() * k)), q16(mm[0][1]), q16(mm[0][2]), q16(mm[1][2]), 0, 0);
    wb = BgTrack::null_weights(big, sr, si, wr, wi, 0);
    if (wb.fall != BgWeightFall::kNone) continue;
    int64_t sum = 0;
    for (int l = 0; l < 3; l++) sum += std::abs(int64_t(wb.u_re[l])) + std::abs(int64_t(wb.u_im[l]));
    found = sum > 540000;
  }
  (void)wta;
  ck.expect(found, "a matrix with weights near the 18-bit limit");
  if (!found) return;
  big.m_last = 5000;
  t.publish(big);

  // one pulse whose saturated correlations line up with the weights
  const BgTrack::Rot rot = BgTrack::notch_rotation(BgTrack::dc_delay(10));
  const int64_t qr = rnd((__int128)rot.re * 32767, 15), qi = rnd((__int128)rot.im * 32767, 15);
  BgGroup g;
  t.result(token(5, 2, false), &g);
  BgCorrRsp r;
  r.res = BgRes::kOk;
  r.job.slot = 5;
  r.job.seq = 2;
  r.job.last = true;
  r.job.m0 = 10000;
  int64_t vr[3], vi[3];
  std::array<BgCplx64, 16>* c[3] = {&r.c0, &r.c1, &r.c2};
  for (int l = 0; l < 3; l++) {
    vr[l] = rnd((__int128)wb.u_re[l] * qr - (__int128)wb.u_im[l] * qi, 15);
    vi[l] = rnd((__int128)wb.u_re[l] * qi + (__int128)wb.u_im[l] * qr, 15);
    for (int d = 0; d < 16; d++) {
      const int64_t big_c = int64_t(1) << 37;  // far beyond sat24 after scaling
      const int64_t sgn_re = d < 8 ? 1 : -1;
      (*c[l])[d] = {sgn_re * (vr[l] >= 0 ? big_c : -big_c), sgn_re * (vi[l] >= 0 ? -big_c : big_c)};
    }
  }
  const bool done = t.result(r, &g);
  int clamped = 0, bad = 0;
  for (int d = 0; d < 16; d++) {
    __int128 sre = 0, sim = 0;
    for (int l = 0; l < 3; l++) {
      const int64_t ar = sat(rnd((*c[l])[d].re, 12), 24), ai = sat(rnd((*c[l])[d].im, 12), 24);
      sre += (__int128)ar * vr[l] - (__int128)ai * vi[l];
      sim += (__int128)ar * vi[l] + (__int128)ai * vr[l];
    }
    const int64_t yr = rnd(sre, 15), yi = rnd(sim, 15);
    if (yr >= (int64_t(1) << 27) || yr < -(int64_t(1) << 27)) clamped++;
    if (g.p[d].re != sat(yr, 28) || g.p[d].im != sat(yi, 28)) bad++;
  }
  ck.expect(done && g.hdr.adaptive && clamped == 16 && bad == 0,
            "sat28 on adaptive weights: " + std::to_string(clamped) + " of 16 points beyond 2^27, " +
                std::to_string(bad) + " differ");
}

// cross-rate unit with the E channel: third cancel amplitude, power over the loops only, gate intervals
void test_xrate_e(Checker& ck) {
  BgXrate x(true);
  x.set_glb(0, true);
  uint32_t w[16] = {};
  // slot 5: enabled, station 7, 3 pulses, ratio 16, gain 1024
  w[0] = 1 | (7u << 8) | (3u << 16);
  w[15] = 16 | (1024u << 16);
  x.commit(5, w);
  const int32_t re[3] = {3001, 7, 20001}, im[3] = {-2000, -7, -4001};
  x.amp(5, re, im);
  const uint64_t p_loops = 3001ull * 3001 + 2000ull * 2000 + 49 + 49;
  ck.expect(x.power(5) == p_loops, "power over loops 0 and 1 only");
  ck.expect(x.cancel_amp(5, 0, 2).re == 10001 && x.cancel_amp(5, 0, 2).im == -2000,
            "E channel cancel amplitude floor((a * 1024 + 1024) / 2048)");
  BgGate g;
  const bool sent = x.interval(5, 1000, 1255, &g);
  ck.expect(sent && g.slot == 5 && g.first == 1000 && g.last == 1255 && g.power == p_loops,
            "an enabled slot's interval goes to the gate with its power");
  BgGate g6;
  ck.expect(!x.interval(6, 2000, 2255, &g6), "a disabled slot's interval does not");

  // the canceller on channel 2 subtracts with the third amplitude
  BgCancel c;
  c.en = true;
  c.amp[0] = {100, 0};
  c.amp[1] = {200, 0};
  c.amp[2] = {0, 16384};
  BgCplx16 taps[64];
  for (int j = 0; j < 64; j++) taps[j] = {int16_t(1000 + j), 0};
  BgCplx16 smp[4] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}};
  BgXrate::cancel_samples(c, 2, taps, smp, 4);
  // r = C g = (0 + 16384 j)(1000 + j) / 2^15, rounded: im = floor(((1000 + j) * 16384 + 2^14) / 2^15)
  bool ok = true;
  for (int i = 0; i < 4; i++) ok = ok && smp[i].re == 0 && smp[i].im == -int16_t((1000 + i) / 2 + ((1000 + i) & 1));
  ck.expect(ok, "canceller on the E channel uses amp2");
}

void test_choice(Checker& ck) {
  BgNullPair p;
  p.reset();
  BgNullMat a = bg_null_identity(100, 1), b = bg_null_identity(0xFFFFFFF0u, 2);
  p.publish(a);
  p.publish(b);
  ck.expect(&p.choose(0xFFFFFFF1u) == &p.cur && &p.choose(0xFFFFFFF0u) == &p.prev, "choice at its edge");
  ck.expect(&p.choose(0x00000010u) == &p.cur, "choice across the 32-bit wrap");
  ck.expect(&p.choose(0x7FFFFFF0u) == &p.cur && &p.choose(0x7FFFFFF1u) == &p.prev,
            "a matrix 2^31 samples behind the limit reads as ahead of it");
}

void test_acq_fold(Checker& ck) {
  // fold worked out separately (null_track_values.py), z_1 saturating in both parts
  const BgNullMat m = matrix(16384, 8192, 0, {1000, -2000}, {0, 16384}, {-32768, 0});
  const BgCplx16 x[3] = {{100, -50}, {-300, 200}, {32767, -32768}};
  BgCplx16 z[2];
  BgAcq::null_fold(m, x, z);
  ck.expect(z[0].re == 16437 && z[0].im == 16383 && z[1].re == -32768 && z[1].im == 32767,
            "fold of two rows of M with saturation");

  // a pass on a nulled accumulation equals a raw pass on the folded samples
  BgAcqCfg c;
  c.gri = 8 * 300;
  c.folds = 16;
  c.pulses = 1;
  c.taps[0] = 0x7FFF;
  const BgNullMat mn = matrix(20000, 15000, 9000, {3000, -1500}, {-2000, 4000}, {500, 2500}, 1000, 2);
  BgAcq nulled(1024), raw(1024), sat_acq(1024);
  nulled.publish(bg_null_identity(0, 2));
  nulled.publish(mn);
  BgNullMat ms = mn;
  ms.sat = true;
  sat_acq.publish(ms);
  ck.expect(nulled.start(c) && raw.start(c) && sat_acq.start(c), "acquisition start");
  std::uniform_int_distribution<int> d(-20000, 20000);
  // first beat q = 267: 4 q - 65 = 1003 is not below m_last 1000, so mn is chosen (q = 266 gives 999)
  uint64_t q = 267;
  bool passed = false, raw_passed = false, sat_passed = false, raw_sat_same = true;
  BgAcq raw2(1024);
  raw2.start(c);
  for (unsigned i = 0; i < 16 * 300 + 2 && !passed; i++, q++) {
    const BgCplx16 s[3] = {{int16_t(d(rng)), int16_t(d(rng))}, {int16_t(d(rng)), int16_t(d(rng))},
                           {int16_t(d(rng)), int16_t(d(rng))}};
    BgCplx16 f[2];
    BgAcq::null_fold(mn, s, f);
    passed = nulled.beat(q, s[0], s[1], s[2]);
    raw_passed = raw.beat(q, f[0], f[1]);
    sat_passed = sat_acq.beat(q, s[0], s[1], s[2]);
    const bool r2 = raw2.beat(q, s[0], s[1]);
    raw_sat_same = raw_sat_same && r2 == sat_passed;
  }
  bool same = passed && raw_passed && nulled.accumulation_matrix() == mn;
  for (int k = 0; k < 8 && same; k++)
    same = nulled.pending().peaks[k].energy == raw.pending().peaks[k].energy &&
           nulled.pending().peaks[k].offset == raw.pending().peaks[k].offset;
  ck.expect(same, "nulled accumulation equals the raw pass on folded beats");
  bool sat_same = sat_passed && raw_sat_same;
  for (int k = 0; k < 8 && sat_same; k++) sat_same = sat_acq.pending().peaks[k].energy == raw2.pending().peaks[k].energy;
  ck.expect(sat_same, "saturated matrix: the loops fold raw");

  BgAcq early(1024);
  early.publish(bg_null_identity(0, 2));
  early.publish(mn);
  early.start(c);
  early.beat(266, x[0], x[1], x[2]);
  ck.expect(early.accumulation_matrix().ident, "4 q - 65 below m_last: the previous matrix");
}

}  // namespace

// bg_ecd at a switch group: the filter moves by floor((625 d + 2) / 4) in 2^-8 ECD units, the
// record carries flag 12, and the update carries the header's phase_step
void test_ecd_switch(Checker& ck) {
  BgEcd e;
  e.cfg_word(0, 13, 4 | (1u << 4) | (8u << 5) | (10u << 10) | (4000u << 16));
  BgGroup g;
  g.hdr.slot = 0;
  g.hdr.start = true;
  g.hdr.coast = true;
  BgRecord rec;
  BgUpd upd;
  std::string why;
  e.group(g, &rec, &upd, &why);
  const bool plain = rec.ecd() == 0 && !(rec.flags() & BgRecord::kSigSwitch);
  g.hdr.start = false;
  g.hdr.sig_switch = true;
  g.hdr.switch_phase = -10923;  // 60 degrees
  g.hdr.phase_step = 655360LL * 10923;
  e.group(g, &rec, &upd, &why);
  // sw = floor(-6,826,873 / 4) = -1,706,719, and floor(sw / 256) = -6,667
  const bool moved = rec.ecd() == -6667 && (rec.flags() & BgRecord::kSigSwitch) && upd.phase_step == 655360LL * 10923;
  g.hdr.sig_switch = false;
  g.hdr.switch_phase = 0;
  g.hdr.phase_step = 0;
  e.group(g, &rec, &upd, &why);
  const bool kept = rec.ecd() == -6667 && !(rec.flags() & BgRecord::kSigSwitch);
  g.hdr.sig_switch = true;
  g.hdr.switch_phase = 32767;
  e.group(g, &rec, &upd, &why);
  // -1,706,719 + floor(20,479,377 / 4) = 3,413,125, and floor of that / 256 = 13,332
  const bool half = rec.ecd() == 13332;
  ck.expect(plain && moved && kept && half, "ECD filter shifted by the switch phase (" + std::to_string(rec.ecd()) + ")");
}

int main() {
  Checker ck("model_null_track");
  test_combine(ck);
  test_weights_exact(ck);
  test_weights_mvdr(ck);
  test_track_decisions(ck);
  test_sat28(ck);
  test_xrate_e(ck);
  test_choice(ck);
  test_acq_fold(ck);
  test_ecd_switch(ck);
  return ck.finish();
}
