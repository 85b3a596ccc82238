// eLoran signal synthesizer for both loops and the E channel at 1 MSPS, with ground truth
//
// Time is in samples (1 us). A pulse whose tracking point is at T has the carrier
// cos(2 pi (t - T) / 10 + phase), which peaks at T as the slot reference of the interface
// specification does, and the envelope env(t - T + track_offset - ecd) with
// env(x) = (x/65)^2 exp(2 - 2x/65) for x >= 0 (peak 1 at 65 us). A positive ECD delays the
// envelope against the carrier.
//
// Every source is a plane wave from its bearing: loop A takes cos(bearing), loop B sin(bearing)
// and the E channel g exp(j psi), where the E antenna's gain g and phase psi are the same for
// every source. In the E channel each narrowband source has its carrier advanced by psi, so that
// its baseband after the front end's mixer exp(-j 2 pi n / 10) is g exp(j psi) times the one a
// loop of unit gain sees; impulses go through a Hilbert transformer for the same effect.
#pragma once

#include <array>
#include <cmath>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <vector>

namespace bgsynth {

// Standard eLoran phase codes; bit p set makes pulse p negative
constexpr uint16_t kCodeMasterA = 0x00AC;     // + + - - + - + -
constexpr uint16_t kCodeMasterB = 0x0006;     // + - - + + + + +
constexpr uint16_t kCodeSecondaryA = 0x0060;  // + + + + + - - +
constexpr uint16_t kCodeSecondaryB = 0x00CA;  // + - + - + + - -

constexpr double kPi = 3.14159265358979323846;
constexpr double kEnvPeakUs = 65.0;
constexpr double kTailUs = 500.0;         // pulse cut off after this time
constexpr double kTrackOffsetUs = 30.0;   // tracking point on the envelope, ECD 0
constexpr double kCarrierPeriod = 10.0;   // samples

double envelope(double x);

struct SkyWave {
  double delay = 0;      // samples after the ground wave
  double rel_amp = 0;    // amplitude against the ground wave
  double phase = 0;      // extra carrier phase, rad
  double bearing = NAN;  // own bearing on the loops, rad; NaN: the station's
};

struct ToaStep {
  int64_t group = 0;  // applies from this group on
  double step = 0;    // samples added to every later TOA
};

struct Station {
  double first_toa = 0;   // tracking point of pulse 0 of group 0, samples
  double gri = 9960;      // samples, may be fractional
  unsigned pulses = 8;
  double spacing = 1000;  // samples
  uint16_t code_a = kCodeMasterA;  // even groups
  uint16_t code_b = kCodeMasterB;  // odd groups
  double amplitude = 1000;  // peak carrier amplitude at the envelope peak with unit loop gain, LSB
  double ecd = 0;           // samples
  double phase = 0;         // extra carrier phase, rad
  double bearing = kPi / 4; // loop A gain cos, loop B gain sin
  double track_offset = kTrackOffsetUs;
  int64_t first_group = 0;
  int64_t last_group = INT64_MAX;
  std::vector<SkyWave> sky;
  std::vector<ToaStep> steps;
  // Data pulses: samples by which pulse p of group k is sent late (pulse position modulation);
  // every value must lie within +-offset_limit
  std::function<double(int64_t k, unsigned p)> pulse_offset;
  double offset_limit = 0;

  double gain(int loop) const;
  // tracking point of pulse 0 of group k, steps included
  double toa(int64_t k) const;
  bool negative(int64_t k, unsigned p) const;
};

struct CwTone {
  double freq_hz = 0;
  double amplitude = 0;  // peak, LSB, unit loop gain
  double phase = 0;
  double bearing = 0;
  double from = -1e300;  // on for from <= t < to, samples
  double to = 1e300;
};

// Single-sample impulses added alike to both loops (not a plane wave) and never to the E channel
struct Impulses {
  double probability = 0;  // per sample
  double amplitude = 0;    // LSB, sign drawn per impulse
};

// Directional single-sample impulses, sign drawn per impulse
struct ImpulseSource {
  double probability = 0;  // per sample
  double amplitude = 0;    // LSB, unit channel gain
  double bearing = 0;
  uint64_t salt = 1;       // sources with different salts draw independent impulses
};

// Directional Gaussian noise in a band: white complex noise through a lowpass of half the
// bandwidth, moved up to the centre frequency
struct BandNoise {
  double centre_hz = 100000;
  double bandwidth_hz = 100000;
  double rms = 0;  // LSB, unit channel gain
  double bearing = 0;
  double from = -1e300;  // on for from <= n < to, samples
  double to = 1e300;
  uint64_t salt = 1;
};

// One sample split into its sources, per channel (A, B, E), before rounding
struct Parts {
  double station[3] = {0, 0, 0};     // stations and their sky waves
  double interferer[3] = {0, 0, 0};  // tones, band noise and impulses
  double noise[3] = {0, 0, 0};       // receiver noise
};

class Synth {
 public:
  explicit Synth(uint64_t seed = 1) : seed_(seed) {}

