// Adaptive nulling unit of the reference model (null unit section)

#include "bg_null.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace {
inline int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
inline __int128 shift_right(__int128 x, int s) { return s >= 0 ? x >> s : x * ((__int128)1 << -s); }
constexpr uint32_t kFeDelay = 55;  // BG_FE_DELAY_Q4 / 16
constexpr int64_t kSumLimit = int64_t(1) << 48;  // 49-bit signed block sums
}  // namespace

void BgNull::reset(const BgNullCfg& c) {
  cfg_ = next_ = c;
  sum_.fill(0);
  rs_.fill(0);
  n_ = 0;
  first_ = true;
  exp_valid_ = false;
  published_ = false;
  sm_ = 0;
  sr_ = 0;
  pub_ = identity_marker();
  for (auto& q : wait_) q.clear();
  e_ = 0;
  strong_seen_ = false;
  excluded_ = false;
  removed_ = 0;
}

unsigned BgNull::waiting() const {
  unsigned n = 0;
  for (const auto& q : wait_) n += unsigned(q.size());
  return n;
}

void BgNull::gate(unsigned slot, uint32_t first, uint32_t last, uint64_t power) {
  auto& q = wait_[slot & 31];
  power &= (uint64_t(1) << 33) - 1;
  if (!q.empty() && lt(first, q.back().first)) {
    // out of the slot's order (a restart): one entry with the earliest first, the latest last and
    // the largest power
    Gate j{slot & 31, first, last, power};
    for (const Gate& e : q) {
      if (lt(e.first, j.first)) j.first = e.first;
      if (lt(j.last, e.last)) j.last = e.last;
      j.power = std::max(j.power, e.power);
    }
    q.clear();
    q.push_back(j);
    joins_++;
    return;
  }
  if (q.size() >= kPerSlot) {
    // merge: the older one's first, the later last, the larger power
    Gate& older = q[0];
    const Gate& newer = q[1];
    if (!le(newer.last, older.last)) older.last = newer.last;
    older.power = std::max(older.power, newer.power);
    q.pop_back();
    merges_++;
  }
  q.push_back(Gate{slot & 31, first, last, power});
}

bool BgNull::sample(uint64_t m, const BgCplx16 x[3], BgNullEnd* end) {
  // gate: waiting entries that started by this sample leave, one per scan cycle, the older entry
  // of the lowest-numbered slot that qualifies first
  const uint32_t lo = uint32_t(4 * m) - kFeDelay;
  const uint32_t hi = lo + 3;
  removed_ = 0;
  for (;;) {
    unsigned s = 0;
    while (s < 32 && (wait_[s].empty() || !le(wait_[s].front().first, hi))) s++;
    if (s == 32) break;
    const Gate g = wait_[s].front();
    wait_[s].pop_front();
    removed_++;
    const bool strong = cfg_.gate_en && g.power > uint64_t(cfg_.thresh & 0xFFFF) * 256;
    if (!strong) continue;
    const uint32_t y = g.last + (cfg_.tail & 0xFFF);
    if (!strong_seen_ || lt(e_, y)) e_ = y;
    strong_seen_ = true;
  }
  excluded_ = strong_seen_ && le(lo, e_);

  if (excluded_) {
    excl_++;
  } else {
    int64_t re[3], im[3];
    for (int c = 0; c < 3; c++) {
      re[c] = x[c].re;
      im[c] = x[c].im;
    }
    for (int c = 0; c < 3; c++) sum_[c] += re[c] * re[c] + im[c] * im[c];
    const int pairs[3][2] = {{0, 1}, {0, 2}, {1, 2}};
    for (int p = 0; p < 3; p++) {
      const int i = pairs[p][0], j = pairs[p][1];
      sum_[3 + 2 * p] += re[i] * re[j] + im[i] * im[j];
      sum_[4 + 2 * p] += im[i] * re[j] - re[i] * im[j];
    }
    for (int64_t s : sum_) {
      if (s >= kSumLimit || s < -kSumLimit) {
        fprintf(stderr, "bg_null model: block sum past 49 bits\n");
        abort();
      }
    }
    n_++;
  }

  const uint64_t mask = (uint64_t(1) << cfg_.b) - 1;
  if (((m + 1) & mask) != 0) return false;
  BgNullEnd local;
  block_end(m, end ? end : &local);
  cfg_ = next_;
  return true;
}

