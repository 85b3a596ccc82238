// Strong-station scene of target_null_strong in floating point: what of the strong station the gate leaves in R
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "bg_synth.h"

using cd = std::complex<double>;
using Vec = std::array<cd, 3>;
using Cov = std::array<Vec, 3>;

static const double kPi = 3.14159265358979323846;

static void add_outer(Cov* r, const Vec& x) {
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) (*r)[c][d] += x[c] * std::conj(x[d]);
}

static Cov sum(const Cov& x, const Cov& y) {
  Cov out;
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) out[c][d] = x[c][d] + y[c][d];
  return out;
}

static double trace(const Cov& r) { return (r[0][0] + r[1][1] + r[2][2]).real(); }

static double power(const Cov& r, const Vec& u) {
  cd acc = 0;
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) acc += u[c] * r[c][d] * std::conj(u[d]);
  return acc.real();
}

// adjugate of the loaded matrix, as the block forms it (a positive scale of the inverse)
static Cov adjugate(Cov r, unsigned load) {
  double t = trace(r);
  for (int c = 0; c < 3; c++) r[c][c] += t * std::ldexp(1.0, -int(load));
  Cov a;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      int r0 = (j + 1) % 3, r1 = (j + 2) % 3, c0 = (i + 1) % 3, c1 = (i + 2) % 3;
      a[i][j] = r[r0][c0] * r[r1][c1] - r[r0][c1] * r[r1][c0];
    }
  return a;
}

// MVDR output u^T x with u = conj(M a)
static Vec mvdr(const Cov& r, const Vec& a, unsigned load) {
  Cov m = adjugate(r, load);
  Vec u{};
  for (int i = 0; i < 3; i++) {
    cd acc = 0;
    for (int j = 0; j < 3; j++) acc += m[i][j] * a[j];
    u[i] = std::conj(acc);
  }
  return u;
}

static double sinr_db(const Vec& u, const Vec& a, const Cov& in, double unit) {
  cd g = u[0] * a[0] + u[1] * a[1] + u[2] * a[2];
  return 10 * std::log10(std::norm(g) * unit / power(in, u));
}

// one source through the front end's response at every fourth input sample, like the test's Components
struct Baseband {
  std::vector<double> h = bgsynth::fe_response();
  Vec at(const std::vector<std::array<double, 3>>& x, uint64_t n) const {
    Vec out{};
    for (size_t k = 0; k < h.size(); k++) {
      uint64_t m = n - k;
      cd lo = std::polar(h[k], -2 * kPi * double(m % 10) / 10);
      for (int c = 0; c < 3; c++) out[c] += x[m][c] * lo;
    }
    return out;
  }
};

