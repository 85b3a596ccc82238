// Notch bank model against hand-worked values and floating-point responses of the notch bank section

#include <algorithm>
#include <cmath>
#include <complex>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

uint32_t word(bool en, bool frz, unsigned w, unsigned d, unsigned f0) {
  return (en ? 1u : 0u) | (frz ? 2u : 0u) | (w << 4) | (d << 8) | (f0 << 16);
}

struct Bank {
  BgNotch n;
  uint32_t ctrl = 1;
  uint32_t cfg[2][8] = {};
  int16_t y[2] = {0, 0};
  void push(int16_t x0, int16_t x1 = 0) {
    int16_t x[2] = {x0, x1};
    n.sample(x, ctrl, cfg, y);
  }
};

// floating-point phase (turns) of one mixed notch at f cycles per sample
double phase_turns(int32_t c, unsigned k, unsigned d, double f) {
  const double cc = c / 32768.0, r = 1.0 - std::ldexp(1.0, -int(k)), g = (d + 1) / 256.0;
  const std::complex<double> z1 = std::polar(1.0, -2 * kPi * f), z2 = z1 * z1;
  const std::complex<double> N = 1.0 - 2 * cc * z1 + z2, D = 1.0 - 2 * r * cc * z1 + r * r * z2;
  return std::arg((D + g * (N - D)) / D) / (2 * kPi);
}

// Log2 of the magnitude of a mixed section at f cycles per sample, in floating point
double section_log2(int32_t c, unsigned k, unsigned d, double f) {
  const double cc = c / 32768.0, r = 1.0 - std::ldexp(1.0, -int(k)), g = (d + 1) / 256.0;
  const std::complex<double> z1 = std::polar(1.0, -2 * kPi * f), z2 = z1 * z1;
  const std::complex<double> N = 1.0 - 2 * cc * z1 + z2, D = 1.0 - 2 * r * cc * z1 + r * r * z2;
  return std::log2(std::abs((D + g * (N - D)) / D));
}

// Stack correction's cubic of (phase, spread, curve) in turns and the log2-magnitude spread, in
// floating point with the constants of the delay report; returns turns
double cubic_turns(double p, double g, double c, double m) {
  struct Pair {
    int a, b;
    double A, B[4];
  };
  static const Pair kPairs[10] = {
      {0, 0, 1365, {-7736, 19414, 16800, 40652}}, {0, 1, -3904, {0, -9542, 8478, -40641}},
      {0, 2, 332, {0, 0, 16049, -38149}},            {0, 3, -2417, {0, 0, 0, -72413}},
      {1, 1, 16, {0, 117, -3157, 19960}},          {1, 2, 2615, {0, 0, -737, -7437}},
      {1, 3, 9575, {0, 0, 0, 20094}},               {2, 2, -33, {0, 0, -16114, 28346}},
      {2, 3, -694, {0, 0, 0, -15696}},              {3, 3, 1088, {0, 0, 0, 45472}},
  };
  const double u[4] = {std::ldexp(p, 15), std::ldexp(g, 20), std::ldexp(c, 24), std::ldexp(m, 18)};
  double f = 0;
  for (const Pair& q : kPairs) {
    double t = q.A;
    for (int k = q.b; k < 4; k++) t += q.B[k] * u[k] / 65536.0;
    f += u[q.a] * u[q.b] * t;
  }
  return std::ldexp(f, -47);
}

}  // namespace

