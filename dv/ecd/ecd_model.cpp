// Bit-accurate model of the ECD unit, written from its specification section, plus the
// testbench's pulse generator and the software computation of the fit weights
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>

#include "svdpi.h"

namespace {

typedef __int128 i128;

struct Slot {
  bool init = false;
  int64_t filt = 0;
  int64_t count = 0;
  int64_t cycle = 0;
  bool snr_valid = false;
  uint32_t word = 0;
  uint32_t expect = 0;
};

Slot slots[32];
std::mt19937_64 rng(1);
int last_shift = 0;
int64_t last_tau12 = 0;
bool last_counts = false;
int64_t snr_waits = 0;

int64_t floor_shift(int64_t value, int shift) {
  // Arithmetic shift is floor division by a power of two
  return value >> shift;
}

int64_t floor_div(int64_t num, int64_t den) {
  int64_t quo = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) quo -= 1;
  return quo;
}

int64_t clamp(int64_t value, int64_t lo, int64_t hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}

int log2_floor(uint64_t value) {
  int result = -1;
  while (value != 0) {
    value >>= 1;
    result++;
  }
  return result;
}

int64_t sext(uint64_t value, int width) {
  uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
  value &= mask;
  if (width < 64 && (value >> (width - 1)) & 1) return (int64_t)(value | ~mask);
  return (int64_t)value;
}

void put_bits(svBitVecVal* vec, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      vec[bit / 32] |= mask;
    } else {
      vec[bit / 32] &= ~mask;
    }
  }
}

// Shape of the in-phase correlation against delay, t in samples from the tracking point: a
// standard pulse t^2 exp(-2t/65) that starts 30 samples before the tracking point
double shape(double t) {
  double x = t + 30.0;
  if (x <= 0) return 0.0;
  double r = x / 65.0;
  return r * r * std::exp(2.0 * (1.0 - r));
}

double shape_slope(double t) {
  double x = t + 30.0;
  if (x <= 0) return 0.0;
  double r = x / 65.0;
  return (2.0 * r - 2.0 * r * r) * std::exp(2.0 * (1.0 - r)) / 65.0;
}

}  // namespace

