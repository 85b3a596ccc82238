// Cross-rate blanking and cancelling through the whole model: two stations whose pulses collide

#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;
double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct Station {
  unsigned slot, station;
  double gri, start;  // true tracking point of group 0 (pulse start + 30)
  double amp;
  uint16_t code_a, code_b;
  unsigned pulses = 8;
};
const unsigned kPulses = 8, kSpacing = 1000, kTrackPt = 30;

void program(BgModel& m, const Station& s, uint32_t xrate_word) {
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 256 * s.slot + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  const uint64_t si = uint64_t(std::floor(s.start));
  const uint32_t gi = uint32_t(std::floor(s.gri));
  uint32_t w[16] = {};
  w[0] = 1 | (s.station << 8) | (s.pulses << 16);
  w[1] = uint32_t(si);
  w[3] = uint32_t(std::lround((s.start - si) * 4294967296.0) & 0xFFFFFFFF);
  w[4] = gi;
  w[5] = uint32_t(std::lround((s.gri - gi) * 4294967296.0) & 0xFFFFFFFF);
  w[6] = kSpacing;
  w[7] = s.code_a | (uint32_t(s.code_b) << 16);
  w[8] = kTrackPt | (64u << 8);
  w[9] = 32767;
  w[11] = 0x7C9E0140;
  w[12] = 0x0044060C;
  w[13] = 0x0BB80114;
  w[15] = xrate_word;
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 64 * s.slot + 4 * k), w[k]);
}

struct Run {
  std::vector<BgRecord> recs;
  std::vector<std::string> warnings;
};

// the window of pulse p of group k of station s covers [t0 - 32 - guard, t0 + 283 + guard] with t0 its
// template's tap 0; a pulse of the other station [f, f + 255] within 8 samples of an edge is left out
int expected(const Station& x, const Station& y, long k, unsigned p, bool* borderline) {
  const double t0 = x.start + k * x.gri + p * double(kSpacing) - kTrackPt;
  const double lo = t0 - 32, hi = t0 + 283;
  int count = 0;
  *borderline = false;
  long ky = long(std::floor((t0 - y.start) / y.gri));
  for (long g = ky - 1; g <= ky + 1; g++) {
    if (g < 0) continue;
    for (unsigned q = 0; q < kPulses; q++) {
      const double f = y.start + g * y.gri + q * double(kSpacing) - kTrackPt, l = f + 255;
      if (std::fabs(f - hi) < 8 || std::fabs(l - lo) < 8) *borderline = true;
      if (f <= hi && l >= lo) count++;
    }
  }
  return count;
}

Run run(const Station& weak, const Station& strong, bool cancel, long samples) {
  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 12);
  m.reg_write(0x30C, 1);
  m.reg_write(0x038, cancel ? 0x10000u : 0u);
  // CANCEL_GAIN = round(2^44 / E) with E the energy of the interfering slot's template
  double energy = 0;
  for (unsigned j = 0; j < 64; j++) {
    double h = std::lround(32767.0 * envelope(4.0 * j));
    energy += h * h;
  }
  const uint32_t gain = uint32_t(std::lround(std::ldexp(1.0, 44) / energy));
  program(m, weak, 48 | (1u << 8) | (gain << 16));
  program(m, strong, 48 | (gain << 16));
  m.reg_write(0x1800, (1u << weak.slot) | (1u << strong.slot));
  std::mt19937_64 rng(3);
  std::normal_distribution<double> noise(0.0, 20.0);
  const Station* st[2] = {&weak, &strong};
  for (long n = 0; n < samples; n++) {
    double v = 0;
    for (const Station* s : st) {
      long k = long(std::floor((double(n) - s->start + 400) / s->gri));
      for (long g = k - 1; g <= k; g++) {
        if (g < 0) continue;
        for (unsigned p = 0; p < s->pulses; p++) {
          const double tp = s->start + g * s->gri + p * double(kSpacing);
          const double tau = double(n) - (tp - kTrackPt);
          if (tau <= 0 || tau > 400) continue;
          const bool neg = (((g & 1) ? s->code_b : s->code_a) >> p) & 1;
          v += (neg ? -1.0 : 1.0) * s->amp * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
        }
      }
    }
    m.adc_sample(int16_t(std::lround(v + noise(rng))), 0);
  }
  Run r;
  for (const auto& rec : m.records()) r.recs.push_back(rec);
  r.warnings = m.warnings();
  for (const auto& e : m.errors()) r.warnings.push_back("error: " + e);
  return r;
}


