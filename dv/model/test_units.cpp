// Interface formulas, correlator, divider, CORDIC accuracy and tracking pieces of the model

#include <cmath>
#include <complex>
#include <random>

#include "bg_model.h"
#include "test_check.h"

int main() {
  Checker ck("model_units");
  std::mt19937_64 rng(1);
  const double kPi = std::acos(-1.0);

  // window placement: the worked example of the scheduler section
  {
    BgWindow w = bg_window_place(1000, 0xC0000000u, 1, 1000, 20, 0);
    ck.expect(w.m0 == 487 && w.sub == 0x30000000u, "scheduler example: m0 487, sub 0x3000_0000");
    ck.expect(w.m0 + 78 == 565, "scheduler example: due at m = 565");
    // with the front-end delay of 55 samples, u moves by 13.75
    BgWindow v = bg_window_place(1000, 0xC0000000u, 1, 1000, 20, 880);
    ck.expect(v.m0 == 500 && v.sub == 0xF0000000u, "front-end delay 880/16 moves u by 13.75");
    // random cases against a long double evaluation
    for (int i = 0; i < 2000; i++) {
      uint64_t gi = rng() >> 20;
      uint32_t gf = uint32_t(rng());
      unsigned p = rng() % 16, sp = 320 + rng() % 2000, tp = rng() % 256;
      BgWindow x = bg_window_place(gi, gf, p, sp, tp, 880);
      // exact in units of 2^-34 samples: t0 * 2^32 + delay, then / 4
      unsigned __int128 t = ((unsigned __int128)(gi + uint64_t(p) * sp - tp) << 32) + gf + ((unsigned __int128)880 << 28);
      uint64_t mfl = uint64_t(t >> 34);
      uint32_t sub = uint32_t((t & ((((unsigned __int128)1) << 34) - 1)) >> 2);
      ck.expect(x.m0 == mfl - 8 && x.sub == sub, "window placement random case");
    }
  }

  // phase reference: -frac(t / 10) in 2^-32 turns
  {
    for (int i = 0; i < 5000; i++) {
      uint64_t ti = rng() >> 4;
      uint32_t tf = uint32_t(rng());
      uint32_t ph = bg_phase_ref(ti, tf);
      long double fr = std::fmod((long double)(ti % 10) + (long double)tf / 4294967296.0L, 10.0L) / 10.0L;
      long double want = std::fmod(1.0L - fr, 1.0L) * 4294967296.0L;
      long double err = std::fabs((long double)ph - want);
      if (err > 2147483648.0L) err = 4294967296.0L - err;
      ck.expect(err <= 1.0L, "phase reference within one LSB of -frac(t/10)");
    }
    ck.expect(bg_phase_ref(0, 0) == 0, "phase of t = 0 is 0");
    ck.expect(bg_phase_ref(5, 0) == 0x80000000u, "phase of t = 5 is half a turn");
    ck.expect(bg_phase_ref(10, 0) == 0, "phase of t = 10 is 0");
  }

  // correlator: 16 delay points against complex<double>
  {
    for (int trial = 0; trial < 50; trial++) {
      unsigned nt = 1 + rng() % 64;
      if (trial == 0) nt = 64;
      std::vector<BgCplx16> s(15 + nt), h(64);
      for (auto& v : s) {
        v.re = int16_t(rng());
        v.im = int16_t(rng());
      }
      for (auto& v : h) {
        v.re = int16_t(rng());
        v.im = int16_t(rng());
      }
      if (trial == 1) {
        for (auto& v : s) v.re = v.im = -32768;
        for (auto& v : h) v.re = v.im = -32768;
      }
      bool neg = rng() & 1;
      auto c = bg_corr_window(s.data(), h.data(), nt, neg);
      bool ok = true;
      for (unsigned d = 0; d < 16; d++) {
        long double re = 0, im = 0;
        for (unsigned j = 0; j < nt; j++) {
          long double hr = h[j].re == -32768 ? -32767 : h[j].re, hi = h[j].im == -32768 ? -32767 : h[j].im;
          if (neg) {
            hr = -hr;
            hi = -hi;
          }
          re += s[d + j].re * hr - s[d + j].im * hi;
          im += s[d + j].re * hi + s[d + j].im * hr;
        }
        if ((long double)c[d].re != re || (long double)c[d].im != im) ok = false;
        if (std::fabs((double)c[d].re) >= std::ldexp(1.0, 39)) ok = false;
      }
      ck.expect(ok, "correlator points exact and within 40 bits, ntaps " + std::to_string(nt));
    }
  }

  // divider
  {
    for (int i = 0; i < 2000; i++) {
      uint64_t num = rng() >> 32, den = (rng() >> 40) + (i & 1);
      BgDivResult r = bg_div(num, den, 32, 32, 32, 16);
      if (den == 0) {
        ck.expect(r.div_zero && r.quo == 0xFFFFFFFFu, "divide by zero flagged");
        continue;
      }
      unsigned __int128 q = ((unsigned __int128)num << 16) / den;
      if (q > 0xFFFFFFFFu) {
        ck.expect(r.overflow && r.quo == 0xFFFFFFFFu && r.rem == 0, "divider overflow flagged");
      } else {
        ck.expect(r.quo == uint64_t(q) && r.rem == uint64_t(((unsigned __int128)num << 16) - q * den),
                  "divider quotient and remainder");
      }
    }
  }

  // CORDIC accuracy (the bit-exact form waits for the library section)
  {
    BgCordic c32(32, 16, 16);
    double worst_angle = 0, worst_mag = 0;
    for (int i = 0; i < 20000; i++) {
      double ang = std::ldexp(double(rng() >> 11), -53) * 2 * kPi;
      double mag = std::ldexp(1.0, 8 + int(rng() % 22));
      int64_t x = std::llround(mag * std::cos(ang)), y = std::llround(mag * std::sin(ang));
      if (x == 0 && y == 0) continue;
      BgCordicResult r = c32.vector(x, y);
      double a = std::atan2(double(y), double(x)) / (2 * kPi);
      if (a < 0) a += 1;
      double e = std::fabs(r.angle / 65536.0 - a);
      if (e > 0.5) e = 1 - e;
      e *= 65536.0;
      double m = std::hypot(double(x), double(y)) * 1.6467602581210654;
      double em = (std::fabs(double(r.x) - m) - 4.0) / m;
      if (mag > 1e4) {
        worst_angle = std::max(worst_angle, e);
        worst_mag = std::max(worst_mag, em);
      }
    }
    ck.expect(worst_angle < 2.0, "vectoring angle within 2 LSB of 2^-16 turns, worst " + std::to_string(worst_angle));
    ck.expect(worst_mag < 2e-6, "vectoring magnitude K |v| within 4 LSB + 2e-6, worst " + std::to_string(worst_mag));
    BgCordicResult z = c32.vector(0, 0);
    ck.expect(z.zero && z.x == 0 && z.angle == 0, "vectoring of (0, 0): zero flag, angle 0");
    BgCordic c16(16, 16, 16);
    double worst_rot = 0;
    for (uint32_t a = 0; a < 65536; a += 97) {
      BgCordicResult r = c16.rotate(19897, 0, a);
      double want_re = 19897 * 1.6467602581210654 * std::cos(2 * kPi * a / 65536.0);
      double want_im = 19897 * 1.6467602581210654 * std::sin(2 * kPi * a / 65536.0);
      worst_rot = std::max(worst_rot, std::hypot(r.x - want_re, r.y - want_im));
    }
    ck.expect(worst_rot < 8.0, "rotation of (19897, 0) within 8 LSB, worst " + std::to_string(worst_rot));
  }

  // tracking pieces
  {
    // L(x) against log2
    double worst = 0;
    for (int i = 0; i < 20000; i++) {
      uint64_t x = (rng() >> (rng() % 63)) | 1;
      double want = std::log2(double(x)) * 4096.0;
      double err = std::fabs(BgTrack::snr_log2(x) - want);
      worst = std::max(worst, err);
    }
    ck.expect(worst < 23.5, "L(x) within one mantissa step (23/4096) of log2, worst " + std::to_string(worst));
    ck.expect(BgTrack::snr_log2(0) == 0 && BgTrack::snr_log2(1) == 0 && BgTrack::snr_log2(256) == 8 * 4096,
              "L of 0, 1 and 256");
    // SNR estimate of equal num and den at N = 16 is C[16] = round(2560 log10(15/16))
    for (unsigned n = 2; n <= 16; n++) {
      long cn = std::lround(std::floor(2560.0 * std::log10((n - 1.0) / n) + 0.5));
      int16_t e = BgTrack::snr_estimate(1000, 1000, n, 0);
      ck.expect(e == cn, "C[" + std::to_string(n) + "] = " + std::to_string(cn) + ", got " + std::to_string(e));
    }
    ck.expect(BgTrack::snr_estimate(5, 0, 8, 0) == 32767, "den 0 gives 32767");
    // 10 dB ratio: num/den = 10 gives about 2560 (2^-8 dB) + C[N] - 64 * ofs
    int16_t t = BgTrack::snr_estimate(10000000, 1000000, 8, 4);
    long want = std::lround(2560.0 + std::floor(2560.0 * std::log10(7.0 / 8.0) + 0.5) - 256);
    ck.expect(std::abs(t - want) <= 4, "10 dB estimate " + std::to_string(t) + " near " + std::to_string(want));
    // notch rotation at 0 is close to (32767, 0); a tenth of a sample is 1/100 turn
    BgTrack::Rot r0 = BgTrack::notch_rotation(0);
    ck.expect(std::abs(r0.re - 32767) <= 2 && std::abs(r0.im) <= 3, "notch rotation at 0 near (32767, 0)");
    BgTrack::Rot r1 = BgTrack::notch_rotation(65536);
    double ang = std::atan2(double(r1.im), double(r1.re)) / (2 * kPi);
    ck.expect(std::fabs(ang - 0.1) < 1e-4, "notch delay of one sample rotates by 1/10 turn");
  }
  return ck.finish();
}
