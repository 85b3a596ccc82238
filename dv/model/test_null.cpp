// Nulling model against hand-worked cases of the null unit section

#include <string>

#include "bg_null.h"
#include "test_check.h"

namespace {

struct Three {
  BgCplx16 x[3];
};

Three three(int r0, int i0, int r1, int i1, int r2, int i2) {
  Three t;
  t.x[0].re = int16_t(r0);
  t.x[0].im = int16_t(i0);
  t.x[1].re = int16_t(r1);
  t.x[1].im = int16_t(i1);
  t.x[2].re = int16_t(r2);
  t.x[2].im = int16_t(i2);
  return t;
}

BgNullCfg settings(unsigned mode, unsigned b, unsigned min = 0) {
  BgNullCfg c;
  c.mode = mode;
  c.b = b;
  c.min = min;
  return c;
}

// Feeds samples m0 .. m1 of one constant value; returns the number of block ends and the last one
unsigned feed(BgNull& u, uint64_t m0, uint64_t m1, const Three& v, BgNullEnd* last = nullptr) {
  unsigned ends = 0;
  for (uint64_t m = m0; m <= m1; m++) {
    BgNullEnd e;
    if (u.sample(m, v.x, &e)) {
      ends++;
      if (last) *last = e;
    }
  }
  return ends;
}

std::string num(int64_t v) { return std::to_string(v); }

}  // namespace

