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
  std::vector<bool> adaptive;
};

// Nulling scene of a target run: the E antenna at gain 1 and phase psi with receiver noise like the
// loops', WEIGHT2 zero or adding it in phase, NULL set on every slot, nulling in RUN at the unit's test
// settings (B 10, A 1, L 8, DEN_E 16, K 1, MIN 128, gate off) unless the target sets others, and
// band noise `inr_db` above the receiver noise from `separation` off the stations' bearing. The
// stations and the noise are scaled down together, so the per-pulse SNR stays.
struct NullScene {
  double psi = 0;
  double separation = 0;
  double inr_db = 0;
  double scale = 0.1;  // of the stations' amplitude, so that the interferer stays inside 16 bits
  bool e_weight = false;  // WEIGHT2 adds the E channel in phase; otherwise zero
  double cw_hz = 0;       // a CW tone `inr_db` above the stations' peak in place of the band noise
  unsigned block = 10, smooth = 1, load = 8, avg = 1;
  uint32_t gate = 0;      // NULL_GATE word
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
                       uint64_t seed, std::vector<std::vector<BgRecord>>* recs = nullptr,
                       const NullScene* scene = nullptr) {
  (void)args;
  const unsigned n = unsigned(spec.size());
  const uint32_t gri = 2800 * std::max(2u, n);
  env.reset();
  bring_up(env, 32, 3);
  bgsynth::Synth syn(seed);
  if (scene) {
    env.write(kNullBlock, scene->block | (scene->smooth << kNullBlockAShift), 0);
    env.write(kNullLoad, scene->load | (16u << kNullLoadDenEShift), 0);
    env.write(kNullAvg, scene->avg, 0);
    env.write(kNullMin, 128, 0);
    env.write(kNullGate, scene->gate, 0);
    env.write(kNullMode, kNullRun, 0);
    syn.set_e_antenna(1.0, scene->psi);
  }
  uint64_t base = start_ahead(env, 6000);
  base -= base % 10;
  trials.assign(n, Trial());
  if (recs) recs->assign(n, {});
  env.sb().single_slot = n == 1;
  double amp = amplitude_for(snr_db) * (scene ? scene->scale : 1.0);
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
    if (scene) {
      t.slot.null = true;
      if (scene->e_weight) t.slot.weight2 = q15_pair(0.999 * std::cos(scene->psi), -0.999 * std::sin(scene->psi));
      write_slot_e(env, t.slot, true);
    } else {
      write_slot(env, t.slot, true);
    }
    env.sb().expect[i] = SlotExpect{8, 0, false};
  }
  if (snr_db < 100) syn.set_snr(0, snr_db);
  if (scene) {
    double sigma = syn.noise_sigma(0);
    syn.set_noise(sigma, syn.noise_sigma(1), sigma);
    if (scene->cw_hz > 0) {
      bgsynth::CwTone cw;
      cw.freq_hz = scene->cw_hz;
      cw.amplitude = amp * std::pow(10.0, scene->inr_db / 20);
      cw.bearing = trials[0].slot.bearing + scene->separation;
      syn.add(cw);
    } else {
      bgsynth::BandNoise band;
      band.bearing = trials[0].slot.bearing + scene->separation;
      band.rms = sigma * std::sqrt(std::pow(10.0, scene->inr_db / 10) * band.bandwidth_hz / 500000.0);
      syn.add(band);
    }
    env.adc().source = [&syn](uint64_t k, int16_t* a, int16_t* b, int16_t* e) { syn.sample(k, a, b, e); };
  } else {
    env.adc().source = [&syn](uint64_t k, int16_t* a, int16_t* b, int16_t*) { syn.sample(k, a, b); };
  }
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
    t.adaptive.push_back((r.flags() & kRecFlagAdaptive) != 0);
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

// Runs of a list cut into `parts` consecutive pieces of nearly equal length
static std::vector<unsigned> piece(const std::vector<unsigned>& all, unsigned parts, unsigned k) {
  std::vector<unsigned> out;
  size_t n = all.size();
  for (size_t i = n * k / parts; i < n * (k + 1) / parts; i++) out.push_back(all[i]);
  return out;
}

static std::vector<unsigned> every_run(const TargetDef& def) {
  std::vector<unsigned> all;
  for (unsigned r = 0; r * def.per_run < def.trials; r++) all.push_back(r);
  return all;
}

