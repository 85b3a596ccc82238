// Top-level tests with all 32 slots: mixed stations, the worst window burst, commits, resets and
// steps under full load
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

uint64_t fleet_prepare(Env& env, const Args& args, Fleet& f, uint64_t lead) {
  env.adc().source = nullptr;
  env.reset();
  bring_up(env, f.div, f.adc_lat, 0x10000000, 16);  // a ring of 65,536 records, never full here
  env.sb().single_slot = false;
  f.syn.reset(new bgsynth::Synth(args.seed));
  for (auto& c : f.slots) write_template(env, c.slot, slot_template(c.track_pt));
  return start_ahead(env, lead);
}

void fleet_enable(Env& env, Fleet& f) {
  bgsynth::Synth* syn = f.syn.get();
  env.adc().source = [syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn->sample(n, a, b); };
  f.source.assign(f.slots.size(), -1);
  for (size_t i = 0; i < f.slots.size(); i++) {
    const SlotCfg& c = f.slots[i];
    if (f.amplitude[i] > 0) f.source[i] = int(f.syn->add(station_for(c, f.amplitude[i])));
    write_slot(env, c, true);
    env.sb().expect[c.slot] = SlotExpect{c.pulses, c.data_mask, c.data_accum};
  }
  f.syn->set_noise(f.sigma, f.sigma);
  fleet_watch(env, f);
  commit(env, f.mask());
}

void fleet_watch(Env& env, Fleet& f) {
  // the start index and the truth are only known near the time the record arrives
  Fleet* fp = &f;
  Env* ep = &env;
  env.sb().on_record = [fp, ep](const BgRecord& r, uint64_t) {
    size_t i = ep->sb().written.size() - 1;
    fp->rec_start[i] = record_start(r, ep->strobes());
    if (r.type() != 1) return;
    for (size_t k = 0; k < fp->slots.size(); k++)
      if (fp->slots[k].slot == r.slot() && fp->source[k] >= 0) {
        double e;
        if (ctoa_error(*ep, fp->syn->station(size_t(fp->source[k])), r, &e)) fp->rec_err[i] = e;
      }
  };
}

bool fleet_err(const Fleet& f, size_t i, double* err) {
  auto it = f.rec_err.find(i);
  if (it == f.rec_err.end()) return false;
  *err = it->second;
  return true;
}

void fleet_run(Env& env, uint32_t mask, unsigned records, uint64_t max_cycles, const char* what) {
  std::map<unsigned, uint64_t> have;
  for (unsigned s = 0; s < 32; s++)
    if (mask >> s & 1) {
      auto it = env.sb().slots().find(s);
      have[s] = it == env.sb().slots().end() ? 0 : it->second.records;
    }
  bool ok = env.run_until(
      [&]() {
        for (auto& h : have) {
          auto it = env.sb().slots().find(h.first);
          if (it == env.sb().slots().end() || it->second.records < h.second + records) return false;
        }
        return true;
      },
      max_cycles, what);
  if (ok) return;
  printf("records per slot:");
  for (auto& h : have) {
    auto it = env.sb().slots().find(h.first);
    printf(" %u:%llu", h.first, (unsigned long long)(it == env.sb().slots().end() ? 0 : it->second.records - h.second));
  }
  printf("\nCOMMIT_ERR 0x%08x SLOT_ENABLED 0x%08x\n", env.read(kCommitErr), env.read(kSlotEnabled));
  throw std::runtime_error(std::string("no progress: ") + what);
}

void fleet_finish(Env& env, Fleet& f) {
  // stop the converter and let the chain drain: every record the model made must be in the ring
  env.write(kCtrl, 2, 0);
  env.run(60000);
  expect(env, env.read(kLostCount) == 0, "no lost window");
  expect(env, env.read(kLateCount) == 0, "no late group update");
  expect(env, env.read(kRingFullDrop) == 0 && env.read(kRingOvfDrop) == 0, "no record dropped");
  env.read(kSlotEnabled);
  env.read(kRingWr);
  env.read(kIrqStatus);
  if (env.model()) {
    // an excused slot's last records may fall either side of the end of the run
    size_t left = 0;
    for (const BgRecord& r : env.model()->records()) left += !env.sb().excused_slots().count(r.slot());
    expect(env, left == 0, std::to_string(left) + " records the model made were not written");
  }
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
  (void)f;
}

