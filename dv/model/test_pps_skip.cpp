// PPS skip report of the time-base model against the examples of the time-base section

#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

constexpr uint64_t kEvent = 100;  // cycle b of the event write (strobe in b - 1)
constexpr int64_t kIncQ16 = 204800;  // 3.125 ns in 2^-16 ns

struct Result {
  int pulses = 0, skips = 0;
};

enum Kind { kStep, kOffset, kLoad, kStepAt };

// Time loaded so that the edge (second 8 plus `offset`) lies `lead` increments after the accumulator
// of cycle kEvent + 1, the first one a command strobed in cycle kEvent - 1 changes.
Result run(Kind kind, bool en, int64_t lead, int64_t value_ns, uint32_t width, uint32_t offset_ns,
           bool after_edge, int64_t strobe_before = 0) {
  BgTbase tb;
  Result r;
  bool prev = false;
  auto to = [&](uint64_t x) {
    while (tb.cycle_count() < x) {
      BgCycleOut o = tb.cycle();
      if (o.pps && !prev) r.pulses++;
      if (o.pps_skip) r.skips++;
      prev = o.pps;
    }
  };
  // accumulator of cycle 22 is the loaded time (LOAD strobed in cycle 20)
  const uint64_t event_acc = kEvent + 1;
  int64_t back_q16 = int64_t(event_acc - 22 + lead) * kIncQ16;
  int64_t t_q16 = (int64_t(offset_ns) << 16) - back_q16;
  uint64_t sec = 8;
  while (t_q16 < 0) {
    t_q16 += int64_t(1000000000) << 16;
    sec--;
  }
  to(21);
  tb.reg_write(0x15C, width);
  tb.reg_write(0x154, offset_ns);
  tb.reg_write(0x110, uint32_t(sec));
  tb.reg_write(0x118, uint32_t(t_q16 >> 16));
  tb.reg_write(0x11C, uint32_t(t_q16 & 0xFFFF));
  tb.reg_write(0x100, 1);
  to(40);
  if (en) tb.reg_write(0x150, 1);
  r.pulses = r.skips = 0;
  uint64_t at = after_edge ? kEvent + uint64_t(lead) + 20 : kEvent - uint64_t(strobe_before);
  to(at);
  switch (kind) {
    case kStep:
    case kStepAt:
      tb.reg_write(0x120, uint32_t(int32_t(value_ns)));
      tb.reg_write(0x124, 0);
      tb.reg_write(0x100, 2);
      break;
    case kOffset: tb.reg_write(0x154, uint32_t(int64_t(offset_ns) + value_ns)); break;
    case kLoad:
      // five seconds ahead, the edge 320 increments after the loaded time
      tb.reg_write(0x110, uint32_t(sec + 5));
      tb.reg_write(0x118, uint32_t(1000000000 - 1000));
      tb.reg_write(0x11C, 0);
      tb.reg_write(0x100, 1);
      break;
  }
  to(at + 6000);
  return r;
}

}  // namespace

int main() {
  Checker ck("model_pps_skip");
  const uint32_t half = 500000000;

  struct Ex {
    const char* name;
    Result got;
    int pulses, skips;
  };
  std::vector<Ex> ex = {
      {"step +5 us, L 400", run(kStep, true, 400, 5000, 3, half, false), 0, 1},
      {"step -1 us after the edge, width 1000", run(kStep, true, 400, -1000, 1000, half, true), 1, 1},
      {"step -1 us after the edge, width 3", run(kStep, true, 400, -1000, 3, half, true), 2, 0},
      {"offset 5 us back, L 400", run(kOffset, true, 400, -5000, 3, half, false), 0, 1},
      {"offset 1 us ahead after the edge, width 3", run(kOffset, true, 400, 1000, 3, half, true), 2, 0},
      {"step +5 us, PPS disabled", run(kStep, false, 400, 5000, 3, half, false), 0, 0},
      {"load five seconds ahead", run(kLoad, true, 4000, 0, 3, 0, false), 1, 1},
      // step strobed 7 cycles before the accumulator reaches the edge: L counts from cycle kEvent + 1
      {"step +10 ns 7 cycles ahead", run(kStepAt, true, 6, 10, 3, half, false, 0), 1, 0},
      {"step +50 ns 7 cycles ahead", run(kStepAt, true, 6, 50, 3, half, false, 0), 0, 1},
      {"offset 0 to 999,995,000 ns, L 400", run(kOffset, true, 400, 999995000, 3, 0, false), 0, 1},
      {"offset 999,999,000 to 200 ns, L 400", run(kOffset, true, 400, 200 - 999999000ll, 3, 999999000, false), 1, 0},
  };
  for (const Ex& e : ex)
    ck.expect(e.got.pulses == e.pulses && e.got.skips == e.skips,
              std::string(e.name) + ": pulses " + std::to_string(e.got.pulses) + " skips " +
                  std::to_string(e.got.skips) + ", want " + std::to_string(e.pulses) + " and " +
                  std::to_string(e.skips));

  // no event: one pulse, no skip
  {
    Result r = run(kOffset, true, 400, 0, 3, half, false);
    ck.expect(r.pulses == 1 && r.skips == 0, "quiet run: one pulse, no skip");
  }
  return ck.finish();
}
