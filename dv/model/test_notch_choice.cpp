// Notch set of a group: the newest report of a sample before 4 m0 + 160, whatever the time the window takes

#include <cmath>
#include <map>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

double envelope(double t) {
  if (t <= 0) return 0;
  const double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct First {
  uint64_t m0;
  uint64_t issued;  // samples pushed when the model issued the window
};

}  // namespace

int main() {
  Checker ck("model_notch_choice");

  // the comparison in 34 bits: the section's example, its edge, and starts across the wrap
  {
    const uint64_t top = uint64_t(1) << 34;
    ck.expect(bg_notch_report_before(960, 3839) && !bg_notch_report_before(960, 4095), "m0 960 takes 3,839, not 4,095");
    ck.expect(bg_notch_report_before(24, 255) && !bg_notch_report_before(23, 255), "report 255 from m0 24, not 23");
    ck.expect(bg_notch_report_before(0, top - 1) && bg_notch_report_before(0xFFFFFFFFu, top - 1) &&
                  !bg_notch_report_before(0xFFFFFFFFu, 255),
              "a report before the index wraps serves starts after it, one after it does not serve");
    const uint32_t m0 = 0x20000000;  // 4 m0 + 159 = 2^31 + 159
    ck.expect(bg_notch_report_before(m0, (uint64_t(1) << 31) + 159 - ((uint64_t(1) << 33) - 1) + top) &&
                  !bg_notch_report_before(m0, (uint64_t(1) << 31) + 159 - (uint64_t(1) << 33) + top),
              "half the index range behind is the farthest report that serves");
  }

  // A frozen notch at 50 kHz on loop 0 runs for the reports of even blocks of 256 samples only
  // (NOTCH_CTRL written before sample 256 j), so neighbouring reports always differ.
  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 10);
  m.reg_write(0x30C, 1);
  m.reg_write(0x640, 0x0CCCFF33u);
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  const unsigned npulses = 8, spacing = 1000, track_pt = 30;
  const uint16_t code_a = 0x00AC, code_b = 0x0006;
  // GRI 10,000.25 samples walks the first window across the 256-sample report grid
  const double gri = 10000.25, g0 = 5000.4;
  uint32_t w[16] = {};
  w[0] = 1 | (npulses << 16);
  w[1] = 5001;
  w[3] = 0x40000000;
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

  uint64_t pushed = 0;
  std::map<uint16_t, First> first;  // by group sequence
  std::vector<BgGroup> groups;
  m.on_job([&](const BgCorrRsp& r) {
    if (!r.job.token && r.job.slot == 0 && r.job.pulse == 0) first[r.job.seq] = {r.job.m0, pushed};
  });
  m.on_group([&](const BgGroup& g) { groups.push_back(g); });

  const int ngroups = 80;
  const uint64_t nsamples = uint64_t(g0 + gri * ngroups);
  for (uint64_t n = 0; n < nsamples; n++) {
    if (n % 256 == 0) m.reg_write(0x600, (n / 256) % 2 == 0 ? 1 : 0);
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
    pushed = n + 1;
    m.adc_sample(int16_t(std::lround(v)), 0);
  }
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  ck.expect(groups.size() > 70, "groups of the station: " + std::to_string(groups.size()));

  // the report of a notch running alone, which the even blocks carry
  BgNotchDly on;
  for (const BgGroup& g : groups)
    if (g.hdr.notch != BgNotchDly()) on = g.hdr.notch;
  ck.expect(on != BgNotchDly() && on.phase[1] == 0 && on.group[1] == 0, "a report of the loop-0 notch is seen");

  // Report r = 256 j + 255 has the notch when j is even. Since reset the model computes a report
  // after sample r, so the first window's rule can be worked out here. Where the report after the
  // rule's one was computed at least 16 samples before the window was issued, a rule by the time
  // of the window would take that newer report.
  unsigned checked = 0, newer_seen = 0;
  for (const BgGroup& g : groups) {
    const auto it = first.find(g.hdr.seq);
    if (it == first.end()) continue;
    const uint64_t limit = 4 * it->second.m0 + 160;
    bool any = false, notch = false;
    for (uint64_t r = 255; r < limit; r += 256) {
      any = true;
      notch = ((r / 256) % 2) == 0;
    }
    const BgNotchDly want = any && notch ? on : BgNotchDly();
    const uint64_t next = (limit / 256) * 256 + 255;
    if (next + 16 <= it->second.issued) newer_seen++;
    checked++;
    ck.expect(g.hdr.notch == want, "group " + std::to_string(g.hdr.seq) + " (m0 " + std::to_string(it->second.m0) +
                                       ", issued after sample " + std::to_string(it->second.issued) +
                                       ") carries the report of the newest sample before " + std::to_string(limit));
  }
  ck.expect(checked + 2 >= groups.size(), "first window seen for every group");
  ck.expect(newer_seen >= 10, "groups whose window came after a newer report: " + std::to_string(newer_seen));
  printf("model_notch_choice: %u groups checked, %u issued after the next report was computed\n", checked,
         newer_seen);
  return ck.finish();
}
