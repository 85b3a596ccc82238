// Shared parts of the top-level tests: arguments, registration and small helpers
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>

#include "tb_util.h"

namespace bgtest {

using namespace bgtb;

struct Args {
  std::string test;
  uint64_t seed = 1;
  int build = 0;
  unsigned part = 0;    // split target run: this run does part `part` (1-based) only
  std::string kind;     // kind of part: "part", "model", "rtl", or "all" for the full combining step
  std::string combine;  // combining step: folder holding the parts' run folders
  int argc;
  char** argv;
  long opt(const char* name, long def) const {
    std::string key = std::string("+") + name + "+";
    for (int i = 1; i < argc; i++)
      if (strncmp(argv[i], key.c_str(), key.size()) == 0) return strtol(argv[i] + key.size(), 0, 0);
    return def;
  }
  std::string str(const char* name, const std::string& def) const {
    std::string key = std::string("+") + name + "+";
    for (int i = 1; i < argc; i++)
      if (strncmp(argv[i], key.c_str(), key.size()) == 0) return std::string(argv[i] + key.size());
    return def;
  }
};

using TestFn = std::function<void(Env&, const Args&)>;
inline std::map<std::string, std::pair<TestFn, uint64_t>>& registry() {
  static std::map<std::string, std::pair<TestFn, uint64_t>> r;
  return r;
}
struct Reg {
  Reg(const char* name, uint64_t watchdog, TestFn f) { registry()[name] = {f, watchdog}; }
};
#define BG_TEST(name, watchdog) \
  static void name(Env& env, const Args& args); \
  static Reg reg_##name(#name, watchdog, name); \
  static void name(Env& env, const Args& args)

inline void expect(Env& env, bool ok, const std::string& what) {
  if (!ok) env.chk().fail(env.cycle(), "test", what);
}

// Frequency in 2^-16 of the sample rate at which a notch asked for f0 at `width` runs, held out of
// the guard band of its width on the side of f0 (notch section "Guard band"); *on_edge tells whether
// it sits on the band's edge, which sets its guard flag
inline unsigned notch_guard_hold(unsigned f0, unsigned width, bool* on_edge = nullptr) {
  static const unsigned low[8] = {3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105};
  static const unsigned high[8] = {9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002};
  const bool upper = f0 >= 6554;
  const unsigned edge = upper ? high[width & 7] : low[width & 7];
  const unsigned f = upper ? std::max(f0, edge) : std::min(f0, edge);
  if (on_edge) *on_edge = f == edge;
  return f;
}

// Sample index a start may use: the strobes so far plus a lead, rounded to whole samples
inline uint64_t start_ahead(Env& env, uint64_t lead) { return env.strobes() + lead; }

inline double st_first(const bgsynth::Synth& s) { return s.station(0).first_toa; }

// Waits until a commit of `slot` written now cannot meet an open commit window
inline void avoid_open_commit(Env& env, unsigned slot) {
  env.run_until(
      [&]() {
        BgModel* m = env.model();
        if (!m || !m->slot_enabled(slot)) return true;
        uint64_t cp = m->next_commit_point(slot);
        return !m->commit_open(slot) && (cp == ~0ull || cp > m->samples_pushed() + 4);
      },
      10000000, "a commit time outside the open window");
}

// A target measured on trials laid out into runs (each run one reset and one set of slots side by
// side). Processes, by the suffix of the test name:
//   TEST_modelN  model-only part N of every run, +model_only
//   TEST_rtlN    part N of the named subset of runs, on the block in lockstep
//   TEST_partN   part N of every run, on the block (make targets)
//   TEST +combine+DIR      model rows judged, subset rows compared with them (make test)
//   TEST_all +combine+DIR  every run's rows from the block judged and compared with the model's
//   TEST         every run here, in the mode given, judged
struct TargetRow {
  unsigned trial = 0;
  std::vector<double> v;
  std::string text;  // the values as printed, compared character for character
};
struct TargetDef {
  unsigned trials = 0;
  unsigned per_run = 0;
  size_t values = 0;                // values per row
  std::vector<unsigned> subset;     // runs checked on the block in make test
  unsigned subset_parts = 1;
  unsigned model_parts = 1;
  unsigned full_parts = 1;
  // simulates run r and returns one row per trial of it (trial numbers are global)
  std::function<void(unsigned r, std::vector<TargetRow>* rows)> simulate;
  // Trials of a run that follow one another in time can be cut short on the block: subset run i
  // then takes only the first subset_first[i] trials, through simulate_first (empty: whole runs)
  std::vector<unsigned> subset_first;
  std::function<void(unsigned r, unsigned count, std::vector<TargetRow>* rows)> simulate_first;
  // prints the figures of rows (sorted by trial) and fails the test when they miss
  std::function<void(const std::vector<TargetRow>& rows)> judge;
};
void run_target(Env& env, const Args& args, const TargetDef& def);

// One slot from the converter to ring records
struct E2e {
  SlotCfg slot;
  double amplitude = 6000;
  double snr_db = 40;
  unsigned div = 32;
  unsigned adc_lat = 3;
  unsigned groups = 12;
};
void run_e2e(Env& env, const Args& args, E2e& e, bgsynth::Synth* synth_out = nullptr);

}  // namespace bgtest

