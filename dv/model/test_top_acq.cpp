// Acquisition through the whole model: a synthesized station folds, the pass finds it, a handoff
// commits a slot onto it

#include <cmath>
#include <random>
#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {
const double kPi = 3.14159265358979323846;
double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}
}  // namespace

int main() {
  Checker ck("model_top_acq");
  BgModel m(BgConfig::full());
  const unsigned kGri = 5000, kPulses = 8, kSpacing = 320;
  const uint16_t kCodeA = 0x00CA, kCodeB = 0x009F, kOtherA = 0x00F9, kOtherB = 0x00AC;
  const double kStart = 20000.25;  // first A pulse start (envelope start), samples

  // acquisition settings: 16 taps of the envelope every 16 samples, master = the station's codes
  m.reg_write(0x010, 1);
  m.reg_write(0x404, kGri);
  m.reg_write(0x408, 0);
  m.reg_write(0x40C, 16);
  m.reg_write(0x41C, kPulses | (kSpacing << 16));
  m.reg_write(0x410, kCodeA | (uint32_t(kCodeB) << 16));
  m.reg_write(0x414, kOtherA | (uint32_t(kOtherB) << 16));
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x440 + 4 * k), uint16_t(std::lround(16000 * envelope(16.0 * k + 8))));
  m.reg_write(0x204, 0x1FFF);

  std::mt19937_64 rng(5);
  std::normal_distribution<double> noise(0.0, 200.0);
  auto sample = [&](uint64_t n) {
    double v = 0;
    long g = long(std::floor((double(n) - kStart + 400) / kGri));
    for (long gg = g - 1; gg <= g; gg++) {
      if (gg < 0) continue;
      for (unsigned p = 0; p < kPulses; p++) {
        double t0 = kStart + double(gg) * kGri + p * double(kSpacing);
        double tau = double(n) - t0;
        if (tau <= 0 || tau > 400) continue;
        bool neg = (((gg & 1) ? kCodeB : kCodeA) >> p) & 1;
        v += (neg ? -1.0 : 1.0) * 6000.0 * envelope(tau) * std::cos(2 * kPi * tau / 10.0);
      }
    }
    return int16_t(std::lround(v + noise(rng)));
  };

  uint64_t n = 0;
  for (; n < 3000; n++) m.adc_sample(sample(n), 0);
  ck.expect(m.reg_write(0x400, 1) == 0, "START accepted");
  uint32_t st = m.reg_read(0x418);
  ck.expect((st & 7) == 1 && (st >> 16) == 0, "busy, no pass yet");
  // one accumulation is 16 x 2 x 5,000 samples
  while (!m.acq_pass_pending() && n < 3000 + 200000) m.adc_sample(sample(n++), 0);
  ck.expect(m.acq_pass_pending(), "a pass started after 16 folds");
  m.acq_pass_done();
  st = m.reg_read(0x418);
  ck.expect((st & 2) && (st >> 16) == 1, "done, pass 1");
  ck.expect(m.irq_status() & (1u << 5), "ACQ_DONE raised");
  ck.expect(m.reg_read(0x500) == 1 && m.reg_read(0x504) == kGri, "PEAK_PASS and PEAK_GRI");
  const uint64_t origin = m.reg_read(0x50C) | (uint64_t(m.reg_read(0x510)) << 32);
  // the first beat after the START is beat 187 (completed by sample 3,007), origin 16 x 187 - 43
  ck.expect(origin == 16 * 187 - 43, "fold origin " + std::to_string(origin));
  const uint32_t off = m.reg_read(0x480), flags = m.reg_read(0x484);
  ck.expect((flags & 2) && !(flags & 1), "strongest peak valid, master code set");
  // the peak's offset puts the A group's first pulse at origin + 16 o modulo two GRIs
  const double fold = 2.0 * kGri;
  double pos = std::fmod(double(origin) + 16.0 * off - kStart, fold);
  if (pos < -fold / 2) pos += fold;
  if (pos > fold / 2) pos -= fold;
  ck.expect(std::fabs(pos) <= 16.0, "peak within one 62.5 kHz sample of the A group's first pulse: " +
                                        std::to_string(pos));
  // the secondary hypothesis is weaker at that offset: the best secondary peak is below the master one
  uint64_t e0 = m.reg_read(0x488) | (uint64_t(m.reg_read(0x48C)) << 32);
  bool weaker = true;
  for (unsigned i = 1; i < 8; i++) {
    uint32_t f = m.reg_read(uint16_t(0x484 + 16 * i));
    uint64_t e = m.reg_read(uint16_t(0x488 + 16 * i)) | (uint64_t(m.reg_read(uint16_t(0x48C + 16 * i))) << 32);
    if ((f & 2) && e > e0) weaker = false;
  }
  ck.expect(weaker, "peak 0 is the strongest");

  // handoff to slot 3: refused before the slot is configured, committed after
  m.reg_write(0x520, 1u | (0u << 16) | (3u << 24));
  ck.expect((m.reg_read(0x528) & 0x1F) == 2 && ((m.reg_read(0x528) >> 8) & 31) == 3, "unconfigured slot refused, cause 0");
  ck.expect(m.irq_status() & (1u << 10), "HANDOFF_REFUSED raised");
  const uint32_t w[16] = {0u | (kPulses << 16), 0, 0, 0, kGri, 0, kSpacing, 0, 0 | (64u << 8), 32767, 0,
                          0x7C9E0140, 0x0044060C, 0x0BB80114, 0, 0};
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 64 * 3 + 4 * k), w[k]);
  m.reg_write(0x520, 2u | (0u << 16) | (3u << 24));
  ck.expect((m.reg_read(0x528) & 0x1F) == (2u | (1u << 3)), "stale pass refused by the acquisition unit, cause 1");
  m.reg_write(0x524, 3000);
  const uint64_t now = 16 * ((m.samples_pushed() - 1) >> 4);
  m.reg_write(0x520, 1u | (0u << 16) | (3u << 24));
  ck.expect((m.reg_read(0x528) & 0x1F) == 4, "handoff committed");
  ck.expect(m.slot_enabled(3), "slot 3 enabled by the handoff's commit");
  const uint64_t s = m.reg_read(0x1000 + 64 * 3 + 4) | (uint64_t(m.reg_read(0x1000 + 64 * 3 + 8)) << 32);
  const uint32_t code = m.reg_read(0x1000 + 64 * 3 + 28);
  ck.expect(code == (kCodeA | (uint32_t(kCodeB) << 16)), "CODE of the master set");
  ck.expect(s >= now + 3000 && s < now + 3000 + 2 * kGri && (s - (origin + 16ull * off)) % (2 * kGri) == 0,
            "start on the peak's grid, the first at or after now + lead");
  ck.expect((m.reg_read(0x1000 + 64 * 3) & 1) == 1, "CTRL enable bit set");
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  return ck.finish();
}