int main() {
  Checker ck("model_notch");

  // cosine table and interpolation (values from an independent evaluation)
  ck.expect(BgNotch::cos_q15(0) == 32767 && BgNotch::cos_q15(16384) == 0 && BgNotch::cos_q15(8192) == 23170 &&
                BgNotch::cos_q15(100) == 32765 && BgNotch::cos_q15(20000) == -11134 &&
                BgNotch::cos_q15(32768) == -32767,
            "cosine of theta 0, 16384, 8192, 100, 20000, 32768");

  // impulse through a frozen full notch at 0.125 fs, width 2, outside its guard band; sample 0 passes
  // every notch unchanged (the first three outputs worked by hand, the rest from the notch unit's Python
  // model)
  {
    Bank b;
    b.cfg[0][0] = word(true, true, 2, 255, 8192);
    b.push(1234);
    ck.expect(b.y[0] == 1234, "sample 0 passes unchanged");
    const int16_t want[10] = {1000, -44, 2, 43, 58, 39, -1, -37, -51, -34};
    bool ok = true;
    for (int i = 0; i < 10; i++) {
      b.push(i == 0 ? 1000 : 0);
      if (b.y[0] != want[i]) ok = false;
    }
    ck.expect(ok, "impulse response 1000, -44, 2, 43, ...");
    ck.expect(b.n.freq(0, 0) == 8192 && !b.n.limit(0, 0) && !b.n.guard(0, 0), "frozen notch keeps its frequency");
  }

  // a 3,000 LSB tone at 0.05 fs into an adapting notch (width 1, depth 200, start 3000, step 8)
  {
    Bank b;
    b.ctrl = 1 | (8u << 4);
    b.cfg[1][5] = word(true, false, 1, 200, 3000);  // loop 1, notch 5: cascade position does not matter alone
    b.push(0, 0);
    const int16_t want_y[12] = {2866, 2183, 1355, 472, -380, -1122, -1694, -2053, -2181, -2085, -1786, -1331};
    const uint16_t want_f[12] = {3000, 2999, 2999, 2999, 2999, 2999, 3000, 3000, 3000, 3000, 3000, 3000};
    bool ok_y = true, ok_f = true, ok_0 = true;
    for (int n = 0; n < 12; n++) {
      int16_t x = int16_t(std::lround(3000 * std::cos(2 * kPi * 0.05 * n + 0.3)));
      b.push(x, x);
      if (b.y[1] != want_y[n]) ok_y = false;
      if (b.n.freq(1, 5) != want_f[n]) ok_f = false;
      if (b.y[0] != x) ok_0 = false;
    }
    ck.expect(ok_y, "adapting notch output sequence");
    ck.expect(ok_f, "adapting notch frequency sequence");
    ck.expect(ok_0, "loop 0 without a running notch passes its input");
  }

  // register snapshot: a write seen at sample n takes effect for sample n + 1; disable resets
  {
    Bank b;
    for (int i = 0; i < 5; i++) b.push(500);
    ck.expect(b.n.freq(0, 2) == 256, "an off notch reads its clamped initial frequency (0 -> 256)");
    b.cfg[0][2] = word(true, true, 0, 255, 40000);  // initial frequency above the range: 32512
    b.push(1000);
    ck.expect(b.y[0] == 1000 && b.n.freq(0, 2) == 32512, "sample of the write: not running yet, f0 clamped");
    b.push(1000);
    ck.expect(b.y[0] == 1000, "first running sample: empty state passes x");
    b.push(0);
    ck.expect(b.y[0] != 0, "second running sample: the notch acts");
    b.ctrl = 0;
    b.push(0);
    ck.expect(b.y[0] != 0, "NOTCH_CTRL cleared: the sample of the write still runs");
    b.push(777);
    ck.expect(b.y[0] == 777, "then every notch is off");
  }

  // depth 127 halves a tone at the notch centre; depth 255 removes it
  for (unsigned d : {127u, 255u}) {
    Bank b;
    b.cfg[0][0] = word(true, true, 2, d, 13107);  // 0.2 fs
    double acc = 0, cnt = 0;
    for (int n = 0; n < 4000; n++) {
      int16_t x = int16_t(std::lround(8000 * std::cos(2 * kPi * 13107.0 / 65536.0 * n)));
      b.push(x);
      if (n >= 3000) {
        acc += double(b.y[0]) * b.y[0];
        cnt++;
      }
    }
    double rms = std::sqrt(acc / cnt) * std::sqrt(2.0);
    double want = d == 127 ? 4000 : 0;
    ck.expect(std::fabs(rms - want) < 0.002 * 8000 + 4 + 30, "depth " + std::to_string(d) + " at the centre: amplitude " +
                                                                   std::to_string(rms));
  }

  // adaptation: 4,000 LSB tone at 0.05 fs, width 1, step 6 (one unit per correction), start 0.08 fs:
  // within 2^-11 after 6,000
  {
    Bank b;
    b.ctrl = 1 | (6u << 4);
    b.cfg[0][0] = word(true, false, 1, 255, 5243);
    for (int n = 0; n < 6000; n++) b.push(int16_t(std::lround(4000 * std::cos(2 * kPi * 0.05 * n))));
    ck.expect(std::abs(int(b.n.freq(0, 0)) - 3277) <= 32, "adapted to 0.05 fs: " + std::to_string(b.n.freq(0, 0)));
  }

  // band rule: one correction each, width 4, whose guard band lies inside the eLoran band, depth 255
  // (values from the section's steps; the notch unit's Python model gives the same). A notch started
  // inside the guard band loads its edge (f0g).
  struct BandCase {
    const char* what;
    unsigned sh, f0, f0_last;
    std::vector<int16_t> x;
    std::vector<uint32_t> want_f;
    std::vector<bool> want_lim;
  };
  const std::vector<BandCase> band = {
      {"below the split, pushed up past 5898", 0, 5850, 5850, {8000, -8000},
       {5850u << 16, 5898u << 16}, {false, true}},
      {"above the split, pushed down past 7209", 0, 7250, 7250, {8000, 8000},
       {7250u << 16, 7209u << 16}, {false, true}},
      {"below the split, pushed down past 256", 0, 300, 300, {8000, 8000},
       {300u << 16, 256u << 16}, {false, true}},
      {"above the split, pushed up past 32512", 0, 32500, 32500, {8000, -8000},
       {32500u << 16, 32512u << 16}, {false, true}},
      {"small step inside the lower side", 15, 5800, 5800, {8000, -8000},
       {5800u << 16, (5800u << 16) + 128}, {false, false}},
      {"started at 6000 inside the band", 0, 6000, 6000, {100}, {5898u << 16}, {true}},
      {"started at 6553 inside the band", 0, 6553, 6553, {100}, {5898u << 16}, {true}},
      {"started at 6554 inside the band", 0, 6554, 6554, {100}, {7209u << 16}, {true}},
      {"started at the edge 5898", 0, 5898, 5898, {100}, {5898u << 16}, {false}},
      {"started at the edge 7209", 0, 7209, 7209, {100}, {7209u << 16}, {false}},
      {"clamped at 5898, then moved back in", 15, 5898, 5898, {8000, -8000, 8000, 8000},
       {5898u << 16, 5898u << 16, (5898u << 16) - 128, (5898u << 16) - 256}, {false, true, false, false}},
      {"clamped at 5898, pushed up again", 15, 5898, 5898, {8000, -8000, -3000},
       {5898u << 16, 5898u << 16, 5898u << 16}, {false, true, true}},
      // the write of sample 3 moves f0 over the split while the notch runs on
      {"side from the newest snapshot", 15, 5800, 7300, {8000, -100, 50},
       {5800u << 16, (5800u << 16) + 128, 7209u << 16}, {false, false, true}},
  };
  for (const BandCase& bc : band) {
    Bank b;
    b.ctrl = 1 | (bc.sh << 4);
    b.cfg[0][0] = word(true, false, 4, 255, bc.f0);
    b.push(0);
    const uint32_t f0g = bc.f0 < 6554 ? std::min(bc.f0, 5923u) : std::max(bc.f0, 7182u);
    ck.expect(b.n.freq_word(0, 0) == f0g << 16 && !b.n.limit(0, 0) && !b.n.guard(0, 0),
              std::string(bc.what) + ": sample 0 loads f0 unclamped by the eLoran band, out of the guard band");
    for (size_t n = 0; n < bc.x.size(); n++) {
      if (n + 1 == bc.x.size()) b.cfg[0][0] = word(true, false, 4, 255, bc.f0_last);
      b.push(bc.x[n]);
      ck.expect(b.n.freq_word(0, 0) == bc.want_f[n] && b.n.limit(0, 0) == bc.want_lim[n] && !b.n.guard(0, 0),
                std::string(bc.what) + ", sample " + std::to_string(n + 1) + ": F " +
                    std::to_string(b.n.freq_word(0, 0)) + " limit " + std::to_string(b.n.limit(0, 0)));
    }
  }

  // guard band: the edges by width, frozen notches asked for the band and its edges, one step of a
  // wide adapting notch against its edge, width and side changes of a running frozen notch, and a
  // disable (values from the section's steps and the guard band table)
  {
    const unsigned low[8] = {3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105};
    const unsigned high[8] = {9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002};
    bool ok_start = true, ok_run = true;
    std::string bad;
    for (unsigned w = 0; w < 8; w++) {
      for (unsigned f0 : {6400u, 6553u, 6554u, 6700u}) {
        Bank b;
        b.cfg[0][0] = word(true, true, w, 255, f0);
        b.push(0);
        const uint32_t edge = (f0 < 6554 ? low[w] : high[w]) << 16;
        if (b.n.freq_word(0, 0) != edge || b.n.guard(0, 0) || b.n.limit(0, 0)) ok_start = false;
        b.push(500);
        b.push(-500);
        if (b.n.freq_word(0, 0) != edge || !b.n.guard(0, 0) || b.n.limit(0, 0)) {
          ok_run = false;
          bad += " w" + std::to_string(w) + " f0 " + std::to_string(f0);
        }
      }
    }
    ck.expect(ok_start, "frozen notches inside the guard band start on the edge of their side, flags clear");
    ck.expect(ok_run, "frozen notches inside the guard band run on the edge with the guard flag:" + bad);

    struct Edge {
      unsigned w, f0;
      bool guard;
    };
    for (const Edge& e : {Edge{6, 6080, true}, Edge{6, 6079, false}, Edge{6, 7026, true}, Edge{6, 7027, false},
                          Edge{0, 3856, true}, Edge{0, 9209, false}, Edge{7, 5000, false}, Edge{2, 30000, false}}) {
      Bank b;
      b.cfg[0][0] = word(true, true, e.w, 255, e.f0);
      b.push(0);
      b.push(300);
      ck.expect(b.n.freq(0, 0) == e.f0 && b.n.guard(0, 0) == e.guard && !b.n.limit(0, 0),
                "frozen at " + std::to_string(e.f0) + ", width " + std::to_string(e.w) + ": guard flag " +
                    std::to_string(e.guard));
    }

    // width 0, below the split, started under LOW[0] and pushed over it by one correction of 64
    Bank a;
    a.cfg[0][0] = word(true, false, 0, 255, 3850);
    a.push(0);
    a.push(8000);
    ck.expect(a.n.freq_word(0, 0) == 3850u << 16 && !a.n.guard(0, 0), "width 0 at 3850: no correction yet");
    a.push(-8000);
    ck.expect(a.n.freq_word(0, 0) == 3856u << 16 && a.n.guard(0, 0) && !a.n.limit(0, 0),
              "width 0 pushed from 3850 past 3856: held on the guard edge, guard flag set, limit clear");

    // a frozen notch on the edge of width 0, narrowed to 6, widened back, then a width 6 edge widened
    Bank f;
    f.cfg[0][0] = word(true, true, 0, 255, 6400);
    f.push(0);
    f.push(100);
    ck.expect(f.n.freq(0, 0) == 3856 && f.n.guard(0, 0), "frozen at 6400, width 0: on 3856 with the guard flag");
    f.cfg[0][0] = word(true, true, 6, 255, 6400);
    f.push(100);
    ck.expect(f.n.freq(0, 0) == 3856 && !f.n.guard(0, 0), "narrowed to width 6: stays on 3856, guard flag clear");
    f.cfg[0][0] = word(true, true, 0, 255, 6400);
    f.push(100);
    ck.expect(f.n.freq(0, 0) == 3856 && f.n.guard(0, 0), "widened back to width 0: guard flag set again");
    Bank g;
    g.cfg[0][0] = word(true, true, 6, 255, 6400);
    g.push(0);
    g.push(100);
    g.cfg[0][0] = word(true, true, 0, 255, 6400);
    g.push(100);
    ck.expect(g.n.freq(0, 0) == 3856 && g.n.guard(0, 0), "width 6 on 6080 widened to 0: moved out to 3856");

    // the side follows f0 of the newest snapshot: a frozen notch running at 5000 written to 7000
    Bank sd;
    sd.cfg[0][0] = word(true, true, 4, 255, 5000);
    sd.push(0);
    sd.push(100);
    sd.cfg[0][0] = word(true, true, 4, 255, 7000);
    sd.push(100);
    ck.expect(sd.n.freq(0, 0) == 7182 && sd.n.guard(0, 0), "running at 5000, written to 7000: moved to 7182");

    // disabled on the edge: f0g and both flags clear
    f.cfg[0][0] = word(false, true, 0, 255, 6400);
    f.push(100);
    ck.expect(f.n.freq(0, 0) == 3856 && !f.n.guard(0, 0) && !f.n.limit(0, 0), "disabled: reads f0g, flags clear");
  }

  // band rule over time: a 3,000 LSB tone at 0.1 fs against notches of width 4 on both sides, a frozen
  // one of width 1 inside the eLoran band and the guard band, and an adapting one of width 1 below it
  {
    Bank b;
    b.ctrl = 1 | (8u << 4);
    b.cfg[0][0] = word(true, false, 4, 255, 5540);  // 84.5 kHz, pulled up onto 5898
    b.cfg[0][1] = word(true, false, 4, 255, 7570);  // 115.5 kHz, pulled down onto 7209
    b.cfg[0][2] = word(true, false, 4, 255, 6200);  // inside, lower side
    b.cfg[0][3] = word(true, false, 4, 255, 6900);  // inside, upper side
    b.cfg[1][0] = word(true, true, 1, 255, 6000);   // frozen inside the band, runs on 4763
    b.cfg[1][1] = word(true, false, 1, 255, 4000);  // pulled up onto the guard edge 4763
    bool inside = false, lim_edge = true, frozen = true, guard_edge = true, guard_limit = false;
    unsigned guard_count = 0;
    unsigned lim_count[4] = {0, 0, 0, 0};
    for (int n = 0; n < 8000; n++) {
      const int16_t x = int16_t(std::lround(3000 * std::cos(2 * kPi * 0.1 * n)));
      b.push(x, x);
      if (n == 0) continue;
      for (int i = 0; i < 4; i++) {
        const uint32_t f = b.n.freq_word(0, i);
        const bool lower = i == 0 || i == 2;
        if (lower ? f > (5898u << 16) || f < (256u << 16) : f < (7209u << 16) || f > (32512u << 16)) inside = true;
        if (b.n.limit(0, i)) {
          lim_count[i]++;
          if (f != (lower ? 5898u << 16 : 7209u << 16)) lim_edge = false;
        }
      }
      if (b.n.freq_word(1, 0) != (4763u << 16) || b.n.limit(1, 0) || !b.n.guard(1, 0)) frozen = false;
      for (int i = 0; i < 4; i++) guard_limit = guard_limit || b.n.guard(0, i);
      const uint32_t f = b.n.freq_word(1, 1);
      if (f > (4763u << 16) || b.n.guard(1, 1) != (f == (4763u << 16)) || b.n.limit(1, 1)) guard_edge = false;
      guard_count += b.n.guard(1, 1);
    }
    ck.expect(guard_edge, "width 1 adapting notch never above 4763, guard flag exactly on the edge, limit clear");
    ck.expect(guard_count > 0 && guard_count < 7999,
              "its guard flag comes and goes: " + std::to_string(guard_count) + " of 7,999 samples");
    ck.expect(!guard_limit, "width 4 notches never show the guard flag");
    ck.expect(!inside, "adapting notches stay on their side of the band for 8,000 samples");
    ck.expect(lim_edge, "the limit flag is set only with the frequency on the band edge");
    for (int i = 0; i < 4; i++)
      ck.expect(lim_count[i] > 0, "adapting notch " + std::to_string(i) + " reaches its edge");
    ck.expect(b.n.freq(0, 0) == 5898 && b.n.freq(0, 1) == 7209 && b.n.freq(0, 2) == 5898 && b.n.freq(0, 3) == 7209,
              "notches rest on the edges at the end: " + std::to_string(b.n.freq(0, 0)) + " " +
                  std::to_string(b.n.freq(0, 1)) + " " + std::to_string(b.n.freq(0, 2)) + " " +
                  std::to_string(b.n.freq(0, 3)));
    ck.expect(frozen, "a frozen notch inside the guard band runs on its edge with the guard flag, limit clear");
  }

  // limit flag at the low end and saturation count
  {
    Bank b;
    b.ctrl = 1 | (10u << 4);
    b.cfg[0][0] = word(true, false, 1, 255, 600);
    bool lim = false;
    for (int n = 0; n < 6000; n++) {
      b.push(int16_t(std::lround(4000 * std::cos(2 * kPi * 0.0015 * n))));
      lim = lim || b.n.limit(0, 0);
    }
    Bank sat;
    sat.cfg[0][0] = word(true, true, 7, 255, 300);
    for (int n = 0; n < 3000; n++) sat.push(32767);
    ck.expect(lim && b.n.freq(0, 0) == 256, "a tone below the range drives the frequency to the lower limit: " +
                                                std::to_string(b.n.freq(0, 0)));
    ck.expect(sat.n.clip(0) > 0 && sat.n.clip(1) == 0, "saturation counted on loop 0 only: " + std::to_string(sat.n.clip(0)));
  }

  // delay report: every 256th sample, zero without running notches, against floating point
  {
    Bank b;
    b.push(0);
    for (int n = 1; n < 256; n++) {
      b.push(0);
      if (n < 255) ck.expect(!b.n.reported(), n == 1 ? "no report before sample 255" : "");
    }
    ck.expect(b.n.reported() && b.n.report() == BgNotchDly(), "report at sample 255, zero with no notch");
    struct Set {
      unsigned f0, w, d;
    };
    std::vector<std::vector<Set>> sets = {
        {{3277, 0, 255}},
        {{9830, 3, 127}, {13107, 7, 255}},
        {{2000, 1, 191}, {4000, 2, 255}, {10000, 0, 0}, {16000, 5, 255}, {20000, 4, 100}},
        {{30000, 6, 255}},
        // stacks on guard band edges, where the stack correction is large
        std::vector<Set>(8, Set{5740, 3, 255}),
        std::vector<Set>(8, Set{7366, 3, 255}),
        {{3856, 0, 255}, {4763, 1, 255}, {5376, 2, 255}, {5740, 3, 255}, {5923, 4, 255}, {6034, 5, 255},
         {6080, 6, 255}, {6105, 7, 255}},
        {{5376, 2, 255}, {5376, 2, 191}, {7729, 2, 255}, {7729, 2, 127}, {5923, 4, 255}, {7182, 4, 63}},
    };
    bool ok_p = true, ok_g = true;
    std::string worst;
    for (size_t si = 0; si < sets.size(); si++) {
      Bank c;
      for (size_t i = 0; i < sets[si].size(); i++) {
        c.cfg[0][i] = word(true, true, sets[si][i].w, sets[si][i].d, sets[si][i].f0);
        c.cfg[1][7 - i] = word(true, true, sets[si][i].w, sets[si][i].d, sets[si][i].f0);
      }
      for (int n = 0; n < 256; n++) c.push(int16_t(n * 37 % 2000 - 1000));
      ck.expect(c.n.reported(), "report after sample 255");
      double P = 0, Gs = 0, Cs = 0, Pg = 0, Gg = 0, Cg = 0, Ms = 0, single = 0;
      for (const Set& s : sets[si]) {
        int32_t cq = BgNotch::cos_q15(s.f0);
        const double p0 = phase_turns(cq, s.w + 3, s.d, 0.1), p1 = phase_turns(cq, s.w + 3, s.d, 0.1 + 1.0 / 2048),
                     p2 = phase_turns(cq, s.w + 3, s.d, 0.1 - 1.0 / 2048);
        P += p0;
        Gs += p1 - p2;
        Cs += p1 + p2 - 2 * p0;
        const double m = section_log2(cq, s.w + 3, s.d, 0.1 + 1.0 / 2048) - section_log2(cq, s.w + 3, s.d, 0.1 - 1.0 / 2048);
        // only notches within D[w] of their guard band edge take part in the stack correction
        static const int32_t kCl[8] = {32490, 30926, 29730, 28794, 28200, 27773, 27527, 27399};
        static const int32_t kCh[8] = {14202, 19873, 22294, 23774, 24589, 25122, 25412, 25558};
        if (cq < kCh[s.w] || cq > kCl[s.w]) continue;
        Pg += p0;
        Gg += p1 - p2;
        Cg += p1 + p2 - 2 * p0;
        Ms += m;
        single += cubic_turns(p0, p1 - p2, p1 + p2 - 2 * p0, m);
      }
      // the phase delay carries 133/8 of the phase curvature across +-2^-11 cycles per sample and the
      // stack correction, the cubic of the sums less the cubics of the notches
      const double x = cubic_turns(Pg, Gg, Cg, Ms) - single;
      const double pd = -10.0 * (P + 133.0 / 8.0 * Cs + x) * 65536.0, gd = -Gs / (2.0 / 2048.0) * 65536.0;
      printf("set %zu: %zu notches, stack correction %.2f ns of carrier TOA, report %d, float %.1f\n", si,
             sets[si].size(), -10.0 * x * 1000.0, c.n.report().phase[0], pd);
      if (sets[si].size() == 1) ck.expect(x == 0, "no stack correction for one notch");
      if (si == 1 || si == 2) ck.expect(x == 0, "no stack correction with at most one notch near its guard band edge");
      // eight full notches of width 3 on LOW[3]: 92.55 ns off without the correction, and within 5 ns
      // plus 1 ns per notch with it
      if (si == 4)
        ck.expect(std::fabs(std::fabs(x) * 10.0 * 1000.0 - 92.55) <= 13.0,
                  "the stack correction of eight width-3 notches on LOW[3] within 13 ns of 92.55 ns: " +
                      std::to_string(-10.0 * x * 1000.0) + " ns");
      for (int l = 0; l < 2; l++) {
        const BgNotchDly& r = c.n.report();
        if (std::fabs(r.phase[l] - pd) > 2e-4 * 65536 + 1) {
          ok_p = false;
          worst = "set " + std::to_string(si) + " phase " + std::to_string(r.phase[l]) + " float " + std::to_string(pd);
        }
        if (std::fabs(r.group[l] - gd) > 0.005 * 65536) {
          ok_g = false;
          worst += " set " + std::to_string(si) + " group " + std::to_string(r.group[l]) + " float " + std::to_string(gd);
        }
      }
    }
    ck.expect(ok_p, "phase delay within 2e-4 samples of floating point " + worst);
    ck.expect(ok_g, "group delay within 0.005 samples of floating point " + worst);
  }
  return ck.finish();
}