bool ctoa_error(Env& env, const bgsynth::Station& st, const BgRecord& r, double* err) {
  uint64_t g = record_start(r, env.strobes());
  int64_t k = int64_t(std::llround((double(g) - st.first_toa) / st.gri));
  double truth;
  if (!sample_time_ns(env, st.toa(k), &truth)) return false;
  *err = record_ctoa_ns(r) - truth;
  return true;
}

// Station settings of two chains at their real GRIs (99,600 and 67,310 samples, spacing 1,000, the
// ninth master pulse as a one-pulse slot of the same station), beside short GRIs at the minimum
// legal spacing of 320, some with a GRI fraction; all 32 slots enabled by one commit at DIV 32
static void mixed_fleet(Fleet& f, uint64_t base) {
  unsigned slot = 0;
  auto chain = [&](uint32_t gri, unsigned station, double at, const std::vector<double>& delays) {
    SlotCfg m;
    m.slot = slot++;
    m.station = station;
    m.gri = gri;
    m.spacing = 1000;
    m.pulses = 8;
    m.start = base + uint64_t(at);
    f.add(m, 1500);
    SlotCfg ninth = m;
    ninth.slot = slot++;
    ninth.pulses = 1;
    ninth.start = m.start + 9000;
    ninth.code_a = 0x0;  // ninth master pulse: + in A groups, - in B groups
    ninth.code_b = 0x1;
    f.add(ninth, 1500);
    for (size_t i = 0; i < delays.size(); i++) {
      SlotCfg s = m;
      s.slot = slot++;
      s.station = station + 1 + unsigned(i);
      s.start = m.start + uint64_t(delays[i]);
      s.code_a = bgsynth::kCodeSecondaryA;
      s.code_b = bgsynth::kCodeSecondaryB;
      f.add(s, 900 + 300 * double(i));
    }
  };
  chain(99600, 10, 0, {13000, 28500, 47250});     // slots 0 to 4
  chain(67310, 20, 3700, {11900, 26400, 41800});  // slots 5 to 9
  // 22 short-GRI slots: minimum GRI 4,240 at spacing 320 and nearby values, some fractional
  for (unsigned i = 0; slot < 32; i++) {
    SlotCfg s;
    s.slot = slot++;
    s.station = 40 + i;
    s.pulses = 8;
    s.spacing = 320;
    s.gri = 4240 + 4 * (i % 6) + 100 * (i / 6);
    s.gri_frac = (i % 3 == 1) ? 0x40000000u * (i % 4) + 0x1234 : 0;
    s.start = base + 211 * i + 17;
    s.start_frac = (i * 0x2F1A0000u);
    s.track_pt = 20 + 3 * (i % 5);
    s.ntaps = (i % 4 == 3) ? 48 : 64;
    s.code_a = (i & 1) ? bgsynth::kCodeSecondaryA : bgsynth::kCodeMasterA;
    s.code_b = (i & 1) ? bgsynth::kCodeSecondaryB : bgsynth::kCodeMasterB;
    f.add(s, 1200);
  }
}

BG_TEST(top_slots32_mixed, 400000000) {
  Fleet f;
  // near-equal interferers held in each other's windows make open cross-rate decisions; on this
  // seed one of them differs on the block (slot 25's first window of sequence 52, which slot 3's
  // amplitude orders in the model and reaches the block 141 cycles after the window), so one slot
  // may be excused
  env.sb().max_excused_slots = unsigned(args.opt("excused", 1));
  mixed_fleet(f, 0);
  uint64_t base = fleet_prepare(env, args, f);
  for (auto& c : f.slots) c.start += base;
  fleet_enable(env, f);
  // an A and a B group of every slot of both chains
  unsigned groups = unsigned(args.opt("groups", 2));
  fleet_run(env, 0x3FF, groups, 99600ull * 32 * (groups + 2), "records of both chains");
  fleet_run(env, f.mask(), 1, 99600ull * 32 * 2, "a record of every slot");
  printf("mixed: records per slot");
  for (auto& t : env.sb().slots()) printf(" %u:%llu", t.first, (unsigned long long)t.second.records);
  printf("\n");
  expect(env, env.read(kSlotEnabled) == 0xFFFFFFFFu, "all 32 slots enabled");
  fleet_finish(env, f);
}

