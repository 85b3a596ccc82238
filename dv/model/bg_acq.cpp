// Acquisition unit of the reference model (acquisition section)

#include <algorithm>

#include "bg_model_null.h"
#include "bg_model_units.h"

namespace {
inline int64_t wrap22(int64_t v) { return int64_t(uint64_t(v) << 42) >> 42; }
inline int64_t sx16(uint32_t v) { return int64_t(int16_t(uint16_t(v))); }
}  // namespace

BgAcq::BgAcq(unsigned fold_depth) : depth_(fold_depth), mats_(new BgNullPair), acc_mat_(new BgNullMat) {
  for (auto& b : bank_)
    for (auto& l : b) l.assign(fold_depth, BgCplx64());
  reset();
}

void BgAcq::reset() {
  cfg_ = BgAcqCfg();
  folding_ = err_ = done_ = false;
  pass_ = 0;
  beats_ = 0;
  cur_ = 0;
  f_ = e_ = written_ = n_f_ = 0;
  phi_ = 0;
  first_ = true;
  table_ = BgAcqTable();
  pending_valid_ = false;
  mats_->reset();
  *acc_mat_ = bg_null_identity();
}

BgAcq::~BgAcq() {
  delete mats_;
  delete acc_mat_;
}

void BgAcq::publish(const BgNullMat& m) { mats_->publish(m); }
const BgNullMat& BgAcq::accumulation_matrix() const { return *acc_mat_; }

void BgAcq::null_fold(const BgNullMat& m, const BgCplx16 x[3], BgCplx16 z[2]) {
  for (unsigned k = 0; k < 2; k++) {
    int64_t re = 0, im = 0;
    for (unsigned j = 0; j < 3; j++) {
      int64_t mr, mi;
      bg_null_entry(m, k, j, &mr, &mi);
      re += mr * x[j].re - mi * x[j].im;
      im += mr * x[j].im + mi * x[j].re;
    }
    re = (re + (1 << 14)) >> 15;
    im = (im + (1 << 14)) >> 15;
    z[k].re = int16_t(re < -32768 ? -32768 : (re > 32767 ? 32767 : re));
    z[k].im = int16_t(im < -32768 ? -32768 : (im > 32767 ? 32767 : im));
  }
}

bool BgAcq::start(const BgAcqCfg& c) {
  const unsigned p = c.pulses == 0 ? 1 : (c.pulses > 16 ? 16 : c.pulses);
  const unsigned __int128 g32 = ((unsigned __int128)c.gri << 32) | c.gri_frac;
  const unsigned __int128 lim = (unsigned __int128)(8ull * depth_) << 32;
  bool bad = g32 <= ((unsigned __int128)120 << 32) || g32 > lim;
  if (!bad && ((unsigned __int128)(uint64_t(p - 1) * c.spacing) << 32) >= g32) bad = true;
  if (bad) {
    err_ = true;
    return false;
  }
  err_ = false;
  cfg_ = c;
  cfg_.pulses = p;
  folds_ = c.folds < 16 ? 16 : (c.folds > 64 ? 64 : c.folds);
  lint_ = c.gri >> 3;
  lfrac_ = (uint64_t(c.gri & 7) << 32) | c.gri_frac;
  lc_ = lint_ + (lfrac_ ? 1 : 0);
  // a pass in progress is aborted without reaching the table
  pending_valid_ = false;
  folding_ = true;
  begin_accumulation();
  return true;
}

void BgAcq::stop() {
  folding_ = false;
  pending_valid_ = false;
}

void BgAcq::rearm() { done_ = false; }

void BgAcq::begin_accumulation() {
  f_ = 0;
  e_ = 0;
  written_ = 0;
  phi_ = 0;
  n_f_ = lc_;
  first_ = true;
}

