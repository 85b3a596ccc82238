// Internal state of the reference model
#pragma once

#include <map>

#include "bg_model.h"
#include "bg_model_null.h"
#include "bg_model_units.h"

namespace bgm {

constexpr unsigned kSlots = 32;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;

// IRQ_STATUS bits
enum : uint32_t {
  kIrqLock = 1u << 0,
  kIrqSlip = 1u << 1,
  kIrqRingThresh = 1u << 2,
  kIrqRingErr = 1u << 3,
  kIrqRingOvf = 1u << 4,
  kIrqAcqDone = 1u << 5,
  kIrqAdcFrame = 1u << 6,
  kIrqLostWindow = 1u << 7,
  kIrqLateUpdate = 1u << 8,
  kIrqCommitRefused = 1u << 9,
  kIrqHandoffRefused = 1u << 10,
  kIrqPpsSkip = 1u << 11,
  kIrqAcqRefused = 1u << 12,
  kIrqAll = 0x1FFF,
};

inline uint32_t sat_inc32(uint32_t v) { return v == 0xFFFFFFFFu ? v : v + 1; }

// Shadow word helpers
struct SlotWords {
  uint32_t w[16] = {};
  uint32_t weight2 = 0;  // WEIGHT2, committed with the 16 words
  bool enable() const { return w[0] & 1; }
  bool restart() const { return (w[0] >> 1) & 1; }
  bool data_accum() const { return (w[0] >> 2) & 1; }
  unsigned station() const { return (w[0] >> 8) & 0xFF; }
  unsigned npulses() const { return (w[0] >> 16) & 31; }
  uint64_t start_int() const { return (uint64_t(w[2]) << 32) | w[1]; }
  uint32_t start_frac() const { return w[3]; }
  uint32_t gri_int() const { return w[4] & 0xFFFFFF; }
  uint32_t gri_frac() const { return w[5]; }
  unsigned spacing() const { return w[6] & 0xFFFF; }
  unsigned data_mask() const { return w[6] >> 16; }
  unsigned code_a() const { return w[7] & 0xFFFF; }
  unsigned code_b() const { return w[7] >> 16; }
  unsigned track_pt() const { return w[8] & 0xFF; }
  unsigned ntaps_raw() const { return (w[8] >> 8) & 0x7F; }
  unsigned ntaps() const { return ntaps_raw() == 0 ? 64 : ntaps_raw(); }
};

// Per-slot model state across the units
struct Slot {
  SlotWords shadow;
  SlotWords active;
  bool enabled = false;  // active settings enabled
  bool pending = false;  // commit requested, not yet taken
  BgCplx16 tmpl[64];

  // status registers
  bool st_valid = false;
  uint32_t st_state = 0, st_snr = 0, st_ecd = 0, st_ctoa = 0, st_etoa = 0, st_time_ns = 0;
};

}  // namespace bgm

struct BgModel::Impl {
  BgConfig cfg;
  BgTbase tb;
  bool trace = false;
  std::vector<std::string> errors;

  // global registers
  uint32_t ctrl = 0, div = 320, adc_lat = 0, fe_ctrl = 10, start_lead = 2000;
  uint32_t sample_hi_latch = 0;
  uint32_t lost_count = 0, adc_err_count = 0, late_count = 0;
  uint32_t xrate_ctrl = 0;      // XRATE_CTRL: [15:0] guard, [16] cancel enable
  uint32_t pps_skip_count = 0;  // PPS_SKIP_COUNT

  // strobe and ADC pairing (cycle level)
  uint32_t div_count = 0;
  uint32_t div_active = 320;
  uint64_t strobes = 0;  // sample index of the next strobe
  struct Outstanding {
    uint64_t n;
    uint64_t cycle;
    BgTime ts;
  };
  std::deque<Outstanding> outstanding;
  uint64_t samples_pushed = 0;

  // interrupts
  uint32_t irq_status = 0, irq_enable = 0;
  uint32_t lock_event = 0, lock_mask = 0, slip_event = 0, slip_mask = 0, commit_err = 0,
           lock_state = 0;

  // ring writer
  uint32_t ring_base_lo = 0, ring_base_hi = 0, ring_size = 1, ring_ctrl = 0, ring_wr = 0,
           ring_rd = 0, ring_thresh = 0, ring_full_drop = 0, ring_ovf_drop = 0, ring_err_drop = 0;
  bool ring_stopped = false;
  bool dropped_before = false;

