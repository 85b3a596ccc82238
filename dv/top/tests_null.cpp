// Top-level tests of the E channel, the notch link and adaptive nulling
#include <algorithm>
#include <array>
#include <complex>
#include <deque>

#include "bg_model_units.h"
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

using cd = std::complex<double>;
using Weights = std::array<cd, 3>;
constexpr double kPi = bgsynth::kPi;

// Nulling registers, with blocks of 1,024 samples at 250 kHz (about one GRI of 4,240) so that
// matrices follow one another quickly
struct NullSettings {
  unsigned mode = kNullRun;
  unsigned block = 10;  // B
  unsigned smooth = 1;  // A
  unsigned load = 8;    // L
  unsigned den_e = 16;
  unsigned avg = 1;  // K, signature valid after two groups
  unsigned min = 128;
  unsigned thresh = 0;
  unsigned tail = 0;
  bool gate = false;
  bool reset_gate = false;  // NULL_GATE not written: the gate on at THRESH 0 and TAIL 400
};

static uint32_t gate_word(const NullSettings& s) {
  return (s.thresh & 0xFFFF) | ((s.tail & 0xFFF) << kNullGateTailShift) | (s.gate ? kNullGateEn : 0);
}

static void write_null(Env& env, const NullSettings& s) {
  env.write(kNullBlock, s.block | (s.smooth << kNullBlockAShift), 0);
  env.write(kNullLoad, s.load | (s.den_e << kNullLoadDenEShift), 0);
  env.write(kNullAvg, s.avg, 0);
  env.write(kNullMin, s.min, 0);
  if (!s.reset_gate) env.write(kNullGate, gate_word(s), 0);
  env.write(kNullMode, s.mode, 0);
}

// E channel weight that adds the E antenna's signal in phase: conj(exp(j psi)), since the combine
// does not conjugate
static uint32_t e_weight(double psi, double scale = 0.999) {
  return q15_pair(scale * std::cos(psi), -scale * std::sin(psi));
}

// Programmed weights as the block holds them, Q1.15
static Weights programmed(const SlotCfg& c) {
  auto part = [](uint32_t w) { return cd(int16_t(w & 0xFFFF), int16_t(w >> 16)) / 32768.0; };
  return {part(q15_pair(std::cos(c.bearing) * 0.999, 0)), part(q15_pair(std::sin(c.bearing) * 0.999, 0)),
          part(c.weight2)};
}

// Weights of the slot's last group, Q3.15
static Weights slot_weights(Env& env, unsigned s) {
  Weights u;
  for (unsigned l = 0; l < 3; l++)
    u[l] = cd(int32_t(env.read(slot_u_re(s, l))), int32_t(env.read(slot_u_im(s, l)))) / 32768.0;
  return u;
}

// Steering of a plane wave from `bearing` for the synthesizer's E antenna
static Weights steering(const bgsynth::Synth& syn, double bearing) {
  return {cd(std::cos(bearing), 0), cd(std::sin(bearing), 0), std::polar(syn.e_gain(), syn.e_phase())};
}

static cd dot(const Weights& u, const Weights& a) { return u[0] * a[0] + u[1] * a[1] + u[2] * a[2]; }

static std::vector<BgRecord> records_of(Env& env, unsigned s, size_t from = 0) {
  std::vector<BgRecord> out;
  for (size_t i = from; i < env.sb().written.size(); i++)
    if (env.sb().written[i].type() == 1 && env.sb().written[i].slot() == s) out.push_back(env.sb().written[i]);
  return out;
}

static unsigned count_flag(const std::vector<BgRecord>& v, uint32_t flag) {
  unsigned n = 0;
  for (auto& r : v) n += (r.flags() & flag) ? 1 : 0;
  return n;
}

static double mean_snr_db(const std::vector<BgRecord>& v, size_t skip) {
  double s = 0;
  size_t n = 0;
  for (size_t i = skip; i < v.size(); i++, n++) s += v[i].snr() / 256.0;
  return n ? s / double(n) : -999;
}

// A frozen notch of full depth (255) as a floating-point section on the real stream: f0 in 2^-16
// of the sample rate, pole radius 1 - 2^-(w + 3), one state per part
class FrozenNotch {
 public:
  FrozenNotch() = default;
  FrozenNotch(unsigned f0, unsigned width) : on_(true) {
    double c = std::cos(2 * kPi * double(f0) / 65536), r = 1 - std::ldexp(1.0, -int(width + 3));
    b1_ = -2 * c;
    a1_ = -2 * r * c;
    a2_ = r * r;
  }
  double step(int part, double x) {
    if (!on_) return x;
    double* s = state_[part];
    double v = x - a1_ * s[0] - a2_ * s[1];
    double y = v + b1_ * s[0] + s[1];
    s[1] = s[0];
    s[0] = v;
    return y;
  }

 private:
  bool on_ = false;
  double b1_ = 0, a1_ = 0, a2_ = 0;
  double state_[2][2] = {};
};

// The synthesizer's interferer and noise components taken through each channel's frozen notch, if
// any, and the front end's baseband response (fe_response, every fourth sample), as 3 x 3
// covariances, so that the block's own weights can be judged on what they do to each
class Components {
 public:
  explicit Components(bgsynth::Synth* syn) : syn_(syn), h_(bgsynth::fe_response()) {
    ring_.resize(h_.size());
  }
  void clear() {
    for (auto& r : ri_) r.fill(0);
    for (auto& r : rn_) r.fill(0);
    count_ = 0;
  }
  // The block restarts a notch whose settings change, so the state starts afresh here too
  void set_notch(int c, const FrozenNotch& n) {
    notch_[c] = n;
    filled_ = 0;
  }
  // only the converter samples from <= n < to count from now on
  void window(uint64_t from, uint64_t to) {
    clear();
    from_ = from;
    to_ = to;
  }
  // sample n of the converter, in order
  void sample(uint64_t n) {
    if (have_ && n != last_ + 1) filled_ = 0;
    have_ = true;
    last_ = n;
    bgsynth::Parts p;
    syn_->parts(n, &p);
    for (int c = 0; c < 3; c++) {
      p.interferer[c] = notch_[c].step(0, p.interferer[c]);
      p.noise[c] = notch_[c].step(1, p.noise[c]);
    }
    ring_[n % ring_.size()] = p;
    if (++filled_ < ring_.size() || n % 4 || n < from_ || n >= to_) return;
    Weights bi{}, bn{};
    for (size_t k = 0; k < h_.size(); k++) {
      uint64_t m = n - k;
      const bgsynth::Parts& q = ring_[m % ring_.size()];
      cd lo = std::polar(h_[k], -2 * kPi * double(m % 10) / 10);
      for (int c = 0; c < 3; c++) {
        bi[c] += q.interferer[c] * lo;
        bn[c] += q.noise[c] * lo;
      }
    }
    for (int c = 0; c < 3; c++)
      for (int d = 0; d < 3; d++) {
        ri_[c][d] += bi[c] * std::conj(bi[d]);
        rn_[c][d] += bn[c] * std::conj(bn[d]);
      }
    count_++;
  }
  // interferer over noise in the output u^T x, dB
  double inr_db(const Weights& u) const {
    auto power = [&](const std::array<std::array<cd, 3>, 3>& r) {
      cd acc = 0;
      for (int c = 0; c < 3; c++)
        for (int d = 0; d < 3; d++) acc += u[c] * r[c][d] * std::conj(u[d]);
      return acc.real();
    };
    double pn = power(rn_);
    return pn > 0 ? 10 * std::log10(std::max(power(ri_), 1e-30) / pn) : 999;
  }
  // a plane wave of steering a over the noise in the output u^T x, dB, on the steering's scale
  double snr_db(const Weights& u, const Weights& a) const {
    cd acc = 0;
    for (int c = 0; c < 3; c++)
      for (int d = 0; d < 3; d++) acc += u[c] * rn_[c][d] * std::conj(u[d]);
    return 10 * std::log10(std::norm(dot(u, a)) * double(count_) / acc.real());
  }
  uint64_t count() const { return count_; }
  const std::array<std::array<cd, 3>, 3>& interferer() const { return ri_; }
  const std::array<std::array<cd, 3>, 3>& noise() const { return rn_; }

 private:
  bgsynth::Synth* syn_;
  std::vector<double> h_;
  std::vector<bgsynth::Parts> ring_;
  FrozenNotch notch_[3];
  size_t filled_ = 0;
  bool have_ = false;
  uint64_t last_ = 0;
  uint64_t from_ = 0, to_ = UINT64_MAX;
  std::array<std::array<cd, 3>, 3> ri_{}, rn_{};
  uint64_t count_ = 0;
};

// Like fleet_enable, with WEIGHT2, the E antenna and receiver noise on all three channels; a
// Components, when given, sees every sample the converter draws
static void scene_enable(Env& env, Fleet& f, double e_gain, double e_phase, double e_sigma,
                         Components* parts = nullptr) {
  bgsynth::Synth* syn = f.syn.get();
  syn->set_e_antenna(e_gain, e_phase);
  env.adc().source = [syn, parts](uint64_t n, int16_t* a, int16_t* b, int16_t* e) {
    syn->sample(n, a, b, e);
    if (parts) parts->sample(n);
  };
  f.source.assign(f.slots.size(), -1);
  for (size_t i = 0; i < f.slots.size(); i++) {
    const SlotCfg& c = f.slots[i];
    if (f.amplitude[i] > 0) f.source[i] = int(syn->add(station_for(c, f.amplitude[i])));
    write_slot_e(env, c, true);
    env.sb().expect[c.slot] = SlotExpect{c.pulses, c.data_mask, c.data_accum};
  }
  syn->set_noise(f.sigma, f.sigma, e_sigma);
  commit(env, f.mask());
}

// Band noise that lies `inr_db` above the white receiver noise of standard deviation sigma inside
// the band, for a channel of unit gain: white noise spreads over 500 kHz, the band over its width
static bgsynth::BandNoise band_interferer(double bearing, double sigma, double inr_db) {
  bgsynth::BandNoise b;
  b.bearing = bearing;
  b.rms = sigma * std::sqrt(std::pow(10.0, inr_db / 10) * b.bandwidth_hz / 500000.0);
  return b;
}

// Runs until `pulse` pulses into the next group of station st
static void to_mid_group(Env& env, const bgsynth::Station& st, unsigned pulse = 3) {
  double now = double(env.strobes());
  int64_t k = int64_t(std::floor((now - st.first_toa) / st.gri)) + 1;
  uint64_t target = uint64_t(st.toa(k) + pulse * st.spacing);
  env.run_until([&]() { return env.strobes() >= target; }, uint64_t(st.gri) * 64 * 2, "mid-group");
}

// Runs until the strobe of the input sample that starts the next block of 2^b samples at 250 kHz
// (4 x 2^b input samples), then `cycles` more (negative: that many before it)
static void to_block_edge(Env& env, unsigned b, int64_t cycles, unsigned div = 32) {
  uint64_t len = 4ull << b;
  uint64_t edge = (env.strobes() / len + 1) * len;
  if (cycles < 0) {
    uint64_t lead = uint64_t(-cycles) / div + 1;
    if (edge - env.strobes() <= lead) edge += len;
    env.run_until([&]() { return env.strobes() + lead >= edge; }, len * div * 2, "block edge");
    env.run(uint64_t(lead * div + cycles));
    return;
  }
  env.run_until([&]() { return env.strobes() >= edge; }, len * div * 2, "block edge");
  env.run(uint64_t(cycles));
}

// Reads every nulling register once, so that each is compared with the model
static void read_null_block(Env& env) {
  env.write(kNullSnap, 1, 0);
  for (uint16_t a : {kNullMode, kNullBlock, kNullLoad, kNullAvg, kNullMin, kNullGate, kNullStatus, kNullLast,
                     kNullSatCount, kNullSkipCount, kNullFallbackCount, kNullPubCount, kNullMDiag01, kNullMDiag2,
                     kNullMLast})
    env.read(a);
  for (unsigned i = 0; i < 9; i++) env.read(null_r(i));
  for (unsigned i = 0; i < 3; i++) env.read(null_m_off(i));
}

static void read_slot_null(Env& env, unsigned s) {
  env.read(slot_null(s));
  slot_weights(env, s);
}

// Checks a condition that reads registers every `every` cycles
static bool poll(Env& env, const std::function<bool()>& ok, uint64_t max_cycles, const char* what,
                 uint64_t every = 2000) {
  uint64_t end = env.cycle() + max_cycles;
  while (env.cycle() < end) {
    if (ok()) return true;
    env.run(every);
  }
  if (ok()) return true;
  env.chk().fail(env.cycle(), "wait", std::string("timed out waiting for ") + what);
  return false;
}

// One slot with NULL set on a station from 0.3 rad at 3,000 LSB, noise of 300 per channel, the E
// antenna at gain 1 and phase psi
static SlotCfg null_slot(unsigned slot = 0) {
  SlotCfg c;
  c.slot = slot;
  c.bearing = 0.3;
  c.gri = 4240;
  c.spacing = 320;
  c.null = true;
  return c;
}

// ---------------------------------------------------------------------------------------------
// Regression: a random E channel with WEIGHT2 0, NOTCH_LINK 0, the E notches off and NULL_MODE
// OFF gives the records of a zero E channel, bit for bit apart from the group time

// Records without beat 1 (the group time follows the time base, which the register accesses of
// each phase start at a different cycle)
static std::vector<std::array<uint64_t, 3>> record_bodies(Env& env, size_t from) {
  std::vector<std::array<uint64_t, 3>> out;
  for (size_t i = from; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    out.push_back({r.beat[0], r.beat[2], r.beat[3]});
  }
  return out;
}