static std::string row_values(const TargetRow& row) {
  std::string text;
  char buf[40];
  for (double x : row.v) {
    snprintf(buf, sizeof buf, " %.17g", x);
    text += buf;
  }
  return text;
}

// TRIAL rows of one mode from the logs of parts that must all have passed; each trial once
static void read_rows(Env& env, const Args& args, const std::string& suffix, unsigned parts,
                      bool rtl, size_t values, std::map<unsigned, TargetRow>* rows) {
  const std::string tag = "TRIAL " + args.test + (rtl ? " rtl " : " model ");
  for (unsigned k = 1; k <= parts; k++) {
    std::string part = args.test + suffix + std::to_string(k);
    std::string path = args.combine + "/" + part + "/log.txt";
    FILE* f = fopen(path.c_str(), "r");
    if (!f) {
      env.chk().fail(0, "combine", "no log of " + part + " at " + path);
      continue;
    }
    bool passed = false, said = false;
    char line[8192];
    while (fgets(line, sizeof line, f)) {
      std::string s(line);
      while (!s.empty() && (s.back() == '\n' || s.back() == '\r')) s.pop_back();
      if (s == "PASS " + part) passed = true;
      if (s.compare(0, 11, "model only:") == 0) said = true;
      if (s.compare(0, 6, "TRIAL ") != 0) continue;
      if (s.compare(0, tag.size(), tag) != 0) {
        env.chk().fail(0, "combine", part + ": row of another target or mode: " + s);
        continue;
      }
      TargetRow row;
      const char* p = s.c_str() + tag.size();
      char* end;
      row.trial = unsigned(strtoul(p, &end, 10));
      if (end == p) {
        env.chk().fail(0, "combine", part + ": unreadable row: " + s);
        continue;
      }
      row.text = end;
      p = end;
      while (*p) {
        double x = strtod(p, &end);
        if (end == p) break;
        row.v.push_back(x);
        p = end;
      }
      if (*p || row.v.size() != values) {
        env.chk().fail(0, "combine", part + ": malformed row: " + s);
        continue;
      }
      if (!rows->emplace(row.trial, row).second)
        env.chk().fail(0, "combine", part + ": trial " + std::to_string(row.trial) + " reported twice");
    }
    fclose(f);
    if (!passed) env.chk().fail(0, "combine", part + " did not pass");
    if (said == rtl) env.chk().fail(0, "combine", part + (rtl ? " ran without the block" : " ran on the block"));
  }
}

// Trials of run r that the block takes in make test
static unsigned subset_take(const TargetDef& def, unsigned r) {
  for (size_t i = 0; i < def.subset.size() && i < def.subset_first.size(); i++)
    if (def.subset[i] == r) return std::min(def.per_run, def.subset_first[i]);
  return def.per_run;
}

static void expect_trials(Env& env, const TargetDef& def, const std::vector<unsigned>& runs,
                          const std::map<unsigned, TargetRow>& rows, const char* what, bool cut = false) {
  size_t want = 0;
  for (unsigned r : runs) {
    unsigned end = std::min(def.trials, r * def.per_run + (cut ? subset_take(def, r) : def.per_run));
    for (unsigned t = r * def.per_run; t < end; t++) {
      want++;
      if (!rows.count(t)) env.chk().fail(0, "combine", std::string(what) + ": no row of trial " + std::to_string(t));
    }
  }
  if (rows.size() != want)
    env.chk().fail(0, "combine", std::string(what) + ": " + std::to_string(rows.size()) + " rows, " +
                                     std::to_string(want) + " trials");
}

// Rows from the block against the model-only rows of the same trials, character for character
static void compare_rows(Env& env, const std::map<unsigned, TargetRow>& rtl,
                         const std::map<unsigned, TargetRow>& model) {
  unsigned same = 0;
  for (auto& e : rtl) {
    auto m = model.find(e.first);
    if (m == model.end()) {
      env.chk().fail(0, "combine", "trial " + std::to_string(e.first) + " has no model-only row");
    } else if (m->second.text != e.second.text) {
      env.chk().fail(0, "combine", "trial " + std::to_string(e.first) + ": block" + e.second.text +
                                       ", model only" + m->second.text);
    } else {
      same++;
    }
  }
  printf("combine: %u of %zu rows from the block equal the model-only rows\n", same, rtl.size());
}

