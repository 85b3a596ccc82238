// Frozen notches stepped across the eLoran carrier
#include <algorithm>
#include <complex>

#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

static unsigned carrier_records(Env& env, unsigned s) {
  return env.sb().slots().count(s) ? unsigned(env.sb().slots().at(s).records) : 0;
}

// Notch steps of one run in 2^-16 of the sample rate, in the order they are run: 98 kHz (inside the
// guard band of both widths), the lower edge of width 6, 101 kHz, then 90 to 110 kHz in steps of
// 1 kHz with the edges of widths 4 and 6 among them. The first ones are those that the block's subset
// takes.
static std::vector<unsigned> carrier_steps() {
  auto code = [](unsigned hz) { return unsigned(std::lround(hz / 1e6 * 65536.0)); };
  std::vector<unsigned> f = {code(98000), 6080, code(101000)};
  std::vector<unsigned> rest = {5923, 7026, 7182};
  for (unsigned hz = 90000; hz <= 110000; hz += 1000) rest.push_back(code(hz));
  std::sort(rest.begin(), rest.end());
  for (unsigned x : rest)
    if (std::find(f.begin(), f.end(), x) == f.end()) f.push_back(x);
  return f;
}

// One slot tracks a noiseless station at 45 degrees while notch 0 of both loops, frozen at full
// depth, steps across 90 to 110 kHz. Each step disables the notch in the gap after a group's last
// pulse and writes it again at the step's frequency, so the next group runs through the new notch
// with its report. The first `count` steps are run, and each gives one row: frequency asked for,
// width, the NOTCH_FREQ words of both loops read in the last group of the step, the phase delay of
// loop 0, and the carrier TOA mean and RMS over the step's last `measure` records with their number.
static void run_carrier_steps(Env& env, const Args& args, unsigned width, size_t count,
                              std::vector<std::vector<double>>* rows) {
  const unsigned per = unsigned(args.opt("per", 6)), measure = unsigned(args.opt("measure", 3));
  const unsigned clean = 12;
  Fleet f;
  SlotCfg c;
  c.gri = 4240;
  f.add(c, 6000);
  f.sigma = 0;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  // the scoreboard keeps the records of earlier runs
  const size_t from = env.sb().written.size();
  const unsigned before = carrier_records(env, 0);
  env.write(kNotchCtrl, 1u | (9u << 4), 0);
  fleet_enable(env, f);
  fleet_run(env, 1, clean, uint64_t(c.gri) * 32 * (clean + 4), "clean records");

  // Without the block the readings are the model's newest, taken at a fixed sample (see
  // notch_sweep_steps). The counts stay zero.
  env.model_value_ok = [](uint16_t addr) {
    return addr == kLostCount || addr == kLateCount || addr == notch_freq(0, 0) || addr == notch_freq(1, 0) ||
           addr == kNotchPhaseDly0 || addr == kNotchPhaseDly1;
  };
  const uint64_t quiet = 3400;
  auto at_sample = [&](uint64_t k) {
    uint64_t at = base + k * c.gri + quiet;
    env.run_until([&]() { return env.strobes() >= at; }, (at + 10 - std::min(at, env.strobes())) * 32 + 1000,
                  "the step's sample");
  };
  const std::vector<unsigned> steps = carrier_steps();
  for (size_t i = 0; i < std::min(count, steps.size()); i++) {
    const uint64_t first = clean + i * per;
    const uint32_t word = 3u | ((width & 7) << 4) | (255u << 8) | (steps[i] << 16);
    at_sample(first - 1);
    for (unsigned l = 0; l < 2; l++) env.write(notch_cfg(l, 0), 0, 0);
    env.run(4 * 32);
    for (unsigned l = 0; l < 2; l++) env.write(notch_cfg(l, 0), word, 0);
    at_sample(first + per - 1);
    uint32_t freq0 = env.read(notch_freq(0, 0)), freq1 = env.read(notch_freq(1, 0));
    int32_t phase0 = int32_t(env.read(kNotchPhaseDly0));
    env.read(kNotchPhaseDly1);
    env.run_until([&]() { return carrier_records(env, 0) >= before + first + per; }, uint64_t(c.gri) * 32 * 4,
                  "records of the step");
    Stats err;
    size_t k = 0;
    for (size_t j = from; j < env.sb().written.size(); j++) {
      const BgRecord& r = env.sb().written[j];
      if (r.type() != 1 || r.slot() != 0) continue;
      size_t g = k++;
      if (g < first + per - measure || g >= first + per) continue;
      double e;
      if (fleet_err(f, j, &e)) err.add(e);
    }
    printf("notch_carrier: width %u notch at %u (%.2f kHz): NOTCH_FREQ 0x%05x 0x%05x, phase delay %d, carrier TOA "
           "mean %.2f ns RMS %.2f ns over %zu records\n",
           width, steps[i], steps[i] / 65.536, freq0, freq1, phase0, err.mean(), err.rms(), err.n());
    rows->push_back({double(steps[i]), double(width), double(freq0), double(freq1), double(phase0), err.mean(),
                     err.rms(), double(err.n())});
  }
  expect(env, env.sb().slots().at(0).slips == 0, "no slip while the notch steps");
  if (env.rtl()) {
    env.model_value_ok = nullptr;
    fleet_finish(env, f);
    return;
  }
  // the ring and the slot block need the block
  expect(env, env.read(kLostCount) == 0, "no lost window");
  expect(env, env.read(kLateCount) == 0, "no late group update");
  env.model_value_ok = nullptr;
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
}