BG_TEST(top_e_regression, 120000000) {
  const unsigned groups = unsigned(args.opt("groups", 6));
  std::vector<std::array<uint64_t, 3>> phase[2];
  for (int p = 0; p < 2; p++) {
    Fleet f;
    SlotCfg a;
    a.slot = 0;
    a.bearing = 0.7;
    a.pulses = 4;  // the two groups of a GRI do not overlap
    f.add(a, 3000);
    SlotCfg b = a;
    b.slot = 1;
    b.station = 2;
    b.bearing = 2.0;
    b.null = true;  // NULL set with NULL_MODE OFF: the programmed weights exactly
    b.code_a = bgsynth::kCodeSecondaryA;
    b.code_b = bgsynth::kCodeSecondaryB;
    f.add(b, 2500);
    fleet_prepare(env, args, f);
    NullSettings ns;
    ns.mode = kNullOff;
    write_null(env, ns);
    env.write(kNotchLink, 0, 0);
    // fixed starts, so that both phases see the same samples whatever the register timing
    f.slots[0].start = 12000;
    f.slots[1].start = 12000 + 2120;
    expect(env, env.strobes() + 3000 < 12000, "the fixed start lies ahead");
    size_t from = env.sb().written.size();
    // phase 0: the E channel carries both stations through the antenna and noise of 6,000 LSB,
    // which leave the loops' samples as they are
    scene_enable(env, f, p == 0 ? 1.0 : 0.0, kPi / 2, p == 0 ? 6000.0 : 0.0);
    fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "group records");
    fleet_finish(env, f);
    phase[p] = record_bodies(env, from);
    std::sort(phase[p].begin(), phase[p].end());
    for (auto& r : records_of(env, 1, from))
      expect(env, !(r.flags() & (kRecFlagAdaptive | kRecFlagFallback)), "no nulling flag with NULL_MODE OFF");
    for (unsigned s = 0; s < 2; s++) read_slot_null(env, s);
    read_null_block(env);
  }
  printf("e_regression: %zu records with a random E channel, %zu with a zero one\n", phase[0].size(),
         phase[1].size());
  expect(env, phase[0].size() == phase[1].size() && phase[0] == phase[1],
         "records with a random E channel equal those with a zero one");
}

// ---------------------------------------------------------------------------------------------
// E channel weight: two slots on one station, one with WEIGHT2 adding the E channel in phase; the
// E antenna at phase 90 degrees. Three channels of equal noise add 3 dB to the SNR, and the
// carrier TOA does not move.

BG_TEST(top_e_weight, 80000000) {
  const unsigned groups = unsigned(args.opt("groups", 8));
  Fleet f;
  SlotCfg a = null_slot(0);
  a.null = false;
  a.bearing = 0.8;
  f.add(a, 4000);
  SlotCfg b = a;
  b.slot = 1;
  b.weight2 = e_weight(kPi / 2);
  f.add(b, 0);  // the same station
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = f.slots[1].start = base;
  f.sigma = 2000;
  scene_enable(env, f, 1.0, kPi / 2, 2000);
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "group records");
  auto ra = records_of(env, 0), rb = records_of(env, 1);
  double sa = mean_snr_db(ra, 3), sb = mean_snr_db(rb, 3);
  printf("e_weight: mean SNR from group 3 on, loops %.2f dB, loops and E %.2f dB\n", sa, sb);
  expect(env, std::fabs(sb - sa - 3.01) < 1.0, "the E channel adds 3 dB within 1 dB");
  // an E weight of the wrong phase would turn the combined carrier and move the TOA by microseconds
  Stats diff;
  size_t n = std::min(ra.size(), rb.size());
  for (size_t i = 3; i < n; i++) diff.add(record_ctoa_ns(rb[i]) - record_ctoa_ns(ra[i]));
  printf("e_weight: carrier TOA with the E channel %.2f ns after the loops' on average\n", diff.mean());
  expect(env, diff.n() > 0 && std::fabs(diff.mean()) < 50, "the carrier TOA with the E channel within 50 ns of the loops'");
  expect(env, (env.read(weight2(1)) == b.weight2) && env.read(weight2(0)) == 0, "WEIGHT2 read back");
  for (unsigned s = 0; s < 2; s++) read_slot_null(env, s);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Notch link: a CW on loop B alone, notch 0 of every channel enabled, the E channel's frozen on
// its own frequency. Without the link loop B's notch takes the tone and the E notch stays; with it
// all three channels read one frequency on the tone and equal delays; clearing it restarts them.

static uint32_t notch_word(bool freeze, unsigned width, double khz) {
  uint32_t f = uint32_t(std::lround(khz * 1000.0 / 1e6 * 65536.0));
  return 1u | (freeze ? 2u : 0u) | ((width & 7) << 4) | (255u << 8) | (f << 16);
}

static double notch_khz(uint32_t reg) { return double(reg & 0xFFFF) / 65536.0 * 1000.0; }

BG_TEST(top_notch_link, 80000000) {
  const unsigned groups = unsigned(args.opt("groups", 3));
  Fleet f;
  SlotCfg a = null_slot(0);
  a.null = false;
  a.bearing = 0.8;
  f.add(a, 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.syn->add(bgsynth::CwTone{112000, 2000, 0.3, kPi / 2});  // loop B alone (cos 90 degrees rounds to 0)
  env.write(kNotchCtrl, 1 | (9 << 4), 0);
  env.write(notch_cfg(0, 0), notch_word(false, 6, 112.3), 0);
  env.write(notch_cfg(1, 0), notch_word(false, 6, 111.7), 0);
  env.write(notch_cfg(2, 0), notch_word(true, 6, 120.0), 0);
  // the E antenna is off, so the tone reaches loop B only; the E channel has noise
  scene_enable(env, f, 0.0, 0.0, 300);
  auto read_freqs = [&](double* k) {
    for (unsigned l = 0; l < 3; l++) k[l] = notch_khz(env.read(notch_freq(l, 0)));
  };
  double k[3];

  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "records, link off");
  read_freqs(k);
  printf("notch_link off: %.3f %.3f %.3f kHz\n", k[0], k[1], k[2]);
  expect(env, std::fabs(k[1] - 112.0) < 0.3, "link off: loop B's notch on the tone");
  expect(env, std::fabs(k[2] - 120.0) < 0.02, "link off: the E notch frozen on its own frequency");

  env.write(kNotchLink, kNotchLinkEn, 0);
  expect(env, env.read(kNotchLink) == kNotchLinkEn, "NOTCH_LINK reads back");
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "records, link on");
  read_freqs(k);
  printf("notch_link on: %.3f %.3f %.3f kHz\n", k[0], k[1], k[2]);
  // the three reads lie a few samples apart, and an adapting notch moves by at most one LSB of
  // the register per sample; the model checks each read exactly
  double lsb = 1000.0 / 65536;
  expect(env, std::fabs(k[0] - k[1]) <= 2 * lsb && std::fabs(k[1] - k[2]) <= 2 * lsb,
         "link on: one frequency on every channel");
  expect(env, std::fabs(k[0] - 112.0) < 0.3, "link on: the shared notch on the tone");
  // the delays change together once per 256 samples, so a set read across a report is read again
  bool same = false;
  for (int attempt = 0; attempt < 3 && !same; attempt++) {
    uint32_t pd[3] = {env.read(kNotchPhaseDly0), env.read(kNotchPhaseDly1), env.read(kNotchPhaseDly2)};
    uint32_t gd[3] = {env.read(kNotchGroupDly0), env.read(kNotchGroupDly1), env.read(kNotchGroupDly2)};
    same = pd[0] == pd[1] && pd[1] == pd[2] && gd[0] == gd[1] && gd[1] == gd[2] &&
           env.read(kNotchPhaseDly0) == pd[0];
  }
  expect(env, same, "link on: every channel reports the same delays");
  env.read(kNotchClip);
  env.read(kNotchClip2);

  env.write(kNotchLink, 0, 0);
  env.run(2000);
  read_freqs(k);
  expect(env, std::fabs(k[2] - 120.0) < 0.02, "link cleared: the E notch back on its own settings");
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "records, link off again");
  read_freqs(k);
  printf("notch_link off again: %.3f %.3f %.3f kHz\n", k[0], k[1], k[2]);
  expect(env, std::fabs(k[1] - 112.0) < 0.3, "link off again: loop B's notch on the tone");
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Modes under traffic: OFF, RUN, HOLD, RUN and OFF, each written in the middle of a group, with a
// 30 dB band-noise interferer 120 degrees from the station

// Interferer over noise of the slot's weights after each of `groups` records, and the worst of the
// adaptive ones (-999 when none adapted)
struct NullPhase {
  std::vector<BgRecord> rec;
  double last = 0;
  double worst = -999;
};

static NullPhase null_phase(Env& env, Fleet& f, Components& parts, unsigned groups, const char* name) {
  NullPhase p;
  size_t from = env.sb().written.size();
  parts.clear();
  for (unsigned g = 0; g < groups; g++) {
    fleet_run(env, f.mask(), 1, uint64_t(4240) * 32 * 5, name);
    p.rec = records_of(env, 0, from);
    p.last = parts.inr_db(slot_weights(env, 0));
    if (!p.rec.empty() && (p.rec.back().flags() & kRecFlagAdaptive)) p.worst = std::max(p.worst, p.last);
  }
  return p;
}

BG_TEST(top_null_modes, 120000000) {
  const unsigned groups = unsigned(args.opt("groups", 4));
  Fleet f;
  f.add(null_slot(0), 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  // The gate, on at reset, leaves the slot's own pulses out of R. With its station in R the null of
  // single groups scattered from +3 to -29 dB in RUN as in HOLD with the signature over two groups,
  // and stays near the noise with it over eight (top_null_ungated), which would hide what the modes
  // do.
  NullSettings ns;
  ns.mode = kNullOff;
  ns.reset_gate = true;
  write_null(env, ns);
  Components parts(f.syn.get());
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 30));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma, &parts);
  const bgsynth::Station& st = f.syn->station(0);
  auto phase = [&](unsigned mode, const char* name) {
    to_mid_group(env, st);
    env.write(kNullMode, mode, 0);
    NullPhase p = null_phase(env, f, parts, groups, name);
    env.read(slot_null(0));
    env.read(kNullStatus);
    env.read(kNullPubCount);
    char worst[40] = "none adaptive";
    if (p.worst > -999) snprintf(worst, sizeof worst, "%.1f dB in the worst adaptive one", p.worst);
    printf("null_modes %s: %u of %zu records adaptive, interferer %.1f dB over the noise in the last group, %s\n",
           name, count_flag(p.rec, kRecFlagAdaptive), p.rec.size(), p.last, worst);
    return p;
  };

  NullPhase off = phase(kNullOff, "OFF");
  expect(env, count_flag(off.rec, kRecFlagAdaptive | kRecFlagFallback) == 0, "OFF: no nulling flag");
  expect(env, off.last > 10, "OFF: the programmed weights leave the interferer above the noise");
  uint32_t pubs = env.read(kNullPubCount);

  NullPhase run = phase(kNullRun, "RUN");
  expect(env, !run.rec.empty() && (run.rec.back().flags() & kRecFlagAdaptive), "RUN: the last group adaptive");
  expect(env, run.worst > -999 && run.worst <= -10, "RUN: the interferer at least 10 dB below the noise");
  expect(env, env.read(kNullPubCount) > pubs, "RUN: matrices published");
  expect(env, !(env.read(kNullStatus) & kNullStatusIdent), "RUN: the last publication is not the identity");
  env.write(kNullSnap, 1, 0);
  uint32_t m01 = env.read(kNullMDiag01), m2 = env.read(kNullMDiag2);

  NullPhase hold = phase(kNullHold, "HOLD");
  expect(env, count_flag(hold.rec, kRecFlagAdaptive) == hold.rec.size(), "HOLD: every group adaptive");
  expect(env, !hold.rec.empty() && hold.worst > -999 && hold.worst <= -10,
         "HOLD: the held matrix keeps the interferer below the noise");
  read_null_block(env);
  printf("null_modes HOLD: M diagonal 0x%08x 0x%08x before, 0x%08x 0x%08x now\n", m01, m2,
         env.read(kNullMDiag01), env.read(kNullMDiag2));

  NullPhase again = phase(kNullRun, "RUN again");
  expect(env, again.worst > -999 && again.worst <= -10, "RUN again: the interferer below the noise");
  NullPhase last = phase(kNullOff, "OFF again");
  // The group under way at the write, and the next one whose first window can come before the
  // identity's block end, may still take the last matrix; the ones after cannot.
  unsigned late = 0;
  for (size_t i = 2; i < last.rec.size(); i++) late += (last.rec[i].flags() & kRecFlagAdaptive) ? 1 : 0;
  expect(env, last.rec.size() > 2 && late == 0, "OFF again: no adaptive group after the next one");
  expect(env, (env.read(kNullStatus) & kNullStatusIdent) != 0, "OFF again: the identity marker published");
  read_null_block(env);
  fleet_finish(env, f);
}

// The scene of top_null_modes with the gate written off (GATE_EN 0), so that the NULL slot's own
// station stays in R, and with the signature averaged over eight groups (K 3): every adaptive group
// of a RUN phase is judged. +reset_gate+1 leaves NULL_GATE at its reset value instead
// (top_null_gate_reset).
BG_TEST(top_null_ungated, 120000000) {
  const unsigned groups = unsigned(args.opt("groups", 8));
  Fleet f;
  f.add(null_slot(0), 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  ns.avg = 3;
  ns.gate = false;
  ns.reset_gate = args.opt("reset_gate", 0) != 0;
  write_null(env, ns);
  Components parts(f.syn.get());
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 30));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma, &parts);
  fleet_run(env, f.mask(), 9, uint64_t(4240) * 32 * 14, "records while locking");
  NullPhase run = null_phase(env, f, parts, groups, "records in RUN");
  printf("null_ungated: NULL_GATE 0x%08x; %u of %zu records adaptive, interferer %.1f dB over the noise in the worst "
         "adaptive group\n", env.read(kNullGate), count_flag(run.rec, kRecFlagAdaptive), run.rec.size(), run.worst);
  expect(env, count_flag(run.rec, kRecFlagAdaptive) >= groups / 2, "most groups adaptive");
  expect(env, run.worst <= -10, "every adaptive group holds the interferer at least 10 dB below the noise");
  read_slot_null(env, 0);
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// B, L, K and the gate changed around block ends, with a strong tracked station 30 degrees from
// the weak slot