void run_target(Env& env, const Args& args, const TargetDef& def) {
  const std::vector<unsigned> all = every_run(def);
  std::vector<unsigned> runs;
  bool need_rtl = false, need_model = false;
  if (args.kind == "model") {
    if (args.part < 1 || args.part > def.model_parts) throw std::runtime_error("no such model-only part");
    runs = piece(all, def.model_parts, args.part - 1);
    need_model = true;
  } else if (args.kind == "rtl") {
    if (args.part < 1 || args.part > def.subset_parts) throw std::runtime_error("no such subset part");
    runs = piece(def.subset, def.subset_parts, args.part - 1);
    need_rtl = true;
  } else if (args.kind == "part") {
    if (args.part < 1 || args.part > def.full_parts) throw std::runtime_error("no such part");
    runs = piece(all, def.full_parts, args.part - 1);
    need_rtl = true;
  } else if (args.kind == "all" && args.combine.empty()) {
    throw std::runtime_error("the full combining step needs +combine+");
  } else if (args.combine.empty()) {
    runs = all;
  }
  if (need_rtl && !env.rtl()) throw std::runtime_error("this part runs on the block, not with +model_only");
  if (need_model && env.rtl()) throw std::runtime_error("this part needs +model_only");

  std::map<unsigned, TargetRow> here;
  for (unsigned r : runs) {
    std::vector<TargetRow> rows;
    unsigned take = args.kind == "rtl" ? subset_take(def, r) : def.per_run;
    if (take < def.per_run) {
      if (!def.simulate_first) throw std::runtime_error("a subset run cut short needs simulate_first");
      def.simulate_first(r, take, &rows);
    } else {
      def.simulate(r, &rows);
    }
    for (auto& row : rows) {
      TargetRow kept = row;
      kept.text = row_values(row);
      printf("TRIAL %s %s %u%s\n", args.test.c_str(), env.rtl() ? "rtl" : "model", row.trial,
             kept.text.c_str());
      here[row.trial] = kept;
    }
    if (!env.chk().ok()) break;
  }
  if (need_rtl || need_model) {
    expect_trials(env, def, runs, here, "this part", args.kind == "rtl");
    return;
  }

  std::map<unsigned, TargetRow> judged;
  if (args.combine.empty()) {
    expect_trials(env, def, all, here, "every run");
    judged = here;
  } else {
    std::map<unsigned, TargetRow> model, rtl;
    read_rows(env, args, "_model", def.model_parts, false, def.values, &model);
    expect_trials(env, def, all, model, "model only");
    if (args.kind == "all") {
      read_rows(env, args, "_part", def.full_parts, true, def.values, &rtl);
      expect_trials(env, def, all, rtl, "on the block");
      compare_rows(env, rtl, model);
      judged = rtl;
    } else {
      read_rows(env, args, "_rtl", def.subset_parts, true, def.values, &rtl);
      expect_trials(env, def, def.subset, rtl, "subset on the block", true);
      compare_rows(env, rtl, model);
      judged = model;
    }
  }
  std::vector<TargetRow> rows;
  for (auto& e : judged) rows.push_back(e.second);
  def.judge(rows);
}

// Trials side by side, two to a run on a GRI of 5,600 samples, so that a run of the named subset is
// short on the block. The model-only statistic uses the same runs, so the subset's trials are
// trials of the measurement.
static const unsigned kPerRun = 2;

// Trials of the RMS targets: carrier phase and fractional delay spread over the trials, initial
// error up to 1.5 us
static std::vector<TrialSpec> rms_trials(unsigned trials, uint64_t seed) {
  Rng rng(seed);
  std::vector<TrialSpec> spec(trials);
  for (unsigned k = 0; k < trials; k++) {
    spec[k].toa_part = double(k % 10) + 0.25 * ((k / 10) % 4) + 0.125 * (k % 2);
    spec[k].offset = (rng.uniform() - 0.5) * 3.0;
  }
  return spec;
}

// Trials of the bias targets, one per carrier phase and fraction
static std::vector<TrialSpec> bias_trials(unsigned trials) {
  std::vector<TrialSpec> spec(trials);
  for (unsigned i = 0; i < trials; i++) spec[i].toa_part = (i % 10) + 0.25 * ((i + i / 10) % 4) + 0.0625;
  return spec;
}

// The trials of run r
static std::vector<TrialSpec> run_part(const std::vector<TrialSpec>& spec, unsigned r) {
  size_t k0 = size_t(r) * kPerRun, k1 = std::min(spec.size(), k0 + kPerRun);
  return std::vector<TrialSpec>(spec.begin() + k0, spec.begin() + k1);
}

