// Top-level tests of SCHED_EN pauses: a token handled after its tick left the history, and the
// intervals that a pause holds back reaching the nulling gate
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

// Clears SCHED_EN once the strobe count reaches `from` and sets it again at `to`
static void sched_pause(Env& env, uint64_t from, uint64_t to) {
  env.run_until([&]() { return env.strobes() >= from; }, (to + 4000) * 40, "the start of the pause");
  env.write(kCtrl, 1, 0);
  env.run_until([&]() { return env.strobes() >= to; }, (to - from + 100) * 40, "the end of the pause");
  env.write(kCtrl, 3, 0);
}

// One slot of one pulse, GRI 2,000, zero input. SCHED_EN is cleared 50 samples before the first
// token is due and set again 300 samples later, so the token is handled about 250 ticks after its
// own tick, beyond the scheduler's 128-tick history. The group then has no time: its record has
// group time 0, the lost-data and no-envelope flags and its pulse lost, and the window counts in
// LOST_COUNT and raises LOST_WINDOW. The groups after it carry their times again.
BG_TEST(top_sched_pause_token, 20000000) {
  env.reset();
  bring_up(env, 32, 3);
  env.write(kStartLead, 1000, 0);
  SlotCfg c;
  c.slot = 3;
  c.pulses = 1;
  c.gri = 2000;
  write_template(env, c.slot, slot_template(c.track_pt));
  c.start = start_ahead(env, 1500);
  write_slot(env, c, true);
  env.sb().expect[c.slot] = SlotExpect{c.pulses, 0, false};
  commit(env, 1u << c.slot);
  sched_pause(env, c.start - 50, c.start + 250);

  const unsigned groups = unsigned(args.opt("groups", 3));
  env.run_until(
      [&]() {
        auto it = env.sb().slots().find(c.slot);
        return it != env.sb().slots().end() && it->second.records >= groups;
      },
      uint64_t(c.gri) * 32 * (groups + 2), "group records");
  const uint32_t lost = env.read(kLostCount);
  const uint32_t irq = env.read(kIrqStatus);
  expect(env, (env.read(kCommitErr) >> c.slot & 1) == 0, "the enabling commit accepted");

  const BgRecord* first = nullptr;
  uint64_t first_n = 0;
  for (size_t i = 0; i < env.sb().written.size() && !first; i++) {
    const BgRecord& r = env.sb().written[i];
    if (r.type() == 1 && r.slot() == c.slot) {
      first = &r;
      first_n = record_start(r, env.strobes());
    }
  }
  if (!first) {
    expect(env, false, "a record of the paused slot");
    return;
  }
  BgTime ts;
  env.strobe_time(c.start, &ts);
  const uint16_t want = BgRecord::kLostData | BgRecord::kCoast | BgRecord::kStart;
  const bool marked = first->time_ns() == 0 && first->time_sec() == 0 && (first->flags() & want) == want &&
                      first->lost() == c.pulses && first->accumulated() == 0 && lost == c.pulses &&
                      (irq & kIrqLostWindow);
  printf("sched_pause_token: first record seq %u start %llu (slot start %llu), group time %u s %u ns, sample "
         "%llu at %u s %u ns; flags 0x%x, pulses lost %u; LOST_COUNT %u, IRQ_STATUS 0x%x\n",
         first->seq(), (unsigned long long)first_n, (unsigned long long)c.start, first->time_sec(),
         first->time_ns(), (unsigned long long)c.start, uint32_t(ts.sec), ts.ns, first->flags(), first->lost(), lost,
         irq);
  expect(env, (first->flags() & BgRecord::kStart) && first_n == c.start, "the first record is the start group");
  expect(env, marked,
         "the late token's group untimed: group time 0, flags 6, 7 and 8, its pulse lost, LOST_COUNT 1 and "
         "LOST_WINDOW");
  unsigned timed = 0;
  for (const BgRecord& r : env.sb().written)
    if (r.type() == 1 && r.slot() == c.slot && &r != first)
      timed += (r.time_ns() != 0 || r.time_sec() != 0) && !(r.flags() & BgRecord::kLostData);
  expect(env, timed + 1 >= groups, "the groups after it timed and measured");
}

// 32 slots of 16 pulses at spacing 320 and GRI 6,800 from one start with one tracking point, zero
// input, NULL_MODE OFF and the nulling gate at its reset values. SCHED_EN is cleared for 500
// samples in the first group, 100 samples after pulse 3's first sample, so every slot holds back
// one window and two intervals. The gate must take every held interval without a drop (no
// assertion fires) and the groups run on, every record against the model. With +pause+1000 most
// held intervals are for samples already passed, so the gate merges them, and the windows pushed
// before every slot has caught up are lost.
BG_TEST(top_sched_pause_gate, 60000000) {
  Fleet f;
  f.sigma = 0;
  for (unsigned s = 0; s < 32; s++) {
    SlotCfg c;
    c.slot = s;
    c.station = s + 1;
    c.pulses = 16;
    c.spacing = 320;
    c.gri = 6800;
    f.add(c, 0);
  }
  const uint64_t base = fleet_prepare(env, args, f);
  for (auto& c : f.slots) c.start = base;
  fleet_enable(env, f);
  const SlotCfg& c0 = f.slots[0];
  const uint64_t pause = uint64_t(args.opt("pause", 500));
  const uint64_t from = base - c0.track_pt + 3 * c0.spacing + uint64_t(args.opt("phase", 100));
  sched_pause(env, from, from + pause);
  fleet_run(env, f.mask(), 2, uint64_t(c0.gri) * 32 * 4, "records of 32 slots after the pause");

  // let the chain drain: every record the model made must be in the ring
  env.write(kCtrl, 2, 0);
  env.run(60000);
  const uint32_t lost = env.read(kLostCount);
  printf("sched_pause_gate: pause of %llu samples from sample %llu, LOST_COUNT %u\n", (unsigned long long)pause,
         (unsigned long long)from, lost);
  expect(env, env.read(kRingFullDrop) == 0 && env.read(kRingOvfDrop) == 0, "no record dropped");
  env.read(kSlotEnabled);
  env.read(kRingWr);
  env.read(kIrqStatus);
  if (env.model()) {
    size_t left = env.model()->records().size();
    expect(env, left == 0, std::to_string(left) + " records the model made were not written");
  }
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
}

}  // namespace bgtest
