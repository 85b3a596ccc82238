// Top-level model: register file, ADC framing, commit checks and tracking convergence on a
// synthesized pulse train

#include <cmath>
#include <random>

#include "bg_model.h"
#include "test_check.h"

static const double kPi = 3.14159265358979323846;

// eLoran pulse envelope, t in microseconds (one input sample)
static double envelope(double t) {
  if (t <= 0) return 0;
  double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct SlotSetup {
  unsigned npulses = 8, spacing = 1000, track_pt = 30, ntaps = 64;
  uint32_t gri = 10000, gri_frac = 0x40000000;
  uint16_t code_a = 0x00A5, code_b = 0x005A;
  uint64_t start = 0;
  uint32_t start_frac = 0;
};

static void program_slot(BgModel& m, unsigned s, const SlotSetup& c, Checker& ck) {
  const uint16_t base = uint16_t(0x1000 + 64 * s);
  for (unsigned j = 0; j < 64; j++) {
    int16_t h = int16_t(std::lround(32767.0 * envelope(4.0 * j)));
    ck.expect(m.reg_write(uint16_t(0x4000 + 256 * s + 4 * j), uint16_t(h)) == 0, "template write");
  }
  uint32_t w[16] = {};
  w[0] = 1 | (c.npulses << 16) | (7u << 8);
  w[1] = uint32_t(c.start);
  w[2] = uint32_t(c.start >> 32);
  w[3] = c.start_frac;
  w[4] = c.gri;
  w[5] = c.gri_frac;
  w[6] = c.spacing;
  w[7] = c.code_a | (uint32_t(c.code_b) << 16);
  w[8] = c.track_pt | (c.ntaps << 8);
  w[9] = 32767;
  w[10] = 0;
  w[11] = 0x7C9E0140;
  w[12] = 0x0044060C;
  for (unsigned k = 0; k < 16; k++) ck.expect(m.reg_write(uint16_t(base + 4 * k), w[k]) == 0, "shadow write");
}

int main() {
  Checker ck("model_top");

  // register file basics
  {
    BgModel m(BgConfig::full());
    ck.expect(m.reg_read(0x000) == 0x42474C4E && m.reg_read(0x004) == 0x00010001, "ID and VERSION");
    ck.expect(m.reg_read(0x008) == (15u | (32u << 8) | (14u << 16)), "BUILD of the default build");
    BgModel r(BgConfig::reduced());
    ck.expect(r.reg_read(0x008) == ((32u << 8) | (14u << 16)), "BUILD of the reduced build");
    ck.expect(m.reg_read(0x014) == 320 && m.reg_read(0x01C) == 10 && m.reg_read(0x034) == 2000 &&
                  m.reg_read(0x15C) == 3200000 && m.reg_read(0x308) == 1 && m.reg_read(0x524) == 2200 &&
                  m.reg_read(0x104) == 0x20000000 && m.reg_read(0x108) == 3,
              "reset values");
    ck.expect(m.reg_write(0x014, 31) == 2 && m.reg_write(0x014, 1024) == 2 && m.reg_write(0x014, 0x10020) == 2,
              "DIV outside 32..1023 refused (whole word)");
    ck.expect(m.reg_write(0x014, 32) == 0 && m.reg_read(0x014) == 32, "DIV 32 accepted");
    uint32_t d = 1;
    ck.expect(m.reg_read(0x00C, &d) == 2 && d == 0, "reserved offset unmapped, data 0");
    ck.expect(m.reg_read(0x2018, &d) == 2, "reserved slot status word unmapped");
    ck.expect(m.reg_write(0x010, 1) == 0 && m.reg_write(0x018, 5) == 2, "ADC_LAT refused while ADC_EN");
    ck.expect(m.reg_write(0x010, 0) == 0 && m.reg_write(0x018, 5) == 0 && m.reg_read(0x018) == 5, "ADC_LAT written");
    ck.expect(m.reg_write(0x308, 0) == 2 && m.reg_write(0x308, 21) == 2 && m.reg_write(0x308, 20) == 0,
              "RING_SIZE 1..20");
    ck.expect(m.reg_write(0x30C, 1) == 0 && m.reg_write(0x308, 4) == 2 && m.reg_write(0x314, 9) == 0,
              "ring base and size locked while enabled, RING_RD writable");
    ck.expect(m.reg_write(0x4004, 0x80008000u) == 0 && m.reg_read(0x4004) == 0x80018001u,
              "template -32768 stored as -32767");
    ck.expect(m.reg_write(0x1000, 0, -1, 0x7) == 2 && m.reg_write(0x1002, 0) == 2, "wstrb and alignment refused");
    ck.expect(m.reg_write(0x600, 0x1F) == 0 && m.reg_read(0x600) == 0x11, "NOTCH_CTRL fields");
    ck.expect(r.reg_write(0x600, 0x1F) == 0 && r.reg_read(0x600) == 0, "NOTCH_CTRL reads 0 in the reduced build");
    ck.expect(m.reg_write(0x028, 5) == 0, "counter clear");
    m.reg_write(0x204, 0x7FF);
    ck.expect(m.reg_write(0x1800, 2) == 0, "commit of slot 1 (disabled, zero settings)");
    ck.expect((m.reg_read(0x218) & 2) && (m.irq_status() & (1u << 9)) && m.irq(),
              "zero pulses per group refused: COMMIT_ERR, COMMIT_REFUSED, irq");
    m.reg_write(0x200, 1u << 9);
    ck.expect(!(m.irq_status() & (1u << 9)), "COMMIT_REFUSED cleared by W1C");
  }

  // commit checks of the host section
  {
    struct Bad {
      const char* what;
      unsigned word;
      uint32_t value;
    };
    const Bad bad[] = {
        {"17 pulses", 0, 1 | (17u << 16)},
        {"spacing 319", 6, 319},
        {"spacing 1001, not a multiple of 4", 6, 1001},
        {"GRI too short", 4, 8999},
        {"NTAPS 65", 8, 30 | (65u << 8)},
        {"start too close", 1, 1999},
        {"start too far", 1, (1u << 30) + 1},
    };
    for (const Bad& b : bad) {
      BgModel m(BgConfig::full());
      SlotSetup c;
      c.start = 5000;
      program_slot(m, 3, c, ck);
      m.reg_write(uint16_t(0x1000 + 64 * 3 + 4 * b.word), b.value);
      m.reg_write(0x1800, 1u << 3);
      ck.expect((m.reg_read(0x218) >> 3) & 1, std::string("refused: ") + b.what);
      ck.expect(!m.slot_enabled(3), std::string("slot stays disabled: ") + b.what);
    }
    BgModel m(BgConfig::full());
    SlotSetup c;
    c.start = 2000;
    program_slot(m, 3, c, ck);
    m.reg_write(0x1800, 1u << 3);
    ck.expect(m.slot_enabled(3) && m.reg_read(0x218) == 0 && m.reg_read(0x1804) == 8,
              "start exactly START_LEAD ahead accepted");
    ck.expect(m.reg_write(0x4000 + 256 * 3, 5) == -1, "template write racing the enabling commit is open");
    m.adc_sample(0, 0);
    m.adc_sample(0, 0);
    ck.expect(m.reg_write(0x4000 + 256 * 3, 5) == 2, "template write to an enabled slot refused");
  }

  // cycle level: strobes, pairing, framing errors
  {
    BgModel m(BgConfig::full());
    m.reset();
    std::vector<BgCycleOut> out;
    std::vector<uint64_t> strobes;
    const unsigned lat = 5;
    auto run = [&](uint64_t upto, std::function<bool(uint64_t)> valid) {
      while (m.cycle_count() < upto) {
        uint64_t x = m.cycle_count();
        BgCycleIn in;
        for (uint64_t s : strobes)
          if (s + lat == x && valid(s)) {
            in.adc_valid = true;
            in.adc_a = int16_t(s);
            in.adc_b = int16_t(-int64_t(s));
          }
        BgCycleOut o = m.cycle(in);
        if (o.adc_sample) strobes.push_back(x);
        out.push_back(o);
      }
    };
    run(10, [](uint64_t) { return true; });
    m.reg_write(0x014, 32);
    m.reg_write(0x018, lat);
    run(20, [](uint64_t) { return true; });
    m.reg_write(0x010, 1);  // in effect from cycle 19, first strobe in cycle 20
    run(1000, [](uint64_t) { return true; });
    ck.expect(!strobes.empty() && strobes[0] == 20, "first strobe in the cycle after ADC_EN is seen: " +
                                                        std::to_string(strobes.empty() ? 0 : strobes[0]));
    bool even = true;
    for (size_t i = 1; i < strobes.size(); i++) even = even && strobes[i] - strobes[i - 1] == 32;
    ck.expect(even, "strobe period DIV");
    ck.expect(m.reg_read(0x02C) == 0, "no framing error with valids at the latency");
    uint64_t miss = strobes.back() + 32;
    run(2000, [&](uint64_t s) { return s != miss; });
    ck.expect(m.reg_read(0x02C) == 1 && (m.irq_status() & (1u << 6)), "missing valid: one framing error");
    ck.expect(m.samples_pushed() + 1 >= m.sample_index(), "every strobe gives a sample");
  }

  // cycle level: ADC_EN cleared and set keeps the strobes DIV apart, a DIV written meanwhile sets
  // the period after the next strobe
  {
    BgModel m(BgConfig::full());
    m.reset();
    std::vector<uint64_t> strobes;
    auto run = [&](uint64_t upto) {
      while (m.cycle_count() < upto) {
        BgCycleOut o = m.cycle(BgCycleIn());
        if (o.adc_sample) strobes.push_back(m.cycle_count() - 1);
      }
    };
    run(10);
    m.reg_write(0x014, 100);
    m.reg_write(0x010, 1);
    run(40);
    ck.expect(strobes.size() == 1 && strobes[0] == 10, "first strobe at once after ADC_EN");
    m.reg_write(0x010, 0);
    run(41);
    m.reg_write(0x010, 1);
    run(260);
    ck.expect(strobes.size() == 3 && strobes[1] == 110 && strobes[2] == 210,
              "a quick clear and set of ADC_EN keeps the period");
    m.reg_write(0x010, 0);
    run(700);
    m.reg_write(0x010, 1);
    run(710);
    ck.expect(strobes.size() == 4 && strobes[3] == 700, "a strobe at once after a long pause");
    m.reg_write(0x010, 0);
    m.reg_write(0x014, 40);
    run(720);
    m.reg_write(0x010, 1);
    run(900);
    ck.expect(strobes.size() >= 6 && strobes[4] == 800 && strobes[5] == 840,
              "DIV written while ADC_EN is clear: old period up to the next strobe, new one after");
  }

  // cycle level end to end: converter latency over a sample period, token timestamps are the time of
  // day in the strobe cycle of sample floor(G)
  {
    BgModel m(BgConfig::full());
    m.reset();
    const unsigned lat = 45, div = 32;
    std::vector<uint64_t> strobe_cycle;
    std::vector<BgTime> now;
    std::vector<BgJob> tokens;
    m.on_job([&](const BgCorrRsp& r) {
      if (r.job.token) tokens.push_back(r.job);
    });
    auto step = [&]() {
      uint64_t x = m.cycle_count();
      BgCycleIn in;
      for (size_t i = strobe_cycle.size(); i-- > 0;) {
        if (strobe_cycle[i] + lat == x) {
          in.adc_valid = true;
          in.adc_a = int16_t(i * 3);
          break;
        }
        if (strobe_cycle[i] + lat < x) break;
      }
      BgCycleOut o = m.cycle(in);
      now.push_back(o.now);
      if (o.adc_sample) strobe_cycle.push_back(x);
    };
    for (int i = 0; i < 5; i++) step();
    m.reg_write(0x014, div);
    m.reg_write(0x018, lat);
    m.reg_write(0x010, 3);
    SlotSetup c;
    c.gri = 10000;
    c.gri_frac = 0x80000000u;
    c.start = 3000;
    program_slot(m, 5, c, ck);
    m.reg_write(0x1800, 1u << 5);
    ck.expect(m.slot_enabled(5), "slot 5 enabled at cycle level");
    while (m.samples_pushed() < 25000) step();
    ck.expect(tokens.size() == 3, "three tokens, got " + std::to_string(tokens.size()));
    for (const BgJob& t : tokens) {
      bool ok = t.g_int < strobe_cycle.size() && t.ts == now[strobe_cycle[t.g_int]];
      ck.expect(ok, "token timestamp is the time of its strobe cycle, G " + std::to_string(t.g_int));
    }
    ck.expect(m.reg_read(0x02C) == 0, "no framing error");
    uint32_t lo = m.reg_read(0x020);
    ck.expect(lo + 2 >= m.samples_pushed() - 1 && lo <= m.samples_pushed(), "SAMPLE_LO is the last tick");
  }

  // a token handled 128 or more ticks after its own tick (SCHED_EN low across it) finds no timestamp:
  // the token and every window of its group go out lost, the record has group time 0, the lost-data
  // and no-envelope flags and its pulses lost, each window counts in LOST_COUNT and raises
  // LOST_WINDOW, and the next token that hits clears the mark (scheduler section, tick history)
  for (unsigned resume : {3127u, 3128u, 3250u}) {
    BgModel m(BgConfig::full());
    m.reg_write(0x308, 10);
    m.reg_write(0x30C, 1);
    m.reg_write(0x010, 3);
    SlotSetup c;
    c.npulses = 2;
    c.spacing = 1000;
    c.gri = 4000;
    c.gri_frac = 0;
    c.start = 3000;
    program_slot(m, 5, c, ck);
    m.reg_write(0x1800, 1u << 5);
    std::vector<BgCorrRsp> jobs;
    m.on_job([&](const BgCorrRsp& r) { jobs.push_back(r); });
    for (uint64_t n = 0; n < 16000; n++) {
      if (n == 2950) m.reg_write(0x010, 1);
      if (n == resume) m.reg_write(0x010, 3);
      m.adc_sample(0, 0);
    }
    const bool miss = resume >= 3128;
    const std::string at = " (resumed at " + std::to_string(resume) + ")";
    ck.expect(jobs.size() >= 9 && jobs[0].job.token && jobs[3].job.token && jobs[6].job.token,
              "three groups of a token and two windows" + at);
    if (jobs.size() < 9) continue;
    ck.expect(jobs[0].job.lost == miss && (jobs[0].job.ts.ns != 0) != miss, "first token lost when it misses" + at);
    bool windows_ok = true;
    for (int i : {1, 2})
      windows_ok = windows_ok && jobs[i].job.lost == miss && (jobs[i].res == BgRes::kLost) == miss;
    for (int i : {4, 5, 7, 8}) windows_ok = windows_ok && !jobs[i].job.lost && jobs[i].res == BgRes::kOk;
    ck.expect(windows_ok && !jobs[3].job.lost, "windows of the first group lost with it, the next groups timed" + at);
    ck.expect(m.reg_read(0x028) == (miss ? 2u : 0u), "LOST_COUNT counts both windows" + at);
    ck.expect(((m.reg_read(0x200) >> 7) & 1) == miss, "LOST_WINDOW" + at);
    auto& recs = m.records();
    ck.expect(recs.size() >= 2, "records" + at);
    if (recs.size() < 2) continue;
    const BgRecord& r0 = recs[0];
    const uint16_t f = BgRecord::kLostData | BgRecord::kCoast | BgRecord::kStart;
    if (miss)
      ck.expect(r0.time_ns() == 0 && r0.time_sec() == 0 && (r0.flags() & f) == f && r0.lost() == 2 &&
                    r0.accumulated() == 0,
                "record of the untimed group: time 0, flags 6, 7 and 8, two pulses lost" + at);
    else
      ck.expect((r0.time_ns() != 0 || r0.time_sec() != 0) && !(r0.flags() & BgRecord::kLostData) && r0.lost() == 0,
                "record of the timed group" + at);
    ck.expect(recs[1].time_ns() != 0 && !(recs[1].flags() & BgRecord::kLostData) && recs[1].lost() == 0,
              "the next group timed and measured" + at);
  }

  // WINDOW_LATE: a window taken more than 4 beats after its due index is pushed lost. The reference
  // run gives the tick at which the window falls due; a pause from 10 samples before it ends 19 or
  // 20 samples after it, when the newest beat is 4 or 5 past the due index
  {
    auto run = [&](uint64_t from, uint64_t to, std::vector<BgCorrRsp>* jobs, uint32_t* lost) {
      BgModel m(BgConfig::full());
      m.reg_write(0x010, 3);
      SlotSetup c;
      c.npulses = 1;
      c.gri = 4000;
      c.gri_frac = 0;
      c.start = 3000;
      program_slot(m, 6, c, ck);
      m.reg_write(0x1800, 1u << 6);
      std::vector<uint64_t> at;
      m.on_job([&](const BgCorrRsp& r) {
        if (!r.job.token) at.push_back(m.samples_pushed());
        jobs->push_back(r);
      });
      for (uint64_t n = 0; n < 9000; n++) {
        if (n == from) m.reg_write(0x010, 1);
        if (n == to) m.reg_write(0x010, 3);
        m.adc_sample(0, 0);
      }
      *lost = m.reg_read(0x028);
      return at.empty() ? uint64_t(0) : at[0];
    };
    std::vector<BgCorrRsp> ref;
    uint32_t lost = 0;
    const uint64_t due = run(~0ull, ~0ull, &ref, &lost) - 1;  // never paused; the tick of the push
    ck.expect(due > 3000 && lost == 0 && ref.size() >= 2 && ref[1].res == BgRes::kOk, "reference window measured");
    for (uint64_t after : {19u, 20u}) {
      std::vector<BgCorrRsp> jobs;
      const uint64_t pushed = run(due - 10, due + after, &jobs, &lost);
      const bool want_lost = after == 20;
      ck.expect(jobs.size() >= 2 && jobs[1].job.lost == want_lost && (jobs[1].res == BgRes::kLost) == want_lost &&
                    lost == (want_lost ? 1u : 0u) && pushed == due + after + 1,
                "window taken " + std::to_string(after) + " samples after its due tick " +
                    (want_lost ? "lost" : "measured"));
      ck.expect(jobs.size() >= 4 && !jobs[3].job.lost && jobs[3].res == BgRes::kOk, "the next group's window measured");
    }
  }

  // catch-up after a pause: slot 0 (16 pulses at 320) is left with eight intervals more than 128
  // samples overdue, so every window pushed in the ticks it needs to send them is lost, also one of
  // slot 1 (tracking point 255, token 80 samples late) that is not late itself; later windows are
  // measured
  {
    auto run = [&](uint64_t from, uint64_t to, std::vector<BgCorrRsp>* jobs, std::vector<uint64_t>* at) {
      BgModel m(BgConfig::full());
      m.reg_write(0x010, 3);
      SlotSetup a;
      a.npulses = 16;
      a.spacing = 320;
      a.gri = 7000;
      a.gri_frac = 0;
      a.start = 3400;
      program_slot(m, 0, a, ck);
      SlotSetup b;
      b.npulses = 1;
      b.gri = 7000;
      b.gri_frac = 0;
      b.track_pt = 255;
      b.start = 5920;
      program_slot(m, 1, b, ck);
      m.reg_write(0x1800, 3);
      m.on_job([&](const BgCorrRsp& r) {
        jobs->push_back(r);
        at->push_back(m.samples_pushed());
      });
      for (uint64_t n = 0; n < 16000; n++) {
        if (n == from) m.reg_write(0x010, 1);
        if (n == to) m.reg_write(0x010, 3);
        m.adc_sample(0, 0);
      }
    };
    std::vector<BgCorrRsp> ref, jobs;
    std::vector<uint64_t> ref_at, at;
    run(~0ull, ~0ull, &ref, &ref_at);
    uint64_t due1 = 0;
    for (size_t i = 0; i < ref.size(); i++)
      if (!ref[i].job.token && ref[i].job.slot == 1 && !due1) due1 = ref_at[i];
    const uint64_t resume = due1;  // slot 1's window falls due on the resume tick
    run(3500, resume, &jobs, &at);
    bool b_lost = false, b_next_ok = false, a_later_ok = false, a_early_lost = true;
    unsigned b_windows = 0;
    for (size_t i = 0; i < jobs.size(); i++) {
      const BgJob& j = jobs[i].job;
      if (j.token) continue;
      if (j.slot == 1 && b_windows++ == 0) b_lost = j.lost && at[i] <= resume + 2;
      else if (j.slot == 1) b_next_ok = !j.lost && jobs[i].res == BgRes::kOk;
      if (j.slot == 0 && j.seq == 0 && at[i] <= resume + 6) a_early_lost = a_early_lost && j.lost;
      if (j.slot == 0 && j.seq == 0 && j.pulse == 15) a_later_ok = !j.lost && jobs[i].res == BgRes::kOk;
    }
    ck.expect(due1 > 3500 + 400, "slot 1's window falls due well after the pause begins");
    ck.expect(b_lost, "slot 1's window, on time, pushed lost while slot 0 catches up");
    ck.expect(a_early_lost, "slot 0's windows pushed in the catch-up lost");
    ck.expect(a_later_ok && b_next_ok, "windows after the catch-up measured");
  }

  // commits of an enabled slot at its advance (scheduler section, commit outcomes)
  {
    BgModel m(BgConfig::full());
    m.reg_write(0x010, 3);
    SlotSetup c;
    c.gri = 10000;
    c.gri_frac = 0;
    c.start = 3000;
    program_slot(m, 2, c, ck);
    m.reg_write(0x1800, 1u << 2);
    struct Tok {
      uint64_t g;
      uint16_t seq;
      bool parity, start;
    };
    std::vector<Tok> toks;
    unsigned windows = 0, bad_windows = 0;
    m.on_job([&](const BgCorrRsp& r) {
      if (r.job.token) {
        toks.push_back({r.job.g_int, r.job.seq, r.job.parity, r.job.start});
        return;
      }
      windows++;
      BgWindow w = bg_window_place(r.job.g_int, r.job.g_frac, r.job.pulse, 1000, 30, 880);
      uint16_t code = r.job.parity ? 0x005A : 0x00A5;
      if (uint32_t(w.m0) != r.job.m0 || w.sub != r.job.sub || r.job.last != (r.job.pulse == 7) ||
          r.job.code_neg != bool((code >> r.job.pulse) & 1) || r.res != BgRes::kOk)
        bad_windows++;
    });
    for (uint64_t n = 0; n < 90000; n++) {
      if (n == 14000) {
        m.reg_write(0x1000 + 64 * 2 + 16, 12000);
        m.reg_write(0x1800, 1u << 2);
      }
      if (n == 40000) {
        ck.expect(m.reg_read(0x1800) == 0, "pending bit cleared at the advance");
        m.reg_write(0x1000 + 64 * 2 + 4, 60000);
        m.reg_write(0x1000 + 64 * 2, 3 | (8u << 16));
        m.reg_write(0x1800, 1u << 2);
        ck.expect(m.reg_write(0x1000 + 64 * 2 + 4, 1) == 2, "shadow write refused while the commit is pending");
      }
      if (n == 61000) {
        // a disabling commit is checked too: zero pulses per group is refused
        m.reg_write(0x1000 + 64 * 2, 0);
        m.reg_write(0x1800, 1u << 2);
      }
      if (n == 75000) {
        ck.expect((m.reg_read(0x218) >> 2) & 1, "disabling commit with zero pulses refused");
        m.reg_write(0x218, 1u << 2);
        m.reg_write(0x1000 + 64 * 2, 8u << 16);
        m.reg_write(0x1800, 1u << 2);
      }
      m.adc_sample(0, 0);
    }
    const uint64_t want_g[] = {3000, 13000, 23000, 35000, 60000, 72000};
    ck.expect(toks.size() == 6, "six groups before the disabling commit, got " + std::to_string(toks.size()));
    for (size_t i = 0; i < toks.size() && i < 6; i++) {
      ck.expect(toks[i].g == want_g[i], "token " + std::to_string(i) + " at G " + std::to_string(toks[i].g));
      ck.expect(toks[i].seq == i, "token sequence");
    }
    if (toks.size() >= 5) {
      ck.expect(toks[4].start && !toks[3].start && toks[0].start, "start bit on the enabling and restarting groups");
      ck.expect(!toks[4].parity && toks[3].parity, "restart begins with an A group");
    }
    ck.expect(windows == 48 && bad_windows == 0, "windows: " + std::to_string(windows) + ", wrong " + std::to_string(bad_windows));
    ck.expect(!m.slot_enabled(2) && m.reg_read(0x1804) == 0, "slot disabled by its commit");
  }

  // commit requests around the advance tick (sample level): before it taken there, right after it
  // open (resolver decides), later the next advance
  for (int mode = 0; mode < 4; mode++) {
    BgModel m(BgConfig::full());
    m.reg_write(0x010, 3);
    SlotSetup c;
    c.gri = 10000;
    c.gri_frac = 0;
    c.start = 3000;
    program_slot(m, 4, c, ck);
    m.reg_write(0x1800, 1u << 4);
    std::vector<uint64_t> tok;
    m.on_job([&](const BgCorrRsp& r) {
      if (r.job.token) tok.push_back(r.job.g_int);
    });
    int asked = 0;
    m.set_commit_resolver([&](unsigned, uint64_t) {
      asked++;
      return mode == 2;
    });
    const uint64_t adv = 3000 + 10000 - 768;  // advance of group 0 at tick 12232
    ck.expect(m.next_commit_point(4) == adv, "next commit point " + std::to_string(m.next_commit_point(4)));
    // request written after the tick of sample `at - 1`
    const uint64_t at = mode == 0 ? adv : (mode == 1 || mode == 2) ? adv + 1 : adv + 2;
    for (uint64_t n = 0; n < 40000; n++) {
      if (n == at) {
        m.reg_write(0x1000 + 64 * 4 + 16, 12000);
        m.reg_write(0x1800, 1u << 4);
      }
      m.adc_sample(0, 0);
    }
    bool now = mode == 0 || mode == 2;
    // taken at the first advance: G 13000, 25000; else 13000, 23000, 35000
    std::vector<uint64_t> want = now ? std::vector<uint64_t>{3000, 13000, 25000, 37000}
                                     : std::vector<uint64_t>{3000, 13000, 23000, 35000};
    ck.expect(tok == want, "commit near the advance, case " + std::to_string(mode));
    ck.expect(asked == ((mode == 1 || mode == 2) ? 1 : 0), "resolver asked only in the open window");
  }

  // tracking convergence on a synthesized pulse train (sample level)
  {
    BgModel m(BgConfig::full());
    m.reg_write(0x010, 3);
    SlotSetup c;
    const double g_true0 = 5000.3;
    c.start = 5001;
    c.start_frac = 0x99999999u;  // 5001.6, so 1.3 samples late
    program_slot(m, 0, c, ck);
    ck.expect(m.reg_write(0x1800, 1) == 0 && m.slot_enabled(0), "slot 0 enabled");

    std::mt19937_64 rng(7);
    std::normal_distribution<double> noise(0.0, 30.0);
    const double gri = c.gri + c.gri_frac / 4294967296.0;
    const int groups = 160;
    const uint64_t nsamples = uint64_t(g_true0 + gri * groups);
    double worst_late = 0;
    int seen = 0;
    for (uint64_t n = 0; n < nsamples; n++) {
      // group k and pulse p whose envelope covers n
      double v = 0;
      long k = long(std::floor((double(n) - g_true0 + 400) / gri));
      if (k >= 0) {
        double gk = g_true0 + gri * double(k);
        for (unsigned p = 0; p < c.npulses; p++) {
          double tp = gk + double(p) * c.spacing;
          double tau = double(n) - (tp - c.track_pt);
          if (tau <= 0 || tau > 400) continue;
          bool neg = (((k & 1) ? c.code_b : c.code_a) >> p) & 1;
          v += (neg ? -1.0 : 1.0) * 8000.0 * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
        }
      }
      v += noise(rng);
      m.adc_sample(int16_t(std::lround(v)), 0);

      uint64_t gi;
      uint32_t gf;
      uint16_t seq;
      if (m.slot_time(0, &gi, &gf, &seq) && seq >= 140 && n == gi) {
        double g = double(gi) + gf / 4294967296.0;
        double want = g_true0 + gri * double(seq);
        worst_late = std::max(worst_late, std::fabs(g - want));
        seen++;
      }
    }
    ck.expect(seen >= 20, "groups 140 and later seen: " + std::to_string(seen));
    ck.expect(worst_late < 0.02, "carrier loop pulls G onto the true slot time within 0.02 samples, worst " +
                                      std::to_string(worst_late));
    for (const auto& e : m.errors()) ck.expect(false, "model error: " + e);
  }
  return ck.finish();
}