BG_TEST(top_null_settings, 150000000) {
  Fleet f;
  SlotCfg weak = null_slot(0);
  weak.pulses = 4;
  f.add(weak, 2000);
  SlotCfg strong = null_slot(1);
  strong.pulses = 4;
  strong.null = false;
  strong.station = 2;
  strong.bearing = 0.3 + kPi / 6;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  f.add(strong, 20000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.slots[1].start = base + 2120;  // its pulses between the weak slot's groups
  NullSettings ns;
  write_null(env, ns);
  scene_enable(env, f, 1.0, kPi / 4, f.sigma);
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 10, "records before the changes");

  auto snapshot_trace = [&]() {
    env.write(kNullSnap, 1, 0);
    return double(int32_t(env.read(null_r(0)))) + double(int32_t(env.read(null_r(1)))) +
           double(int32_t(env.read(null_r(2))));
  };
  double ungated = snapshot_trace();

  // B from 10 to 11 just before an edge, L to 4 on it, K to 2 just after, the gate 8 cycles after
  NullSettings next = ns;
  next.block = 11;
  to_block_edge(env, ns.block, -40);
  env.write(kNullBlock, next.block | (next.smooth << kNullBlockAShift), 0);
  next.load = 4;
  to_block_edge(env, next.block, 0);
  env.write(kNullLoad, next.load | (next.den_e << kNullLoadDenEShift), 0);
  next.avg = 2;
  to_block_edge(env, next.block, 8);
  env.write(kNullAvg, next.avg, 0);
  next.gate = true;
  next.tail = 400;
  to_block_edge(env, next.block, 8);
  env.write(kNullGate, gate_word(next), 0);
  uint32_t gate_written = env.read(kNullLast);
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 10, "records after the changes");
  uint32_t last = env.read(kNullLast);
  expect(env, ((last + 1) & ((1u << next.block) - 1)) == 0, "blocks end on the new B");

  // With THRESH 0 both slots' intervals are strong, and with the 400-sample tail they leave out
  // 76 % of the samples, every pulse of the strong station whole among them. The gated Rb is then
  // the kept noise, below 10^-3 of the ungated trace, which the strong station sets. With A 1 each
  // gated block halves what is left of the ungated estimate, and a block before the gate can hold
  // up to twice the ungated snapshot (a block of 2^11 samples holds one or two groups of the strong
  // station). After the sixth block end from the write, at least five gated blocks are in Rs, so
  // the ratio lies below 2 x 2^-5 + 10^-3, about 0.064; the check allows 0.1.
  const uint32_t block_len = 1u << next.block;
  poll(env, [&]() { return int32_t(env.read(kNullLast) - (gate_written + 6 * block_len)) >= 0; },
       uint64_t(block_len) * 4 * 32 * 8, "six block ends with the gate", 20000);
  double gated = snapshot_trace();
  printf("null_settings: trace of Rs %.4g before the gate, %.4g with it (ratio %.4f)\n", ungated, gated,
         gated / ungated);
  expect(env, gated < 0.1 * ungated, "the gate leaves the strong station out of R");

  // back down to B 9 and the threshold above every slot's power, then a short tail
  next.block = 9;
  to_block_edge(env, 11, -8);
  env.write(kNullBlock, next.block | (next.smooth << kNullBlockAShift), 0);
  next.thresh = 0xFFFF;
  to_block_edge(env, next.block, 0);
  env.write(kNullGate, gate_word(next), 0);
  fleet_run(env, f.mask(), 3, uint64_t(4240) * 32 * 8, "records after B 9");
  last = env.read(kNullLast);
  expect(env, ((last + 1) & ((1u << next.block) - 1)) == 0, "blocks end on B 9");
  auto weak_rec = records_of(env, 0);
  expect(env, !weak_rec.empty() && (weak_rec.back().flags() & kRecFlagAdaptive), "the weak slot still adaptive");
  read_null_block(env);
  read_slot_null(env, 0);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Reset in the middle of a block with the slot adaptive: the estimate starts afresh, the counters
// clear, and the slot, enabled again, starts on its programmed weights

BG_TEST(top_null_reset, 150000000) {
  Fleet f;
  f.add(null_slot(0), 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + kPi / 2, f.sigma, 20));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), 6, uint64_t(4240) * 32 * 12, "records before the reset");
  auto before = records_of(env, 0);
  expect(env, !before.empty() && (before.back().flags() & kRecFlagAdaptive), "adaptive before the reset");
  read_null_block(env);

  // halfway through a block of 4 x 2^B input samples
  to_block_edge(env, ns.block, int64_t(2) << ns.block << 5);
  size_t from = env.sb().written.size();
  env.reset();
  expect(env, env.read(kNullPubCount) == 0 && env.read(kNullFallbackCount) == 0, "counters cleared by the reset");
  read_slot_null(env, 0);  // compared with the model
  bring_up(env, f.div, f.adc_lat, 0x10000000, 16);
  write_null(env, ns);
  // The sample index starts again from 0 and so does the synthesizer's time line, so the old
  // start lies ahead once more and the same station is there.
  expect(env, env.strobes() + 3000 < base, "the old start lies ahead after the reset");
  write_slot_e(env, f.slots[0], true);
  env.sb().expect[0] = SlotExpect{f.slots[0].pulses, 0, false};
  commit(env, 1);
  fleet_run(env, f.mask(), 7, uint64_t(4240) * 32 * 14, "records after the reset");
  auto after = records_of(env, 0, from);
  printf("null_reset: %zu records after the reset, first flags 0x%04x, last 0x%04x\n", after.size(),
         after.empty() ? 0 : after.front().flags(), after.empty() ? 0 : after.back().flags());
  expect(env, !after.empty() && !(after.front().flags() & (kRecFlagAdaptive | kRecFlagFallback)),
         "the first group after the reset takes neither flag");
  expect(env, !after.empty() && (after.back().flags() & kRecFlagAdaptive), "adaptive again");
  read_null_block(env);
  fleet_finish(env, f);
}

// The first publication after a reset: the block exponent of reset (12) holds for the first
// block, which ends at m = 4,095 counted from the reset, and the written B from then on
BG_TEST(top_null_reset_first, 60000000) {
  env.reset();
  bring_up(env, 32, 3);
  NullSettings ns;
  write_null(env, ns);
  bgsynth::Synth syn(args.seed);
  syn.set_e_antenna(1.0, kPi / 2);
  syn.set_noise(300, 300, 300);
  env.adc().source = [&syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) { syn.sample(n, a, b, e); };
  poll(env, [&]() { return env.read(kNullPubCount) >= 2; }, 16384ull * 32 * 3, "two publications");
  to_block_edge(env, ns.block, int64_t(1) << ns.block << 6);
  env.reset();
  expect(env, env.read(kNullPubCount) == 0, "the counters cleared by the reset");
  bring_up(env, 32, 3);
  write_null(env, ns);
  poll(env, [&]() { return env.read(kNullPubCount) >= 1; }, 16384ull * 32 * 3, "the first publication");
  uint32_t first = env.read(kNullLast);
  poll(env, [&]() { return env.read(kNullPubCount) >= 2; }, 4096ull * 32 * 3, "the second publication");
  uint32_t second = env.read(kNullLast);
  printf("null_reset_first: m_last %u then %u after the reset\n", first, second);
  expect(env, first == 4095, "the first block after the reset ends at m = 2^12 - 1");
  expect(env, second == 4095 + (1u << ns.block), "the next one a block of the written B later");
  read_null_block(env);
  env.adc().source = nullptr;
}

// ---------------------------------------------------------------------------------------------
// Saturation. A zero input leaves the loaded matrix without a positive adjugate, so M is published
// saturated and NULL groups fall back; the largest input the converter can give (100 kHz square
// waves on every channel) runs R at its largest. R's clamp needs a baseband mean of 2^31, both
// parts of a channel at -32,768 for a whole block, which no input reaches, so that part is
// compared with the model only.

BG_TEST(top_null_saturation, 150000000) {
  Fleet f;
  f.add(null_slot(0), 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  ns.smooth = 0;  // Rs is the last block's mean, so one block of zeros reaches it
  write_null(env, ns);
  scene_enable(env, f, 1.0, kPi / 4, f.sigma);
  fleet_run(env, f.mask(), 5, uint64_t(4240) * 32 * 10, "records before");
  bgsynth::Synth* syn = f.syn.get();

  // full scale: square waves at 100 kHz, 3 and 5 samples apart
  env.write(kNullSatCount, 0, 0);
  size_t from = env.sb().written.size();
  env.adc().source = [](uint64_t n, int16_t* a, int16_t* b, int16_t* e) {
    *a = (n % 10) < 5 ? 32767 : -32768;
    *b = ((n + 3) % 10) < 5 ? 32767 : -32768;
    *e = ((n + 5) % 10) < 5 ? 32767 : -32768;
  };
  to_block_edge(env, ns.block, 0);
  to_block_edge(env, ns.block, 0);
  to_block_edge(env, ns.block, 600);
  read_null_block(env);
  int32_t d0 = int32_t(env.read(null_r(0)));
  printf("null_saturation: full scale, NULL_SAT_COUNT %u, NULL_R d0 %d\n", env.read(kNullSatCount), d0);
  // the fundamental, 4 / pi of full scale, saturates the front end's output
  expect(env, d0 > (1 << 29), "full-scale input runs R's diagonal near its largest");

  // zero input: the adjugate's diagonal is zero
  env.write(kNullSatCount, 0, 0);
  env.write(kNullFallbackCount, 0, 0);
  env.adc().source = nullptr;
  to_block_edge(env, ns.block, 0);
  to_block_edge(env, ns.block, 0);
  to_block_edge(env, ns.block, 600);
  uint32_t sat = env.read(kNullSatCount);
  expect(env, sat >= 1, "a zero input saturates M");
  expect(env, (env.read(kNullStatus) & kNullStatusSat) != 0, "the last publication carries sat");
  read_null_block(env);
  expect(env, (env.read(kNullMDiag2) & kNullMDiag2Sat) != 0, "the snapshot's M carries sat");
  env.run(uint64_t(4240) * 32 * 2);
  auto during = records_of(env, 0, from);
  unsigned fell = count_flag(during, kRecFlagFallback);
  printf("null_saturation: zero input, NULL_SAT_COUNT %u, %u of %zu records fell back\n", sat, fell,
         during.size());
  expect(env, env.read(kNullFallbackCount) >= 1, "groups on the saturated matrix fall back");

  // Back to the station. The zero input's groups coast with a filtered SNR near -9 dB, so the slot
  // unlocks (OFF_CNT 4) soon after the station returns and its groups fall back as unlocked. The
  // SNR filter (SNR_E 2) needs about four groups to climb above ON and the lock four more in a row
  // (ON_CNT 4), so the slot adapts again about ten groups after the return.
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) { syn->sample(n, a, b, e); };
  size_t back = env.sb().written.size();
  fleet_run(env, f.mask(), 12, uint64_t(4240) * 32 * 18, "records after");
  auto after = records_of(env, 0, back);
  unsigned unlocked_fb = 0, locked_fb = 0;
  for (size_t i = 1; i < after.size(); i++)
    if (after[i].flags() & kRecFlagFallback) {
      if (after[i - 1].flags() & BgRecord::kLock)
        locked_fb++;
      else
        unlocked_fb++;
    }
  printf("null_saturation: station back, %zu records, %u fell back after an unlocked group, %u after a locked one, "
         "last flags 0x%04x\n",
         after.size(), unlocked_fb, locked_fb, after.empty() ? 0 : after.back().flags());
  expect(env, locked_fb <= 1, "after the return only the first group can fall back on a saturated matrix while locked");
  expect(env, !after.empty() && (after.back().flags() & kRecFlagAdaptive), "adaptive again afterwards");
  expect(env, !(env.read(kNullStatus) & kNullStatusSat), "the last publication is not saturated");
  read_null_block(env);
  read_slot_null(env, 0);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Fallback: groups before lock fall back, then adapt; a limit that a^H M a cannot reach makes
// every group fall back, and the counter, the flags and the weight status follow

BG_TEST(top_null_fallback, 150000000) {
  Fleet f;
  SlotCfg c = null_slot(0);
  c.weight2 = e_weight(kPi / 2, 0.5);
  f.add(c, 3000);
  // the first block of reset's B takes about four GRIs, so the slot starts after six
  uint64_t base = fleet_prepare(env, args, f, 26000);
  f.slots[0].start = base;
  NullSettings ns;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 20));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), 6, uint64_t(4240) * 32 * 12, "records while locking");
  auto first = records_of(env, 0);
  unsigned unlocked_steered = 0, unlocked = 0;
  for (size_t i = 1; i < first.size(); i++)
    if (!(first[i - 1].flags() & BgRecord::kLock)) {
      unlocked++;
      unlocked_steered += (first[i].flags() & (kRecFlagAdaptive | kRecFlagFallback)) == kRecFlagAdaptive ? 1 : 0;
    }
  printf("null_fallback: %u groups after an unlocked one, %u on steered weights\n", unlocked, unlocked_steered);
  // not being locked is no reason to fall back
  expect(env, unlocked > 0 && unlocked_steered == unlocked, "groups of an unlocked slot take the steered weights");
  expect(env, !first.empty() && (first.back().flags() & kRecFlagAdaptive), "the locked slot adapts");
  read_slot_null(env, 0);

  // DEN_E 63: a^H M a is never above 2^63
  uint32_t count0 = env.read(kNullFallbackCount);
  NullSettings high = ns;
  high.den_e = 63;
  to_mid_group(env, f.syn->station(0));
  env.write(kNullLoad, high.load | (high.den_e << kNullLoadDenEShift), 0);
  size_t from = env.sb().written.size();
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 8, "records with DEN_E 63");
  auto fb = records_of(env, 0, from);
  unsigned fell = count_flag(fb, kRecFlagFallback);
  uint32_t count1 = env.read(kNullFallbackCount);
  printf("null_fallback: DEN_E 63, %u of %zu records fell back, counter %u to %u\n", fell, fb.size(), count0,
         count1);
  expect(env, fell + 1 >= fb.size() && fell >= 2, "every group after the change falls back");
  expect(env, count1 - count0 >= fell, "the fallback counter counts them");
  expect(env, (env.read(slot_null(0)) & (kSlotNullAdaptive | kSlotNullFallback)) == kSlotNullFallback,
         "SLOT_NULL shows the fallback");
  Weights u = slot_weights(env, 0), w = programmed(c);
  double diff = 0;
  for (int l = 0; l < 3; l++) diff = std::max(diff, std::abs(u[l] - w[l]));
  expect(env, diff == 0, "the weight status holds the programmed weights exactly");

  to_mid_group(env, f.syn->station(0));
  env.write(kNullLoad, ns.load | (ns.den_e << kNullLoadDenEShift), 0);
  fleet_run(env, f.mask(), 3, uint64_t(4240) * 32 * 8, "records with DEN_E 16");
  auto back = records_of(env, 0);
  expect(env, !back.empty() && (back.back().flags() & kRecFlagAdaptive), "adaptive again with DEN_E 16");
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// The E channel and the nulling path in the fewest cycles, short enough for the gate-level run. The
// first block after reset runs on the reset settings (B 12, mode OFF), so its end at input sample
// 16,384 publishes the identity, and the first matrix of RUN comes at the end of the next block of
// B 8, 1,024 samples later. We start the slot three groups before that. ON_CNT 1 locks it after its
// first group and K 0 makes its signature valid after one, so the first group after the matrix
// adapts. The gate takes the slot's own pulses out of R, and MIN 32 keeps the short gated blocks.

