// Two-pass ECD fit of the model against hand-worked values and an independent float evaluation

#include <cmath>
#include <random>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

// standard pulse, its correlation through the front end (CIC and FIR of the front-end section)
double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}
const double kCicG[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
const double kFirH[14] = {15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566};
const int kTrackPt = 30;

double fe_env(double t) {
  double acc = 0;
  for (int j = 0; j < 27; j++)
    for (int i = 0; i < 13; i++) acc += kCicG[i] * kFirH[j <= 13 ? j : 26 - j] * envelope(t + kTrackPt - (4.0 * j + i - 58));
  return acc / (256.0 * 32768.0);
}
double corr(double t) {
  double acc = 0;
  for (int i = 0; i < 64; i++) acc += std::lround(32767.0 * envelope(4.0 * i)) * fe_env(4.0 * i - kTrackPt + t);
  return acc;
}
struct Shape {
  std::vector<double> tab;  // corr(t) / corr(0) on a 1/8-sample grid from -200 to 200
  Shape() {
    double r0 = corr(0);
    for (int k = 0; k <= 3200; k++) tab.push_back(corr(-200.0 + k / 8.0) / r0);
  }
  double operator()(double t) const {
    double k = (t + 200.0) * 8.0;
    int i = int(std::floor(k));
    double f = k - i;
    return tab[i] * (1 - f) + tab[i + 1] * f;
  }
};

// recommended weights of the ECD section (points 3 to 12, ignored sky-wave column at 45 samples)
const int16_t kW0[16] = {0, 0, 0, 3917, -587, -4631, -6091, -3775, 1904, 8540, 11743, 5591, -16538, 0, 0, 0};
const int16_t kW1[16] = {0, 0, 0, 2811, -600, -3444, -4353, -2670, 1177, 5515, 7537, 3678, -9841, 0, 0, 0};
const uint32_t kEcdWord = 0x0BB80114;

BgGroup group(const std::vector<int64_t>& x, uint16_t seq, bool start, uint32_t sub = 0) {
  BgGroup g;
  g.hdr.slot = 4;
  g.hdr.seq = seq;
  g.hdr.start = start;
  g.hdr.measured = 8;
  g.hdr.carrier_phase = 0;
  g.hdr.sub = sub;
  for (int j = 0; j < 16; j++) g.p[j] = {x[j], 0};
  return g;
}

// float two-pass of the section on double points
double float_fit(const std::vector<double>& x, int* shift) {
  double a1 = 0, b1 = 0;
  for (int j = 0; j < 16; j++) {
    a1 += kW0[j] * x[j];
    b1 += kW1[j] * x[j];
  }
  int p = 0;
  if (a1 > 0) {
    double t1 = 64 * b1 / a1;
    if (std::fabs(t1) >= 16)
      p = b1 >= 0 ? 3 : -3;
    else
      p = std::max(-3, std::min(3, int(std::floor((t1 + 2) / 4))));
  }
  double a = 0, b = 0;
  for (int j = 0; j < 16; j++) {
    int k = std::max(0, std::min(15, j + p));
    a += kW0[j] * x[k];
    b += kW1[j] * x[k];
  }
  *shift = p;
  return 4 * p + 64 * b / a;
}

}  // namespace

