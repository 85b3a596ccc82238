// Acquisition model against hand-worked folds, energies, peaks and handoff projections

#include <string>
#include <vector>

#include "bg_model.h"
#include "test_check.h"

namespace {

BgAcqCfg base_cfg() {
  BgAcqCfg c;
  c.mode = 2;  // 4 taps
  c.gri = 1001;
  c.gri_frac = 0;
  c.folds = 16;
  c.pulses = 1;
  c.spacing = 1000;
  c.code_ma = 0;
  c.code_mb = 0;
  c.code_sa = 0;
  c.code_sb = 1;
  c.taps[0] = 4096;  // re 4096, im 0
  return c;
}

// beats of one accumulation: an impulse of `amp` at the start of every fold interval, ceil(f L) beats
// after the first beat, with L = gri / 8 (exact rational arithmetic, independent of the model's phase)
std::vector<int16_t> impulses(uint32_t gri, uint32_t frac, unsigned folds, int16_t amp, unsigned total) {
  std::vector<int16_t> v(total, 0);
  const unsigned __int128 l32 = ((unsigned __int128)gri << 32 | frac);  // 8 L in 2^-32
  for (unsigned f = 0; f < folds; f++) {
    unsigned __int128 num = l32 * f, den = (unsigned __int128)8 << 32;
    unsigned pos = unsigned((num + den - 1) / den);
    if (pos < total) v[pos] = amp;
  }
  return v;
}

}  // namespace