BG_TEST(top_null_short, 3000000) {
  constexpr uint64_t kFirstMatrix = (4ull << 12) + (4ull << 8);
  Fleet f;
  SlotCfg c = null_slot(0);
  c.weight2 = e_weight(kPi / 2, 0.5);
  c.lock = 0x0041060C;
  f.add(c, 3000);
  uint64_t base = fleet_prepare(env, args, f, 1000);
  f.slots[0].start = kFirstMatrix + 600 - 3 * uint64_t(c.gri);
  expect(env, f.slots[0].start > base, "the slot starts after the commit");
  NullSettings ns;
  ns.block = 8;
  ns.avg = 0;
  ns.min = 32;
  ns.gate = true;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 20));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 6, "four records");

  auto rec = records_of(env, 0);
  printf("null_short: %zu records, flags", rec.size());
  for (auto& r : rec) printf(" 0x%x", unsigned(r.flags()));
  printf("; %u matrices published, the last for m %u\n", env.read(kNullPubCount), env.read(kNullLast));
  expect(env, rec.size() >= 4, "four records");
  if (rec.size() < 4) return;
  std::vector<BgRecord> before(rec.begin(), rec.begin() + 3);
  expect(env, count_flag(before, kRecFlagAdaptive | kRecFlagFallback) == 0,
         "the groups before the first matrix on the programmed weights");
  expect(env, (rec[3].flags() & kRecFlagAdaptive) != 0, "the group after it adaptive");
  read_null_block(env);
  read_slot_null(env, 0);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// A dead E channel (no antenna, receiver noise only) with WEIGHT2 programmed: the programmed
// weights add its noise to the station, the adaptive weights move off it, and the station keeps
// its gain

BG_TEST(top_null_dead_e, 120000000) {
  Fleet f;
  SlotCfg c = null_slot(0);
  c.weight2 = e_weight(kPi / 2);
  f.add(c, 1500);
  f.sigma = 600;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  ns.mode = kNullOff;
  write_null(env, ns);
  Components parts(f.syn.get());
  scene_enable(env, f, 0.0, 0.0, f.sigma, &parts);
  fleet_run(env, f.mask(), 5, uint64_t(4240) * 32 * 10, "records before nulling");
  auto before = records_of(env, 0);
  double snr0 = mean_snr_db(before, 2);

  to_mid_group(env, f.syn->station(0));
  env.write(kNullMode, kNullRun, 0);
  size_t from = env.sb().written.size();
  fleet_run(env, f.mask(), 10, uint64_t(4240) * 32 * 16, "records with nulling");
  auto after = records_of(env, 0, from);
  double snr1 = mean_snr_db(after, 4);
  Weights u = slot_weights(env, 0), w = programmed(c);
  Weights a = steering(*f.syn, c.bearing);
  cd gain_u = dot(u, a), gain_w = dot(w, a);
  // equal noise on three channels: the programmed weights' output noise is 1 + |w_2|^2 times the
  // loops', so weights that drop the dead channel gain 10 log10(1.998) = 3.0 dB
  double regain = parts.snr_db(u, a) - parts.snr_db(w, a);
  printf("null_dead_e: weights' station over noise %.2f dB better adaptive; record SNR %.2f dB programmed, %.2f dB "
         "adaptive; |u2| %.4f; gain %.4f%+.4fj against %.4f%+.4fj\n",
         regain, snr0, snr1, std::abs(u[2]), gain_u.real(), gain_u.imag(), gain_w.real(), gain_w.imag());
  expect(env, !after.empty() && (after.back().flags() & kRecFlagAdaptive), "adaptive with the E channel dead");
  // the signature's E part is noise of a few percent of the loops' after two groups
  expect(env, std::abs(u[2]) < 0.1 * (std::abs(u[0]) + std::abs(u[1])), "no weight on the dead channel");
  expect(env, std::abs(gain_u - gain_w) < 0.1 * std::abs(gain_w), "the station keeps its gain within 10 %");
  expect(env, regain > 2.5, "the adaptive weights regain the 3 dB that the dead channel's noise took, within 0.5 dB");
  // The records' SNR is an 8-pulse estimate whose noise variance has 7 degrees of freedom, about
  // 2.3 dB RMS per group before the SNR filter, and the filter (SNR_E 2) still lags by about a
  // quarter of the step over groups 4 to 9, so the means are expected about 2.3 dB apart with a
  // spread near 1.4 dB. Only the direction is held.
  expect(env, snr1 > snr0, "the records' SNR rises with the adaptive weights");
  read_slot_null(env, 0);
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Blocks with too few samples: MIN above the block length skips every block, MIN 128 publishes,
// and a gate that leaves out most samples makes blocks skip again

BG_TEST(top_null_few_samples, 150000000) {
  Fleet f;
  f.add(null_slot(0), 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  ns.min = (1u << ns.block) + 1;
  write_null(env, ns);
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  // the first block runs on reset's settings (B 12, MIN 128) and publishes; the written MIN holds
  // from its end on
  poll(env, [&]() { return env.read(kNullPubCount) >= 1; }, 16384ull * 32 * 3, "the first publication");
  env.run(4000);
  env.write(kNullSkipCount, 0, 0);
  uint32_t pubs = env.read(kNullPubCount), last = env.read(kNullLast);
  uint64_t blocks = 6;
  env.run((4ull << ns.block) * 32 * blocks);
  uint32_t skips = env.read(kNullSkipCount);
  printf("null_few_samples: MIN %u, %u blocks skipped in about %llu\n", ns.min, skips, (unsigned long long)blocks);
  expect(env, skips + 1 >= blocks && skips <= blocks + 1, "every block skipped");
  expect(env, env.read(kNullPubCount) == pubs && env.read(kNullLast) == last, "nothing published");
  read_null_block(env);
  std::vector<BgRecord> rec;

  ns.min = 128;
  env.write(kNullMin, ns.min, 0);
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 8, "records with MIN 128");
  expect(env, env.read(kNullPubCount) > pubs, "MIN 128 publishes");
  rec = records_of(env, 0);
  expect(env, !rec.empty() && (rec.back().flags() & kRecFlagAdaptive), "adaptive once published");

  // the slot's own pulses with a long tail cover most of each block
  ns.gate = true;
  ns.tail = 3000;
  ns.min = 900;
  env.write(kNullGate, gate_word(ns), 0);
  env.write(kNullMin, ns.min, 0);
  env.write(kNullSkipCount, 0, 0);
  fleet_run(env, f.mask(), 3, uint64_t(4240) * 32 * 8, "records with the gate");
  skips = env.read(kNullSkipCount);
  printf("null_few_samples: gate with tail %u and MIN %u, %u blocks skipped\n", ns.tail, ns.min, skips);
  expect(env, skips >= 1, "blocks that the gate leaves short are skipped");
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// The NULL bit committed in the middle of a group and cleared again, with a 20 dB interferer

BG_TEST(top_null_commit, 150000000) {
  Fleet f;
  SlotCfg c = null_slot(0);
  c.null = false;
  f.add(c, 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 20));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), 5, uint64_t(4240) * 32 * 10, "records without NULL");
  expect(env, count_flag(records_of(env, 0), kRecFlagAdaptive | kRecFlagFallback) == 0, "no flag without NULL");

  c.null = true;
  to_mid_group(env, f.syn->station(0));
  avoid_open_commit(env, 0);
  write_slot_e(env, c, true);
  commit(env, 1);
  size_t from = env.sb().written.size();
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 8, "records with NULL");
  auto on = records_of(env, 0, from);
  unsigned adaptive = count_flag(on, kRecFlagAdaptive);
  printf("null_commit: %u of %zu records adaptive after the commit\n", adaptive, on.size());
  expect(env, adaptive + 1 >= on.size() && adaptive >= 2, "the groups after the commit point adapt");
  read_slot_null(env, 0);

  c.null = false;
  to_mid_group(env, f.syn->station(0));
  avoid_open_commit(env, 0);
  write_slot_e(env, c, true);
  commit(env, 1);
  from = env.sb().written.size();
  fleet_run(env, f.mask(), 3, uint64_t(4240) * 32 * 8, "records with NULL cleared");
  auto off = records_of(env, 0, from);
  unsigned late = 0;
  for (size_t i = 1; i < off.size(); i++) late += (off[i].flags() & (kRecFlagAdaptive | kRecFlagFallback)) ? 1 : 0;
  expect(env, off.size() > 1 && late == 0, "no flag once NULL is cleared");
  read_slot_null(env, 0);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// A handoff to a slot whose shadow has NULL set: the slot starts on its steered weights and keeps
// adaptive weights through its lock

BG_TEST(top_null_handoff, 200000000) {
  env.reset();
  bring_up(env, 32, 3);
  NullSettings ns;
  write_null(env, ns);
  bgsynth::Synth syn(args.seed);
  syn.set_e_antenna(1.0, kPi / 4);
  bgsynth::Station st;
  st.gri = 4240;
  st.pulses = 8;
  st.spacing = 320;
  st.code_a = bgsynth::kCodeSecondaryA;
  st.code_b = bgsynth::kCodeSecondaryB;
  st.amplitude = 5000;
  st.bearing = 0.3;
  Rng rng(args.seed);
  st.first_toa = double(env.strobes()) + 3000 + rng.uniform() * 2 * st.gri;
  syn.add(st);
  syn.set_snr(0, 15);
  syn.set_noise(syn.noise_sigma(0), syn.noise_sigma(1), syn.noise_sigma(0));
  syn.add(band_interferer(0.3 + 2 * kPi / 3, syn.noise_sigma(0), 10));
  env.adc().source = [&syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) { syn.sample(n, a, b, e); };

  // acquisition of the station in the fewest folds the register takes
  const unsigned folds = 16;
  env.write(kAcqGri, st.gri, 0);
  env.write(kAcqGriFrac, 0, 0);
  env.write(kAcqFolds, folds, 0);
  env.write(kAcqPulses, 8 | (320u << 16), 0);
  env.write(kAcqCodeM, bgsynth::kCodeMasterA | (uint32_t(bgsynth::kCodeMasterB) << 16), 0);
  env.write(kAcqCodeS, bgsynth::kCodeSecondaryA | (uint32_t(bgsynth::kCodeSecondaryB) << 16), 0);
  double top = 0;
  for (int k = 0; k < 16; k++) top = std::max(top, bgsynth::envelope(bgsynth::kTrackOffsetUs + 16 * k));
  for (unsigned k = 0; k < 16; k++)
    env.write(acq_tap(k),
              uint32_t(uint16_t(int16_t(std::lround(bgsynth::envelope(bgsynth::kTrackOffsetUs + 16.0 * k) / top * 32000)))),
              0);
  SlotCfg c = null_slot(2);
  c.station = 9;
  c.code_a = c.code_b = 0;
  write_template(env, c.slot, slot_template(c.track_pt));
  write_slot_e(env, c, false);
  env.write(kAcqCtrl, 1, 0);
  bool done = poll(env, [&]() { return (env.read(kAcqStatus) & 2) != 0; }, uint64_t(st.gri) * 32 * 2 * (folds + 4),
                   "the acquisition pass", 20000);
  if (!done) return;
  unsigned pass = env.read(kPeakPass) & 0xFFFF;
  env.read(peak_reg(0, 0));
  env.read(peak_reg(0, 1));
  env.write(kHandoff, (pass & 0xFFFF) | (0u << 16) | (uint32_t(c.slot) << 24), 0);
  uint32_t hs = 0;
  for (int i = 0; i < 50 && ((hs = env.read(kHandoffStatus)) & 1); i++) env.run(20);
  expect(env, (hs & 0x6) == 0x4 && ((hs >> 8) & 31) == c.slot, "handoff committed for slot 2");
  expect(env, (env.read(shadow(c.slot, kSwCtrl)) & kSwCtrlNull) != 0, "the slot's NULL bit kept by the handoff");
  env.sb().expect[c.slot] = SlotExpect{8, 0, false};
  env.run_until([&]() { return env.sb().slots().count(c.slot) && env.sb().slots().at(c.slot).records >= 8; },
                uint64_t(st.gri) * 32 * 14, "records of the handed-off slot");
  auto rec = records_of(env, c.slot);
  // a matrix is published long before the handoff, so the slot's start group is steered
  expect(env, !rec.empty() && (rec.front().flags() & (kRecFlagAdaptive | kRecFlagFallback | kRecFlagSwitch)) ==
                                  kRecFlagAdaptive,
         "the first group on steered weights, no switch");
  unsigned fb = 0;
  for (size_t i = 1; i < rec.size(); i++)
    if (!(rec[i - 1].flags() & BgRecord::kLock)) fb += (rec[i].flags() & kRecFlagFallback) ? 1 : 0;
  printf("null_handoff: %zu records, %u fell back while unlocked, %u switched, last flags 0x%04x\n", rec.size(), fb,
         count_flag(rec, kRecFlagSwitch), rec.empty() ? 0 : rec.back().flags());
  expect(env, fb == 0, "no group falls back while unlocked");
  expect(env, count_flag(rec, kRecFlagAdaptive) == rec.size(), "the handed-off slot adapts from its first group");
  read_slot_null(env, c.slot);
  read_null_block(env);
  expect(env, env.read(kLostCount) == 0, "no lost window");
  env.adc().source = nullptr;
}