int main() {
  Checker ck("model_null");
  const Three zero = three(0, 0, 0, 0, 0, 0);
  const Three tone = three(100, 0, 0, 100, 30, 40);

  // block alignment and settings taken at block ends
  {
    BgNull u(settings(1, 8));
    BgNullEnd e;
    ck.expect(feed(u, 100, 254, tone) == 0, "no block end before m 255");
    ck.expect(feed(u, 255, 255, tone, &e) == 1 && e.m_last == 255 && e.n == 156,
              "first block after reset ends at 255 with 156 samples");
    feed(u, 256, 299, tone);
    u.set_cfg(settings(1, 10));
    ck.expect(feed(u, 300, 511, tone, &e) == 1 && e.m_last == 511 && e.n == 256,
              "B written mid-block: the block still ends at 511");
    ck.expect(feed(u, 512, 1022, tone) == 0 && feed(u, 1023, 1023, tone, &e) == 1 && e.n == 512,
              "after an increase to 10 the next block ends at 1023, 512 samples");
    u.set_cfg(settings(1, 8));
    ck.expect(feed(u, 1024, 2047, tone, &e) == 1 && e.m_last == 2047,
              "B 8 written in a block of B 10 takes effect after 2047");
    ck.expect(feed(u, 2048, 2303, tone, &e) == 1 && e.m_last == 2303 && e.n == 256, "then blocks of 256");
    // index past 2^32: m_last keeps the low 32 bits
    BgNull w(settings(1, 8));
    const uint64_t base = (uint64_t(5) << 32) - 256;
    ck.expect(feed(w, base, base + 255, tone, &e) == 1 && e.m_last == 0xFFFFFFFFu, "m_last is the low 32 bits");
  }

  // covariance, block mean and the first matrix (diagonal 10,000, 10,000, 2,500)
  {
    BgNull u(settings(1, 8));
    BgNullEnd e;
    feed(u, 0, 255, tone, &e);
    const BgNullR want = {10000, 10000, 2500, 0, -10000, 3000, -4000, 4000, 3000};
    for (int i = 0; i < 9; i++) ck.expect(u.rs()[i] == want[i], "Rs[" + num(i) + "] " + num(u.rs()[i]));
    const BgNullAdj& a = e.adj;
    ck.expect(a.dl[0] == 10087 && a.dl[1] == 10087 && a.dl[2] == 2587 && a.sr == 0,
              "loading adds trace >> 8 = 87, no scaling");
    ck.expect(a.c[0] == 1095069 && a.c[1] == 1095069 && a.c[2] == 1747569, "adjugate diagonal");
    ck.expect(a.c[3] == 0 && a.c[4] == 870000 && a.c[5] == -261000 && a.c[6] == 348000 &&
                  a.c[7] == -348000 && a.c[8] == -261000,
              "adjugate off-diagonal");
    ck.expect(a.x == 1747569 && a.sm == 6 && !a.sat, "X 1,747,569, sm 6");
    const BgNullMat& m = e.mat;
    ck.expect(e.published && !m.ident && !m.sat && m.m_last == 255 && m.k == 4, "RUN publishes M with m_last and k");
    ck.expect(m.diag[0] == 17110 && m.diag[1] == 17110 && m.diag[2] == 27305, "M diagonal");
    ck.expect(m.off[0].re == 0 && m.off[0].im == 13593 && m.off[1].re == -4079 && m.off[1].im == 5437 &&
                  m.off[2].re == -5438 && m.off[2].im == -4079,
              "M off-diagonal, floor of negative parts");
    ck.expect(u.mat() == m && u.pub_count() == 1 && u.sat_count() == 0 && u.skip_count() == 0, "counts");
  }

  // a diagonal matrix, and the smoothing with A 2 (floor on a falling value)
  {
    BgNullR rs = {1000, 2000, 4000, 0, 0, 0, 0, 0, 0};
    BgNullAdj a = BgNull::adjugate(rs, 8);
    ck.expect(a.dl[0] == 1027 && a.dl[1] == 2027 && a.dl[2] == 4027 && a.sm == 8, "diagonal: loading 27, sm 8");
    ck.expect(a.diag[0] == 31885 && a.diag[1] == 16155 && a.diag[2] == 8131, "diagonal: M entries");
    BgNullCfg c = settings(1, 8);
    c.shift = 2;
    BgNull u(c);
    feed(u, 0, 255, three(100, 0, 0, 0, 0, 0));
    ck.expect(u.rs()[0] == 10000, "first block: Rs = Rb");
    feed(u, 256, 511, three(200, 0, 0, 0, 0, 0));
    ck.expect(u.rs()[0] == 17500, "Rs + ((40000 - 10000) >>> 2) = 17500, got " + num(u.rs()[0]));
    feed(u, 512, 767, three(1, 0, 0, 0, 0, 0));
    ck.expect(u.rs()[0] == 13125, "Rs + ((1 - 17500) >>> 2) = 13125, got " + num(u.rs()[0]));
    c.shift = 0;
    u.set_cfg(c);
    feed(u, 768, 1023, three(1, 0, 0, 0, 0, 0));
    ck.expect(u.rs()[0] == 9844, "A 0 written mid-block: the block under A 2 still smooths");
    feed(u, 1024, 1279, three(3, 0, 0, 0, 0, 0));
    ck.expect(u.rs()[0] == 9, "A 0 uses the last block alone");
  }

  // full-scale samples saturate Rb; the loaded matrix scales by sr 9
  {
    BgNull u(settings(1, 8));
    BgNullEnd e;
    feed(u, 0, 255, three(-32768, -32768, -32768, -32768, -32768, -32768), &e);
    ck.expect(e.rb_sat && e.sat && e.mat.sat && !e.mat.ident, "Rb clamp marks the block and the publication");
    ck.expect(u.rs()[0] == 2147483647 && u.rs()[3] == 2147483647 && u.rs()[4] == 0, "clamp32 to 2^31 - 1");
    ck.expect(e.adj.sr == 9 && e.adj.sm == 24 && e.adj.diag[0] == 24719 && e.adj.off[0].re == -12288,
              "sr 9, sm 24, M 24,719 and -12,288");
    ck.expect(u.sat_count() == 1, "sat count");
    // 32767 on every part stays below the clamp
    BgNull v(settings(1, 8));
    feed(v, 0, 255, three(32767, 32767, 32767, 32767, 32767, 32767), &e);
    ck.expect(!e.rb_sat && v.rs()[0] == 2147352578, "32767 full scale does not clamp");
  }

  // X <= 0: zero input and a matrix with negative correlations only
  {
    BgNull u(settings(1, 8));
    BgNullEnd e;
    feed(u, 0, 255, zero, &e);
    ck.expect(e.adj.x_low && e.sat && e.mat.sat && !e.mat.ident && e.mat.diag[0] == 16384 &&
                  e.mat.diag[2] == 16384 && e.mat.off[1] == BgCplx16(),
              "zero input: X 0, identity entries with sat");
    BgNull v(settings(1, 8));
    v.sample(0, three(1, 0, -1, 0, 0, 0).x);
    v.sample(1, three(1, 0, 0, 0, -1, 0).x);
    feed(v, 2, 255, zero, &e);
    v.sample(256, three(0, 0, 1, 0, -1, 0).x);
    feed(v, 257, 511, zero, &e);
    // Rs after two blocks with A 2: d 0, r01 = r02 = -1 (floor), then r12 -1 (floor of -1 >>> 2)
    ck.expect(v.rs()[3] == -1 && v.rs()[5] == -1 && v.rs()[7] == -1 && v.rs()[0] == 0,
              "Rs of negative correlations: " + num(v.rs()[3]) + " " + num(v.rs()[5]) + " " + num(v.rs()[7]));
    ck.expect(e.adj.x == -1 && e.adj.x_low && e.mat.sat, "X -1 is saturated");
  }

  // skip, MIN taken at block ends
  {
    BgNull u(settings(1, 8, 128));
    BgNullEnd e;
    feed(u, 200, 255, tone, &e);
    ck.expect(e.skipped && !e.published && u.skip_count() == 1 && u.pub_count() == 0 && u.mat().ident,
              "56 samples under MIN 128: skipped, nothing published");
    ck.expect(!u.rs_valid() && !u.exp_valid(), "a skipped block leaves Rs and the exponents");
    u.set_cfg(settings(1, 8, 300));
    feed(u, 256, 511, tone, &e);
    ck.expect(!e.skipped && e.published, "MIN 300 written mid-block applies from the next block");
    feed(u, 512, 767, tone, &e);
    ck.expect(e.skipped && u.skip_count() == 2, "MIN 300 above a block of 256");
    BgNullCfg off = settings(0, 8, 300);
    off.k = 7;
    u.set_cfg(off);
    feed(u, 768, 1023, tone, &e);
    feed(u, 1024, 1279, tone, &e);
    ck.expect(e.skipped && e.published && e.mat == BgNullMat{true, false, 1279, 7, {16384, 16384, 16384}, {}} &&
                  u.pub_count() == 2 && u.skip_count() == 4,
              "OFF publishes the identity marker at a skipped block");
    BgNullCfg run = settings(1, 8, 0);
    u.set_cfg(run);
    feed(u, 1280, 1535, tone, &e);
    feed(u, 1536, 1791, tone, &e);
    const BgNullMat held = e.mat;
    BgNullCfg hold = settings(2, 8, 300);
    hold.k = 11;
    u.set_cfg(hold);
    feed(u, 1792, 2047, tone, &e);
    const BgNullR rs = u.rs();
    const int sm = u.sm();
    feed(u, 2048, 2303, three(5, 0, 0, 0, 0, 0), &e);
    BgNullMat want = held;
    want.m_last = 2303;
    want.k = 11;
    ck.expect(e.skipped && e.published && e.mat == want && !e.sat, "HOLD republishes at a skipped block");
    ck.expect(u.rs() == rs && u.sm() == sm, "a skipped block leaves Rs and the exponents");
  }

  // modes
  {
    BgNull u(settings(2, 8));
    BgNullEnd e;
    feed(u, 0, 255, tone, &e);
    ck.expect(e.published && e.mat.ident && !e.mat.sat && e.mat.m_last == 255 && e.mat.diag[1] == 16384,
              "HOLD after reset publishes the identity marker");
    ck.expect(e.adj.diag[2] == 27305 && u.sm() == 6, "the estimate runs in HOLD");
    u.set_cfg(settings(1, 8));
    feed(u, 256, 511, tone, &e);
    ck.expect(e.mat.ident, "RUN written in a HOLD block: the block still holds");
    feed(u, 512, 767, tone, &e);
    ck.expect(!e.mat.ident && e.mat.diag[2] == 27305, "first RUN block publishes the running estimate");
    BgNullCfg hold = settings(2, 8);
    hold.k = 9;
    u.set_cfg(hold);
    feed(u, 768, 1023, tone, &e);
    feed(u, 1024, 1279, three(-32768, -32768, -32768, -32768, -32768, -32768), &e);
    ck.expect(!e.mat.ident && e.mat.diag[2] == 27305 && e.mat.m_last == 1279 && e.mat.k == 9 && !e.mat.sat,
              "HOLD republishes the last matrix with the new m_last and k");
    ck.expect(e.sat && u.sat_count() == 1, "HOLD: a saturated estimate pulses sat_evt all the same");
    u.set_cfg(settings(0, 8));
    feed(u, 1280, 1535, tone, &e);
    feed(u, 1536, 1791, tone, &e);
    ck.expect(e.mat == BgNullMat{true, false, 1791, 4, {16384, 16384, 16384}, {}}, "OFF: identity marker");
    ck.expect(u.pub_count() == 7, "one publication per block");
    u.set_cfg(settings(3, 8));
    feed(u, 1792, 2047, tone, &e);
    feed(u, 2048, 2303, tone, &e);
    ck.expect(e.published && e.mat == BgNullMat{true, false, 2303, 4, {16384, 16384, 16384}, {}},
              "mode 3 acts as OFF");
  }

  // gate
  {
    BgNullCfg c = settings(1, 16);
    c.gate_en = true;
    c.thresh = 1;
    c.tail = 10;
    BgNull u(c);
    // m 1000: lo 3945, hi 3948
    u.gate(3, 3949, 5000, 257);
    u.sample(1000, tone.x);
    ck.expect(u.waiting() == 1 && !u.last_excluded(), "first 3949 is after hi 3948");
    u.sample(1001, tone.x);
    ck.expect(u.waiting() == 0 && u.gate_e() == 5010 && u.last_excluded(), "strong entry: E = 5000 + 10");
    feed(u, 1002, 1266, tone);
    ck.expect(u.last_excluded() && u.excluded_count() == 266, "excluded while lo <= E");
    u.sample(1267, tone.x);
    ck.expect(!u.last_excluded(), "lo 5013 is past E");
    u.gate(4, 5100, 9000, 256);
    u.gate(5, 5104, 5300, 300);
    u.gate(6, 5108, 5200, 300);
    feed(u, 1289, 1291, tone);
    ck.expect(u.waiting() == 0 && u.gate_e() == 5310, "P 256 is not strong, a shorter last leaves E");
    ck.expect(u.last_excluded() && u.count() == 2 && u.excluded_count() == 269, "samples taken and left out");
    // every compare is modular: E across the 2^32 wrap
    BgNull w(c);
    const uint64_t m = (uint64_t(1) << 30) - 2;  // lo 2^32 - 63
    w.gate(0, uint32_t(4 * m) - 60, 20, 1000);
    w.sample(m, tone.x);
    ck.expect(w.gate_e() == 30 && w.last_excluded(), "E past the wrap excludes");
    feed(w, m + 1, m + 23, tone);
    ck.expect(w.last_excluded() && (uint32_t(4 * (m + 23)) - 55) == 29, "lo 29 <= E 30");
    w.sample(m + 24, tone.x);
    ck.expect(!w.last_excluded(), "lo 33 is past E");
    // GATE_EN 0 written: entries leaving the FIFO later are weak, E stays
    BgNullCfg off = c;
    off.gate_en = false;
    BgNull g(c);
    g.gate(0, 3940, 4100, 1000);
    g.sample(1000, tone.x);
    g.set_cfg(off);
    g.gate(0, 4200, 4500, 1000);
    feed(g, 1001, 1065, tone);
    ck.expect(g.gate_e() == 4510, "GATE_EN 0 written mid-block: the block under GATE_EN 1 still sets E");
    feed(g, 1066, 65535, tone);
    g.gate(0, 4 * 65537, 4 * 65537 + 1000, 1000);
    feed(g, 65536, 65560, tone);
    ck.expect(g.gate_e() == 4510 && g.waiting() == 0 && !g.last_excluded(),
              "GATE_EN 0 from the block end: later entries are weak");
    // THRESH 0 with GATE_EN: any power above zero is strong
    BgNullCfg t0 = c;
    t0.thresh = 0;
    t0.tail = 0;
    BgNull h(t0);
    h.gate(0, 3940, 3950, 0);
    h.sample(1000, tone.x);
    ck.expect(!h.gate_strong_seen(), "P 0 is not above 0");
    h.gate(0, 3944, 3950, 1);
    h.sample(1001, tone.x);
    ck.expect(h.gate_strong_seen() && h.gate_e() == 3950 && h.last_excluded(), "P 1 is strong, lo 3949 <= E 3950");
    h.sample(1002, tone.x);
    ck.expect(!h.last_excluded(), "lo 3953 is past E");
  }

  // two waiting entries per slot, a third merges them (null unit section, gate)
  {
    BgNullCfg c = settings(1, 16);
    c.thresh = 1;
    c.tail = 10;
    // the section's example: [1000, 1255] and [1320, 1575], then [1640, 1895]
    BgNull u(c);
    u.gate(7, 1000, 1255, 300);
    u.gate(7, 1320, 1575, 300);
    ck.expect(u.waiting(7) == 2 && u.merge_count() == 0, "two entries wait without a merge");
    u.gate(7, 1640, 1895, 300);
    ck.expect(u.waiting(7) == 2 && u.merge_count() == 1, "a third merges the two before it");
    u.sample(262, tone.x);  // hi 996
    ck.expect(u.waiting(7) == 2 && !u.gate_strong_seen(), "the merged entry waits for the older first");
    u.sample(263, tone.x);  // hi 1000
    ck.expect(u.waiting(7) == 1 && u.last_removed() == 1 && u.gate_e() == 1585,
              "[1000, 1575] leaves at the older one's sample: E = 1575 + 10");
    feed(u, 264, 409, tone);  // hi 1584
    ck.expect(u.waiting(7) == 1 && u.last_excluded(), "the newest waits, lo 1581 <= E");
    u.sample(410, tone.x);  // hi 1588, lo 1585
    ck.expect(u.last_excluded(), "lo 1585 <= E 1585");
    feed(u, 411, 423, tone);  // hi 1640
    ck.expect(u.waiting(7) == 0 && u.gate_e() == 1905, "[1640, 1895] leaves at its own sample");
  }
  {
    BgNullCfg c = settings(1, 16);
    c.thresh = 1;
    c.tail = 0;
    // a newer last at or below the older one's keeps the older last; the larger power is kept
    BgNull u(c);
    u.gate(2, 2000, 3000, 200);
    u.gate(2, 2100, 2200, 300);
    u.gate(2, 2400, 2500, 0);
    feed(u, 513, 513, tone);  // hi 2000
    ck.expect(u.last_removed() == 1 && u.gate_strong_seen() && u.gate_e() == 3000,
              "merged [2000, 3000] with P 300 is strong, E 3000");
    BgNull v(c);
    v.gate(2, 2000, 3000, 200);
    v.gate(2, 2100, 3000, 100);
    v.gate(2, 2400, 2500, 0);
    feed(v, 513, 513, tone);
    ck.expect(v.last_removed() == 1 && !v.gate_strong_seen(), "merged P 200 is not strong at THRESH 1");
    // the later last across the 2^32 wrap
    BgNull w(c);
    w.gate(3, 0xFFFFFF00u, 0xFFFFFFF0u, 1000);
    w.gate(3, 0xFFFFFF80u, 0x10u, 1000);
    w.gate(3, 0x40u, 0x100u, 1000);
    w.sample((uint64_t(1) << 30) - 1, tone.x);  // hi 2^32 - 48
    ck.expect(w.last_removed() == 1 && w.gate_e() == 0x10u, "newer last 0x10 past the wrap is the later one");
  }
  {
    // an interval that starts before its slot's newest entry (a restart) joins every entry of the
    // slot: the section's example [5000, 5255] and then [4700, 4955] leave [4700, 5255]
    BgNullCfg c = settings(1, 16);
    c.thresh = 1;
    c.tail = 10;
    BgNull u(c);
    u.gate(9, 5000, 5255, 300);
    u.gate(9, 4700, 4955, 0);
    ck.expect(u.waiting(9) == 1 && u.join_count() == 1 && u.merge_count() == 0, "one entry after the join");
    u.sample(1188, tone.x);  // hi 4700
    ck.expect(u.waiting(9) == 0 && u.gate_e() == 5265, "[4700, 5255] with P 300 leaves at 4700: E = 5265");
    // two waiting and an earlier third: all three into one, with the earliest first and latest last
    BgNull v(c);
    v.gate(9, 1000, 1255, 0);
    v.gate(9, 1320, 1575, 0);
    v.gate(9, 900, 1000, 300);
    ck.expect(v.waiting(9) == 1 && v.join_count() == 1 && v.merge_count() == 0, "three joined into one");
    v.sample(238, tone.x);  // hi 900
    ck.expect(v.waiting(9) == 0 && v.gate_e() == 1585, "[900, 1575] leaves at 900: E = 1585");
    // a first equal to the newest entry's is in order: no join
    BgNull w(c);
    w.gate(9, 1000, 1255, 300);
    w.gate(9, 1000, 1100, 300);
    ck.expect(w.waiting(9) == 2 && w.join_count() == 0, "an equal first waits behind");
  }
  {
    // every slot's entries leave on their own: no slot waits behind another's entry
    BgNullCfg c = settings(1, 16);
    c.thresh = 1;
    c.tail = 10;
    BgNull u(c);
    u.gate(0, 50000, 50100, 1000);
    u.gate(1, 3949, 4000, 1000);
    u.sample(1001, tone.x);  // hi 3952
    ck.expect(u.waiting(0) == 1 && u.waiting(1) == 0 && u.gate_e() == 4010, "slot 1 leaves before slot 0");
    // 32 slots with a third interval each: nothing dropped, 64 wait, one sample removes all
    BgNull f(c);
    for (unsigned k = 0; k < 3; k++)
      for (unsigned slot = 0; slot < 32; slot++) f.gate(slot, 100000 + 320 * k + slot, 100255 + 320 * k + slot, 1000);
    ck.expect(f.waiting() == 64 && f.merge_count() == 32, "64 entries wait, 32 merges, none dropped");
    f.sample(25172, tone.x);  // hi 100636
    ck.expect(f.waiting() == 32 && f.last_removed() == 32 && f.gate_e() == 100255 + 320 + 31 + 10,
              "the 32 merged entries leave together");
    f.sample(25260, tone.x);  // hi 100988
    ck.expect(f.waiting() == 0 && f.last_removed() == 32, "the newest entries follow");
  }

  // reset in mid-block
  {
    BgNull u(settings(1, 8));
    BgNullEnd e;
    feed(u, 0, 255, tone, &e);
    feed(u, 256, 400, tone);
    u.gate(0, 4 * 420, 4 * 430, 1 << 20);
    u.reset(settings(1, 8, 10));
    ck.expect(u.mat().ident && u.mat().m_last == 0 && u.count() == 0 && !u.rs_valid() && u.waiting() == 0,
              "reset clears the estimate, the waiting gate entries and mat_o");
    feed(u, 401, 511, three(200, 0, 0, 0, 0, 0), &e);
    ck.expect(e.n == 111 && u.rs()[0] == (int64_t(111) * 40000 >> 8) && u.rs()[1] == 0,
              "first block after reset: Rs = Rb of 111 samples");
  }

  // hand checks above the C++ of the model
  ck.expect(BgNull::le(0xFFFFFFF0u, 5) && !BgNull::le(5, 0xFFFFFFF0u) && BgNull::lt(1, 2) && !BgNull::lt(2, 2),
            "modular compares");
  return ck.finish();
}
