// DC removal correction: the delay table against its definition, and a carrier TOA that no longer moves with DC_SHIFT

#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

// phase of (1 - z^-1) / (1 - (1 - 2^-k) z^-1) at f cycles per sample, in turns
double dc_phase(unsigned k, double f) {
  const std::complex<double> z1 = std::polar(1.0, -2 * kPi * f);
  const std::complex<double> h = (1.0 - z1) / (1.0 - (1.0 - std::ldexp(1.0, -int(k))) * z1);
  return std::arg(h) / (2 * kPi);
}

double envelope(double t) {
  if (t <= 0) return 0;
  const double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

// One station on loop 0 without noise; returns the mean carrier TOA of the last 20 records in ns
double station(BgConfig cfg, unsigned dc_shift, double toa_part, Checker& ck, const std::string& tag) {
  BgModel m(cfg);
  m.reg_write(0x01C, dc_shift);
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 10);
  m.reg_write(0x30C, 1);
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  const unsigned npulses = 8, spacing = 1000, track_pt = 30;
  const uint16_t code_a = 0x00AC, code_b = 0x0006;
  const double gri = 10000.25, g0 = 5000 + toa_part;
  const double st = g0 + 0.7;
  const uint64_t si = uint64_t(std::floor(st));
  uint32_t w[16] = {};
  w[0] = 1 | (npulses << 16);
  w[1] = uint32_t(si);
  w[3] = uint32_t(std::lround((st - double(si)) * 4294967296.0) & 0xFFFFFFFF);
  w[4] = 10000;
  w[5] = 0x40000000;
  w[6] = spacing;
  w[7] = code_a | (uint32_t(code_b) << 16);
  w[8] = track_pt | (64u << 8);
  w[9] = 32767;
  w[11] = 0x7C9E0140;
  w[12] = 0x0044060C;
  w[13] = 4 | (16u << 5) | (10u << 10) | (4000u << 16);
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 4 * k), w[k]);
  m.reg_write(0x1800, 1);
  const int groups = 70;
  const uint64_t nsamples = uint64_t(g0 + gri * groups);
  for (uint64_t n = 0; n < nsamples; n++) {
    double v = 0;
    const long k = long(std::floor((double(n) - g0 + 400) / gri));
    if (k >= 0) {
      const double gk = g0 + gri * double(k);
      for (unsigned p = 0; p < npulses; p++) {
        const double tp = gk + double(p) * spacing;
        const double tau = double(n) - (tp - track_pt);
        if (tau <= 0 || tau > 400) continue;
        const bool neg = (((k & 1) ? code_b : code_a) >> p) & 1;
        v += (neg ? -1.0 : 1.0) * 8000.0 * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
      }
    }
    m.adc_sample(int16_t(std::lround(v)), 0);
  }
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e + tag);
  std::vector<BgRecord> recs(m.records().begin(), m.records().end());
  ck.expect(recs.size() > 50, "records of the station" + tag);
  if (recs.size() < 20) return 0;
  bool flags_clear = true;
  for (const auto& r : recs) flags_clear = flags_clear && !(r.flags() & BgRecord::kNotchActive);
  ck.expect(flags_clear, "no notch-active flag from the DC removal's correction" + tag);
  double mean = 0;
  for (size_t i = recs.size() - 20; i < recs.size(); i++) mean += recs[i].ctoa() / 256.0 / 20;
  return mean;
}

}  // namespace

int main() {
  Checker ck("model_dc_rotation");

  // table against the definition, the notch bank's rule for the carrier phase at the tracking point
  for (unsigned k = 0; k < 16; k++) {
    const double P = dc_phase(k, 0.1);
    const double C = dc_phase(k, 0.1 + std::ldexp(1.0, -11)) + dc_phase(k, 0.1 - std::ldexp(1.0, -11)) - 2 * P;
    const double S = P + 133.0 / 8.0 * C;
    const int32_t want = int32_t(std::floor(-10 * S * 65536 + 0.5));
    ck.expect(BgTrack::dc_delay(k) == want, "Ddc[" + std::to_string(k) + "] = " +
                                                std::to_string(BgTrack::dc_delay(k)) + ", definition " +
                                                std::to_string(want));
  }
  ck.expect(BgTrack::dc_delay(10) == -157, "Ddc[10] is the section's -157");

  // the phasor follows the sum of the notch delay and the DC removal's delay
  {
    const BgTrack::Rot a = BgTrack::notch_rotation(int64_t(1234) + BgTrack::dc_delay(10));
    const BgTrack::Rot b = BgTrack::notch_rotation(1234);
    ck.expect(a.re != b.re || a.im != b.im, "the DC removal's delay turns the phasor");
    const BgTrack::Rot z = BgTrack::notch_rotation(BgTrack::dc_delay(0));
    const double ang = std::atan2(double(z.im), double(z.re)) / (2 * kPi);
    ck.expect(std::fabs(ang - (-0.2)) < 1e-3, "k = 0 rotates by -0.2 turns (a first difference leads by 0.2)");
  }

  // The carrier TOA no longer depends on DC_SHIFT: without the correction, 7 and 15 would move it by
  // about -16.8 and +2.3 ns against 10. Both builds, two fractional positions.
  for (int build = 0; build < 2; build++) {
    const BgConfig cfg = build ? BgConfig::reduced() : BgConfig::full();
    for (double part : {0.3, 4.65}) {
      const std::string tag = std::string(build ? " (reduced" : " (default") + " build, TOA part " +
                              std::to_string(part) + ")";
      const double t10 = station(cfg, 10, part, ck, tag + ", DC_SHIFT 10");
      for (unsigned k : {7u, 15u}) {
        const double tk = station(cfg, k, part, ck, tag + ", DC_SHIFT " + std::to_string(k));
        const double old_shift = (BgTrack::dc_delay(10) - BgTrack::dc_delay(k)) / 65.536;
        printf("DC_SHIFT %u against 10%s: carrier TOA %+.3f ns (without the correction about %+.2f ns)\n", k,
               tag.c_str(), tk - t10, -old_shift);
        ck.expect(std::fabs(tk - t10) < 0.5, "carrier TOA with DC_SHIFT " + std::to_string(k) + " within 0.5 ns of 10: " +
                                                 std::to_string(tk - t10) + " ns" + tag);
      }
    }
  }
  return ck.finish();
}