// ---------------------------------------------------------------------------------------------
// 32 slots at DIV 32 with nulling on: every slot on one station and one start, so that 32 first
// windows ask for their weights back to back, and none is lost

BG_TEST(top_null_slots32, 300000000) {
  const unsigned groups = unsigned(args.opt("groups", 6));
  Fleet f;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c = null_slot(s);
    f.add(c, s == 0 ? 3000 : 0);
  }
  uint64_t base = fleet_prepare(env, args, f, 12000);
  for (auto& c : f.slots) c.start = base;
  NullSettings ns;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 20));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 6), "records of 32 slots");
  unsigned adaptive = 0;
  for (unsigned s = 0; s < 32; s++) {
    auto r = records_of(env, s);
    adaptive += !r.empty() && (r.back().flags() & kRecFlagAdaptive) ? 1 : 0;
  }
  printf("null_slots32: %u of 32 slots adaptive in their last group\n", adaptive);
  expect(env, adaptive == 32, "every slot adaptive");
  read_slot_null(env, 0);
  read_slot_null(env, 31);
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// The gate FIFO at the largest front-end backlog that legal settings allow. The converter holds
// its valids at ADC_LAT 4,095 and DIV 32 until the oldest strobe's deadline and then answers all
// 128 pending strobes on consecutive cycles, which the notch bank takes one per 28 cycles, so the
// front end holds about 124 samples after each burst. 32 NULL slots at the least spacing have
// their pulse intervals on the same samples, so every pulse puts 64 intervals in the FIFO, and a
// shorter burst at every pulse's first sample makes the burst two bursts later end where pulse
// p + 2's intervals are sent (first(p) + 256). A third interval per slot would need the samples up
// to first(p) + 55 to be still waiting then, a lag above about 200 samples.
//
// Slot s has its start and its tracking point s samples later than slot 0, which keeps the
// intervals and windows together but puts the 32 tokens on consecutive samples. In the one-start
// case every slot has one start, so the 32 tokens fall due on one sample and, in a burst, the later
// ones are served more than 16 ticks after their tick, still inside the scheduler's tick history.

// Front-end flow from the time base's sample to the 250 kHz beat, after the time-base, front-end
// and notch-bank sections: the sample leaves the time base two cycles after its valid, the notch
// bank takes it three cycles later or 28 cycles after the one before, whichever is later, and the
// beat of m leaves 92 cycles after the bank took sample 4m + 3
struct FeFlow {
  bool any = false;
  uint64_t last_accept = 0;
  uint64_t accepted = 0;  // index of the next sample the notch bank takes
  std::deque<uint64_t> accepts;
  std::deque<std::pair<uint64_t, int64_t>> beats;  // beat-out cycle, m
  int64_t m_out = -1;                              // last beat out

  // sample n ticks in cycle t; returns the lag n - (4 m_out + 3) then, or -1 before the first beat
  int64_t tick(uint64_t n, uint64_t t) {
    if (!any) accepted = n;
    uint64_t acc = any ? std::max(t + 3, last_accept + 28) : t + 3;
    any = true;
    last_accept = acc;
    accepts.push_back(acc);
    if (n % 4 == 3) beats.push_back({acc + 92, int64_t(n / 4)});
    while (!beats.empty() && beats.front().first <= t) {
      m_out = beats.front().second;
      beats.pop_front();
    }
    while (!accepts.empty() && accepts.front() <= t) {
      accepts.pop_front();
      accepted++;
    }
    return m_out < 0 ? -1 : int64_t(n) - (4 * m_out + 3);
  }
  // samples ticked but not yet taken by the notch bank, n included
  uint64_t backlog(uint64_t n) const { return n + 1 - accepted; }
};

static void gate_burst(Env& env, const Args& args, bool one_start) {
  const unsigned groups = unsigned(args.opt("groups", 3));
  const unsigned lat = 4095;
  Fleet f;
  f.adc_lat = lat;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c = null_slot(s);
    if (!one_start) c.track_pt += s;
    f.add(c, s == 0 ? 3000 : 0);
  }
  const SlotCfg& c0 = f.slots[0];
  uint64_t base = fleet_prepare(env, args, f, 6000);
  for (auto& c : f.slots) c.start = base + (c.track_pt - c0.track_pt);
  NullSettings ns;
  ns.reset_gate = true;
  write_null(env, ns);
  f.syn->add(band_interferer(0.3 + 2 * kPi / 3, f.sigma, 20));

  // burst ends at every pulse's first sample, from slot 0's group start in the model
  BgModel* model = env.model();
  auto first_of = [&](uint64_t* first0) {
    uint64_t g = 0;
    uint32_t frac = 0;
    uint16_t seq = 0;
    if (!model || !model->slot_time(c0.slot, &g, &frac, &seq)) return false;
    *first0 = g - c0.track_pt;
    return true;
  };
  env.adc().burst_stop = [&](uint64_t n) {
    uint64_t first0 = 0;
    if (!first_of(&first0) || n < first0) return false;
    return (n - first0) % c0.spacing == 0 && (n - first0) / c0.spacing <= c0.pulses;
  };

  // the lag at every sample, and the interval count the flow implies
  FeFlow flow;
  int64_t lag_max = 0;
  uint64_t backlog_max = 0;
  unsigned full_bursts = 0;
  bool full = false;
  unsigned inflight_max = 0;
  std::vector<int64_t> lag_at_send;  // lag when pulse p + 2's intervals fall due
  env.adc().on_answer = [&](uint64_t n, uint64_t cycle) {
    const uint64_t t = cycle + 2;
    const int64_t lag = flow.tick(n, t);
    const uint64_t backlog = flow.backlog(n);
    lag_max = std::max(lag_max, lag);
    backlog_max = std::max(backlog_max, backlog);
    if (backlog >= 120 && !full) full_bursts++;
    full = backlog >= 120 || (full && backlog > 8);
    uint64_t first0 = 0;
    if (!first_of(&first0) || flow.m_out < 0) return;
    const int64_t removed_upto = 4 * flow.m_out - 52;
    unsigned inflight = 0;
    for (unsigned p = 0; p < c0.pulses; p++) {
      const int64_t first = int64_t(first0 + uint64_t(p) * c0.spacing);
      if (first - 384 <= int64_t(n) && first > removed_upto) inflight++;
      if (p + 2 < c0.pulses && int64_t(n) == first + 256) lag_at_send.push_back(lag);
    }
    inflight_max = std::max(inflight_max, 32 * inflight);
  };
  env.adc().set_bursts(true);

  scene_enable(env, f, 1.0, kPi / 2, f.sigma);
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "records of 32 slots");

  int64_t send_min = INT64_MAX, send_max = 0;
  for (int64_t l : lag_at_send) {
    send_min = std::min(send_min, l);
    send_max = std::max(send_max, l);
  }
  printf("null_gate_burst: %u bursts left 120 samples or more in the front end, at most %llu; lag up to %lld "
         "samples, %lld to %lld when %zu sets of pulse p + 2 intervals fell due (a third interval per slot "
         "needs above about 200); at most %u intervals in flight by the flow\n",
         full_bursts, (unsigned long long)backlog_max, (long long)lag_max, (long long)send_min,
         (long long)send_max, lag_at_send.size(), inflight_max);

  // the stimulus reached what it is for
  expect(env, full_bursts >= 20 * groups, "at least 20 bursts a group left 120 samples in the front end");
  expect(env, lag_at_send.size() >= 6 * groups, "pulse p + 2's intervals fell due at least 6 times a group");
  expect(env, send_min >= 120, "every one of them fell due at the end of a full burst");
  expect(env, inflight_max == 64, "64 intervals in flight at the peaks");

  // the block's outcome, against the model
  expect(env, env.read(kAdcErrCount) == 0, "no framing error: every burst answers pending strobes");
  read_slot_null(env, 0);
  read_slot_null(env, 31);
  read_null_block(env);
  env.adc().set_bursts(false);
  env.adc().on_answer = nullptr;
  env.adc().burst_stop = nullptr;
  fleet_finish(env, f);
}

BG_TEST(top_null_gate_burst, 20000000) { gate_burst(env, args, args.opt("one_start", 0) != 0); }

// Every slot with one start, so the 32 tokens fall due on one sample inside a burst
BG_TEST(top_null_gate_burst_one_start, 20000000) { gate_burst(env, args, true); }

// ---------------------------------------------------------------------------------------------
// Notches that differ per channel: a CW at 95 kHz from 90 degrees under frozen notches on loop B
// and the E channel only, a 30 dB band-noise interferer 120 degrees from the station, nulling in
// RUN. Notching two channels of three makes the interferer rank 2 to the array, so the null is
// shallower than with the link, which puts the same notch on all three channels.

// Weight of each channel on its own notched baseband: the slot's weight times the rotation that
// the tracking unit applies for the channel's reported phase delay (2^-16 samples, 10 samples per
// carrier cycle)
static Weights rotated(Env& env, const Weights& u) {
  const uint16_t reg[3] = {kNotchPhaseDly0, kNotchPhaseDly1, kNotchPhaseDly2};
  Weights v;
  for (int l = 0; l < 3; l++) {
    double tau = double(int32_t(env.read(reg[l]))) / 65536;
    v[l] = u[l] * std::polar(1.0, 2 * kPi * tau / 10);
  }
  return v;
}

BG_TEST(top_null_link_depth, 150000000) {
  const unsigned groups = unsigned(args.opt("groups", 4));
  // the tone and its notch just below the guard band of width 6, which starts at 92.77 kHz
  const unsigned width = 6;
  const double tone_khz = 92.0;
  const unsigned f0 = unsigned(std::lround(tone_khz * 1000.0 / 1e6 * 65536.0));
  Fleet f;
  SlotCfg c = null_slot(0);
  f.add(c, 3000);
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  write_null(env, ns);

  // link off: loop A without a notch, loop B and the E channel frozen on the tone
  env.write(kNotchLink, 0, 0);
  env.write(kNotchCtrl, 1 | (9 << 4), 0);
  env.write(notch_cfg(0, 0), 0, 0);
  env.write(notch_cfg(1, 0), notch_word(true, width, tone_khz), 0);
  env.write(notch_cfg(2, 0), notch_word(true, width, tone_khz), 0);
  Components parts(f.syn.get());
  parts.set_notch(1, FrozenNotch(f0, width));
  parts.set_notch(2, FrozenNotch(f0, width));
  f.syn->add(bgsynth::CwTone{tone_khz * 1000, 2000, 0.3, kPi / 2});
  f.syn->add(band_interferer(c.bearing + 2 * kPi / 3, f.sigma, 30));
  scene_enable(env, f, 1.0, kPi / 2, f.sigma, &parts);
  fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), "records while locking");

  auto measure = [&](const char* name) {
    size_t from = env.sb().written.size();
    parts.clear();
    fleet_run(env, f.mask(), groups, uint64_t(4240) * 32 * (groups + 4), name);
    auto rec = records_of(env, 0, from);
    double inr = parts.inr_db(rotated(env, slot_weights(env, 0)));
    double inr_prog = parts.inr_db(rotated(env, programmed(c)));
    for (unsigned l = 0; l < 3; l++) env.read(notch_freq(l, 0));
    read_slot_null(env, 0);
    printf("null_link_depth %s: %u of %zu records adaptive, interferer %.1f dB over the noise, %.1f dB with the "
           "programmed weights, null %.1f dB\n",
           name, count_flag(rec, kRecFlagAdaptive), rec.size(), inr, inr_prog, inr_prog - inr);
    expect(env, !rec.empty() && (rec.back().flags() & kRecFlagAdaptive), std::string(name) + ": the last group adaptive");
    return inr;
  };
  double off = measure("link off");

  // link on: notch 0 of loop 0's word on every channel
  to_mid_group(env, f.syn->station(0));
  env.write(notch_cfg(0, 0), notch_word(true, width, tone_khz), 0);
  env.write(kNotchLink, kNotchLinkEn, 0);
  parts.set_notch(0, FrozenNotch(f0, width));
  parts.set_notch(1, FrozenNotch(f0, width));
  parts.set_notch(2, FrozenNotch(f0, width));
  fleet_run(env, f.mask(), 2, uint64_t(4240) * 32 * 6, "records after the link");
  double on = measure("link on");
  uint32_t pd[3] = {env.read(kNotchPhaseDly0), env.read(kNotchPhaseDly1), env.read(kNotchPhaseDly2)};
  expect(env, pd[0] == pd[1] && pd[1] == pd[2], "link on: every channel reports the same phase delay");
  expect(env, on <= -10, "link on: the interferer at least 10 dB below the noise");
  expect(env, off > on, "link off: the null shallower than with the link");
  read_null_block(env);
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Cancelling beside an E notch: a weak slot (GRI 5,000) and a station 10 dB stronger (GRI 5,700)
// whose windows collide in most groups, cancel allowed, a notch frozen near 98 kHz on the E
// channel alone (about 9 degrees at 100 kHz) and WEIGHT2 adding the E channel in phase in the weak
// slot. The canceller subtracts from samples that still carry the notch phase, so its E amplitude
// must be the one measured before the notch rotation; one measured after it would leave a
// residual of about -16 dB of the strong pulse, some 740 ns on a single weak pulse. +strong+0
// leaves the strong station out and +notch+0 the notch, so that the two can be told apart.
// +notch_hz+ and +notch_width+ move the E notch. At 98 kHz and width 6 the notch sits where its
// phase delay report no longer describes the pulse; at 90,000 Hz and width 4 the report holds.

