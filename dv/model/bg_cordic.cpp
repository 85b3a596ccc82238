// Library CORDIC of the reference model (library section, CORDIC)

#include <cmath>

#include "bg_model.h"

namespace {
// two's complement wrap to w bits
inline int64_t wrap(int64_t v, unsigned w) {
  if (w >= 64) return v;
  uint64_t m = (uint64_t(1) << w) - 1;
  uint64_t u = uint64_t(v) & m;
  if (u >> (w - 1)) u |= ~m;
  return int64_t(u);
}
}  // namespace

BgCordic::BgCordic(unsigned in_w, unsigned angle_w, unsigned iter, unsigned guard,
                   unsigned angle_guard)
    : in_w_(in_w), angle_w_(angle_w), iter_(iter), guard_(guard), angle_guard_(angle_guard) {
  // atan(2^-i) in turns, rounded to 40 fraction bits, then rounded half up to Z bits
  const unsigned z = angle_w_ + angle_guard_;
  for (unsigned i = 0; i < iter_; i++) {
    uint64_t t40 = uint64_t(std::floor(std::atan(std::ldexp(1.0, -int(i))) / (2 * M_PI) *
                                       std::ldexp(1.0, 40) + 0.5));
    atan_.push_back((t40 + (uint64_t(1) << (40 - z - 1))) >> (40 - z));
  }
}

BgCordicResult BgCordic::vector(int64_t x, int64_t y) const {
  BgCordicResult r;
  const unsigned zw = angle_w_ + angle_guard_, cw = in_w_ + 2 + guard_;
  const uint64_t zmask = (uint64_t(1) << zw) - 1;
  if (x == 0 && y == 0) {
    r.zero = true;
    return r;
  }
  int64_t xs = wrap(x * (int64_t(1) << guard_), cw), ys = wrap(y * (int64_t(1) << guard_), cw);
  uint64_t z = 0;
  if (xs < 0) {
    xs = wrap(-xs, cw);
    ys = wrap(-ys, cw);
    z = uint64_t(1) << (zw - 1);
  }
  for (unsigned i = 0; i < iter_; i++) {
    int64_t xn, yn;
    if (ys < 0) {
      xn = xs - (ys >> i);
      yn = ys + (xs >> i);
      z -= atan_[i];
    } else {
      xn = xs + (ys >> i);
      yn = ys - (xs >> i);
      z += atan_[i];
    }
    xs = wrap(xn, cw);
    ys = wrap(yn, cw);
    z &= zmask;
  }
  r.angle = uint32_t(((z + (uint64_t(1) << (angle_guard_ - 1))) >> angle_guard_) &
                     ((uint64_t(1) << angle_w_) - 1));
  r.x = wrap((xs + (int64_t(1) << (guard_ - 1))) >> guard_, in_w_ + 2);
  r.y = wrap((ys + (int64_t(1) << (guard_ - 1))) >> guard_, in_w_ + 2);
  return r;
}

BgCordicResult BgCordic::rotate(int64_t x, int64_t y, uint32_t angle) const {
  BgCordicResult r;
  const unsigned zw = angle_w_ + angle_guard_, cw = in_w_ + 2 + guard_;
  const uint64_t zmask = (uint64_t(1) << zw) - 1;
  r.zero = x == 0 && y == 0;
  int64_t xs = wrap(x * (int64_t(1) << guard_), cw), ys = wrap(y * (int64_t(1) << guard_), cw);
  uint64_t z = (uint64_t(angle) << angle_guard_) & zmask;
  unsigned top = unsigned(z >> (zw - 2)) & 3;
  if (top == 1 || top == 2) {
    xs = wrap(-xs, cw);
    ys = wrap(-ys, cw);
    z = (z - (uint64_t(1) << (zw - 1))) & zmask;
  }
  for (unsigned i = 0; i < iter_; i++) {
    bool nonneg = ((z >> (zw - 1)) & 1) == 0;
    int64_t xn, yn;
    if (nonneg) {
      xn = xs - (ys >> i);
      yn = ys + (xs >> i);
      z -= atan_[i];
    } else {
      xn = xs + (ys >> i);
      yn = ys - (xs >> i);
      z += atan_[i];
    }
    xs = wrap(xn, cw);
    ys = wrap(yn, cw);
    z &= zmask;
  }
  r.x = wrap((xs + (int64_t(1) << (guard_ - 1))) >> guard_, in_w_ + 2);
  r.y = wrap((ys + (int64_t(1) << (guard_ - 1))) >> guard_, in_w_ + 2);
  r.angle = uint32_t(((z + (uint64_t(1) << (angle_guard_ - 1))) >> angle_guard_) &
                     ((uint64_t(1) << angle_w_) - 1));
  return r;
}
