// Accuracy targets: several slots share one short GRI without colliding
#include "tests.h"

using namespace bgtb;
using namespace bgreg;

namespace bgtest {

struct Trial {
  SlotCfg slot;
  size_t station = 0;
  std::vector<double> err_ns;  // carrier TOA error per record, in group order
  std::vector<unsigned> group;
};

struct TrialSpec {
  double toa_part = 0;  // slot start within its 2,800-sample place, samples
  double offset = 0;    // true TOA minus the slot start, samples
  std::vector<bgsynth::SkyWave> sky;
};

// Amplitude that puts the noise of a given per-pulse SNR at about 6,000 LSB, so that signal plus
// noise stays inside 16 bits at any SNR (45 degree bearing)
static double amplitude_for(double snr_db) {
  double snr = snr_db > 100 ? 10.0 : snr_db;
  return 6000.0 * std::sqrt(0.04) * std::sqrt(2.0) * std::pow(10.0, snr / 20.0) / std::cos(bgsynth::kPi / 4);
}

// Programs one slot per spec, 2,800 samples apart on one GRI, each tracking its own synthesized
// station; runs until every slot has `groups` records and fills each trial's errors
static void run_trials(Env& env, const Args& args, std::vector<Trial>& trials,
                       const std::vector<TrialSpec>& spec, double snr_db, unsigned groups,
                       uint64_t seed, std::vector<std::vector<BgRecord>>* recs = nullptr) {
  (void)args;
  const unsigned n = unsigned(spec.size());
  const uint32_t gri = 2800 * std::max(2u, n);
  env.reset();
  bring_up(env, 32, 3);
  bgsynth::Synth syn(seed);
  uint64_t base = start_ahead(env, 6000);
  base -= base % 10;
  trials.assign(n, Trial());
  if (recs) recs->assign(n, {});
  env.sb().single_slot = n == 1;
  double amp = amplitude_for(snr_db);
  for (unsigned i = 0; i < n; i++) {
    Trial& t = trials[i];
    t.slot.slot = i;
    t.slot.station = i + 1;
    t.slot.gri = gri;
    t.slot.spacing = 320;
    t.slot.pulses = 8;
    double start = double(base) + 2800.0 * i + spec[i].toa_part;
    t.slot.start = uint64_t(std::floor(start));
    t.slot.start_frac = uint32_t(std::llround((start - std::floor(start)) * 4294967296.0) & 0xFFFFFFFF);
    bgsynth::Station st = station_for(t.slot, amp);
    st.first_toa = start + spec[i].offset;
    st.sky = spec[i].sky;
    t.station = syn.add(st);
    write_template(env, i, slot_template(t.slot.track_pt));
    write_slot(env, t.slot, true);
    env.sb().expect[i] = SlotExpect{8, 0, false};
  }
  if (snr_db < 100) syn.set_snr(0, snr_db);
  env.adc().source = [&syn](uint64_t k, int16_t* a, int16_t* b) { syn.sample(k, a, b); };
  commit(env, (n == 32) ? 0xFFFFFFFFu : ((1u << n) - 1));
  env.sb().on_record = [&](const BgRecord& r, uint64_t) {
    if (r.type() != 1 || r.slot() >= n) return;
    Trial& t = trials[r.slot()];
    const bgsynth::Station& st = syn.station(t.station);
    uint64_t g = record_start(r, env.strobes());
    int64_t k = int64_t(std::llround((double(g) - st.first_toa) / st.gri));
    double truth;
    if (!sample_time_ns(env, st.toa(k), &truth)) return;
    t.err_ns.push_back(record_ctoa_ns(r) - truth);
    t.group.push_back(unsigned(t.err_ns.size()));
    if (recs) (*recs)[r.slot()].push_back(r);
  };
  env.run_until(
      [&]() {
        for (auto& t : trials)
          if (t.err_ns.size() < groups) return false;
        return true;
      },
      uint64_t(gri) * 32 * (groups + 6), "records of every trial");
  env.sb().on_record = nullptr;
  env.adc().source = nullptr;
  printf("clipped samples: %llu\n", (unsigned long long)syn.clipped());
}

// Split runs. A target is a number of runs; TEST_partN does run N - 1 alone and prints one TRIAL
// line per trial, and TEST +combine+DIR reads the TRIAL lines of every part's log in DIR and applies
// the target's criterion over all trials. TEST alone does every run and applies it too. The trials
// of a run do not depend on which runs go before it, so the three ways give the same trials.
struct TrialRow {
  std::string id;
  std::vector<double> v;
};

struct TargetPlan {
  unsigned first = 0, last = 0;  // runs simulated here
  bool judge = false;             // criterion applied here
};

static TargetPlan plan_runs(const Args& args, unsigned runs) {
  TargetPlan p;
  if (!args.combine.empty()) {
    p.judge = true;
  } else if (args.part) {
    if (args.part > runs) throw std::runtime_error("part beyond the target's runs");
    p.first = args.part - 1;
    p.last = args.part;
  } else {
    p.last = runs;
    p.judge = true;
  }
  return p;
}

static void print_row(const std::string& target, const TrialRow& row) {
  printf("TRIAL %s %s", target.c_str(), row.id.c_str());
  for (double x : row.v) printf(" %.17g", x);
  printf("\n");
}

// Every part must have passed; its TRIAL lines are taken, each trial once
static void read_parts(Env& env, const Args& args, unsigned parts, std::vector<TrialRow>* rows) {
  std::set<std::string> seen;
  for (unsigned k = 1; k <= parts; k++) {
    std::string part = args.test + "_part" + std::to_string(k);
    std::string path = args.combine + "/" + part + "/log.txt";
    FILE* f = fopen(path.c_str(), "r");
    if (!f) {
      env.chk().fail(0, "combine", "no log of " + part + " at " + path);
      continue;
    }
    bool passed = false;
    char line[8192];
    std::string tag = "TRIAL " + args.test + " ";
    while (fgets(line, sizeof line, f)) {
      std::string s(line);
      while (!s.empty() && (s.back() == '\n' || s.back() == '\r')) s.pop_back();
      if (s == "PASS " + part) passed = true;
      if (s.compare(0, tag.size(), tag) != 0) continue;
      TrialRow row;
      const char* p = s.c_str() + tag.size();
      const char* sp = strchr(p, ' ');
      row.id = sp ? std::string(p, sp) : std::string(p);
      while (sp && *sp) {
        char* end;
        double x = strtod(sp, &end);
        if (end == sp) break;
        row.v.push_back(x);
        sp = end;
      }
      if (!seen.insert(row.id).second) {
        env.chk().fail(0, "combine", "trial " + row.id + " reported twice");
        continue;
      }
      rows->push_back(row);
    }
    fclose(f);
    if (!passed) env.chk().fail(0, "combine", part + " did not pass");
  }
}


BG_TEST(target_toa_rms, 4000000000ull) {
  unsigned runs = unsigned(args.opt("runs", 4));
  unsigned per_run = unsigned(args.opt("slots", 4));
  unsigned settle = unsigned(args.opt("settle", 64));
  unsigned measure = unsigned(args.opt("measure", 32));
  TargetPlan plan = plan_runs(args, runs);
  std::vector<TrialRow> rows;
  Rng rng(args.seed);
  for (unsigned r = 0; r < runs; r++) {
    std::vector<TrialSpec> spec(per_run);
    for (unsigned i = 0; i < per_run; i++) {
      // carrier phase and fractional delay spread over the trials, initial error up to 1.5 us
      unsigned k = r * per_run + i;
      spec[i].toa_part = double(k % 10) + 0.25 * ((k / 10) % 4) + 0.125 * (k % 2);
      spec[i].offset = (rng.uniform() - 0.5) * 3.0;
    }
    if (r < plan.first || r >= plan.last) continue;
    std::vector<Trial> trials;
    run_trials(env, args, trials, spec, 10.0, settle + measure, args.seed * 100 + r);
    for (unsigned i = 0; i < trials.size(); i++) {
      const Trial& t = trials[i];
      if (t.err_ns.size() < settle + measure) continue;
      TrialRow row;
      row.id = std::to_string(r) + "." + std::to_string(i);
      for (unsigned g = settle - 1; g < settle + measure; g++) row.v.push_back(t.err_ns[g]);
      print_row(args.test, row);
      rows.push_back(row);
    }
    if (!env.chk().ok()) break;
  }
  if (!plan.judge) {
    expect(env, rows.size() == size_t(plan.last - plan.first) * per_run, "every trial of the part measured");
    return;
  }
  if (!args.combine.empty()) read_parts(env, args, runs, &rows);
  Stats at64, pooled;
  for (auto& row : rows) {
    if (row.v.size() != 1 + measure) {
      env.chk().fail(env.cycle(), "combine", "trial " + row.id + " has the wrong number of groups");
      continue;
    }
    at64.add(row.v[0]);
    for (unsigned g = 1; g <= measure; g++) pooled.add(row.v[g]);
  }
  printf("target_toa_rms: %zu trials, error at group %u: RMS %.1f ns mean %.1f ns\n", at64.n(),
         settle, at64.rms(), at64.mean());
  printf("target_toa_rms: groups %u to %u pooled: RMS %.1f ns mean %.1f ns (%zu records)\n", settle,
         settle + measure - 1, pooled.rms(), pooled.mean(), pooled.n());
  expect(env, at64.n() == size_t(runs) * per_run, "every trial measured");
  expect(env, pooled.rms() <= 40.0, "carrier TOA RMS error at most 40 ns");
}

BG_TEST(target_toa_bias, 4000000000ull) {
  // every carrier phase (10 sample positions in a cycle) times four fractional delays, no noise
  const unsigned per_run = 8;
  unsigned groups = unsigned(args.opt("groups", 24));
  std::vector<double> combos;
  for (int p = 0; p < 10; p++)
    for (int f = 0; f < 4; f++) combos.push_back(p + 0.25 * f + 0.0625);
  unsigned runs = unsigned((combos.size() + per_run - 1) / per_run);
  TargetPlan plan = plan_runs(args, runs);
  std::vector<TrialRow> rows;
  for (unsigned r = plan.first; r < plan.last; r++) {
    size_t c0 = size_t(r) * per_run;
    std::vector<TrialSpec> spec;
    std::vector<double> part;
    for (size_t i = c0; i < std::min(combos.size(), c0 + per_run); i++) {
      spec.push_back(TrialSpec());
      spec.back().toa_part = combos[i];
      part.push_back(combos[i]);
    }
    std::vector<Trial> trials;
    run_trials(env, args, trials, spec, 1e9, groups, args.seed);
    for (size_t i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < groups) continue;
      Stats b;
      for (unsigned g = groups / 2; g < groups; g++) b.add(trials[i].err_ns[g]);
      TrialRow row;
      row.id = std::to_string(c0 + i);
      row.v = {part[i], b.mean()};
      print_row(args.test, row);
      rows.push_back(row);
    }
    if (!env.chk().ok()) break;
  }
  if (!plan.judge) {
    size_t want = std::min(combos.size(), size_t(plan.last) * per_run) - size_t(plan.first) * per_run;
    expect(env, rows.size() == want, "every combination of the part measured");
    return;
  }
  if (!args.combine.empty()) read_parts(env, args, runs, &rows);
  double worst = 0, worst_at = 0;
  size_t n = 0;
  for (auto& row : rows) {
    if (row.v.size() != 2) {
      env.chk().fail(env.cycle(), "combine", "trial " + row.id + " is malformed");
      continue;
    }
    n++;
    printf("target_toa_bias: TOA part %.4f samples: bias %.2f ns\n", row.v[0], row.v[1]);
    if (std::fabs(row.v[1]) >= worst) {
      worst = std::fabs(row.v[1]);
      worst_at = row.v[0];
    }
  }
  printf("target_toa_bias: %zu combinations, worst |bias| %.2f ns at %.4f samples\n", n, worst,
         worst_at);
  expect(env, n == combos.size(), "every combination measured");
  expect(env, worst <= 5.0, "carrier TOA bias at most 5 ns");
}

