// ECD alignment of point 15 against values worked by hand from the ECD section's formula

#include <cstdio>
#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

// With carrier phase 0 the projection uses cs = 32767 and sn = 0, so y = rnd(32767 c, 15). That is
// y = c for |c| < 2^14, and y = 32767 k + r for c = 32768 k + r with |r| < 2^14.
BgGroup group(const std::vector<int64_t>& c, uint32_t sub) {
  BgGroup g;
  g.hdr.slot = 2;
  g.hdr.seq = 1;
  g.hdr.start = true;
  g.hdr.measured = 8;
  g.hdr.carrier_phase = 0;
  g.hdr.sub = sub;
  for (int j = 0; j < 16; j++) g.p[j] = {c[j], 0};
  return g;
}

std::string hex(uint32_t v) {
  char s[16];
  snprintf(s, sizeof s, "0x%08x", v);
  return s;
}

}  // namespace

int main() {
  Checker ck("model_ecd_point15");
  std::string why;
  BgRecord rec;
  BgUpd upd;

  // x[15] = clamp(y15 + floor(((y15 - y14) u + 2^15) / 2^16), -2^31, 2^31 - 1) with u = sub[31:16],
  // unsigned. Points 0 to 13 are 500, so x[14] = y14 + the same rounded step unless it saturates.
  struct Case {
    const char* what;
    int64_t c14, c15;
    uint32_t sub;
    int64_t y14, y15, step, x15;
  };
  const Case cases[] = {
      {"rising, u 0", 1000, 1300, 0x00000000, 1000, 1300, 0, 1300},
      {"rising, u 1", 1000, 1300, 0x00010000, 1000, 1300, 0, 1300},
      {"rising, u 1/4", 1000, 1300, 0x40000000, 1000, 1300, 75, 1375},
      {"rising, u 1/2", 1000, 1300, 0x80000000, 1000, 1300, 150, 1450},
      {"rising, u 0xFFFF", 1000, 1300, 0xFFFF0000, 1000, 1300, 300, 1600},
      {"rising, low half of sub ignored", 1000, 1300, 0x4000FFFF, 1000, 1300, 75, 1375},
      {"rising, odd step and u", 0, 12345, 0x12340000, 0, 12345, 878, 13223},
      {"falling, u 1", 1300, 1000, 0x00010000, 1300, 1000, 0, 1000},
      {"falling, u 1/4", 1300, 1000, 0x40000000, 1300, 1000, -75, 925},
      {"falling, u 1/2", 1300, 1000, 0x80000000, 1300, 1000, -150, 850},
      {"falling, u 0xFFFF", 1300, 1000, 0xFFFF0000, 1300, 1000, -300, 700},
      {"falling, odd step and u", 12345, 0, 0x12340000, 12345, 0, -878, -878},
      // rounding half up, and floor rather than truncation for a falling step
      {"step 1/2 rounds up", 0, 1, 0x80000000, 0, 1, 1, 2},
      {"step -1/2 rounds up to 0", 1, 0, 0x80000000, 1, 0, 0, 0},
      {"step -3/2 rounds to -1", 3, 0, 0x80000000, 3, 0, -1, -1},
      {"step -3/4 rounds to -1", 3, 0, 0x40000000, 3, 0, -1, -1},
      // upper limit: a sum of exactly 2^31 - 1 passes, 2^31 is held at 2^31 - 1
      {"sum 2^31 - 1", 2146098200, 2147065523, 0x80000000, 2146032706, 2147000000, 483647, 2147483647},
      {"sum 2^31", 2146098198, 2147065523, 0x80000000, 2146032704, 2147000000, 483648, 2147483647},
      {"sum near 2^32", 0, 2147450880, 0xFFFF0000, 0, 2147385345, 2147352578, 2147483647},
      // lower limit: a sum of exactly -2^31 passes, -2^31 - 1 is held at -2^31
      {"sum -2^31", -2146098198, -2147065523, 0x80000000, -2146032704, -2147000000, -483648, -2147483648LL},
      {"sum -2^31 - 1", -2146098196, -2147065523, 0x80000000, -2146032702, -2147000000, -483649, -2147483648LL},
      {"sum near -2^32", 0, -2147450880, 0xFFFF0000, 0, -2147385345, -2147352578, -2147483648LL},
  };
  for (const Case& t : cases) {
    std::vector<int64_t> c(16, 500);
    c[14] = t.c14;
    c[15] = t.c15;
    BgEcd e;
    e.cfg_word(2, 13, 0x00000114);
    e.group(group(c, t.sub), &rec, &upd, &why);
    const BgEcd::Last& l = e.last();
    const std::string at = std::string(t.what) + " (sub " + hex(t.sub) + ")";
    ck.expect(l.x[15] == t.x15, at + ": x15 " + std::to_string(l.x[15]) + ", want " + std::to_string(t.x15));
    ck.expect(l.x[14] == t.y14 + t.step, at + ": x14 " + std::to_string(l.x[14]) + ", want " +
                                             std::to_string(t.y14 + t.step));
    if (t.y15 + t.step == t.x15) ck.expect(l.x[15] - l.x[14] == t.y15 - t.y14, at + ": x15 - x14 is y15 - y14");
  }

  // The second pass reads x[clamp(j + p, 0, 15)], so the aligned point 15 is read for every p from 1
  // to 3 and not at all for p below 1. W0 = 16 and W1 = p on point 14 alone make the first quotient
  // exactly p * 2^14 and the shift p. Points 0 to 13 rise by 100 from 1000, y14 is 2400 and sub is
  // 3/4 point, so x[11..13] are 2175, 2275, 2375.
  struct Shift {
    const char* what;
    int64_t y15, x14, x15;
  };
  const Shift rows[] = {
      {"rising step 500", 2900, 2775, 3275},
      {"falling step -500", 1900, 2025, 1525},
  };
  for (const Shift& r : rows) {
    std::vector<int64_t> c;
    for (int j = 0; j < 14; j++) c.push_back(1000 + 100 * j);
    c.push_back(2400);
    c.push_back(r.y15);
    const int64_t x[16] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2175, 2275, 2375, r.x14, r.x15};
    for (int p = -3; p <= 3; p++) {
      int16_t w0[16] = {}, w1[16] = {};
      w0[14] = 16;
      w1[14] = int16_t(p);
      BgEcd e;
      e.set_weights(w0, w1);
      e.cfg_word(2, 13, 0x00000114);
      e.group(group(c, 0xC0000000), &rec, &upd, &why);
      const BgEcd::Last& l = e.last();
      const int64_t read = x[p > 1 ? 15 : 14 + p];
      const std::string at = std::string(r.what) + ", p " + std::to_string(p);
      ck.expect(l.p == p, at + ": shift " + std::to_string(l.p));
      ck.expect(l.a == 16 * read && l.b == p * read, at + ": a " + std::to_string(int64_t(l.a)) + " b " +
                                                         std::to_string(int64_t(l.b)) + ", want the point " +
                                                         std::to_string(read));
      if (p >= 1) ck.expect(l.x[15] == r.x15, at + ": x15");
    }
  }
  return ck.finish();
}