int main() {
  Checker ck("model_acq");

  // start checks: 120 < G <= 8 x depth, (P - 1) x S < G
  {
    BgAcq a(1024);
    BgAcqCfg c = base_cfg();
    c.gri = 120;
    ck.expect(!a.start(c) && a.err_depth(), "GRI 120 refused");
    c.gri_frac = 1;
    ck.expect(a.start(c) && !a.err_depth(), "GRI 120 + 2^-32 accepted, settings error cleared");
    c.gri = 8192;
    c.gri_frac = 0;
    ck.expect(a.start(c), "GRI 8 x 1,024 accepted");
    c.gri_frac = 1;
    ck.expect(!a.start(c), "one fraction LSB above refused");
    c = base_cfg();
    c.pulses = 2;
    c.spacing = 1001;
    ck.expect(!a.start(c), "(P - 1) x S = G refused");
    c.spacing = 1000;
    ck.expect(a.start(c), "(P - 1) x S below G accepted");
    c.pulses = 0;
    c.spacing = 60000;
    ck.expect(a.start(c), "0 pulses act as 1");
  }

  // impulses at every interval start of a fractional fold (L = 125.125): all land in entry 0, and the
  // energy shows at offset 0 (A pulse) and Lc - 63 = 63 (B pulse, d = round(1001 / 16) = 63)
  BgAcq a(1024);
  const BgAcqCfg c = base_cfg();
  {
    // garbage accumulation of another GRI first, restarted: write on first reach keeps it out
    BgAcqCfg g = c;
    g.gri = 1500;
    a.start(g);
    for (unsigned k = 0; k < 700; k++) a.beat(k, {int16_t(k * 97 % 3000), int16_t(-int(k))}, {500, 500});
    ck.expect(a.start(c), "restart");
    const unsigned total = 2003;  // 16 intervals of 125.125 entries is 2,002 beats
    std::vector<int16_t> v = impulses(1001, 0, 16, 1000, total);
    bool launched = false;
    unsigned at = 0;
    for (unsigned k = 0; k < total; k++) {
      bool l = a.beat(700 + k, {v[k], 0}, {0, 0});
      if (l && !launched) at = k;
      launched = launched || l;
    }
    ck.expect(launched && at == 2001, "pass starts after 2,002 beats (ceil(16 x 125.125)): " + std::to_string(at));
    ck.expect(a.pass() == 1 && a.pass_pending() && !a.done(), "pass 1 running, table not written yet");
    a.finish_pass();
    const BgAcqTable& t = a.table();
    ck.expect(a.done() && t.pass == 1 && t.gri == 1001 && t.origin == 16 * 700 - 43, "table pass, GRI, origin");
    // x = 16 x 1000 >> 4 = 1000; y = 4,096,000; z = 16,000; C >> 2 = +-4,000; E = 16,000,000
    const BgAcqPeak want[4] = {{true, false, 0, 16000000}, {true, true, 0, 16000000}, {true, false, 63, 16000000},
                               {true, true, 63, 16000000}};
    bool ok = true;
    for (int i = 0; i < 4; i++) {
      const BgAcqPeak& p = t.peaks[i];
      if (p.valid != want[i].valid || p.code_set != want[i].code_set || p.offset != want[i].offset ||
          p.energy != want[i].energy)
        ok = false;
    }
    for (int i = 4; i < 8; i++) ok = ok && !t.peaks[i].valid;
    ck.expect(ok, "four equal peaks ordered by offset then code set, the rest invalid");
  }

  // handoff projection: I = 2 x 1001 = 2002 samples, base = origin + 16 o
  {
    const uint64_t origin = 16 * 700 - 43;  // 11,157
    BgHandoffAnswer h = a.handoff(1, 2, 2000, 50000);
    // offset 63: base 12,165; target 52,000; k = ceil(39,835 / 2,002) = 20; start 52,205
    ck.expect(h.ok && h.start_int == origin + 16 * 63 + 20 * 2002 && h.start_frac == 0, "start 52,205: " +
                                                                                          std::to_string(h.start_int));
    ck.expect(h.code_a == 0 && h.code_b == 0, "master code set");
    BgHandoffAnswer s = a.handoff(1, 1, 2000, 50000);
    ck.expect(s.ok && s.code_a == 0 && s.code_b == 1 && s.start_int == origin + 20 * 2002 + 2002,
              "secondary peak at offset 0: codes of the secondary set");
    // landing exactly on the target
    BgHandoffAnswer e = a.handoff(1, 0, uint32_t(origin + 5 * 2002 - 10000), 10000);
    ck.expect(e.ok && e.start_int == origin + 5 * 2002, "start exactly at now + lead");
    ck.expect(!a.handoff(2, 0, 2000, 50000).ok, "stale pass refused");
    ck.expect(!a.handoff(1, 4, 2000, 50000).ok, "empty peak refused");
  }

  // an accumulation from beat 0: origin 2^64 - 43, and projections counted modulo 2^64 from the
  // first start within 2^63 samples of now + lead (GRI 208, I = 416, impulses at entry 0 put the A
  // peak at offset 0 and the B pulse's at 26 - 13 = 13)
  {
    BgAcq z(1024);
    BgAcqCfg c0 = base_cfg();
    c0.gri = 208;
    ck.expect(z.start(c0), "GRI 208 accepted");
    std::vector<int16_t> v = impulses(208, 0, 16, 1000, 416);
    for (unsigned k = 0; k < 416; k++) z.beat(k, {v[k], 0}, {0, 0});
    z.finish_pass();
    const BgAcqTable& t = z.table();
    ck.expect(z.done() && t.origin == ~uint64_t(42), "origin of beat 0 reads 2^64 - 43");
    ck.expect(t.peaks[0].valid && t.peaks[0].offset == 0 && !t.peaks[0].code_set && t.peaks[2].offset == 13,
              "peaks at offsets 0 and 13");
    // the section's example: now + lead 9,500, start -43 + 23 x 416 = 9,525
    BgHandoffAnswer h = z.handoff(1, 0, 2200, 7300);
    ck.expect(h.ok && h.divide && h.start_int == 9525 && h.start_frac == 0, "start 9,525: " + std::to_string(h.start_int));
    // now + lead 0: D = 43 > 0, remainder 43, start 0 - 43 + 416 = 373
    h = z.handoff(1, 0, 0, 0);
    ck.expect(h.ok && h.divide && h.start_int == 373, "start 373 from D = 43: " + std::to_string(h.start_int));
    // exactly on the grid: now + lead = -43 + 5 x 416 = 2,037, remainder 0
    h = z.handoff(1, 0, 37, 2000);
    ck.expect(h.ok && h.divide && h.start_int == 2037 && h.start_frac == 0, "start exactly at now + lead");
    // first start 165 (offset 13) after now + lead 0: D = -165, answered without the division
    h = z.handoff(1, 2, 0, 0);
    ck.expect(h.ok && !h.divide && h.start_int == 165 && h.start_frac == 0, "first start answered, D < 0");
    // D = 0: the first start itself, without the division
    h = z.handoff(1, 2, 65, 100);
    ck.expect(h.ok && !h.divide && h.start_int == 165, "first start answered, D = 0");
    // first start 2^64 - 43 + 16 x 3 = 5, after now + lead 0 across the wrap
    BgAcq w(1024);
    c0.gri_frac = 0x40000000;  // 208.25: I = 416.5, Lc = 27, 417 beats
    w.start(c0);
    std::vector<int16_t> u = impulses(208, 0x40000000, 16, 1000, 417);
    for (unsigned k = 0; k < 417; k++) w.beat(k, {k >= 3 ? u[k - 3] : int16_t(0), 0}, {0, 0});
    w.finish_pass();
    const BgAcqTable& tw = w.table();
    ck.expect(tw.peaks[0].valid && tw.peaks[0].offset == 3, "peak at offset 3: " + std::to_string(tw.peaks[0].offset));
    h = w.handoff(1, 0, 0, 0);
    ck.expect(h.ok && !h.divide && h.start_int == 5 && h.start_frac == 0, "start 5 across the wrap");
    // fractional interval: D = 9,500 - 5 = 9,495, k = ceil(9,495 / 416.5) = 23, start 5 + 9,579.5
    h = w.handoff(1, 0, 2200, 7300);
    ck.expect(h.ok && h.divide && h.start_int == 9584 && h.start_frac == 0x80000000u,
              "start 9,584.5 on a fractional interval: " + std::to_string(h.start_int));
  }

  // frozen table: the next pass is discarded until a re-arm, and a refused handoff after the re-arm
  {
    for (unsigned k = 1; k < 2003; k++) a.beat(2702 + k, {0, 0}, {int16_t(k == 60 ? 2000 : 0), 0});
    a.finish_pass();
    ck.expect(a.pass() == 2 && a.table().pass == 1, "pass 2 discarded while the table is frozen");
    a.rearm();
    ck.expect(!a.done() && !a.handoff(1, 0, 2000, 50000).ok, "after re-arm: not done, handoff refused");
    for (unsigned k = 0; k < 2002; k++) a.beat(4705 + k, {0, 0}, {int16_t(k == 60 ? 2000 : 0), 0});
    a.finish_pass();
    ck.expect(a.done() && a.table().pass == 3 && a.table().peaks[0].valid, "pass 3 written after the re-arm");
  }

  // start while a pass runs: the pass never reaches the table
  {
    BgAcq b(1024);
    b.start(c);
    for (unsigned k = 0; k < 2002; k++) b.beat(k, {int16_t(k == 0 ? 100 : 0), 0}, {0, 0});
    ck.expect(b.pass_pending(), "pass running");
    b.start(c);
    b.finish_pass();
    ck.expect(!b.done() && b.table().pass == 0 && b.pass() == 1, "restart aborted the pass; table unchanged");
  }

  // two pulses, SUM16: fold delay of pulse 1 is round(S / 16); code signs
  {
    BgAcqCfg c2 = base_cfg();
    c2.mode = 0;
    c2.pulses = 2;
    c2.spacing = 1000;  // d = floor((1000 x 2^32 + 2^35) / 2^36) = floor(62.5 + 0.5) = 63
    c2.gri = 5000;      // L = 625, B pulses at d = 313 and 375
    c2.code_ma = 2;     // A pulse 1 negative for the master hypothesis
    for (int k = 0; k < 16; k++) c2.taps[k] = 0;
    c2.taps[0] = 256;
    std::vector<BgCplx64> b0(625), b1(625);
    b0[100].re = 16 * 64;  // x = 64 after the shift by 4
    std::vector<uint64_t> e0, e1;
    BgAcq::energies(c2, 625, 16, b0, b1, &e0, &e1);
    // z = 64 x 256 >> 8 = 64; C = +-64; (C >> 2)^2 = 256 at o = 100 - d for each pulse
    ck.expect(e0[100] == 256 && e0[37] == 256 && e0[100 - 313 + 625] == 256 && e0[100 - 375 + 625] == 256,
              "energy at the four pulse positions");
    ck.expect(e0[38] == 0 && e1[100] == 256, "elsewhere zero; secondary hypothesis alike");
  }
  return ck.finish();
}