static uint32_t cancel_word(unsigned track_pt) {
  auto t = slot_template(track_pt);
  double e = 0;
  for (uint32_t w : t) {
    double re = int16_t(w & 0xFFFF), im = int16_t(w >> 16);
    e += re * re + im * im;
  }
  uint32_t gain = uint32_t(std::min(65535.0, double(std::llround(17592186044416.0 / e))));
  return 0x20 | (1u << 8) | (gain << 16);  // RATIO_CANCEL 0: cancel whatever the ratio
}

BG_TEST(top_null_cancel_notch, 300000000) {
  const unsigned groups = unsigned(args.opt("groups", 20));
  const unsigned settle = 12;
  // the bound sits well below the 740 ns of a post-rotation amplitude, and above the 4 % at most
  // of the source's peak that the grid placement leaves (about 7 degrees on the weak pulse)
  const double bound_ns = 200, rms_ns = 100;
  Fleet f;
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = cancel_word(weak.track_pt);
  weak.weight2 = e_weight(kPi / 2);
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 5700;
  strong.bearing = 1.1;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = cancel_word(strong.track_pt);
  f.add(weak, 2000);
  f.add(strong, double(args.opt("strong", 6300)));
  f.sigma = 60;
  const bool notch = args.opt("notch", 1) != 0;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.slots[1].start = base + 1300;
  env.write(kXrateCtrl, 1u << 16, 0);
  env.write(kNotchLink, 0, 0);
  env.write(kNotchCtrl, 1 | (9 << 4), 0);
  const double notch_khz = double(args.opt("notch_hz", 98000)) / 1000;
  const unsigned notch_width = unsigned(args.opt("notch_width", 6));
  env.write(notch_cfg(2, 0), notch ? notch_word(true, notch_width, notch_khz) : 0, 0);
  scene_enable(env, f, 1.0, kPi / 2, f.sigma);

  // the truth is known only near the time the record arrives
  std::map<size_t, double> err;
  const bgsynth::Station& st = f.syn->station(size_t(f.source[0]));
  env.sb().on_record = [&](const BgRecord& r, uint64_t) {
    double e;
    if (r.type() == 1 && r.slot() == 0 && ctoa_error(env, st, r, &e)) err[env.sb().written.size() - 1] = e;
  };
  fleet_run(env, 1, groups, uint64_t(5700) * 32 * (groups + 4), "records of the weak slot");
  env.sb().on_record = nullptr;

  double delay_deg = double(int32_t(env.read(kNotchPhaseDly2))) / 65536 / 10 * 360;
  printf("null_cancel_notch: E channel phase delay report %.2f degrees of carrier\n", delay_deg);
  if (notch) {
    // asked for inside the guard band of its width, the notch runs on the band's edge with its flag
    bool edge = false;
    const unsigned want = notch_guard_hold(notch_word(true, notch_width, notch_khz) >> 16, notch_width, &edge);
    const uint32_t got = env.read(notch_freq(2, 0));
    printf("null_cancel_notch: E notch asked for %.2f kHz, width %u, runs at %u (%.2f kHz), guard flag %u\n",
           notch_khz, notch_width, got & 0xFFFF, double(got & 0xFFFF) / 65.536, (got & kNotchFreqGuard) ? 1u : 0u);
    expect(env, (got & 0xFFFF) == want && ((got & kNotchFreqGuard) != 0) == edge,
           "the E notch held out of the guard band of its width, guard flag on its edge");
    expect(env, std::fabs(delay_deg) > 2, "the E notch reports a phase delay of a few degrees");
  }

  unsigned records = 0, cancelled = 0;
  Stats all;
  double worst = 0;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() != 0) continue;
    records++;
    bool cancel = (r.flags() & BgRecord::kCancelled) != 0;
    cancelled += cancel ? 1 : 0;
    auto it = err.find(i);
    printf("null_cancel_notch: record %u flags 0x%04x blanked %u carrier TOA error %.1f ns\n", records, r.flags(),
           r.blanked(), it == err.end() ? 0.0 : it->second);
    if (records <= settle || (r.flags() & BgRecord::kCoast) || it == err.end()) continue;
    all.add(it->second);
    worst = std::max(worst, std::fabs(it->second));
  }
  printf("null_cancel_notch: %u records, %u cancelled, carrier TOA RMS %.1f ns mean %.1f ns worst %.1f ns over %zu "
         "settled records\n",
         records, cancelled, all.rms(), all.mean(), worst, all.n());
  expect(env, cancelled > 0, "collisions cancelled in the weak slot");
  expect(env, all.n() >= (groups - settle) / 2, "carrier TOA measured in the weak slot");
  expect(env, worst < bound_ns && all.rms() < rms_ns, "weak slot's carrier TOA on the truth");
  expect(env, env.read(weight2(0)) == weak.weight2, "WEIGHT2 read back");
  fleet_finish(env, f);
}

// Null depth: one NULL slot and a 30 dB band-noise interferer at separations of 30 to 180
// degrees, both E phases, the slot programmed on the loops alone and on the loops and E. The
// slot's own weights are judged on the synthesizer's interferer and noise components against a
// floating-point MVDR formed from the same components with the same steering.

using Cov = std::array<std::array<cd, 3>, 3>;

static double cov_power(const Cov& r, const Weights& u) {
  cd acc = 0;
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) acc += u[c] * r[c][d] * std::conj(u[d]);
  return acc.real();
}

// Inverse of a 3 x 3 matrix by its cofactors
static Cov inverse3(const Cov& m) {
  Cov adj;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      int r0 = (j + 1) % 3, r1 = (j + 2) % 3, c0 = (i + 1) % 3, c1 = (i + 2) % 3;
      adj[i][j] = m[r0][c0] * m[r1][c1] - m[r0][c1] * m[r1][c0];
    }
  cd det = m[0][0] * adj[0][0] + m[0][1] * adj[1][0] + m[0][2] * adj[2][0];
  for (auto& row : adj)
    for (auto& x : row) x /= det;
  return adj;
}

static Weights times(const Cov& m, const Weights& a) {
  Weights out{};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) out[i] += m[i][j] * a[j];
  return out;
}

static cd hdot(const Weights& x, const Weights& y) {
  return std::conj(x[0]) * y[0] + std::conj(x[1]) * y[1] + std::conj(x[2]) * y[2];
}

// MVDR weight in the combine's convention, u = ((w^T a) / (a^H M a)) conj(M a), with M the
// inverse of R loaded by trace(R) 2^-load
static Weights mvdr(const Cov& r, const Weights& a, const Weights& w, unsigned load) {
  Cov loaded = r;
  double trace = (r[0][0] + r[1][1] + r[2][2]).real();
  for (int c = 0; c < 3; c++) loaded[c][c] += trace * std::ldexp(1.0, -int(load));
  Weights ma = times(inverse3(loaded), a);
  cd scale = dot(w, a) / hdot(a, ma);
  Weights u;
  for (int c = 0; c < 3; c++) u[c] = scale * std::conj(ma[c]);
  return u;
}

// SINR of the output u^T x for a station of unit power per channel, dB
static double sinr_db(const Components& parts, const Weights& u, const Weights& a) {
  Cov total;
  for (int c = 0; c < 3; c++)
    for (int d = 0; d < 3; d++) total[c][d] = parts.interferer()[c][d] + parts.noise()[c][d];
  double unit = (parts.noise()[0][0] + parts.noise()[1][1] + parts.noise()[2][2]).real() / 3;
  return 10 * std::log10(std::norm(dot(u, a)) * unit / cov_power(total, u));
}


// Groups settle to settle + measure - 1 of slot 0 with the E antenna on: the records of the
// measured groups, and the weights the last of them used. The model hands a record over earlier
// than the block's ring writer does, so the measured span is fixed by sample index, and the
// weights come from the model's stream of the weights each group used; the block's run reads
// them back as well, against the model.
struct Measured {
  Weights u{};
  std::vector<BgRecord> rec;
};

static Measured measure_groups(Env& env, Fleet& f, Components& parts, double psi, uint32_t gri,
                               unsigned settle, unsigned measure) {
  std::vector<Weights> used;
  env.model()->on_group([&](const BgGroup& g) {
    if (g.hdr.slot != 0 || !g.nullu_valid) return;
    Weights x;
    for (unsigned l = 0; l < 3; l++) x[l] = cd(g.nullu.u_re[l], g.nullu.u_im[l]) / 32768.0;
    used.push_back(x);
  });
  scene_enable(env, f, 1.0, psi, f.sigma, &parts);
  const bgsynth::Station& st = f.syn->station(0);
  uint64_t first = uint64_t(st.toa(settle)), last = uint64_t(st.toa(settle + measure));
  parts.window(first, last);
  env.run_until(
      [&]() {
        // one sample past the window, so that the converter has answered its last strobe
        return env.strobes() > last && env.sb().slots().count(0) && env.sb().slots().at(0).records >= settle + measure;
      },
      uint64_t(gri) * 32 * (settle + measure + 4), "measured groups");
  env.model()->on_group(nullptr);
  Measured m;
  auto all = records_of(env, 0);
  m.rec.assign(all.begin() + std::min<size_t>(settle, all.size()),
               all.begin() + std::min<size_t>(settle + measure, all.size()));
  expect(env, used.size() >= settle + measure, "weights of every measured group");
  if (used.size() >= settle + measure) m.u = used[settle + measure - 1];
  return m;
}

struct DepthCase {
  double separation;  // degrees
  double psi;         // E phase, degrees
  bool with_e;        // programmed weights add the E channel in phase
};

// Trial t: separation 30, 60, ..., 180 by t mod 6, E phase 90 then 45, loops alone then with E
static DepthCase depth_case(unsigned t) {
  return {30.0 * (t % 6 + 1), (t / 6) % 2 ? 45.0 : 90.0, t >= 12};
}

BG_TEST(target_null_depth, 1000000000ull) {
  const unsigned settle = unsigned(args.opt("settle", 8)), measure = unsigned(args.opt("measure", 4));
  TargetDef def;
  def.trials = 24;
  def.per_run = 1;
  def.values = 11;
  // first and last run, 90 and 120 degrees on both programmed weights and both E phases
  def.subset = {0, 9, 14, 23};
  def.subset_parts = 2;
  def.full_parts = 4;
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    DepthCase dc = depth_case(r);
    double psi = dc.psi * kPi / 180;
    Fleet f;
    SlotCfg c = null_slot(0);
    if (dc.with_e) c.weight2 = e_weight(psi);
    f.add(c, 3000);
    uint64_t base = fleet_prepare(env, args, f);
    f.syn.reset(new bgsynth::Synth(args.seed * 100 + r));
    f.slots[0].start = base;
    NullSettings ns;
    ns.reset_gate = true;
    write_null(env, ns);
    Components parts(f.syn.get());
    f.syn->add(band_interferer(c.bearing + dc.separation * kPi / 180, f.sigma, 30));
    Measured m = measure_groups(env, f, parts, psi, c.gri, settle, measure);
    const Weights& u = m.u;
    const std::vector<BgRecord>& rec = m.rec;
    Weights w = programmed(c);
    Weights a = steering(*f.syn, c.bearing);
    Cov total;
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) total[i][j] = parts.interferer()[i][j] + parts.noise()[i][j];
    Weights uf = mvdr(total, a, w, ns.load);
    Weights opt = times(inverse3(total), a);
    for (auto& x : opt) x = std::conj(x);
    TargetRow row;
    row.trial = r;
    row.v = {dc.separation, dc.psi, dc.with_e ? 1.0 : 0.0, parts.inr_db(w), parts.inr_db(u), parts.inr_db(uf),
             sinr_db(parts, u, a), sinr_db(parts, uf, a), sinr_db(parts, opt, a),
             double(count_flag(rec, kRecFlagAdaptive)), double(rec.size())};
    rows->push_back(row);
    if (env.rtl()) {
      slot_weights(env, 0);
      fleet_finish(env, f);
      return;
    }
    // the ring and the slot block need the block; the counts stay zero, so their timing is moot
    env.model_value_ok = [](uint16_t addr) { return addr == kLostCount || addr == kLateCount; };
    expect(env, env.read(kLostCount) == 0, "no lost window");
    expect(env, env.read(kLateCount) == 0, "no late group update");
    env.model_value_ok = nullptr;
    env.adc().source = nullptr;
    env.sb().on_record = nullptr;
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    unsigned held = 0, met = 0;
    for (auto& row : rows) {
      const std::vector<double>& v = row.v;
      // a separation of 90 degrees or more is held unless the programmed weights already null it
      bool hold = v[0] >= 90 && v[3] > -10;
      bool ok = v[4] <= -10 && v[6] >= v[7] - 1 && v[9] == v[10];
      held += hold;
      met += hold && ok;
      printf("null_depth: trial %2u %3.0f degrees, E phase %2.0f, %-11s: interferer %6.1f programmed, "
             "%6.1f adaptive, %6.1f MVDR dB; SINR %6.2f adaptive, %6.2f MVDR, %6.2f optimum dB; "
             "%.0f of %.0f groups adaptive; %s\n",
             row.trial, v[0], v[1], v[2] != 0 ? "loops and E" : "loops", v[3], v[4], v[5], v[6], v[7], v[8], v[9],
             v[10], hold ? (ok ? "held, met" : "held, MISSED") : v[0] < 90 ? "reported" : "reported, programmed null");
    }
    printf("null_depth: %u of %u held trials meet the target\n", met, held);
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, held > 0 && met == held,
           "interferer at least 10 dB below the noise, SINR within 1 dB of the MVDR and every measured group "
           "adaptive at 90 degrees and more");
  };
  run_target(env, args, def);
}