// Cycle identification: 0 dB per pulse, a sky wave inside the leading edge (10 to 65 samples late),
// 16-group ECD filter, slots started up to one carrier cycle off the true TOA
BG_TEST(target_cycle_id, 4000000000ull) {
  unsigned runs = unsigned(args.opt("runs", 5));
  unsigned per_run = unsigned(args.opt("slots", 10));
  unsigned groups = unsigned(args.opt("groups", 48));
  TargetPlan plan = plan_runs(args, runs);
  std::vector<TrialRow> rows;
  Rng rng(args.seed);
  for (unsigned r = 0; r < runs; r++) {
    std::vector<TrialSpec> spec(per_run);
    for (unsigned i = 0; i < per_run; i++) {
      spec[i].toa_part = double(rng.range(0, 9)) + rng.uniform();
      spec[i].offset = 10.0 * (double(rng.range(0, 2)) - 1.0);
      // sky wave anywhere across the leading edge, 10 to 65 samples after the ground wave
      double delay = 10.0 + 55.0 * rng.uniform();
      spec[i].sky.push_back({delay, 0.5, 2 * bgsynth::kPi * rng.uniform()});
    }
    if (r < plan.first || r >= plan.last) continue;
    std::vector<Trial> trials;
    std::vector<std::vector<BgRecord>> recs;
    run_trials(env, args, trials, spec, 0.0, groups, args.seed * 1000 + r, &recs);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < groups || recs[i].size() < groups) continue;
      // the synthesized ground wave has an ECD of 0; the record's ECD is in 0.25 ns
      TrialRow row;
      row.id = std::to_string(r) + "." + std::to_string(i);
      row.v = {-spec[i].offset, trials[i].err_ns[groups - 1], recs[i][groups - 1].ecd() * 0.25,
               double(recs[i][groups - 1].cycle())};
      print_row(args.test, row);
      rows.push_back(row);
    }
    if (!env.chk().ok()) break;
  }
  if (!plan.judge) {
    expect(env, rows.size() == size_t(plan.last - plan.first) * per_run, "every trial of the part measured");
    return;
  }
  if (!args.combine.empty()) read_parts(env, args, runs, &rows);
  unsigned correct = 0, total = 0;
  Stats ecd_err;
  for (auto& row : rows) {
    if (row.v.size() != 4) {
      env.chk().fail(env.cycle(), "combine", "trial " + row.id + " is malformed");
      continue;
    }
    total++;
    bool ok = std::fabs(row.v[1]) < 5000;
    correct += ok;
    ecd_err.add(row.v[2]);
    printf("target_cycle_id: trial %s start %+.0f samples: TOA error %.0f ns, ECD %.0f ns, cycle %d, "
           "%s\n", row.id.c_str(), row.v[0], row.v[1], row.v[2], int(row.v[3]),
           ok ? "right cycle" : "WRONG CYCLE");
  }
  printf("target_cycle_id: %u of %u trials on the right cycle after %u groups; ECD RMS %.0f ns, "
         "mean %.0f ns\n", correct, total, groups, ecd_err.rms(), ecd_err.mean());
  expect(env, total == runs * per_run, "every trial measured");
  expect(env, correct * 50 >= 49 * total, "right cycle in at least 49 of 50 trials");
  expect(env, ecd_err.rms() <= 600.0, "ECD RMS error at most 0.6 us");
}