bool BgAcq::beat(uint64_t m, BgCplx16 l0, BgCplx16 l1, BgCplx16 l2) {
  beats_++;
  if (!folding_) return false;
  if (first_) {
    origin_ = 16 * m - 43;
    first_ = false;
    *acc_mat_ = mats_->choose(4 * uint32_t(m) - 64);
  }
  BgCplx16 in[2] = {l0, l1};
  if (!acc_mat_->ident && !acc_mat_->sat) {
    const BgCplx16 x[3] = {l0, l1, l2};
    null_fold(*acc_mat_, x, in);
  }
  for (int l = 0; l < 2; l++) {
    BgCplx64& entry = bank_[cur_][l][e_];
    if (e_ >= written_) {
      entry.re = in[l].re;
      entry.im = in[l].im;
    } else {
      entry.re = wrap22(entry.re + in[l].re);
      entry.im = wrap22(entry.im + in[l].im);
    }
  }
  if (e_ + 1 > written_) written_ = e_ + 1;
  e_++;
  if (e_ < n_f_) return false;

  // next fold interval
  e_ = 0;
  phi_ = (phi_ - lfrac_) & ((uint64_t(1) << 35) - 1);
  f_++;
  n_f_ = lint_ + (phi_ < lfrac_ ? 1 : 0);
  if (f_ < folds_) return false;

  // accumulation complete: the banks swap and a pass starts
  const unsigned full = cur_;
  cur_ ^= 1;
  const uint64_t origin = origin_;
  begin_accumulation();
  if (pending_valid_) finish_pass();  // at legal settings the previous pass has ended long before
  pass_++;
  std::vector<uint64_t> e0, e1;
  energies(cfg_, lc_, folds_, bank_[full][0], bank_[full][1], &e0, &e1);
  pending_ = BgAcqTable();
  pending_.pass = pass_;
  pending_.gri = cfg_.gri & 0xFFFFFF;
  pending_.gri_frac = cfg_.gri_frac;
  pending_.origin = origin;
  pending_.code_ma = cfg_.code_ma;
  pending_.code_mb = cfg_.code_mb;
  pending_.code_sa = cfg_.code_sa;
  pending_.code_sb = cfg_.code_sb;
  pick_peaks(e0, e1, pending_.peaks);
  pending_valid_ = true;
  return true;
}

void BgAcq::finish_pass() {
  if (!pending_valid_) return;
  pending_valid_ = false;
  if (done_) return;
  table_ = pending_;
  done_ = true;
}

void BgAcq::energies(const BgAcqCfg& c, unsigned lc, unsigned folds, const std::vector<BgCplx64>& b0,
                     const std::vector<BgCplx64>& b1, std::vector<uint64_t>* e0, std::vector<uint64_t>* e1) {
  const unsigned t = c.mode == 0 ? 16 : (c.mode == 1 ? 8 : 4);
  const unsigned s = folds == 16 ? 4 : (folds <= 32 ? 5 : 6);
  const unsigned p = c.pulses;
  const unsigned __int128 g32 = ((unsigned __int128)c.gri << 32) | c.gri_frac;
  std::vector<unsigned> d;
  std::vector<int> sign[2];
  for (unsigned g = 0; g < 2; g++)
    for (unsigned q = 0; q < p; q++) {
      unsigned __int128 v = g * g32 + ((unsigned __int128)(uint64_t(q) * c.spacing) << 32) + ((unsigned __int128)1 << 35);
      uint64_t dj = uint64_t(v >> 36);
      if (dj >= lc) dj -= lc;
      d.push_back(unsigned(dj));
      const uint16_t wm = g ? c.code_mb : c.code_ma, ws = g ? c.code_sb : c.code_sa;
      sign[0].push_back((wm >> q) & 1 ? -1 : 1);
      sign[1].push_back((ws >> q) & 1 ? -1 : 1);
    }
  const std::vector<BgCplx64>* bank[2] = {&b0, &b1};
  std::vector<int64_t> xr[2], xi[2];
  for (int l = 0; l < 2; l++) {
    xr[l].resize(lc);
    xi[l].resize(lc);
    for (unsigned e = 0; e < lc; e++) {
      xr[l][e] = (*bank[l])[e].re >> s;
      xi[l][e] = (*bank[l])[e].im >> s;
    }
  }
  int64_t tr[16], ti[16];
  for (unsigned k = 0; k < 16; k++) {
    tr[k] = sx16(c.taps[k]);
    ti[k] = sx16(c.taps[k] >> 16);
  }
  e0->assign(lc, 0);
  e1->assign(lc, 0);
  for (unsigned o = 0; o < lc; o++) {
    uint64_t energy[2] = {0, 0};
    for (int l = 0; l < 2; l++) {
      int64_t cr[2] = {0, 0}, ci[2] = {0, 0};
      for (size_t j = 0; j < d.size(); j++) {
        int64_t yr = 0, yi = 0;
        unsigned idx = (o + d[j]) % lc;
        for (unsigned k = 0; k < t; k++) {
          const int64_t ar = xr[l][idx], ai = xi[l][idx];
          yr += ar * tr[k] - ai * ti[k];
          yi += ar * ti[k] + ai * tr[k];
          if (++idx == lc) idx = 0;
        }
        const int64_t zr = yr >> 8, zi = yi >> 8;
        for (int h = 0; h < 2; h++) {
          cr[h] += sign[h][j] * zr;
          ci[h] += sign[h][j] * zi;
        }
      }
      for (int h = 0; h < 2; h++) {
        const int64_t a = cr[h] >> 2, b = ci[h] >> 2;
        energy[h] += uint64_t(a * a) + uint64_t(b * b);
      }
    }
    (*e0)[o] = energy[0];
    (*e1)[o] = energy[1];
  }
}

