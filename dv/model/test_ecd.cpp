// ECD model: tables, records and the cycle choice on synthesized pulse trains against ground truth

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

struct Result {
  std::vector<BgRecord> recs;
  std::vector<BgUpd> upds;
  double final_err = 1e9;
};

static Result run(const Setup& c, Checker& ck) {
  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 10);
  m.reg_write(0x30C, 1);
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
  w[14] = uint16_t(c.ecd_exp);
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 4 * k), w[k]);
  m.reg_write(0x1800, 1);
  ck.expect(m.slot_enabled(0), "slot enabled");

  Result res;
  m.on_update([&](const BgUpd& u) { res.upds.push_back(u); });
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
  uint64_t gi;
  uint32_t gf;
  uint16_t seq;
  m.slot_time(0, &gi, &gf, &seq);
  res.final_err = double(gi) + gf / 4294967296.0 - (c.g_true0 + gri * double(seq));
  for (const auto& r : m.records()) res.recs.push_back(r);
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  return res;
}

int main() {
  Checker ck("model_ecd");

  // quarter-wave table as printed in the ECD section
  const int32_t kT[65] = {0, 804, 1608, 2410, 3212, 4011, 4808, 5602, 6393, 7179, 7962, 8739, 9512, 10278, 11039,
                          11793, 12539, 13279, 14010, 14732, 15446, 16151, 16846, 17530, 18204, 18868, 19519,
                          20159, 20787, 21403, 22005, 22594, 23170, 23731, 24279, 24811, 25329, 25832, 26319,
                          26790, 27245, 27683, 28105, 28510, 28898, 29268, 29621, 29956, 30273, 30571, 30852,
                          31113, 31356, 31580, 31785, 31971, 32137, 32285, 32412, 32521, 32609, 32678, 32728,
                          32757, 32767};
  bool tab = true;
  for (unsigned k = 0; k <= 64; k++) tab = tab && BgEcd::quarter_sine(k) == kT[k];
  ck.expect(tab, "quarter-wave table");
  bool cs_ok = true;
  for (unsigned q = 0; q < 256; q++) {
    int32_t cs, sn;
    BgEcd::cos_sin(q << 24, &cs, &sn);
    cs_ok = cs_ok && cs == std::floor(32767.0 * std::cos(2 * kPi * q / 256.0) + 0.5) &&
            sn == std::floor(32767.0 * std::sin(2 * kPi * q / 256.0) + 0.5);
  }
  ck.expect(cs_ok, "cos and sin of q/256 turn");
  {
    int32_t cs, sn;
    BgEcd::cos_sin(0xFF800000u, &cs, &sn);
    ck.expect(cs == 32767 && sn == 0, "phase rounds up to a whole turn");
  }

  // ECD of 0.5 us on a clean-ish signal: records, filtered ECD, no slip
  {
    Setup c;
    Result r = run(c, ck);
    ck.expect(r.recs.size() >= size_t(c.groups - 2), "one record per group: " + std::to_string(r.recs.size()));
    int slips = 0;
    for (const auto& rec : r.recs) slips += (rec.flags() & BgRecord::kSlip) ? 1 : 0;
    ck.expect(slips == 0, "no slip with the right cycle");
    if (!r.recs.empty()) {
      const BgRecord& l = r.recs.back();
      ck.expect(std::abs(l.ecd() - 2000) < 120, "filtered ECD near 2000 (0.5 us): " + std::to_string(l.ecd()));
      ck.expect(l.cycle() == 0 && !(l.flags() & BgRecord::kCoast) && l.accumulated() == 8,
                "cycle 0, measured, 8 pulses");
      ck.expect(l.flags() & BgRecord::kLock, "locked at high SNR");
      ck.expect(l.type() == 1 && l.slot() == 0, "type and slot");
      ck.expect(std::abs(l.ctoa()) < 256 * 1000 && std::abs(l.etoa() - l.ctoa()) < 256 * 700,
                "TOAs within a sample of the group time");
      const BgRecord& f = r.recs.front();
      ck.expect((f.flags() & BgRecord::kStart) && f.seq() == 0 && !f.parity_b(), "first record has the start flag");
      bool seq_ok = true;
      for (size_t i = 1; i < r.recs.size(); i++)
        seq_ok = seq_ok && r.recs[i].seq() == uint16_t(r.recs[i - 1].seq() + 1) &&
                 r.recs[i].parity_b() != r.recs[i - 1].parity_b() && !(r.recs[i].flags() & BgRecord::kStart);
      ck.expect(seq_ok, "sequence steps by one and parity alternates");
    }
    ck.expect(std::fabs(r.final_err) < 0.02, "slot time on the truth: " + std::to_string(r.final_err));
    // carrier and envelope TOA of the last groups against the synthesized arrival (1 us per sample)
    const double gri = c.gri + c.gri_frac / 4294967296.0;
    double worst_c = 0, worst_e = 0;
    for (size_t i = r.recs.size() > 20 ? r.recs.size() - 20 : 0; i < r.recs.size(); i++) {
      const BgRecord& rec = r.recs[i];
      double truth = (c.g_true0 + gri * rec.seq()) * 1000.0;
      double t = double(rec.time_sec()) * 1e9 + rec.time_ns();
      worst_c = std::max(worst_c, std::fabs(t + rec.ctoa() / 256.0 - truth));
      worst_e = std::max(worst_e, std::fabs(t + rec.etoa() / 256.0 - truth - c.ecd * 1000.0));
    }
    ck.expect(worst_c < 20.0, "carrier TOA within 20 ns of the truth, worst " + std::to_string(worst_c));
    ck.expect(worst_e < 100.0, "envelope TOA within 100 ns of truth plus ECD, worst " + std::to_string(worst_e));
  }

  // started one carrier cycle late: exactly one slip back, cycle -1, then the right ECD
  {
    Setup c;
    c.start_offset = 10.2;
    c.groups = 160;
    Result r = run(c, ck);
    int slips = 0, slip_at = -1;
    for (size_t i = 0; i < r.recs.size(); i++)
      if (r.recs[i].flags() & BgRecord::kSlip) {
        slips++;
        slip_at = int(i);
      }
    ck.expect(slips == 1, "exactly one slip, got " + std::to_string(slips));
    int shift = 0;
    for (const auto& u : r.upds) shift += u.cycle_shift;
    ck.expect(shift == -1, "one cycle moved earlier in the updates, got " + std::to_string(shift));
    bool cyc_ok = true;
    for (size_t i = 0; i < r.recs.size(); i++) {
      int want = (slip_at >= 0 && int(i) >= slip_at) ? -1 : 0;
      cyc_ok = cyc_ok && r.recs[i].cycle() == want;
    }
    ck.expect(cyc_ok, "cycle field changes only with the slip");
    if (!r.recs.empty())
      ck.expect(std::abs(r.recs.back().ecd() - 2000) < 150, "ECD after the slip: " + std::to_string(r.recs.back().ecd()));
    ck.expect(std::fabs(r.final_err) < 0.05, "slot time back on the true cycle: " + std::to_string(r.final_err));
  }

  // no signal: coast groups, no measurement, nothing moves
  {
    Setup c;
    c.amp = 0;
    c.noise = 0;
    c.groups = 10;
    Result r = run(c, ck);
    bool coast = !r.recs.empty();
    for (const auto& rec : r.recs)
      coast = coast && (rec.flags() & BgRecord::kCoast) && rec.ecd() == 0 && rec.cycle() == 0 && rec.snr() == 0;
    ck.expect(coast, "zero input gives coast records");
    bool zero_upd = true;
    for (const auto& u : r.upds) zero_upd = zero_upd && u.phase_step == 0 && u.rate == 0 && u.cycle_shift == 0;
    ck.expect(zero_upd, "coast updates move nothing");
  }
  return ck.finish();
}