// 32 slots on one station, one start, one template: every token, window and interval of all 32
// slots falls due on the same sample, at the minimum GRI and spacing at DIV 32
BG_TEST(top_slots32_burst, 200000000) {
  Fleet f;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = 7;  // one station id, so the slots are never each other's interferers
    c.gri = 4240;
    c.spacing = 320;
    c.pulses = 8;
    c.track_pt = 30;
    f.add(c, s == 0 ? 6000 : 0);
  }
  uint64_t base = fleet_prepare(env, args, f);
  for (auto& c : f.slots) c.start = base;
  f.sigma = 400;
  fleet_enable(env, f);
  unsigned groups = unsigned(args.opt("groups", 12));
  fleet_run(env, f.mask(), groups, 4240ull * 32 * (groups + 4), "records of every slot");
  // identical inputs and settings: every slot reports the same measurement
  std::map<uint16_t, BgRecord> first;
  for (auto& r : env.sb().written) {
    if (r.type() != 1) continue;
    auto it = first.find(r.seq());
    if (it == first.end()) {
      first[r.seq()] = r;
      continue;
    }
    if (r.ctoa() != it->second.ctoa() || r.cycle() != it->second.cycle() || r.time_ns() != it->second.time_ns()) {
      expect(env, false, "slot " + std::to_string(r.slot()) + " differs from slot " +
                             std::to_string(it->second.slot()) + " in group " + std::to_string(r.seq()));
      break;
    }
  }
  fleet_finish(env, f);
}

// Short GRIs that never collide: each slot has its own place in the group, its pulses plus 440
// samples for the last pulse's tail (760 samples for two pulses, a group of 24,320)
static unsigned place_width(unsigned pulses) { return (pulses - 1) * 320 + 440; }

static void placed_fleet(Fleet& f, unsigned pulses, double amp) {
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = s + 1;
    c.gri = place_width(pulses) * 32;
    c.spacing = 320;
    c.pulses = pulses;
    c.code_a = (s & 1) ? bgsynth::kCodeSecondaryA : bgsynth::kCodeMasterA;
    c.code_b = (s & 1) ? bgsynth::kCodeSecondaryB : bgsynth::kCodeMasterB;
    f.add(c, amp);
  }
}

static void place(Fleet& f, uint64_t base) {
  for (auto& c : f.slots) {
    double t = double(base) + double(place_width(c.pulses)) * c.slot + 0.37 * c.slot;
    c.start = uint64_t(std::floor(t));
    c.start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
  }
}

// Waits for the middle of a group of slot `s`, halfway between its first and last window, each due
// about 250 samples after its pulse's tracking point; returns the group's first tracking point
static double to_mid_group(Env& env, const Fleet& f, unsigned s) {
  const bgsynth::Station& st = f.syn->station(size_t(f.source[s]));
  double now = double(env.strobes());
  int64_t k = int64_t(std::floor((now - st.first_toa) / st.gri)) + 1;
  uint64_t target = uint64_t(st.toa(k) + 250 + 0.5 * (st.pulses - 1) * st.spacing);
  env.run_until([&]() { return env.strobes() >= target; }, uint64_t(st.gri) * 64, "mid-group");
  return st.toa(k);
}

static void show_commit(Env& env, const char* what, unsigned s, double group_at) {
  printf("commit: slot %u %s %.0f samples after its group's first tracking point\n", s, what,
         double(env.strobes()) - group_at);
}