  // acquisition registers (storage only)
  uint32_t acq_ctrl = 0, acq_gri = 0, acq_gri_frac = 0, acq_folds = 0, acq_code_m = 0,
           acq_code_s = 0, handoff_lead = 2200;
  uint32_t acq_tap[16] = {};
  uint32_t acq_pulses = 0;
  BgAcq acq;
  uint64_t acq_launch_cycle = 0, acq_launch_pushed = 0;  // when the pending pass started
  // The acquisition unit takes beat k at the edge after cycle T + 95 (T + 77 without the notch
  // bank), T being the tick of sample 16k + 15, and a pass launched by it shows from four edges
  // later (front-end section, beats; acquisition section, status).
  struct AcqBeat {
    uint64_t k, edge;  // edge at which the unit takes it
    BgCplx16 c[3];
  };
  std::deque<AcqBeat> acq_beats;
  uint64_t acq_beat_edge(uint64_t tick) const { return tick + (cfg.notch_en ? 95 : 77) + 1; }
  uint64_t acq_launch_edge = 0;     // edge of the model's latest launch in the block
  uint32_t acq_prelaunch_status = 0;
  uint64_t acq_ctrl_edge = ~0ull;   // edge that performed the last ACQ_CTRL write
  uint32_t acq_status_before = 0;   // ACQ_STATUS before it
  uint64_t acq_newest = 0;                               // index of the newest 62.5 kHz beat
  bool acq_any_beat = false;
  uint32_t handoff_status = 0;  // HANDOFF_STATUS without busy
  // The busy handoff in cycle mode, with its edges: performed at perf, answered at answer, ended at
  // end_lo, or somewhere up to end_hi when the commit engine may read another slot's shadow meanwhile.
  struct Handoff {
    bool active = false;
    unsigned slot = 0;
    uint64_t perf = 0, answer = 0, end_lo = 0, end_hi = 0;
    uint64_t refused_write = ~0ull;  // edge of the last HANDOFF refused while busy
    BgHandoffAnswer a;
  } ho;
  void handoff_settle(uint64_t edge);  // applies the end when it lies before the edge
  void handoff_end();
  bool handoff_claims(unsigned s, uint64_t edge) const {
    return ho.active && ho.slot == s && edge > ho.perf && edge <= ho.end_lo;
  }
  bool handoff_open(uint64_t edge) const { return ho.active && edge > ho.end_lo && edge <= ho.end_hi; }
  uint64_t perf_edge() const { return now_cycle() ? now_cycle() - 1 : 0; }
  uint64_t acq_abort_cycle = 0;     // a pass was aborted: busy may stay up while its chunk drains
  bool acq_aborted = false;
  uint32_t shadow_written = 0;  // slots with a software shadow write since reset
  BgAcqCfg acq_cfg() const;
  void acq_finish();           // the pending pass ends in the model
  uint32_t acq_status_word() const;
  int handoff(uint32_t data);

  // notch bank and data-pulse registers
  uint32_t notch_ctrl = 0;
  uint32_t notch_cfg[3][8] = {};
  bool notch_link = false;
  BgNotch notch;

  // adaptive nulling: settings, the unit's model, its status and the host's counters and snapshot
  BgNullCfg null_cfg;
  BgNullUnit null_unit;
  BgNullIf* null_if = &null_unit;
  BgNullStat null_stat;      // as of the last block end
  uint32_t null_status = 0;  // ident and sat of the last publication
  uint32_t null_last = 0;
  uint32_t null_sat_count = 0, null_skip_count = 0, null_fallback_count = 0, null_pub_count = 0;
  bool null_snap_valid = false;
  BgNullStat null_snap;
  struct WeightStatus {
    bool valid = false;
    BgNullU u;
  };
  WeightStatus weight_status[bgm::kSlots];
  // Beats and gate intervals reach bg_null in cycle order: a 250 kHz beat for m in cycle T + 77 + H
  // (T the tick of sample 4m + 3, H 18 with the notch bank), an interval when the cross-rate unit
  // sends it. The unit takes its settings in the cycle of a block's last beat, so in cycle mode the
  // model holds both back until their cycle has passed.
  struct NullEvent {
    uint64_t cycle;
    bool beat;
    uint64_t m;
    BgCplx16 x[3];
    BgGate gate;
  };
  std::deque<NullEvent> null_events;
  bool null_beat_seen = false;  // the last beat taken by the nulling unit since reset, and its m
  uint64_t null_beat_m = 0;
  void null_push(const NullEvent& e);
  void null_run(uint64_t upto_cycle);
  void null_sample(uint64_t m, const BgCplx16 x[3]);
  void null_settings();
  int null_read(uint16_t addr, uint32_t* data);
  int null_write(uint16_t addr, uint32_t data);
  bool e_notch() const { return cfg.notch_en && cfg.e_en; }
  BgNotchDly notch_pub;  // report published to tracking
  struct NotchStat {
    uint32_t freq[3][8];
    uint32_t clip, clip2;
    uint64_t acc;  // cycle in which the bank accepted the sample
    bool exact;    // ... exactly (no backlog before the bank)
  };
  std::deque<NotchStat> notch_stat;          // status after the last samples, newest last
  // The bank accepts a sample three cycles after its tick when nothing is queued before it, and a
  // report computed at sample n changes the delay registers 4,096 cycles after that, so a read
  // performed at edge b - 1 (model cycle b) sees it from b = accept + 4,099. bg_track publishes it
  // within 100 cycles more. In cycles when the model runs them, else in samples.
  struct NotchReport {
    uint64_t eff;  // first model cycle in which a register read shows the report
    bool exact;
    BgNotchDly rep, old;
  };
  std::deque<NotchReport> notch_reports;  // changes not yet in effect, and recent ones
  // The bank's last sample, kept so that a register write its snapshot still takes is applied late.
  // The snapshot of sample n only acts after sample n, so the filtered sample is not changed.
  BgNotch notch_before;
  int16_t notch_in[3] = {0, 0, 0}, notch_out[3] = {0, 0, 0};
  bool notch_pushed = false;  // the last sample added a report change
  void notch_run(bool redo);
  uint64_t notch_now() const { return cycle_mode ? now_cycle() : samples_pushed; }
  uint64_t notch_units(uint64_t cycles) const { return cycle_mode ? cycles : (cycles + div - 1) / (div ? div : 320) + 1; }
  void notch_advance();
  // Every report since reset with its sample index r and publication time, oldest first, behind an
  // entry without an index for the zero report of reset. A group's first window chooses from these.
  struct NotchSet {
    bool indexed;
    uint64_t r;
    uint64_t eff;
    BgNotchDly rep;
  };
  std::deque<NotchSet> notch_sets;
  bool notch_set_pushed = false;  // the last sample added a report
  struct DcChange {
    uint64_t t;  // in notch_now() units
    unsigned k;
  };
  std::deque<DcChange> dc_changes;  // DC_SHIFT since reset, oldest first
  void notch_latch(unsigned s, uint32_t m0);
  uint32_t ppm_ctrl = 0;
  uint32_t ppm_offset[8] = {};
  uint32_t ecd_w[2][16] = {};

