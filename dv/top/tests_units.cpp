// Top-level tests of the cross-rate unit, the data-pulse demodulator, the notch bank, and a reset
// with every unit busy
#include <algorithm>

#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

// CANCEL_GAIN that makes the cancel amplitude equal the received amplitude: 2^44 over the energy
// of the 64 template taps
static uint32_t cancel_gain(unsigned track_pt) {
  auto t = slot_template(track_pt);
  double e = 0;
  for (uint32_t w : t) {
    double re = int16_t(w & 0xFFFF), im = int16_t(w >> 16);
    e += re * re + im * im;
  }
  return uint32_t(std::min(65535.0, std::llround(17592186044416.0 / e) * 1.0));
}

static uint32_t xrate_word(unsigned ratio, bool cancel, unsigned track_pt) {
  return (ratio & 0xFF) | (cancel ? (1u << 8) | (cancel_gain(track_pt) << 16) : 0u);
}

static unsigned slot_records(Env& env, unsigned s) {
  auto it = env.sb().slots().find(s);
  return it == env.sb().slots().end() ? 0 : unsigned(it->second.records);
}

struct XrateStats {
  unsigned records = 0, blanked = 0, cancelled = 0, full = 0;
  Stats err;  // carrier TOA error against the truth, from record `settle` on
};

static XrateStats weak_stats(Env& env, const Fleet& f, unsigned slot, unsigned settle) {
  XrateStats x;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() != slot) continue;
    x.records++;
    x.blanked += r.blanked();
    if (r.flags() & BgRecord::kCancelled) x.cancelled++;
    if (r.blanked() == f.slots[slot].pulses) x.full++;
    double e = 0;
    bool known = fleet_err(f, i, &e);
    printf("slot %u sequence %u start %llu: blanked %u accumulated %u flags 0x%03x cycle %d carrier TOA error "
           "%.1f ns\n", slot, r.seq(), (unsigned long long)(f.rec_start.count(i) ? f.rec_start.at(i) : 0), r.blanked(),
           r.accumulated(), r.flags(), r.cycle(), known ? e : 0.0);
    if (x.records > settle && !(r.flags() & BgRecord::kCoast) && known) x.err.add(e);
  }
  printf("slot %u: %u records, %u pulses blanked, %u records cancelled, %u fully blanked, carrier TOA "
         "RMS %.1f ns mean %.1f ns over %zu records\n", slot, x.records, x.blanked, x.cancelled, x.full,
         x.err.rms(), x.err.mean(), x.err.n());
  return x;
}

// Weak slot (GRI 5,000) and a station 10 dB stronger (GRI 5,700): their windows collide in most
// groups. With the canceller the weak slot's single collisions are cancelled; the reduced build
// turns every cancel into a blank. The weak slot's carrier TOA is checked against the truth.
BG_TEST(top_xrate_cancel, 300000000) {
  Fleet f;
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = xrate_word(0x20, true, weak.track_pt);
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 5700;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = xrate_word(0x20, true, strong.track_pt);
  f.add(weak, 2000);
  f.add(strong, 6300);
  f.sigma = 60;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.slots[1].start = base + 1300;
  env.write(kXrateCtrl, 1u << 16, 0);
  fleet_enable(env, f);
  unsigned groups = unsigned(args.opt("groups", 20));
  fleet_run(env, 1, groups, 5700ull * 32 * (groups + 4), "records of the weak slot");
  XrateStats x = weak_stats(env, f, 0, 12);
  if (env.config().cancel_en) {
    expect(env, x.cancelled > 0, "collisions cancelled in the weak slot");
  } else {
    expect(env, x.cancelled == 0, "no cancelled record without the canceller");
    expect(env, x.blanked > 0, "collisions blanked without the canceller");
  }
  expect(env, x.err.n() >= (groups - 12) / 2, "carrier TOA measured in the weak slot");
  expect(env, std::fabs(x.err.mean()) < 30 && x.err.rms() < 60, "weak slot's carrier TOA on the truth");
  fleet_finish(env, f);
}

// Station GRIs 67,310 and 99,600 at spacing 1,000, the 99,600 station 15 dB stronger, blanking only.
// The strong slot starts so that its second group lies on a group of the tracking weak slot, which
// is then blanked in full; the weak slot stays on the truth around it.
BG_TEST(top_xrate_gri_real, 600000000) {
  Fleet f;
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 67310;
  weak.spacing = 1000;
  weak.xrate = 0x20;
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 99600;
  strong.spacing = 1000;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = 0x20;
  f.add(weak, 1500);
  f.sigma = 40;
  uint64_t base = fleet_prepare(env, args, f);
  write_template(env, 1, slot_template(strong.track_pt));
  f.slots[0].start = base;
  fleet_enable(env, f);
  fleet_run(env, 1, 1, 67310ull * 32 * 3, "records of the weak slot");
  // the strong slot's group 1 lands 37 samples after the weak slot's group k
  const bgsynth::Station& w = f.syn->station(size_t(f.source[0]));
  int64_t k = int64_t(std::ceil((double(env.strobes()) + 99600 + 4000 - w.first_toa) / w.gri));
  strong.start = uint64_t(w.toa(k) + 37 - 99600);
  f.add(strong, 8400);
  f.source.push_back(int(f.syn->add(station_for(strong, 8400))));
  write_slot(env, strong, true);
  env.sb().expect[1] = SlotExpect{8, 0, false};
  commit(env, 2);
  unsigned groups = unsigned(args.opt("groups", 5));
  fleet_run(env, 1, groups, 67310ull * 32 * (groups + 3), "records of the weak slot");
  XrateStats x = weak_stats(env, f, 0, 2);
  expect(env, x.full >= 1, "a group of the weak slot blanked in full");
  expect(env, x.err.n() >= groups - 2 && x.err.rms() < 30, "weak slot's carrier TOA on the truth around the blanked group");
  expect(env, env.sb().slots().at(0).slips == 0, "no slip in the weak slot");
  expect(env, x.cancelled == 0, "nothing cancelled with CANCEL_EN clear");
  fleet_finish(env, f);
}

// Two strong stations (both GRI 5,700, pulses interleaved 160 samples apart) over one weak slot:
// a window with two interferers is blanked even where cancelling is allowed
BG_TEST(top_xrate_two_sources, 300000000) {
  Fleet f;
  SlotCfg weak, s1, s2;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = xrate_word(0x20, true, weak.track_pt);
  s1.slot = 1;
  s1.station = 2;
  s1.gri = 5700;
  s1.code_a = bgsynth::kCodeSecondaryA;
  s1.code_b = bgsynth::kCodeSecondaryB;
  s1.xrate = xrate_word(0x20, true, s1.track_pt);
  s2 = s1;
  s2.slot = 2;
  s2.station = 3;
  f.add(weak, 1500);
  f.add(s1, 6000);
  f.add(s2, 6000);
  f.sigma = 60;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.slots[1].start = base + 1300;
  f.slots[2].start = base + 1460;
  env.write(kXrateCtrl, 1u << 16, 0);
  fleet_enable(env, f);
  // 19 groups of the weak slot: the strong slots make their first cycle decision in their 16th
  // group, and each slips there
  unsigned groups = unsigned(args.opt("groups", 19));
  fleet_run(env, 1, groups, 5700ull * 32 * (groups + 4), "records of the weak slot");
  XrateStats x = weak_stats(env, f, 0, 12);
  expect(env, x.blanked > 0, "windows with two interferers blanked");
  fleet_finish(env, f);
}