// ---------------------------------------------------------------------------------------------
// E phase error: both slots on one station with WEIGHT2 programmed 10 degrees off the E antenna,
// a 20 dB interferer 90 degrees away, nulling in RUN. Slot 0 keeps the programmed weights and slot
// 1 has NULL set, so the difference of their carrier TOAs over the adaptive groups after slot 1's
// switch to its measured signature is what the nulling moves. The steered groups before the switch
// carry the steered bias, which the switch takes out.

BG_TEST(target_null_phase, 1000000000ull) {
  const unsigned groups = unsigned(args.opt("groups", 48)), settle = unsigned(args.opt("settle", 8));
  TargetDef def;
  def.trials = 4;
  def.per_run = 1;
  def.values = 7;
  def.subset = {0, 3};
  def.subset_parts = 2;
  def.full_parts = 2;
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    // trial r: E phase 90 then 45 degrees, WEIGHT2 10 degrees ahead then behind
    double psi_deg = r < 2 ? 90.0 : 45.0, off_deg = r % 2 ? -10.0 : 10.0;
    double psi = psi_deg * kPi / 180;
    Fleet f;
    SlotCfg plain = null_slot(0);
    plain.null = false;
    plain.weight2 = e_weight(psi + off_deg * kPi / 180);
    f.add(plain, 6000);
    SlotCfg nulled = plain;
    nulled.slot = 1;
    nulled.null = true;
    f.add(nulled, 0);  // the same station
    uint64_t base = fleet_prepare(env, args, f);
    f.syn.reset(new bgsynth::Synth(args.seed * 100 + r));
    f.slots[0].start = f.slots[1].start = base;
    NullSettings ns;
    ns.reset_gate = true;
    write_null(env, ns);
    f.syn->add(band_interferer(plain.bearing + kPi / 2, f.sigma, 20));
    scene_enable(env, f, 1.0, psi, f.sigma);
    const bgsynth::Station& st = f.syn->station(0);
    std::vector<double> err[2];
    std::vector<bool> adaptive;
    int switched = -1;
    env.sb().on_record = [&](const BgRecord& rec, uint64_t) {
      if (rec.type() != 1 || rec.slot() > 1) return;
      double e;
      if (!ctoa_error(env, st, rec, &e)) e = NAN;
      err[rec.slot()].push_back(e);
      if (rec.slot() != 1) return;
      if ((rec.flags() & kRecFlagSwitch) && switched < 0) switched = int(adaptive.size());
      adaptive.push_back((rec.flags() & kRecFlagAdaptive) != 0);
    };
    fleet_run(env, f.mask(), groups, uint64_t(plain.gri) * 32 * (groups + 4), "group records");
    Stats diff, e0, e1;
    size_t n = std::min(err[0].size(), err[1].size());
    for (size_t g = settle; g < n; g++) {
      if (switched < 0 || int(g) <= switched || !adaptive[g] || std::isnan(err[0][g]) || std::isnan(err[1][g]))
        continue;
      diff.add(err[1][g] - err[0][g]);
      e0.add(err[0][g]);
      e1.add(err[1][g]);
    }
    TargetRow row;
    row.trial = r;
    row.v = {psi_deg, off_deg, double(diff.n()), diff.mean(), diff.rms(), e0.mean(), double(switched)};
    rows->push_back(row);
    if (env.rtl()) {
      fleet_finish(env, f);
      return;
    }
    // the ring and the slot block need the block; the counts stay zero, so their timing is moot
    env.model_value_ok = [](uint16_t addr) { return addr == kLostCount || addr == kLateCount; };
    expect(env, env.read(kLostCount) == 0, "no lost window");
    expect(env, env.read(kLateCount) == 0, "no late group update");
    env.model_value_ok = nullptr;
    env.adc().source = nullptr;
    env.sb().on_record = nullptr;
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    double worst = 0;
    for (auto& row : rows) {
      const std::vector<double>& v = row.v;
      printf("null_phase: trial %u E phase %.0f, WEIGHT2 %+.0f degrees off: nulled minus programmed carrier TOA "
             "%.2f ns mean, %.2f ns RMS over %.0f adaptive groups after the switch in group %.0f (programmed slot's "
             "mean error %.2f ns)\n",
             row.trial, v[0], v[1], v[3], v[4], v[2], v[6], v[5]);
      expect(env, v[6] >= 0 && v[6] < settle, "the nulled slot switches to its signature before the measured groups");
      expect(env, v[2] >= groups - settle - 2, "the nulled slot adaptive in the measured groups");
      worst = std::max(worst, std::fabs(v[3]));
    }
    printf("null_phase: worst carrier TOA move %.2f ns\n", worst);
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, worst <= 5.0, "nulling moves the carrier TOA by at most 5 ns");
  };
  run_target(env, args, def);
}

// ---------------------------------------------------------------------------------------------
// A tracked station 30 dB above a weak NULL slot and 30 degrees from it, with the gate on: the weak
// slot's SINR against a run of the same seed without the strong station, a 20 dB band-noise
// interferer 90 degrees from the weak station in both

BG_TEST(target_null_strong, 1000000000ull) {
  // Both stations start together, so beside the strong one the weak slot's first adaptive weights
  // are 13 to 15 dB short and gain about 2.5 dB per group until group 14. We measure the settled
  // cost, after 16 groups.
  const unsigned settle = unsigned(args.opt("settle", 16)), measure = unsigned(args.opt("measure", 4));
  TargetDef def;
  def.trials = 4;
  def.per_run = 1;
  def.values = 5;
  def.subset = {0, 1};
  def.subset_parts = 2;
  def.full_parts = 2;
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    // trials 0 and 1 at E phase 90 degrees, 2 and 3 at 45; the odd one with the strong station
    bool with = r % 2;
    double psi_deg = r < 2 ? 90.0 : 45.0, psi = psi_deg * kPi / 180;
    Fleet f;
    SlotCfg weak = null_slot(0);
    weak.pulses = 4;
    f.add(weak, 600);
    SlotCfg strong = null_slot(1);
    strong.pulses = 4;
    strong.null = false;
    strong.station = 2;
    strong.bearing = weak.bearing + kPi / 6;
    strong.code_a = bgsynth::kCodeSecondaryA;
    strong.code_b = bgsynth::kCodeSecondaryB;
    if (with) f.add(strong, 600 * std::pow(10.0, 30.0 / 20));
    uint64_t base = fleet_prepare(env, args, f);
    f.syn.reset(new bgsynth::Synth(args.seed * 100 + r / 2));
    f.slots[0].start = base;
    if (with) f.slots[1].start = base + 2120;  // its pulses between the weak slot's groups
    // The gate at its reset values leaves both slots out of R. +thresh+ writes it on with that
    // THRESH and +tail+ (400 unless given): the weak slot's P is near 2.5e6 and the strong one's near
    // 2.3e9, so 0x8000 x 2^8 (8.4e6) leaves out the strong station alone.
    NullSettings ns;
    ns.reset_gate = args.opt("thresh", -1) < 0;
    ns.gate = true;
    ns.thresh = unsigned(args.opt("thresh", 0));
    ns.tail = unsigned(args.opt("tail", 400));
    write_null(env, ns);
    Components parts(f.syn.get());
    f.syn->add(band_interferer(weak.bearing + kPi / 2, f.sigma, 20));
    Measured m = measure_groups(env, f, parts, psi, weak.gri, settle, measure);
    const Weights& u = m.u;
    const std::vector<BgRecord>& rec = m.rec;
    TargetRow row;
    row.trial = r;
    row.v = {psi_deg, with ? 1.0 : 0.0, sinr_db(parts, u, steering(*f.syn, weak.bearing)),
             double(count_flag(rec, kRecFlagAdaptive)), double(rec.size())};
    rows->push_back(row);
    if (env.rtl()) {
      slot_weights(env, 0);
      fleet_finish(env, f);
      return;
    }
    // the ring and the slot block need the block; the counts stay zero, so their timing is moot
    env.model_value_ok = [](uint16_t addr) { return addr == kLostCount || addr == kLateCount; };
    expect(env, env.read(kLostCount) == 0, "no lost window");
    expect(env, env.read(kLateCount) == 0, "no late group update");
    env.model_value_ok = nullptr;
    env.adc().source = nullptr;
    env.sb().on_record = nullptr;
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    double worst = -999;
    for (size_t i = 0; i + 1 < rows.size(); i += 2) {
      const TargetRow &alone = rows[i], &beside = rows[i + 1];
      double cost = alone.v[2] - beside.v[2];
      printf("null_strong: E phase %.0f: weak slot's SINR %.2f dB alone, %.2f dB beside the strong station, "
             "cost %.2f dB; %.0f and %.0f of %.0f groups adaptive\n", alone.v[0], alone.v[2], beside.v[2], cost,
             alone.v[3], beside.v[3], alone.v[4]);
      expect(env, alone.v[3] == alone.v[4] && beside.v[3] == beside.v[4] && alone.v[4] == measure,
             "every measured group adaptive");
      worst = std::max(worst, cost);
    }
    printf("null_strong: worst SINR cost %.2f dB\n", worst);
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, worst <= 1.0, "the strong station costs the weak slot at most 1 dB of SINR");
  };
  run_target(env, args, def);
}

// ---------------------------------------------------------------------------------------------
// Nulling before lock. The slot's programmed weights add the E channel (phase 90 degrees) to the
// loops, and band noise 40 dB above the noise 90 degrees from the station passes them at half the
// station's gain, so the slot cannot lock on its programmed weights. The steered weights null it, the
// slot locks, and with K 3 its signature is full after eight locked groups. The signature is taken
// on the channels before the weights, where the interferer stays, so it needs those groups. The gate
// leaves the slot's own pulses out of R, so weights steered off the station do not take it as well.
// The receiver noise is low (60 LSB), so that the nulled slot's carrier TOA holds within a few ns
// from group to group and the switch's step stands out.

// fleet_finish on the block; with the model alone only the counts that stay zero, whose timing is moot
static void finish_either(Env& env, Fleet& f) {
  if (env.rtl()) {
    fleet_finish(env, f);
    return;
  }
  env.model_value_ok = [](uint16_t addr) { return addr == kLostCount || addr == kLateCount; };
  expect(env, env.read(kLostCount) == 0, "no lost window");
  expect(env, env.read(kLateCount) == 0, "no late group update");
  env.model_value_ok = nullptr;
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
}

// Group headers of slot 0 as the model sends them, by sequence number, for the switch phase d, and
// the carrier TOA error of each of its records, taken when the record arrives
struct HeaderLog {
  std::map<uint16_t, BgGrpHdr> by_seq;
  std::map<uint16_t, double> err;
  void attach(Env& env, Fleet& f) {
    env.model()->on_group([this](const BgGroup& g) {
      if (g.hdr.slot == 0) by_seq[g.hdr.seq] = g.hdr;
    });
    Env* ep = &env;
    Fleet* fp = &f;
    env.sb().on_record = [this, ep, fp](const BgRecord& r, uint64_t) {
      double e;
      if (r.type() == 1 && r.slot() == 0 && ctoa_error(*ep, fp->syn->station(0), r, &e)) err[r.seq()] = e;
    };
  }
  int d(const BgRecord& r) const {
    auto it = by_seq.find(r.seq());
    return it == by_seq.end() ? 0 : it->second.switch_phase;
  }
  double e(const BgRecord& r) const {
    auto it = err.find(r.seq());
    return it == err.end() ? NAN : it->second;
  }
};

// One NULL slot with WEIGHT2 `off_deg` off the E antenna's phase and band noise `inr_db` above the
// noise; settings written, not committed
static void pass_scene(Env& env, const Args& args, Fleet& f, double off_deg, unsigned mode, bool zero_weights = false,
                       double inr_db = 40) {
  const double psi = kPi / 2;
  SlotCfg c = null_slot(0);
  c.weight2 = zero_weights ? 0 : e_weight(psi + off_deg * kPi / 180);
  f.add(c, double(args.opt("amp", 700)));
  f.sigma = double(args.opt("sigma", 60));
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  NullSettings ns;
  ns.avg = unsigned(args.opt("avg", 3));
  ns.mode = mode;
  ns.gate = true;
  ns.tail = 400;
  write_null(env, ns);
  f.syn->add(band_interferer(c.bearing + kPi / 2, f.sigma, double(args.opt("inr", long(inr_db)))));
  if (!zero_weights) {
    scene_enable(env, f, 1.0, psi, f.sigma);
    return;
  }
  // scene_enable with both loop weights written as zero before the commit
  bgsynth::Synth* syn = f.syn.get();
  syn->set_e_antenna(1.0, psi);
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) { syn->sample(n, a, b, e); };
  f.source.assign(1, int(syn->add(station_for(f.slots[0], f.amplitude[0]))));
  write_slot_e(env, f.slots[0], true);
  env.write(shadow(0, kSwWeight0), 0, 0);
  env.write(shadow(0, kSwWeight1), 0, 0);
  env.sb().expect[0] = SlotExpect{c.pulses, c.data_mask, c.data_accum};
  syn->set_noise(f.sigma, f.sigma, f.sigma);
  commit(env, f.mask());
}

