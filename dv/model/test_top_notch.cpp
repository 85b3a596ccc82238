// Notch bank through the whole model: a running notch near the pulse band leaves the TOAs and the ECD unbiased

#include <algorithm>
#include <cmath>
#include <map>
#include <random>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

static const double kPi = 3.14159265358979323846;

static double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct Setup {
  unsigned npulses = 8, spacing = 1000, track_pt = 30;
  uint32_t gri = 10000, gri_frac = 0x40000000;
  uint16_t code_a = 0x00AC, code_b = 0x0006;
  double ecd = 0.5;        // true ECD, samples
  double g_true0 = 5000.3; // true tracking point of group 0
  double start_offset = 1.3;
  double amp = 8000, noise = 30;
  int groups = 120;
  uint32_t ecd_word = 4 | (1u << 4) | (8u << 5) | (10u << 10) | (4000u << 16);
  int16_t ecd_exp = 2000;
  // notch share: the plain fit reads the whole group delay of a notch this far from the carrier
  int ns = 32;
};

// Least-squares fit weights of the ECD section, from the template and the expected pulse. The expected
// envelope includes the front end's response (CIC and FIR of the front-end section at 1 MHz, referred
// to its 55-sample delay), as software would compute it.
static const double kCicG[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
static const double kFirH[14] = {15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566};

static void fit_weights(const Setup& c, int16_t w0[16], int16_t w1[16], bool with_fe) {
  // e(t): envelope t samples from the tracking point
  auto e = [&](double t) {
    if (!with_fe) return envelope(t + c.track_pt);
    double acc = 0;
    for (int j = 0; j < 27; j++)
      for (int i = 0; i < 13; i++) {
        double h = kFirH[j <= 13 ? j : 26 - j];
        acc += kCicG[i] * h * envelope(t + c.track_pt - (4.0 * j + i - 58));
      }
    return acc / (256.0 * 32768.0);
  };
  auto R = [&](double t) {
    double acc = 0;
    for (unsigned i = 0; i < 64; i++) acc += std::lround(32767.0 * envelope(4.0 * i)) * e(4.0 * i - c.track_pt + t);
    return acc;
  };
  double s[16], d[16];
  for (int j = 0; j < 16; j++) {
    double t = 4.0 * (j - 8);
    s[j] = R(t);
    d[j] = (R(t + 0.01) - R(t - 0.01)) / 0.02;
  }
  // J: leading edge, points 2 to 8
  double m00 = 0, m01 = 0, m11 = 0;
  for (int j = 2; j <= 8; j++) {
    m00 += s[j] * s[j];
    m01 += -s[j] * d[j];
    m11 += d[j] * d[j];
  }
  double det = m00 * m11 - m01 * m01;
  double l0[16] = {}, l1[16] = {};
  double big = 0;
  for (int j = 2; j <= 8; j++) {
    l0[j] = (m11 * s[j] - m01 * (-d[j])) / det;
    l1[j] = (-m01 * s[j] + m00 * (-d[j])) / det;
    big = std::max(big, std::max(std::fabs(l0[j]), std::fabs(l1[j] / 64)));
  }
  double k0 = std::ldexp(1.0, int(std::floor(std::log2(32767.0 / big))));
  for (int j = 0; j < 16; j++) {
    w0[j] = int16_t(std::lround(k0 * l0[j]));
    w1[j] = int16_t(std::lround(k0 * l1[j] / 64));
  }
}

struct Out {
  std::vector<BgRecord> recs;
  uint32_t dly[4] = {};
  bool clean = true;
};

static Out run(const Setup& c, uint32_t notch_word, Checker& ck) {
  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 10);
  m.reg_write(0x30C, 1);
  if (notch_word) {
    m.reg_write(0x600, 1);
    m.reg_write(0x640, notch_word);  // loop 0, notch 0
  }
  int16_t w0[16], w1[16];
  fit_weights(c, w0, w1, true);
  for (int j = 0; j < 16; j++) {
    m.reg_write(uint16_t(0x800 + 4 * j), uint16_t(w0[j]));
    m.reg_write(uint16_t(0x840 + 4 * j), uint16_t(w1[j]));
  }
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  double st = c.g_true0 + c.start_offset;
  uint64_t si = uint64_t(std::floor(st));
  uint32_t w[16] = {};
  w[0] = 1 | (c.npulses << 16);
  w[1] = uint32_t(si);
  w[3] = uint32_t(std::lround((st - double(si)) * 4294967296.0) & 0xFFFFFFFF);
  w[4] = c.gri;
  w[5] = c.gri_frac;
  w[6] = c.spacing;
  w[7] = c.code_a | (uint32_t(c.code_b) << 16);
  w[8] = c.track_pt | (64u << 8);
  w[9] = 32767;
  w[11] = 0x7C9E0140;
  w[12] = 0x0044060C;
  w[13] = c.ecd_word;
  w[14] = uint16_t(c.ecd_exp) | (uint32_t(c.ns & 0x7F) << 25);
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 4 * k), w[k]);
  m.reg_write(0x1800, 1);
  std::mt19937_64 rng(11);
  std::normal_distribution<double> noise(0.0, c.noise);
  const double gri = c.gri + c.gri_frac / 4294967296.0;
  const uint64_t nsamples = uint64_t(c.g_true0 + gri * c.groups);
  for (uint64_t n = 0; n < nsamples; n++) {
    double v = 0;
    long k = long(std::floor((double(n) - c.g_true0 + 400) / gri));
    if (k >= 0) {
      double gk = c.g_true0 + gri * double(k);
      for (unsigned p = 0; p < c.npulses; p++) {
        double tp = gk + double(p) * c.spacing;
        double tau = double(n) - (tp - c.track_pt) - c.ecd;
        if (tau <= 0 || tau > 400) continue;
        bool neg = (((k & 1) ? c.code_b : c.code_a) >> p) & 1;
        v += (neg ? -1.0 : 1.0) * c.amp * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
      }
    }
    v += noise(rng);
    m.adc_sample(int16_t(std::lround(v)), 0);
  }
  Out o;
  for (const auto& r : m.records()) o.recs.push_back(r);
  for (int i = 0; i < 4; i++) o.dly[i] = m.reg_read(uint16_t(0x6F0 + 4 * i));
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  return o;
}