  bgm::Slot slot[bgm::kSlots];

  std::deque<BgRecord> records;
  std::deque<BgRecord> pulse_records;  // data-pulse records
  std::function<bool(unsigned, uint64_t)> commit_resolver;
  std::vector<std::string> warnings;
  std::vector<BgModel::OpenMark> open_marks;
  uint32_t open_via[32] = {};  // marks made so far through each other slot (bit y for slot y)
  unsigned drops_noted = 0;
  uint64_t last_record_cycle = 0, last_record_pushed = 0;
  uint64_t commit_busy_until = 0;
  bool commit_busy_exact = false;  // commit_busy_until is the exact answer edge of the last commit
  // W1C clears that may have come before the host's answer to a refused commit
  uint32_t irq_ambig = 0, cerr_ambig = 0;
  uint64_t ambig_until = 0;
  std::deque<uint64_t> tb_events;  // cycles with the time base's stepped pulse, not yet given to the ECD unit
  std::deque<uint64_t> all_events;
  uint64_t events_fed = 0;         // events handed to the ECD unit so far (count)
  uint64_t events_total = 0;
  std::map<uint32_t, uint64_t> rec_prod_cycle;  // (slot << 16 | seq) -> cycle the model made it
  uint64_t slot_last_prod[bgm::kSlots] = {}, slot_last_match[bgm::kSlots] = {};

  // cycle level
  bool cycle_mode = false;
  bool strobe_next = false;
  BgCycleIn prev_in;
  struct Tick {
    uint64_t n, cycle;
  };
  std::deque<Tick> ticks;  // recent ticks with their cycle

  // front end and streams
  BgFe fe[3];
  uint64_t m_count = 0;  // 250 kHz outputs so far
  struct S250 {
    BgCplx16 c[3];
  };
  std::deque<S250> s250;  // last kKeep250 outputs
  uint64_t s250_base = 0;                           // m of s250.front()
  std::deque<BgTime> ts_hist;                       // timestamps of the last samples
  uint64_t ts_base = 0;
  BgTime ideal_time;

