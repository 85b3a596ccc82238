// Data pulses through the whole model: pulses sent at nominal offsets give pulse records whose best
// offset is the one sent, ahead of their group's record

#include <cmath>
#include <map>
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
}  // namespace

int main() {
  Checker ck("model_top_ppm");
  const unsigned kPulses = 8, kSpacing = 1000, kTrackPt = 30;
  const double kGri = 10000.25, kG0 = 5000.3;
  const uint16_t kCodeA = 0x00AC, kCodeB = 0x0006;
  const unsigned kDataMask = 0xC0;                    // pulses 6 and 7 carry data
  const double kOffsets[3] = {0.0, 1.0, -1.0};        // samples: PPM_OFFSET 0, 256, -256
  const int kGroups = 60;

  BgModel m(BgConfig::full());
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 12);
  m.reg_write(0x30C, 1);
  m.reg_write(0x700, 1 | (2u << 1));
  m.reg_write(0x720, 0);
  m.reg_write(0x724, 256);
  m.reg_write(0x728, uint16_t(-256));
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  uint32_t w[16] = {};
  const double st = kG0 + 0.4;
  w[0] = 1 | (kPulses << 16);
  w[1] = uint32_t(std::floor(st));
  w[3] = uint32_t(std::lround((st - std::floor(st)) * 4294967296.0));
  w[4] = 10000;
  w[5] = 0x40000000;
  w[6] = kSpacing | (kDataMask << 16);
  w[7] = kCodeA | (uint32_t(kCodeB) << 16);
  w[8] = kTrackPt | (64u << 8);
  w[9] = 32767;
  w[11] = 0x7C9E0140;
  w[12] = 0x0044060C;
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 4 * k), w[k]);
  m.reg_write(0x1800, 1);

  // offset index sent by pulse p of group g
  auto sent = [&](long g, unsigned p) { return unsigned((g * 7 + p * 5) % 3); };
  std::vector<BgRecord> order;  // records in the order the model makes them
  std::map<uint16_t, bool> updated;  // groups whose update (and record) the chain has made
  bool before = true;
  m.on_pulse([&](const BgRecord& r) {
    order.push_back(r);
    if (updated[r.seq()]) before = false;
  });
  m.on_update([&](const BgUpd& u) { updated[u.seq] = true; });
  std::mt19937_64 rng(9);
  std::normal_distribution<double> noise(0.0, 30.0);
  const uint64_t nsamples = uint64_t(kG0 + kGri * kGroups);
  for (uint64_t n = 0; n < nsamples; n++) {
    double v = 0;
    long k = long(std::floor((double(n) - kG0 + 400) / kGri));
    for (long g = k - 1; g <= k; g++) {
      if (g < 0) continue;
      for (unsigned p = 0; p < kPulses; p++) {
        double tp = kG0 + kGri * double(g) + double(p) * kSpacing;
        if ((kDataMask >> p) & 1) tp += kOffsets[sent(g, p)];
        double tau = double(n) - (tp - kTrackPt);
        if (tau <= 0 || tau > 400) continue;
        bool neg = (((g & 1) ? kCodeB : kCodeA) >> p) & 1;
        v += (neg ? -1.0 : 1.0) * 8000.0 * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
      }
    }
    m.adc_sample(int16_t(std::lround(v + noise(rng))), 0);
  }
  int checked = 0, right = 0;
  bool ids = true;
  std::map<uint16_t, uint32_t> group_ns;
  for (const BgRecord& r : m.records()) group_ns[r.seq()] = r.time_ns();
  for (const BgRecord& r : order) {
    if (r.type() != 2 || r.slot() != 0 || !((kDataMask >> r.pulse_index()) & 1)) ids = false;
    if (r.parity_b() != bool(r.seq() & 1)) ids = false;
    if (group_ns.count(r.seq()) && group_ns[r.seq()] != r.time_ns()) ids = false;
    if (((r.beat[0] >> 51) & 7) != 2) ids = false;
    if (r.seq() < 10) continue;
    checked++;
    const unsigned b = unsigned(r.beat[0] >> 48) & 7;
    if (b == sent(r.seq(), r.pulse_index())) right++;
  }
  ck.expect(order.size() >= size_t(2 * (kGroups - 2)), "two pulse records per group: " + std::to_string(order.size()));
  ck.expect(ids, "type, slot, parity, pulse index, NOFF and group time of every pulse record");
  ck.expect(before, "every pulse record is made before its group's record");
  ck.expect(checked > 80 && right == checked, "best offset is the one sent: " + std::to_string(right) + " of " +
                                                 std::to_string(checked));
  // the pulse records reach the ring and match by slot
  std::string why;
  bool match = true;
  for (const BgRecord& r : order)
    if (!m.match_record(r, &why)) match = false;
  ck.expect(match, "pulse records match the model's expected ring contents " + why);
  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  return ck.finish();
}
