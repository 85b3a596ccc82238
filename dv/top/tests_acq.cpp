// Top-level tests of acquisition and handoff, and the acquisition target
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

// Acquisition template: the pulse's baseband envelope at the tracking point and every 16 samples
// after it, so that a peak's offset, and the handed-off start, lie on the tracking point
static void write_acq_taps(Env& env) {
  double peak = 0;
  for (int k = 0; k < 16; k++) peak = std::max(peak, bgsynth::envelope(bgsynth::kTrackOffsetUs + 16 * k));
  for (unsigned k = 0; k < 16; k++) {
    double v = bgsynth::envelope(bgsynth::kTrackOffsetUs + 16.0 * k) / peak * 32000.0;
    env.write(acq_tap(k), uint32_t(uint16_t(int16_t(std::lround(v)))), 0);
  }
}

struct AcqSettings {
  uint32_t gri = 4240;
  uint32_t gri_frac = 0;
  unsigned pulses = 8;
  unsigned spacing = 320;
  unsigned folds = 16;
};

static void acq_program(Env& env, const AcqSettings& a) {
  env.write(kAcqGri, a.gri, 0);
  env.write(kAcqGriFrac, a.gri_frac, 0);
  env.write(kAcqFolds, a.folds, 0);
  env.write(kAcqPulses, (a.pulses & 31) | (a.spacing << 16), 0);
  env.write(kAcqCodeM, bgsynth::kCodeMasterA | (uint32_t(bgsynth::kCodeMasterB) << 16), 0);
  env.write(kAcqCodeS, bgsynth::kCodeSecondaryA | (uint32_t(bgsynth::kCodeSecondaryB) << 16), 0);
  write_acq_taps(env);
}

struct Peak {
  uint32_t offset = 0;
  unsigned code_set = 0;
  bool valid = false;
  uint64_t energy = 0;
};

struct Table {
  unsigned pass = 0;
  uint64_t origin = 0;
  uint32_t gri = 0, gri_frac = 0;
  Peak peak[8];
};

static Table read_table(Env& env) {
  Table t;
  t.pass = env.read(kPeakPass) & 0xFFFF;
  t.gri = env.read(kPeakGri) & 0xFFFFFF;
  t.gri_frac = env.read(kPeakGriFrac);
  t.origin = env.read(kPeakOriginLo) | (uint64_t(env.read(kPeakOriginHi)) << 32);
  for (unsigned i = 0; i < 8; i++) {
    t.peak[i].offset = env.read(peak_reg(i, 0)) & 0x3FFFF;
    uint32_t w = env.read(peak_reg(i, 1));
    t.peak[i].code_set = w & 1;
    t.peak[i].valid = (w >> 1) & 1;
    t.peak[i].energy = env.read(peak_reg(i, 2)) | (uint64_t(env.read(peak_reg(i, 3))) << 32);
  }
  return t;
}

// Waits until the peak table holds pass `pass` or later (done set)
static bool wait_done(Env& env, unsigned pass, uint64_t max_cycles) {
  uint64_t end = env.cycle() + max_cycles;
  while (env.cycle() < end) {
    env.run(20000);
    uint32_t st = env.read(kAcqStatus);
    if ((st & 2) && uint16_t(env.read(kPeakPass) - pass) < 0x8000) return true;
  }
  env.chk().fail(env.cycle(), "wait", "no acquisition result for pass " + std::to_string(pass));
  return false;
}

// Offset in 62.5 kHz samples, on the fold circle of 2 GRI, at which the A group's tracking point of
// pulse 0 lies for a table with origin O
static double true_offset(const bgsynth::Station& st, int64_t a_group, uint64_t origin, double gri) {
  // the origin may lie before sample 0 (a 64-bit index that wrapped), so it is taken as signed
  double d = std::fmod(st.toa(a_group) - double(int64_t(origin)), 2 * gri);
  if (d < 0) d += 2 * gri;
  return d / 16.0;
}

static bool offset_matches(double truth, uint32_t o, double gri) {
  double lc = std::ceil(gri / 8);
  double d = std::fabs(std::remainder(double(o) - truth, lc));
  return d <= 1.0;
}

static uint32_t handoff_word(unsigned pass, unsigned peak, unsigned slot) {
  return (pass & 0xFFFF) | ((peak & 7) << 16) | ((slot & 31) << 24);
}

