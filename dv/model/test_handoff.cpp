// Handoff claim and disabled-slot commit timing at the cycle level, edge by edge

#include <cmath>
#include <deque>
#include <vector>
#include <random>
#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {
const double kPi = 3.14159265358979323846;
const unsigned kGri = 5000, kPulses = 8, kSpacing = 320, kLat = 5, kDiv = 32;
const uint16_t kCodeA = 0x00CA, kCodeB = 0x009F, kOtherA = 0x00F9, kOtherB = 0x00AC;
const double kStart = 2000.25;

double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct Bench {
  BgModel m{BgConfig::full()};
  std::deque<uint64_t> strobes;  // strobe cycle and sample index, in order
  uint64_t issued = 0;
  std::vector<uint64_t> tick;  // cycle of each sample's tick (valid cycle + 2)
  std::mt19937_64 rng{11};
  std::normal_distribution<double> noise{0.0, 200.0};

  int16_t sample(uint64_t n) {
    double v = 0;
    long g = long(std::floor((double(n) - kStart + 400) / kGri));
    for (long gg = g - 1; gg <= g; gg++) {
      if (gg < 0) continue;
      for (unsigned p = 0; p < kPulses; p++) {
        double tau = double(n) - (kStart + double(gg) * kGri + p * double(kSpacing));
        if (tau <= 0 || tau > 400) continue;
        bool neg = (((gg & 1) ? kCodeB : kCodeA) >> p) & 1;
        v += (neg ? -1.0 : 1.0) * 6000.0 * envelope(tau) * std::cos(2 * kPi * tau / 10.0);
      }
    }
    return int16_t(std::lround(v + noise(rng)));
  }

  void step() {
    const uint64_t x = m.cycle_count();
    BgCycleIn in;
    if (!strobes.empty() && strobes.front() + kLat == x) {
      in.adc_valid = true;
      in.adc_a = sample(issued - strobes.size());
      tick.push_back(x + 2);
      strobes.pop_front();
    }
    BgCycleOut o = m.cycle(in);
    if (o.adc_sample) {
      strobes.push_back(x);
      issued++;
    }
  }
  // the next access is performed at edge e (the model takes it before the cycle after that edge)
  void to_edge(uint64_t e) {
    while (m.cycle_count() < e + 1) step();
  }
  int write_at(uint64_t e, uint16_t addr, uint32_t data) {
    to_edge(e);
    return m.reg_write(addr, data);
  }
  uint32_t read_at(uint64_t e, uint16_t addr) {
    to_edge(e);
    return m.reg_read(addr);
  }
  uint64_t edge() const { return m.cycle_count() - 1; }
};

void program_slot(Bench& b, unsigned s) {
  const uint32_t w[16] = {0u | (kPulses << 16), 0, 0, 0, kGri, 0, kSpacing, 0, 0 | (64u << 8), 32767, 0,
                          0x7C9E0140, 0x0044060C, 0x0BB80114, 0, 0};
  for (unsigned k = 0; k < 16; k++) b.m.reg_write(uint16_t(0x1000 + 64 * s + 4 * k), w[k]);
}
}  // namespace