// Runs until slot 0 has a record with any of `flags` after record `from` of the scoreboard, at most
// `groups` records; returns the slot's records after `from`
static std::vector<BgRecord> run_to_flag(Env& env, Fleet& f, size_t from, uint32_t flags, unsigned groups,
                                         const char* what) {
  for (unsigned g = 0; g < groups; g++) {
    auto rec = records_of(env, 0, from);
    if (count_flag(rec, flags)) return rec;
    fleet_run(env, f.mask(), 1, uint64_t(4240) * 32 * 4, what);
  }
  return records_of(env, 0, from);
}

static int first_with(const std::vector<BgRecord>& v, uint32_t flag, size_t from = 0) {
  for (size_t i = from; i < v.size(); i++)
    if (v[i].flags() & flag) return int(i);
  return -1;
}

// The switch record `s` of `rec` against the one before: carrier TOA step and ECD step, and their
// expected values from d (-10 d / 2^16 samples and 625 d / 1024 ECD units)
struct SwitchStep {
  int d = 0;
  double toa_step = NAN, toa_want = 0, ecd_step = NAN, ecd_want = 0;
};

static SwitchStep switch_step(const HeaderLog& hl, const std::vector<BgRecord>& rec, int s) {
  SwitchStep out;
  if (s < 2 || size_t(s) + 1 >= rec.size()) return out;
  out.d = hl.d(rec[s]);
  out.toa_step = hl.e(rec[s]) - hl.e(rec[s - 1]);
  out.toa_want = -10000.0 * out.d / 65536;
  // the filter's own movement, from the steps on either side of the switch
  const double trend = 0.5 * (rec[s - 1].ecd() - rec[s - 2].ecd() + rec[s + 1].ecd() - rec[s].ecd()) * 0.25;
  out.ecd_step = (rec[s].ecd() - rec[s - 1].ecd()) * 0.25 - trend;
  out.ecd_want = 625.0 * out.d / 1024 * 0.25;
  printf("switch: d %d, carrier TOA step %.1f ns (bias %.1f ns), ECD step %.1f ns beside the filter's own %.1f ns "
         "(shift %.1f ns)\n",
         out.d, out.toa_step, out.toa_want, out.ecd_step, trend, out.ecd_want);
  return out;
}

// Flags of slot 0's records, printed
static void print_flags(const HeaderLog& hl, const char* name, const std::vector<BgRecord>& rec) {
  printf("%s: %zu records, flags, SNR (dB), carrier TOA error and ECD (ns):", name, rec.size());
  for (auto& r : rec) printf(" %x/%.1f/%.0f/%.0f", unsigned(r.flags()), r.snr() / 256.0, hl.e(r), r.ecd() * 0.25);
  printf("\n");
}

// The slot does not lock on its programmed weights with NULL_MODE OFF; in RUN it locks on the
// steered weights and switches to its signature 2^K locked groups later
BG_TEST(top_null_pass_lock, 150000000) {
  Fleet f;
  pass_scene(env, args, f, 0, kNullOff);
  HeaderLog hl;
  hl.attach(env, f);
  fleet_run(env, f.mask(), 6, uint64_t(4240) * 32 * 10, "records with nulling off");
  auto off = records_of(env, 0);
  print_flags(hl, "null_pass_lock", off);
  expect(env, count_flag(off, BgRecord::kLock | kRecFlagAdaptive | kRecFlagFallback | kRecFlagSwitch) == 0,
         "nulling off: no lock and no nulling flag in 6 groups");

  to_mid_group(env, f.syn->station(0));
  env.write(kNullMode, kNullRun, 0);
  size_t from = env.sb().written.size();
  auto on = run_to_flag(env, f, from, kRecFlagSwitch, 30, "records until the switch");
  fleet_run(env, f.mask(), 3, uint64_t(4240) * 32 * 6, "records after the switch");
  on = records_of(env, 0, from);
  print_flags(hl, "null_pass_lock", on);
  const int a = first_with(on, kRecFlagAdaptive), l = first_with(on, BgRecord::kLock),
            s = first_with(on, kRecFlagSwitch);
  expect(env, a >= 0 && l > a, "steered groups before the lock");
  expect(env, s >= 0 && s == l + 1 + (1 << args.opt("avg", 3)), "the switch 2^K + 1 groups after the lock record");
  expect(env, count_flag(on, kRecFlagSwitch) == 1 && count_flag(on, kRecFlagFallback) == 0, "one switch, no fallback");
  bool held = a >= 0;
  for (size_t i = a >= 0 ? size_t(a) : 0; held && i < on.size(); i++) held = (on[i].flags() & kRecFlagAdaptive) != 0;
  expect(env, held, "adaptive from the first matrix on");
  bool locked = l >= 0;
  for (size_t i = l >= 0 ? size_t(l) : 0; locked && i < on.size(); i++) locked = (on[i].flags() & BgRecord::kLock) != 0;
  expect(env, locked, "locked from the lock record on");
  // the loop's own step in a locked group is a few ns at this SNR
  SwitchStep st = switch_step(hl, on, s);
  expect(env, std::fabs(st.toa_step - st.toa_want) < 30, "the carrier TOA moves by the switch phase");
  expect(env, std::fabs(st.ecd_step - st.ecd_want) < 60 + 0.5 * std::fabs(st.ecd_want), "the ECD filter moves with it");
  if (env.rtl()) {
    read_slot_null(env, 0);
    read_null_block(env);
  }
  env.model()->on_group(nullptr);
  finish_either(env, f);
}

// WEIGHT2 60 degrees off the E antenna and a 10 dB interferer, so that the slot locks and its
// signature is clean. The programmed weights receive the station with the phase of w^T a, about 30
// degrees (830 ns) off, and the measured weights keep that phase; the steered weights add the steered
// bias to it, which the switch takes out of the loop once (the carrier TOA and the windows move, the
// ECD filter with them).
BG_TEST(top_null_switch_bias, 150000000) {
  Fleet f;
  pass_scene(env, args, f, 60, kNullRun, false, 10);
  HeaderLog hl;
  hl.attach(env, f);
  auto on = run_to_flag(env, f, 0, kRecFlagSwitch, 30, "records until the switch");
  fleet_run(env, f.mask(), 4, uint64_t(4240) * 32 * 8, "records after the switch");
  on = records_of(env, 0);
  print_flags(hl, "null_switch_bias", on);
  const int a = first_with(on, kRecFlagAdaptive), l = first_with(on, BgRecord::kLock),
            s = first_with(on, kRecFlagSwitch);
  expect(env, a >= 1 && s >= 3 && s == l + 1 + (1 << args.opt("avg", 3)),
         "programmed weights before the first matrix, the switch 2^K + 1 groups after the lock record");
  expect(env, count_flag(on, kRecFlagSwitch) == 1 && count_flag(on, kRecFlagFallback) == 0 &&
                  a >= 0 && count_flag(on, kRecFlagAdaptive) == on.size() - size_t(a),
         "adaptive from the first matrix on, one switch, no fallback");
  expect(env, count_flag(on, BgRecord::kSlip) == 0, "no slip");
  SwitchStep st = switch_step(hl, on, s);
  expect(env, std::abs(st.d) > 1000, "a steered bias above 5.5 degrees");
  expect(env, std::fabs(st.toa_step - st.toa_want) < 30, "the carrier TOA moves by the steered bias at the switch");
  expect(env, std::fabs(st.ecd_step - st.ecd_want) < 60 + 0.5 * std::fabs(st.ecd_want), "the ECD filter moves with it");
  Stats programmed, steered, measured;
  for (int i = 0; i < a; i++) programmed.add(hl.e(on[size_t(i)]));
  for (int i = std::max(a, s - 3); i < s; i++) steered.add(hl.e(on[size_t(i)]));
  for (size_t i = size_t(std::max(s, 0)) + 1; i < on.size(); i++) measured.add(hl.e(on[i]));
  printf("null_switch_bias: carrier TOA error %.1f ns on the programmed weights, %.1f ns steered before the switch, "
         "%.1f ns measured after it\n", programmed.mean(), steered.mean(), measured.mean());
  expect(env, measured.n() >= 3 && std::fabs(measured.mean() - programmed.mean()) < 40,
         "the measured weights keep the programmed weights' phase");
  expect(env, std::fabs(measured.mean() - steered.mean() - st.toa_want) < 40,
         "the steered groups differ from them by the steered bias");
  env.model()->on_group(nullptr);
  finish_either(env, f);
}

// Loss of lock on the measured source: the next group switches back to the steered weights, and after
// the relock the signature fills again before the slot switches to it once more
BG_TEST(top_null_relock, 200000000) {
  Fleet f;
  pass_scene(env, args, f, 30, kNullRun);
  HeaderLog hl;
  hl.attach(env, f);
  SlotCfg c = f.slots[0];
  auto first = run_to_flag(env, f, 0, kRecFlagSwitch, 30, "records until the switch");
  expect(env, count_flag(first, kRecFlagSwitch) == 1, "switched to the signature");

  // OFF and ON at 63.5 dB with counts of 1: the next group loses lock and none locks again
  c.lock = 0x00117F7F;
  to_mid_group(env, f.syn->station(0));
  avoid_open_commit(env, 0);
  write_slot_e(env, c, true);
  commit(env, 1);
  size_t from = env.sb().written.size();
  fleet_run(env, f.mask(), 5, uint64_t(4240) * 32 * 8, "records after the lock word");
  auto lost = records_of(env, 0, from);
  print_flags(hl, "null_relock, unlocking", lost);
  int x = -1;
  for (size_t i = 0; i < lost.size(); i++)
    if (!(lost[i].flags() & BgRecord::kLock)) {
      x = int(i);
      break;
    }
  expect(env, x >= 0 && size_t(x) + 2 < lost.size(), "lock lost");
  if (x >= 0 && size_t(x) + 1 < lost.size()) {
    expect(env, (lost[x].flags() & kRecFlagAdaptive) && !(lost[x].flags() & kRecFlagSwitch),
           "the group that loses lock keeps the measured weights");
    expect(env, (lost[x + 1].flags() & (kRecFlagAdaptive | kRecFlagSwitch)) == (kRecFlagAdaptive | kRecFlagSwitch),
           "the next group switches to the steered weights");
    switch_step(hl, lost, x + 1);
  }
  expect(env, count_flag(lost, kRecFlagSwitch) == 1 && count_flag(lost, kRecFlagFallback) == 0,
         "one switch back, no fallback");

  c.lock = f.slots[0].lock;
  to_mid_group(env, f.syn->station(0));
  avoid_open_commit(env, 0);
  write_slot_e(env, c, true);
  commit(env, 1);
  from = env.sb().written.size();
  auto again = run_to_flag(env, f, from, kRecFlagSwitch, 30, "records until the switch after the relock");
  fleet_run(env, f.mask(), 2, uint64_t(4240) * 32 * 4, "records after it");
  again = records_of(env, 0, from);
  print_flags(hl, "null_relock, relocking", again);
  const int l = first_with(again, BgRecord::kLock), s = first_with(again, kRecFlagSwitch);
  // the signature restarted at the loss, so it needs two new locked groups
  expect(env, l >= 0 && s == l + 1 + (1 << args.opt("avg", 3)),
         "the switch to the signature 2^K + 1 groups after the relock record");
  expect(env, count_flag(again, kRecFlagSwitch) == 1 && count_flag(again, kRecFlagFallback) == 0 &&
                  count_flag(again, kRecFlagAdaptive) == again.size(),
         "adaptive throughout, one switch, no fallback");
  if (s >= 0) switch_step(hl, again, s);
  if (env.rtl()) read_slot_null(env, 0);
  env.model()->on_group(nullptr);
  finish_either(env, f);
}

// Zero programmed weights: every group with a matrix falls back, none switches, and the weight status
// holds zeros
BG_TEST(top_null_zero_weights, 100000000) {
  Fleet f;
  unsigned groups = 0, zero_u = 0;
  env.model()->on_group([&](const BgGroup& g) {
    if (g.hdr.slot != 0 || !g.nullu_valid) return;
    groups++;
    bool zero = true;
    for (unsigned l = 0; l < 3; l++) zero = zero && g.nullu.u_re[l] == 0 && g.nullu.u_im[l] == 0;
    zero_u += zero;
  });
  pass_scene(env, args, f, 0, kNullRun, true);
  fleet_run(env, f.mask(), 7, uint64_t(4240) * 32 * 11, "records");
  env.model()->on_group(nullptr);
  auto rec = records_of(env, 0);
  HeaderLog hl;
  print_flags(hl, "null_zero_weights", rec);
  // the first matrix comes at the end of the reset's first block (B 12), about four GRIs in
  const int fb = first_with(rec, kRecFlagFallback);
  bool all = fb >= 0 && rec.size() >= size_t(fb) + 3;
  for (size_t i = fb >= 0 ? size_t(fb) : 0; all && i < rec.size(); i++)
    all = (rec[i].flags() & (kRecFlagFallback | kRecFlagAdaptive | kRecFlagSwitch)) == kRecFlagFallback;
  expect(env, all, "every group with a matrix falls back, none adaptive or switching");
  expect(env, count_flag(rec, BgRecord::kLock) == 0, "no lock on zero weights");
  expect(env, groups >= rec.size() && zero_u == groups, "every group's weights are zero");
  if (env.rtl()) {
    expect(env, env.read(kNullFallbackCount) >= count_flag(rec, kRecFlagFallback), "the fallback counter counts them");
    expect(env, (env.read(slot_null(0)) & (kSlotNullAdaptive | kSlotNullFallback)) == kSlotNullFallback,
           "SLOT_NULL shows the fallback");
    Weights u = slot_weights(env, 0);
    expect(env, std::abs(u[0]) + std::abs(u[1]) + std::abs(u[2]) == 0, "the weight status holds zeros");
  }
  finish_either(env, f);
}

}  // namespace bgtest