static uint32_t wait_handoff(Env& env) {
  uint32_t st = 0;
  for (int i = 0; i < 50; i++) {
    st = env.read(kHandoffStatus);
    if (!(st & 1)) return st;
    env.run(20);
  }
  env.chk().fail(env.cycle(), "handoff", "still busy after 50 polls");
  return st;
}

// A station at a known offset is acquired, handed off to slot 2, tracked, its records against the
// model and its carrier TOA against the truth
BG_TEST(top_acq_handoff, 200000000) {
  env.reset();
  bring_up(env, 32, 3);
  bgsynth::Synth syn(args.seed);
  AcqSettings a;
  Rng rng(args.seed);
  bgsynth::Station st;
  st.gri = a.gri;
  st.pulses = 8;
  st.spacing = 320;
  st.code_a = bgsynth::kCodeSecondaryA;
  st.code_b = bgsynth::kCodeSecondaryB;
  st.amplitude = 5000;
  st.first_toa = double(env.strobes()) + 3000 + rng.uniform() * 2 * a.gri;
  syn.add(st);
  syn.set_snr(0, 15);
  env.adc().source = [&syn](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n, x, y); };
  acq_program(env, a);
  SlotCfg c;
  c.slot = 2;
  c.station = 9;
  c.gri = a.gri;
  c.code_a = 0;
  c.code_b = 0;
  c.start = 0;
  write_template(env, c.slot, slot_template(c.track_pt));
  write_slot(env, c, false);
  env.write(kAcqCtrl, 1, 0);
  if (!wait_done(env, 1, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) return;
  Table t = read_table(env);
  const Peak& p = t.peak[0];
  double truth = true_offset(syn.station(0), 0, t.origin, a.gri);
  printf("acq_handoff: pass %u origin %llu peak 0 offset %u code set %u valid %d, truth %.2f\n", t.pass,
         (unsigned long long)t.origin, p.offset, p.code_set, p.valid, truth);
  expect(env, p.valid && p.code_set == 1 && offset_matches(truth, p.offset, a.gri),
         "strongest peak on the station's code set and offset");
  env.read(kIrqStatus);
  // handoff to slot 2
  uint64_t before = env.strobes();
  env.write(kHandoff, handoff_word(t.pass, 0, c.slot), 0);
  uint32_t hs = wait_handoff(env);
  expect(env, (hs & 0x6) == 0x4 && ((hs >> 8) & 31) == c.slot, "handoff committed for slot 2");
  uint64_t start = env.read(shadow(c.slot, kSwStartLo)) | (uint64_t(env.read(shadow(c.slot, kSwStartHi))) << 32);
  uint32_t code = env.read(shadow(c.slot, kSwCode));
  expect(env, code == (bgsynth::kCodeSecondaryA | (uint32_t(bgsynth::kCodeSecondaryB) << 16)),
         "secondary codes handed off");
  uint64_t lead = 2000;
  // the unit's "now" is the newest 62.5 kHz beat, which lags the strobe count by the front end
  expect(env, start + 200 >= before + lead && start < before + lead + 2 * a.gri, "start within one fold interval after the lead");
  int64_t rel = int64_t(start) - int64_t(t.origin) - 16 * int64_t(p.offset);
  expect(env, rel >= 0 && rel % (2 * int64_t(a.gri)) == 0, "start on the peak's fold position");
  double err = std::remainder(double(start) - syn.station(0).first_toa, 2.0 * a.gri);
  printf("acq_handoff: start %llu, %.1f samples from the station's A group\n", (unsigned long long)start, err);
  expect(env, std::fabs(err) <= 16, "handed-off start within one 62.5 kHz sample of the truth");
  // The start may be a cycle or more off, which the ECD corrects once its 16-group filter has
  // settled, so 24 groups show the slot on its cycle.
  env.sb().expect[c.slot] = SlotExpect{8, 0, false};
  env.run_until([&]() { return env.sb().slots().count(c.slot) && env.sb().slots().at(c.slot).records >= 24; },
                uint64_t(a.gri) * 32 * 30, "records of the handed-off slot");
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.flags() & BgRecord::kSlip) printf("acq_handoff: record %zu slips to cycle %d\n", i, r.cycle());
  }
  const BgRecord& last = env.sb().written.back();
  double e;
  if (ctoa_error(env, syn.station(0), last, &e)) {
    printf("acq_handoff: carrier TOA error of the last record %.1f ns, cycle %d\n", e, last.cycle());
    expect(env, std::fabs(e) < 100, "tracked on the right cycle");
  }
  expect(env, env.read(kLostCount) == 0, "no lost window");
  env.adc().source = nullptr;
}