BG_TEST(top_notch_carrier, 600000000) {
  const unsigned measure = unsigned(args.opt("measure", 3));
  const size_t per_run = carrier_steps().size();
  TargetDef def;
  def.trials = unsigned(2 * per_run);
  def.per_run = unsigned(per_run);
  def.values = 8;
  // the first three steps at width 6 and the first two at width 4
  def.subset = {0, 1};
  def.subset_first = {3, 2};
  def.subset_parts = 2;
  def.full_parts = 2;
  auto take = [&](unsigned r, unsigned count, std::vector<TargetRow>* rows) {
    std::vector<std::vector<double>> got;
    run_carrier_steps(env, args, r == 0 ? 6 : 4, count, &got);
    for (size_t i = 0; i < got.size(); i++) {
      TargetRow row;
      row.trial = r * def.per_run + unsigned(i);
      row.v = got[i];
      rows->push_back(row);
    }
  };
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) { take(r, def.per_run, rows); };
  def.simulate_first = take;
  def.judge = [&](const std::vector<TargetRow>& rows) {
    double worst = 0;
    unsigned guarded = 0;
    for (auto& row : rows) {
      const std::vector<double>& v = row.v;
      const unsigned asked = unsigned(v[0]), width = unsigned(v[1]);
      bool edge = false;
      const unsigned want = notch_guard_hold(asked, width, &edge);
      const uint32_t want_word = want | (edge ? kNotchFreqGuard : 0u);
      guarded += edge;
      printf("notch_carrier: width %u, notch asked for %u (%.2f kHz), runs at %u (%.2f kHz) guard %u: carrier TOA "
             "mean %.2f ns RMS %.2f ns over %.0f records\n",
             width, asked, asked / 65.536, unsigned(v[2]) & 0xFFFF, (unsigned(v[2]) & 0xFFFF) / 65.536,
             (unsigned(v[2]) & kNotchFreqGuard) ? 1u : 0u, v[5], v[6], v[7]);
      char m[160];
      snprintf(m, sizeof m, "width %u asked for %u: both loops read 0x%05x (frequency and guard flag)", width, asked,
               want_word);
      expect(env, uint32_t(v[2]) == want_word && uint32_t(v[3]) == want_word, m);
      snprintf(m, sizeof m, "width %u asked for %u: %u measured records", width, asked, measure);
      expect(env, v[7] == measure, m);
      worst = std::max(worst, std::fabs(v[5]));
    }
    printf("notch_carrier: %u of %zu steps on a guard band edge, worst carrier TOA mean %.2f ns\n", guarded,
           rows.size(), worst);
    expect(env, rows.size() == def.trials, "every step measured");
    expect(env, worst <= 5.0, "carrier TOA bias within 5 ns at every notch frequency");
  };
  run_target(env, args, def);
}