int main(int argc, char** argv) {
  const double psi_deg = argc > 1 ? atof(argv[1]) : 90;
  const unsigned tail = argc > 2 ? unsigned(atoi(argv[2])) : 400;
  const int lead = argc > 3 ? atoi(argv[3]) : 0;  // extra samples the gate starts early, a what-if
  const unsigned groups = argc > 4 ? unsigned(atoi(argv[4])) : 120;
  const double error = argc > 5 ? atof(argv[5]) : 0;  // signature error, relative to its norm
  const bool gate_weak = argc > 6 && atoi(argv[6]);   // a THRESH below the weak slot's P too
  const double psi = psi_deg * kPi / 180, sigma = 200, weak_amp = 600, strong_amp = 600 * std::pow(10.0, 1.5);
  const double gri = 4240, spacing = 320, bearing = 0.3, offset = 2120, start = 20000;
  const unsigned pulses = 4, load = 8;

  auto station = [&](double amp, double brg, double toa) {
    bgsynth::Station s;
    s.first_toa = toa;
    s.gri = gri;
    s.pulses = pulses;
    s.spacing = spacing;
    s.amplitude = amp;
    s.bearing = brg;
    return s;
  };
  bgsynth::Synth weak(1), strong(1), band(7), noise(11);
  for (auto* s : {&weak, &strong, &band, &noise}) s->set_e_antenna(1.0, psi);
  weak.add(station(weak_amp, bearing, start));
  strong.add(station(strong_amp, bearing + kPi / 6, start + offset));
  bgsynth::BandNoise b;
  b.bearing = bearing + kPi / 2;
  b.rms = sigma * std::sqrt(100.0 * b.bandwidth_hz / 500000.0);
  band.add(b);
  noise.set_noise(sigma, sigma, sigma);

  const uint64_t n_end = uint64_t(start + gri * groups);
  std::vector<std::array<double, 3>> xs(n_end), xw(n_end), xb(n_end), xn(n_end);
  for (uint64_t n = 0; n < n_end; n++)
    for (int c = 0; c < 3; c++) {
      xs[n][c] = strong.stations_only(c, double(n));
      xw[n][c] = weak.stations_only(c, double(n));
      xb[n][c] = band.interference(c, n);
      xn[n][c] = noise.noise(c, n);
    }

  // strong intervals: tap 0 at the pulse's envelope start (tracking point 30), 64 taps
  // and the weak slot's own when THRESH lies below its power
  std::vector<std::pair<int64_t, int64_t>> span, own;
  for (unsigned k = 0; k < groups; k++)
    for (unsigned p = 0; p < pulses; p++) {
      int64_t first = int64_t(std::floor(start + offset + k * gri + p * spacing - 30));
      span.push_back({first - lead, first + 255 + int64_t(tail)});
      if (gate_weak) own.push_back({first - int64_t(offset) - lead, first - int64_t(offset) + 255 + int64_t(tail)});
    }

  // The Baseband value at input n (n mod 4 = 0) has its response centred on n - 58, and the
  // block's sample m on 4m - 53.5, so m = (n - 4) / 4: lo = n - 59, hi = n - 56
  Baseband fe;
  Cov r_meas_b{}, r_meas_n{}, r_all_s{}, r_in_s{}, r_lead_s{}, r_all_w{}, r_in_w{}, r_all_b{}, r_in_b{}, r_all_n{}, r_in_n{};
  uint64_t total = 0, alone_taken = 0, taken = 0;
  for (uint64_t n = start + 200; n + 4 < n_end; n += 4) {
    int64_t lo = int64_t(n) - 59, hi = int64_t(n) - 56;
    bool excluded = false, before = false, own_excluded = false;
    for (auto& s : own)
      if (s.first <= hi && lo <= s.second) own_excluded = true;
    for (auto& s : span) {
      if (s.first <= hi && lo <= s.second) excluded = true;
      if (s.first > hi && s.first <= hi + 120) before = true;
    }
    Vec vs = fe.at(xs, n), vw = fe.at(xw, n), vb = fe.at(xb, n), vn = fe.at(xn, n);
    total++;
    add_outer(&r_meas_b, vb);
    add_outer(&r_meas_n, vn);
    if (own_excluded) continue;
    alone_taken++;
    add_outer(&r_all_s, vs);
    add_outer(&r_all_w, vw);
    add_outer(&r_all_b, vb);
    add_outer(&r_all_n, vn);
    if (excluded) continue;
    taken++;
    add_outer(&r_in_s, vs);
    if (before) add_outer(&r_lead_s, vs);
    add_outer(&r_in_w, vw);
    add_outer(&r_in_b, vb);
    add_outer(&r_in_n, vn);
  }

  Vec a = {cd(std::cos(bearing), 0), cd(std::sin(bearing), 0), std::polar(1.0, psi)};
  // a measured signature off the truth by a fixed direction
  Vec v = {cd(0.3, -0.5), cd(-0.6, 0.2), cd(0.4, 0.4)}, ah = a;
  double nv = std::sqrt(std::norm(v[0]) + std::norm(v[1]) + std::norm(v[2]));
  for (int c = 0; c < 3; c++) ah[c] += error * std::sqrt(2.0) / nv * v[c];
  Cov meas = sum(r_meas_b, r_meas_n);
  double unit = trace(r_meas_n) / 3 / double(total);
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) meas[c][d] /= double(total);

  Cov alone = sum(sum(r_all_b, r_all_n), r_all_w);
  Cov out_of_r = sum(sum(r_in_b, r_in_n), r_in_w);
  Cov with = sum(out_of_r, r_in_s);
  Cov ungated = sum(alone, r_all_s);
  double s_alone = sinr_db(mvdr(alone, ah, load), a, meas, unit);
  double s_out = sinr_db(mvdr(out_of_r, ah, load), a, meas, unit);
  double s_with = sinr_db(mvdr(with, ah, load), a, meas, unit);
  double s_ungated = sinr_db(mvdr(ungated, ah, load), a, meas, unit);
  printf("E phase %.0f, TAIL %u, lead %d, signature error %.3f, weak gated %d: %llu of %llu samples in R (%.1f %%, alone %.1f %%)\n", psi_deg, tail, lead, error, int(gate_weak),
         (unsigned long long)taken, (unsigned long long)total, 100.0 * double(taken) / double(total),
         100.0 * double(alone_taken) / double(total));
  printf("  strong station left in R: %.3f %% of its power, %.2f dB against the noise in R "
         "(%.1f %% of the leak from samples before an interval starts)\n",
         100 * trace(r_in_s) / trace(r_all_s), 10 * std::log10(trace(r_in_s) / trace(r_in_n)),
         100 * trace(r_lead_s) / trace(r_in_s));
  printf("  weak station in R against the noise in R: %.2f dB (alone %.2f dB)\n",
         10 * std::log10(trace(r_in_w) / trace(r_in_n)), 10 * std::log10(trace(r_all_w) / trace(r_all_n)));
  printf("  SINR: alone %.2f, strong wholly out of R %.2f, gated %.2f, ungated %.2f dB\n",
         s_alone, s_out, s_with, s_ungated);
  printf("  cost: strong wholly out of R %.2f dB, gated %.2f dB, ungated %.2f dB\n", s_alone - s_out,
         s_alone - s_with, s_alone - s_ungated);
  return 0;
}