BG_TEST(target_toa_rms, 4000000000ull) {
  const unsigned settle = 64, measure = 32;
  TargetDef def;
  def.trials = unsigned(args.opt("trials", 16));
  def.per_run = kPerRun;
  def.values = 1 + measure;
  // first and last run: carrier phases 0 and 1.125, 4.25 and 5.375 samples into a cycle
  def.subset = {0, (def.trials + kPerRun - 1) / kPerRun - 1};
  def.subset_parts = 2;
  def.full_parts = 4;
  const std::vector<TrialSpec> spec = rms_trials(def.trials, args.seed);
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    const unsigned k0 = r * kPerRun;
    std::vector<Trial> trials;
    run_trials(env, args, trials, run_part(spec, r), 10.0, settle + measure, args.seed * 100 + r);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < settle + measure) continue;
      TargetRow row;
      row.trial = k0 + i;
      for (unsigned g = settle - 1; g < settle + measure; g++) row.v.push_back(trials[i].err_ns[g]);
      rows->push_back(row);
    }
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    Stats at64, pooled;
    for (auto& row : rows) {
      at64.add(row.v[0]);
      for (unsigned g = 1; g <= measure; g++) pooled.add(row.v[g]);
    }
    printf("target_toa_rms: %zu trials, error at group %u: RMS %.1f ns mean %.1f ns\n", at64.n(),
           settle, at64.rms(), at64.mean());
    printf("target_toa_rms: groups %u to %u pooled: RMS %.1f ns mean %.1f ns (%zu records)\n", settle,
           settle + measure - 1, pooled.rms(), pooled.mean(), pooled.n());
    expect(env, at64.n() == def.trials, "every trial measured");
    expect(env, pooled.rms() <= 40.0, "carrier TOA RMS error at most 40 ns");
  };
  run_target(env, args, def);
}

// Carrier TOA RMS with nulling: the RMS target's trials with a 20 dB band-noise interferer 90
// degrees from the stations, every slot nulling, the E phase 90 degrees in even runs and 45 in odd.
// With WEIGHT2 zero the programmed weights already null the interferer (test settings, K 1). With
// WEIGHT2 adding the E channel in phase they pass it, the slots lock only through the steered
// weights, and the nulling runs at its reset settings (B 12, A 2, L 8, K 4, MIN 128, the gate on
// with THRESH 0), written out so that the run does not depend on them, but with TAIL 0: with the
// reset's TAIL of 400 the two slots' gated pulses and tails leave no block its MIN samples, so no
// matrix is published. +null_k+ sets K and +null_tail+ the tail.
static void null_rms_target(Env& env, const Args& args, bool e_weight, const char* name) {
  const unsigned settle = 64, measure = 32;
  TargetDef def;
  def.trials = 16;
  def.per_run = kPerRun;
  def.values = 2 + measure;
  // the first run, E phase 90 degrees, carrier phases 0 and 1.125 samples into a cycle
  def.subset = {0};
  def.subset_parts = 1;
  def.full_parts = 4;
  const std::vector<TrialSpec> spec = rms_trials(def.trials, args.seed);
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    const unsigned k0 = r * kPerRun;
    std::vector<Trial> trials;
    // The gate is written off: at its reset TAIL of 400 the two slots' pulse intervals cover every
    // sample of a GRI of 5,600, so every block would be skipped and no group would adapt.
    NullScene scene;
    scene.psi = (r % 2 ? 45.0 : 90.0) * bgsynth::kPi / 180;
    scene.separation = bgsynth::kPi / 2;
    scene.inr_db = 20;
    scene.e_weight = e_weight;
    if (e_weight) {
      scene.block = 12;
      scene.smooth = 2;
      scene.load = 8;
      scene.avg = unsigned(args.opt("null_k", 4));
      scene.gate = kNullGateEn | (uint32_t(args.opt("null_tail", 0)) << kNullGateTailShift);
    }
    run_trials(env, args, trials, run_part(spec, r), 10.0, settle + measure, args.seed * 100 + r, nullptr,
               &scene);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < settle + measure) continue;
      TargetRow row;
      row.trial = k0 + i;
      unsigned adaptive = 0;
      for (unsigned g = settle - 1; g < settle + measure; g++) adaptive += trials[i].adaptive[g];
      row.v.push_back(double(adaptive));
      for (unsigned g = settle - 1; g < settle + measure; g++) row.v.push_back(trials[i].err_ns[g]);
      rows->push_back(row);
    }
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    Stats at64, pooled;
    unsigned adaptive = 0;
    for (auto& row : rows) {
      adaptive += unsigned(row.v[0]);
      at64.add(row.v[1]);
      for (unsigned g = 2; g <= measure + 1; g++) pooled.add(row.v[g]);
    }
    printf("%s: %zu trials, error at group %u: RMS %.1f ns mean %.1f ns\n", name, at64.n(), settle, at64.rms(),
           at64.mean());
    printf("%s: groups %u to %u pooled: RMS %.1f ns mean %.1f ns (%zu records); %u of %zu groups adaptive\n", name,
           settle, settle + measure - 1, pooled.rms(), pooled.mean(), pooled.n(), adaptive,
           rows.size() * (measure + 1));
    expect(env, at64.n() == def.trials, "every trial measured");
    expect(env, adaptive == rows.size() * (measure + 1), "every measured group adaptive");
    expect(env, pooled.rms() <= 40.0, "carrier TOA RMS error at most 40 ns with nulling");
  };
  run_target(env, args, def);
}