  size_t add(const Station& s) {
    stations_.push_back(s);
    return stations_.size() - 1;
  }
  Station& station(size_t i) { return stations_[i]; }
  const Station& station(size_t i) const { return stations_[i]; }
  size_t stations() const { return stations_.size(); }
  void add(const CwTone& c) { tones_.push_back(c); }
  void set_impulses(const Impulses& i) { impulses_ = i; }
  void add(const ImpulseSource& i) { spikes_.push_back(i); }
  void add(const BandNoise& b);

  // E antenna: gain and carrier phase (rad) against a loop of unit gain; gain 0 (the default)
  // leaves every source out of the E channel
  void set_e_antenna(double gain, double phase) {
    e_gain_ = gain;
    e_phase_ = phase;
  }
  double e_gain() const { return e_gain_; }
  double e_phase() const { return e_phase_; }
  // Gain of channel c (0 A, 1 B, 2 E) for a plane wave from `bearing`; the E channel's phase is
  // e_phase()
  double channel_gain(int c, double bearing) const {
    return c == 0 ? std::cos(bearing) : c == 1 ? std::sin(bearing) : e_gain_;
  }

  // Gaussian noise of standard deviation sigma per channel at 1 MSPS, independent per channel
  void set_noise(double sigma_a, double sigma_b) {
    sigma_[0] = sigma_a;
    sigma_[1] = sigma_b;
  }
  void set_noise(double sigma_a, double sigma_b, double sigma_e) {
    set_noise(sigma_a, sigma_b);
    sigma_[2] = sigma_e;
  }
  double noise_sigma(int c) const { return sigma_[c]; }
  // Sets each loop's noise so that station `ref` has a per-pulse SNR of snr_db in that loop
  void set_snr(size_t ref, double snr_db);
  // Noise standard deviation that gives snr_db for a carrier of peak amplitude `peak`:
  // in-band noise RMS is sigma * sqrt(20 kHz / 500 kHz) for white noise at 1 MSPS, and the carrier
  // RMS at the envelope peak is peak / sqrt(2).
  static double sigma_for_snr(double peak, double snr_db);
  static double snr_for_sigma(double peak, double sigma);

  // Stations and tones of one channel at time t (samples, may be fractional), without noise,
  // band noise or impulses
  double clean(int c, double t) const;
  // Stations and their sky waves alone
  double stations_only(int c, double t) const;
  // Receiver noise of one channel at sample n (deterministic in seed and n)
  double noise(int c, uint64_t n) const;
  // Band noise and directional impulses of one channel at sample n
  double interference(int c, uint64_t n);
  // Quantized sample n of both loops (16-bit, rounded, saturated)
  void sample(uint64_t n, int16_t* a, int16_t* b);
  // The same with the E channel; e may be null
  void sample(uint64_t n, int16_t* a, int16_t* b, int16_t* e);
  // Sample n by source, for ground truth
  void parts(uint64_t n, Parts* p);
  uint64_t clipped() const { return clipped_; }

 private:
  struct BandState {
    BandNoise cfg;
    std::vector<double> taps;
    double scale = 0;
    std::vector<uint64_t> tag;  // white noise cache by sample index
    std::vector<double> re, im;
  };
  void tones(int c, double t, double* v) const;
  double spike(const ImpulseSource& s, uint64_t n) const;
  double white(const BandState& b, uint64_t n, int part) const;

  uint64_t seed_;
  std::vector<Station> stations_;
  std::vector<CwTone> tones_;
  Impulses impulses_;
  std::vector<ImpulseSource> spikes_;
  std::vector<BandState> bands_;
  double e_gain_ = 0;
  double e_phase_ = 0;
  double sigma_[3] = {0, 0, 0};
  uint64_t clipped_ = 0;
};

// Template table as software writes it: tap j = {im[31:16], re[15:0]} of the baseband pulse at
// 4j - track_pt samples from the tracking point, ECD 0, peak scaled to `peak` (at most 32767).
// `prefilter` (optional, odd length, centred, unit DC gain) smooths the envelope first, so that a
// front-end response can be folded in.
std::array<uint32_t, 64> make_template(unsigned track_pt, double peak = 32000,
                                       double track_offset = kTrackOffsetUs,
                                       const std::vector<double>& prefilter = {});

// Impulse response at 1 MSPS of the front end's baseband filters (decimating CIC and FIR of the
// front-end section), centred and scaled to unit DC gain, for folding into the template
std::vector<double> fe_response();

// Leading-edge fit weights of the ECD section, as software computes them from the template:
// s(t) = sum h[i] env(4i - track_pt + t) (the envelope through `prefilter`), points t_j = 4 (j - 8)
// for j in [first, last], M = [s_j, -s'(t_j)], L = (M^T M)^-1 M^T, W0 = K0 L[0], W1 = K0 L[1] / 64
// with K0 the largest power of two that keeps every weight within +-32767.
struct EcdWeights {
  int16_t w0[16] = {};
  int16_t w1[16] = {};
  double k0 = 0;
};
EcdWeights make_ecd_weights(const std::array<uint32_t, 64>& tmpl, unsigned track_pt,
                            unsigned ntaps, unsigned first, unsigned last,
                            double track_offset = kTrackOffsetUs,
                            const std::vector<double>& prefilter = {});

}  // namespace bgsynth