namespace bgtest {

// Acquisition trials beside a directional band-noise interferer with nulling in RUN: the E antenna
// at gain 1 and phase psi, receiver noise alike on the three channels, the stations and the noise
// scaled down together so that the interferer stays inside 16 bits
struct AcqNullScene {
  double psi = 0;         // rad
  double separation = 0;  // interferer bearing minus the stations', rad
  double inr_db = 20;
  double snr_db = -3;
  double scale = 0.2;
  unsigned block = 10;  // B
  unsigned mode = bgreg::kNullRun;
};

// Many slots, each tracking its own synthesized station (or sharing one), programmed and enabled
// by one commit
struct Fleet {
  std::vector<SlotCfg> slots;
  std::vector<double> amplitude;  // per slot; 0 adds no station for it
  std::vector<int> source;        // station of the synthesizer per slot (-1: none)
  std::unique_ptr<bgsynth::Synth> syn;
  // per written record (index into the scoreboard's list): full start index, and the carrier TOA
  // error against the slot's station, both taken when the record arrives
  std::map<size_t, uint64_t> rec_start;
  std::map<size_t, double> rec_err;
  double sigma = 200;  // noise per loop, LSB
  unsigned div = 32;
  unsigned adc_lat = 3;

  SlotCfg& add(const SlotCfg& c, double amp) {
    slots.push_back(c);
    amplitude.push_back(amp);
    return slots.back();
  }
  uint32_t mask() const {
    uint32_t m = 0;
    for (auto& c : slots) m |= 1u << c.slot;
    return m;
  }
};

// Resets, brings the block up and writes every slot's template; the caller then places the starts
// (relative to `base`, which is returned) and calls fleet_enable
uint64_t fleet_prepare(Env& env, const Args& args, Fleet& f, uint64_t lead = 8000);
// Writes the shadows, adds the stations to the synthesizer, feeds the converter, watches the
// records and commits
void fleet_enable(Env& env, Fleet& f);
// Takes each record's start index and, for a group record of a slot with a station, its carrier TOA
// error, as the record arrives
void fleet_watch(Env& env, Fleet& f);
// Carrier TOA error of written record i, if its slot has a station and the truth was known
bool fleet_err(const Fleet& f, size_t i, double* err);
// Runs until every slot of `mask` has at least `records` more records than at the call
void fleet_run(Env& env, uint32_t mask, unsigned records, uint64_t max_cycles, const char* what);
// No lost window, no late update, every record the model expects was written
void fleet_finish(Env& env, Fleet& f);
// Carrier TOA error of a record against station `st` of the synthesizer, ns; false if unknown
bool ctoa_error(Env& env, const bgsynth::Station& st, const BgRecord& r, double* err);

}  // namespace bgtest
