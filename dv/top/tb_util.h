// Test helpers: slot programming, time-base settings, ring set-up and accuracy bookkeeping
#pragma once

#include <cmath>
#include <string>
#include <vector>

#include "bg_regs.h"
#include "bg_synth.h"
#include "tb_env.h"

namespace bgtb {

struct SlotCfg {
  unsigned slot = 0;
  unsigned station = 1;
  unsigned pulses = 8;
  unsigned spacing = 320;
  unsigned data_mask = 0;
  bool data_accum = false;
  bool restart = false;
  uint64_t start = 0;
  uint32_t start_frac = 0;
  uint32_t gri = 4240;
  uint32_t gri_frac = 0;
  uint16_t code_a = bgsynth::kCodeMasterA;
  uint16_t code_b = bgsynth::kCodeMasterB;
  unsigned track_pt = 30;
  unsigned ntaps = 64;  // 64 is written as 0
  double bearing = bgsynth::kPi / 4;
  uint32_t loop = 0x7C9E0140;  // tracking section's recommended gains for 8 pulses near 10 dB
  uint32_t lock = 0x0044060C;
  // ECD section's settings for the standard pulse: K 4 (16 groups), EN 1, NW 8, AMIN 0, HYST 3,000
  // (0.75 us), and the SNR gate on at -3 dB with an expected ECD of 0
  uint32_t ecd = 0x0BB80114;
  uint32_t ecd_exp = 0x01FA0000;
  uint32_t xrate = 0xFF;  // blank only for a station 24 dB stronger
  bool null = false;      // CTRL NULL: adaptive weights while locked
  uint32_t weight2 = 0;   // E channel weight, written by write_slot_e only
};

inline uint32_t q15_pair(double re, double im) {
  auto q = [](double v) {
    long r = lround(v * 32768.0);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return uint32_t(uint16_t(int16_t(r)));
  };
  return (q(im) << 16) | q(re);
}

inline uint32_t slot_ctrl_word(const SlotCfg& c, bool enable) {
  return (enable ? 1u : 0u) | (c.restart ? 2u : 0u) | (c.data_accum ? 4u : 0u) |
         (c.null ? bgreg::kSwCtrlNull : 0u) | ((c.station & 0xFF) << 8) | ((c.pulses & 31) << 16);
}

// All 16 shadow words, then the template; the commit is separate
inline void write_slot(Env& env, const SlotCfg& c, bool enable) {
  using namespace bgreg;
  uint32_t w[16];
  w[kSwCtrl] = slot_ctrl_word(c, enable);
  w[kSwStartLo] = uint32_t(c.start);
  w[kSwStartHi] = uint32_t(c.start >> 32);
  w[kSwStartFrac] = c.start_frac;
  w[kSwGri] = c.gri;
  w[kSwGriFrac] = c.gri_frac;
  w[kSwPulses] = (c.spacing & 0xFFFF) | (c.data_mask << 16);
  w[kSwCode] = c.code_a | (uint32_t(c.code_b) << 16);
  w[kSwTrack] = (c.track_pt & 0xFF) | ((c.ntaps == 64 ? 0 : c.ntaps) << 8);
  // bearing weights match the loop gains, so the loops add in phase
  w[kSwWeight0] = q15_pair(std::cos(c.bearing) * 0.999, 0);
  w[kSwWeight1] = q15_pair(std::sin(c.bearing) * 0.999, 0);
  w[kSwLoop] = c.loop;
  w[kSwLock] = c.lock;
  w[kSwEcd] = c.ecd;
  w[kSwEcdExp] = c.ecd_exp;
  w[kSwXrate] = c.xrate;
  for (unsigned i = 0; i < 16; i++) env.write(shadow(c.slot, i), w[i], 0);
}

// The same with WEIGHT2. Reset leaves that shadow word as it was, like the other 16, so every test
// of the E channel writes it, zero included.
inline void write_slot_e(Env& env, const SlotCfg& c, bool enable) {
  write_slot(env, c, enable);
  env.write(bgreg::weight2(c.slot), c.weight2, 0);
}

inline void write_template(Env& env, unsigned slot, const std::array<uint32_t, 64>& t) {
  for (unsigned j = 0; j < 64; j++) env.write(bgreg::tap(slot, j), t[j], 0);
}

// Template as software writes it: the pulse envelope through the front end's filters
inline std::array<uint32_t, 64> slot_template(unsigned track_pt) {
  static const std::vector<double> fe = bgsynth::fe_response();
  return bgsynth::make_template(track_pt, 32000, bgsynth::kTrackOffsetUs, fe);
}

// Leading-edge fit weights of the ECD section for the standard pulse, a 64-tap template and
// TRACK_PT 30 (points 3 to 12, every other weight 0)
inline void write_ecd_weights(Env& env, unsigned track_pt) {
  (void)track_pt;
  static const int16_t w0[16] = {0, 0, 0, 3917, -587, -4631, -6091, -3775, 1904, 8540, 11743, 5591, -16538, 0, 0, 0};
  static const int16_t w1[16] = {0, 0, 0, 2811, -600, -3444, -4353, -2670, 1177, 5515, 7537, 3678, -9841, 0, 0, 0};
  for (unsigned j = 0; j < 16; j++) {
    env.write(bgreg::ecd_weight0(j), uint16_t(w0[j]), 0);
    env.write(bgreg::ecd_weight1(j), uint16_t(w1[j]), 0);
  }
}

inline void commit(Env& env, uint32_t mask) { env.write(bgreg::kSlotCommit, mask, 0); }

// Sample period of 1,000 ns at any DIV: increment = 1000 / DIV ns
inline void set_rate(Env& env, unsigned div) {
  using namespace bgreg;
  uint64_t inc = (uint64_t(1000) << 32) / div;
  env.write(kDiv, div, 0);
  env.write(kTbIncFrac, uint32_t(inc), 0);
  env.write(kTbIncNs, uint32_t(inc >> 32), 0);
  env.write(kTbCmd, kTbIncSet, 0);
}

inline void ring_on(Env& env, uint64_t base, unsigned size_log2) {
  using namespace bgreg;
  env.write(kRingBaseLo, uint32_t(base), 0);
  env.write(kRingBaseHi, uint32_t(base >> 32), 0);
  env.write(kRingSize, size_log2, 0);
  env.write(kRingCtrl, 1, 0);
}

// Standard bring-up: rate, latency, ring, converter and scheduler on
inline void bring_up(Env& env, unsigned div, unsigned adc_lat, uint64_t ring_base = 0x10000000,
                     unsigned ring_size = 10) {
  using namespace bgreg;
  set_rate(env, div);
  env.adc().set_latency(adc_lat);
  env.write(kAdcLat, adc_lat, 0);
  ring_on(env, ring_base, ring_size);
  env.write(kIrqEnable, 0x7FF, 0);
  env.write(kSlipMask, 0xFFFFFFFF, 0);
  env.write(kLockMask, 0xFFFFFFFF, 0);
  write_ecd_weights(env, 30);
  env.write(kCtrl, 3, 0);
}

// Station of the synthesizer that matches a slot's settings
inline bgsynth::Station station_for(const SlotCfg& c, double amplitude) {
  bgsynth::Station s;
  s.first_toa = double(c.start) + c.start_frac / 4294967296.0;
  s.gri = c.gri + c.gri_frac / 4294967296.0;
  s.pulses = c.pulses;
  s.spacing = c.spacing;
  s.code_a = c.code_a;
  s.code_b = c.code_b;
  s.amplitude = amplitude;
  s.bearing = c.bearing;
  return s;
}

// Full sample index of a record's group start from its low 16 bits and the strobe count
inline uint64_t record_start(const BgRecord& r, uint64_t strobes) {
  uint64_t n = ((strobes ? strobes - 1 : 0) & ~0xFFFFull) | r.start_lo();
  if (n >= strobes && n >= 0x10000) n -= 0x10000;
  return n;
}

// Reported carrier TOA in ns of the time base (seconds folded to 32 bits)
inline double record_ctoa_ns(const BgRecord& r) {
  return double(r.time_sec()) * 1e9 + double(r.time_ns()) + r.ctoa() / 256.0;
}
inline double record_etoa_ns(const BgRecord& r) {
  return double(r.time_sec()) * 1e9 + double(r.time_ns()) + r.etoa() / 256.0;
}

// Time of a (fractional) sample position on the time base, from strobe timestamps
inline bool sample_time_ns(Env& env, double t, double* ns) {
  uint64_t n = uint64_t(std::floor(t));
  BgTime a, b;
  if (!env.strobe_time(n, &a) || !env.strobe_time(n + 1, &b)) return false;
  double ta = double(uint32_t(a.sec)) * 1e9 + a.ns + a.frac / 4294967296.0;
  double tb = double(uint32_t(b.sec)) * 1e9 + b.ns + b.frac / 4294967296.0;
  *ns = ta + (t - double(n)) * (tb - ta);
  return true;
}

struct Stats {
  std::vector<double> v;
  void add(double x) { v.push_back(x); }
  double mean() const {
    double s = 0;
    for (double x : v) s += x;
    return v.empty() ? 0 : s / v.size();
  }
  double rms() const {
    double s = 0;
    for (double x : v) s += x * x;
    return v.empty() ? 0 : std::sqrt(s / v.size());
  }
  size_t n() const { return v.size(); }
};

}  // namespace bgtb