int main() {
  Checker ck("model_ecd_pass2");
  std::string why;
  BgRecord rec;
  BgUpd upd;

  // hand-worked arithmetic: W0 = 1 on points 3..13, W1 = j - 8 there (values from an independent
  // evaluation of the section's formulas)
  {
    int16_t w0[16] = {}, w1[16] = {};
    for (int j = 3; j <= 13; j++) {
      w0[j] = 1;
      w1[j] = int16_t(j - 8);
    }
    struct Hand {
      const char* name;
      std::vector<int64_t> x;
      int64_t a1, b1, p, a, b;
      bool counts;
      int64_t tau12;
    };
    auto lin = [](int64_t c, int64_t k) {
      std::vector<int64_t> v;
      for (int j = 0; j < 16; j++) v.push_back(c + k * (j - 8));
      return v;
    };
    std::vector<int64_t> step(16, 10000);
    for (int j = 10; j < 16; j++) step[j] = 10500;
    std::vector<int64_t> clampx(16, 0);
    clampx[8] = 773;
    clampx[9] = 227;
    std::vector<Hand> hs = {
        {"slope", lin(10000, 10), 110000, 1100, 0, 110000, 1100, true, 2621},
        {"slope_neg", lin(10000, -37), 110000, -4070, -1, 110407, -4070, true, -26047},
        {"step", step, 112000, 7000, 1, 112500, 7500, true, 33860},
        {"steep (first quotient exactly 2^16)", lin(10000, 250), 110000, 27500, 3, 118000, 26250, true, 107467},
        {"steep negative (second pass overflows)", lin(10000, -300), 110000, -33000, -3, 119900, -33000, false, 0},
        {"clamp of p = 4 to 3", clampx, 1000, 227, 3, 1000, -2773, false, 0},
        {"negative a", std::vector<int64_t>(16, -5), -55, 0, 0, -55, 0, false, 0},
        {"zero points", std::vector<int64_t>(16, 0), 0, 0, 0, 0, 0, false, 0},
    };
    for (const Hand& h : hs) {
      BgEcd e;
      e.set_weights(w0, w1);
      e.cfg_word(4, 13, 0x00000114);
      e.group(group(h.x, 1, true), &rec, &upd, &why);
      const BgEcd::Last& l = e.last();
      bool ok = l.a1 == h.a1 && l.b1 == h.b1 && l.p == h.p && l.a == h.a && l.b == h.b && l.counts == h.counts;
      if (h.counts) ok = ok && l.tau12 == h.tau12;
      ck.expect(ok, std::string("hand case ") + h.name + ": p " + std::to_string(l.p) + " tau12 " +
                        std::to_string(l.tau12) + " counts " + std::to_string(l.counts));
      ck.expect(bool(rec.flags() & BgRecord::kCoast) == !h.counts, std::string("no-measurement flag, ") + h.name);
    }
  }

  // the standard pulse with the recommended weights, noise free, against the float two-pass
  Shape s;
  auto points = [&](double tau, double sky_c, double sky_d, double amp) {
    std::vector<int64_t> x;
    for (int j = 0; j < 16; j++) {
      double t = 4.0 * (j - 8);
      x.push_back(std::llround(amp * (s(t - tau) + sky_c * s(t - tau - sky_d))));
    }
    return x;
  };
  {
    bool ok = true;
    std::string worst;
    for (double tau = -18; tau <= 18; tau += 0.75) {
      for (double c : {0.0, 0.5, -0.5}) {
        std::vector<int64_t> xi = points(tau, c, 37.5, 10000.0);
        std::vector<double> xd(xi.begin(), xi.end());
        int fp = 0;
        double want = float_fit(xd, &fp);
        BgEcd e;
        e.set_weights(kW0, kW1);
        e.cfg_word(4, 13, kEcdWord);
        e.group(group(xi, 1, true), &rec, &upd, &why);
        const BgEcd::Last& l = e.last();
        bool valid = std::fabs(want - 4 * fp) < 16;
        if (valid != l.counts || l.p != fp || (valid && std::fabs(l.tau12 / 4096.0 - want) > 0.002)) {
          ok = false;
          worst = "tau " + std::to_string(tau) + " c " + std::to_string(c) + ": model p " + std::to_string(l.p) +
                  " " + std::to_string(l.tau12 / 4096.0) + ", float p " + std::to_string(fp) + " " + std::to_string(want);
        }
      }
    }
    ck.expect(ok, "integer two-pass within 2^-9 samples of the float evaluation " + worst);
  }

  // one carrier cycle early and late, no sky wave: the reading is within 0.6 samples of +-10
  for (double tau : {-10.0, 10.0}) {
    BgEcd e;
    e.set_weights(kW0, kW1);
    e.cfg_word(4, 13, kEcdWord);
    e.group(group(points(tau, 0, 0, 10000.0), 1, true), &rec, &upd, &why);
    double r = e.last().tau12 / 4096.0;
    ck.expect(e.last().counts && std::fabs(r - tau) < 0.6, "one cycle off reads " + std::to_string(r));
  }

  // cycle decisions over noise-free groups, with the slot moved by 10 samples per cycle shifted
  auto run = [&](double tau, double c, double d, int groups, int* first_slip_group) {
    BgEcd e;
    e.set_weights(kW0, kW1);
    e.cfg_word(4, 13, kEcdWord);
    e.cfg_word(4, 14, 0);
    int shift = 0;
    *first_slip_group = -1;
    for (int g = 0; g < groups; g++) {
      e.group(group(points(tau - 10.0 * shift, c, d, 10000.0), uint16_t(g), g == 0), &rec, &upd, &why);
      if (upd.cycle_shift && *first_slip_group < 0) *first_slip_group = g;
      shift += upd.cycle_shift;
    }
    return shift;
  };
  int at = 0;
  ck.expect(run(0, 0, 0, 40, &at) == 0, "right cycle: no slip");
  ck.expect(run(10, 0, 0, 40, &at) == 1 && at == 15, "one cycle late: one slip of +1 once the filter settles");
  ck.expect(run(-10, 0, 0, 40, &at) == -1 && at == 15, "one cycle early: one slip of -1");
  ck.expect(run(0, 0.5, 45, 40, &at) == 0, "sky wave 0.5 at 45 samples (the ignored column): no slip");
  ck.expect(run(10, 0.5, 45, 40, &at) == 1 && run(-10, -0.5, 45, 40, &at) == -1,
            "one cycle late or early with that sky wave: corrected");
  ck.expect(run(0, 0.5, 60, 40, &at) == 0, "sky wave 0.5 at 60 samples: no slip");
  // the bias that the section states for sky waves early in the leading edge: 0.5 in phase at 20
  // samples holds a slot that is one cycle early (review E1, listed as a known limit of the weights)
  ck.expect(run(-10, 0.5, 20, 60, &at) == 0, "sky wave 0.5 at 20 samples: an early slot is not corrected (E1)");

  // Notch correction: Dn = floor(NS * (NW' D0 + (16 - NW') D1) / 512) with the signed share NS in
  // ECD_EXP[31:25], worked by hand for each case, lowers the fit's reading before m and the
  // envelope TOA (DIV 320 at the nominal increment, P = 65,536,000, so ETOA = rnd(et * P, 24));
  // the phase delays and the E channel's group delay take no part, and the reduced build makes no
  // correction
  {
    struct Case {
      const char* what;
      int ns;
      unsigned nw;
      int32_t d0, d1;
      int64_t dn;
    } cases[] = {
        {"the section's example, NS 7 and NW 16", 7, 16, 11796, 0, 2580},
        {"NS 32 removes the whole delay", 32, 16, 11796, 0, 11796},
        {"NS 0 makes no correction", 0, 16, 11796, 0, 0},
        {"NS -64, the lowest share", -64, 16, 11796, 0, -23592},
        {"NS 63, the highest share, both loops", 63, 8, 11796, -4000, 7674},
        {"NS -11, floor toward minus infinity", -11, 5, 1001, -333, -29},
        {"NW above 16 acts as 16", 7, 31, 11796, 999999, 2580},
        {"NW 0 takes loop 1 alone", 21, 0, 5000, -12345, -8102},
    };
    const int64_t period = 65536000;
    for (const Case& c : cases) {
      for (bool built : {true, false}) {
        BgEcd e;
        e.set_weights(kW0, kW1);
        e.set_notch_built(built);
        e.set_div(320, 0x000320000000ull);
        e.cfg_word(4, 13, (kEcdWord & ~(31u << 5)) | (c.nw << 5));
        e.cfg_word(4, 14, uint32_t(c.ns) << 25);
        BgGroup g = group(points(0, 0, 0, 10000.0), 1, true);
        g.hdr.g_frac = 0x12345678;
        g.hdr.notch.group[0] = c.d0;
        g.hdr.notch.group[1] = c.d1;
        g.hdr.notch.phase[0] = -5000;
        g.hdr.notch.phase[1] = 777;
        g.hdr.notch.group[2] = 40000;
        e.group(g, &rec, &upd, &why);
        const BgEcd::Last& l = e.last();
        const int64_t dn = built ? c.dn : 0;
        const int64_t v = 16 * l.tau12 - dn;
        const int64_t m = int64_t(std::floor((125.0 * double(v) + 1024.0) / 2048.0));
        const int64_t et = int64_t(std::floor((double(g.hdr.g_frac) + 32768.0) / 65536.0)) + v;
        const int64_t etoa = int64_t(std::floor((double(et) * double(period) + 8388608.0) / 16777216.0));
        const std::string tag = std::string(c.what) + (built ? "" : " (reduced build: none)");
        ck.expect(l.counts, tag + ": the fit counts");
        ck.expect(l.m == m, tag + ": m " + std::to_string(l.m) + ", expected " + std::to_string(m));
        ck.expect(rec.etoa() == etoa, tag + ": ETOA " + std::to_string(rec.etoa()) + ", expected " +
                                          std::to_string(etoa));
        ck.expect(bool(rec.flags() & BgRecord::kNotchActive) == built, tag + ": notch-active flag");
      }
    }
    // the section's example in figures: m about 157 lower and the envelope TOA 39 ns earlier
    auto measure = [&](int32_t gd, int32_t* etoa) {
      BgEcd e;
      e.set_weights(kW0, kW1);
      e.set_notch_built(true);
      e.set_div(320, 0x000320000000ull);
      e.cfg_word(4, 13, (kEcdWord & ~(31u << 5)) | (16u << 5));
      e.cfg_word(4, 14, 7u << 25);
      BgGroup g = group(points(0, 0, 0, 10000.0), 1, true);
      g.hdr.notch.group[0] = gd;
      e.group(g, &rec, &upd, &why);
      *etoa = rec.etoa();
      return e.last().m;
    };
    int32_t t0, t1;
    const int64_t m0 = measure(0, &t0), m1 = measure(11796, &t1);
    ck.expect(m0 - m1 >= 157 && m0 - m1 <= 158, "NS 7: group delay 11,796 lowers m by about 157");
    ck.expect(std::fabs((t0 - t1) / 256.0 - 39.37) < 0.5, "NS 7: envelope TOA 39 ns earlier");
  }

  // SNR gate of ECD_EXP: SG 1, SMIN -6 counts a header SNR of -768 (2^-8 dB) and not -769
  for (int snr : {-768, -769}) {
    BgEcd e;
    e.set_weights(kW0, kW1);
    e.cfg_word(4, 13, kEcdWord);
    e.cfg_word(4, 14, 0x01FA0000);
    BgGroup g = group(points(0, 0, 0, 10000.0), 1, true);
    g.hdr.snr = int16_t(snr);
    e.group(g, &rec, &upd, &why);
    ck.expect(e.last().counts == (snr == -768), "SNR gate at " + std::to_string(snr));
    e.cfg_word(4, 14, 0x00FA0000);
    e.group(g, &rec, &upd, &why);
    ck.expect(e.last().counts, "SG 0: no gate at " + std::to_string(snr));
  }

  // The gate waits for the slot's SNR estimate, which fills at the first group since the start that
  // is not coast and has two measured pulses. A header SNR of 0 passes SMIN -6 only from then on.
  {
    BgEcd e;
    e.set_weights(kW0, kW1);
    e.cfg_word(4, 13, kEcdWord);
    e.cfg_word(4, 14, 0x01FA0000);
    const std::vector<int64_t> pts = points(0, 0, 0, 10000.0);
    const struct {
      bool start;
      unsigned measured;
      bool coast, counts;
      const char* what;
    } steps[] = {
        {true, 1, false, false, "one pulse after the start: no estimate yet"},
        {false, 0, true, false, "coast group: no estimate yet"},
        {false, 1, false, false, "one pulse again: still none"},
        {false, 2, false, true, "two pulses fill the estimate and count"},
        {false, 1, false, true, "one pulse after that counts"},
        {true, 1, false, false, "a start empties the estimate"},
    };
    uint16_t seq = 1;
    for (const auto& st : steps) {
      BgGroup g = group(pts, seq++, st.start);
      g.hdr.measured = st.measured;
      g.hdr.coast = st.coast;
      g.hdr.snr = 0;
      e.group(g, &rec, &upd, &why);
      ck.expect(e.last().counts == st.counts, std::string("SNR estimate: ") + st.what);
    }
    e.cfg_word(4, 14, 0x00FA0000);
    BgGroup g = group(pts, seq++, true);
    g.hdr.measured = 1;
    e.group(g, &rec, &upd, &why);
    ck.expect(e.last().counts, "SG 0: one pulse after the start counts");
  }
  return ck.finish();
}