extern "C" {

void ecd_m_reset() {
  for (auto& s : slots) s.init = false;
}

void ecd_m_cfg(int slot, int word, int data) {
  if (word == 13) slots[slot & 31].word = (uint32_t)data;
  if (word == 14) slots[slot & 31].expect = (uint32_t)data;
}

// One group through the unit: returns the cycle shift, writes the record (time-step flag 0)
int ecd_m_group(int slot, int seq, int parity, int start, int coast, int measured, int blanked,
                int lost, int cancelled, int late, int lock, int snr, long long g_n, int g_frac,
                int sec, int ns, int phase_err, long long phase_step, int carrier_phase, int sub, const int* re,
                const int* im, const int* w0, const int* w1, int pd0, int pd1, int gd0, int gd1,
                int notch_en, int adaptive, int fallback, int sig_switch, int switch_phase,
                int e_en, int div, long long inc, svBitVecVal* rec) {
  Slot& st = slots[slot & 31];
  if (start || !st.init) {
    st.init = true;
    st.filt = 0;
    st.count = 0;
    st.cycle = 0;
    st.snr_valid = false;
  }

  // The header's SNR holds a value from the first group that is not coast and has two pulses
  st.snr_valid = st.snr_valid || (!coast && measured >= 2);

  // Projection onto the rounded carrier phase
  uint64_t cp = (uint32_t)carrier_phase;
  int q = (int)(((cp + (1ull << 23)) >> 24) & 255);
  int64_t cs = (int64_t)std::floor(32767.0 * std::cos(2.0 * M_PI * q / 256.0) + 0.5);
  int64_t sn = (int64_t)std::floor(32767.0 * std::sin(2.0 * M_PI * q / 256.0) + 0.5);
  int64_t y[16];
  for (int j = 0; j < 16; j++) {
    y[j] = floor_shift((int64_t)re[j] * cs + (int64_t)im[j] * sn + (1 << 14), 15);
  }

  // Alignment to the tracking point
  int64_t u = ((uint32_t)sub) >> 16;
  int64_t x[16];
  for (int j = 0; j < 15; j++) {
    x[j] = y[j] + floor_shift((y[j + 1] - y[j]) * u + (1 << 15), 16);
  }
  // point 15 has no next point: extrapolated with the step of points 14 and 15, saturated
  const int64_t x15 = y[15] + floor_shift((y[15] - y[14]) * u + (1 << 15), 16);
  x[15] = std::min<int64_t>(std::max<int64_t>(x15, INT32_MIN), INT32_MAX);

  // Dot products with the points moved by a shift, index held inside the group
  auto dots = [&](int shift, int64_t& a_out, int64_t& b_out) {
    a_out = 0;
    b_out = 0;
    for (int j = 0; j < 16; j++) {
      int64_t xv = x[clamp(j + shift, 0, 15)];
      a_out += (int64_t)(int16_t)w0[j] * xv;
      b_out += (int64_t)(int16_t)w1[j] * xv;
    }
  };

  // First pass: the shift is the first delay rounded to whole points, half up, within +-3
  int64_t a1 = 0;
  int64_t b1 = 0;
  dots(0, a1, b1);
  int shift_pts = 0;
  if (a1 > 0) {
    i128 quo1 = ((i128)(b1 < 0 ? -b1 : b1) << 18) / a1;
    if (quo1 >= (1 << 16)) {
      shift_pts = (b1 < 0) ? -3 : 3;
    } else {
      int64_t t1 = (b1 < 0) ? -(int64_t)quo1 : (int64_t)quo1;
      shift_pts = (int)clamp(floor_shift(t1 + (1 << 13), 14), -3, 3);
    }
  }
  last_shift = shift_pts;

  // Second pass and its division
  int64_t a = 0;
  int64_t b = 0;
  dots(shift_pts, a, b);
  bool fail = true;
  int64_t qd = 0;
  if (a > 0) {
    i128 num = (i128)(b < 0 ? -b : b) << 18;
    i128 quo = num / a;
    if (quo < (1 << 16)) {
      fail = false;
      qd = (int64_t)quo;
    }
  }
  uint32_t word = st.word;
  int k_set = (int)std::min<uint32_t>(word & 15, 8);
  bool en = (word >> 4) & 1;
  int nw = (int)std::min<uint32_t>((word >> 5) & 31, 16);
  int amin = (int)((word >> 10) & 63);
  int64_t hyst = (word >> 16) & 0xFFFF;
  int64_t expect = sext(st.expect, 16);
  bool gate = (st.expect >> 24) & 1;
  int64_t smin = sext(st.expect >> 16, 8);
  int64_t share = sext(st.expect >> 25, 7);
  bool snr_ok = !gate || (st.snr_valid && sext((uint64_t)(uint32_t)snr, 16) >= smin * 128);
  bool counts = !coast && !fail && a > 0 && log2_floor((uint64_t)a) >= amin && snr_ok;
  if (!coast && !fail && a > 0 && log2_floor((uint64_t)a) >= amin && gate && !st.snr_valid &&
      sext((uint64_t)(uint32_t)snr, 16) >= smin * 128) {
    snr_waits++;
  }
  int64_t tau12 = (int64_t)shift_pts * (1 << 14) + ((b < 0) ? -qd : qd);
  last_tau12 = tau12;
  last_counts = counts;

  // Notch correction, carrier residual, measurement
  int64_t dn = 0;
  bool notch_on = false;
  if (notch_en) {
    int64_t d0 = gd0;
    int64_t d1 = gd1;
    dn = floor_shift(share * (nw * d0 + (16 - nw) * d1), 9);
    notch_on = (pd0 | pd1 | gd0 | gd1) != 0;
  }
  int64_t dc = floor_shift(10 * (int64_t)phase_err + (1 << 15), 16);
  int64_t diff = 16 * tau12 - dn - dc;
  int64_t m = clamp(floor_shift(125 * diff + (1 << 10), 11), -(1 << 17), (1 << 17) - 1);

  // Filter and cycle choice
  int64_t f1 = st.filt;
  int64_t n1 = st.count;
  if (counts) {
    int g = std::min(k_set, log2_floor((uint64_t)(st.count + 1)));
    f1 = st.filt + floor_shift(256 * m - st.filt, g);
    n1 = std::min<int64_t>(st.count + 1, 256);
  }
  int64_t big_f = floor_shift(f1, 8);
  int64_t d = big_f - expect;
  bool settled = n1 >= (1 << k_set);
  int64_t shift = 0;
  if (counts && en && settled && (d > 20000 + hyst || d < -(20000 + hyst))) {
    shift = floor_div(d + 20000, 40000);
  }
  // A signature switch moves the filter by rnd(625 d, 2), and the filter keeps 26 signed bits
  bool switched = e_en && (sig_switch & 1);
  int64_t sw = switched ? floor_shift(625 * (int64_t)(int16_t)switch_phase + 2, 2) : 0;
  int64_t f2 = clamp(f1 - 40000 * 256 * shift + sw, -(1 << 25), (1 << 25) - 1);
  int64_t cyc2 = (st.cycle + shift) & 255;
  st.filt = f2;
  st.count = n1;
  st.cycle = cyc2;
  int64_t ecd = clamp(floor_shift(f2, 8), -32768, 32767);

  // Times of arrival
  uint64_t prod = (uint64_t)div * (uint64_t)inc;
  int64_t period = (int64_t)std::min<uint64_t>(prod >> 16, 0xFFFFFFFFull);
  int64_t gf = ((int64_t)(uint32_t)g_frac + (1 << 15)) >> 16;
  int64_t step = clamp(floor_shift((int64_t)phase_step + (1 << 15), 16), -(1 << 20), (1 << 20) - 1);
  int64_t ct = gf + step;
  int64_t et = counts ? clamp(gf + 16 * tau12 - dn, -(1 << 23), (1 << 23) - 1) : ct;
  int64_t ctoa = floor_shift(ct * period + (1 << 23), 24);
  int64_t etoa = floor_shift(et * period + (1 << 23), 24);
  if (ctoa < INT32_MIN || ctoa > INT32_MAX || etoa < INT32_MIN || etoa > INT32_MAX) {
    std::fprintf(stderr, "ERROR: model TOA outside 32 bits\n");
  }

  // Record
  for (int i = 0; i < 8; i++) rec[i] = 0;
  uint64_t flags = 0;
  flags |= (uint64_t)(lock & 1) << 0;
  flags |= (uint64_t)(shift != 0) << 1;
  flags |= (uint64_t)(cancelled & 1) << 3;
  flags |= (uint64_t)notch_on << 4;
  flags |= (uint64_t)(late & 1) << 5;
  flags |= (uint64_t)((lost & 31) != 0) << 6;
  flags |= (uint64_t)(!counts) << 7;
  flags |= (uint64_t)(start & 1) << 8;
  // Adaptive and fallback pass through from the header, and exist only with the E channel
  flags |= (uint64_t)(e_en && (adaptive & 1)) << 10;
  flags |= (uint64_t)(e_en && (fallback & 1)) << 11;
  flags |= (uint64_t)switched << 12;
  put_bits(rec, 0, 8, 0x01);
  put_bits(rec, 8, 5, (uint64_t)slot);
  put_bits(rec, 13, 1, (uint64_t)parity);
  put_bits(rec, 16, 16, (uint64_t)seq);
  put_bits(rec, 32, 16, flags);
  put_bits(rec, 48, 5, (uint64_t)blanked);
  put_bits(rec, 56, 5, (uint64_t)lost);
  put_bits(rec, 64, 32, (uint32_t)ns);
  put_bits(rec, 96, 32, (uint32_t)sec);
  put_bits(rec, 128, 32, (uint64_t)ctoa);
  put_bits(rec, 160, 32, (uint64_t)etoa);
  put_bits(rec, 192, 16, (uint64_t)ecd);
  put_bits(rec, 208, 8, (uint64_t)cyc2);
  put_bits(rec, 216, 5, (uint64_t)measured);
  put_bits(rec, 224, 16, (uint64_t)snr);
  put_bits(rec, 240, 16, (uint64_t)g_n);
  return (int)shift;
}

// Shift, delay (2^-12 samples) and counting of the last group the model ran, for scenario checks
int ecd_m_last_shift() { return last_shift; }
int ecd_m_last_tau12() { return (int)last_tau12; }
int ecd_m_last_counts() { return last_counts ? 1 : 0; }

// Groups that only the empty SNR estimate kept from counting
int ecd_m_snr_waits() { return (int)snr_waits; }

// Filtered ECD of a slot in ECD units, for scenario checks
int ecd_m_filtered(int slot) { return (int)floor_shift(slots[slot & 31].filt, 8); }

// Software's fit weights: least squares for amplitude and delay of the linearised leading edge
void ecd_g_weights(int first, int last, int* w0, int* w1) {
  double s[16];
  double dd[16];
  for (int j = 0; j < 16; j++) {
    double t = 4.0 * (j - 8);
    s[j] = shape(t);
    dd[j] = shape_slope(t);
  }
  // Normal matrix of M = [s, -d] over the fitted points
  double m00 = 0, m01 = 0, m11 = 0;
  for (int j = first; j <= last; j++) {
    m00 += s[j] * s[j];
    m01 += -s[j] * dd[j];
    m11 += dd[j] * dd[j];
  }
  double det = m00 * m11 - m01 * m01;
  double l0[16] = {0};
  double l1[16] = {0};
  double peak = 0;
  for (int j = first; j <= last; j++) {
    l0[j] = (m11 * s[j] - m01 * (-dd[j])) / det;
    l1[j] = (-m01 * s[j] + m00 * (-dd[j])) / det;
    peak = std::max(peak, std::fabs(l0[j]));
    peak = std::max(peak, std::fabs(l1[j]) / 64.0);
  }
  double k0 = std::pow(2.0, std::floor(std::log2(32767.0 / peak)));
  for (int j = 0; j < 16; j++) {
    w0[j] = (int)std::floor(k0 * l0[j] + 0.5);
    w1[j] = (int)std::floor(k0 * l1[j] / 64.0 + 0.5);
  }
}

void ecd_g_seed(int seed) { rng.seed((uint64_t)seed); }

double ecd_g_uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

// Accumulated points of a pulse of amplitude amp arriving tau samples after the tracking point,
// with carrier phase theta (turns), sub-sample offset sub (delay points) and Gaussian noise
void ecd_g_points(double amp, double tau, double theta, double sub, double noise, int* re,
                  int* im) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int j = 0; j < 16; j++) {
    double t = 4.0 * (j - 8 - sub);
    double v = amp * shape(t - tau);
    double vr = v * std::cos(2.0 * M_PI * theta) + noise * gauss(rng);
    double vi = v * std::sin(2.0 * M_PI * theta) + noise * gauss(rng);
    vr = clamp((int64_t)std::llround(vr), -(1ll << 30), (1ll << 30) - 1);
    vi = clamp((int64_t)std::llround(vi), -(1ll << 30), (1ll << 30) - 1);
    re[j] = (int)vr;
    im[j] = (int)vi;
  }
}

}  // extern "C"