void BgAcq::pick_peaks(const std::vector<uint64_t>& e0, const std::vector<uint64_t>& e1, BgAcqPeak out[8]) {
  std::vector<BgAcqPeak> list;
  const std::vector<uint64_t>* e[2] = {&e0, &e1};
  for (int h = 0; h < 2; h++) {
    const size_t n = e[h]->size();
    for (size_t o = 0; o < n; o++) {
      const uint64_t v = (*e[h])[o], prev = (*e[h])[(o + n - 1) % n], next = (*e[h])[(o + 1) % n];
      if (v > prev && v >= next) list.push_back({true, h == 1, uint32_t(o), v});
    }
  }
  std::stable_sort(list.begin(), list.end(), [](const BgAcqPeak& a, const BgAcqPeak& b) {
    if (a.energy != b.energy) return a.energy > b.energy;
    if (a.offset != b.offset) return a.offset < b.offset;
    return !a.code_set && b.code_set;
  });
  for (int i = 0; i < 8; i++) out[i] = i < int(list.size()) ? list[i] : BgAcqPeak();
}

BgHandoffAnswer BgAcq::handoff(uint16_t pass, unsigned peak, uint32_t lead, uint64_t now) const {
  BgHandoffAnswer a;
  if (!done_ || pass != table_.pass || !table_.peaks[peak & 7].valid) return a;
  const BgAcqPeak& p = table_.peaks[peak & 7];
  // sample indices modulo 2^64: the first start is the one within 2^63 samples of now + lead
  const unsigned __int128 interval = 2 * (((unsigned __int128)table_.gri << 32) | table_.gri_frac);
  const uint64_t target = now + lead;
  const int64_t d = int64_t(target - (table_.origin + 16ull * p.offset));
  uint64_t start_int = target - uint64_t(d);
  uint32_t start_frac = 0;
  if (d > 0) {
    a.divide = true;
    const unsigned __int128 dist = (unsigned __int128)uint64_t(d) << 32;
    const unsigned __int128 k = (dist + interval - 1) / interval;
    const unsigned __int128 ahead = k * interval - dist;  // from now + lead, below one interval
    start_int = target + uint64_t(ahead >> 32);
    start_frac = uint32_t(ahead);
  }
  a.ok = true;
  a.start_int = start_int;
  a.start_frac = start_frac;
  const bool s = p.code_set;
  a.code_a = s ? table_.code_sa : table_.code_ma;
  a.code_b = s ? table_.code_sb : table_.code_mb;
  return a;
}
