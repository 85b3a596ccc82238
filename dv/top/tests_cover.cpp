// Top-level tests aimed at the cover points of the verification plan that the broader tests miss
#include <algorithm>

#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

namespace {

constexpr uint64_t kRingBase = 0x10000000;
constexpr unsigned kAdcLatMax = 4095;

// Short groups for ring traffic: one record every 2,400 samples
SlotCfg ring_slot() {
  SlotCfg c;
  c.gri = 2400;
  c.pulses = 2;
  c.spacing = 320;
  return c;
}

// Brings the block up and starts one slot by commit, with a synthesizer of its own. The converter
// is detached first because the previous synthesizer is replaced here.
void slot_up(Env& env, const Args& args, std::unique_ptr<bgsynth::Synth>& syn, SlotCfg& c,
             unsigned div, unsigned adc_lat, uint64_t salt) {
  env.adc().source = nullptr;
  bring_up(env, div, adc_lat, kRingBase);
  syn.reset(new bgsynth::Synth(args.seed + salt));
  c.start = start_ahead(env, 3000);
  syn->add(station_for(c, 6000));
  syn->set_snr(0, 40);
  bgsynth::Synth* s = syn.get();
  env.adc().source = [s](uint64_t n, int16_t* a, int16_t* b, int16_t*) { s->sample(n, a, b); };
  write_template(env, c.slot, slot_template(c.track_pt));
  write_slot(env, c, true);
  env.sb().expect[c.slot] = SlotExpect{c.pulses, c.data_mask, c.data_accum};
  commit(env, 1u << c.slot);
}

uint64_t slot_records(Env& env, unsigned slot) {
  auto it = env.sb().slots().find(slot);
  return it == env.sb().slots().end() ? 0 : it->second.records;
}

void wait_records(Env& env, unsigned slot, uint64_t more, uint64_t period, const char* what) {
  uint64_t want = slot_records(env, slot) + more;
  env.run_until([&]() { return slot_records(env, slot) >= want; }, period * (more + 2) + 200000, what);
}

// Ring registers that the model leaves to the harness, compared with the scoreboard's count
void check_ring_idle(Env& env, const std::string& where) {
  uint32_t wr = env.read(kRingWr);
  expect(env, wr == uint32_t(env.sb().okay_count()),
         where + ": RING_WR " + std::to_string(wr) + ", OKAY records " + std::to_string(env.sb().okay_count()));
  uint32_t status = env.read(kRingStatus);
  expect(env, status == 1, where + ": RING_STATUS " + std::to_string(status) + ", running with nothing in flight");
  expect(env, env.read(kRingOvfDrop) == 0, where + ": no overflow drop");
  expect(env, env.read(kRingFullDrop) == 0, where + ": no full drop");
  expect(env, env.read(kRingErrDrop) == 0, where + ": no error drop");
}

// Stops the converter, lets the chain drain, and checks that every record the model made is in
// the ring
void drain(Env& env) {
  env.write(kCtrl, 2, 0);
  env.run(60000);
  expect(env, env.read(kLostCount) == 0, "no lost window");
  if (env.model()) {
    size_t left = env.model()->records().size();
    expect(env, left == 0, std::to_string(left) + " records the model made were not written");
  }
  env.adc().source = nullptr;
  env.sb().on_record = nullptr;
}

}  // namespace

// ---------------------------------------------------------------------------------------------
// Reset while ring bursts are in flight: in the middle of a burst's beats, while its response is
// due, with four bursts waiting for B and records queued, and with an overflow mark pending

