// Data-pulse model against the data-pulse section's example and hand-worked values

#include <cmath>
#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

// in-phase correlation shape of the standard pulse, t samples from the tracking point
double shape(double t) {
  double r = (t + 30.0) / 65.0;
  return r <= 0 ? 0.0 : r * r * std::exp(2.0 * (1.0 - r));
}

// clean pulse `tau` samples late, points referred to ref_phase (turns) with sub = 0
BgPpmPulse pulse(double amp, double tau, uint32_t ref_phase, double extra_turns = 0) {
  BgPpmPulse p;
  p.slot = 9;
  p.seq = 0x1234;
  p.parity = true;
  p.pulse = 5;
  p.sub = 0;
  p.ref_phase = ref_phase;
  p.ts.sec = 0x11223344;
  p.ts.ns = 987654321;
  double ph = 2.0 * kPi * (double(ref_phase) / 4294967296.0 - tau / 10.0 + extra_turns);
  for (int d = 0; d < 16; d++) {
    double v = amp * shape(4.0 * (d - 8) - tau);
    p.c[d].re = std::llround(v * std::cos(ph));
    p.c[d].im = std::llround(v * std::sin(ph));
  }
  return p;
}

}  // namespace

int main() {
  Checker ck("model_ppm");

  // tables against the definition
  {
    bool ok = true;
    for (unsigned n = 0; n < 1024; n++) {
      double c = 32767.0 * std::cos(2 * kPi * n / 1024.0), s = 32767.0 * std::sin(2 * kPi * n / 1024.0);
      if (BgPpm::cos_table(n) != std::lround(c) || BgPpm::sin_table(n) != std::lround(s)) ok = false;
    }
    ck.expect(ok && BgPpm::cos_table(922) == 26556 && BgPpm::sin_table(922) == -19195, "COS and SIN tables");
  }

  // the section's example: offsets 0, +1 and -1 sample, a clean pulse sent one sample late
  BgPpmSettings s3;
  s3.en = true;
  s3.noff = 2;
  s3.offset[0] = 0;
  s3.offset[1] = 256;
  s3.offset[2] = -256;
  for (uint32_t ref : {0u, 0x40000000u, 0xC0001234u, 0x7FFF8000u}) {
    BgPpmPulse p = pulse(2.0e6, 1.0, ref);
    BgPpmResult r = BgPpm::measure(p, s3);
    const std::string tag = " (ref " + std::to_string(ref) + ")";
    ck.expect(std::abs(r.e - 6554) <= 8, "e near 6,554: " + std::to_string(r.e) + tag);
    ck.expect(r.b == 1, "best offset 1" + tag);
    ck.expect(r.M[0] <= 0.81 * r.M[1] + 1 && r.M[2] <= 0.31 * r.M[1] + 1, "M_0 and M_2 below M_1" + tag);
    ck.expect(std::abs(r.dt) <= 100, "dt near 0: " + std::to_string(r.dt) + tag);
    ck.expect(r.m[3] == 0 && r.m[7] == 0, "metrics above NOFF are 0" + tag);
  }

  // hand-worked: P constant (1,000,000, 0), sub 0, ref 0, same offsets
  {
    BgPpmPulse p;
    for (int d = 0; d < 16; d++) p.c[d] = {1000000, 0};
    BgPpmResult r = BgPpm::measure(p, s3);
    // n = 0, 922, 102; M = rnd(X * COS[n], 15)
    ck.expect(r.M[0] == 999969 && r.M[1] == 810425 && r.M[2] == 810425, "metrics of a constant pulse");
    ck.expect(r.b == 0 && r.E == 9, "b 0, E 9");
    ck.expect(r.m[0] == 1953 && r.m[1] == 1583 && r.m[2] == 1583, "scaled metrics 1953, 1583, 1583");
    BgCordic cordic(32, 16, 14);
    int32_t theta = int32_t(cordic.vector(1000000, 0).angle);
    int32_t e = int16_t(uint16_t(0 - theta));
    ck.expect(r.e == e, "e is ref16 - theta");
    ck.expect(r.dt == int32_t(std::floor((10.0 * e + 8) / 16.0)), "dt = rnd(10 e, 4)");
  }

  // rounding of the offset phases: o = -256 gives oq = -6554, o = 256 gives 6554
  {
    BgPpmPulse p;
    for (int d = 0; d < 16; d++) p.c[d] = {0, 0};
    p.c[8] = {0, 1 << 20};  // carrier a quarter turn ahead of the reference
    BgPpmSettings s;
    s.noff = 1;
    s.offset[0] = 256;
    s.offset[1] = -256;
    BgPpmResult r = BgPpm::measure(p, s);
    // e = -16384 + (CORDIC error); r = e - oq_b
    int32_t rr = int16_t(uint16_t(r.e - (r.b == 0 ? 6554 : -6554)));
    ck.expect(r.dt == int32_t(std::floor((10.0 * rr + 8) / 16.0)), "dt from r = e - oq_b");
    ck.expect(std::abs(r.e + 16384) <= 4, "quarter-turn lead reads e near -16384");
  }

  // zero pulse: theta 0, all metrics 0, E 0, b 0
  {
    BgPpmPulse p;
    BgPpmSettings s;
    s.noff = 7;
    for (int i = 0; i < 8; i++) s.offset[i] = int16_t(100 * i);
    BgPpmResult r = BgPpm::measure(p, s);
    bool zero = r.e == 0 && r.b == 0 && r.E == 0 && r.dt == 0;
    for (int i = 0; i < 8; i++) zero = zero && r.M[i] == 0 && r.m[i] == 0;
    ck.expect(zero, "zero pulse reads all zero");
  }

  // a small pulse keeps E at 0 and its metrics unscaled; negative metrics and a clamped position
  {
    BgPpmPulse p = pulse(300.0, 0.0, 0);
    BgPpmSettings s;
    s.noff = 3;
    s.offset[0] = 0;
    s.offset[1] = 1280;       // +5 samples: half a carrier cycle away, negative metric
    s.offset[2] = 28 * 256;   // clamped to the window edge
    s.offset[3] = -33 * 256;  // clamped to point 0
    BgPpmResult r = BgPpm::measure(p, s);
    ck.expect(r.E == 0 && r.m[0] == r.M[0], "small pulse: E 0, metric unscaled");
    ck.expect(r.M[1] < 0 && r.b == 0, "half a cycle off gives a negative metric");
    // clamped offsets read the edge points turned by their own phase
    BgPpmSettings e2 = s;
    e2.offset[2] = 30 * 256;
    e2.offset[3] = -40 * 256;
    BgPpmResult r2 = BgPpm::measure(p, e2);
    // same position, different phase: the metric may differ; the position alone is clamped, so with
    // an offset whose phase is the same modulo a turn (30 and 28 samples differ by 0.2 turns) it must
    // differ, and 28 + 10 = 38 samples gives the same phase and the same clamped position
    BgPpmSettings e3 = s;
    e3.offset[2] = 38 * 256;
    BgPpmResult r3 = BgPpm::measure(p, e3);
    ck.expect(r3.M[2] == r.M[2], "positions beyond the window edge are clamped");
    ck.expect(r2.M[2] != r.M[2] || r.M[2] == 0, "clamped positions still take their own phase");
  }

  // record layout
  {
    BgPpmPulse p = pulse(2.0e6, 1.0, 0x40000000);
    BgPpmResult r = BgPpm::measure(p, s3);
    BgRecord rec = BgPpm::record(p, s3, 70);
    uint64_t b0 = rec.beat[0];
    ck.expect((b0 & 0xFF) == 2 && ((b0 >> 8) & 31) == 9 && ((b0 >> 13) & 1) == 1 && ((b0 >> 16) & 0xFFFF) == 0x1234,
              "beat 0 ids");
    ck.expect(((b0 >> 41) & 1) == 1 && ((b0 >> 42) & 63) == 63, "drop flag and saturated count");
    ck.expect(((b0 >> 48) & 7) == r.b && ((b0 >> 51) & 7) == 2 && ((b0 >> 54) & 31) == r.E && (b0 >> 60) == 5,
              "beat 0 b, NOFF, E, pulse");
    ck.expect(((b0 >> 14) & 3) == 0 && ((b0 >> 32) & 0x1FF) == 0 && ((b0 >> 59) & 1) == 0, "beat 0 zero bits");
    ck.expect(rec.beat[1] == ((uint64_t(0x11223344) << 32) | 987654321u), "beat 1 group time");
    bool m_ok = true;
    for (int i = 0; i < 8; i++) {
      unsigned bit = 144 + 12 * i;
      uint64_t v = (rec.beat[bit / 64] >> (bit % 64)) & 0xFFF;
      if (int32_t(v << 20) >> 20 != r.m[i]) m_ok = false;
    }
    ck.expect(m_ok && int16_t(rec.beat[2] & 0xFFFF) == r.e && int16_t(rec.beat[3] >> 48) == r.dt,
              "metrics, e and dt in beats 2 and 3");
    BgRecord r0 = BgPpm::record(p, s3, 0);
    ck.expect(((r0.beat[0] >> 41) & 0x7F) == 0, "no drops: bits 47:41 zero");
  }
  return ck.finish();
}