// Frozen notches on the guard band's edges of widths 4 and 3, on both sides of the carrier and in
// all three channels, in front of three noiseless stations of two pulses on GRI 2,400, each at its
// own bearing with a smaller share on the E channel. The slots take the ECD section's weights, K 1,
// so the first decision comes in the second counted group, and the notch share NS 2, which
// dv/ecd/ecd_notch_fit.py gives for this set and train (--gri 2400 --pulses 2, any spacing from 320
// to 356; the fit reads 0.52 of the 9.27 samples). One slot starts on the station's cycle, one 10
// samples early and one 10 samples late. Each must end on the station's cycle (carrier TOA on the
// truth, the cycle field the start's error) with the filtered ECD within 1 us of 0, as without the
// notches (+no_notch+1). +stack+W puts +count+N (default 8) full notches of width W on the lower
// guard band edge instead, or on the upper one with +upper+1, and +ns+N sets the share for them.
BG_TEST(top_ecd_notch_edges, 30000000) {
  static const int kOffset[3] = {0, -10, 10};  // samples from the station's tracking point
  const unsigned groups = unsigned(args.opt("groups", 8));
  const bool notches = args.opt("no_notch", 0) == 0;
  const double e_gain = 0.4, e_phase = 1.1;
  Rng rng(args.seed * 7919 + 3);

  Fleet f;
  f.sigma = 0;
  env.adc().source = nullptr;
  env.reset();
  // notches 0 to 3 of every channel (or the stack), frozen at full depth on the edges, before the
  // converter runs
  static const unsigned kF0[4] = {5923, 7182, 5740, 7366}, kWidth[4] = {4, 4, 3, 3};
  const long stack = args.opt("stack", -1), count = args.opt("count", 8), upper = args.opt("upper", 0);
  if (notches && stack >= 0) {
    const unsigned f0 = notch_guard_hold(upper ? 6554 : 6553, unsigned(stack));
    for (unsigned l = 0; l < 3; l++)
      for (unsigned i = 0; i < unsigned(count); i++)
        env.write(notch_cfg(l, i), 3u | (unsigned(stack) << 4) | (255u << 8) | (f0 << 16), 0);
    env.write(kNotchCtrl, 0x91, 0);
  } else if (notches) {
    for (unsigned l = 0; l < 3; l++)
      for (unsigned i = 0; i < 4; i++)
        env.write(notch_cfg(l, i), 3u | (kWidth[i] << 4) | (255u << 8) | (kF0[i] << 16), 0);
    env.write(kNotchCtrl, 0x91, 0);
  }
  bring_up(env, f.div, f.adc_lat, 0x10000000, 16);
  env.sb().single_slot = false;
  f.syn.reset(new bgsynth::Synth(args.seed));
  f.syn->set_e_antenna(e_gain, e_phase);
  const uint64_t base = start_ahead(env, 8000);

  std::vector<bgsynth::Station> st(3);
  for (unsigned s = 0; s < 3; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = 1 + s;
    c.pulses = 2;
    c.spacing = 320 + 4 * unsigned(rng.range(0, 9));
    c.gri = 2400;
    c.ecd = 0x0BB80111;  // K 1, EN 1, NW 8, HYST 3,000
    c.ecd_exp = 0x01FA0000 | (uint32_t(args.opt("ns", 2) & 0x7F) << 25);  // NS, SG 1, SMIN -6, E 0
    c.bearing = 2 * bgsynth::kPi * rng.uniform();
    c.weight2 = q15_pair(0.999 * std::cos(e_phase), -0.999 * std::sin(e_phase));
    // the station's tracking point lands anywhere in a carrier cycle
    const double toa = double(base + 800 * s) + 10 * rng.uniform();
    st[s] = station_for(c, 8000);
    st[s].first_toa = toa;
    const double start = toa + kOffset[s];
    c.start = uint64_t(std::floor(start));
    c.start_frac = uint32_t(std::llround((start - std::floor(start)) * 4294967296.0) & 0xFFFFFFFFu);
    f.add(c, 8000);
    write_template(env, s, slot_template(c.track_pt));
  }

  bgsynth::Synth* syn = f.syn.get();
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) { syn->sample(n, a, b, e); };
  f.source.assign(3, -1);
  for (unsigned s = 0; s < 3; s++) {
    f.source[s] = int(syn->add(st[s]));
    write_slot_e(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{2, 0, false};
  }
  syn->set_noise(0, 0, 0);
  fleet_watch(env, f);
  commit(env, f.mask());
  fleet_run(env, f.mask(), groups, 2400ull * 32 * (groups + 4), "records of every slot");

  if (env.rtl()) {
    int32_t g0 = int32_t(env.read(kNotchGroupDly0)), g1 = int32_t(env.read(kNotchGroupDly1));
    printf("ecd_notch: group delays %d and %d (%.2f and %.2f samples)\n", g0, g1, g0 / 65536.0, g1 / 65536.0);
    if (notches) expect(env, g0 != 0 && g1 != 0, "both loops report a group delay");
  }
  std::vector<size_t> last(3, SIZE_MAX);
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 3) continue;
    last[r.slot()] = i;
    double err = 0;
    bool known = fleet_err(f, i, &err);
    printf("slot %u seq %u: flags 0x%03x ECD %.0f ns cycle %d carrier TOA error %s%.1f ns\n", r.slot(), r.seq(),
           r.flags(), r.ecd() / 4.0, r.cycle(), known ? "" : "(unknown) ", err);
  }
  for (unsigned s = 0; s < 3; s++) {
    char m[200];
    if (last[s] == SIZE_MAX) {
      expect(env, false, "records of slot " + std::to_string(s));
      continue;
    }
    const BgRecord& r = env.sb().written[last[s]];
    const int want = -kOffset[s] / 10;  // an early start slips later
    double err = 0;
    bool known = fleet_err(f, last[s], &err);
    snprintf(m, sizeof m, "slot %u started %+d samples off: last record on cycle %d with carrier TOA %.1f ns from the "
             "station, expected cycle %d and within 100 ns", s, kOffset[s], r.cycle(), err, want);
    expect(env, known && r.cycle() == want && std::fabs(err) < 100, m);
    snprintf(m, sizeof m, "slot %u: %llu slips, expected %d", s, (unsigned long long)env.sb().slots().at(s).slips,
             std::abs(want));
    expect(env, env.sb().slots().at(s).slips == unsigned(std::abs(want)), m);
    snprintf(m, sizeof m, "slot %u: filtered ECD %.0f ns at the end, expected within 1 us of 0", s, r.ecd() / 4.0);
    expect(env, std::abs(r.ecd()) < 4000, m);
  }
  if (env.rtl()) fleet_finish(env, f);
}