// Acquisition: correct code set and offset in at least 45 of 50 trials at -6 dB per pulse within 16
// folds (the trials are in tests_acq.cpp)
void acq_trials(Env& env, const Args& args, unsigned part, std::vector<std::vector<double>>* rows);

BG_TEST(target_acq, 4000000000ull) {
  const unsigned runs = 10, per_run = 5;
  TargetPlan plan = plan_runs(args, runs);
  std::vector<TrialRow> rows;
  for (unsigned r = plan.first; r < plan.last; r++) {
    std::vector<std::vector<double>> got;
    acq_trials(env, args, r, &got);
    for (auto& v : got) {
      TrialRow row;
      row.id = std::to_string(unsigned(v[0]));
      row.v.assign(v.begin() + 1, v.end());
      print_row(args.test, row);
      rows.push_back(row);
    }
    if (!env.chk().ok()) break;
  }
  if (!plan.judge) {
    expect(env, rows.size() == size_t(plan.last - plan.first) * per_run, "every trial of the part measured");
    return;
  }
  if (!args.combine.empty()) read_parts(env, args, runs, &rows);
  unsigned correct = 0, total = 0;
  for (auto& row : rows) {
    if (row.v.size() != 7) {
      env.chk().fail(env.cycle(), "combine", "trial " + row.id + " is malformed");
      continue;
    }
    total++;
    // code set, code set found, true offset, offset found, valid, GRI, pass
    double lc = std::ceil(row.v[5] / 8);
    bool offset_ok = std::fabs(std::remainder(row.v[3] - row.v[2], lc)) <= 1.0;
    bool ok = row.v[4] != 0 && row.v[0] == row.v[1] && offset_ok;
    correct += ok;
    printf("target_acq: trial %s GRI %.0f: code set %.0f found %.0f, offset %.2f found %.0f, %s\n",
           row.id.c_str(), row.v[5], row.v[0], row.v[1], row.v[2], row.v[3], ok ? "right" : "WRONG");
  }
  printf("target_acq: %u of %u trials with the right code set and offset\n", correct, total);
  expect(env, total == runs * per_run, "every trial measured");
  expect(env, correct * 50 >= 45 * total && total > 0, "right code set and offset in at least 45 of 50 trials");
}

}  // namespace bgtest
