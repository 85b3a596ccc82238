// Data-pulse demodulator of the reference model (data-pulse section)

#include <cmath>

#include "bg_model_units.h"

namespace {
inline int64_t rnd(__int128 x, unsigned s) {
  if (s == 0) return int64_t(x);
  return int64_t((x + ((__int128)1 << (s - 1))) >> s);
}
inline int64_t interp1(int64_t a, int64_t b, uint32_t u) {
  return a + int64_t((((__int128)(b - a)) * u + (1 << 15)) >> 16);
}
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline int32_t wrap16(int64_t v) { return int32_t(int16_t(uint16_t(uint64_t(v)))); }
unsigned bitlen(uint64_t x) { return x == 0 ? 0 : 64 - __builtin_clzll(x); }
}  // namespace

int32_t BgPpm::cos_table(unsigned n) {
  return int32_t(std::lround(32767.0 * std::cos(2.0 * M_PI * double(n & 1023) / 1024.0)));
}
int32_t BgPpm::sin_table(unsigned n) {
  return int32_t(std::lround(32767.0 * std::sin(2.0 * M_PI * double(n & 1023) / 1024.0)));
}

BgPpmResult BgPpm::measure(const BgPpmPulse& p, const BgPpmSettings& s) {
  BgPpmResult r;
  const unsigned noff = s.noff & 7;

  // references
  const uint32_t ref16 = uint32_t(rnd(p.ref_phase, 16)) & 0xFFFF;
  const uint32_t s16 = p.sub >> 16;

  // carrier phase at the tracking point
  const int64_t z_re = interp1(p.c[8].re, p.c[9].re, s16), z_im = interp1(p.c[8].im, p.c[9].im, s16);
  BgCordic cordic(32, 16, 14);
  BgCordicResult zc = cordic.vector(z_re, z_im);
  const uint32_t theta = zc.zero ? 0 : (zc.angle & 0xFFFF);
  r.theta = int32_t(theta);
  r.e = wrap16(int64_t(ref16) - int64_t(theta));

  // metrics at the nominal offsets
  int64_t oq[8];
  for (unsigned i = 0; i < 8; i++) {
    const int64_t o = s.offset[i];
    oq[i] = int64_t(((__int128)o * 6710886 + (1 << 17)) >> 18);
    const uint32_t a = uint32_t(int64_t(ref16) - oq[i]) & 0xFFFF;
    const int64_t pos = clamp(8 * 65536 + int64_t(s16) + 64 * o, 0, 15 * 65536 - 1);
    const unsigned k = unsigned(pos >> 16);
    const uint32_t u = uint32_t(pos & 0xFFFF);
    const int64_t zr = interp1(p.c[k].re, p.c[k + 1].re, u), zi = interp1(p.c[k].im, p.c[k + 1].im, u);
    const unsigned n = unsigned(rnd(a, 6)) & 1023;
    const __int128 x = (__int128)zr * cos_table(n) + (__int128)zi * sin_table(n);
    r.M[i] = rnd(x, 15);
  }

  // best offset and scaling
  unsigned b = 0;
  uint64_t mmax = 0;
  for (unsigned i = 0; i <= noff; i++) {
    if (r.M[i] > r.M[b]) b = i;
    const uint64_t mag = uint64_t(r.M[i] < 0 ? -r.M[i] : r.M[i]);
    if (mag > mmax) mmax = mag;
  }
  r.b = b;
  const int lb = int(bitlen(mmax)) - 11;
  r.E = lb > 0 ? unsigned(lb) : 0;
  for (unsigned i = 0; i < 8; i++) r.m[i] = i <= noff ? int32_t(clamp(rnd(r.M[i], r.E), -2048, 2047)) : 0;

  // time after the best offset
  const int32_t rr = wrap16(int64_t(r.e) - oq[b]);
  r.dt = int32_t(rnd((__int128)10 * rr, 4));
  return r;
}

BgRecord BgPpm::record(const BgPpmPulse& p, const BgPpmSettings& s, unsigned dropped) {
  const BgPpmResult r = measure(p, s);
  const uint64_t drop = dropped > 63 ? 63 : dropped;
  BgRecord rec;
  rec.beat[0] = 0x02 | (uint64_t(p.slot & 31) << 8) | (uint64_t(p.parity) << 13) | (uint64_t(p.seq) << 16) |
                (uint64_t(drop != 0) << 41) | (drop << 42) | (uint64_t(r.b) << 48) |
                (uint64_t(s.noff & 7) << 51) | (uint64_t(r.E & 31) << 54) | (uint64_t(p.pulse & 15) << 60);
  rec.beat[1] = uint64_t(p.ts.ns) | (uint64_t(uint32_t(p.ts.sec)) << 32);
  rec.beat[2] = uint64_t(uint16_t(r.e));
  for (unsigned i = 0; i < 4; i++) rec.beat[2] |= uint64_t(uint32_t(r.m[i]) & 0xFFF) << (16 + 12 * i);
  for (unsigned i = 4; i < 8; i++) rec.beat[3] |= uint64_t(uint32_t(r.m[i]) & 0xFFF) << (12 * (i - 4));
  rec.beat[3] |= uint64_t(uint16_t(r.dt)) << 48;
  return rec;
}
