// Self-test of the synthesizer against floating-point computations done another way
#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "bg_synth.h"

using namespace bgsynth;
using cd = std::complex<double>;

static int failures = 0;
static void check(bool ok, const char* what, double got, double want) {
  printf("%s %-48s got %.6g want %.6g\n", ok ? "ok  " : "BAD ", what, got, want);
  if (!ok) failures++;
}

// DFT power of 20 bins at 1 kHz spacing (90 to 109 kHz) over blocks of 1,000 samples
static double band_power(const std::vector<double>& x) {
  const int n = 1000;
  double acc = 0;
  int blocks = int(x.size()) / n;
  for (int b = 0; b < blocks; b++)
    for (int k = 90; k < 110; k++) {
      cd s = 0;
      for (int i = 0; i < n; i++) s += x[b * n + i] * std::polar(1.0, -2 * kPi * k * i / n);
      acc += 2 * std::norm(s) / (double(n) * n);
    }
  return acc / blocks;
}

// Baseband of one loop at sample n0: mix down and low-pass with a windowed sinc (cut-off 40 kHz)
static cd baseband(const Synth& s, int loop, double n0) {
  const int half = 150;
  cd acc = 0;
  double wsum = 0;
  for (int i = -half; i <= half; i++) {
    double t = n0 + i;
    double x = i == 0 ? 1.0 : std::sin(2 * kPi * 0.04 * i) / (2 * kPi * 0.04 * i);
    double w = x * (0.54 + 0.46 * std::cos(kPi * i / half));
    acc += w * s.clean(loop, t) * std::polar(1.0, -2 * kPi * t / 10);
    wsum += w;
  }
  return 2.0 * acc / wsum;
}

static double wrap(double a) { return std::remainder(a, 2 * kPi); }

// A fixed scenario of stations, sky wave, step, data-pulse offsets, tones, impulses, noise and
// clipping, as a digest of its loop samples
static uint64_t loop_digest(bool with_e) {
  Synth s(23);
  Station a;
  a.amplitude = 6000;
  a.bearing = 0.7;
  a.first_toa = 1000.375;
  a.gri = 9960.25;
  a.pulses = 8;
  a.spacing = 1000;
  a.ecd = 1.5;
  a.phase = 0.4;
  a.sky.push_back({41.0, 0.5, 2.0});
  a.steps.push_back({2, 10.0});
  s.add(a);
  Station b;
  b.amplitude = 30000;
  b.bearing = -2.1;
  b.first_toa = 3100.5;
  b.gri = 6000;
  b.pulses = 4;
  b.spacing = 400;
  b.code_a = kCodeSecondaryA;
  b.code_b = kCodeSecondaryB;
  b.pulse_offset = [](int64_t k, unsigned p) { return 0.25 * double((k + p) % 5) - 0.5; };
  b.offset_limit = 0.5;
  s.add(b);
  s.add(CwTone{93000, 700, 0.2, 1.1});
  CwTone t2;
  t2.freq_hz = 112000;
  t2.amplitude = 300;
  t2.bearing = 2.5;
  t2.from = 5000;
  t2.to = 30000;
  s.add(t2);
  s.set_impulses(Impulses{0.002, 9000});
  s.set_noise(800, 1300);
  uint64_t h = 1469598103934665603ull;
  bool e_zero = true;
  for (uint64_t n = 0; n < 60000; n++) {
    int16_t x, y, e = 1;
    if (with_e) {
      s.sample(n, &x, &y, &e);
      e_zero = e_zero && e == 0;
    } else {
      s.sample(n, &x, &y);
    }
    for (int16_t v : {x, y}) {
      h ^= uint16_t(v);
      h *= 1099511628211ull;
    }
  }
  h ^= s.clipped();
  h *= 1099511628211ull;
  return e_zero ? h : 0;
}

