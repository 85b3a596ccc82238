// Front-end model against a floating-point evaluation of the same filters (front-end section)

#include <cmath>
#include <complex>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

using cd = std::complex<double>;

// Coefficients as printed in the front-end section
static const double kG[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
static const double kH14[14] = {15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566};

static double fir_h(int j) { return kH14[j <= 13 ? j : 26 - j]; }

// Baseband response of mixer, CIC and FIR to a complex tone exp(j w n), w relative to 100 kHz,
// referred to input time 4m - 55 (exact group delay of the cascade)
static cd cascade(double w) {
  cd acc = 0;
  for (int j = 0; j < 27; j++)
    for (int i = 0; i < 13; i++) {
      int lag = 4 * j + i - 58;  // input n = 4m + 3 - i - 4j lies lag samples before 4m - 55
      acc += kG[i] * fir_h(j) * std::exp(cd(0, -w * lag));
    }
  return acc / (256.0 * 32768.0) * (32767.0 / 32768.0);
}

int main() {
  Checker ck("model_fe");

  // coefficient sums stated by the section
  double hs = 0;
  for (int j = 0; j < 27; j++) hs += fir_h(j);
  ck.expect(hs == 32768, "FIR taps sum to 32768");

  // tones near 100 kHz: output m against the floating-point cascade, DC removal included
  const double kPi = std::acos(-1.0);
  for (double fo : {-9000.0, -3000.0, 0.0, 2500.0, 7000.0, 9500.0, 30000.0, 60000.0}) {
    for (double phi : {0.3, 2.1, -1.4}) {
      BgFe fe;
      fe.set_dc_shift(10);
      const double amp = 12000.0;
      const double wi = 2 * kPi * (100000.0 + fo) / 1e6;
      const double wb = 2 * kPi * fo / 1e6;
      // DC removal on a tone: dc follows x through 2^-k z^-1 / (1 - (1 - 2^-k) z^-1)
      const double a = std::ldexp(1.0, -10);
      cd zi = std::exp(cd(0, -wi));
      cd hdc = 1.0 - a * zi / (1.0 - (1.0 - a) * zi);
      cd gain = cascade(wb) * hdc;
      double worst = 0;
      for (uint64_t n = 0; n < 40000; n++) {
        int16_t x = int16_t(std::lround(amp * std::cos(wi * double(n) + phi)));
        BgCplx16 o, o62;
        bool h62;
        if (fe.push(n, x, &o, &h62, &o62)) {
          uint64_t m = n / 4;
          if (m < 2000) continue;  // DC removal settles with 1,024 samples
          double t = 4.0 * double(m) - 55.0;
          cd want = amp * gain * std::exp(cd(0, wi * t + phi - 2 * kPi * 0.1 * t));
          double err = std::abs(cd(o.re, o.im) - want);
          if (err > worst) worst = err;
        }
      }
      char b[160];
      snprintf(b, sizeof b, "tone %+.0f Hz phase %.1f: worst error %.2f LSB (limit 4)", fo, phi, worst);
      ck.expect(worst < 4.0, b);
    }
  }

  // DC removal: constant input is removed, first output is the input itself, k = 0 is a difference
  {
    BgFe fe;
    fe.set_dc_shift(4);
    int16_t first = fe.dc_remove(1000);
    ck.expect(first == 1000, "first DC-removed sample equals the input");
    int16_t y = 0;
    for (int i = 0; i < 400; i++) y = fe.dc_remove(1000);
    ck.expect(y == 0, "constant input settles to 0 with k = 4, got " + std::to_string(y));
    BgFe f0;
    f0.set_dc_shift(0);
    f0.dc_remove(100);
    int16_t d = f0.dc_remove(250);
    ck.expect(d == 150, "k = 0 gives the first difference, got " + std::to_string(d));
    BgFe fs;
    fs.set_dc_shift(0);
    fs.dc_remove(-32768);
    int16_t s = fs.dc_remove(32767);
    ck.expect(s == 32767, "DC removal saturates at +32767, got " + std::to_string(s));
  }

  // full-scale tone reaches but does not wrap past full scale
  {
    BgFe fe;
    fe.set_dc_shift(10);
    int minre = 32767, maxre = -32768;
    for (uint64_t n = 0; n < 20000; n++) {
      int16_t x = int16_t(std::lround(32767.0 * std::cos(2 * kPi * 0.1 * double(n))));
      BgCplx16 o, o62;
      bool h62;
      if (fe.push(n, x, &o, &h62, &o62) && n > 8000) {
        minre = std::min<int>(minre, o.re);
        maxre = std::max<int>(maxre, o.re);
      }
    }
    ck.expect(minre > 32600, "full-scale tone output stays near +32767, min " + std::to_string(minre));
  }

  // 62.5 kHz stream: every fourth 250 kHz output, k = m / 4 for m mod 4 = 3
  {
    BgFe fe;
    unsigned outs = 0, acq = 0;
    for (uint64_t n = 0; n < 1600; n++) {
      BgCplx16 o, o62;
      bool h62 = false;
      if (fe.push(n, int16_t((n * 7919) % 2000 - 1000), &o, &h62, &o62)) {
        if (h62) {
          acq++;
          ck.expect(o62 == o && (outs % 4) == 3, "acquisition sample is the 250 kHz output with m mod 4 = 3");
        }
        ck.expect((n % 4) == 3, "250 kHz output completes at n = 4m + 3");
        outs++;
      }
    }
    ck.expect(outs == 400 && acq == 100, "output counts 400 and 100");
  }
  return ck.finish();
}
