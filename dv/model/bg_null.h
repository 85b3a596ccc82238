// Adaptive nulling unit of the reference model (null unit section)
#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "bg_model.h"

// Nulling settings (bg_null_cfg_t), as glb_i.null_cfg carries them
struct BgNullCfg {
  unsigned mode = 0;  // 0 OFF, 1 RUN, 2 HOLD, 3 acts as OFF
  unsigned b = 12;
  unsigned shift = 2;  // A
  unsigned l = 8;
  unsigned den_e = 16;
  unsigned k = 4;
  unsigned min = 128;
  bool gate_en = true;
  unsigned thresh = 0;
  unsigned tail = 400;
};

// Published matrix (bg_null_mat_t); off-diagonal entries 01, 02, 12
struct BgNullMat {
  bool ident = true;
  bool sat = false;
  uint32_t m_last = 0;
  unsigned k = 0;
  uint16_t diag[3] = {16384, 16384, 16384};
  BgCplx16 off[3];
  bool operator==(const BgNullMat& o) const {
    for (int i = 0; i < 3; i++)
      if (diag[i] != o.diag[i] || !(off[i] == o.off[i])) return false;
    return ident == o.ident && sat == o.sat && m_last == o.m_last && k == o.k;
  }
  bool operator!=(const BgNullMat& o) const { return !(*this == o); }
};

// Real values of a Hermitian 3x3 matrix in the order of NULL_R: d0, d1, d2, then re and im of
// r01, r02 and r12
using BgNullR = std::array<int64_t, 9>;

// Loading, scaling, adjugate and normalization of one matrix
struct BgNullAdj {
  int64_t dl[3] = {};   // loaded diagonal d'
  unsigned sr = 0;
  int64_t d[3] = {};    // D
  int64_t z[6] = {};    // Z01, Z02, Z12 (re, im)
  int64_t c[9] = {};    // C00, C11, C22, then C01, C02, C12 (re, im)
  int64_t x = 0;        // max(C00, C11, C22)
  int sm = 0;
  bool sat = false;     // X <= 0 or a clamp of M
  bool x_low = false;   // X <= 0
  uint16_t diag[3] = {};
  BgCplx16 off[3];
};

// What one block end did
struct BgNullEnd {
  uint32_t m_last = 0;
  unsigned n = 0;      // samples the block took
  bool skipped = false;
  bool rb_sat = false;
  bool sat = false;    // the block's Rb or M saturated (sat_evt)
  bool published = false;
  BgNullMat mat;       // the publication when published
  BgNullAdj adj;       // the matrix computed from Rs (not skipped)
};

class BgNull {
 public:
  explicit BgNull(const BgNullCfg& c = BgNullCfg()) { reset(c); }

  // Reset with the settings glb_i carries then
  void reset(const BgNullCfg& c);
  // glb_i.null_cfg as it stands; the unit takes it at the next block end
  void set_cfg(const BgNullCfg& c) { next_ = c; }
  // One accepted 250 kHz sample of the three channels. Returns true when it ended a block.
  bool sample(uint64_t m, const BgCplx16 x[3], BgNullEnd* end = nullptr);
  // A gate interval arrives; a third waiting interval of its slot merges the two before it, and one
  // that starts before the slot's newest entry joins every entry of the slot
  void gate(unsigned slot, uint32_t first, uint32_t last, uint64_t power);

  // State
  const BgNullCfg& cfg() const { return cfg_; }  // settings in force
  const BgNullMat& mat() const { return pub_; }   // last publication (mat_o)
  const BgNullR& rs() const { return rs_; }
  const BgNullR& sums() const { return sum_; }
  unsigned count() const { return n_; }
  int sm() const { return sm_; }
  unsigned sr() const { return sr_; }
  bool exp_valid() const { return exp_valid_; }  // a block was not skipped since reset
  bool rs_valid() const { return !first_; }
  bool published_since_reset() const { return published_; }
  unsigned waiting() const;                          // gate entries waiting, every slot
  unsigned waiting(unsigned slot) const { return unsigned(wait_[slot & 31].size()); }
  unsigned last_removed() const { return removed_; }  // entries the last sample removed
  bool last_excluded() const { return excluded_; }
  uint32_t gate_e() const { return e_; }
  bool gate_strong_seen() const { return strong_seen_; }
  uint64_t pub_count() const { return pubs_; }
  uint64_t sat_count() const { return sats_; }
  uint64_t skip_count() const { return skips_; }
  uint64_t merge_count() const { return merges_; }
  uint64_t join_count() const { return joins_; }
  uint64_t excluded_count() const { return excl_; }

  // Pieces, exposed for unit tests
  static int64_t clamp32(int64_t v);
  static BgNullAdj adjugate(const BgNullR& rs, unsigned l);
  static BgNullMat identity_marker() { return BgNullMat(); }
  static bool le(uint32_t x, uint32_t y) { return uint32_t(y - x) < 0x80000000u; }
  static bool lt(uint32_t x, uint32_t y) { return x != y && le(x, y); }

  static constexpr unsigned kPerSlot = 2;

 private:
  struct Gate {
    unsigned slot;
    uint32_t first, last;
    uint64_t power;
  };
  BgNullCfg cfg_, next_;
  BgNullR sum_{}, rs_{};
  unsigned n_ = 0;
  bool first_ = true;
  bool exp_valid_ = false;
  bool published_ = false;
  int sm_ = 0;
  unsigned sr_ = 0;
  BgNullMat pub_;
  std::array<std::deque<Gate>, 32> wait_;  // per slot, oldest first
  uint32_t e_ = 0;
  bool strong_seen_ = false;
  bool excluded_ = false;
  unsigned removed_ = 0;
  uint64_t pubs_ = 0, sats_ = 0, skips_ = 0, merges_ = 0, joins_ = 0, excl_ = 0;
  void block_end(uint64_t m, BgNullEnd* end);
  BgNullMat identity_or_held() const;
  void publish(BgNullMat mat, BgNullEnd* e);
};