BG_TEST(reset_ring_burst, 40000000) {
  const uint64_t period = 2400ull * 32;
  std::unique_ptr<bgsynth::Synth> syn;
  SlotCfg c = ring_slot();
  env.reset();
  slot_up(env, args, syn, c, 32, 3, 0);
  wait_records(env, c.slot, 2, period, "records before the first reset");

  const char* const names[4] = {"mid-burst", "response due", "four in flight", "overflow mark pending"};
  for (unsigned round = 0; round < 4; round++) {
    AxiMemConfig& mem = env.mem().config();
    std::string where = std::string("reset ") + names[round];
    uint64_t last = env.sb().written_cycle.empty() ? env.cycle() : env.sb().written_cycle.back();
    if (round == 0) {
      // the first handshake of a burst, the other beats still to come
      env.run_until([&]() { return env.mem().outstanding() > 0; }, period * 2, "a burst starting");
    } else if (round == 1) {
      mem.b_min_delay = mem.b_max_delay = 400;
      env.run_until([&]() { return env.mem().outstanding() > 0; }, period * 2, "a burst starting");
      env.run(40);
    } else if (round == 2) {
      // B held off: four bursts in flight, the next record waits in the FIFO
      uint64_t from = last + period / 2;
      mem.b_windows.push_back({from, from + period * 8});
      env.run_until([&]() { return env.cycle() >= from + period * 5 + 1000; }, period * 7, "four bursts in flight");
      expect(env, env.mem().outstanding() == 4, where + ": four bursts in flight before the reset");
      uint32_t status = env.read(kRingStatus);
      expect(env, status == (1u | 4u << 2), where + ": RING_STATUS " + std::to_string(status) + ", four in flight");
    } else {
      // AW held off over ten records: the burst engine and the FIFO hold nine, the tenth is dropped
      // and marks the next record, and the reset comes before that record
      uint64_t from = last + period / 2;
      mem.aw_windows.push_back({from, from + period * 12});
      env.run_until([&]() { return env.cycle() >= from + period * 9 + period / 2 + 1000; }, period * 11,
                    "the tenth record in the stall");
      uint32_t ovf = env.read(kRingOvfDrop);
      expect(env, ovf == 1, where + ": one overflow drop before the reset, " + std::to_string(ovf) + " counted");
    }
    expect(env, env.mem().outstanding() > 0, where + ": a burst in flight at the reset");
    printf("%s: %u bursts outstanding at cycle %llu\n", where.c_str(), env.mem().outstanding(),
           (unsigned long long)env.cycle());

    env.assert_reset();
    env.run(2 + round);
    env.release_reset();
    while (env.port_reset()) env.step();
    mem.aw_windows.clear();
    mem.b_windows.clear();
    mem.b_min_delay = mem.b_max_delay = 0;

    // abandoned bursts stay abandoned: no beat, address or mark from before the reset
    uint64_t released = env.cycle();
    expect(env, env.read(kRingWr) == 0, where + ": RING_WR 0 after reset");
    expect(env, env.read(kRingStatus) == 0, where + ": RING_STATUS 0 after reset");
    expect(env, env.read(kRingOvfDrop) == 0 && env.read(kRingErrDrop) == 0 && env.read(kRingFullDrop) == 0,
           where + ": drop counters 0 after reset");
    env.read(kRingCtrl);
    env.read(kRingSize);
    expect(env, env.read(kSlotEnabled) == 0, where + ": no slot enabled after reset");
    env.run(2000);
    expect(env, env.mem().bursts() == 0 && env.mem().outstanding() == 0,
           where + ": no AW or W beat between the release and the first new record");

    // everything again from the same ring base: the first record lands at index 0
    size_t answered = env.mem().answered().size();
    size_t written = env.sb().written.size();
    slot_up(env, args, syn, c, 32, 3, 1 + round);
    expect(env, env.mem().bursts() == 0, where + ": no burst before the slot's first record");
    wait_records(env, c.slot, 2, period, "records after the reset");
    auto& list = env.mem().answered();
    expect(env, list.size() > answered, where + ": bursts answered after the reset");
    if (list.size() > answered) {
      const AxiBurst& b = list[answered];
      expect(env, b.index == 0 && b.addr == kRingBase && b.aw_cycle > released,
             where + ": first burst after the reset is burst 0 at RING_BASE");
    }
    for (size_t i = written; i < env.sb().written.size(); i++) {
      expect(env, !(env.sb().written[i].flags() & BgRecord::kDroppedBefore),
             where + ": no dropped-before flag after the reset");
      if (i > written)
        expect(env, env.sb().written[i].seq() == uint16_t(env.sb().written[i - 1].seq() + 1),
               where + ": one record per group after the reset");
    }
    env.run(2000);
    check_ring_idle(env, where);
  }
  drain(env);
}

// ---------------------------------------------------------------------------------------------
// ADC_EN cleared and set again by the host, one write after the other at DIV 1023. The divider
// runs on while ADC_EN is clear, so the strobes keep to DIV whatever the host writes, and every
// sample must reach the front end with no framing error and no assertion.