int main() {
  Checker ck("model_handoff");
  Bench b;
  BgModel& m = b.m;
  m.reset();
  for (int i = 0; i < 4; i++) b.step();
  m.reg_write(0x014, kDiv);
  m.reg_write(0x018, kLat);
  m.reg_write(0x010, 3);
  m.reg_write(0x404, kGri);
  m.reg_write(0x408, 0);
  m.reg_write(0x40C, 16);
  m.reg_write(0x41C, kPulses | (kSpacing << 16));
  m.reg_write(0x410, kCodeA | (uint32_t(kCodeB) << 16));
  m.reg_write(0x414, kOtherA | (uint32_t(kOtherB) << 16));
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x440 + 4 * k), uint16_t(std::lround(16000 * envelope(16.0 * k + 8))));
  for (unsigned s : {3u, 4u, 5u, 6u, 7u}) program_slot(b, s);
  m.reg_write(0x524, 3000);

  // one pass, frozen in the table
  while (m.samples_pushed() < 600) b.step();
  ck.expect(m.reg_write(0x400, 1) == 0, "START accepted");
  // the unit acts on the START one edge after the write: a read at that edge sees it idle
  std::string why;
  const uint64_t start_edge = b.edge();
  b.to_edge(start_edge + 1);
  ck.expect(m.reg_check(0x418, 0, 0, &why) && !m.reg_check(0x418, 1, 0, &why), "idle at the next edge");
  b.to_edge(start_edge + 2);
  ck.expect(m.reg_check(0x418, 1, 0, &why) && !m.reg_check(0x418, 0, 0, &why), "busy from the edge after");
  while (!m.acq_pass_pending() && m.samples_pushed() < 200000) b.step();
  ck.expect(m.acq_pass_pending(), "a pass started after 16 folds");
  // The unit takes the completing beat at the edge after cycle T + 95 (T the tick of sample 16k + 15)
  // and launches the pass four edges later, so reads performed up to T + 100 show pass 0.
  const uint64_t t = b.tick[m.samples_pushed() - 1];
  b.to_edge(t + 100);
  ck.expect(m.reg_check(0x418, 1, 0, &why) && !m.reg_check(0x418, 0x10001, 0, &why), "pass 0 up to the launch");
  b.to_edge(t + 101);
  ck.expect(!m.reg_check(0x418, 1, 0, &why) && m.reg_check(0x418, 0x10001, 0, &why), "pass 1 after it");
  m.acq_pass_done();
  ck.expect((m.reg_read(0x418) & 2) && m.reg_read(0x500) == 1, "pass 1 in the table");
  const uint32_t gri_word = m.reg_read(0x1000 + 64 * 3 + 16);

  // Slot 3: HANDOFF performed at edge P needs the division, answer at P+61, end at P+69
  uint64_t p = b.edge() + 10;
  ck.expect(b.write_at(p, 0x520, 1u | (3u << 24)) == 0, "HANDOFF answered OKAY");
  ck.expect(b.read_at(p + 1, 0x528) == 0x301, "busy from the next edge");
  ck.expect(b.write_at(p + 2, 0x1000 + 64 * 3 + 16, 4244) == 2, "shadow write of the claimed slot refused");
  ck.expect(b.write_at(p + 3, 0x1000 + 64 * 4 + 40, 7) == 0, "shadow write of another slot taken");
  ck.expect(b.write_at(p + 14, 0x1800, (1u << 3) | (1u << 5)) == 2, "SLOT_COMMIT with the claimed bit refused");
  ck.expect(b.read_at(p + 15, 0x1800) == 0, "no pending bit set by the refused SLOT_COMMIT");
  ck.expect(b.read_at(p + 60, 0x1000 + 64 * 3 + 16) == gri_word, "shadow read served during the claim");
  ck.expect(b.write_at(p + 69, 0x1000 + 64 * 3 + 16, 4244) == 2, "shadow write at the last claimed edge refused");
  ck.expect(b.read_at(p + 69, 0x528) == 0x301, "still busy at the end's edge");
  ck.expect(b.read_at(p + 70, 0x528) == 0x304, "committed after it");
  ck.expect(b.read_at(p + 71, 0x1800) == (1u << 3), "pending bit set by the handoff");
  ck.expect(b.write_at(p + 72, 0x1800, 1u << 3) == 0, "SLOT_COMMIT of the pending slot taken and ignored");
  ck.expect(b.write_at(p + 107, 0x1000 + 64 * 3 + 16, gri_word) == 2, "shadow write refused up to the answer at E+38");
  ck.expect(b.read_at(p + 107, 0x1800) == (1u << 3), "pending until the answer");
  ck.expect(b.read_at(p + 108, 0x1800) == 0, "pending clear after the answer");
  ck.expect(m.slot_enabled(3), "slot 3 enabled by the handoff");
  ck.expect(b.read_at(p + 109, 0x1000 + 64 * 3 + 16) == gri_word, "GRI word kept");

  // Slot 4: a second HANDOFF at the end's edge is refused and its fields win; one edge later it is taken
  p = b.edge() + 10;
  b.write_at(p, 0x520, 1u | (4u << 24));
  ck.expect(b.write_at(p + 68, 0x520, 1u | (5u << 24)) == 0, "second HANDOFF answered OKAY");
  ck.expect(b.read_at(p + 69, 0x528) == 0x503, "refused while busy, still busy");
  b.write_at(p + 69, 0x520, 1u | (6u << 24));
  ck.expect(b.read_at(p + 70, 0x528) == 0x602, "refused at the end's edge: the write's fields win");
  ck.expect(b.read_at(p + 71, 0x1800) == (1u << 4), "slot 4 pending all the same");
  ck.expect(b.write_at(p + 110, 0x520, 1u | (5u << 24)) == 0 && b.read_at(p + 111, 0x528) == 0x501,
            "a HANDOFF after the end is accepted");
  b.to_edge(p + 300);
  ck.expect(b.read_at(p + 300, 0x528) == 0x504 && m.slot_enabled(5), "slot 5 committed");

  // Slot 6: a stale pass is refused by the acquisition unit, answered and ended at P+2
  p = b.edge() + 10;
  b.write_at(p, 0x520, 2u | (6u << 24));
  ck.expect(b.write_at(p + 2, 0x1000 + 64 * 6 + 16, gri_word) == 2, "claimed up to the answer's edge");
  ck.expect(b.read_at(p + 2, 0x528) == 0x601, "busy up to the answer's edge");
  ck.expect(b.read_at(p + 3, 0x528) == 0x60A, "refused with cause 1 after it");
  ck.expect(b.write_at(p + 3, 0x1000 + 64 * 6 + 16, gri_word) == 0, "shadow write taken after the refusal");
  ck.expect(m.irq_status() & (1u << 10), "HANDOFF_REFUSED raised");

  // Slot 7: SLOT_COMMIT of a disabled slot with settings that stay disabled: pending P to P+38
  p = b.edge() + 10;
  ck.expect(b.write_at(p, 0x1800, 1u << 7) == 0, "SLOT_COMMIT taken");
  ck.expect(b.read_at(p + 1, 0x1800) == (1u << 7), "pending from the next edge");
  ck.expect(b.write_at(p + 38, 0x1000 + 64 * 7 + 16, gri_word) == 2, "shadow write refused at P+38");
  ck.expect(b.write_at(p + 39, 0x1000 + 64 * 7 + 16, gri_word) == 0, "shadow write taken at P+39");
  // a refused commit (zero pulses) is answered at P+22
  b.m.reg_write(0x1000 + 64 * 7, 0);
  p = b.edge() + 10;
  b.write_at(p, 0x1800, 1u << 7);
  ck.expect(b.write_at(p + 22, 0x1000 + 64 * 7 + 16, gri_word) == 2, "refused commit: shadow write refused at P+22");
  ck.expect(b.write_at(p + 23, 0x1000 + 64 * 7 + 16, gri_word) == 0, "refused commit: taken at P+23");
  ck.expect(m.reg_read(0x218) & (1u << 7), "COMMIT_ERR of slot 7");

  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  for (const auto& w : m.warnings()) ck.expect(false, "model warning: " + w);
  return ck.finish();
}