BG_TEST(target_null_rms, 4000000000ull) { null_rms_target(env, args, false, "target_null_rms"); }

BG_TEST(target_null_rms_e, 4000000000ull) { null_rms_target(env, args, true, "target_null_rms_e"); }

BG_TEST(target_toa_bias, 4000000000ull) {
  // every carrier phase (10 sample positions in a cycle) times four fractional delays, no noise.
  // Trial i takes phase i mod 10 and fraction (i + i / 10) mod 4, so that trials 0 to 9 hold every
  // phase and every fraction.
  const unsigned groups = 24;
  TargetDef def;
  def.trials = 40;
  def.per_run = kPerRun;
  def.values = 2;
  // runs 0 to 3 and the last one: phases 0 to 7, 8 and 9, every fraction
  def.subset = {0, 1, 2, 3, 19};
  def.subset_parts = 2;
  def.full_parts = 4;
  const std::vector<TrialSpec> spec = bias_trials(def.trials);
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    const unsigned k0 = r * kPerRun;
    std::vector<Trial> trials;
    run_trials(env, args, trials, run_part(spec, r), 1e9, groups, args.seed);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < groups) continue;
      Stats b;
      for (unsigned g = groups / 2; g < groups; g++) b.add(trials[i].err_ns[g]);
      TargetRow row;
      row.trial = k0 + i;
      row.v = {spec[k0 + i].toa_part, b.mean()};
      rows->push_back(row);
    }
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    double worst = 0, worst_at = 0;
    for (auto& row : rows) {
      printf("target_toa_bias: TOA part %.4f samples: bias %.2f ns\n", row.v[0], row.v[1]);
      if (std::fabs(row.v[1]) >= worst) {
        worst = std::fabs(row.v[1]);
        worst_at = row.v[0];
      }
    }
    printf("target_toa_bias: %zu combinations, worst |bias| %.2f ns at %.4f samples\n", rows.size(),
           worst, worst_at);
    expect(env, rows.size() == def.trials, "every combination measured");
    expect(env, worst <= 5.0, "carrier TOA bias at most 5 ns");
  };
  run_target(env, args, def);
}