// Eight frozen full notches in each loop on guard band edges, written before the converter runs, in
// front of one noiseless station (GRI 4,240, 8 pulses at 320, 8,000 LSB) with a random bearing and a
// tracking point anywhere in a carrier cycle. Two slots track it with matched bearing weights,
// WEIGHT2 0, the recommended ECD weights and NW 8, one with the notch share of the set and one with
// NS 0, each started up to 4 samples off the tracking point. Without the share the ECD reads about
// half the group delay (10.8 samples behind eight width-3 notches) and would move slot 1 a cycle
// late, where the report, which describes the tracking point 30 us into the pulse, no longer holds.
// Slot 1 therefore runs with its cycle decisions off (EN 0) and its filter running. +set+ picks the notches: lower (width 3
// on LOW[3], the default), upper (width 3 on HIGH[3]) or mixed (notch i of width i on LOW[i]), and
// +ns+ the share, which defaults to what dv/ecd/ecd_notch_fit.py gives for the set (17, 17 and 15).
// Every run checks both loops' delay report against the model's rule for the set, the group delay
// against the section's rule in floating point, the carrier TOA of both slots in every group from
// +settle+ on, the cycle field and slips of both, and the filtered ECD of the slot with the share. The gear of the
// carrier loop ends at group 36, and a start 4 samples off still leaves 14 ns at group 64, 4 ns at
// group 96 and 2 ns at group 112 (the loop equations of dv/track/loop_gains.py), so groups 112 to
// 127 are judged.
// +runs+ (4) runs from +first+ (0) on follow one another, each from a reset with a seed of its own.
// With +model_only the delay registers are not read, since the model does not answer them.
namespace {
struct StackNotch {
  unsigned f0, width;
};

std::vector<StackNotch> stack_set(const std::string& name) {
  std::vector<StackNotch> v;
  for (unsigned i = 0; i < 8; i++) {
    if (name == "lower") v.push_back({notch_guard_hold(6553, 3), 3});
    if (name == "upper") v.push_back({notch_guard_hold(6554, 3), 3});
    if (name == "mixed") v.push_back({notch_guard_hold(6553, i), i});
  }
  return v;
}

// Phase of a full-depth or mixed section in turns at f cycles per sample, in floating point from
// c / 32768, r and g (notch section "Delay report")
double section_turns(int32_t c, unsigned k, unsigned d, double f) {
  const double r = 1.0 - std::ldexp(1.0, -int(k)), g = (d + 1) / 256.0, cw = c / 32768.0;
  const std::complex<double> z1 = std::polar(1.0, -2 * bgsynth::kPi * f), z2 = z1 * z1;
  const std::complex<double> den = 1.0 - 2.0 * r * cw * z1 + r * r * z2;
  const std::complex<double> num = 1.0 - 2.0 * cw * z1 + z2;
  return std::arg((den + g * (num - den)) / den) / (2 * bgsynth::kPi);
}

// Group delay of the set in samples: minus the phase slope across 0.1 +- 2^-11 cycles per sample
double float_group(const std::vector<BgNotch::Sect>& set) {
  const double step = std::ldexp(1.0, -11);
  double spread = 0;
  for (const BgNotch::Sect& n : set) {
    double s = section_turns(n.c, n.k, n.d, 0.1 + step) - section_turns(n.c, n.k, n.d, 0.1 - step);
    spread += s - std::round(s);
  }
  return -spread / (2 * step);
}

struct StackResult {
  double worst[2] = {0, 0};
  unsigned outside[2] = {0, 0}, measured[2] = {0, 0};
};

void stack_run(Env& env, const Args& args, const std::vector<StackNotch>& set, unsigned ns, uint64_t seed,
               double bound_ns, StackResult* out) {
  const unsigned groups = unsigned(args.opt("groups", 128)), settle = unsigned(args.opt("settle", 112));
  const double amplitude = 8000;
  Rng rng(seed * 7919 + 5);
  Fleet f;
  f.sigma = 0;
  f.adc_lat = 0;
  env.adc().source = nullptr;
  env.reset();
  for (unsigned l = 0; l < 2; l++)
    for (unsigned i = 0; i < 8; i++)
      env.write(notch_cfg(l, i), 3u | (set[i].width << 4) | (255u << 8) | (set[i].f0 << 16), 0);
  for (unsigned i = 0; i < 8; i++) env.write(notch_cfg(2, i), 0, 0);
  env.write(kNotchCtrl, 0x91, 0);
  bring_up(env, f.div, f.adc_lat, 0x10000000, 16);
  env.sb().single_slot = false;
  f.syn.reset(new bgsynth::Synth(seed));
  const uint64_t base = start_ahead(env, 8000);

  SlotCfg c;
  c.gri = 4240;
  c.pulses = 8;
  c.spacing = 320;
  c.bearing = 2 * bgsynth::kPi * rng.uniform();
  bgsynth::Station st = station_for(c, amplitude);
  st.first_toa = double(base) + 10 * rng.uniform();
  double offset[2];
  for (unsigned s = 0; s < 2; s++) {
    SlotCfg sc = c;
    sc.slot = s;
    sc.ecd_exp = 0x01FA0000 | (uint32_t((s == 0 ? ns : 0) & 0x7F) << 25);
    if (s == 1) sc.ecd &= ~0x10u;  // EN 0
    offset[s] = 8 * rng.uniform() - 4;
    const double start = st.first_toa + offset[s];
    sc.start = uint64_t(std::floor(start));
    sc.start_frac = uint32_t(std::llround((start - std::floor(start)) * 4294967296.0) & 0xFFFFFFFFu);
    f.add(sc, amplitude);
    write_template(env, s, slot_template(sc.track_pt));
  }
  printf("notch_stack: seed %llu, bearing %.3f rad, tracking point %.4f samples into the run, starts %+.3f and "
         "%+.3f samples off, NS %u and 0\n",
         (unsigned long long)seed, c.bearing, st.first_toa - double(base), offset[0], offset[1], ns);

  bgsynth::Synth* syn = f.syn.get();
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t* e) {
    syn->sample(n, a, b, e);
    if (e) *e = 0;
  };
  f.source.assign(2, int(syn->add(st)));
  for (unsigned s = 0; s < 2; s++) {
    write_slot_e(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{8, 0, false};
  }
  syn->set_noise(0, 0, 0);
  const size_t from = env.sb().written.size();
  fleet_watch(env, f);
  commit(env, f.mask());
  fleet_run(env, f.mask(), groups, uint64_t(c.gri) * 32 * (groups + 4), "records of both slots");

  // the report the model's rule gives for the set, and the group delay in floating point
  std::vector<BgNotch::Sect> sects;
  for (const StackNotch& n : set) sects.push_back({BgNotch::cos_q15(n.f0), n.width + 3, 255});
  int32_t want_phase, want_group;
  BgNotch::channel_report(sects, &want_phase, &want_group);
  const double fgroup = float_group(sects);
  printf("notch_stack: model report phase delay %d (%.4f samples), group delay %d (%.4f samples), float group "
         "delay %.4f samples\n",
         want_phase, want_phase / 65536.0, want_group, want_group / 65536.0, fgroup);
  char m[240];
  snprintf(m, sizeof m, "model group delay %.4f samples within 0.005 samples of the float rule's %.4f",
           want_group / 65536.0, fgroup);
  expect(env, std::fabs(want_group / 65536.0 - fgroup) <= 0.005, m);
  if (env.rtl()) {
    const int32_t p0 = int32_t(env.read(kNotchPhaseDly0)), p1 = int32_t(env.read(kNotchPhaseDly1));
    const int32_t g0 = int32_t(env.read(kNotchGroupDly0)), g1 = int32_t(env.read(kNotchGroupDly1));
    printf("notch_stack: block reports phase delays %d %d, group delays %d %d\n", p0, p1, g0, g1);
    snprintf(m, sizeof m, "phase delays %d and %d reported, the model's rule gives %d", p0, p1, want_phase);
    expect(env, p0 == want_phase && p1 == want_phase, m);
    snprintf(m, sizeof m, "group delays %d and %d reported, the model's rule gives %d", g0, g1, want_group);
    expect(env, g0 == want_group && g1 == want_group, m);
  } else {
    printf("notch_stack: model only, the delay registers are not read\n");
  }

  // carrier TOA of both slots from group `settle` on; cycle, slips and ECD of the slot with the share
  unsigned k[2] = {0, 0}, slips[2] = {0, 0};
  int bad_cycle[2] = {0, 0};
  size_t last = SIZE_MAX;
  Stats err[2];
  for (size_t i = from; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 2) continue;
    const unsigned s = r.slot(), g = k[s]++;
    double e = 0;
    const bool known = fleet_err(f, i, &e);
    printf("slot %u group %u: flags 0x%03x ECD %.0f ns cycle %d carrier TOA error %s%.2f ns\n", s, g, r.flags(),
           r.ecd() / 4.0, r.cycle(), known ? "" : "(unknown) ", e);
    slips[s] += (r.flags() & BgRecord::kSlip) ? 1 : 0;
    if (s == 0) last = i;
    if (g < settle) continue;
    out->measured[s]++;
    if (r.cycle() != 0) bad_cycle[s]++;
    if (!known || std::fabs(e) > bound_ns) out->outside[s]++;
    if (known) {
      err[s].add(e);
      out->worst[s] = std::max(out->worst[s], std::fabs(e));
    }
  }
  for (unsigned s = 0; s < 2; s++) {
    printf("notch_stack: slot %u (NS %u): %zu settled groups, carrier TOA mean %.2f ns RMS %.2f ns\n", s,
           s == 0 ? ns : 0, err[s].n(), err[s].mean(), err[s].rms());
    snprintf(m, sizeof m, "slot %u: %u records from group %u on, expected at least %u", s, out->measured[s],
             settle, groups - settle);
    expect(env, out->measured[s] >= groups - settle, m);
    snprintf(m, sizeof m, "slot %u: %d settled records off the station's cycle and %u slips, expected none", s,
             bad_cycle[s], slips[s]);
    expect(env, bad_cycle[s] == 0 && slips[s] == 0, m);
  }
  // ECD section: without notches the recommended weights read a noise-free delay of 0 as -0.2
  // samples ("Reading range"), and with the share Dn matches the fit's reading within Dw / 64 plus
  // 2^-15 samples ("Notch correction")
  const double dw = want_group / 65536.0, ecd_bound_ns = (dw / 64 + std::ldexp(1.0, -15)) * 1000;
  const double ecd_plain_ns = -200;
  if (last != SIZE_MAX) {
    const BgRecord& r = env.sb().written[last];
    snprintf(m, sizeof m, "slot 0: filtered ECD %.0f ns in its last record, expected within %.0f ns of %.0f ns (Dw "
             "%.3f samples)", r.ecd() / 4.0, ecd_bound_ns, ecd_plain_ns, dw);
    expect(env, std::fabs(r.ecd() / 4.0 - ecd_plain_ns) <= ecd_bound_ns, m);
  } else {
    expect(env, false, "records of slot 0");
  }
  if (env.rtl()) fleet_finish(env, f);
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
}
}  // namespace