// The source of a cancel disabled in the middle of its group, then enabled again: windows that its
// stored pulses overlap are blanked, never cancelled, until it is back
BG_TEST(top_xrate_source_disable, 300000000) {
  Fleet f;
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = xrate_word(0x20, true, weak.track_pt);
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 5700;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = xrate_word(0x20, true, strong.track_pt);
  f.add(weak, 2000);
  f.add(strong, 6300);
  f.sigma = 60;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  f.slots[1].start = base + 1300;
  env.write(kXrateCtrl, 1u << 16, 0);
  fleet_enable(env, f);
  fleet_run(env, 3, 5, 5700ull * 32 * 9, "records of both slots");
  // middle of the strong slot's group: its third pulse
  const bgsynth::Station& st = f.syn->station(size_t(f.source[1]));
  int64_t k = int64_t(std::floor((double(env.strobes()) - st.first_toa) / st.gri)) + 1;
  uint64_t mid = uint64_t(st.toa(k) + 2 * st.spacing);
  env.run_until([&]() { return env.strobes() >= mid; }, 5700ull * 64, "the strong slot's mid-group");
  avoid_open_commit(env, 1);
  write_slot(env, f.slots[1], false);
  commit(env, 2);
  size_t from = env.sb().written.size();
  fleet_run(env, 1, 4, 5700ull * 32 * 7, "records of the weak slot after the disable");
  unsigned cancelled_after = 0;
  for (size_t i = from; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() == 1 && r.slot() == 0 && (r.flags() & BgRecord::kCancelled)) cancelled_after++;
  }
  // the first record after the disable may still hold windows cancelled before it
  expect(env, cancelled_after <= 1, "no cancel from a disabled source after its last group");
  // enabled again with a restart on the station's own time
  SlotCfg again = f.slots[1];
  k = int64_t(std::ceil((double(env.strobes()) + 4000 - st.first_toa) / st.gri));
  again.start = uint64_t(std::floor(st.toa(k)));
  again.start_frac = uint32_t(std::llround((st.toa(k) - std::floor(st.toa(k))) * 4294967296.0) & 0xFFFFFFFFu);
  again.restart = true;
  write_slot(env, again, true);
  commit(env, 2);
  fleet_run(env, 3, 5, 5700ull * 32 * 9, "records of both slots after the restart");
  XrateStats x = weak_stats(env, f, 0, 1000);
  if (env.config().cancel_en) expect(env, x.cancelled > 0, "cancels before the disable and after the restart");
  fleet_finish(env, f);
}

// A window of the weak slot overlapped by a pulse that its source predicted before a disable
// took effect. The disable takes effect at the source's advance, at least 1,232 samples after the
// last pulse's tracking point, while at GUARD 64 every window that the pulse overlaps falls due
// within 625 + 64 samples of its first sample and passes within about 175 more (cross-rate
// section), so no legal setting reaches this case. GUARD 1,250 does. The source sends one pulse
// per GRI of 2,000, so its fourth interval after a pulse still comes 7,616 samples later and every
// overlapping pulse is stored. The weak slot's even groups start 1,150 samples after a source
// pulse: pulse 0 of such a group has that pulse as its one interferer (the next one is predicted
// only after the window passes), so it would be cancelled but for the disable, and pulse 1 has
// it and, with the source enabled, the next one too.
BG_TEST(top_xrate_disable_overlap, 60000000) {
  Fleet f;
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = xrate_word(0x20, true, weak.track_pt);
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 2000;
  strong.pulses = 1;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = xrate_word(0x20, true, strong.track_pt);
  f.add(weak, 2000);
  f.add(strong, 6300);
  f.sigma = 60;
  const unsigned guard = unsigned(args.opt("guard", 1250));
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base + 2000;
  f.slots[1].start = base + 2000 - 1150 + 2000;
  env.write(kXrateCtrl, guard | (1u << 16), 0);
  fleet_enable(env, f);
  fleet_run(env, 1, 5, 5000ull * 32 * 8, "records of the weak slot");

  // an even weak group j, at least one source GRI ahead, and the source pulse k 1,150 before it
  const bgsynth::Station& ws = f.syn->station(size_t(f.source[0]));
  const bgsynth::Station& ss = f.syn->station(size_t(f.source[1]));
  int64_t j = int64_t(std::ceil((double(env.strobes()) + 3000 - ws.first_toa) / ws.gri));
  j += j & 1;
  double tw = ws.toa(j);
  int64_t k = int64_t(std::llround((tw - 1150 - ss.first_toa) / ss.gri));
  double ts = ss.toa(k);
  expect(env, std::fabs(tw - ts - 1150) < 1, "weak group 1,150 samples after a source pulse");
  // the disable is requested between the source's advances before and after pulse k
  write_slot(env, f.slots[1], false);
  uint64_t at = uint64_t(ts - 400);
  env.run_until([&]() { return env.strobes() >= at; }, 5000ull * 32 * 4, "the time of the disable");
  avoid_open_commit(env, 1);
  expect(env, double(env.strobes()) < ts + 1000, "disable requested before the source's advance after pulse k");
  commit(env, 2);
  fleet_run(env, 1, 3, 5000ull * 32 * 6, "records of the weak slot after the disable");
  expect(env, (env.read(kSlotEnabled) & 2) == 0, "source slot disabled");

  // the weak records from group j on: j has its pulses 0 and 1 blanked, the later ones nothing
  bool seen = false;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() != 0 || !f.rec_start.count(i)) continue;
    int64_t g = int64_t(std::llround((double(f.rec_start.at(i)) - ws.first_toa) / ws.gri));
    if (g < j) continue;
    printf("weak group %lld: blanked %u, cancelled %d\n", (long long)(g - j), r.blanked(),
           (r.flags() & BgRecord::kCancelled) != 0);
    char m[160];
    unsigned want = g == j ? 2 : 0;
    snprintf(m, sizeof m, "weak group %lld after the disable: %u pulses blanked, expected %u", (long long)(g - j),
             r.blanked(), want);
    expect(env, r.blanked() == want, m);
    expect(env, !(r.flags() & BgRecord::kCancelled), "no cancel from the disabled source");
    seen |= g == j;
  }
  expect(env, seen, "record of the weak group after the disable");
  XrateStats x = weak_stats(env, f, 0, 1000);
  if (env.config().cancel_en) expect(env, x.cancelled > 0, "cancels before the disable");
  fleet_finish(env, f);
}

