// Top-level tests of bg_top: one binary, the test named on the command line
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {
// ---------------------------------------------------------------------------------------------
// Register access

BG_TEST(reg_access, 200000) {
  (void)args;
  env.reset();
  expect(env, env.read(kId) == 0x42474C4E, "ID");
  expect(env, env.read(kVersion) == 0x00010001, "VERSION");
  uint32_t build = env.read(kBuild);
  unsigned fold_log2 = 0;
  while ((1u << fold_log2) < env.config().fold_depth) fold_log2++;
  uint32_t want = (env.config().notch_en ? BG_BUILD_NOTCH_EN : 0) | (env.config().cancel_en ? BG_BUILD_CANCEL_EN : 0) |
                  (env.config().ppm_en ? BG_BUILD_PPM_EN : 0) | (env.config().e_en ? BG_BUILD_E_EN : 0) |
                  ((env.config().num_slots << BG_BUILD_NUM_SLOTS_SHIFT) & BG_BUILD_NUM_SLOTS_MASK) |
                  ((fold_log2 << BG_BUILD_FOLD_LOG2_SHIFT) & BG_BUILD_FOLD_LOG2_MASK);
  expect(env, build == want, "BUILD");

  // nulling settings at reset, every one compared with the model; the gate is on (zero without the E
  // channel)
  for (uint16_t a : {kNullMode, kNullBlock, kNullLoad, kNullAvg, kNullMin}) env.read(a);
  expect(env, env.read(kNullGate) == (env.config().e_en ? 0x81900000u : 0u),
         "NULL_GATE at reset: GATE_EN 1, THRESH 0, TAIL 400");

  // round trips and the refusal rules
  env.write(kDiv, 100, 0);
  expect(env, env.read(kDiv) == 100, "DIV round trip");
  env.write(kDiv, 31, 2);
  env.write(kDiv, 1024, 2);
  expect(env, env.read(kDiv) == 100, "refused DIV write changed nothing");
  env.write(0x000C, 5, 2);  // reserved
  env.write(kStartLead, 0x123456, 0);
  uint8_t resp = 0;
  env.read(0x0036, &resp, 2);  // unaligned
  env.read(0x7FF0, &resp, 2);  // unmapped
  AxilTxn t;
  t.write = true;
  t.addr = kStartLead;
  t.data = 7;
  t.strb = 0x3;
  t.expect_resp = 2;
  env.post(t);
  env.wait_idle();
  expect(env, env.read(kStartLead) == 0x123456, "partial strobe write changed nothing");

  // AW and W in either order, with gaps, and slow response acceptance
  const WriteOrder orders[3] = {WriteOrder::kTogether, WriteOrder::kAwFirst, WriteOrder::kWFirst};
  for (int i = 0; i < 12; i++) {
    AxilTxn w;
    w.write = true;
    w.addr = kFeCtrl;
    w.data = i & 15;
    w.order = orders[i % 3];
    w.gap = i / 3;
    w.ready_delay = i % 4;
    w.expect_resp = 0;
    env.post(w);
    AxilTxn r;
    r.addr = kFeCtrl;
    r.ready_delay = (i * 3) % 5;
    env.post(r);
    env.wait_idle();
  }

  // read and write of one address in one cycle: the read returns the new value
  env.run(5);
  AxilTxn w2;
  w2.write = true;
  w2.addr = kStartLead;
  w2.data = 0x00ABCD;
  AxilTxn r2;
  r2.addr = kStartLead;
  unsigned wid = env.post(w2);
  unsigned rid = env.post(r2);
  env.wait_idle();
  const AxilTxn *wd = nullptr, *rd = nullptr;
  for (auto& f : env.axil().finished()) {
    if (f.id == wid) wd = &f;
    if (f.id == rid) rd = &f;
  }
  expect(env, wd && rd, "both accesses finished");
  if (wd && rd) {
    expect(env, wd->accept_cycle == rd->accept_cycle, "write and read accepted in one cycle");
    expect(env, rd->rdata == 0x00ABCD, "same-cycle read returns the written value");
  }

  // bits outside the fields read as zero (notch and data-pulse registers of the build)
  env.write(0x640, 0xFFFFFFFF, 0);
  env.read(0x640);
  env.write(0x700, 0xFFFFFFFF, 0);
  env.read(0x700);
  env.write(0x720, 0xFFFFFFFF, 0);
  env.read(0x720);
  env.write(0x600, 0xFFFFFFFE, 0);
  env.read(0x600);

  // W1C counter clear, RO ignore, SLVERR on ADC_LAT while ADC_EN
  env.write(kCtrl, 1, 0);
  env.write(kAdcLat, 3, 2);
  env.write(kCtrl, 0, 0);
  env.write(kAdcLat, 3, 0);
  env.write(kId, 0, 0);
  expect(env, env.read(kId) == 0x42474C4E, "ID ignores writes");
  env.write(kPpsWidth, 0, 2);
  env.write(kPpsOffsetNs, 1000000000u, 2);
  env.write(kRingSize, 21, 2);
  env.write(kRingSize, 0, 2);
  env.write(kTbCmd, 0, 2);
  env.write(kTbCmd, 3, 2);
  env.run(20);
  env.check_irq("end, no cause enabled");
  env.write(kIrqEnable, 0x7FF, 0);
  env.write(kCtrl, 1, 0);
  env.adc().drop_strobe(env.strobes() + 2);  // an ADC framing error raises the interrupt
  env.run(320 * 6);
  env.check_irq("after a framing error");
  env.write(kIrqStatus, 0x7FF, 0);
  env.run(4);
  env.check_irq("after clearing");
}

// Random register traffic, both halves of a write in random order, reads racing writes; every
// response and read value is checked by the model
BG_TEST(reg_random, 3000000) {
  env.reset();
  Rng rng(args.seed);
  std::vector<uint16_t> regs = {kId, kVersion, kBuild, kCtrl, kDiv, kAdcLat, kFeCtrl, kSampleLo,
                                kSampleHi, kLostCount, kAdcErrCount, kLateCount, kStartLead,
                                kTbIncFrac, kTbIncNs, kTbLoadSecLo, kTbLoadSecHi, kTbLoadNs,
                                kTbLoadFrac, kTbStepNs, kTbStepFrac, kTbSlewFrac, kTbSlewNs,
                                kTbSlewCycles, kTbStatus, kTbSnapSecLo, kTbSnapSecHi, kTbSnapNs,
                                kTbSnapFrac, kPpsCtrl, kPpsOffsetNs, kPpsOffsetFrac, kPpsWidth,
                                kIrqStatus, kIrqEnable, kLockEvent, kLockMask, kSlipEvent,
                                kSlipMask, kCommitErr, kLockState, kRingBaseLo, kRingBaseHi,
                                kRingSize, kRingCtrl, kRingWr, kRingRd, kRingThresh, kRingFullDrop,
                                kRingOvfDrop, kRingErrDrop, kRingStatus, kSlotEnabled, 0x600,
                                0x640, 0x644, 0x6F0, 0x700, 0x720, 0x800, 0x83C, 0x840, 0x400,
                                0x404, 0x40C, 0x410, 0x440, 0x500, 0x524, kTbCmd, kSlotCommit};
  unsigned n = unsigned(args.opt("count", 3000));
  // shadow words and templates are memories that reset leaves alone: give the slots used here
  // known contents first, so every read of them has one right answer
  const unsigned kSlotsUsed = 4;
  for (unsigned sl = 0; sl < kSlotsUsed; sl++) {
    for (unsigned w = 0; w < 16; w++) env.write(shadow(sl, w), uint32_t(rng.next()), 0);
    for (unsigned j = 0; j < 64; j++) env.write(tap(sl, j), uint32_t(rng.next()), 0);
  }
  const WriteOrder orders[3] = {WriteOrder::kTogether, WriteOrder::kAwFirst, WriteOrder::kWFirst};
  for (unsigned i = 0; i < n; i++) {
    uint16_t addr;
    unsigned pick = unsigned(rng.range(0, 99));
    if (pick < 70) addr = regs[rng.range(0, regs.size() - 1)];
    else if (pick < 80) addr = shadow(unsigned(rng.range(0, kSlotsUsed - 1)), unsigned(rng.range(0, 15)));
    else if (pick < 88) addr = tap(unsigned(rng.range(0, kSlotsUsed - 1)), unsigned(rng.range(0, 63)));
    else if (pick < 93) addr = status(unsigned(rng.range(0, 31)), unsigned(rng.range(0, 7)));
    else if (pick < 96) {
      // mostly unmapped; slot memories beyond the initialised slots are skipped
      addr = uint16_t(rng.range(0, 0xFFFF) & ~3u);
      if ((addr >= 0x1000 && addr < 0x1800) || addr >= 0x4000) addr = uint16_t(0x7000 | (addr & 0xFFC));
    }
    else addr = uint16_t(rng.range(0, 0xFFFF) | 1);                   // unaligned
    bool write = rng.chance(0.5);
    // keep the converter running slowly so the sample registers move
    if (i == 0) env.write(kCtrl, 1, 0);
    AxilTxn t;
    t.write = write;
    t.addr = addr;
    uint32_t data = uint32_t(rng.next());
    if (addr == kDiv && rng.chance(0.7)) data = uint32_t(rng.range(32, 1023));
    if (addr == kTbCmd || (addr == 0x100)) data = 1u << rng.range(0, 5);
    if (addr == kRingSize && rng.chance(0.7)) data = uint32_t(rng.range(1, 20));
    if (addr == kSlotCommit) data &= 0xF;
    if (addr == kCtrl) data &= 1;  // the scheduler stays off: random shadow words are not slots
    if (addr == 0x600) data &= ~1u;  // the notch bank stays off: the model has no notch bank
    t.data = data;
    t.strb = rng.chance(0.05) ? uint8_t(rng.range(0, 14)) : 0xF;
    t.order = orders[rng.range(0, 2)];
    t.gap = unsigned(rng.range(0, 3));
    t.ready_delay = unsigned(rng.range(0, 2));
    env.post(t);
    if (rng.chance(0.3)) {
      AxilTxn r;
      r.addr = rng.chance(0.5) ? addr : regs[rng.range(0, regs.size() - 1)];
      env.post(r);
    }
    if (rng.chance(0.2)) env.wait_idle();
    if (rng.chance(0.02)) env.run(rng.range(1, 400));
  }
  env.wait_idle();
  env.run(50);
}

// ---------------------------------------------------------------------------------------------
// Reset: alone, in mid-traffic, and an access in the first cycle after it

BG_TEST(reset_first_access, 400000) {
  (void)args;
  env.reset();
  // access presented in the first cycle after the internal release is accepted at once
  for (int round = 0; round < 3; round++) {
    env.assert_reset();
    env.run(3 + round);
    env.release_reset();
    AxilTxn w;
    w.write = true;
    w.addr = kStartLead;
    w.data = 1000 + round;
    w.expect_resp = 0;
    AxilTxn r;
    r.addr = kId;
    unsigned wid = env.post(w);
    unsigned rid = env.post(r);
    uint64_t rise = env.cycle();
    while (env.port_reset()) env.step();
    uint64_t first = env.cycle();
    expect(env, first - rise == 2, "internal reset released on the second edge after rst_n rose");
    env.wait_idle();
    for (auto& f : env.axil().finished()) {
      if (f.id == wid) expect(env, f.aw_cycle == first && f.w_cycle == first, "write accepted in the first cycle");
      if (f.id == rid) expect(env, f.ar_cycle == first && f.rdata == 0x42474C4E, "read accepted in the first cycle");
    }
    expect(env, env.read(kStartLead) == uint32_t(1000 + round), "first-cycle write took effect");
  }
}

BG_TEST(reset_mid_traffic, 3000000) {
  env.reset();
  bring_up(env, 32, 5);
  // some register traffic and a running strobe, then reset in the middle of a write
  for (int round = 0; round < 4; round++) {
    AxilTxn w;
    w.write = true;
    w.addr = kStartLead;
    w.data = 77;
    w.order = WriteOrder::kAwFirst;
    w.gap = 6;
    env.post(w);
    AxilTxn r;
    r.addr = kSampleLo;
    env.post(r);
    env.run(3 + round);
    env.assert_reset();
    env.run(2);
    env.release_reset();
    while (env.port_reset()) env.step();
    // everything back at reset values, per the model
    env.read(kCtrl);
    env.read(kDiv);
    env.read(kStartLead);
    env.read(kRingCtrl);
    env.read(kTbSnapSecLo);
    env.read(kTbSnapNs);
    bring_up(env, 32, 5 + round);
    env.run(3000 + args.seed % 100);
  }
}

// ---------------------------------------------------------------------------------------------
// Converter strobe, pairing and framing; timestamps of the strobe cycle

BG_TEST(adc_timing, 3000000) {
  env.reset();
  struct Case {
    unsigned div, lat;
  } cases[] = {{32, 0}, {32, 17}, {32, 100}, {320, 5}, {1023, 700}, {45, 4095}};
  for (auto& c : cases) {
    env.write(kCtrl, 0, 0);
    env.run(c.lat + 50);  // let pending strobes drain
    set_rate(env, c.div);
    env.write(kAdcLat, c.lat, 0);
    env.adc().set_latency(c.lat);
    env.write(kCtrl, 1, 0);
    env.run(uint64_t(c.div) * 40);
    env.read(kSampleLo);
    env.read(kSampleHi);
    env.read(kAdcErrCount);
  }
  // a missing answer and an extra valid: both are framing errors
  uint64_t n = env.strobes() + 3;
  env.adc().drop_strobe(n);
  env.run(45 * 6);
  env.adc().extra_valid(env.cycle() + 7);
  env.run(45 * 200);
  env.read(kAdcErrCount);
  env.read(kIrqStatus);
  env.write(kAdcErrCount, 0, 0);
  env.read(kAdcErrCount);
  env.write(kIrqEnable, kIrqAdcFrame, 0);
  env.run(4);
  env.check_irq("ADC_FRAME enabled");
  (void)args;
}

// ---------------------------------------------------------------------------------------------
// PPS edge cycle and fine code against the model's placement

BG_TEST(pps_placement, 12000000) {
  (void)args;
  env.reset();
  // an edge exactly on a cycle and one fraction LSB either side, then offsets across a cycle
  struct Case {
    uint32_t ns, frac;
  } cases[] = {{0, 0}, {0, 1}, {3, 0x2000}, {6, 0x3FFF}, {1, 0xFFFF}, {1234567, 0x8000}, {2, 0x1}};
  for (auto& c : cases) {
    env.write(kPpsCtrl, 0, 0);
    env.write(kPpsOffsetNs, c.ns, 0);
    env.write(kPpsOffsetFrac, c.frac, 0);
    env.write(kPpsWidth, 7, 0);
    // load the time 625 ns (200 cycles) before the edge
    bool wrap = c.ns < 625;
    env.write(kTbLoadSecLo, wrap ? 4 : 5, 0);
    env.write(kTbLoadNs, wrap ? 1000000000u - 625 + c.ns : c.ns - 625, 0);
    env.write(kTbLoadFrac, 0, 0);
    env.write(kPpsCtrl, 1, 0);
    env.write(kTbCmd, kTbLoad, 0);
    size_t before = env.pps().edges().size();
    env.run(400);
    expect(env, env.pps().edges().size() == before + 1, "one PPS edge per case");
    // independent placement from the model's time of day at the edge cycle
  }
  // a fine increment: every code from 0 to 31 over many seconds
  env.write(kTbIncNs, 3, 0);
  env.write(kTbIncFrac, 0x20000123, 0);
  env.write(kTbCmd, kTbIncSet, 0);
  env.write(kPpsOffsetNs, 100, 0);
  for (int s = 0; s < 40; s++) {
    env.write(kTbLoadSecLo, 100 + s, 0);
    env.write(kTbLoadNs, 1000000000u - 700 + (s % 4), 0);
    env.write(kTbLoadFrac, uint32_t(s * 40503) & 0xFFFF, 0);
    env.write(kTbCmd, kTbLoad, 0);
    env.run(600);
  }
  std::set<int> codes;
  for (auto& e : env.pps().edges()) codes.insert(e.fine);
  printf("pps: %zu edges, %zu distinct fine codes\n", env.pps().edges().size(), codes.size());
  expect(env, codes.size() >= 16, "fine codes spread over the range");
}

// ---------------------------------------------------------------------------------------------
// End to end: one slot from the converter to ring records


// Brings the block up, programs and enables one slot by commit, runs until `groups` records of it
// have reached the ring (every record is compared with the model by the scoreboard)
void run_e2e(Env& env, const Args& args, E2e& e, bgsynth::Synth* synth_out) {
  env.reset();
  bring_up(env, e.div, e.adc_lat);
  e.slot.start = start_ahead(env, 3000);
  // the converter keeps drawing samples after this returns, so the synthesizer outlives the call
  static std::unique_ptr<bgsynth::Synth> owned;
  if (!synth_out) owned.reset(new bgsynth::Synth(args.seed));
  bgsynth::Synth& syn = synth_out ? *synth_out : *owned;
  syn.add(station_for(e.slot, e.amplitude));
  syn.set_snr(0, e.snr_db);
  env.adc().source = [&syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn.sample(n, a, b); };
  write_template(env, e.slot.slot, slot_template(e.slot.track_pt));
  write_slot(env, e.slot, true);
  env.sb().expect[e.slot.slot] = SlotExpect{e.slot.pulses, e.slot.data_mask, e.slot.data_accum};
  commit(env, 1u << e.slot.slot);
  uint64_t per_group = uint64_t(e.slot.gri) * e.div;
  uint64_t want = e.groups;
  env.run_until(
      [&]() {
        auto it = env.sb().slots().find(e.slot.slot);
        return it != env.sb().slots().end() && it->second.records >= want;
      },
      per_group * (want + 4) + 3000ull * e.div, "group records");
  env.read(kSlotEnabled);
  env.read(status(e.slot.slot, 0));
  env.read(kLostCount);
  env.read(kRingWr);
  expect(env, env.read(kLostCount) == 0, "no lost window");
}

BG_TEST(e2e_short, 40000000) {
  E2e e;
  e.slot.gri = 4240;
  e.slot.spacing = 320;
  e.groups = long(args.opt("groups", 8));
  run_e2e(env, args, e);
}

BG_TEST(e2e_station, 120000000) {
  E2e e;
  e.slot.gri = 9960;
  e.slot.spacing = 1000;
  e.slot.pulses = 8;
  e.groups = long(args.opt("groups", 6));
  run_e2e(env, args, e);
}


// ---------------------------------------------------------------------------------------------
// Sample-to-timestamp latency: group times equal the strobe timestamps at every converter latency

BG_TEST(e2e_latency, 60000000) {
  unsigned lat = unsigned(args.opt("lat", 100));
  E2e e;
  e.slot.gri = 4240;
  e.slot.spacing = 320;
  e.adc_lat = lat;
  e.groups = 5;
  run_e2e(env, args, e);
  expect(env, env.sb().slots().count(0) && env.sb().slots().at(0).records >= 5, "records written");
}

// ---------------------------------------------------------------------------------------------
// A slot reprogrammed mid-group, then disabled mid-group


BG_TEST(reprogram_midgroup, 90000000) {
  E2e e;
  e.slot.gri = 4240;
  e.slot.spacing = 320;
  e.groups = 3;
  bgsynth::Synth syn(args.seed);
  run_e2e(env, args, e, &syn);
  // middle of the next group: three pulses after its start
  const bgsynth::Station& st = syn.station(0);
  auto mid_group = [&]() {
    double now = double(env.strobes());
    int64_t k = int64_t(std::floor((now - st.first_toa) / st.gri)) + 1;
    return uint64_t(st.toa(k) + 3 * st.spacing);
  };
  uint64_t target = mid_group();
  env.run_until([&]() { return env.strobes() >= target; }, 4240ull * 64, "mid-group");
  avoid_open_commit(env, 0);
  SlotCfg c = e.slot;
  c.bearing = 0.3;                // new weights
  c.loop = 0x7C9E0120;            // new phase gain
  c.lock = 0x0044080A;            // new thresholds
  c.code_a = bgsynth::kCodeMasterA;
  write_slot(env, c, true);
  commit(env, 1);
  uint64_t have = env.sb().slots().at(0).records;
  env.run_until([&]() { return env.sb().slots().at(0).records >= have + 4; }, 4240ull * 32 * 8,
                "records after the reprogramming commit");
  // disable mid-group: records stop after the commit point, as the model says
  target = mid_group();
  env.run_until([&]() { return env.strobes() >= target; }, 4240ull * 64, "mid-group");
  avoid_open_commit(env, 0);
  write_slot(env, c, false);
  commit(env, 1);
  env.run(4240ull * 32 * 2);
  env.read(kSlotEnabled);
  env.read(status(0, 0));
  expect(env, env.model() == nullptr || env.model()->records().empty(),
         "every record the model expects was written");
}

// ---------------------------------------------------------------------------------------------
// A time-base step while tracking: times follow the time base, the loops do not move

BG_TEST(tb_step_tracking, 90000000) {
  E2e e;
  e.slot.gri = 4240;
  e.slot.spacing = 320;
  e.groups = 5;
  bgsynth::Synth syn(args.seed);
  run_e2e(env, args, e, &syn);
  env.write(kTbStepNs, uint32_t(-123457), 0);
  env.write(kTbStepFrac, 0x4000, 0);
  env.write(kTbCmd, kTbStep, 0);
  env.read(kTbStatus);
  uint64_t have = env.sb().slots().at(0).records;
  env.run_until([&]() { return env.sb().slots().at(0).records >= have + 4; }, 4240ull * 32 * 8,
                "records after the step");
  bool flagged = false;
  for (size_t i = have; i < env.sb().written.size(); i++)
    if (env.sb().written[i].flags() & BgRecord::kTimeStep) flagged = true;
  expect(env, flagged, "a record after the step carries the time-step flag");
  // truth: carrier TOA against the synthesizer, on the stepped time base
  for (size_t i = 0; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    uint64_t g = record_start(r, env.strobes());
    int64_t k = int64_t(std::llround((double(g) - st_first(syn)) / syn.station(0).gri));
    double truth;
    if (!sample_time_ns(env, syn.station(0).toa(k), &truth)) continue;
    double err = record_ctoa_ns(r) - truth;
    if (i >= 4 && std::fabs(err) > 100) {
      char m[128];
      snprintf(m, sizeof m, "record %zu carrier TOA %.1f ns from the truth", i, err);
      env.chk().fail(env.cycle(), "accuracy", m);
    }
  }
}

// ---------------------------------------------------------------------------------------------
// One-cycle TOA step: exactly one slip and the right cycle afterwards

BG_TEST(toa_step_slip, 200000000) {
  E2e e;
  e.slot.gri = 4240;
  e.slot.spacing = 320;
  e.groups = unsigned(args.opt("groups", 40));
  e.snr_db = 30;
  bgsynth::Synth syn(args.seed);
  // the step comes after 18 groups, two after the ECD filter has settled
  bgsynth::Station probe;
  (void)probe;
  env.on_cycle = nullptr;
  // run_e2e adds the station; the step is added before samples reach the step
  E2e pre = e;
  pre.groups = 1;
  run_e2e(env, args, pre, &syn);
  int64_t step_group = int64_t(std::llround((double(env.strobes()) - st_first(syn)) / syn.station(0).gri)) + 18;
  syn.station(0).steps.push_back({step_group, 10.0});
  env.run_until([&]() { return env.sb().slots().at(0).records >= e.groups; },
                4240ull * 32 * (e.groups + 4), "records");
  for (auto& r : env.sb().written)
    if (r.flags() & BgRecord::kSlip)
      printf("toa_step_slip: step in group %lld, slip in group %u of %u\n", (long long)step_group, r.seq(), e.groups);
  const SlotTrack& t = env.sb().slots().at(0);
  expect(env, t.slips == 1, "exactly one slip (" + std::to_string(t.slips) + " seen)");
  const BgRecord& last = env.sb().written.back();
  expect(env, last.cycle() == 1, "cycle +1 after a one-cycle TOA step");
  double truth;
  uint64_t g = record_start(last, env.strobes());
  int64_t k = int64_t(std::llround((double(g) - st_first(syn)) / syn.station(0).gri));
  if (sample_time_ns(env, syn.station(0).toa(k), &truth))
    expect(env, std::fabs(record_ctoa_ns(last) - truth) < 1000, "carrier TOA on the new cycle");
}

// ---------------------------------------------------------------------------------------------
// Ring master: long AWREADY and BVALID stalls with exact drop counts, error responses, ring full

struct StallRun {
  unsigned pulses = 2;
  unsigned gri = 2400;
  unsigned div = 32;
};

static void ring_stall_case(Env& env, const Args& args, bool b_stall, unsigned records_in_stall,
                            unsigned capacity) {
  (void)args;
  const uint64_t period = 2400ull * 32;
  // stall from the middle of a record period for a whole number of periods
  uint64_t have = env.sb().written.size();
  env.run_until([&]() { return env.sb().written.size() > have; }, period * 3, "a record");
  uint64_t from = env.sb().written_cycle.back() + period / 2;
  uint64_t to = from + period * records_in_stall;
  if (b_stall)
    env.mem().config().b_windows.push_back({from, to});
  else
    env.mem().config().aw_windows.push_back({from, to});
  uint32_t ovf0 = env.read(kRingOvfDrop);
  uint64_t inferred0 = env.sb().inferred_drops();
  env.run_until([&]() { return env.cycle() >= to + period * 2; }, period * (records_in_stall + 4),
                "end of the stall");
  uint32_t ovf = env.read(kRingOvfDrop) - ovf0;
  unsigned want = records_in_stall > capacity ? records_in_stall - capacity : 0;
  char m[160];
  snprintf(m, sizeof m, "%s stall over %u records: %u overflow drops, expected %u (capacity %u)",
           b_stall ? "BVALID" : "AWREADY", records_in_stall, ovf, want, capacity);
  printf("%s\n", m);
  expect(env, ovf == want, m);
  expect(env, env.sb().inferred_drops() - inferred0 == want, "drops seen in the ring equal the count");
}

BG_TEST(ring_stalls, 200000000) {
  E2e e;
  e.slot.gri = 2400;
  e.slot.pulses = 2;
  e.slot.spacing = 320;
  e.groups = 2;
  run_e2e(env, args, e);
  // random stalls on every channel, no drop expected
  env.mem().config().aw_stall = 0.5;
  env.mem().config().w_stall = 0.5;
  env.mem().config().b_stall = 0.5;
  env.mem().config().b_max_delay = 40;
  env.run(2400ull * 32 * 4);
  env.mem().config().aw_stall = env.mem().config().w_stall = env.mem().config().b_stall = 0;
  env.mem().config().b_max_delay = 0;
  expect(env, env.read(kRingOvfDrop) == 0, "no drop under short stalls");
  // the burst engine holds one record and the FIFO eight
  ring_stall_case(env, args, false, 11, 9);
  // four bursts in flight and the FIFO's eight
  ring_stall_case(env, args, true, 14, 12);
  expect(env, env.read(kLostCount) == 0, "no lost window");
  expect(env, env.mem().max_outstanding() <= 4, "at most four bursts outstanding");
  env.read(kRingStatus);
}

BG_TEST(ring_errors, 200000000) {
  E2e e;
  e.slot.gri = 2400;
  e.slot.pulses = 2;
  e.slot.spacing = 320;
  e.groups = 2;
  uint64_t base_index = 0;
  env.mem().config().resp_of = [&base_index](uint64_t k) -> uint8_t {
    return k == base_index + 4 ? 2 : k == base_index + 9 ? 3 : 0;
  };
  run_e2e(env, args, e);
  const uint64_t period = 2400ull * 32;
  for (int round = 0; round < 2; round++) {
    env.run_until([&]() { return env.sb().stopped(); }, period * 12, "an error response");
    env.run(period * 2);  // records arrive while the writer is stopped
    env.read(kRingStatus);
    uint32_t st = env.read(kIrqStatus);
    expect(env, (st & kIrqRingErr) != 0, "RING_ERR raised");
    env.write(kIrqStatus, kIrqRingErr, 0);
    env.write(kRingCtrl, 1, 0);  // re-arm
    env.run(period * 2);
  }
  uint32_t drops = env.read(kRingErrDrop);
  uint64_t want = env.sb().err_drops() + env.sb().inferred_drops();
  char m[128];
  snprintf(m, sizeof m, "RING_ERR_DROP %u, dropped bursts and missing records %llu", drops,
           (unsigned long long)want);
  printf("%s\n", m);
  expect(env, drops == want, m);
  expect(env, env.read(kRingWr) == env.sb().okay_count(), "RING_WR counts the OKAY records");
  expect(env, env.read(kLostCount) == 0, "no lost window");
}

BG_TEST(ring_full, 100000000) {
  E2e e;
  e.slot.gri = 2400;
  e.slot.pulses = 2;
  e.slot.spacing = 320;
  e.groups = 1;
  run_e2e(env, args, e);
  // a ring of four records that software does not read: later records are dropped as full
  env.write(kRingCtrl, 0, 0);
  env.write(kRingSize, 2, 0);
  env.write(kRingRd, env.read(kRingWr), 0);
  env.write(kRingCtrl, 1, 0);
  env.sb().ring_size = 2;
  const uint64_t period = 2400ull * 32;
  uint64_t w0 = env.sb().okay_count();
  env.run(period * 7);
  uint64_t written = env.sb().okay_count() - w0;
  expect(env, written == 4, "four records fill the ring (" + std::to_string(written) + ")");
  uint32_t full = env.read(kRingFullDrop);
  expect(env, full >= 2 && full <= 3, "records dropped while full");
  env.write(kRingRd, env.read(kRingWr), 0);  // software consumes
  env.run(period * 3);
  expect(env, env.sb().okay_count() - w0 >= 6, "writing resumes after software reads");
  expect(env, env.read(kRingFullDrop) == env.sb().inferred_drops(), "RING_FULL_DROP equals the records missing");
}


// ---------------------------------------------------------------------------------------------
// Two slots whose windows collide every few groups, the stronger station 20 dB up

BG_TEST(xrate_collide, 120000000) {
  env.reset();
  bring_up(env, 32, 3);
  env.sb().single_slot = false;
  bgsynth::Synth syn(args.seed);
  SlotCfg weak, strong;
  weak.slot = 0;
  weak.station = 1;
  weak.gri = 5000;
  weak.xrate = 0x20;  // blank when the other station is twice as strong
  strong.slot = 1;
  strong.station = 2;
  strong.gri = 5700;
  strong.code_a = bgsynth::kCodeSecondaryA;
  strong.code_b = bgsynth::kCodeSecondaryB;
  strong.xrate = 0x20;
  uint64_t base = start_ahead(env, 6000);
  weak.start = base;
  strong.start = base + 1300;
  syn.add(station_for(weak, 2000));
  syn.add(station_for(strong, 20000));
  syn.set_snr(0, 30);
  env.adc().source = [&syn](uint64_t n, int16_t* a, int16_t* b, int16_t*) { syn.sample(n, a, b); };
  for (const SlotCfg* c : {&weak, &strong}) {
    write_template(env, c->slot, slot_template(c->track_pt));
    write_slot(env, *c, true);
    env.sb().expect[c->slot] = SlotExpect{c->pulses, 0, false};
  }
  commit(env, 3);
  unsigned groups = unsigned(args.opt("groups", 9));
  env.run_until(
      [&]() {
        auto it = env.sb().slots().find(0);
        return it != env.sb().slots().end() && it->second.records >= groups;
      },
      5700ull * 32 * (groups + 4), "records");
  uint64_t blanked = 0, coast = 0;
  for (auto& r : env.sb().written)
    if (r.slot() == 0) {
      blanked += r.blanked();
      coast += (r.flags() & BgRecord::kCoast) != 0;
    }
  printf("xrate_collide: %llu pulses of the weak slot blanked, %llu of its records coast\n",
         (unsigned long long)blanked, (unsigned long long)coast);
  expect(env, blanked > 0, "collisions blank pulses of the weak slot");
  expect(env, env.read(kLostCount) == 0, "no lost window");
  env.adc().source = nullptr;
}

}  // namespace bgtest