// Two one-pulse stations on GRI 2,000 whose windows hold each other, without noise. X is committed
// at sample `x_at`, Y at `y_at` (the earlier first, both in one commit when equal).
Run run_pair(const Station& x, const Station& y, uint32_t x_word, uint32_t y_word, bool cancel, long x_at, long y_at,
             long samples) {
  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 12);
  m.reg_write(0x30C, 1);
  m.reg_write(0x038, cancel ? 0x10000u : 0u);
  const Station* st[2] = {&x, &y};
  for (long n = 0; n < samples; n++) {
    if (n == x_at || n == y_at) {
      uint32_t mask = 0;
      if (n == x_at) {
        program(m, x, x_word);
        mask |= 1u << x.slot;
      }
      if (n == y_at) {
        program(m, y, y_word);
        mask |= 1u << y.slot;
      }
      m.reg_write(0x1800, mask);
    }
    double v = 0;
    for (const Station* s : st) {
      long k = long(std::floor((double(n) - s->start + 400) / s->gri));
      for (long g = k - 1; g <= k; g++) {
        if (g < 0) continue;
        const double tp = s->start + g * s->gri;
        const double tau = double(n) - (tp - kTrackPt);
        if (tau <= 0 || tau > 400) continue;
        const bool neg = ((g & 1) ? s->code_b : s->code_a) & 1;
        v += (neg ? -1.0 : 1.0) * s->amp * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
      }
    }
    m.adc_sample(int16_t(std::lround(v)), 0);
  }
  Run r;
  for (const auto& rec : m.records()) r.recs.push_back(rec);
  r.warnings = m.warnings();
  for (const auto& e : m.errors()) r.warnings.push_back("error: " + e);
  return r;
}

// the slot's records from its group `from_seq` on: how many, and how many blanked or cancelled
struct Tally {
  int records = 0, blanked = 0, cancelled = 0, clean = 0;
};
Tally tally(const Run& r, unsigned slot, unsigned from_seq) {
  Tally t;
  unsigned seen = 0;
  for (const BgRecord& rec : r.recs) {
    if (rec.slot() != slot || seen++ < from_seq) continue;
    t.records++;
    const bool c = rec.flags() & BgRecord::kCancelled;
    t.blanked += rec.blanked() == 1 && !c;
    t.cancelled += rec.blanked() == 0 && c;
    t.clean += rec.blanked() == 0 && !c;
  }
  return t;
}

}  // namespace