BG_TEST(adc_en_toggle, 2000000) {
  env.reset();
  bring_up(env, 1023, 0);
  const uint64_t cycle0 = env.cycle(), strobe0 = env.strobes();
  const unsigned pairs = unsigned(args.opt("pairs", 4000));
  for (unsigned i = 0; i < pairs; i++) {
    env.write(kCtrl, 2, 0);
    env.write(kCtrl, 3, 0);
  }
  const uint64_t strobes = env.strobes() - strobe0, cycles = env.cycle() - cycle0;
  printf("adc_en_toggle: %llu strobes in %llu cycles, %.1f cycles apart\n", (unsigned long long)strobes,
         (unsigned long long)cycles, strobes ? double(cycles) / double(strobes) : 0.0);
  uint64_t closest = ~uint64_t(0), widest = 0;
  const auto& history = env.adc().history();
  for (size_t i = 1; i < history.size(); i++) {
    const uint64_t gap = history[i].cycle - history[i - 1].cycle;
    if (history[i].cycle < cycle0) continue;
    closest = std::min(closest, gap);
    widest = std::max(widest, gap);
  }
  printf("adc_en_toggle: strobe gaps %llu to %llu cycles\n", (unsigned long long)closest,
         (unsigned long long)widest);
  expect(env, strobes >= 2 && closest >= 1023, "strobes never closer than DIV");
  // a set of ADC_EN follows every clear within two register writes, so no strobe waits longer
  expect(env, widest <= 1023 + 64, "strobes still come about once per DIV while toggling");
  env.write(kCtrl, 0, 0);
  env.run(20000);
  expect(env, env.read(kAdcErrCount) == 0, "no framing error");
  env.read(kSampleLo);
  env.read(kSampleHi);
}

// ---------------------------------------------------------------------------------------------
// The converter at its maximum latency: the slowest strobe with a missing answer, then DIV 32,
// where the pending list fills to its 128 strobes, end to end against the model and the truth

BG_TEST(adc_latency_max, 20000000) {
  env.reset();
  set_rate(env, 1023);
  env.write(kAdcLat, kAdcLatMax, 0);
  env.adc().set_latency(kAdcLatMax);
  expect(env, env.read(kAdcLat) == kAdcLatMax, "ADC_LAT holds 4,095");
  env.write(kCtrl, 1, 0);
  env.run(1023ull * 60);
  env.read(kSampleLo);
  env.read(kSampleHi);
  expect(env, env.read(kAdcErrCount) == 0, "no framing error at DIV 1023");

  // an unanswered strobe is zero-filled at its deadline, the others keep their pairing
  env.adc().drop_strobe(env.strobes() + 2);
  env.run(1023ull * 12 + kAdcLatMax);
  expect(env, env.read(kAdcErrCount) == 1, "one framing error for the missing answer");
  env.run(1023ull * 10);
  expect(env, env.read(kAdcErrCount) == 1, "pairing holds after the zero fill");
  // strobes still pending when the converter stops are answered as usual
  env.write(kCtrl, 0, 0);
  env.run(kAdcLatMax + 50);
  expect(env, env.read(kAdcErrCount) == 1, "pending strobes answered after ADC_EN clears");
  env.read(kSampleLo);
  env.read(kSampleHi);

  // DIV 32: floor(4095 / 32) + 1 = 128 strobes pending
  const uint64_t period = 4240ull * 32;
  std::unique_ptr<bgsynth::Synth> syn;
  SlotCfg c;
  c.gri = 4240;
  c.spacing = 320;
  env.reset();
  std::vector<double> error;
  Env* ep = &env;
  slot_up(env, args, syn, c, 32, kAdcLatMax, 0);
  bgsynth::Synth* s = syn.get();
  env.sb().on_record = [ep, s, &error](const BgRecord& r, uint64_t) {
    double e;
    if (r.type() == 1 && ctoa_error(*ep, s->station(0), r, &e)) error.push_back(e);
  };
  unsigned groups = unsigned(args.opt("groups", 6));
  wait_records(env, c.slot, groups, period, "records at the maximum latency");
  expect(env, env.read(kAdcErrCount) == 0, "no framing error at DIV 32");
  env.read(kSampleLo);
  env.read(kSampleHi);
  expect(env, error.size() >= groups, "truth known for every record");
  for (size_t i = 4; i < error.size(); i++) {
    char m[128];
    snprintf(m, sizeof m, "record %zu carrier TOA %.1f ns from the truth at the maximum latency", i, error[i]);
    expect(env, std::fabs(error[i]) <= 100, m);
  }
  double worst = 0;
  for (size_t i = 4; i < error.size(); i++) worst = std::max(worst, std::fabs(error[i]));
  printf("adc_latency_max: %zu records, worst carrier TOA error %.1f ns from record 4 on\n", error.size(), worst);
  drain(env);
}