// Two overlapping stations without noise on GRI 2,000, one pulse each and one slot each at RATIO
// 48: X reads 2,500 and 750 LSB on the loops, Y 12,000 and 3,600 (23 times X's power), Y's
// tracking point 55 or 60 samples after X's. Whatever the order in which the slots are enabled or
// measured, the stronger Y must be tracked from its third group on, and every window of X that Y
// overlaps from then on blanked, or cancelled where the canceller is on and Y lies within X's cancel
// limit. Scenes:
//   0  both slots committed together, Y 60 samples after X (also with +ratio+255, since X's power
//      holds Y's pulse in every group and so says nothing of the stations' ratio)
//   1  CANCEL_EN, Y tracked first, then X with CANCEL_ALLOWED and RATIO_CANCEL 100 (canceller build)
//   2  X tracked first with Y on the air, Y 55 samples after X, Y's slot enabled after two records
static void xrate_pair(Env& env, const Args& args, unsigned scene) {
  const unsigned ratio = unsigned(args.opt("ratio", 48));
  const unsigned groups = unsigned(args.opt("groups", 6));
  const bool cancel = scene == 1;
  const unsigned ratio_cancel = cancel ? 100 : 0;
  const double delay = scene == 2 ? 55 : 60;
  const double bearing = std::atan2(750.0, 2500.0);
  const double amp_x = std::hypot(2500.0, 750.0), amp_y = std::hypot(12000.0, 3600.0);
  if (cancel && !env.config().cancel_en) {
    expect(env, false, "the scene needs the canceller build");
    return;
  }
  Rng rng(args.seed * 104729 + scene);

  Fleet f;
  SlotCfg x, y;
  x.slot = 0;
  x.station = 1;
  x.pulses = 1;
  x.gri = 2000;
  x.bearing = bearing;
  x.xrate = xrate_word(ratio, cancel, x.track_pt) | (ratio_cancel << 9);
  y = x;
  y.slot = 1;
  y.station = 2;
  y.code_a = bgsynth::kCodeSecondaryA;
  y.code_b = bgsynth::kCodeSecondaryB;
  y.xrate = xrate_word(ratio, cancel, y.track_pt);
  f.add(x, amp_x);
  f.add(y, amp_y);
  f.sigma = 0;
  const uint64_t base = fleet_prepare(env, args, f);
  if (cancel) env.write(kXrateCtrl, 1u << 16, 0);

  // both stations on the air from the start, anywhere in a carrier cycle (+toa_at+N: N/1000 samples
  // after the base)
  const double draw = 10 * rng.uniform();
  const long toa_at = args.opt("toa_at", -1);
  const double toa_x = double(base) + (toa_at >= 0 ? toa_at / 1000.0 : draw);
  bgsynth::Synth* syn = f.syn.get();
  f.source.assign(2, -1);
  for (unsigned s = 0; s < 2; s++) {
    bgsynth::Station st = station_for(f.slots[s], f.amplitude[s]);
    st.first_toa = toa_x + (s ? delay : 0.0);
    f.source[s] = int(syn->add(st));
  }
  syn->set_noise(0, 0);
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn->sample(n, a, b); };
  fleet_watch(env, f);
  // a slot's start on the first pulse of its station at least `lead` samples ahead
  auto place = [&](unsigned s, uint64_t lead) {
    const bgsynth::Station& st = syn->station(size_t(f.source[s]));
    int64_t k = int64_t(std::ceil((double(env.strobes() + lead) - st.first_toa) / st.gri));
    double t = st.toa(std::max<int64_t>(k, 0));
    f.slots[s].start = uint64_t(std::floor(t));
    f.slots[s].start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
  };
  auto enable = [&](unsigned s) {
    write_slot(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{1, 0, false};
    commit(env, 1u << s);
  };
  // the slot enabled last, and the time from which both run
  unsigned later = 1;
  if (scene == 0) {
    place(0, 6000);
    place(1, 6000);
    for (unsigned s = 0; s < 2; s++) {
      write_slot(env, f.slots[s], true);
      env.sb().expect[s] = SlotExpect{1, 0, false};
    }
    commit(env, 3);
  } else {
    const unsigned first = scene == 2 ? 0 : 1;
    later = 1 - first;
    place(first, 6000);
    enable(first);
    fleet_run(env, 1u << first, 2, 2000ull * 32 * 8, "two records of the slot enabled first");
    place(later, 4000);
    avoid_open_commit(env, later);
    enable(later);
  }
  fleet_run(env, 3, groups, 2000ull * 32 * (groups + 6), "records of both slots");

  const uint64_t from = f.slots[later].start + 2 * 2000;  // each slot's own first two groups are free
  unsigned checked[2] = {0, 0};
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 2 || !f.rec_start.count(i)) continue;
    const uint64_t g = f.rec_start.at(i);
    double err = 0;
    bool known = fleet_err(f, i, &err);
    const bool cancelled = (r.flags() & BgRecord::kCancelled) != 0;
    printf("slot %c start %llu: blanked %u accumulated %u flags 0x%03x cycle %d carrier TOA error %s%.1f ns\n",
           r.slot() ? 'Y' : 'X', (unsigned long long)g, r.blanked(), r.accumulated(), r.flags(), r.cycle(),
           known ? "" : "(unknown) ", err);
    if (g < from) continue;
    checked[r.slot()]++;
    char m[200];
    if (r.slot() == 1) {
      snprintf(m, sizeof m, "Y's group at %llu: blanked %u cancelled %d, expected neither (Y is the stronger station)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 0 && !cancelled, m);
      continue;
    }
    if (cancel) {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected cancelled (Y within the limit)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 0 && cancelled, m);
    } else {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected blanked", (unsigned long long)g,
               r.blanked(), cancelled);
      expect(env, r.blanked() == 1 && !cancelled, m);
    }
  }
  for (unsigned s = 0; s < 2; s++)
    expect(env, checked[s] + 3 >= groups, std::string("records of slot ") + (s ? "Y" : "X") + " checked");
  if (env.rtl()) fleet_finish(env, f);
}

BG_TEST(top_xrate_strong_late, 60000000) { xrate_pair(env, args, 0); }
BG_TEST(top_xrate_cancel_first, 60000000) { xrate_pair(env, args, 1); }
BG_TEST(top_xrate_weak_first, 60000000) { xrate_pair(env, args, 2); }

