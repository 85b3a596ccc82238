// Nulling pieces of the reference model shared by tracking, acquisition and the chain
#pragma once

#include "bg_model.h"
#include "bg_null.h"

// Identity marker with m_last and k, and entry (i, j) of a published matrix with M_ji = conj(M_ij)
inline BgNullMat bg_null_identity(uint32_t m_last = 0, unsigned k = 0) {
  BgNullMat m;
  m.m_last = m_last;
  m.k = k & 15;
  return m;
}
void bg_null_entry(const BgNullMat& m, unsigned i, unsigned j, int64_t* re, int64_t* im);

// Current and previous published matrix as kept by bg_track and bg_acq
struct BgNullPair {
  BgNullMat cur, prev;
  void reset() { cur = prev = bg_null_identity(); }
  void publish(const BgNullMat& m) {
    prev = cur;
    cur = m;
  }
  // newest matrix with m_last < limit: the current one when (limit - 1 - m_last) read as a signed
  // 32-bit value is not negative
  const BgNullMat& choose(uint32_t limit) const {
    return int32_t(limit - 1u - cur.m_last) >= 0 ? cur : prev;
  }
};

// Covariance and matrix state of bg_null (bg_null_stat_t) as of the last block end
struct BgNullStat {
  int32_t r_diag[3] = {0, 0, 0};
  int32_t r_off_re[3] = {0, 0, 0}, r_off_im[3] = {0, 0, 0};
  BgNullMat mat;
  int m_exp = 0;       // sm, -32 .. 31
  unsigned r_exp = 0;  // sr
};

// Calls the chain makes on the nulling unit's model. BgNullUnit serves them with BgNull.
class BgNullIf {
 public:
  virtual ~BgNullIf() = default;
  virtual void reset(const BgNullCfg& c) = 0;
  // settings as they stand now; the unit takes them at its next block end
  virtual void settings(const BgNullCfg& c) = 0;
  // a gate interval
  virtual void gate(const BgGate& g) = 0;
  // one 250 kHz sample m of the three channels; at a block end returns true, fills *end, and
  // *stat with the state as of that block end
  virtual bool sample(uint64_t m, const BgCplx16 x[3], BgNullEnd* end, BgNullStat* stat) = 0;
};

class BgNullUnit : public BgNullIf {
 public:
  void reset(const BgNullCfg& c) override { unit_.reset(c); }
  void settings(const BgNullCfg& c) override { unit_.set_cfg(c); }
  void gate(const BgGate& g) override { unit_.gate(g.slot, g.first, g.last, g.power); }
  bool sample(uint64_t m, const BgCplx16 x[3], BgNullEnd* end, BgNullStat* stat) override;
  const BgNull& unit() const { return unit_; }

 private:
  BgNull unit_;
};