// ---------------------------------------------------------------------------------------------
// B responses that fall due inside a B stall window: the writer's pointer holds while four bursts
// wait, and the responses, addresses and records come out in order when the window ends

BG_TEST(ring_b_window, 20000000) {
  const uint64_t period = 2400ull * 32;
  std::unique_ptr<bgsynth::Synth> syn;
  SlotCfg c = ring_slot();
  env.reset();
  slot_up(env, args, syn, c, 32, 3, 0);
  wait_records(env, c.slot, 2, period, "records before the window");

  // eight records in the window: four in flight and four queued, no drop
  uint64_t from = env.sb().written_cycle.back() + period / 2;
  uint64_t to = from + period * 8 + 777;
  env.mem().config().b_windows.push_back({from, to});
  size_t first_burst = env.mem().answered().size();
  size_t first_record = env.sb().written.size();
  uint64_t okay0 = env.sb().okay_count();

  env.run_until([&]() { return env.cycle() >= from + period * 5 + 1000; }, period * 6, "the middle of the window");
  expect(env, env.mem().outstanding() == 4, "four bursts wait for B in the window");
  uint32_t status = env.read(kRingStatus);
  expect(env, status == (1u | 4u << 2), "RING_STATUS " + std::to_string(status) + " in the window, four in flight");
  uint32_t wr = env.read(kRingWr);
  expect(env, wr == uint32_t(okay0), "RING_WR holds in the window");
  expect(env, env.sb().okay_count() == okay0, "no response inside the window");

  env.run_until([&]() { return env.cycle() >= to + period * 3; }, period * 6, "records after the window");

  // BREADY is always high, so each B is taken in the cycle it first shows: the earliest cycle
  // after its burst completed and after the previous B, outside the window
  auto& list = env.mem().answered();
  uint64_t previous = first_burst > 0 ? list[first_burst - 1].b_cycle : 0;
  unsigned held = 0;
  for (size_t i = first_burst; i < list.size(); i++) {
    const AxiBurst& b = list[i];
    uint64_t complete = std::max(b.aw_cycle, b.wlast_cycle);
    if (complete + 1 >= from && complete + 1 < to) {
      held++;
      cover("axi.b_due_in_stall_window");
    }
    uint64_t due = std::max(complete + 1, previous + 1);
    if (due >= from && due < to) due = to;
    char m[160];
    snprintf(m, sizeof m, "burst %llu: B taken in cycle %llu, shown first in cycle %llu",
             (unsigned long long)b.index, (unsigned long long)b.b_cycle, (unsigned long long)due);
    expect(env, b.b_cycle == due, m);
    expect(env, b.resp == 0, "OKAY");
    previous = b.b_cycle;
  }
  expect(env, held == 4, "four responses held by the window (" + std::to_string(held) + ")");
  size_t released = 0;
  for (size_t i = first_burst; i < list.size(); i++)
    if (list[i].b_cycle >= to && list[i].b_cycle < to + 4) released++;
  expect(env, released == 4, "the four held responses taken in the first four cycles after the window");

  // every record of the window written once, in group order, at consecutive ring indices
  size_t count = env.sb().written.size() - first_record;
  expect(env, count >= 10, "records of the window and after it written (" + std::to_string(count) + ")");
  for (size_t i = first_record + 1; i < env.sb().written.size(); i++) {
    const BgRecord& r = env.sb().written[i];
    expect(env, r.seq() == uint16_t(env.sb().written[i - 1].seq() + 1), "records in group order");
    expect(env, !(r.flags() & BgRecord::kDroppedBefore), "no record dropped");
  }
  const uint64_t ring_records = 1u << 10;
  for (size_t i = first_burst + 1; i < list.size(); i++) {
    uint64_t index = (list[i - 1].addr - kRingBase) / 32;
    expect(env, list[i].addr == kRingBase + 32 * ((index + 1) % ring_records), "consecutive ring indices");
  }
  env.run(2000);
  check_ring_idle(env, "after the window");
  expect(env, env.mem().max_outstanding() <= 4, "at most four bursts outstanding");
  drain(env);
}

}  // namespace bgtest