int main() {
  Checker ck("model_top_notch");
  Setup c;
  c.groups = 90;
  c.ecd_word = 4 | (1u << 4) | (16u << 5) | (10u << 10) | (4000u << 16);  // NW 16: the signal is on loop 0
  Out plain = run(c, 0, ck);
  ck.expect(plain.recs.size() > 60, "records without the notch");
  // frozen full notches on loop 0: 50 kHz width 3 (far from the pulse band) and 80 kHz width 5
  struct Case {
    uint32_t word;
    double tol_ns;
  };
  for (const Case& k : {Case{0x0CCCFF33u, 10.0}, Case{0x147BFF53u, 30.0}}) {
    const std::string tag = " (notch word " + std::to_string(k.word) + ")";
    Out with = run(c, k.word, ck);
    ck.expect(with.recs.size() == plain.recs.size(), "records in both runs" + tag);
    ck.expect(int32_t(with.dly[0]) != 0 && int32_t(with.dly[2]) != 0 && with.dly[1] == 0 && with.dly[3] == 0,
              "loop 0 reports its delays, loop 1 none" + tag);
    bool flag = true;
    for (size_t i = 10; i < with.recs.size(); i++) flag = flag && (with.recs[i].flags() & BgRecord::kNotchActive);
    ck.expect(flag, "records carry the notch-active flag once the report is in" + tag);
    // the last 20 groups: carrier TOA, envelope TOA and ECD agree with the run without the notch
    double dc = 0, de = 0, dd = 0;
    const size_t n = std::min(plain.recs.size(), with.recs.size());
    for (size_t i = n - 20; i < n; i++) {
      dc += (with.recs[i].ctoa() - plain.recs[i].ctoa()) / 256.0 / 20;
      de += (with.recs[i].etoa() - plain.recs[i].etoa()) / 256.0 / 20;
      dd += (with.recs[i].ecd() - plain.recs[i].ecd()) / 4.0 / 20;
    }
    const std::string dly = ", phase delay " + std::to_string(int32_t(with.dly[0]) / 65.536) + " ns, group delay " +
                            std::to_string(int32_t(with.dly[2]) / 65.536) + " ns" + tag;
    ck.expect(std::fabs(dc) < 3.0, "carrier TOA unchanged by the notch: " + std::to_string(dc) + " ns" + dly);
    ck.expect(std::fabs(de) < k.tol_ns, "envelope TOA unchanged by the notch: " + std::to_string(de) + " ns" + dly);
    ck.expect(std::fabs(dd) < k.tol_ns, "ECD unchanged by the notch: " + std::to_string(dd) + " ns" + dly);
  }
  return ck.finish();
}