void BgNull::block_end(uint64_t m, BgNullEnd* e) {
  *e = BgNullEnd();
  e->m_last = uint32_t(m);
  e->n = n_;
  const unsigned b = cfg_.b;
  const BgNullR s = sum_;
  sum_.fill(0);
  n_ = 0;

  if (e->n < cfg_.min) {
    // RUN publishes nothing, OFF and HOLD publish as usual
    e->skipped = true;
    skips_++;
    if ((cfg_.mode & 3) != 1) publish(identity_or_held(), e);
    return;
  }

  // block mean and smoothing
  BgNullR rb;
  for (int i = 0; i < 9; i++) {
    const int64_t mean = s[i] >> b;
    rb[i] = clamp32(mean);
    if (rb[i] != mean) e->rb_sat = true;
  }
  if (first_) {
    rs_ = rb;
    first_ = false;
  } else {
    for (int i = 0; i < 9; i++) rs_[i] = rs_[i] + ((rb[i] - rs_[i]) >> cfg_.shift);
  }

  e->adj = adjugate(rs_, cfg_.l);
  sm_ = e->adj.sm;
  sr_ = e->adj.sr;
  exp_valid_ = true;
  e->sat = e->rb_sat || e->adj.sat;
  if (e->sat) sats_++;

  BgNullMat mat = identity_or_held();
  if ((cfg_.mode & 3) == 1) {
    mat.ident = false;
    mat.sat = e->sat;
    for (int i = 0; i < 3; i++) {
      mat.diag[i] = e->adj.diag[i];
      mat.off[i] = e->adj.off[i];
    }
  }
  publish(mat, e);
}

BgNullMat BgNull::identity_or_held() const {
  // HOLD repeats the last publication; OFF, and 3, which the register refuses, give the marker
  return (cfg_.mode & 3) == 2 ? pub_ : identity_marker();
}

void BgNull::publish(BgNullMat mat, BgNullEnd* e) {
  mat.m_last = e->m_last;
  mat.k = cfg_.k & 15;
  e->published = true;
  e->mat = mat;
  pub_ = mat;
  published_ = true;
  pubs_++;
}

int64_t BgNull::clamp32(int64_t v) { return clamp(v, -(int64_t(1) << 31), (int64_t(1) << 31) - 1); }

BgNullAdj BgNull::adjugate(const BgNullR& rs, unsigned l) {
  BgNullAdj a;

  // loading and scaling
  const int64_t t = rs[0] + rs[1] + rs[2];
  for (int c = 0; c < 3; c++) a.dl[c] = rs[c] + (t >> l);
  while (true) {
    bool fits = true;
    for (int c = 0; c < 3; c++)
      if ((a.dl[c] >> a.sr) >= (int64_t(1) << 23)) fits = false;
    if (fits) break;
    a.sr++;
  }
  for (int c = 0; c < 3; c++) a.d[c] = a.dl[c] >> a.sr;
  for (int i = 0; i < 6; i++) {
    const int64_t v = rs[3 + i] >> a.sr;
    // a clamp of Z does not mark saturation
    a.z[i] = clamp(v, -(int64_t(1) << 23), (int64_t(1) << 23) - 1);
  }

  // adjugate
  const int64_t d0 = a.d[0], d1 = a.d[1], d2 = a.d[2];
  const int64_t r01 = a.z[0], i01 = a.z[1], r02 = a.z[2], i02 = a.z[3], r12 = a.z[4], i12 = a.z[5];
  a.c[0] = d1 * d2 - (r12 * r12 + i12 * i12);
  a.c[1] = d0 * d2 - (r02 * r02 + i02 * i02);
  a.c[2] = d0 * d1 - (r01 * r01 + i01 * i01);
  // C01 = Z02 conj(Z12) - D2 Z01
  a.c[3] = (r02 * r12 + i02 * i12) - d2 * r01;
  a.c[4] = (i02 * r12 - r02 * i12) - d2 * i01;
  // C02 = Z01 Z12 - D1 Z02
  a.c[5] = (r01 * r12 - i01 * i12) - d1 * r02;
  a.c[6] = (r01 * i12 + i01 * r12) - d1 * i02;
  // C12 = Z02 conj(Z01) - D0 Z12
  a.c[7] = (r02 * r01 + i02 * i01) - d0 * r12;
  a.c[8] = (i02 * r01 - r02 * i01) - d0 * i12;

  // normalization
  a.x = a.c[0];
  if (a.c[1] > a.x) a.x = a.c[1];
  if (a.c[2] > a.x) a.x = a.c[2];
  if (a.x <= 0) {
    a.x_low = true;
    a.sat = true;
    a.sm = 0;
    for (int c = 0; c < 3; c++) {
      a.diag[c] = 16384;
      a.off[c] = BgCplx16();
    }
    return a;
  }
  a.sm = (63 - __builtin_clzll(uint64_t(a.x))) - 14;
  for (int c = 0; c < 3; c++) {
    const __int128 v = shift_right(a.c[c], a.sm);
    const __int128 w = v < 0 ? 0 : (v > 32767 ? 32767 : v);
    if (w != v) a.sat = true;
    a.diag[c] = uint16_t(w);
  }
  for (int i = 0; i < 6; i++) {
    const __int128 v = shift_right(a.c[3 + i], a.sm);
    const __int128 w = v < -32768 ? -32768 : (v > 32767 ? 32767 : v);
    if (w != v) a.sat = true;
    int16_t& part = (i & 1) ? a.off[i / 2].im : a.off[i / 2].re;
    part = int16_t(w);
  }
  return a;
}