// Held pairs whose relation changes from group to group, and cancel limits on held pairs. Two
// stations without noise on GRI 2,000 with one pulse each and the standard template, DIV 32, no
// converter latency, one slot each at RATIO 48; X reads 2,500 and 750 LSB on the loops and Y, of
// another station id, 4.8 times that (23 times X's power) unless a scene says otherwise.
//   0  phase codes with X + in A groups and - in B groups and Y - in both, so that Y's sign
//      against X alternates; Y 55 samples after X; both slots enabled in one commit at a guard of
//      0 to 64; from group 1 on every window of X must be blanked and no window of Y
//   1  the same codes, X tracked first while Y is on the air and Y's slot enabled once X has two
//      records; every window of X that Y's pulses overlap once both have a power must be blanked
//      or cancelled, none of Y's, and X must coast from then on (below)
//   2  canceller build, CANCEL_EN: Y tracked first with its cancel gain, then X with CANCEL_ALLOWED
//      and RATIO_CANCEL 100; all code bits 0, X 6.75 samples after a multiple of 20 and Y exactly 60
//      after X; every group of X after its first must be cancelled
//   3  as 2 with Y 40 times X in amplitude, beyond the held cancel limit at 12.5: once X has a
//      cancelled power of each parity (its groups 1 and 2, cancelled because a held pair without
//      one is within the limit), every group of X must be blanked and none cancelled
//   4  as 2 with X at 6,000 and 1,800 LSB and Y at twice that, Y 55 samples after X (rho about
//      -0.7) and RATIO_CANCEL 17: the held cancel limit may refuse, but every re-measure group of X
//      (sequence mod 16 of 0 or 1) after its first group must be cancelled
static void xrate_relation(Env& env, const Args& args, unsigned scene) {
  const unsigned groups = unsigned(args.opt("groups", scene == 1 ? 8 : (scene == 4 ? 36 : 10)));
  const bool codes = scene <= 1, cancel = scene >= 2;
  const double delay = codes || scene == 4 ? 55 : 60;
  const double bearing = std::atan2(750.0, 2500.0);
  const double amp_y = std::hypot(12000.0, 3600.0),
               amp_x = scene == 3 ? amp_y / 40 : (scene == 4 ? amp_y / 2 : amp_y / 4.8);
  const unsigned ratio_cancel = scene == 4 ? 17 : 100;
  if (cancel && !env.config().cancel_en) {
    expect(env, false, "the scene needs the canceller build");
    return;
  }
  Rng rng(args.seed * 7919 + scene);

  Fleet f;
  f.adc_lat = 0;
  SlotCfg x, y;
  x.slot = 0;
  x.station = 1;
  x.pulses = 1;
  x.gri = 2000;
  x.bearing = bearing;
  x.code_a = 0;
  x.code_b = codes ? 1 : 0;
  x.xrate = xrate_word(48, cancel, x.track_pt) | (cancel ? ratio_cancel << 9 : 0u);
  y = x;
  y.slot = 1;
  y.station = 2;
  y.code_a = codes ? 1 : 0;
  y.code_b = codes ? 1 : 0;
  y.xrate = xrate_word(48, cancel, y.track_pt);
  f.add(x, amp_x);
  f.add(y, amp_y);
  f.sigma = 0;
  const uint64_t base = fleet_prepare(env, args, f);
  const unsigned guard = codes ? unsigned(rng.range(0, 64)) : 0;
  env.write(kXrateCtrl, guard | (cancel ? 1u << 16 : 0u), 0);

  // X anywhere in a carrier cycle, or 6.75 samples after a multiple of 20
  const double toa_x = codes ? double(base) + 10 * rng.uniform() : double((base + 19) / 20 * 20) + 6.75;
  printf("scene %u: guard %u, X's first tracking point %.4f, Y %.0f samples later\n", scene, guard, toa_x, delay);
  bgsynth::Synth* syn = f.syn.get();
  f.source.assign(2, -1);
  for (unsigned s = 0; s < 2; s++) {
    bgsynth::Station st = station_for(f.slots[s], f.amplitude[s]);
    st.first_toa = toa_x + (s ? delay : 0.0);
    f.source[s] = int(syn->add(st));
  }
  syn->set_noise(0, 0);
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn->sample(n, a, b); };
  fleet_watch(env, f);
  // a slot's start on an A group of its station at least `lead` samples ahead, so that the slot's
  // parity 0 is the station's A code
  auto place = [&](unsigned s, uint64_t lead) {
    const bgsynth::Station& st = syn->station(size_t(f.source[s]));
    int64_t k = std::max<int64_t>(int64_t(std::ceil((double(env.strobes() + lead) - st.first_toa) / st.gri)), 0);
    k += k & 1;
    double t = st.toa(k);
    f.slots[s].start = uint64_t(std::floor(t));
    f.slots[s].start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
  };
  auto enable = [&](unsigned s) {
    write_slot(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{1, 0, false};
    commit(env, 1u << s);
  };
  if (scene == 0) {
    place(0, 6000);
    place(1, 6000);
    for (unsigned s = 0; s < 2; s++) {
      write_slot(env, f.slots[s], true);
      env.sb().expect[s] = SlotExpect{1, 0, false};
    }
    commit(env, 3);
  } else {
    const unsigned first = scene == 1 ? 0 : 1, later = 1 - first;
    place(first, 6000);
    enable(first);
    fleet_run(env, 1u << first, 2, 2000ull * 32 * 8, "two records of the slot enabled first");
    place(later, 4000);
    avoid_open_commit(env, later);
    enable(later);
  }
  fleet_run(env, 3, groups, 2000ull * 32 * (groups + 6), "records of both slots");

  // X's group g holds Y's pulse of the group that starts `delay` samples later
  const uint64_t x0 = f.slots[0].start, y0 = f.slots[1].start;
  uint64_t from = 0;
  if (scene == 0) from = x0 + 2000;                                   // after the first group of both
  if (scene == 1) from = y0 + 2000 - uint64_t(delay);                 // over Y's group 1 on
  if (scene == 2) from = x0 + 2000;                                   // after X's first group
  if (scene == 3) from = x0 + 3 * 2000;                               // after X's groups 1 and 2
  if (scene == 4) from = x0 + 2000;                                   // after X's first group
  unsigned checked[2] = {0, 0}, cancelled_early = 0, remeasure = 0, blanked_x = 0, cancelled_x = 0;
  Stats err_x;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 2 || !f.rec_start.count(i)) continue;
    const uint64_t g = f.rec_start.at(i);
    double err = 0;
    const bool known = fleet_err(f, i, &err);
    const bool cancelled = (r.flags() & BgRecord::kCancelled) != 0;
    printf("slot %c start %llu: blanked %u accumulated %u flags 0x%03x cycle %d carrier TOA error %s%.1f ns\n",
           r.slot() ? 'Y' : 'X', (unsigned long long)g, r.blanked(), r.accumulated(), r.flags(), r.cycle(),
           known ? "" : "(unknown) ", err);
    char m[200];
    if (r.slot() == 1) {
      checked[1]++;
      snprintf(m, sizeof m, "Y's group at %llu: blanked %u cancelled %d, expected neither (Y is the stronger station)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 0 && !cancelled, m);
      continue;
    }
    if (scene == 1 && g >= from && known) err_x.add(err);
    if (scene == 3 && g >= x0 + 2000 && g < from) cancelled_early += cancelled && r.blanked() == 0;
    if (g < from) continue;
    checked[0]++;
    if (scene == 0) {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected blanked", (unsigned long long)g,
               r.blanked(), cancelled);
      expect(env, r.blanked() == 1 && !cancelled, m);
    } else if (scene == 1) {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected blanked or cancelled",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 1 || cancelled, m);
    } else if (scene == 4) {
      blanked_x += r.blanked() != 0;
      cancelled_x += cancelled && r.blanked() == 0;
      if ((r.seq() & 15) < 2) {
        remeasure++;
        snprintf(m, sizeof m, "X's group at %llu (sequence %u): blanked %u cancelled %d, expected cancelled (re-measure group)",
                 (unsigned long long)g, r.seq(), r.blanked(), cancelled);
        expect(env, r.blanked() == 0 && cancelled, m);
      }
    } else if (scene == 2) {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected cancelled (Y within the limit)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 0 && cancelled, m);
    } else {
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected blanked (Y beyond the limit)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 1 && !cancelled, m);
    }
  }
  if (scene == 4) {
    printf("X after its first group: %u cancelled, %u blanked, %u re-measure groups\n", cancelled_x, blanked_x,
           remeasure);
    expect(env, remeasure >= 3, "at least three re-measure groups of X checked");
  }
  if (scene == 3) {
    printf("X's groups 1 and 2: %u cancelled\n", cancelled_early);
    expect(env, cancelled_early == 2, "X's groups 1 and 2 cancelled before a cancelled power of their parity");
  }
  if (scene == 1) {
    // X alone, with Y's pulse of alternating sign in its windows, walks by half a carrier cycle
    // per group before Y's slot starts, so its carrier TOA has no bound to meet here. Once Y is
    // measured X must take no update that holds Y's pulse: it coasts, and its carrier TOA moves
    // by one constant step from group to group.
    double worst = 0;
    const double step = err_x.n() > 1 ? err_x.v[1] - err_x.v[0] : 0.0;
    for (size_t k = 2; k < err_x.n(); k++) worst = std::max(worst, std::fabs(err_x.v[k] - err_x.v[k - 1] - step));
    printf("X's carrier TOA over Y's group 1 on: %zu records, step %.1f ns, steps differ by at most %.1f ns\n",
           err_x.n(), step, worst);
    expect(env, err_x.n() + 3 >= groups && worst < 2, "X's carrier TOA on its coast while Y is tracked");
  }
  const unsigned want_x = scene == 3 ? groups - 3 : groups - 2;
  expect(env, checked[0] + 1 >= want_x, "records of slot X checked");
  expect(env, checked[1] + 1 >= groups, "records of slot Y checked");
  if (env.rtl()) fleet_finish(env, f);
}

BG_TEST(top_xrate_codes, 60000000) { xrate_relation(env, args, 0); }
BG_TEST(top_xrate_codes_late, 60000000) { xrate_relation(env, args, 1); }
BG_TEST(top_xrate_cancel_own, 60000000) { xrate_relation(env, args, 2); }
BG_TEST(top_xrate_cancel_beyond, 60000000) { xrate_relation(env, args, 3); }
BG_TEST(top_xrate_cancel_remeasure, 60000000) { xrate_relation(env, args, 4); }

