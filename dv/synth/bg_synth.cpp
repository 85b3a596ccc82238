// eLoran signal synthesizer
#include "bg_synth.h"

#include <algorithm>
#include <cmath>

namespace bgsynth {

double envelope(double x) {
  if (x <= 0 || x >= kTailUs) return 0;
  double r = x / kEnvPeakUs;
  return r * r * std::exp(2.0 - 2.0 * r);
}

double Station::gain(int loop) const { return loop == 0 ? std::cos(bearing) : std::sin(bearing); }

double Station::toa(int64_t k) const {
  double t = first_toa + double(k) * gri;
  for (auto& s : steps)
    if (k >= s.group) t += s.step;
  return t;
}

bool Station::negative(int64_t k, unsigned p) const {
  uint16_t code = (k & 1) ? code_b : code_a;
  return (code >> p) & 1;
}

double Synth::sigma_for_snr(double peak, double snr_db) {
  return (peak / std::sqrt(2.0)) / (std::sqrt(20.0 / 500.0) * std::pow(10.0, snr_db / 20.0));
}

double Synth::snr_for_sigma(double peak, double sigma) {
  return 20.0 * std::log10((peak / std::sqrt(2.0)) / (sigma * std::sqrt(20.0 / 500.0)));
}

void Synth::set_snr(size_t ref, double snr_db) {
  const Station& s = stations_[ref];
  for (int l = 0; l < 2; l++) sigma_[l] = sigma_for_snr(s.amplitude * std::fabs(s.gain(l)), snr_db);
}

double Synth::stations_only(int c, double t) const {
  double v = 0;
  double shift = c == 2 ? e_phase_ : 0.0;
  for (auto& s : stations_) {
    if (s.amplitude == 0) continue;
    double g = channel_gain(c, s.bearing);
    bool own = false;
    for (auto& w : s.sky) own = own || (c < 2 && !std::isnan(w.bearing) && channel_gain(c, w.bearing) != 0);
    if (g == 0 && !own) continue;
    double ph = c == 2 ? s.phase + shift : s.phase;
    double max_sky = 0;
    for (auto& w : s.sky) max_sky = std::max(max_sky, w.delay);
    // groups whose pulses can reach t
    double span = (s.pulses - 1) * s.spacing + kTailUs + max_sky + s.ecd + s.offset_limit + 10;
    int64_t k_hi = int64_t(std::floor((t - s.first_toa + s.track_offset + s.offset_limit + 1) / s.gri)) + 1;
    for (int64_t k = k_hi; k >= k_hi - 2; k--) {
      if (k < s.first_group || k > s.last_group) continue;
      double t0 = s.toa(k);
      if (t < t0 - s.track_offset - s.offset_limit - 1 || t > t0 + span) continue;
      for (unsigned p = 0; p < s.pulses; p++) {
        double tp = t0 + p * s.spacing + (s.pulse_offset ? s.pulse_offset(k, p) : 0.0);
        double x = t - tp;
        // A term whose envelope is zero adds a signed zero, which leaves v as it is (v starts at
        // +0 and never becomes -0), so its cosine is skipped without changing a bit
        double e = envelope(x + s.track_offset - s.ecd);
        double acc = 0, acc_own = 0;
        bool lit = e != 0;
        if (lit) acc = e * std::cos(2 * kPi * x / kCarrierPeriod + ph);
        for (auto& w : s.sky) {
          double xs = x - w.delay;
          double es = envelope(xs + s.track_offset - s.ecd);
          if (es == 0) continue;
          double term = w.rel_amp * es * std::cos(2 * kPi * xs / kCarrierPeriod + ph + w.phase);
          if (c < 2 && !std::isnan(w.bearing))
            acc_own += term * channel_gain(c, w.bearing);
          else
            acc += term;
          lit = true;
        }
        if (!lit) continue;
        double sign = s.negative(k, p) ? -1.0 : 1.0;
        v += sign * s.amplitude * g * acc;
        if (own) v += sign * s.amplitude * acc_own;
      }
    }
  }
  return v;
}

void Synth::tones(int c, double t, double* v) const {
  for (auto& tone : tones_) {
    if (t < tone.from || t >= tone.to) continue;
    double g = channel_gain(c, tone.bearing);
    double ph = c == 2 ? tone.phase + e_phase_ : tone.phase;
    *v += tone.amplitude * g * std::cos(2 * kPi * tone.freq_hz * t * 1e-6 + ph);
  }
}

double Synth::clean(int c, double t) const {
  double v = stations_only(c, t);
  tones(c, t, &v);
  return v;
}

static uint64_t mix64(uint64_t z) {
  z += 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double unit(uint64_t z) { return (double(z >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

double Synth::noise(int c, uint64_t n) const {
  if (sigma_[c] == 0) return 0;
  // Box-Muller on a counter-based generator, so any sample can be drawn in any order
  uint64_t key = mix64(seed_ * 0x100000001B3ull + uint64_t(c) * 0x5851F42D4C957F2Dull);
  double u1 = unit(mix64(key ^ (2 * n)));
  double u2 = unit(mix64(key ^ (2 * n + 1)));
  return sigma_[c] * std::sqrt(-2.0 * std::log(u1)) * std::cos(2 * kPi * u2);
}

// Band noise taps: a Hamming-windowed sinc with its cut-off at half the bandwidth
static constexpr int kBandTaps = 129;
static constexpr size_t kBandCache = 256;

void Synth::add(const BandNoise& b) {
  BandState st;
  st.cfg = b;
  double fc = 0.5 * b.bandwidth_hz * 1e-6;
  double power = 0;
  for (int k = 0; k < kBandTaps; k++) {
    int i = k - kBandTaps / 2;
    double sinc = i == 0 ? 2 * fc : std::sin(2 * kPi * fc * i) / (kPi * i);
    double h = sinc * (0.54 + 0.46 * std::cos(2 * kPi * i / (kBandTaps - 1)));
    st.taps.push_back(h);
    power += h * h;
  }
  // each part of the complex noise has unit variance, so Re{z exp(j w n)} has variance `power`
  st.scale = power > 0 ? b.rms / std::sqrt(power) : 0;
  st.tag.assign(kBandCache, ~0ull);
  st.re.assign(kBandCache, 0);
  st.im.assign(kBandCache, 0);
  bands_.push_back(st);
}

double Synth::white(const BandState& b, uint64_t n, int part) const {
  uint64_t key = mix64(seed_ * 0x9E3779B97F4A7C15ull + b.cfg.salt * 0xD6E8FEB86659FD93ull + uint64_t(part));
  double u1 = unit(mix64(key ^ (2 * n)));
  double u2 = unit(mix64(key ^ (2 * n + 1)));
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2 * kPi * u2);
}

double Synth::spike(const ImpulseSource& s, uint64_t n) const {
  uint64_t z = mix64(seed_ ^ 0x5A5A5A5A5A5A5A5Aull ^ mix64(s.salt * 0x2545F4914F6CDD1Dull) ^ mix64(n));
  if (unit(z) >= s.probability) return 0;
  return (z & 1) ? s.amplitude : -s.amplitude;
}

double Synth::interference(int c, uint64_t n) {
  double v = 0;
  for (auto& b : bands_) {
    double t = double(n);
    if (t < b.cfg.from || t >= b.cfg.to) continue;
    double g = channel_gain(c, b.cfg.bearing);
    if (g == 0 || b.scale == 0) continue;
    // complex baseband of the taps centred on n
    double zr = 0, zi = 0;
    for (int k = 0; k < kBandTaps; k++) {
      uint64_t m = n + uint64_t(kBandTaps / 2) - uint64_t(k);
      size_t slot = m % kBandCache;
      if (b.tag[slot] != m) {
        b.tag[slot] = m;
        b.re[slot] = white(b, m, 0);
        b.im[slot] = white(b, m, 1);
      }
      zr += b.taps[k] * b.re[slot];
      zi += b.taps[k] * b.im[slot];
    }
    double arg = 2 * kPi * b.cfg.centre_hz * 1e-6 * t + (c == 2 ? e_phase_ : 0.0);
    v += g * b.scale * (zr * std::cos(arg) - zi * std::sin(arg));
  }
  for (auto& s : spikes_) {
    double g = channel_gain(c, s.bearing);
    if (g == 0 || s.probability <= 0) continue;
    if (c < 2) {
      v += g * spike(s, n);
      continue;
    }
    // E channel: g (cos psi x - sin psi H{x}) advances every frequency by psi, with H a 63-tap
    // Hamming-windowed Hilbert transformer (h[k] = 2 / (pi k) for odd k)
    double acc = std::cos(e_phase_) * spike(s, n);
    double sp = std::sin(e_phase_);
    if (sp != 0)
      for (int k = 1; k <= 31; k += 2) {
        double h = 2.0 / (kPi * k) * (0.54 + 0.46 * std::cos(kPi * k / 32.0));
        acc -= sp * h * (spike(s, n - uint64_t(k)) - spike(s, n + uint64_t(k)));
      }
    v += g * acc;
  }
  return v;
}

void Synth::sample(uint64_t n, int16_t* a, int16_t* b) { sample(n, a, b, nullptr); }

void Synth::sample(uint64_t n, int16_t* a, int16_t* b, int16_t* e) {
  int16_t* out[3] = {a, b, e};
  double spike = 0;
  if (impulses_.probability > 0) {
    uint64_t z = mix64(seed_ ^ 0xA5A5A5A5ull ^ mix64(n));
    if (unit(z) < impulses_.probability) spike = (z & 1) ? impulses_.amplitude : -impulses_.amplitude;
  }
  bool directional = !bands_.empty() || !spikes_.empty();
  for (int c = 0; c < 3; c++) {
    if (!out[c]) continue;
    double v = clean(c, double(n)) + noise(c, n) + (c < 2 ? spike : 0.0);
    if (directional) v += interference(c, n);
    double r = std::nearbyint(v);
    if (r > 32767) {
      r = 32767;
      clipped_++;
    } else if (r < -32768) {
      r = -32768;
      clipped_++;
    }
    *out[c] = int16_t(r);
  }
}

void Synth::parts(uint64_t n, Parts* p) {
  double spike = 0;
  if (impulses_.probability > 0) {
    uint64_t z = mix64(seed_ ^ 0xA5A5A5A5ull ^ mix64(n));
    if (unit(z) < impulses_.probability) spike = (z & 1) ? impulses_.amplitude : -impulses_.amplitude;
  }
  for (int c = 0; c < 3; c++) {
    p->station[c] = stations_only(c, double(n));
    double v = 0;
    tones(c, double(n), &v);
    p->interferer[c] = v + (c < 2 ? spike : 0.0) + interference(c, n);
    p->noise[c] = noise(c, n);
  }
}

std::array<uint32_t, 64> make_template(unsigned track_pt, double peak, double track_offset,
                                       const std::vector<double>& prefilter) {
  std::array<double, 64> v{};
  int half = int(prefilter.size()) / 2;
  for (int j = 0; j < 64; j++) {
    double x = 4.0 * j - double(track_pt) + track_offset;
    if (prefilter.empty()) {
      v[j] = envelope(x);
    } else {
      double acc = 0;
      for (int i = 0; i < int(prefilter.size()); i++) acc += prefilter[i] * envelope(x - (i - half));
      v[j] = acc;
    }
  }
  double top = 0;
  for (double x : v) top = std::max(top, std::fabs(x));
  std::array<uint32_t, 64> out{};
  for (int j = 0; j < 64; j++) {
    double r = top > 0 ? std::nearbyint(v[j] * peak / top) : 0;
    if (r > 32767) r = 32767;
    if (r < -32767) r = -32767;
    out[j] = uint32_t(uint16_t(int16_t(r)));  // imaginary part 0
  }
  return out;
}

std::vector<double> fe_response() {
  // CIC (1 + z^-1 + z^-2 + z^-3)^4 at 1 MSPS, then the 27-tap FIR at 250 kHz
  const double cic[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
  const double half[14] = {15,    37,   40,   -30,  -216, -485, -693,
                           -601,  21,   1260, 2958, 4727, 6068, 6566};
  double fir[27];
  for (int j = 0; j < 27; j++) fir[j] = half[j < 14 ? j : 26 - j];
  std::vector<double> out(13 + 4 * 26, 0.0);
  for (int j = 0; j < 27; j++)
    for (int i = 0; i < 13; i++) out[4 * j + i] += fir[j] * cic[i];
  double sum = 0;
  for (double v : out) sum += v;
  for (double& v : out) v /= sum;
  return out;
}

static double filtered_env(double x, const std::vector<double>& prefilter) {
  if (prefilter.empty()) return envelope(x);
  int half = int(prefilter.size()) / 2;
  double acc = 0;
  for (int i = 0; i < int(prefilter.size()); i++) acc += prefilter[i] * envelope(x - (i - half));
  return acc;
}

EcdWeights make_ecd_weights(const std::array<uint32_t, 64>& tmpl, unsigned track_pt,
                            unsigned ntaps, unsigned first, unsigned last, double track_offset,
                            const std::vector<double>& prefilter) {
  auto corr = [&](double t) {
    double acc = 0;
    for (unsigned i = 0; i < ntaps; i++)
      acc += double(int16_t(tmpl[i] & 0xFFFF)) *
             filtered_env(4.0 * i - double(track_pt) + t + track_offset, prefilter);
    return acc;
  };
  double r0 = corr(0);
  std::vector<double> sv, dv;
  for (unsigned j = first; j <= last; j++) {
    double t = 4.0 * (int(j) - 8);
    sv.push_back(corr(t) / r0);
    dv.push_back((corr(t + 0.01) - corr(t - 0.01)) / (0.02 * r0));
  }
  // normal equations of M = [s, -d]
  double a11 = 0, a12 = 0, a22 = 0;
  for (size_t k = 0; k < sv.size(); k++) {
    a11 += sv[k] * sv[k];
    a12 += -sv[k] * dv[k];
    a22 += dv[k] * dv[k];
  }
  double det = a11 * a22 - a12 * a12;
  std::vector<double> l0(sv.size()), l1(sv.size());
  for (size_t k = 0; k < sv.size(); k++) {
    double m0 = sv[k], m1 = -dv[k];
    l0[k] = (a22 * m0 - a12 * m1) / det;
    l1[k] = (-a12 * m0 + a11 * m1) / det;
  }
  double top = 0;
  for (size_t k = 0; k < sv.size(); k++) top = std::max({top, std::fabs(l0[k]), std::fabs(l1[k]) / 64});
  EcdWeights w;
  w.k0 = std::pow(2.0, std::floor(std::log2(32767.0 / top)));
  for (size_t k = 0; k < sv.size(); k++) {
    w.w0[first + k] = int16_t(std::lround(w.k0 * l0[k]));
    w.w1[first + k] = int16_t(std::lround(w.k0 * l1[k] / 64));
  }
  return w;
}

}  // namespace bgsynth