int main() {
  Checker ck("model_top_xrate");
  const Station weak{0, 1, 20000.0, 5000.0, 800.0, 0x00CA, 0x009F};
  const Station strong{5, 2, 23130.1875, 6390.5, 8000.0, 0x00F9, 0x00AC};
  const long samples = 26 * 20000;

  for (bool cancel : {false, true}) {
    const std::string mode = cancel ? "cancel: " : "blank: ";
    Run r = run(weak, strong, cancel, samples);
    int checked = 0, hits = 0;
    bool ok = true;
    std::string first_bad;
    for (const BgRecord& rec : r.recs) {
      if (rec.slot() != weak.slot || rec.seq() < 4) continue;
      int want = 0;
      bool border = false;
      for (unsigned p = 0; p < kPulses; p++) {
        bool b = false;
        want += expected(weak, strong, rec.seq(), p, &b);
        border = border || b;
      }
      if (border) continue;
      checked++;
      if (want) hits++;
      const int blanked = int(rec.blanked());
      const bool cancelled = rec.flags() & BgRecord::kCancelled;
      const bool good = cancel ? (blanked == 0 && cancelled == (want > 0) && int(rec.accumulated()) == 8)
                               : (blanked == want && !cancelled && int(rec.accumulated()) == 8 - want);
      if (!good && ok) first_bad = "seq " + std::to_string(rec.seq()) + " blanked " + std::to_string(blanked) +
                                   " cancelled " + std::to_string(cancelled) + " want " + std::to_string(want);
      ok = ok && good;
    }
    ck.expect(checked >= 15 && hits >= 3, mode + "enough groups with and without collisions: " + std::to_string(checked) +
                                              " checked, " + std::to_string(hits) + " colliding");
    ck.expect(ok, mode + "blanked counts and cancelled flags follow the collisions " + first_bad);
    // the strong station never sees the weak one as an interferer
    bool strong_clean = true;
    for (const BgRecord& rec : r.recs)
      if (rec.slot() == strong.slot && (rec.blanked() || (rec.flags() & BgRecord::kCancelled))) strong_clean = false;
    ck.expect(strong_clean, mode + "the stronger station is never blanked");
    bool no_error = true;
    for (const auto& w : r.warnings) no_error = no_error && w.rfind("error: ", 0) != 0;
    ck.expect(no_error, mode + "no model error");
  }

  // Held pair with Y's sign against X alternating from group to group (X + in A, - in B, Y - in
  // both), Y 55 samples later and 23 times X's power, committed together at RATIO 48: from group 1
  // on every window of X is blanked and none of Y's
  {
    double energy = 0;
    for (unsigned j = 0; j < 64; j++) {
      double h = std::lround(32767.0 * envelope(4.0 * j));
      energy += h * h;
    }
    const uint32_t gain = uint32_t(std::lround(std::ldexp(1.0, 44) / energy));
    for (double frac : {0.0, 2.5, 5.0, 7.5}) {
      Station x{0, 1, 2000.0, 6000.0 + frac, 2500.0, 0x0, 0x1, 1};
      Station y{1, 2, 2000.0, 6055.0 + frac, 12000.0, 0x1, 0x1, 1};
      Run r = run_pair(x, y, 48, 48, false, 3000, 3000, 26000);
      const Tally tx = tally(r, 0, 1), ty = tally(r, 1, 0);
      char buf[48];
      snprintf(buf, sizeof buf, "codes, X at +%.1f: ", frac);
      const std::string at = buf;
      ck.expect(tx.records >= 8 && tx.blanked == tx.records,
                at + std::to_string(tx.blanked) + " of " + std::to_string(tx.records) + " groups of X blanked");
      ck.expect(ty.records >= 9 && ty.clean == ty.records, at + "no group of Y blanked");
    }
    // Y tracked first with its cancel gain, then X with CANCEL_ALLOWED and RATIO_CANCEL 100, all
    // code bits 0, X 6.75 samples after a multiple of 20 and Y 60 after X: every group of X after
    // its first is cancelled. With Y 40 times X in amplitude X is cancelled in its groups 1 and 2
    // (no cancelled power of the parity yet) and blanked from then on (the held cancel limit on
    // its cancelled power).
    for (int beyond = 0; beyond < 2; beyond++) {
      Station x{0, 1, 2000.0, 12006.75, beyond ? 300.0 : 2500.0, 0x0, 0x0, 1};
      Station y{1, 2, 2000.0, 6066.75, 12000.0, 0x0, 0x0, 1};
      Run r = run_pair(x, y, 48 | (1u << 8) | (100u << 9) | (gain << 16), 48 | (gain << 16), true, 9000, 3000, 34000);
      const Tally ty = tally(r, 1, 0);
      ck.expect(ty.records >= 12 && ty.clean == ty.records, std::string(beyond ? "beyond" : "within") +
                                                                 " the limit: no group of Y blanked or cancelled");
      if (!beyond) {
        const Tally tx = tally(r, 0, 1);
        ck.expect(tx.records >= 8 && tx.cancelled == tx.records,
                  "held cancel limit: " + std::to_string(tx.cancelled) + " of " + std::to_string(tx.records) +
                      " groups of X cancelled");
      } else {
        const Tally t12 = tally(r, 0, 1), tx = tally(r, 0, 3);
        ck.expect(t12.cancelled == 2 && tx.records >= 6 && tx.blanked == tx.records,
                  "beyond the held cancel limit: groups 1 and 2 cancelled, then " + std::to_string(tx.blanked) + " of " +
                      std::to_string(tx.records) + " blanked");
      }
    }
  }
  return ck.finish();
}