using namespace bgtest;

int main(int argc, char** argv) {
  Args a;
  a.argc = argc;
  a.argv = argv;
  if (argc < 2 || argv[1][0] == '+') {
    fprintf(stderr, "usage: %s TEST [+seed+N] [+verilator+...]\ntests:", argv[0]);
    for (auto& t : registry()) fprintf(stderr, " %s", t.first.c_str());
    fprintf(stderr, "\n");
    return 2;
  }
  a.test = argv[1];
  a.seed = uint64_t(a.opt("seed", 1));
#ifdef BG_TB_BUILD
  a.build = BG_TB_BUILD;
#endif
  std::string name = a.test + (a.build == 1 ? "_reduced" : "");
  // +as+NAME reports a run of the test with other options under the name its list gives it
  name = a.str("as", name);
  // TEST_partN, TEST_modelN and TEST_rtlN are parts of a split target run, TEST_all its full
  // combining step
  for (const char* kind : {"part", "model", "rtl", "all"}) {
    size_t cut = a.test.rfind(std::string("_") + kind);
    if (cut == std::string::npos || !registry().count(a.test.substr(0, cut))) continue;
    const char* num = a.test.c_str() + cut + 1 + strlen(kind);
    char* end;
    unsigned long n = strtoul(num, &end, 10);
    if (*end || (end == num) != (std::string(kind) == "all")) continue;
    a.part = unsigned(n);
    a.kind = kind;
    a.test = a.test.substr(0, cut);
    break;
  }
  a.combine = a.str("combine", "");
  auto it = registry().find(a.test);
  if (it == registry().end()) {
    printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  EnvOptions opt;
  opt.build = a.build;
  opt.seed = a.seed;
  opt.watchdog = uint64_t(a.opt("watchdog", long(it->second.second)));
  opt.mem.seed = a.seed;
  // +nomodel+1 runs without the reference model (speed measurements only; records are not compared)
  opt.use_model = a.opt("nomodel", 0) == 0;
  // +model_only runs the model without the block (register slave emulated, records from the
  // model); +check_slave compares that slave's timing with the block's in a lockstep run
  for (int i = 2; i < argc; i++) {
    if (strcmp(argv[i], "+model_only") == 0) opt.rtl = false;
    if (strcmp(argv[i], "+check_slave") == 0) opt.check_slave = true;
  }
  Env env(argc, argv, opt);
  env.sb().verbose = a.opt("verbose", 0) != 0;
  env.trace_axil = a.opt("verbose", 0) > 1;
  try {
    it->second.first(env, a);
  } catch (const std::exception& ex) {
    env.chk().fail(env.cycle(), "harness", ex.what());
  }
  return env.finish(name);
}