  // scheduler
  enum class Main { kDisabled, kToken, kWindow, kAdvance };
  struct Sched {
    Main state = Main::kDisabled;
    unsigned p = 0;
    unsigned __int128 g = 0;  // 64.32, modulo 2^96
    int64_t r = 0;            // signed 16.32
    uint16_t seq = 0, start_seq = 0;
    bool parity = false;
    bool start_flag = false;
    bool late_flag = false;
    bool untimed = false;  // the group's token found no timestamp: its windows go out lost
    // update store
    bool st_valid = false, st_late = false;
    __int128 st_phase = 0;
    int64_t st_cycle = 0;
    int64_t st_rate = 0;
    // commit request
    uint64_t req_cycle = 0, req_pushed = 0;
    // last advance (for a late-arriving request in the open window)
    bool adv_recent = false;
    uint64_t adv_n = 0, adv_cycle = 0;
    uint64_t pend_clear_cycle = 0;  // pending bit may still read 1 until this cycle
    bool pend_exact = false;        // ... and reads 1 exactly until then (a disabled slot's commit)
    uint64_t pend_clear_pushed = 0;
    bool last_refused = false;
    // interval channel
    bool int_armed = false;
    unsigned p_i = 0;
  };
  Sched sched[bgm::kSlots];
  bool catch_up = false;     // SCHED_EN has been low and some slot is still behind
  uint64_t caught_up_n = 0;  // tick at which the last catch-up ended
  std::vector<uint64_t> catch_up_lost;  // ticks of the windows pushed lost by the running catch-up
  uint64_t interval_first(unsigned s) const;
  uint64_t window_due(unsigned s) const;
  bool caught_up(uint64_t n) const;
  BgTime pulse_group_ts[bgm::kSlots];

  BgTrack track;
  BgEcd ecd;
  BgXrate xrate;
  // cross-rate decisions whose outcome a later table event could still change in the block
  struct XrPending {
    unsigned slot;
    uint16_t seq;
    unsigned pulse;
    bool parity;
    uint32_t m0;
    unsigned ntaps;
    uint64_t n;
    BgXrateDecision decision;
    BgXrate state;
    bool warned;
    uint64_t q;  // samples within which the block may still see a later table event
  };
  std::deque<XrPending> xr_pending;
  struct XrAmp {
    unsigned slot;
    uint64_t n;
    BgXrate::Undo old;
    uint64_t q;
  };
  std::deque<XrAmp> xr_amp_old;  // amplitudes replaced recently, with their old values
  // The block decides a window when it leaves the job queue. The queue delay is bounded by the jobs
  // issued just before it, at 160 cycles each, so the open span in samples follows the recent load.
  std::deque<uint64_t> job_issue_n;
  uint64_t xr_queue_samples(uint64_t extra_cycles);
  template <class F>
  void xr_event(F apply);
  void do_interval(unsigned s);
  std::function<void(const BgCorrRsp&)> job_hook;
  std::function<void(const BgGroup&)> group_hook;
  std::function<void(const BgUpd&)> update_hook;
  std::function<void(const BgRecord&)> pulse_hook;

  explicit Impl(const BgConfig& c) : cfg(c), acq(c.fold_depth), track(c.e_en), xrate(c.cancel_en) {}
  void reset();

  // registers
  int write(uint16_t addr, uint32_t data);
  int read(uint16_t addr, uint32_t* data);
  bool known(uint16_t addr) const;
  uint32_t irq_status_view() const;

  // sample level
  void sample(int16_t a, int16_t b, int16_t e, const BgTime& ts, bool inserted);
  void run_events(uint64_t n);
  void do_token(unsigned s, uint64_t n);
  void do_window(unsigned s);
  void do_advance(unsigned s, uint64_t n);
  // pend_edge: the edge that set the pending bit, when known (a request of a disabled slot)
  void take_commit(unsigned s, uint64_t n_lo, uint64_t n_hi, bool at_advance, uint64_t pend_edge = ~0ull);
  bool pend_exact_now(unsigned s) const {
    return cycle_mode && sched[s].pend_exact && now_cycle() < sched[s].pend_clear_cycle;
  }
  void group_done(const BgGroup& g);
  uint64_t now_cycle() const { return tb.cycle_count(); }
  uint64_t last_tick_n(uint64_t before_cycle) const;
  // values a register held before recent updates by the processing chain, with the time of the update
  struct Old {
    uint32_t value;
    uint64_t cycle, pushed, cycles_ok, samples_ok;
  };
  std::map<uint16_t, std::vector<Old>> old_values;
  void remember(uint16_t addr, uint64_t cycles_ok, uint64_t samples_ok) {
    uint32_t v = 0;
    read(addr, &v);
    auto& l = old_values[addr];
    l.push_back({v, now_cycle(), samples_pushed, cycles_ok, samples_ok});
    if (l.size() > 16) l.erase(l.begin());
  }
  void remember_chain(unsigned s) {
    const uint64_t kChainCycles = 25000, kChainSamples = 1000;
    for (uint16_t w = 0; w < 6; w++) remember(uint16_t(0x2000 + 32 * s + 4 * w), kChainCycles, kChainSamples);
    for (uint16_t a : {0x200, 0x208, 0x210, 0x21C, 0x028, 0x030}) remember(a, kChainCycles, kChainSamples);
  }
  void warn(const std::string& w) {
    if (warnings.size() < 1000) warnings.push_back(w);
  }

  void error(const std::string& s) {
    if (errors.size() < 1000) errors.push_back(s);
  }
};
