// Time-base and PPS model against independent arithmetic (time-base section)

#include <cmath>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

using i128 = __int128;
static const i128 kSecUnits = i128(1000000000) << 32;  // one second in 2^-32 ns

static i128 total(const BgTime& t) { return i128(t.sec) * kSecUnits + (i128(t.ns) << 32) + t.frac; }
static std::string str(i128 v) {
  char b[64];
  snprintf(b, sizeof b, "%.6f ns", double(v) / 4294967296.0);
  return b;
}

// Runs the time base to cycle `to` (exclusive), collecting outputs
struct Run {
  BgTbase tb;
  std::vector<BgCycleOut> out;
  std::vector<BgTime> acc;
  void to(uint64_t x) {
    while (tb.cycle_count() < x) {
      out.push_back(tb.cycle());
      acc.push_back(tb.accumulator());
    }
  }
};

int main() {
  Checker ck("model_tbase");
  const i128 inc0 = (i128(3) << 32) | 0x20000000;

  // free run from reset: T(x) = (x - 8) * 3.125 ns, zero before
  {
    Run r;
    r.to(2000);
    bool ok = true;
    for (uint64_t x = 0; x < 2000; x++) {
      i128 want = x < 8 ? 0 : i128(x - 8) * inc0;
      want &= ~i128(0xFFFF);
      if (total(r.out[x].now) != want) ok = false;
    }
    ck.expect(ok, "visible time from reset is (x - 8) * 3.125 ns with nine zero cycles");
  }

  // LOAD, STEP, INC_SET, SLEW timing: strobe in cycle b - 1 for a write passed before cycle b
  {
    Run r;
    r.to(100);
    r.tb.reg_write(0x110, 5);
    r.tb.reg_write(0x114, 0);
    r.tb.reg_write(0x118, 999999000);
    r.tb.reg_write(0x11C, 0x8000);
    r.to(200);
    const uint64_t b = 200, c = b - 1;
    ck.expect(r.tb.reg_write(0x100, 1) == 0, "LOAD accepted");
    r.to(400);
    i128 load = i128(5) * kSecUnits + (i128(999999000) << 32) + (i128(0x8000) << 16);
    ck.expect(total(r.out[c + 10].now) == load, "LOAD visible in cycle c + 10: " + str(total(r.out[c + 10].now) - load));
    ck.expect(total(r.out[c + 9].now) != load, "LOAD not visible in cycle c + 9");
    i128 t300 = load + i128(300 - (c + 10)) * inc0;
    ck.expect(total(r.out[300].now) == (t300 & ~i128(0xFFFF)), "time runs on from the loaded value across a second");

    // STEP of -5 ns
    r.tb.reg_write(0x120, uint32_t(-5));
    r.tb.reg_write(0x124, 0);
    r.to(500);
    ck.expect(r.tb.reg_write(0x100, 2) == 0, "STEP accepted");
    r.to(600);
    i128 d = total(r.out[499 + 10].now) - total(r.out[499 + 9].now);
    ck.expect(d == inc0 - (i128(5) << 32), "STEP shows in T(c + 10) - T(c + 9): " + str(d));
    d = total(r.out[499 + 11].now) - total(r.out[499 + 10].now);
    ck.expect(d == inc0, "STEP applies once");

    // INC_SET to 3.2 ns
    r.tb.reg_write(0x104, 0x33333333);
    r.tb.reg_write(0x108, 3);
    r.to(700);
    ck.expect(r.tb.reg_write(0x100, 8) == 0, "INC_SET accepted");
    r.to(800);
    i128 inc1 = (i128(3) << 32) | 0x33333333;
    i128 d9 = total(r.acc[699 + 1]) - total(r.acc[699]);
    i128 d10 = total(r.acc[699 + 2]) - total(r.acc[699 + 1]);
    ck.expect(d9 == inc0 && d10 == inc1, "INC_SET: I(c) old, I(c + 1) new");

    // SLEW of 5 cycles at 4 ns, visible diffs T(x+1) - T(x) = I(x - 8)
    r.tb.reg_write(0x128, 0);
    r.tb.reg_write(0x12C, 4);
    r.tb.reg_write(0x130, 5);
    r.to(900);
    ck.expect(r.tb.reg_write(0x100, 4) == 0, "SLEW accepted");
    r.to(1000);
    const uint64_t cs = 899;
    bool ok = true;
    for (uint64_t y = cs - 2; y < cs + 10; y++) {
      i128 dd = total(r.acc[y + 1]) - total(r.acc[y]);
      i128 want = (y >= cs + 1 && y <= cs + 5) ? (i128(4) << 32) : inc1;
      if (dd != want) ok = false;
    }
    ck.expect(ok, "SLEW runs the slew increment in cycles c + 1 to c + N");

    // TB_STATUS[1] sticky after a step, cleared by the read; snapshot returns T(b - 2)
    uint32_t st = 0;
    r.tb.reg_read(0x134, &st);
    ck.expect(st == 2, "TB_STATUS shows a step/load/slew since the last read, got " + std::to_string(st));
    r.tb.reg_read(0x134, &st);
    ck.expect(st == 0, "TB_STATUS[1] cleared by the read");
    uint32_t lo = 0;
    r.tb.reg_read(0x140, &lo);
    BgTime t = r.out[r.tb.cycle_count() - 2].now;
    uint32_t ns = 0, fr = 0;
    r.tb.reg_read(0x148, &ns);
    r.tb.reg_read(0x14C, &fr);
    ck.expect(lo == uint32_t(t.sec) && ns == t.ns && fr == t.frac16(), "snapshot is T(b - 2)");
  }

  // register refusals
  {
    BgTbase tb;
    ck.expect(tb.reg_write(0x100, 0) == 2, "TB_CMD with no bit refused");
    ck.expect(tb.reg_write(0x100, 3) == 2, "TB_CMD with two bits refused");
    tb.reg_write(0x118, 1000000000);
    ck.expect(tb.reg_write(0x100, 1) == 2, "LOAD of 10^9 ns refused");
    tb.reg_write(0x120, uint32_t(-1000000000));
    tb.reg_write(0x124, 0);
    ck.expect(tb.reg_write(0x100, 2) == 2, "STEP of -10^9 ns refused");
    tb.reg_write(0x120, uint32_t(-999999999));
    tb.reg_write(0x124, 0xFFFF);
    ck.expect(tb.reg_write(0x100, 2) == 0, "STEP just under 10^9 ns in magnitude accepted");
    ck.expect(tb.reg_write(0x154, 1000000000) == 2, "PPS_OFFSET_NS of 10^9 refused");
    ck.expect(tb.reg_write(0x15C, 0) == 2, "PPS_WIDTH 0 refused");
    ck.expect(tb.reg_write(0x100, 0x30) == 0, "TB_CMD bits above [4:0] do not count");
  }

  // PPS: for loaded times around a second, with offsets, every rise satisfies t <= edge < t + I with
  // the code floor(32 (edge - t) / I), and no cycle with an edge is missed
  struct Case {
    uint32_t ns, frac;  // loaded time within second 7
    uint32_t off_ns, off_frac;
  };
  std::vector<Case> cases = {
      {999999975, 0, 0, 0},         // edge exactly on a cycle (R1)
      {999999975, 1, 0, 0},         // one fraction LSB later
      {999999974, 0xFFFF, 0, 0},    // one fraction LSB earlier
      {999999000, 0x1234, 0, 0},
      {499999000, 0, 500000000, 0x8000},
      {999999990, 0, 999999999, 0xFFFF},
  };
  for (const Case& cs : cases) {
    Run r;
    r.to(50);
    r.tb.reg_write(0x15C, 7);
    r.tb.reg_write(0x154, cs.off_ns);
    r.tb.reg_write(0x158, cs.off_frac);
    r.tb.reg_write(0x110, 7);
    r.tb.reg_write(0x118, cs.ns);
    r.tb.reg_write(0x11C, cs.frac);
    r.tb.reg_write(0x150, 1);
    r.to(60);
    r.tb.reg_write(0x100, 1);
    r.to(2000);
    const i128 off = (i128(cs.off_ns) << 32) + (i128(cs.off_frac) << 16);
    int rises = 0;
    for (uint64_t x = 70; x < 1990; x++) {
      // full-precision time of cycle x is A(x - 8)
      i128 t = total(r.acc[x - 8]);
      i128 inc = inc0;
      i128 sec = t / kSecUnits;
      i128 edge = sec * kSecUnits + off;
      if (edge < t) edge += kSecUnits;
      bool cand = edge - t < inc;
      bool rise = r.out[x].pps && !r.out[x - 1].pps;
      if (cand != rise) {
        ck.expect(false, "PPS rise mismatch at cycle " + std::to_string(x));
        continue;
      }
      if (!rise) continue;
      rises++;
      long code = long((i128(32) * (edge - t)) / inc);
      ck.expect(r.out[x].pps_fine == code, "fine code " + std::to_string(r.out[x].pps_fine) + " want " + std::to_string(code));
      ck.expect(r.out[x - 2].pps_fine == code && r.out[x - 1].pps_fine == code, "fine code set two cycles ahead");
      bool width_ok = true;
      for (uint64_t y = x; y < x + 7; y++) width_ok = width_ok && r.out[y].pps && r.out[y].pps_fine == code;
      ck.expect(width_ok && !r.out[x + 7].pps, "pulse is PPS_WIDTH cycles with the code held");
    }
    ck.expect(rises == 1, "exactly one PPS edge in the window, got " + std::to_string(rises));
  }

  // PPS disabled: no pulse
  {
    Run r;
    r.tb.reg_write(0x118, 999999900);
    r.to(10);
    r.tb.reg_write(0x100, 1);
    r.to(200);
    bool any = false;
    for (auto& o : r.out) any = any || o.pps;
    ck.expect(!any, "no pulse while PPS_CTRL is clear");
  }

  // the update rule: a negative addend across zero moves back a second
  {
    BgTime a;
    a.sec = 3;
    a.ns = 2;
    a.frac = 0;
    BgTime b = BgTbase::add(a, -(i128(5) << 32));
    ck.expect(b.sec == 2 && b.ns == 999999997 && b.frac == 0, "step back across a second");
    BgTime c = BgTbase::add(a, (i128(999999999) << 32) + 0xFFFFFFFF);
    ck.expect(c.sec == 4 && c.ns == 1 && c.frac == 0xFFFFFFFF, "step forward across a second");
  }
  return ck.finish();
}