// Bias with nulling: the bias target's combinations with a CW tone 20 dB above the stations' peak
// at 104.3 kHz, 90 degrees from them, nulled by both slots; no noise. The nulling runs at the reset
// settings but for the gate's TAIL, which is 0 (+null_gate+ writes another NULL_GATE): the gate leaves
// both slots' pulse intervals out of R, and with the reset TAIL of 400 the two slots would cover every
// sample of the GRI of 5,600, so every block would be skipped and no group would adapt. The CW leaks
// into the slots' signatures, and a signature averaged over 2 groups (K 1) leaves a bias of -3.6 to
// -9.7 ns, so K keeps its reset value of 4, whose signature is valid after 16 groups, and the last 12
// of 40 groups count.
BG_TEST(target_null_bias, 4000000000ull) {
  const unsigned measured = 12, groups = unsigned(std::max(args.opt("groups", 40), long(measured)));
  TargetDef def;
  def.trials = 40;
  def.per_run = kPerRun;
  def.values = 3;
  // the first and the last run: carrier positions 0, 1, 8 and 9
  def.subset = {0, 19};
  def.subset_parts = 1;
  def.full_parts = 4;
  const std::vector<TrialSpec> spec = bias_trials(def.trials);
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    const unsigned k0 = r * kPerRun;
    NullScene scene;
    scene.psi = double(r % 2 ? args.opt("psi_odd", 45) : args.opt("psi_even", 90)) * bgsynth::kPi / 180;
    scene.separation = bgsynth::kPi / 2;
    scene.inr_db = args.opt("cw_db", 20);
    scene.cw_hz = double(args.opt("cw_hz", 104300));
    scene.block = unsigned(args.opt("null_b", 12));
    scene.smooth = unsigned(args.opt("null_a", 2));
    scene.load = unsigned(args.opt("null_l", 8));
    scene.avg = unsigned(args.opt("null_k", 4));
    scene.gate = uint32_t(args.opt("null_gate", kNullGateEn));
    std::vector<Trial> trials;
    run_trials(env, args, trials, run_part(spec, r), 1e9, groups, args.seed, nullptr, &scene);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < groups) continue;
      Stats b;
      unsigned adaptive = 0;
      for (unsigned g = groups - measured; g < groups; g++) {
        b.add(trials[i].err_ns[g]);
        adaptive += trials[i].adaptive[g];
      }
      TargetRow row;
      row.trial = k0 + i;
      row.v = {spec[k0 + i].toa_part, b.mean(), double(adaptive)};
      rows->push_back(row);
    }
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    double worst = 0, worst_at = 0;
    unsigned adaptive = 0;
    for (auto& row : rows) {
      printf("target_null_bias: TOA part %.4f samples: bias %.2f ns, %.0f of %u groups adaptive\n", row.v[0],
             row.v[1], row.v[2], measured);
      adaptive += unsigned(row.v[2]);
      if (std::fabs(row.v[1]) >= worst) {
        worst = std::fabs(row.v[1]);
        worst_at = row.v[0];
      }
    }
    printf("target_null_bias: %zu combinations, worst |bias| %.2f ns at %.4f samples\n", rows.size(), worst,
           worst_at);
    expect(env, rows.size() == def.trials, "every combination measured");
    expect(env, adaptive == rows.size() * measured, "every measured group adaptive");
    expect(env, worst <= 5.0, "carrier TOA bias at most 5 ns with the CW nulled");
  };
  run_target(env, args, def);
}

// Cycle identification: 0 dB per pulse, a sky wave inside the leading edge (10 to 65 samples late),
// 16-group ECD filter, slots started up to one carrier cycle off the true TOA
BG_TEST(target_cycle_id, 4000000000ull) {
  const unsigned groups = 48;
  TargetDef def;
  def.trials = 50;
  def.per_run = kPerRun;
  def.values = 5;
  // the first and last run, the shortest and the longest sky wave (trials 23 and 15) and every
  // start; the verification plan lists them
  def.subset = {0, 7, 11, 24};
  def.subset_parts = 2;
  def.full_parts = 5;
  Rng rng(args.seed);
  std::vector<TrialSpec> spec(def.trials);
  for (unsigned k = 0; k < def.trials; k++) {
    spec[k].toa_part = double(rng.range(0, 9)) + rng.uniform();
    spec[k].offset = 10.0 * (double(rng.range(0, 2)) - 1.0);
    // sky wave anywhere across the leading edge, 10 to 65 samples after the ground wave
    double delay = 10.0 + 55.0 * rng.uniform();
    spec[k].sky.push_back({delay, 0.5, 2 * bgsynth::kPi * rng.uniform()});
  }
  if (args.opt("list", 0)) {
    for (unsigned k = 0; k < def.trials; k++)
      printf("target_cycle_id: trial %u run %u start %+.0f samples, sky wave %.2f samples late\n", k,
             k / kPerRun, -spec[k].offset, spec[k].sky[0].delay);
  }
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) {
    const unsigned k0 = r * kPerRun;
    const std::vector<TrialSpec> part = run_part(spec, r);
    std::vector<Trial> trials;
    std::vector<std::vector<BgRecord>> recs;
    run_trials(env, args, trials, part, 0.0, groups, args.seed * 1000 + r, &recs);
    for (unsigned i = 0; i < trials.size(); i++) {
      if (trials[i].err_ns.size() < groups || recs[i].size() < groups) continue;
      // the synthesized ground wave has an ECD of 0; the record's ECD is in 0.25 ns
      TargetRow row;
      row.trial = k0 + i;
      row.v = {-part[i].offset, part[i].sky[0].delay, trials[i].err_ns[groups - 1],
               recs[i][groups - 1].ecd() * 0.25, double(recs[i][groups - 1].cycle())};
      rows->push_back(row);
    }
  };
  def.judge = [&](const std::vector<TargetRow>& rows) {
    unsigned correct = 0;
    Stats ecd_err;
    for (auto& row : rows) {
      bool ok = std::fabs(row.v[2]) < 5000;
      correct += ok;
      ecd_err.add(row.v[3]);
      printf("target_cycle_id: trial %u start %+.0f samples, sky wave %.1f samples: TOA error %.0f ns, "
             "ECD %.0f ns, cycle %d, %s\n", row.trial, row.v[0], row.v[1], row.v[2], row.v[3],
             int(row.v[4]), ok ? "right cycle" : "WRONG CYCLE");
    }
    printf("target_cycle_id: %u of %zu trials on the right cycle after %u groups; ECD RMS %.0f ns, "
           "mean %.0f ns\n", correct, rows.size(), groups, ecd_err.rms(), ecd_err.mean());
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, correct * 50 >= 49 * rows.size(), "right cycle in at least 49 of 50 trials");
    expect(env, ecd_err.rms() <= 600.0, "ECD RMS error at most 0.6 us");
  };
  run_target(env, args, def);
}