// Two held stations on different GRIs. No noise, DIV 32, no converter latency, the standard
// template, one pulse each and one slot each at RATIO 48 without the canceller. X reads 2,500 and
// 750 LSB on the loops (GRI 2,000, codes 0xBAF9 and 0xC616), Y of another station id 12,000 and
// 3,600 (23 times X's power, codes 0x90DC and 0x06A2) on GRI 2,000 plus a fraction, so that Y moves
// later against X by that fraction every group and the carrier phase between the pulses turns.
// Both slots start on their stations' tracking points in one commit, Y `delay` samples after X,
// with a guard of 0 to 64. Y's pulse lies in X's windows and X's in Y's in every group of the run.
// The drift (0.3 to 0.7 samples a group) and the delay (25 to 47 samples) are drawn from the seed
// unless +drift+N and +delay+N give them in thousandths of a sample. Both first groups pass; from
// group 1 on every window of X must be blanked and no window of Y.
BG_TEST(top_xrate_gri_drift, 60000000) {
  Rng rng(args.seed * 6007 + 11);
  const long drift_arg = args.opt("drift", -1), delay_arg = args.opt("delay", -1);
  const double drift = drift_arg >= 0 ? drift_arg / 1000.0 : std::round(300 + 400 * rng.uniform()) / 1000.0;
  const double delay = delay_arg >= 0 ? delay_arg / 1000.0 : std::round(250 + 220 * rng.uniform()) / 10.0;
  const unsigned groups = unsigned(args.opt("groups", 20));
  const unsigned guard = unsigned(rng.range(0, 64));

  Fleet f;
  f.adc_lat = 0;
  SlotCfg x, y;
  x.slot = 0;
  x.station = 1;
  x.pulses = 1;
  x.gri = 2000;
  x.bearing = std::atan2(750.0, 2500.0);
  x.code_a = 0xBAF9;
  x.code_b = 0xC616;
  x.xrate = xrate_word(48, false, x.track_pt);
  y = x;
  y.slot = 1;
  y.station = 2;
  y.gri_frac = uint32_t(std::llround(drift * 4294967296.0));
  y.code_a = 0x90DC;
  y.code_b = 0x06A2;
  f.add(x, std::hypot(2500.0, 750.0));
  f.add(y, std::hypot(12000.0, 3600.0));
  f.sigma = 0;
  const uint64_t base = fleet_prepare(env, args, f);
  env.write(kXrateCtrl, guard, 0);

  // each station's group 0 is the first group of its slot, so that no pulse is on the air before
  const double toa_x = double(base) + 10 * rng.uniform();
  printf("guard %u, GRI_FRAC 0x%08x (%.3f samples a group), X's first tracking point %.4f, Y %.3f samples later\n",
         guard, y.gri_frac, drift, toa_x, delay);
  bgsynth::Synth* syn = f.syn.get();
  f.source.assign(2, -1);
  for (unsigned s = 0; s < 2; s++) {
    const double t = toa_x + (s ? delay : 0.0);
    f.slots[s].start = uint64_t(std::floor(t));
    f.slots[s].start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
    f.source[s] = int(syn->add(station_for(f.slots[s], f.amplitude[s])));
  }
  syn->set_noise(0, 0);
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn->sample(n, a, b); };
  fleet_watch(env, f);
  for (unsigned s = 0; s < 2; s++) {
    write_slot(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{1, 0, false};
  }
  commit(env, 3);
  fleet_run(env, 3, groups, 2000ull * 32 * (groups + 6), "records of both slots");

  const uint64_t x0 = f.slots[0].start, y0 = f.slots[1].start;
  unsigned checked[2] = {0, 0}, failed[2] = {0, 0};
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 2 || !f.rec_start.count(i)) continue;
    const uint64_t g = f.rec_start.at(i);
    double err = 0;
    const bool known = fleet_err(f, i, &err);
    const bool cancelled = (r.flags() & BgRecord::kCancelled) != 0;
    printf("slot %c start %llu: blanked %u accumulated %u flags 0x%03x cycle %d carrier TOA error %s%.1f ns\n",
           r.slot() ? 'Y' : 'X', (unsigned long long)g, r.blanked(), r.accumulated(), r.flags(), r.cycle(),
           known ? "" : "(unknown) ", err);
    const bool first = g < (r.slot() ? y0 : x0) + 1000;
    checked[r.slot()]++;
    char m[200];
    bool ok;
    if (r.slot() == 1) {
      ok = r.blanked() == 0 && !cancelled;
      snprintf(m, sizeof m, "Y's group at %llu: blanked %u cancelled %d, expected neither (Y is the stronger station)",
               (unsigned long long)g, r.blanked(), cancelled);
    } else if (first) {
      ok = r.blanked() == 0 && !cancelled;
      snprintf(m, sizeof m, "X's first group at %llu: blanked %u cancelled %d, expected neither (no power of Y yet)",
               (unsigned long long)g, r.blanked(), cancelled);
    } else {
      ok = r.blanked() == 1 && !cancelled;
      snprintf(m, sizeof m, "X's group at %llu: blanked %u cancelled %d, expected blanked", (unsigned long long)g,
               r.blanked(), cancelled);
    }
    failed[r.slot()] += !ok;
    expect(env, ok, m);
  }
  printf("X: %u records, %u against the rule; Y: %u records, %u against the rule\n", checked[0], failed[0],
         checked[1], failed[1]);
  expect(env, checked[0] >= groups && checked[1] >= groups, "records of both slots checked");
  if (env.rtl()) fleet_finish(env, f);
}

// A source whose amplitude beat is clamped. Canceller build, CANCEL_EN, guard 0, no noise, DIV 32,
// no converter latency. Both slots take the standard envelope sampled every 4 us from the pulse
// start with 32,767 at its peak (E = 22,314,402,477) and CANCEL_GAIN 788, one pulse, all code bits
// 0, GRI 2,000. Y (30,000 and 9,000 LSB on the loops) starts first and has one record, then X
// (1,000 and 300 LSB, another station id) with RATIO 48, CANCEL_ALLOWED 1 and RATIO_CANCEL 100,
// its tracking point `delay` samples before Y's (+delay+N in thousandths, default 50.1). Y's beat
// on loop 0 is about 2.6 times the tracking clamp, so every window of X after its first must be
// blanked, never cancelled, re-measure groups included, and no window of Y blanked or cancelled.
// +inside+1 puts Y at 12,000 and 3,600 and X at 400 and 120 (Y again 30 times X), whose beats stay
// inside the clamp. The held cancel limit (12.5) then refuses, so X's groups 1 and 2 (the first
// cancel of each parity) and its re-measure groups must be cancelled and every other group blanked.
BG_TEST(top_xrate_cancel_clamp, 60000000) {
  const bool inside = args.opt("inside", 0) != 0;
  const double delay = args.opt("delay", 50100) / 1000.0;
  const unsigned groups = unsigned(args.opt("groups", 20));
  const double y0_loop = inside ? 12000 : 30000, x0_loop = inside ? 400 : 1000;
  if (!env.config().cancel_en) {
    expect(env, false, "the test needs the canceller build");
    return;
  }
  Rng rng(args.seed * 7907 + 5);

  std::array<uint32_t, 64> tmpl{};
  for (unsigned j = 0; j < 64; j++)
    tmpl[j] = uint32_t(uint16_t(int16_t(std::lround(32767 * bgsynth::envelope(4.0 * j)))));
  const uint32_t gain = 788;

  Fleet f;
  f.adc_lat = 0;
  SlotCfg x, y;
  x.slot = 0;
  x.station = 1;
  x.pulses = 1;
  x.gri = 2000;
  x.bearing = std::atan2(300.0, 1000.0);
  x.code_a = 0;
  x.code_b = 0;
  x.xrate = 48u | (1u << 8) | (100u << 9) | (gain << 16);
  y = x;
  y.slot = 1;
  y.station = 2;
  y.xrate = 48u | (1u << 8) | (gain << 16);
  f.add(x, x0_loop / std::cos(x.bearing));
  f.add(y, y0_loop / std::cos(y.bearing));
  f.sigma = 0;
  const uint64_t base = fleet_prepare(env, args, f);
  for (unsigned s = 0; s < 2; s++) write_template(env, s, tmpl);
  env.write(kXrateCtrl, 1u << 16, 0);

  const double toa_y = double(base) + 2000 + 10 * rng.uniform();
  printf("Y %.0f LSB on loop 0 with its first tracking point at %.4f, X %.0f LSB %.3f samples earlier\n", y0_loop,
         toa_y, x0_loop, delay);
  bgsynth::Synth* syn = f.syn.get();
  f.source.assign(2, -1);
  for (unsigned s = 0; s < 2; s++) {
    bgsynth::Station st = station_for(f.slots[s], f.amplitude[s]);
    st.first_toa = toa_y - (s ? 0.0 : delay);
    f.source[s] = int(syn->add(st));
  }
  syn->set_noise(0, 0);
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn->sample(n, a, b); };
  fleet_watch(env, f);
  // One commit, with Y's start on its group 0 and X's on its group 1, so that Y has one record
  // before X's first window. A commit while a slot runs would keep the run off the model alone.
  for (unsigned s = 0; s < 2; s++) {
    const bgsynth::Station& st = syn->station(size_t(f.source[s]));
    const double t = st.toa(s ? 0 : 1);
    f.slots[s].start = uint64_t(std::floor(t));
    f.slots[s].start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
    write_slot(env, f.slots[s], true);
    env.sb().expect[s] = SlotExpect{1, 0, false};
  }
  commit(env, 3);
  fleet_run(env, 2, 1, 2000ull * 32 * 8, "one record of Y");
  expect(env, slot_records(env, 0) == 0, "Y's first record ahead of X's first");
  fleet_run(env, 1, groups, 2000ull * 32 * (groups + 6), "records of X");

  const uint64_t x0 = f.slots[0].start;
  unsigned checked[2] = {0, 0}, cancelled_x = 0, blanked_x = 0, remeasure = 0;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || r.slot() >= 2 || !f.rec_start.count(i)) continue;
    const uint64_t g = f.rec_start.at(i);
    double err = 0;
    const bool known = fleet_err(f, i, &err);
    const bool cancelled = (r.flags() & BgRecord::kCancelled) != 0;
    printf("slot %c start %llu sequence %u: blanked %u accumulated %u flags 0x%03x cycle %d carrier TOA error "
           "%s%.1f ns\n", r.slot() ? 'Y' : 'X', (unsigned long long)g, r.seq(), r.blanked(), r.accumulated(),
           r.flags(), r.cycle(), known ? "" : "(unknown) ", err);
    char m[200];
    if (r.slot() == 1) {
      checked[1]++;
      snprintf(m, sizeof m, "Y's group at %llu: blanked %u cancelled %d, expected neither (Y is the stronger station)",
               (unsigned long long)g, r.blanked(), cancelled);
      expect(env, r.blanked() == 0 && !cancelled, m);
      continue;
    }
    if (g < x0 + 1000) continue;
    checked[0]++;
    cancelled_x += cancelled && r.blanked() == 0;
    blanked_x += r.blanked() != 0;
    // X's groups 1 and 2 are the first of each parity after its first group
    const bool early = g < x0 + 5000, remeasure_group = (r.seq() & 15) < 2;
    remeasure += remeasure_group;
    const bool want_cancel = inside && (early || remeasure_group);
    snprintf(m, sizeof m, "X's group at %llu (sequence %u): blanked %u cancelled %d, expected %s", (unsigned long long)g,
             r.seq(), r.blanked(), cancelled,
             !inside ? "blanked (Y's beat clamped)"
                     : (early ? "cancelled (first cancel of its parity)"
                              : (remeasure_group ? "cancelled (re-measure group)" : "blanked (beyond the limit)")));
    expect(env, want_cancel ? r.blanked() == 0 && cancelled : r.blanked() == 1 && !cancelled, m);
  }
  printf("X after its first group: %u records, %u cancelled, %u blanked, %u re-measure groups\n", checked[0],
         cancelled_x, blanked_x, remeasure);
  expect(env, checked[0] + 1 >= groups, "records of slot X checked");
  expect(env, checked[1] >= groups, "records of slot Y checked");
  if (inside) expect(env, remeasure >= 2, "re-measure groups of X checked");
  if (env.rtl()) fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Data pulses at every nominal offset with noise: each pulse record against the model, and its