// Commits under full load: one slot reprogrammed mid-group among 31 busy slots, one disabled and
// restarted, and a commit of eight slots at once with their settings unchanged
BG_TEST(top_slots32_commit, 200000000) {
  Fleet f;
  placed_fleet(f, 2, 3000);
  uint64_t base = fleet_prepare(env, args, f);
  place(f, base);
  fleet_enable(env, f);
  const uint64_t group = uint64_t(f.slots[0].gri) * 32;
  fleet_run(env, f.mask(), 2, group * 5, "records of every slot");

  // slot 9 gets new weights, gains, thresholds and codes in the middle of its group
  double at = to_mid_group(env, f, 9);
  avoid_open_commit(env, 9);
  SlotCfg c = f.slots[9];
  c.bearing = 0.6;
  c.loop = 0x7C9E0120;
  c.lock = 0x0044080A;
  write_slot(env, c, true);
  commit(env, 1u << 9);
  show_commit(env, "reprogrammed", 9, at);
  fleet_run(env, 1u << 9, 2, group * 4, "records after the reprogramming commit");

  // slot 20 disabled mid-group, then restarted on a new start
  at = to_mid_group(env, f, 20);
  avoid_open_commit(env, 20);
  write_slot(env, f.slots[20], false);
  commit(env, 1u << 20);
  show_commit(env, "disabled", 20, at);
  // the group under way still ends in a record, and a live slot would add one in every group after
  env.run(group * 2);
  uint64_t seen = env.sb().slots().at(20).records;
  env.run(group * 3 / 2);
  expect(env, env.sb().slots().at(20).records == seen, "no record of a disabled slot");
  SlotCfg r = f.slots[20];
  const bgsynth::Station& st = f.syn->station(size_t(f.source[20]));
  int64_t k = int64_t(std::ceil((double(env.strobes()) + 4000 - st.first_toa) / st.gri));
  // The slot restarts on its A code, so it must start on one of the station's A groups. On a B
  // group the two codes cancel and the slot coasts without signal.
  k += k & 1;
  double t = st.toa(k);
  r.start = uint64_t(std::floor(t));
  r.start_frac = uint32_t(std::llround((t - std::floor(t)) * 4294967296.0) & 0xFFFFFFFFu);
  r.restart = true;
  write_slot(env, r, true);
  commit(env, 1u << 20);

  // eight slots committed at once with unchanged settings
  for (unsigned s = 24; s < 32; s++) write_slot(env, f.slots[s], true);
  commit(env, 0xFF000000u);
  fleet_run(env, f.mask(), 3, group * 7, "records of every slot after the commits");
  expect(env, env.read(kCommitErr) == 0, "no commit refused");
  for (size_t i = env.sb().written.size(); i-- > 0;) {
    const BgRecord& last = env.sb().written[i];
    if (last.type() != 1 || last.slot() != 20) continue;
    expect(env, !(last.flags() & BgRecord::kCoast), "the restarted slot tracks its station");
    break;
  }
  fleet_finish(env, f);
}

// Reset in the middle of 32-slot traffic, with a register write split across it and ring bursts
// outstanding; an access in the first cycle after the release, then all 32 slots again
BG_TEST(top_slots32_reset, 200000000) {
  Fleet f;
  placed_fleet(f, 2, 3000);
  uint64_t base = fleet_prepare(env, args, f);
  place(f, base);
  fleet_enable(env, f);
  const uint64_t group = uint64_t(f.slots[0].gri) * 32;
  fleet_run(env, f.mask(), 2, group * 5, "records of every slot");
  for (int round = 0; round < 2; round++) {
    // a ring burst in flight and a write whose W is still to come
    env.mem().config().b_max_delay = 30;
    env.run_until([&]() { return env.mem().outstanding() > 0; }, group, "a ring burst in flight");
    env.run(3 + round);
    AxilTxn w;
    w.write = true;
    w.addr = kStartLead;
    w.data = 3000;
    w.order = WriteOrder::kAwFirst;
    w.gap = 8;
    env.post(w);
    env.run(2);
    env.assert_reset();
    env.run(2 + round);
    env.release_reset();
    AxilTxn first;
    first.addr = kSlotEnabled;
    AxilTxn wfirst;
    wfirst.write = true;
    wfirst.addr = kStartLead;
    wfirst.data = 2500;
    wfirst.expect_resp = 0;
    unsigned rid = env.post(first);
    unsigned wid = env.post(wfirst);
    while (env.port_reset()) env.step();
    uint64_t first_cycle = env.cycle();
    env.wait_idle();
    for (auto& t : env.axil().finished()) {
      if (t.id == rid) {
        expect(env, t.ar_cycle == first_cycle, "read accepted in the first cycle after reset");
        expect(env, t.rdata == 0, "no slot enabled after reset");
      }
      if (t.id == wid) expect(env, t.aw_cycle == first_cycle && t.w_cycle == first_cycle, "write accepted in the first cycle");
    }
    env.mem().config().b_max_delay = 0;
    expect(env, env.read(kStartLead) == 2500, "first-cycle write took effect");
    env.read(kCtrl);
    env.read(kRingCtrl);
    env.read(kLostCount);
    // everything again: memories kept their contents, the shadows are rewritten
    bring_up(env, f.div, f.adc_lat, 0x10000000, 16);  // a ring of 65,536 records, never full here
    env.sb().single_slot = false;
    env.adc().source = nullptr;  // the converter must not draw from the synthesizer being replaced
    f.syn.reset(new bgsynth::Synth(args.seed + 1 + round));
    place(f, start_ahead(env, 8000));
    fleet_enable(env, f);
    fleet_run(env, f.mask(), 2, group * 5, "records of every slot after reset");
  }
  fleet_finish(env, f);
}