// Acquisition: correct code set and offset in at least 45 of 50 trials at -6 dB per pulse within 16
// folds. A run holds five trials back to back on one GRI (the trials are in tests_acq.cpp), so the
// block can take the first trials of a run alone.
void acq_trials(Env& env, const Args& args, unsigned run, unsigned count,
                std::vector<std::vector<double>>* rows);

BG_TEST(target_acq, 4000000000ull) {
  TargetDef def;
  def.trials = 50;
  def.per_run = 5;
  def.values = 7;
  // trials 0, 15, 16, 25, 30 and 45: every GRI, both code sets, offsets near both ends of the fold
  // circle, a second trial of its run and a miss (see the verification plan)
  def.subset = {0, 3, 5, 6, 9};
  def.subset_first = {1, 2, 1, 1, 1};
  def.subset_parts = 2;
  def.full_parts = 10;
  auto take = [&](unsigned r, unsigned count, std::vector<TargetRow>* rows) {
    std::vector<std::vector<double>> got;
    acq_trials(env, args, r, count, &got);
    for (auto& v : got) {
      TargetRow row;
      row.trial = unsigned(v[0]);
      row.v.assign(v.begin() + 1, v.end());
      rows->push_back(row);
    }
  };
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) { take(r, def.per_run, rows); };
  def.simulate_first = take;
  def.judge = [&](const std::vector<TargetRow>& rows) {
    unsigned correct = 0;
    for (auto& row : rows) {
      // code set, code set found, true offset, offset found, valid, GRI, pass
      double lc = std::ceil(row.v[5] / 8);
      bool offset_ok = std::fabs(std::remainder(row.v[3] - row.v[2], lc)) <= 1.0;
      bool ok = row.v[4] != 0 && row.v[0] == row.v[1] && offset_ok;
      correct += ok;
      printf("target_acq: trial %u GRI %.0f: code set %.0f found %.0f, offset %.2f of %.0f found %.0f, %s\n",
             row.trial, row.v[5], row.v[0], row.v[1], row.v[2], lc, row.v[3], ok ? "right" : "WRONG");
    }
    printf("target_acq: %u of %zu trials with the right code set and offset\n", correct, rows.size());
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, correct * 50 >= 45 * rows.size() && !rows.empty(),
           "right code set and offset in at least 45 of 50 trials");
  };
  run_target(env, args, def);
}

// Acquisition with nulling: correct code set and offset in at least 45 of 50 trials at -3 dB per
// pulse within 16 folds beside a 20 dB directional band-noise interferer, nulling in RUN. The trials
// and their placing are those of target_acq. Runs alternate the E phase between 90 and 45 degrees,
// and each pair of runs (one GRI) takes the interferer 90, 120, 150, 180 and again 90 degrees from
// the stations.
void acq_null_trials(Env& env, const Args& args, unsigned run, unsigned count, const AcqNullScene& scene,
                     std::vector<std::vector<double>>* rows);