// best offset, carrier phase and time offset against the synthesizer's

static const double kPpmOffsets[8] = {0, 1, -1, 2, -2, 3, -3, 4.5};  // samples

BG_TEST(top_ppm_offsets, 200000000) {
  Fleet f;
  SlotCfg c;
  c.slot = 3;
  c.gri = 4240;
  c.data_mask = 0x88;  // pulses 3 and 7 carry data
  f.add(c, 6000);
  f.sigma = 160;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  for (unsigned i = 0; i < 8; i++)
    env.write(ppm_offset(i), uint32_t(uint16_t(int16_t(std::lround(kPpmOffsets[i] * 256)))), 0);
  env.write(kPpmCtrl, 1u | (7u << 1), 0);
  // sequence of sent offsets over the groups and the two data pulses
  auto sent = [](int64_t k, unsigned p) -> unsigned { return unsigned((2 * k + (p == 7 ? 1 : 0)) & 7); };
  fleet_enable(env, f);
  bgsynth::Station& st = f.syn->station(size_t(f.source[0]));
  st.pulse_offset = [sent](int64_t k, unsigned p) { return (p == 3 || p == 7) ? kPpmOffsets[sent(k, p)] : 0.0; };
  st.offset_limit = 4.5;
  // eight groups to settle, then four to send every offset, and two more
  unsigned groups = unsigned(args.opt("groups", 14));
  fleet_run(env, 1u << 3, groups, 4240ull * 32 * (groups + 4), "group records");
  unsigned pulses = 0, right = 0, settled = 0;
  std::set<unsigned> offsets_seen;
  unsigned group_records = 0;
  // a pulse record has no start index: its group is the group record of the same sequence
  std::map<uint16_t, uint64_t> group_start;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.slot() == 3 && r.type() == 1 && f.rec_start.count(i)) group_start[r.seq()] = f.rec_start.at(i);
  }
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.slot() != 3) continue;
    if (r.type() == 1) {
      group_records++;
      continue;
    }
    if (r.type() != 2) continue;
    pulses++;
    if (group_records < 8) continue;  // loops still pulling in
    settled++;
    if (!group_start.count(r.seq())) {
      expect(env, false, "pulse record of sequence " + std::to_string(r.seq()) + " has no group record");
      continue;
    }
    uint64_t g = group_start.at(r.seq());
    int64_t k = int64_t(std::llround((double(g) - st.first_toa) / st.gri));
    unsigned p = r.pulse_index();
    unsigned want = sent(k, p);
    unsigned b = unsigned(r.beat[0] >> 48) & 7;
    unsigned noff = unsigned(r.beat[0] >> 51) & 7;
    int16_t e = int16_t(uint16_t(r.beat[2]));
    int16_t dt = int16_t(uint16_t(r.beat[3] >> 48));
    offsets_seen.insert(want);
    double e_want = kPpmOffsets[want] / 10.0;  // turns behind the expected phase
    double e_err = std::remainder(e / 65536.0 - e_want, 1.0);
    bool ok = b == want && noff == 7 && std::fabs(e_err) < 0.05 && std::fabs(dt / 4096.0) < 0.5;
    right += ok;
    if (!ok)
      printf("ppm: group %lld pulse %u sent at offset %u (%.1f samples): best %u, noff %u, phase %.4f turns "
             "(%.4f expected), dt %.3f samples\n", (long long)k, p, want, kPpmOffsets[want], b, noff,
             e / 65536.0, e_want, dt / 4096.0);
  }
  printf("ppm_offsets: %u pulse records, %u after settling, %u with the sent offset and phase\n", pulses,
         settled, right);
  if (env.config().ppm_en) {
    expect(env, pulses >= 2 * (groups - 1), "a pulse record for every data pulse");
    expect(env, offsets_seen.size() == 8, "every nominal offset sent after settling");
    expect(env, right == settled && settled > 0, "best offset, phase and time offset of every settled pulse");
  } else {
    expect(env, pulses == 0, "no pulse record without the demodulator");
  }
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// Notch bank

static uint32_t notch_code(double hz) { return uint32_t(std::lround(hz / 1e6 * 65536.0)); }

static void notch_setup(Env& env, const std::vector<double>& hz, unsigned width, unsigned step) {
  for (unsigned l = 0; l < 2; l++)
    for (unsigned i = 0; i < 8; i++) {
      uint32_t w = 0;
      if (i < hz.size()) w = 1u | ((width & 7) << 4) | (255u << 8) | (notch_code(hz[i]) << 16);
      env.write(notch_cfg(l, i), w, 0);
    }
  env.write(kNotchCtrl, 1u | ((step & 15) << 4), 0);
}

static void notch_setup_loops(Env& env, const std::vector<double>& hz0, const std::vector<double>& hz1,
                              unsigned width, unsigned step) {
  for (unsigned l = 0; l < 2; l++) {
    const std::vector<double>& hz = l == 0 ? hz0 : hz1;
    for (unsigned i = 0; i < 8; i++) {
      uint32_t w = 0;
      if (i < hz.size()) w = 1u | ((width & 7) << 4) | (255u << 8) | (notch_code(hz[i]) << 16);
      env.write(notch_cfg(l, i), w, 0);
    }
  }
  env.write(kNotchCtrl, 1u | ((step & 15) << 4), 0);
}

// Largest distance in Hz from any tone to the nearest adapted notch of each loop
static double notch_miss(Env& env, const std::vector<double>& tones, bool show = false) {
  double worst = 0;
  for (unsigned l = 0; l < 2; l++) {
    std::vector<double> f;
    for (unsigned i = 0; i < 8; i++) f.push_back((env.read(notch_freq(l, i)) & 0xFFFF) * 1e6 / 65536.0);
    if (show) {
      printf("notch: loop %u at", l);
      for (double x : f) printf(" %.0f", x);
      printf(" Hz\n");
    }
    for (double t : tones) {
      double best = 1e9;
      for (double x : f) best = std::min(best, std::fabs(x - t));
      worst = std::max(worst, best);
    }
  }
  env.read(kNotchPhaseDly0);
  env.read(kNotchGroupDly0);
  env.read(kNotchPhaseDly1);
  env.read(kNotchGroupDly1);
  return worst;
}