// Acquisition running back to back while four slots track: no lost window, every record against
// the model, and each pass finds the fifth station. Every station has four pulses in 1,400
// samples, so the five fill a GRI of 7,000.
BG_TEST(top_acq_while_tracking, 200000000) {
  Fleet f;
  for (unsigned s = 0; s < 4; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = s + 1;
    c.gri = 7000;
    c.pulses = 4;
    f.add(c, 3000);
  }
  uint64_t base = fleet_prepare(env, args, f);
  for (auto& c : f.slots) c.start = base + 1400 * c.slot;
  fleet_enable(env, f);
  AcqSettings a;
  a.gri = 7000;
  a.pulses = 4;
  bgsynth::Station st;
  st.gri = a.gri;
  st.pulses = 4;
  st.spacing = 320;
  st.amplitude = 3000;
  st.first_toa = double(base) + 1400 * 4 + 37.3;
  size_t idx = f.syn->add(st);
  acq_program(env, a);
  env.write(kAcqCtrl, 1, 0);
  for (unsigned pass = 1; pass <= 2; pass++) {
    if (!wait_done(env, pass, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) break;
    Table t = read_table(env);
    double truth = true_offset(f.syn->station(idx), 0, t.origin, a.gri);
    // the tracked stations are as strong, so the untracked one is any of the eight peaks
    bool found = false;
    for (unsigned i = 0; i < 8; i++) {
      const Peak& p = t.peak[i];
      printf("acq_while_tracking: pass %u peak %u offset %u code set %u valid %d\n", t.pass, i, p.offset,
             p.code_set, p.valid);
      found |= p.valid && p.code_set == 0 && offset_matches(truth, p.offset, a.gri);
    }
    printf("acq_while_tracking: untracked station at offset %.2f\n", truth);
    expect(env, found, "the pass finds the untracked station among its peaks");
    env.write(kAcqCtrl, 4, 0);  // rearm
  }
  env.write(kAcqCtrl, 2, 0);  // stop
  fleet_run(env, f.mask(), 1, uint64_t(a.gri) * 32 * 3, "records after the passes");
  fleet_finish(env, f);
}

// Refused handoffs: slot enabled, slot never configured, second command while one is busy, a pass
// that is not in the table, no table (done clear after a rearm), a stale pass after a new one
BG_TEST(top_acq_handoff_refused, 400000000) {
  env.reset();
  bring_up(env, 32, 3);
  bgsynth::Synth syn(args.seed);
  AcqSettings a;
  bgsynth::Station st;
  st.gri = a.gri;
  st.pulses = 8;
  st.spacing = 320;
  st.amplitude = 5000;
  st.first_toa = double(env.strobes()) + 5000.5;
  syn.add(st);
  syn.set_snr(0, 20);
  env.adc().source = [&syn](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n, x, y); };
  acq_program(env, a);
  SlotCfg c;
  c.slot = 4;
  c.gri = a.gri;
  write_template(env, 4, slot_template(c.track_pt));
  write_slot(env, c, false);
  SlotCfg busy = c;
  busy.slot = 5;
  write_template(env, 5, slot_template(c.track_pt));
  busy.start = start_ahead(env, 50000);
  write_slot(env, busy, true);
  commit(env, 1u << 5);
  env.write(kAcqCtrl, 1, 0);
  if (!wait_done(env, 1, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) return;
  Table t = read_table(env);
  auto refused = [&](uint32_t word, unsigned cause, const char* what) {
    env.write(kIrqStatus, kIrqHandoffRefused, 0);
    env.write(kHandoff, word, 0);
    uint32_t hs = wait_handoff(env);
    char m[160];
    snprintf(m, sizeof m, "%s: HANDOFF_STATUS 0x%x, refused with cause %u expected", what, hs, cause);
    expect(env, (hs & 0x6) == 0x2 && ((hs >> 3) & 3) == cause, m);
    expect(env, (env.read(kIrqStatus) & kIrqHandoffRefused) != 0, std::string(what) + ": HANDOFF_REFUSED raised");
  };
  refused(handoff_word(t.pass, 0, 5), 0, "slot enabled");
  refused(handoff_word(t.pass, 0, 30), 0, "slot never configured");
  refused(handoff_word(t.pass + 1, 0, 4), 1, "pass not in the table");
  for (unsigned i = 0; i < 8; i++)
    if (!t.peak[i].valid) {
      refused(handoff_word(t.pass, i, 4), 1, "peak not valid");
      break;
    }
  // a second command while the first is busy is refused by the host; the first still commits
  AxilTxn h1, h2;
  h1.write = h2.write = true;
  h1.addr = h2.addr = kHandoff;
  h1.data = handoff_word(t.pass, 0, 4);
  h2.data = handoff_word(t.pass, 0, 6);
  write_template(env, 6, slot_template(c.track_pt));
  write_slot(env, [&]() { SlotCfg x = c; x.slot = 6; return x; }(), false);
  env.post(h1);
  env.post(h2);
  env.wait_idle();
  uint32_t hs = wait_handoff(env);
  expect(env, (hs & 0x6) == 0x4 && ((hs >> 8) & 31) == 4, "first handoff committed, its outcome shown last");
  expect(env, (env.read(kSlotEnabled) >> 6 & 1) == 0, "second handoff left slot 6 alone");
  // rearm: no table until the next pass, then the old pass is stale
  env.write(kAcqCtrl, 4, 0);
  refused(handoff_word(t.pass, 0, 6), 1, "table not frozen after a rearm");
  if (!wait_done(env, t.pass + 1, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) return;
  Table t2 = read_table(env);
  expect(env, t2.pass > t.pass, "a new pass in the table");
  refused(handoff_word(t.pass, 0, 6), 1, "stale pass");
  env.write(kHandoff, handoff_word(t2.pass, 0, 6), 0);
  hs = wait_handoff(env);
  expect(env, (hs & 0x6) == 0x4, "handoff of the new pass committed");
  env.sb().single_slot = false;
  env.sb().expect[4] = SlotExpect{8, 0, false};
  env.sb().expect[5] = SlotExpect{8, 0, false};
  env.sb().expect[6] = SlotExpect{8, 0, false};
  env.run(uint64_t(a.gri) * 32 * 6);
  expect(env, env.read(kSlotEnabled) == 0x70, "slots 4, 5 and 6 enabled");
  expect(env, env.read(kLostCount) == 0, "no lost window");
  env.adc().source = nullptr;
}

// A handoff meeting a commit of the same slot: a commit performed first makes the handoff refused;
// a shadow write or commit during the handoff's claim is refused with SLVERR
BG_TEST(top_acq_handoff_commit, 400000000) {
  env.reset();
  bring_up(env, 32, 3);
  bgsynth::Synth syn(args.seed);
  AcqSettings a;
  bgsynth::Station st;
  st.gri = a.gri;
  st.pulses = 8;
  st.spacing = 320;
  st.amplitude = 5000;
  st.first_toa = double(env.strobes()) + 4100.25;
  syn.add(st);
  syn.set_snr(0, 20);
  env.adc().source = [&syn](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n, x, y); };
  acq_program(env, a);
  SlotCfg c;
  c.slot = 8;
  c.gri = a.gri;
  write_template(env, 8, slot_template(c.track_pt));
  write_slot(env, c, false);
  env.write(kAcqCtrl, 1, 0);
  if (!wait_done(env, 1, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) return;
  Table t = read_table(env);
  env.sb().single_slot = false;
  env.sb().expect[8] = SlotExpect{8, 0, false};

  // commit first: the slot is enabled by software, the handoff that follows is refused
  SlotCfg sw = c;
  sw.start = start_ahead(env, 6000);
  write_slot(env, sw, true);
  AxilTxn cm, ho;
  cm.write = ho.write = true;
  cm.addr = kSlotCommit;
  cm.data = 1u << 8;
  ho.addr = kHandoff;
  ho.data = handoff_word(t.pass, 0, 8);
  env.post(cm);
  env.post(ho);
  env.wait_idle();
  uint32_t hs = wait_handoff(env);
  expect(env, (hs & 0x6) == 0x2 && ((hs >> 3) & 3) == 0, "handoff after the commit refused by the host");
  // the commit engine takes some cycles even for a disabled slot: wait for the pending bit
  for (int i = 0; i < 100 && (env.read(kSlotCommit) >> 8 & 1); i++) env.run(10);
  expect(env, (env.read(kSlotEnabled) >> 8 & 1) == 1, "software's commit took the slot");
  // disable the slot again
  avoid_open_commit(env, 8);
  write_slot(env, sw, false);
  commit(env, 1u << 8);
  // the slot's first commit point is the advance of its first group, up to START_LEAD + GRI ahead
  for (int i = 0; i < 120 && (env.read(kSlotEnabled) >> 8 & 1); i++) env.run(5000);
  expect(env, (env.read(kSlotEnabled) >> 8 & 1) == 0, "slot 8 disabled");
  env.run(20000);

  // handoff first: a shadow write and a commit of the slot during its claim get SLVERR
  AxilTxn sh, cm2;
  sh.write = cm2.write = true;
  sh.addr = shadow(8, kSwGri);
  sh.data = 4244;
  cm2.addr = kSlotCommit;
  cm2.data = 1u << 8;
  unsigned hid = env.post(ho);
  unsigned sid = env.post(sh);
  unsigned cid = env.post(cm2);
  env.wait_idle();
  hs = wait_handoff(env);
  for (auto& x : env.axil().finished()) {
    if (x.id == sid) printf("acq_handoff_commit: shadow write during the claim answered %u\n", x.resp);
    if (x.id == cid) printf("acq_handoff_commit: commit during the claim answered %u\n", x.resp);
    if (x.id == hid) expect(env, x.resp == 0, "HANDOFF answered OKAY");
    if (x.id == sid) expect(env, x.resp == 2, "shadow write during the claim refused");
  }
  expect(env, (hs & 0x6) == 0x4, "handoff committed");
  expect(env, (env.read(shadow(8, kSwGri)) & 0xFFFFFF) == a.gri, "shadow unchanged by the refused write");
  env.run(uint64_t(a.gri) * 32 * 6);
  expect(env, (env.read(kSlotEnabled) >> 8 & 1) == 1, "handed-off slot enabled");
  expect(env, env.read(kLostCount) == 0, "no lost window");
  env.adc().source = nullptr;
}

// START before ADC_EN, so the accumulation begins with beat 0 and the fold origin is 2^64 - 43. A
// clean station of one pulse per group at GRI 208, on the air from sample 2,020, puts the strongest
// peak at offset 0 to 2, so its first start PEAK_ORIGIN + 16 o lies before sample 0. The handoff to
// a configured, disabled slot must answer the first start on the station's grid, counted modulo
// 2^64, that is not earlier than now + HANDOFF_LEAD, and the commit that follows must be accepted.
BG_TEST(top_acq_handoff_wrap, 20000000) {
  using bgsynth::kCodeMasterA;
  using bgsynth::kCodeMasterB;
  env.reset();
  set_rate(env, 32);
  env.adc().set_latency(3);
  env.write(kAdcLat, 3, 0);
  ring_on(env, 0x10000000, 10);
  env.write(kIrqEnable, 0x7FF, 0);
  write_ecd_weights(env, 30);

  AcqSettings a;
  a.gri = 208;
  a.pulses = 1;
  a.folds = 16;
  const uint32_t lead = uint32_t(args.opt("lead", 2600));
  bgsynth::Synth syn(args.seed);
  bgsynth::Station st;
  st.gri = a.gri;
  st.pulses = 1;
  st.spacing = 320;
  st.amplitude = 8000;
  st.first_toa = double(args.opt("toa", 2020));
  syn.add(st);
  env.adc().source = [&syn](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n, x, y); };
  acq_program(env, a);
  env.write(acq_tap(0), 32000, 0);
  for (unsigned k = 1; k < 16; k++) env.write(acq_tap(k), 0, 0);
  env.write(kHandoffLead, lead, 0);

  SlotCfg c;
  c.slot = 5;
  c.station = 7;
  c.pulses = 1;
  c.gri = 10 * a.gri;
  c.code_a = 0;
  c.code_b = 0;
  write_template(env, c.slot, slot_template(c.track_pt));
  write_slot(env, c, false);

  env.write(kAcqCtrl, 1, 0);
  expect(env, env.strobes() == 0, "START before the first strobe");
  env.write(kCtrl, 3, 0);
  if (!wait_done(env, 1, uint64_t(a.gri) * 32 * 2 * (a.folds + 4))) return;
  Table t = read_table(env);
  const Peak& p = t.peak[0];
  printf("acq_handoff_wrap: pass %u origin 0x%016llx peak 0 offset %u code set %u valid %d\n", t.pass,
         (unsigned long long)t.origin, p.offset, p.code_set, p.valid);
  expect(env, t.origin == ~uint64_t(42), "fold origin 2^64 - 43 for an accumulation from beat 0");
  expect(env, p.valid && p.offset <= 2, "strongest peak at offset 0 to 2");

  env.write(kIrqStatus, 0x1FFF, 0);
  const uint64_t before = env.strobes();
  env.write(kHandoff, handoff_word(t.pass, 0, c.slot), 0);
  uint32_t hs = wait_handoff(env);
  uint64_t start = env.read(shadow(c.slot, kSwStartLo)) | (uint64_t(env.read(shadow(c.slot, kSwStartHi))) << 32);
  const uint32_t frac = env.read(shadow(c.slot, kSwStartFrac));

  // the station's grid from -43 + 16 o, in signed sample indices; now lags the strobe count by
  // less than 100 samples
  const int64_t first = -43 + 16 * int64_t(p.offset);
  const int64_t interval = 2 * int64_t(a.gri);
  const int64_t s = int64_t(start);
  const int64_t k = (int64_t(before) + lead - first + interval - 1) / interval;
  printf("acq_handoff_wrap: HANDOFF_STATUS 0x%x, start %lld frac 0x%x, first start %lld, strobes %llu at the "
         "write, lead %u, grid start after it %lld\n",
         hs, (long long)s, frac, (long long)first, (unsigned long long)before, lead,
         (long long)(first + k * interval));
  expect(env, (hs & 0x6) == 0x4 && ((hs >> 8) & 31) == c.slot, "handoff committed for the slot");
  expect(env, frac == 0 && s >= first && (s - first) % interval == 0, "start on the station's grid after its first start");
  expect(env, s + 100 >= int64_t(before) + lead && s < int64_t(before) + lead + interval,
         "start the first on the grid not earlier than now + HANDOFF_LEAD");

  // the commit: pending bit answered, slot enabled, nothing refused
  for (int i = 0; i < 100 && (env.read(kSlotCommit) >> c.slot & 1); i++) env.run(10);
  const uint32_t err = env.read(kCommitErr);
  const uint32_t irq = env.read(kIrqStatus);
  expect(env, (env.read(kSlotEnabled) >> c.slot & 1) == 1, "handed-off slot enabled");
  expect(env, (err >> c.slot & 1) == 0 && (irq & kIrqCommitRefused) == 0, "its commit not refused");

  // two groups of the slot, against the model
  env.sb().expect[c.slot] = SlotExpect{c.pulses, 0, false};
  env.run_until([&]() { return env.sb().slots().count(c.slot) && env.sb().slots().at(c.slot).records >= 2; },
                uint64_t(c.gri) * 32 * 4 + uint64_t(lead) * 32, "records of the handed-off slot");
  env.write(kAcqCtrl, 2, 0);
  env.adc().source = nullptr;
}

// SUM4 on short folds: fold lengths of 17, 18, 19 and 50 entries (GRI 136, 144, 152 and 400), 16
// folds, one pulse, white noise and a station on the first GRI. Every pass must deliver its chunks
// without a gap (no assertion fires), and every table is read against the model.
BG_TEST(top_acq_sum4_short, 40000000) {
  env.reset();
  bring_up(env, 32, 3);
  env.write(kCtrl, 1, 0);  // converter only, no slot
  bgsynth::Synth syn(args.seed);
  bgsynth::Station st;
  st.gri = 136;
  st.pulses = 1;
  st.spacing = 320;
  st.amplitude = 3000;
  st.first_toa = double(env.strobes()) + 700.4;
  syn.add(st);
  syn.set_noise(300, 300);
  env.adc().source = [&syn](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n, x, y); };
  AcqSettings a;
  a.pulses = 1;
  a.folds = 16;
  const uint32_t gris[4] = {136, 144, 152, 400};
  for (unsigned i = 0; i < 4; i++) {
    a.gri = gris[i];
    acq_program(env, a);
    env.write(kAcqCtrl, (2u << 8) | 1u | (i ? 4u : 0u), 0);  // SUM4 and START, REARM after the first table
    const uint64_t limit = uint64_t(a.gri) * 32 * 2 * (a.folds + 4) + 400000;
    bool done = false;
    for (uint64_t end = env.cycle() + limit; env.cycle() < end && !done;) {
      env.run(5000);
      done = (env.read(kAcqStatus) & 2) && (env.read(kPeakGri) & 0xFFFFFF) == a.gri;
    }
    expect(env, done, "a table of GRI " + std::to_string(a.gri));
    if (!done) break;
    Table t = read_table(env);
    unsigned valid = 0;
    for (unsigned j = 0; j < 8; j++) valid += t.peak[j].valid;
    printf("acq_sum4_short: GRI %u pass %u, %u valid peaks, peak 0 offset %u code set %u energy %llu\n", a.gri,
           t.pass, valid, t.peak[0].offset, t.peak[0].code_set, (unsigned long long)t.peak[0].energy);
    expect(env, valid > 0, "peaks in the table of GRI " + std::to_string(a.gri));
  }
  env.write(kAcqCtrl, 2, 0);
  env.adc().source = nullptr;
}