// A one-cycle TOA step on one station and a time-base step while all 32 slots track: exactly one
// slip, on that slot only, the time-step flag on every slot, and carrier TOA on the truth
BG_TEST(top_slots32_steps, 150000000) {
  Fleet f;
  placed_fleet(f, 2, 7000);
  f.sigma = 250;
  // A four-group ECD filter (K 2) settles and takes the slip within a few groups of the step. Its
  // hysteresis goes up to 3.5 us, to stay well above the 2.5 us that one late group would add.
  for (auto& c : f.slots) c.ecd = 0x36B00112;
  uint64_t base = fleet_prepare(env, args, f);
  place(f, base);
  fleet_enable(env, f);
  const uint64_t group = uint64_t(f.slots[0].gri) * 32;
  const unsigned stepped = 13;
  unsigned settle = unsigned(args.opt("settle", 8));
  fleet_run(env, f.mask(), settle, group * (settle + 4), "records of every slot before the steps");

  // the TOA step applies from the group after next
  bgsynth::Station& st = f.syn->station(size_t(f.source[stepped]));
  int64_t k = int64_t(std::ceil((double(env.strobes()) - st.first_toa) / st.gri)) + 1;
  st.steps.push_back({k, 10.0});
  fleet_run(env, f.mask(), 2, group * 4, "records after the TOA step");
  env.write(kTbStepNs, uint32_t(-98765), 0);
  env.write(kTbStepFrac, 0x8000, 0);
  env.write(kTbCmd, kTbStep, 0);
  size_t step_at = env.sb().written.size();
  unsigned after = unsigned(args.opt("after", 12));
  fleet_run(env, f.mask(), after, group * (after + 4), "records after both steps");

  // where the slip fell, in groups of the stepped station from its first stepped group
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || !(r.flags() & BgRecord::kSlip)) continue;
    auto at = f.rec_start.find(i);
    if (at == f.rec_start.end()) continue;
    int64_t g = int64_t(std::llround((double(at->second) - st.first_toa) / st.gri));
    printf("steps: slot %u slips in group %lld from the TOA step, record %zu of %zu\n", r.slot(),
           (long long)(g - k), i, env.sb().written.size());
    if (r.slot() == stepped) expect(env, g >= k, "the stepped slot slips only after its step");
  }
  std::vector<bool> flagged(32, false);
  for (size_t i = step_at; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() == 1 && (r.flags() & BgRecord::kTimeStep)) flagged[r.slot()] = true;
  }
  unsigned shown = 0;
  for (bool b : flagged) shown += b;
  printf("steps: %u of 32 slots show the time step\n", shown);
  for (unsigned s = 0; s < 32; s++) {
    const SlotTrack& t = env.sb().slots().at(s);
    char m[160];
    unsigned want = s == stepped ? 1 : 0;
    snprintf(m, sizeof m, "slot %u: %llu slips, expected %u", s, (unsigned long long)t.slips, want);
    expect(env, t.slips == want, m);
    expect(env, flagged[s], "slot " + std::to_string(s) + " shows the time step");
    expect(env, t.cycle == (s == stepped ? 1 : 0), "slot " + std::to_string(s) + " on its cycle");
  }
  // the last record of every slot against the synthesizer's truth on the stepped time base
  std::vector<bool> done(32, false);
  for (size_t i = env.sb().written.size(); i-- > 0;) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1 || done[r.slot()]) continue;
    done[r.slot()] = true;
    double err;
    if (!fleet_err(f, i, &err)) {
      expect(env, false, "no truth for slot " + std::to_string(r.slot()));
      continue;
    }
    char m[120];
    snprintf(m, sizeof m, "slot %u carrier TOA %.1f ns from the truth", r.slot(), err);
    expect(env, std::fabs(err) < 100, m);
  }
  fleet_finish(env, f);
}