// One slot tracks while a CW tone steps across four notches (84, 88, 112, 116 kHz, each started 300 Hz
// off): no slip, notches on the tone, and once they settle the carrier TOA within the bias target.
// Every group prints the notch frequencies and delays read back, and every record its error, for
// the floating-point check of the remaining bias (dv/top/notch_bias.py). The first `count` steps are
// run, and each gives one row: tone, first settled group, carrier TOA mean and RMS, records averaged
// and the distance of the nearest notch.
void notch_sweep_steps(Env& env, const Args& args, size_t count, std::vector<std::vector<double>>* rows) {
  Fleet f;
  SlotCfg c;
  c.gri = 4240;
  f.add(c, 6000);
  f.sigma = 30;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  const std::vector<double> steps = {84000, 88000, 112000, 116000};
  std::vector<double> init;
  // narrow notches started near their tone: a wide adapting notch with no interferer near it
  // is pulled onto the eLoran carrier itself
  for (double h : steps) init.push_back(h + 300);
  const unsigned width = 6, depth = 255, step = 9;
  notch_setup(env, init, width, step);
  printf("notch_sweep: config notches %zu width %u depth %u step %u bearing %.4f\n", init.size(), width, depth,
         step, c.bearing);
  unsigned per = unsigned(args.opt("per", 24));  // groups per tone frequency
  const unsigned clean = 8;
  const uint64_t group = 4240;
  double t0 = double(base) + clean * double(group);  // the tone comes after eight clean groups
  for (size_t i = 0; i < steps.size(); i++) {
    bgsynth::CwTone tone;
    tone.freq_hz = steps[i];
    tone.amplitude = 3000;
    tone.bearing = 0.3;
    tone.from = t0 + double(i * per * group);
    tone.to = t0 + double((i + 1) * per * group);
    f.syn->add(tone);
  }
  fleet_enable(env, f);
  fleet_run(env, 1, clean, group * 32 * 12, "clean records");

  // Without the block the notch readings are the model's newest. The section leaves a notch's
  // frequency open by one sample for 34 cycles after each acceptance, which at DIV 32 is always,
  // so the steps on the block check that choice. The counts stay zero.
  env.model_value_ok = [](uint16_t addr) {
    return addr == kLostCount || addr == kLateCount ||
           (addr >= notch_freq(0, 0) && addr <= notch_freq(1, 7)) ||
           (addr >= kNotchPhaseDly0 && addr <= kNotchGroupDly1);
  };

  // Group k's record is the k-th of the slot. The notches are read back at a fixed sample after its
  // last pulse, not when the record arrives, because a record reaches the scoreboard later on the
  // block than from the model alone.
  const uint64_t quiet = 3400;
  auto read_at = [&](uint64_t k) {
    uint64_t at = base + k * group + quiet;
    env.run_until([&]() { return env.strobes() >= at; }, (at + 10 - std::min(at, env.strobes())) * 32 + 1000,
                  "the notch read-back sample");
  };
  for (size_t i = 0; i < std::min(count, steps.size()); i++) {
    uint64_t first = clean + i * per;
    std::vector<std::vector<double>> freq;
    for (unsigned g = 0; g < per; g++) {
      read_at(first + g);
      std::vector<double> fr;
      for (unsigned l = 0; l < 2; l++)
        for (unsigned n = 0; n < init.size(); n++)
          fr.push_back((env.read(notch_freq(l, n)) & 0xFFFF) * 1e6 / 65536.0);
      int32_t p0 = int32_t(env.read(kNotchPhaseDly0)), p1 = int32_t(env.read(kNotchPhaseDly1));
      int32_t g0 = int32_t(env.read(kNotchGroupDly0)), g1 = int32_t(env.read(kNotchGroupDly1));
      printf("notch_sweep: tone %.0f group %u freq", steps[i], g);
      for (double x : fr) printf(" %.1f", x);
      printf(" phase_dly %d %d group_dly %d %d\n", p0, p1, g0, g1);
      freq.push_back(fr);
    }
    double miss = notch_miss(env, {steps[i]});
    char m[200];
    snprintf(m, sizeof m, "tone %.0f Hz: nearest notch %.0f Hz away", steps[i], miss);
    printf("notch_sweep: %s\n", m);

    // Settled: from the group after which a notch of each loop stays within 300 Hz of the tone, one
    // group later, because a group uses the delays reported at its first window. The notches
    // without a tone are left out, because at the band edges they move by several hundred hertz
    // from group to group.
    auto holds = [&](const std::vector<double>& fr) {
      bool all = true;
      for (size_t l = 0; l < 2; l++) {
        double best = 1e9;
        for (size_t n = 0; n < init.size(); n++)
          best = std::min(best, std::fabs(fr[l * init.size() + n] - steps[i]));
        all = all && best < 300;
      }
      return all;
    };
    unsigned still = per;
    while (still > 0 && holds(freq[still - 1])) still--;
    env.run_until([&]() { return slot_records(env, 0) >= first + per; }, group * 32 * 4, "records of the step");
    Stats err;
    size_t k = 0;
    for (size_t j = 0; j < env.sb().written.size(); j++) {
      const BgRecord& r = env.sb().written[j];
      if (r.type() != 1 || r.slot() != 0) continue;
      size_t g = k++;
      if (g < first || g >= first + per) continue;
      double e;
      bool known = fleet_err(f, j, &e);
      bool use = g >= first + still + 1 && known;
      printf("notch_sweep: tone %.0f record %zu sequence %u flags 0x%03x error %.2f ns%s\n", steps[i], j, r.seq(),
             r.flags(), known ? e : 0.0, use ? " settled" : "");
      if (use) err.add(e);
    }
    snprintf(m, sizeof m,
             "tone %.0f Hz: settled from group %u, carrier TOA mean %.2f ns RMS %.2f ns over %zu records",
             steps[i], still + 1, err.mean(), err.rms(), err.n());
    printf("notch_sweep: %s\n", m);
    rows->push_back({steps[i], double(still + 1), err.mean(), err.rms(), double(err.n()), miss});
  }
  expect(env, env.sb().slots().at(0).slips == 0, "no slip while the tone steps");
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

// Eight tones held by eight settled notches per loop while a station is tracked with cycle
// identification on: the chosen cycle stays right. Tones, width, step and order are those under
// which the notch section's adaptation holds every tone: width 7, step 14, each notch started on
// its tone and the strongest tone of the loop first.
BG_TEST(top_notch_eight, 600000000) {
  Fleet f;
  SlotCfg c;
  c.gri = 4240;
  f.add(c, 6000);
  f.sigma = 150;
  uint64_t base = fleet_prepare(env, args, f);
  f.slots[0].start = base;
  const std::vector<double> tones = {84000, 86000, 88000, 90000, 110000, 112000, 114000, 116000};
  std::vector<double> bearing;
  for (size_t i = 0; i < tones.size(); i++) bearing.push_back(0.35 + 0.12 * double(i));

  // strongest first: loop 0 sees cos(bearing), loop 1 sin(bearing)
  std::vector<double> order[2];
  for (unsigned l = 0; l < 2; l++) {
    std::vector<size_t> idx;
    for (size_t i = 0; i < tones.size(); i++) idx.push_back(i);
    std::stable_sort(idx.begin(), idx.end(), [&](size_t a, size_t b) {
      double ga = l == 0 ? std::cos(bearing[a]) : std::sin(bearing[a]);
      double gb = l == 0 ? std::cos(bearing[b]) : std::sin(bearing[b]);
      return ga > gb;
    });
    for (size_t i : idx) order[l].push_back(tones[i]);
  }
  notch_setup_loops(env, order[0], order[1], 7, 14);
  for (size_t i = 0; i < tones.size(); i++) {
    bgsynth::CwTone tone;
    tone.freq_hz = tones[i];
    tone.amplitude = 1200;
    tone.bearing = bearing[i];
    tone.phase = 0.7 * double(i);
    f.syn->add(tone);
  }
  fleet_enable(env, f);

  // held over the second half, read every four groups
  unsigned groups = unsigned(args.opt("groups", 32));
  unsigned half = groups / 2;
  fleet_run(env, 1, half, 4240ull * 32 * (half + 4), "records");
  double miss = 0;
  for (unsigned g = half; g < groups; g += 4) {
    unsigned more = std::min(4u, groups - g);
    fleet_run(env, 1, more, 4240ull * 32 * (more + 4), "records");
    double m = notch_miss(env, tones, true);
    printf("notch_eight: group %u worst tone to notch distance %.0f Hz\n", g + more, m);
    miss = std::max(miss, m);
  }
  printf("notch_eight: worst tone to notch distance %.0f Hz over the second half\n", miss);
  expect(env, miss < 300, "every tone held by a notch of each loop");
  const SlotTrack& t = env.sb().slots().at(0);
  expect(env, t.slips == 0, "no slip");
  expect(env, t.cycle == 0, "on the right cycle");
  const BgRecord& last = env.sb().written.back();
  double e;
  if (ctoa_error(env, f.syn->station(0), last, &e)) {
    printf("notch_eight: last carrier TOA error %.1f ns, cycle %d\n", e, t.cycle);
    expect(env, std::fabs(e) < 100, "carrier TOA of the last record on the truth");
  } else {
    expect(env, false, "no truth for the last record");
  }
  fleet_finish(env, f);
}

// ---------------------------------------------------------------------------------------------
// One reset for every unit: reset in mid-traffic with 32 slots tracking, data pulses measured, the
// notch bank adapting, windows cancelled and an acquisition folding; accesses to each unit's
// registers in the first cycle after it, then everything again

BG_TEST(top_reset_all_busy, 600000000) {
  Fleet f;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = s + 1;
    c.gri = 1400 * 32;
    c.pulses = 4;
    c.data_mask = (s % 4 == 1) ? 0x4 : 0;
    c.xrate = 0x20 | (1u << 8) | (1024u << 16);
    f.add(c, 3000);
  }
  auto busy_up = [&](uint64_t base) {
    for (auto& c : f.slots) {
      c.start = base + 1400 * c.slot;
      c.start_frac = 0x1000000u * c.slot;
    }
    env.write(kXrateCtrl, 1u << 16, 0);
    env.write(kPpmCtrl, 1u | (1u << 1), 0);
    env.write(ppm_offset(1), 256, 0);
    for (unsigned l = 0; l < 2; l++)
      env.write(notch_cfg(l, 0), 1u | (4u << 4) | (255u << 8) | (uint32_t(std::lround(86500 / 1e6 * 65536)) << 16), 0);
    env.write(kNotchCtrl, 1u | (6u << 4), 0);
    // a short acquisition GRI: 16 folds of it span one group of the slots
    env.write(kAcqGri, 1400, 0);
    env.write(kAcqFolds, 16, 0);
    env.write(kAcqPulses, 4u | (320u << 16), 0);
    env.write(kAcqCodeM, bgsynth::kCodeMasterA | (uint32_t(bgsynth::kCodeMasterB) << 16), 0);
    env.write(kAcqCodeS, bgsynth::kCodeSecondaryA | (uint32_t(bgsynth::kCodeSecondaryB) << 16), 0);
    for (unsigned k = 0; k < 16; k++) env.write(acq_tap(k), 20000, 0);
    env.write(kAcqCtrl, 1, 0);
  };
  uint64_t base = fleet_prepare(env, args, f, 4000);
  busy_up(base);
  bgsynth::CwTone tone;
  tone.freq_hz = 86000;
  tone.amplitude = 1500;
  tone.bearing = 0.4;
  f.syn->add(tone);
  fleet_enable(env, f);
  const uint64_t group = 44800ull * 32;
  fleet_run(env, f.mask(), 1, group * 4, "records of every slot");
  for (int round = 0; round < 2; round++) {
    // A ring burst in flight when the reset comes: its B is held 400 cycles after the last beat,
    // and in the first round its beats are stalled too, so the reset falls between them
    AxiMemConfig& mem = env.mem().config();
    env.run_until([&]() { return env.mem().outstanding() == 0; }, group, "no ring burst in flight");
    mem.b_min_delay = mem.b_max_delay = 400;
    env.run_until([&]() { return env.mem().outstanding() > 0; }, group, "a ring burst starting");
    if (round == 0) mem.w_windows.push_back({env.cycle(), env.cycle() + 200});
    env.run(5 + 7 * round);
    AxilTxn w;
    w.write = true;
    w.addr = round ? kHandoffLead : kNotchCtrl;
    w.data = 0x31;
    w.order = WriteOrder::kWFirst;
    w.gap = 10;
    env.post(w);
    env.run(3);
    expect(env, env.mem().outstanding() > 0, "a ring burst in flight at the reset");
    printf("reset %d: %u ring bursts outstanding at cycle %llu\n", round, env.mem().outstanding(),
           (unsigned long long)env.cycle());
    size_t answered = env.mem().answered().size();
    env.assert_reset();
    env.run(3);
    env.release_reset();
    // one access per unit's block in the first cycles after the release; the read first
    const uint16_t first_reads[] = {kAcqStatus, kNotchCtrl, kPpmCtrl, kXrateCtrl, kHandoffStatus, kSlotEnabled};
    std::vector<unsigned> ids;
    for (uint16_t a : first_reads) {
      AxilTxn r;
      r.addr = a;
      ids.push_back(env.post(r));
    }
    AxilTxn wfirst;
    wfirst.write = true;
    wfirst.addr = kAcqGri;
    wfirst.data = 4240;
    wfirst.expect_resp = 0;
    unsigned wid = env.post(wfirst);
    while (env.port_reset()) env.step();
    uint64_t first_cycle = env.cycle();
    env.wait_idle();
    for (auto& t : env.axil().finished()) {
      if (t.id == ids[0]) {
        expect(env, t.ar_cycle == first_cycle, "read accepted in the first cycle after reset");
        expect(env, t.rdata == 0, "acquisition idle after reset");
      }
      for (size_t i = 1; i < ids.size(); i++)
        if (t.id == ids[i]) expect(env, t.rdata == 0, "register back at its reset value");
      if (t.id == wid) expect(env, t.aw_cycle == first_cycle && t.w_cycle == first_cycle, "write accepted in the first cycle");
    }
    mem.w_windows.clear();
    mem.b_min_delay = mem.b_max_delay = 0;
    expect(env, env.read(kAcqGri) == 4240, "first-cycle write took effect");
    for (uint16_t a : {kPeakPass, kNotchPhaseDly0, kNotchGroupDly1, notch_freq(0, 0), kLostCount, kRingCtrl})
      env.read(a);
    // the abandoned burst stays abandoned, and the ring starts again at its base
    expect(env, env.read(kRingWr) == 0, "RING_WR 0 after reset");
    expect(env, env.read(kRingStatus) == 0, "RING_STATUS 0 after reset");
    expect(env, env.mem().bursts() == 0 && env.mem().outstanding() == 0, "no ring beat after the release");
    uint64_t released = env.cycle();
    size_t written = env.sb().written.size();
    // everything again
    bring_up(env, f.div, f.adc_lat, 0x10000000, 16);  // a ring of 65,536 records, never full here
    env.sb().single_slot = false;
    env.adc().source = nullptr;  // the converter must not draw from the synthesizer being replaced
    f.syn.reset(new bgsynth::Synth(args.seed + 1 + round));
    f.syn->add(tone);
    busy_up(start_ahead(env, 4000));
    fleet_enable(env, f);
    fleet_run(env, f.mask(), 1, group * 4, "records of every slot after reset");
    auto& list = env.mem().answered();
    expect(env, list.size() > answered, "bursts answered after the reset");
    if (list.size() > answered) {
      const AxiBurst& b = list[answered];
      expect(env, b.index == 0 && b.addr == 0x10000000 && b.aw_cycle > released,
             "first burst after the reset is burst 0 at RING_BASE");
    }
    for (size_t i = written; i < env.sb().written.size(); i++)
      expect(env, !(env.sb().written[i].flags() & BgRecord::kDroppedBefore), "no dropped-before flag after the reset");
  }
  // the acquisition started after the last reset completes its pass
  uint64_t end = env.cycle() + 4240ull * 32 * 40;
  bool done = false;
  while (!done && env.cycle() < end) {
    env.run(50000);
    done = (env.read(kAcqStatus) & 2) != 0;
  }
  expect(env, done, "acquisition pass done after the reset");
  fleet_finish(env, f);
}

}  // namespace bgtest