BG_TEST(top_notch_stack, 300000000) {
  const std::string name = args.str("set", "lower");
  const std::vector<StackNotch> set = stack_set(name);
  if (set.size() != 8) throw std::runtime_error("unknown notch set " + name);
  const unsigned ns = unsigned(args.opt("ns", name == "mixed" ? 15 : 17));
  const unsigned runs = unsigned(args.opt("runs", 4)), first = unsigned(args.opt("first", 0));
  // notch section, "Accuracy": a set of n notches must be within 5 ns + 1 ns per notch of the report
  const double bound_ns = 5.0 + 1.0 * double(set.size());
  StackResult total;
  for (unsigned run = first; run < first + runs; run++) {
    StackResult r;
    stack_run(env, args, set, ns, args.seed * 16 + run, bound_ns, &r);
    for (unsigned s = 0; s < 2; s++) {
      printf("notch_stack: run %u slot %u: worst carrier TOA error %.2f ns, %u of %u settled groups beyond %.1f ns\n",
             run, s, r.worst[s], r.outside[s], r.measured[s], bound_ns);
      total.worst[s] = std::max(total.worst[s], r.worst[s]);
      total.outside[s] += r.outside[s];
      total.measured[s] += r.measured[s];
    }
  }
  for (unsigned s = 0; s < 2; s++) {
    char m[200];
    snprintf(m, sizeof m, "slot %u: %u of %u settled groups with the carrier TOA beyond %.1f ns (worst %.2f ns)", s,
             total.outside[s], total.measured[s], bound_ns, total.worst[s]);
    expect(env, total.outside[s] == 0 && total.measured[s] > 0, m);
  }
}

}  // namespace bgtest
