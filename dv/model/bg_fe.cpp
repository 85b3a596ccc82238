// Front end of the reference model (front-end section), one loop per object

#include <deque>

#include "bg_model.h"

namespace {
const int32_t kMixC[10] = {32767, 26509, 10126, -10126, -26509, -32767, -26509, -10126, 10126, 26509};
const int32_t kMixN[10] = {0, -19260, -31163, -31163, -19260, 0, 19260, 31163, 31163, 19260};
const int32_t kCic[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
const int32_t kFir[14] = {15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566};

inline int64_t sat16(int64_t v) { return v < -32768 ? -32768 : (v > 32767 ? 32767 : v); }
}  // namespace

struct BgFe::State {
  int64_t acc = 0;  // DC estimate, 2^-16 LSB (32-bit signed)
  unsigned dc_shift = 10;
  int64_t vre[13] = {}, vim[13] = {};  // mixer outputs, newest first
  std::deque<int64_t> dre, dim;        // CIC outputs d[m], newest first, 27 kept
  uint64_t m = 0;                      // next 250 kHz index
};

BgFe::BgFe() : st_(std::make_shared<State>()) { reset(); }

void BgFe::reset() {
  unsigned k = st_ ? st_->dc_shift : 10;
  *st_ = State();
  st_->dc_shift = k;
  st_->dre.assign(27, 0);
  st_->dim.assign(27, 0);
}

void BgFe::set_dc_shift(unsigned s) { st_->dc_shift = s & 15; }

int16_t BgFe::dc_remove(int16_t x) {
  State& s = *st_;
  int64_t est = (s.acc + (1 << 15)) >> 16;
  int64_t y = sat16(int64_t(x) - est);
  s.acc = s.acc + ((int64_t(x) * 65536 - s.acc) >> s.dc_shift);
  return int16_t(y);
}

bool BgFe::mix_decimate(uint64_t n, int16_t x, BgCplx16* out250, bool* has62, BgCplx16* out62) {
  State& s = *st_;
  unsigned p = unsigned(n % 10);
  int64_t re = (int64_t(x) * kMixC[p] + (1 << 12)) >> 13;
  int64_t im = (int64_t(x) * kMixN[p] + (1 << 12)) >> 13;
  for (int i = 12; i > 0; i--) {
    s.vre[i] = s.vre[i - 1];
    s.vim[i] = s.vim[i - 1];
  }
  s.vre[0] = re;
  s.vim[0] = im;
  if (has62) *has62 = false;
  if ((n & 3) != 3) return false;

  int64_t cre = 0, cim = 0;
  for (int i = 0; i < 13; i++) {
    cre += kCic[i] * s.vre[i];
    cim += kCic[i] * s.vim[i];
  }
  s.dre.push_front((cre + 64) >> 7);
  s.dim.push_front((cim + 64) >> 7);
  s.dre.pop_back();
  s.dim.pop_back();

  auto fir = [](const std::deque<int64_t>& d) {
    int64_t acc = 0;
    for (int j = 0; j < 13; j++) acc += kFir[j] * (d[j] + d[26 - j]);
    acc += kFir[13] * d[13];
    return sat16((acc + (1 << 16)) >> 17);
  };
  out250->re = int16_t(fir(s.dre));
  out250->im = int16_t(fir(s.dim));
  uint64_t m = s.m++;
  if ((m & 3) == 3 && has62 && out62) {
    *has62 = true;
    *out62 = *out250;
  }
  return true;
}

bool BgFe::push(uint64_t n, int16_t x, BgCplx16* out250, bool* has62, BgCplx16* out62) {
  return mix_decimate(n, dc_remove(x), out250, has62, out62);
}