// ---------------------------------------------------------------------------------------------
// Acquisition target: correct code set and offset in at least 45 of 50 trials at -6 dB per pulse
// within 16 folds. Trials run back to back, one per accumulation of the ping-pong banks: trial i's
// station is on the air only during accumulation i. Run r does trials 5r to 5r + 4 on GRI
// kAcqGris[r / 2]; each trial's station comes from the seed and the trial's own number. A trial
// depends only on the accumulations before it, so the first trials of a run can be taken alone.
//
// The stations are laid out in the synthesizer's time from one accumulation after the START, and the
// converter reads the synthesizer one accumulation ahead. The block then sees each trial's samples
// and noise exactly as a run that first folded an accumulation of noise alone, without simulating
// that accumulation. The shift is 16 fold circles, so a true offset on the circle is unchanged.

static const uint32_t kAcqGris[5] = {4240, 4990, 5530, 6000, 4620};

// (declared in tests_targets.cpp)
void acq_trials(Env& env, const Args& args, unsigned run, unsigned count,
                std::vector<std::vector<double>>* rows);
void acq_null_trials(Env& env, const Args& args, unsigned run, unsigned count, const AcqNullScene& scene,
                     std::vector<std::vector<double>>* rows);

static void acq_run(Env& env, const Args& args, unsigned run, unsigned count, const AcqNullScene* scene,
                    std::vector<std::vector<double>>* rows) {
  const unsigned per_run = 5;
  AcqSettings a;
  a.gri = kAcqGris[run / 2];
  env.reset();
  bring_up(env, 32, 3);
  env.write(kCtrl, 1, 0);  // converter only, no slot
  bgsynth::Synth syn(args.seed * 7919 + run);
  acq_program(env, a);
  const double acc = 32.0 * a.gri;  // one accumulation: 16 folds of two GRIs
  const double span = 7 * 320 + 600;
  const uint64_t ahead = uint64_t(acc);
  // amplitude and noise for the per-pulse SNR at a 45 degree bearing
  const double amp = scene ? 1500 * scene->scale : 1500;
  double sigma = bgsynth::Synth::sigma_for_snr(amp * std::cos(bgsynth::kPi / 4), scene ? scene->snr_db : -6.0);
  if (scene) {
    syn.set_noise(sigma, sigma, sigma);
    syn.set_e_antenna(1.0, scene->psi);
    bgsynth::BandNoise band;
    band.bearing = bgsynth::Station().bearing + scene->separation;
    band.rms = sigma * std::sqrt(std::pow(10.0, scene->inr_db / 10) * band.bandwidth_hz / 500000.0);
    syn.add(band);
    env.adc().source = [&syn, ahead](uint64_t n, int16_t* x, int16_t* y, int16_t* e) {
      syn.sample(n + ahead, x, y, e);
    };

    // The first accumulation must find a published matrix. The block that runs from reset keeps the
    // reset settings (2^12 samples, mode OFF) and publishes the identity marker, so the covariance
    // runs that block and four of its own before the START (four samples of 32 cycles per 250 kHz
    // sample at DIV 32).
    env.write(kNullBlock, scene->block | (1u << kNullBlockAShift), 0);
    env.write(kNullLoad, 8 | (16u << kNullLoadDenEShift), 0);
    env.write(kNullAvg, 1, 0);
    env.write(kNullMin, 128, 0);
    env.write(kNullMode, scene->mode, 0);
    env.run(((uint64_t(1) << 12) + (uint64_t(4) << scene->block)) * 4 * 32);
    if (scene->mode == kNullRun)
      expect(env, (env.read(kNullStatus) & kNullStatusIdent) == 0, "a matrix published before the START");
  } else {
    syn.set_noise(sigma, sigma);
  }
  double n0 = double(env.strobes()) + 200;  // first accumulation begins after the START below
  std::vector<unsigned> sets;
  for (unsigned i = 0; i < per_run; i++) {
    unsigned trial = run * per_run + i;
    Rng rng(args.seed * 1000003 + trial);
    bgsynth::Station st;
    unsigned set = unsigned(rng.range(0, 1));
    st.gri = a.gri;
    st.pulses = 8;
    st.spacing = 320;
    st.code_a = set ? bgsynth::kCodeSecondaryA : bgsynth::kCodeMasterA;
    st.code_b = set ? bgsynth::kCodeSecondaryB : bgsynth::kCodeMasterB;
    st.amplitude = amp;
    st.phase = 2 * bgsynth::kPi * rng.uniform();
    st.first_toa = n0 + acc * (i + 1) + rng.uniform() * 2 * a.gri;  // an A group
    double lo = n0 + acc * (i + 1) + 400, hi = n0 + acc * (i + 2) - 400;
    st.first_group = int64_t(std::ceil((lo + 40 - st.first_toa) / st.gri));
    st.last_group = int64_t(std::floor((hi - span - st.first_toa) / st.gri));
    syn.add(st);
    sets.push_back(set);
  }
  if (!scene)
    env.adc().source = [&syn, ahead](uint64_t n, int16_t* x, int16_t* y, int16_t*) { syn.sample(n + ahead, x, y); };
  // Trial i is accumulation i. Without the block nothing shows the model when a pass ends, so the
  // model closes it 1.2 million cycles after its launch, and the status and table are read as the
  // model holds them. The table does not depend on that time, and the rearm still comes long before
  // the next pass ends.
  env.model_value_ok = [](uint16_t addr) {
    return addr == kAcqStatus || (addr >= peak_reg(0, 0) && addr <= kPeakOriginHi);
  };
  env.write(kAcqCtrl, 1, 0);
  uint64_t per_pass = uint64_t(acc) * 32;
  for (unsigned i = 0; i < std::min(count, per_run); i++) {
    if (!wait_done(env, i + 1, per_pass + 1400000)) break;
    Table t = read_table(env);
    env.write(kAcqCtrl, 4, 0);  // rearm for the next pass
    unsigned trial = run * per_run + i;
    const bgsynth::Station& st = syn.station(i);
    double truth = true_offset(st, 0, t.origin + ahead, a.gri);
    std::vector<double> row = {double(trial), double(sets[i]), double(t.peak[0].code_set), truth,
                               double(t.peak[0].offset), double(t.peak[0].valid), double(a.gri), double(t.pass)};
    if (scene) {
      // a new matrix comes with every block, so the row keeps only whether one was published
      row.push_back(scene->psi * 180 / bgsynth::kPi);
      row.push_back(scene->separation * 180 / bgsynth::kPi);
      row.push_back(double(env.read(kNullStatus) & kNullStatusIdent));
    }
    rows->push_back(row);
  }
  env.write(kAcqCtrl, 2, 0);
  env.adc().source = nullptr;
  env.model_value_ok = nullptr;
}

void acq_trials(Env& env, const Args& args, unsigned run, unsigned count,
                std::vector<std::vector<double>>* rows) {
  acq_run(env, args, run, count, nullptr, rows);
}

void acq_null_trials(Env& env, const Args& args, unsigned run, unsigned count, const AcqNullScene& scene,
                     std::vector<std::vector<double>>* rows) {
  acq_run(env, args, run, count, &scene, rows);
}

}  // namespace bgtest