// The ECD section's recommended settings (the slot defaults: K 4, HYST 0.75 us, the SNR gate)
// under a 32-slot load: two stations of four pulses on GRI 4,240, half a group apart, the even
// slots on one and the odd slots on the other, each set on one start, so that 16 windows, fits and
// filter updates fall due together. The odd slots' station steps by one carrier cycle after a few
// groups, so their filter crosses the threshold while it still fills, and the first decision the
// settle rule allows, in the 16th counted group, slips them by one cycle.
BG_TEST(top_slots32_ecd, 8000000) {
  Fleet f;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = 1 + (s & 1);
    c.gri = 4240;
    c.pulses = 4;
    c.code_a = (s & 1) ? bgsynth::kCodeSecondaryA : bgsynth::kCodeMasterA;
    c.code_b = (s & 1) ? bgsynth::kCodeSecondaryB : bgsynth::kCodeMasterB;
    f.add(c, (s < 2) ? 6000 : 0);  // one synthesized station per start
  }
  f.sigma = 300;
  uint64_t base = fleet_prepare(env, args, f);
  for (auto& c : f.slots) c.start = base + ((c.slot & 1) ? 2120 : 0);
  fleet_enable(env, f);
  const uint64_t group = 4240ull * 32;

  // the step applies from the fourth group of the odd station on
  bgsynth::Station& st = f.syn->station(size_t(f.source[1]));
  const int64_t step_group = 3;
  st.steps.push_back({step_group, 10.0});
  unsigned groups = unsigned(args.opt("groups", 20));
  fleet_run(env, f.mask(), groups, group * (groups + 4), "records of every slot");

  // per slot: the record (counted from the slot's first) that slipped, and its last record
  std::vector<int> slip_at(32, -1);
  std::vector<unsigned> count(32, 0);
  std::vector<size_t> last(32, 0);
  unsigned late = 0;
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() != 1) continue;
    unsigned s = r.slot();
    count[s]++;
    last[s] = i;
    if (r.flags() & BgRecord::kLateUpdate) late++;
    if ((r.flags() & BgRecord::kSlip) && slip_at[s] < 0) slip_at[s] = int(count[s]);
  }
  printf("ecd: slot 1 slips in its record %d, stepped from station group %lld; %u late updates\n",
         slip_at[1], (long long)step_group, late);
  for (unsigned s = 0; s < 32; s++) {
    const SlotTrack& t = env.sb().slots().at(s);
    bool stepped = s & 1;
    char m[160];
    snprintf(m, sizeof m, "slot %u: %llu slips, expected %u", s, (unsigned long long)t.slips, stepped ? 1u : 0u);
    expect(env, t.slips == (stepped ? 1u : 0u), m);
    expect(env, t.cycle == (stepped ? 1 : 0), "slot " + std::to_string(s) + " on its cycle");
    if (stepped) {
      // no decision before the filter holds 16 counted groups, and the first one it allows is taken
      snprintf(m, sizeof m, "slot %u slips in its record %d, expected the 16th to 18th", s, slip_at[s]);
      expect(env, slip_at[s] >= 16 && slip_at[s] <= 18, m);
      expect(env, slip_at[s] == slip_at[1], "slot " + std::to_string(s) + " slips with slot 1");
    }
    // without a sky wave the noise-free reading is 0.2 samples below 0 (ECD section)
    const int ecd = env.sb().written[last[s]].ecd();
    if (!stepped) {
      snprintf(m, sizeof m, "slot %u filtered ECD %.0f ns, expected within 1 us of 0", s, ecd / 4.0);
      expect(env, std::abs(ecd) < 4000, m);
    }
  }
  expect(env, late == 0, "no late group update at the recommended settings");
  // carrier TOA of the two measured slots against the truth
  for (unsigned s = 0; s < 2; s++) {
    double err = 0;
    bool known = fleet_err(f, last[s], &err);
    char m[120];
    snprintf(m, sizeof m, "slot %u carrier TOA %.1f ns from the truth", s, err);
    expect(env, known && std::fabs(err) < 100, m);
  }
  fleet_finish(env, f);
}

}  // namespace bgtest