// Complex amplitude of frequency f (cycles per sample) in x, as sum x[n] exp(-j 2 pi f n)
static cd dft_at(const std::vector<double>& x, double f) {
  cd acc = 0;
  for (size_t i = 0; i < x.size(); i++) acc += x[i] * std::polar(1.0, -2 * kPi * f * double(i));
  return acc;
}

int main() {
  // codes in the usual + / - notation
  auto code_str = [](uint16_t c) {
    std::string s;
    for (int p = 0; p < 8; p++) s += (c >> p) & 1 ? '-' : '+';
    return s;
  };
  check(code_str(kCodeMasterA) == "++--+-+-", "master A code", kCodeMasterA, 0xAC);
  check(code_str(kCodeMasterB) == "+--+++++", "master B code", kCodeMasterB, 0x06);
  check(code_str(kCodeSecondaryA) == "+++++--+", "secondary A code", kCodeSecondaryA, 0x60);
  check(code_str(kCodeSecondaryB) == "+-+-++--", "secondary B code", kCodeSecondaryB, 0xCA);

  // envelope peak and tracking point
  check(std::fabs(envelope(kEnvPeakUs) - 1) < 1e-12, "envelope peak", envelope(kEnvPeakUs), 1);
  check(std::fabs(envelope(kTrackOffsetUs) - std::pow(30.0 / 65, 2) * std::exp(2 - 60.0 / 65)) < 1e-12,
        "envelope at the tracking point", envelope(kTrackOffsetUs),
        std::pow(30.0 / 65, 2) * std::exp(2 - 60.0 / 65));

  // SNR: carrier RMS at the envelope peak over noise RMS in 90-110 kHz, per loop
  {
    Synth s(7);
    Station st;
    st.amplitude = 4000;
    st.bearing = 0.6;
    st.first_toa = 1000.3;
    st.gri = 4000;
    st.pulses = 1;
    s.add(st);
    s.set_snr(0, 10.0);
    for (int l = 0; l < 2; l++) {
      double peak = 0;
      for (double t = 1000.3 + 30; t < 1000.3 + 40; t += 0.01)
        peak = std::max(peak, std::fabs(s.clean(l, t)));
      std::vector<double> x(400000);
      for (size_t i = 0; i < x.size(); i++) x[i] = s.noise(l, 10000000 + i);
      double inband = std::sqrt(band_power(x));
      double snr = 20 * std::log10(peak / std::sqrt(2) / inband);
      char what[64];
      snprintf(what, sizeof what, "loop %d per-pulse SNR (dB)", l);
      check(std::fabs(snr - 10.0) < 0.1, what, snr, 10.0);
      snprintf(what, sizeof what, "loop %d carrier peak (LSB)", l);
      double want = 4000 * std::fabs(l == 0 ? std::cos(0.6) : std::sin(0.6));
      check(std::fabs(peak - want) < 1e-3 * want, what, peak, want);
      double var = 0;
      for (double v : x) var += v * v;
      var /= x.size();
      snprintf(what, sizeof what, "loop %d noise sigma", l);
      check(std::fabs(std::sqrt(var) / s.noise_sigma(l) - 1) < 0.01, what, std::sqrt(var),
            s.noise_sigma(l));
    }
  }

  // carrier phase at the tracking point follows phi(t) = -t/10 turns, for any fractional TOA,
  // ECD and extra phase; the envelope peak moves with the ECD
  {
    double worst_ns = 0, worst_env = 0;
    for (double toa : {5000.0, 5000.25, 5003.5, 5007.875, 5009.1}) {
      for (double ecd : {0.0, 2.5, -1.75}) {
        for (double ph : {0.0, 0.9}) {
          Synth s(1);
          Station st;
          st.amplitude = 1000;
          st.bearing = 0;
          st.first_toa = toa;
          st.gri = 20000;
          st.pulses = 1;
          st.ecd = ecd;
          st.phase = ph;
          s.add(st);
          cd bb = baseband(s, 0, std::floor(toa) + 35);
          double err = wrap(std::arg(bb) - (-2 * kPi * toa / 10 + ph));
          worst_ns = std::max(worst_ns, std::fabs(err) / (2 * kPi) * 10000);
          // envelope peak by a parabola through the baseband magnitude around it
          double best = 0, best_t = 0;
          for (int i = -20; i <= 60; i++) {
            double m = std::abs(baseband(s, 0, std::floor(toa) + 20 + i));
            if (m > best) best = m, best_t = std::floor(toa) + 20 + i;
          }
          double m0 = std::abs(baseband(s, 0, best_t - 1)), m2 = std::abs(baseband(s, 0, best_t + 1));
          double pk = best_t + 0.5 * (m0 - m2) / (m0 - 2 * best + m2);
          worst_env = std::max(worst_env, std::fabs(pk - (toa - kTrackOffsetUs + kEnvPeakUs + ecd)));
        }
      }
    }
    check(worst_ns < 1.0, "carrier phase vs TOA, worst error (ns)", worst_ns, 0);
    check(worst_env < 0.6, "envelope peak vs TOA + ECD, worst error (us)", worst_env, 0);
  }

  // pulse train: spacing, codes, groups, bearing, steps
  {
    Synth s(1);
    Station st;
    st.amplitude = 1000;
    st.bearing = 0.3;
    st.first_toa = 2000;
    st.gri = 9960;
    st.pulses = 8;
    st.spacing = 1000;
    st.code_a = kCodeMasterA;
    st.code_b = kCodeMasterB;
    st.steps.push_back({3, 10.0});
    s.add(st);
    int bad = 0;
    for (int k = 0; k < 5; k++)
      for (int p = 0; p < 8; p++) {
        double tp = 2000 + k * 9960 + p * 1000 + (k >= 3 ? 10 : 0);
        bool neg = (((k & 1) ? kCodeMasterB : kCodeMasterA) >> p) & 1;
        double a = s.clean(0, tp), b = s.clean(1, tp);
        double want = (neg ? -1 : 1) * 1000 * envelope(kTrackOffsetUs);
        if (std::fabs(a - want * std::cos(0.3)) > 1e-6 || std::fabs(b - want * std::sin(0.3)) > 1e-6) bad++;
      }
    check(bad == 0, "pulse signs, places and loop gains", bad, 0);
  }

  // sky wave adds a delayed, scaled, rotated copy
  {
    Synth g(1), sk(1);
    Station st;
    st.amplitude = 1000;
    st.bearing = 0;
    st.first_toa = 3000;
    st.gri = 20000;
    st.pulses = 1;
    g.add(st);
    st.sky.push_back({37.5, 0.6, 1.1});
    sk.add(st);
    double worst = 0;
    for (double t = 2950; t < 3500; t += 0.5) {
      double x = t - 3000 - 37.5;
      double copy = 0.6 * 1000 * envelope(x + kTrackOffsetUs) * std::cos(2 * kPi * x / 10 + 1.1);
      worst = std::max(worst, std::fabs(sk.clean(0, t) - g.clean(0, t) - copy));
    }
    check(worst < 1e-9, "sky-wave copy", worst, 0);
  }

  // CW tone shows at its frequency
  {
    Synth s(1);
    s.add(CwTone{93000, 500, 0.2, 0});
    std::vector<double> x(2000);
    for (int i = 0; i < 2000; i++) x[i] = s.clean(0, i);
    cd acc = 0;
    for (int i = 0; i < 2000; i++) acc += x[i] * std::polar(1.0, -2 * kPi * 93000e-6 * i);
    double amp = 2 * std::abs(acc) / 2000;
    check(std::fabs(amp - 500) < 1, "CW tone amplitude", amp, 500);
  }

  // quantisation: deterministic, random access, saturated
  {
    Synth s(99);
    Station st;
    st.amplitude = 40000;
    st.bearing = 0;
    st.first_toa = 100;
    st.gri = 5000;
    st.pulses = 1;
    s.add(st);
    s.set_noise(3, 3);
    int16_t a1, b1, a2, b2;
    s.sample(12345, &a1, &b1);
    s.sample(100, &a2, &b2);
    s.sample(12345, &a2, &b2);
    check(a1 == a2 && b1 == b2, "random access repeats a sample", a2, a1);
    int16_t pa, pb;
    s.sample(100 + 35, &pa, &pb);
    check(s.clipped() > 0 && pa == -32768, "saturation at the envelope peak", pa, -32768);
  }

  // template: tap j at 4j - TRACK_PT from the tracking point
  {
    auto t = make_template(30, 32000);
    int peak = 0;
    for (int j = 0; j < 64; j++)
      if (int16_t(t[j] & 0xFFFF) > int16_t(t[peak] & 0xFFFF)) peak = j;
    double want_tap = (kEnvPeakUs - kTrackOffsetUs + 30) / 4;
    check(std::fabs(peak - want_tap) <= 0.5, "template peak tap", peak, want_tap);
    double worst = 0, top = 0;
    for (int j = 0; j < 64; j++) top = std::max(top, envelope(4.0 * j - 30 + kTrackOffsetUs));
    for (int j = 0; j < 64; j++) {
      double want = 32000 * envelope(4.0 * j - 30 + kTrackOffsetUs) / top;
      worst = std::max(worst, std::fabs(double(int16_t(t[j] & 0xFFFF)) - want));
      if ((t[j] >> 16) != 0) worst = 1e9;
    }
    check(worst <= 0.5, "template taps, worst difference (LSB)", worst, 0);
    auto t2 = make_template(70, 32000);
    double top2 = 0;
    for (int j = 0; j < 64; j++) top2 = std::max(top2, envelope(4.0 * j - 70 + kTrackOffsetUs));
    double want2 = std::nearbyint(32000 * envelope(4.0 * 20 - 70 + kTrackOffsetUs) / top2);
    check(double(int16_t(t2[20] & 0xFFFF)) == want2 && want2 > 0, "template with TRACK_PT 70, tap 20",
          int16_t(t2[20] & 0xFFFF), want2);
  }

  // front-end response: unit DC gain, symmetric, 117 taps
  {
    auto h = fe_response();
    double sum = 0, asym = 0;
    for (size_t i = 0; i < h.size(); i++) sum += h[i], asym += std::fabs(h[i] - h[h.size() - 1 - i]);
    check(h.size() == 117 && std::fabs(sum - 1) < 1e-12 && asym < 1e-12, "front-end response", sum, 1);
  }

  // ECD weights recover amplitude and delay from the linearised leading edge
  {
    auto pre = fe_response();
    auto t = make_template(30, 32000, kTrackOffsetUs, pre);
    auto w = make_ecd_weights(t, 30, 64, 0, 8, kTrackOffsetUs, pre);
    double worst = 0;
    for (double tau : {-0.5, 0.0, 0.3, 1.0}) {
      // points of a pulse of amplitude 2.5 arriving tau late, through the same correlation
      double a = 0, b = 0;
      for (int j = 0; j < 16; j++) {
        double tj = 4.0 * (j - 8) - tau, acc = 0, r0 = 0;
        for (int i = 0; i < 64; i++) {
          double h = int16_t(t[i] & 0xFFFF);
          int half = int(pre.size()) / 2;
          double e = 0, e0 = 0;
          for (int k = 0; k < int(pre.size()); k++) {
            e += pre[k] * envelope(4.0 * i - 30 + tj + kTrackOffsetUs - (k - half));
            e0 += pre[k] * envelope(4.0 * i - 30 + kTrackOffsetUs - (k - half));
          }
          acc += h * e;
          r0 += h * e0;
        }
        double x = 2.5 * acc / r0;
        a += w.w0[j] * x;
        b += w.w1[j] * x;
      }
      double est = 64 * b / a;
      worst = std::max(worst, std::fabs(est - tau));
      if (tau == 0.0) check(std::fabs(a / w.k0 - 2.5) < 0.01, "ECD fit amplitude", a / w.k0, 2.5);
    }
    check(worst < 0.05, "ECD fit delay, worst error (samples)", worst, 0);
  }

  // data pulse offsets: pulse 2 of group 1 sent 3.3 samples late equals the same pulse moved
  {
    Synth a(1), b(1);
    Station st;
    st.amplitude = 3000;
    st.first_toa = 5000.25;
    st.gri = 6000;
    st.pulses = 4;
    st.spacing = 400;
    Station moved = st;
    moved.pulse_offset = [](int64_t k, unsigned p) { return (k == 1 && p == 2) ? 3.3 : -2.0; };
    moved.offset_limit = 3.3;
    a.add(st);
    b.add(moved);
    double worst = 0;
    for (double t = 10600; t < 11800; t += 0.37) {
      // group 1: pulse 2 at 5000.25 + 6000 + 800
      double want = 0;
      for (unsigned p = 0; p < 4; p++) {
        double off = p == 2 ? 3.3 : -2.0;
        double x = t - (5000.25 + 6000 + 400.0 * p + off);
        double sign = st.negative(1, p) ? -1.0 : 1.0;
        want += sign * 3000 * st.gain(0) * envelope(x + kTrackOffsetUs) * std::cos(2 * kPi * x / 10);
      }
      worst = std::max(worst, std::fabs(b.clean(0, t) - want));
    }
    check(worst < 1e-6, "pulse offsets, worst error (LSB)", worst, 0);
    (void)a;
  }

  // a tone on only between its from and to times
  {
    Synth s(1);
    CwTone c;
    c.freq_hz = 86000;
    c.amplitude = 1000;
    c.from = 100;
    c.to = 200;
    s.add(c);
    check(s.clean(0, 99.5) == 0 && s.clean(0, 200) == 0, "tone off outside its times", s.clean(0, 99.5), 0);
    check(std::fabs(s.clean(0, 150) - 1000 * std::cos(2 * kPi * 86000 * 150e-6)) < 1e-9, "tone inside its times",
          s.clean(0, 150), 1000 * std::cos(2 * kPi * 86000 * 150e-6));
  }

  // Loops unchanged by the E channel: the generator gave this digest for the scenario before the
  // E channel and the directional sources were added, and the E channel stays zero without them
  {
    const uint64_t release = 0x495b00dfb8c8f02cull;
    uint64_t h2 = loop_digest(false), h3 = loop_digest(true);
    check(h2 == release, "loop samples as before the E channel", double(h2 == release), 1);
    check(h3 == release, "the same through the E channel's call, E zero", double(h3 == release), 1);
  }

  // E channel of a station: g exp(j psi) against a loop of unit gain, at 90 and 45 degrees
  for (double psi_deg : {90.0, 45.0}) {
    Synth s(1);
    Station st;
    st.amplitude = 2000;
    st.bearing = 0.5;
    st.first_toa = 4000.3;
    st.gri = 20000;
    st.pulses = 1;
    st.phase = 0.7;
    s.add(st);
    double psi = psi_deg * kPi / 180;
    s.set_e_antenna(0.8, psi);
    cd r = baseband(s, 2, 4040) / baseband(s, 0, 4040);
    cd want = std::polar(0.8, psi) / std::cos(0.5);
    char what[64];
    snprintf(what, sizeof what, "station E/A at psi %.0f, error", psi_deg);
    check(std::abs(r - want) < 1e-3 * std::abs(want), what, std::abs(r - want), 0);
  }

  // sky wave from its own bearing on the loops, and through the E antenna
  {
    Synth g(1), sk(1);
    Station st;
    st.amplitude = 1000;
    st.bearing = 0.2;
    st.first_toa = 3000;
    st.gri = 20000;
    st.pulses = 1;
    g.add(st);
    SkyWave w{37.5, 0.6, 1.1};
    w.bearing = 1.3;
    st.sky.push_back(w);
    sk.add(st);
    g.set_e_antenna(1.0, kPi / 2);
    sk.set_e_antenna(1.0, kPi / 2);
    double worst = 0;
    for (double t = 2950; t < 3500; t += 0.5) {
      double x = t - 3000 - 37.5;
      for (int c = 0; c < 3; c++) {
        double ph = 1.1 + (c == 2 ? kPi / 2 : 0.0);
        double gain = c == 0 ? std::cos(1.3) : c == 1 ? std::sin(1.3) : 1.0;
        double copy = gain * 0.6 * 1000 * envelope(x + kTrackOffsetUs) * std::cos(2 * kPi * x / 10 + ph);
        worst = std::max(worst, std::fabs(sk.clean(c, t) - g.clean(c, t) - copy));
      }
    }
    check(worst < 1e-9, "sky wave from its own bearing, three channels", worst, 0);
  }

  // CW tone: loop gains by its bearing, E channel g exp(j psi)
  {
    Synth s(1);
    s.set_e_antenna(1.0, kPi / 4);
    s.add(CwTone{96500, 800, 0.3, 2.0});
    std::vector<double> x[3];
    for (int c = 0; c < 3; c++)
      for (int i = 0; i < 4000; i++) x[c].push_back(s.clean(c, i));
    cd d[3];
    for (int c = 0; c < 3; c++) d[c] = dft_at(x[c], 0.0965);
    cd want_e = std::polar(1.0, kPi / 4) / std::cos(2.0);
    double err = std::abs(d[2] / d[0] - want_e) + std::fabs(std::abs(d[1] / d[0]) - std::fabs(std::tan(2.0)));
    check(err < 1e-3, "CW tone on three channels, error", err, 0);
  }

  // band noise: RMS per channel, power inside the band, steering and receiver noise
  {
    Synth s(5);
    s.set_e_antenna(1.0, kPi / 2);
    BandNoise bn;
    bn.rms = 1000;
    bn.bearing = 0.9;
    bn.bandwidth_hz = 100000;
    s.add(bn);
    const int n = 100000;
    std::vector<double> x[3];
    for (int c = 0; c < 3; c++) x[c].resize(n);
    for (int i = 0; i < n; i++)
      for (int c = 0; c < 3; c++) x[c][i] = s.interference(c, uint64_t(i) + 777);
    for (int c = 0; c < 3; c++) {
      double var = 0;
      for (double v : x[c]) var += v * v;
      double rms = std::sqrt(var / n), want = 1000 * std::fabs(s.channel_gain(c, 0.9));
      char what[64];
      snprintf(what, sizeof what, "band noise RMS, channel %d", c);
      check(std::fabs(rms / want - 1) < 0.03, what, rms, want);
    }
    // spectrum by 500-sample blocks, 2 kHz bins
    double in = 0, all = 0;
    for (int b = 0; b + 500 <= 40000; b += 500)
      for (int k = 0; k <= 250; k++) {
        cd acc = 0;
        for (int i = 0; i < 500; i++) acc += x[0][b + i] * std::polar(1.0, -2 * kPi * k * i / 500.0);
        double p = std::norm(acc);
        all += p;
        if (std::fabs(k * 2000.0 - 100000) <= 50000) in += p;
      }
    check(in / all > 0.95, "band noise power within 50 to 150 kHz", in / all, 1);
    // baseband by an 81-tap lowpass (cut-off 60 kHz), which removes the image at 200 kHz
    std::vector<double> lp;
    for (int i = -40; i <= 40; i++)
      lp.push_back((i == 0 ? 0.12 : std::sin(2 * kPi * 0.06 * i) / (kPi * i)) * (0.54 + 0.46 * std::cos(kPi * i / 40)));
    cd cross = 0;
    double pa = 0;
    for (int i = 40; i + 40 < n; i += 5) {
      cd za = 0, ze = 0;
      for (int k = -40; k <= 40; k++) {
        cd lo = std::polar(lp[k + 40], -2 * kPi * 0.1 * (i + k));
        za += x[0][i + k] * lo;
        ze += x[2][i + k] * lo;
      }
      cross += ze * std::conj(za);
      pa += std::norm(za);
    }
    cd r = cross / pa, want = std::polar(1.0, kPi / 2) / std::cos(0.9);
    check(std::abs(r - want) < 1e-3 * std::abs(want), "band noise E/A at baseband, error", std::abs(r - want), 0);
  }

  // directional impulses: loop gains per impulse, E channel through the Hilbert transformer
  for (double psi : {0.0, kPi / 2, kPi / 4}) {
    Synth s(9);
    s.set_e_antenna(1.0, psi);
    ImpulseSource is;
    is.probability = 0.01;
    is.amplitude = 5000;
    is.bearing = 0.4;
    s.add(is);
    const int n = 100000;
    std::vector<double> x[3];
    unsigned count = 0;
    double ratio_err = 0;
    for (int i = 0; i < n; i++) {
      for (int c = 0; c < 3; c++) x[c].push_back(s.interference(c, uint64_t(i)));
      if (x[0][i] != 0) count++;
      ratio_err = std::max(ratio_err, std::fabs(x[1][i] * std::cos(0.4) - x[0][i] * std::sin(0.4)));
      if (psi == 0.0) ratio_err = std::max(ratio_err, std::fabs(x[2][i] * std::cos(0.4) - x[0][i]));
    }
    char what[64];
    snprintf(what, sizeof what, "impulses per sample, channel ratios (psi %.2f)", psi);
    check(std::fabs(count / double(n) - 0.01) < 0.002 && ratio_err < 1e-6, what, count / double(n), 0.01);
    cd r = dft_at(x[2], 0.1) / dft_at(x[0], 0.1), want = std::polar(1.0, psi) / std::cos(0.4);
    snprintf(what, sizeof what, "impulses E/A at 100 kHz (psi %.2f), error", psi);
    check(std::abs(r - want) < 0.01 * std::abs(want), what, std::abs(r - want), 0);
  }

  // E channel receiver noise: its own sigma, independent of the loops
  {
    Synth s(3);
    s.set_noise(100, 200, 300);
    const int n = 100000;
    double var = 0, cross = 0;
    for (int i = 0; i < n; i++) {
      double e = s.noise(2, uint64_t(i)), a = s.noise(0, uint64_t(i));
      var += e * e;
      cross += e * a;
    }
    double sigma = std::sqrt(var / n), rho = cross / n / (sigma * 100);
    check(std::fabs(sigma / 300 - 1) < 0.01, "E channel noise sigma", sigma, 300);
    check(std::fabs(rho) < 0.015, "E channel noise against loop A, correlation", rho, 0);
  }

  // parts add up to the sample before rounding
  {
    Synth s(4);
    s.set_e_antenna(1.0, kPi / 4);
    Station st;
    st.amplitude = 3000;
    st.bearing = 1.0;
    st.first_toa = 500;
    st.gri = 4240;
    st.pulses = 8;
    st.spacing = 320;
    s.add(st);
    s.add(CwTone{95000, 400, 0.1, 2.5});
    BandNoise bn;
    bn.rms = 600;
    bn.bearing = -0.5;
    s.add(bn);
    ImpulseSource is;
    is.probability = 0.003;
    is.amplitude = 2000;
    is.bearing = 2.0;
    s.add(is);
    s.set_noise(300, 300, 300);
    double worst = 0;
    for (uint64_t i = 0; i < 6000; i++) {
      int16_t v[3];
      s.sample(i, &v[0], &v[1], &v[2]);
      Parts p;
      s.parts(i, &p);
      for (int c = 0; c < 3; c++) worst = std::max(worst, std::fabs(p.station[c] + p.interferer[c] + p.noise[c] - v[c]));
    }
    check(worst <= 0.5 + 1e-6, "parts against the rounded sample, worst (LSB)", worst, 0.5);
  }

  printf("%s synth_selftest\n", failures ? "FAIL" : "PASS");
  if (failures) printf("FAIL synth_selftest: %d checks failed\n", failures);
  return failures ? 1 : 0;
}
