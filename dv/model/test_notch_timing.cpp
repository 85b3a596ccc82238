// Notch bank timing at the cycle level: acceptance three cycles after the tick, the register
// snapshot of that cycle, the delay report 4,096 cycles later and the status during the pass

#include <map>
#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {
const unsigned kLat = 5, kDiv = 64;

struct Bench {
  BgModel m{BgConfig::full()};
  std::vector<uint64_t> strobe;       // strobe cycle of each sample
  std::map<uint64_t, uint64_t> tick;  // sample -> cycle of its tick (valid cycle + 2)

  void step() {
    const uint64_t x = m.cycle_count();
    BgCycleIn in;
    for (uint64_t n = tick.size(); n < strobe.size(); n++)
      if (strobe[n] + kLat == x) {
        in.adc_valid = true;
        in.adc_a = int16_t(((n * 37) % 101) * 40 - 2000);
        in.adc_b = int16_t(((n * 53) % 97) * 40 - 1900);
        tick[n] = x + 2;
      }
    BgCycleOut o = m.cycle(in);
    if (o.adc_sample) strobe.push_back(x);
  }
  void to_edge(uint64_t e) {
    while (m.cycle_count() < e + 1) step();
  }
  uint64_t tick_of(uint64_t n) {
    while (tick.size() <= n) step();
    return tick[n];
  }
  bool allowed(uint64_t e, uint16_t addr, uint32_t v) {
    to_edge(e);
    std::string why;
    return m.reg_check(addr, v, 0, &why);
  }
};

uint32_t notch_word(bool en, bool frozen, unsigned width, unsigned depth, unsigned f0) {
  return (en ? 1u : 0u) | (frozen ? 2u : 0u) | (width << 4) | (depth << 8) | (f0 << 16);
}
}  // namespace

int main() {
  Checker ck("model_notch_timing");
  Bench b;
  BgModel& m = b.m;
  m.reset();
  for (int i = 0; i < 4; i++) b.step();
  m.reg_write(0x014, kDiv);
  m.reg_write(0x018, kLat);
  m.reg_write(0x640, notch_word(true, true, 4, 255, 5669));   // loop 0 notch 0 frozen at 86.5 kHz
  m.reg_write(0x648, notch_word(false, false, 4, 255, 0x1000));  // loop 0 notch 1 off
  m.reg_write(0x600, 1);
  m.reg_write(0x010, 1);

  // delay report of sample 255: tick in cycle T, accepted at the edge that ends cycle T + 3, report
  // changed 4,096 edges later, so shown from cycle T + 4,100
  const uint64_t t255 = b.tick_of(255);
  const uint64_t change = t255 + 4100;
  b.to_edge(change - 1);
  uint32_t before = 0;
  std::string why;
  ck.expect(m.reg_check(0x6F0, 0, 0, &why), "no report before its cycle");
  b.to_edge(change);  // this read samples the cycle before its performing edge
  ck.expect(m.reg_check(0x6F0, 0, 0, &why), "still none in the cycle before the change");
  b.to_edge(change + 1);
  before = m.reg_read(0x6F0);
  ck.expect(before != 0, "frozen notch reports a phase delay");
  ck.expect(m.reg_check(0x6F0, before, 0, &why) && !m.reg_check(0x6F0, 0, 0, &why),
            "new report from the cycle of the change, exactly");
  ck.expect(m.reg_check(0x6F8, m.reg_read(0x6F8), 0, &why) && !m.reg_check(0x6F8, 0, 0, &why),
            "group delay changes with it");

  // a NOTCH_CFG write performed at the edge that starts the acceptance cycle is in the snapshot
  uint64_t n = 400, t = b.tick_of(n);
  b.to_edge(t + 3);
  m.reg_write(0x648, notch_word(false, false, 4, 255, 0x2000));
  ck.expect(b.allowed(t + 3 + 40, 0x64C, 0x2000) && !b.allowed(t + 3 + 40, 0x64C, 0x1000),
            "write in the acceptance cycle: the sample's status shows the new initial frequency");

  // one edge later it is not, and the next sample takes it
  n = 410;
  t = b.tick_of(n);
  b.to_edge(t + 4);
  m.reg_write(0x648, notch_word(false, false, 4, 255, 0x3000));
  ck.expect(b.allowed(t + 3 + 40, 0x64C, 0x2000) && !b.allowed(t + 3 + 40, 0x64C, 0x3000),
            "write one edge later: the sample keeps the old snapshot");
  ck.expect(b.allowed(t + 3 + kDiv + 40, 0x64C, 0x3000), "the next sample takes the write");

  // during a pass both the old and the new status are allowed, before it only the old
  n = 420;
  t = b.tick_of(n);
  b.to_edge(t + 3 + kDiv - 1);
  m.reg_write(0x648, notch_word(false, false, 4, 255, 0x4000));
  const uint64_t acc = b.tick_of(n + 1) + 3;
  ck.expect(b.allowed(acc, 0x64C, 0x3000) && !b.allowed(acc, 0x64C, 0x4000), "before the pass: old status");
  ck.expect(b.allowed(acc + 10, 0x64C, 0x3000) && b.allowed(acc + 10, 0x64C, 0x4000), "during the pass: either");
  ck.expect(b.allowed(acc + 40, 0x64C, 0x4000) && !b.allowed(acc + 40, 0x64C, 0x3000), "after the pass: new status");

  for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  for (const auto& w : m.warnings()) ck.expect(false, "model warning: " + w);
  return ck.finish();
}