BG_TEST(target_null_acq, 4000000000ull) {
  TargetDef def;
  def.trials = 50;
  def.per_run = 5;
  def.values = 10;
  // first trials of runs 0 and 3: both E phases, interferer 90 and 120 degrees away
  def.subset = {0, 3};
  def.subset_first = {1, 1};
  def.subset_parts = 2;
  def.full_parts = 10;
  auto take = [&](unsigned r, unsigned count, std::vector<TargetRow>* rows) {
    AcqNullScene scene;
    scene.psi = (r % 2 ? 45.0 : 90.0) * bgsynth::kPi / 180;
    scene.separation = (90.0 + 30.0 * ((r / 2) % 4)) * bgsynth::kPi / 180;
    scene.mode = unsigned(args.opt("null_mode", kNullRun));  // OFF shows what the interferer does alone
    std::vector<std::vector<double>> got;
    acq_null_trials(env, args, r, count, scene, &got);
    for (auto& v : got) {
      TargetRow row;
      row.trial = unsigned(v[0]);
      row.v.assign(v.begin() + 1, v.end());
      rows->push_back(row);
    }
  };
  def.simulate = [&](unsigned r, std::vector<TargetRow>* rows) { take(r, def.per_run, rows); };
  def.simulate_first = take;
  def.judge = [&](const std::vector<TargetRow>& rows) {
    unsigned correct = 0, nulled = 0;
    for (auto& row : rows) {
      // code set, code set found, true offset, offset found, valid, GRI, pass, E phase, separation,
      // identity matrix at the end of the pass
      double lc = std::ceil(row.v[5] / 8);
      bool offset_ok = std::fabs(std::remainder(row.v[3] - row.v[2], lc)) <= 1.0;
      bool ok = row.v[4] != 0 && row.v[0] == row.v[1] && offset_ok;
      correct += ok;
      nulled += row.v[9] == 0;
      printf("target_null_acq: trial %u GRI %.0f, E phase %.0f, interferer %.0f degrees away: code set %.0f found "
             "%.0f, offset %.2f of %.0f found %.0f, %s%s\n",
             row.trial, row.v[5], row.v[7], row.v[8], row.v[0], row.v[1], row.v[2], lc, row.v[3],
             ok ? "right" : "WRONG", row.v[9] != 0 ? ", identity matrix" : "");
    }
    printf("target_null_acq: %u of %zu trials with the right code set and offset, %u with a published matrix\n",
           correct, rows.size(), nulled);
    expect(env, rows.size() == def.trials, "every trial measured");
    expect(env, nulled == rows.size(), "a published matrix at the end of every pass");
    expect(env, correct * 50 >= 45 * rows.size() && !rows.empty(),
           "right code set and offset in at least 45 of 50 trials");
  };
  run_target(env, args, def);
}

// Settled carrier TOA bias with a CW tone stepped across four notches. The steps follow one another
// in one run (tests_units.cpp), so the block takes the first two.
void notch_sweep_steps(Env& env, const Args& args, size_t count, std::vector<std::vector<double>>* rows);

BG_TEST(top_notch_sweep, 600000000) {
  const unsigned per = unsigned(args.opt("per", 24));
  TargetDef def;
  def.trials = 4;
  def.per_run = 4;
  def.values = 6;
  def.subset = {0};
  def.subset_first = {2};
  auto take = [&](unsigned r, unsigned count, std::vector<TargetRow>* rows) {
    std::vector<std::vector<double>> got;
    notch_sweep_steps(env, args, count, &got);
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
    for (auto& row : rows) {
      // tone, first settled group, mean and RMS error, records, nearest notch
      printf("notch_sweep: tone %.0f Hz: nearest notch %.0f Hz away, settled from group %.0f, carrier TOA mean "
             "%.2f ns RMS %.2f ns over %.0f records\n",
             row.v[0], row.v[5], row.v[1], row.v[2], row.v[3], row.v[4]);
      char m[120];
      snprintf(m, sizeof m, "tone %.0f Hz: a notch within 300 Hz", row.v[0]);
      expect(env, row.v[5] < 300, m);
      snprintf(m, sizeof m, "tone %.0f Hz: at least %u settled records", row.v[0], per / 4);
      expect(env, row.v[4] >= per / 4, m);
      worst = std::max(worst, std::fabs(row.v[2]));
    }
    printf("notch_sweep: worst settled carrier TOA mean %.2f ns\n", worst);
    expect(env, rows.size() == def.trials, "every tone step measured");
    expect(env, worst <= 5.0, "settled carrier TOA mean within 5 ns at every step");
  };
  run_target(env, args, def);
}

}  // namespace bgtest
